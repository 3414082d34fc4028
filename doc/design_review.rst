Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
Each row below is a fault shown with a concrete case, the change made, and the
test or run that covers it. The status column says whether that test exists
and passes today.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - Two bursts 8 symbols apart. The outgoing burst's last symbols need about 9 to 10 symbols of filter lookahead, but every delay line was cleared at the next start, so back-to-back bursts always reported TRUNC.
     - high
     - Each stage of ``hhb_rsmp`` and ``hhb_tim`` finishes the outgoing burst with zero input for its own span, in spare cycles, with shadow state where it has none.
     - top-level case ``back_to_back`` (2.5, 10 and 2.5 Msym/s, each burst cut by the next start, compared bit for bit); the minimum-guard variant with slow and fast pairs is not built yet
     - passes
   * - The PI gains came from the zero-delay formula while the timing loop closes through about 8 symbols of delay. Measured BnTs was 14 % to 85 % high, and a PLL at one symbol per clock could reach 12 to 16 symbols of delay and go unstable.
     - high
     - Every loop has a fixed delay in symbols, the gain calculator applies a delay correction from a model-generated table, and ``hhb_trk`` takes at most one symbol every two clocks.
     - BnTs measurement at 0.3125, 2.5 and 20 Msym/s on the bit-accurate model (``unit_front.py --measure``); on the RTL and the PLL step response not built yet
     - model within 5 % at BnTs 0.005 (make measure)
   * - After an on-time and midpoint swap the timing error at the unique word could still be a quarter symbol, giving 7 % low amplitude, a noise estimate dominated by ISI and a burst EVM of -21 to -27 dB. A 128-period buffer also lost the first unique-word symbols before the peak was confirmed.
     - high
     - Two-pass acquisition with a burst buffer. Pass 1 searches at nominal timing, the fractional timing comes from the correlation peak, and pass 2 replays from just before the unique word with the interpolator phase preset.
     - every top-level case (replay compared bit for bit); EVM at 0.3125, 2.5 and 20 Msym/s on the bit-accurate model; estimator test at several timing phases not built yet
     - passes
   * - The AGC scaled the forwarded stream. A fast AGC put 5 % gain jitter on 16APSK and a slow one left the amplitude estimate at half its final value after a 6 dB step.
     - high
     - The AGC scales only the Gardner detector's input. The matched-filter output is forwarded unscaled.
     - top-level case with 16APSK bursts 6 dB apart, back to back
     - not built yet
   * - 16APSK rate 5/6 at Z = 32, one codeword per burst, 20 Msym/s. Each burst took a whole slot with one of four lane groups active, so the decoder fell behind and the input overflowed.
     - high
     - Each 32-lane group has its own sequencer, addresses and two slots and decodes codewords independently of burst boundaries.
     - throughput cases at Z = 32, 64 and 128, 16APSK 5/6, 16 iterations, no OVF
     - not built yet
   * - A head descriptor at start 1,000,000 while the counter is at 900,000, then a sync loads 2,000,000. Lateness was tested only on arrival at the head, so the head waited about 40 days.
     - high
     - The head is compared with the counter at every valid sample as a modular difference and is late whenever it lies in [1, 2^47).
     - queue proof (``make formal``, ``hhb_queue``); top-level case with sync past queued descriptors not built yet
     - proof passes
   * - Output backpressure held for 1 ms with bursts every 3,300 clocks. The full buffer dropped a start marker, so later jobs and markers no longer matched and the pipeline hung or shifted every later status by one.
     - high
     - Markers have reserved room and are never dropped. A start that cannot be taken waits and becomes late, so the queue fills and pushes are refused.
     - top-level case ``backpressure`` (m_axis stalls of 1,500 cycles every 3,000 and 30 % ready, two bursts)
     - passes
   * - The on-time and midpoint swap took effect when the request reached the timing unit, which depended on queued samples, so backpressure changed the burst's samples and broke the bit-exact match.
     - high
     - Replaced by the replay of the two-pass acquisition. The replay point is a sample index.
     - top-level case ``backpressure`` compared bit for bit at every boundary
     - passes
   * - FER at 2,000 bursts per point through the whole hub is about 38 million clocks, which does not fit the per-landing CI.
     - medium
     - FER is measured on the decoder's own testbench in Verilator with LLRs from the bit-accurate model, by a separate make target. CI runs a short version and a bit-exact whole-chain check on a few bursts.
     - ``make fer``
     - passes, 0.02 dB
   * - Burst A is mid-data when B, whose start has passed, is pushed, then C. Popping B at once cuts A off; waiting for A's end blocks forever, because A ends only at a next start. With no descriptor after A, A never ends.
     - high
     - A burst ends after its own ``LEN`` samples or at the next start. A late burst is popped only when no burst is active.
     - top-level case ``late_descriptor`` (a descriptor whose start has passed is pushed during a burst, then one more; statuses in push order)
     - passes
   * - Noiseless QPSK at BnTs 0.01. Pattern noise drives the proportional term to about 1.4 % rms, so a +/-0.5 % clamp on the loop output lowers the average gain to about 0.3 of its design value.
     - high
     - Only the integral term is clamped. The proportional term and the NCO step have range for pattern and channel noise at every supported BnTs.
     - BnTs measurement at 0.3125, 2.5 and 20 Msym/s on the bit-accurate model; on the RTL not built yet
     - model within 5 % at BnTs 0.005 (make measure)
   * - Soft reset while ``hhb_out`` offers a beat that is not accepted. Forcing TVALID low withdraws the beat, and the open burst never gets TLAST, so the receiver merges it with the next.
     - high
     - ``hhb_out`` is exempt from the soft reset. It holds the offered beat and closes the open burst with an ABORT status record and TLAST.
     - assertions of the output checker (beat held until accepted, one record per job); top-level case with a soft reset under m_axis backpressure not built yet
     - not built yet
   * - Both slots of a group decode rate 1/2 codewords. Consecutive layers of one slot share columns, and alternating slots adds no gap, so a column is read before its update is written.
     - high
     - The column-overlap stall applies whether one or both slots decode, and the budget counts a drain per layer in both cases.
     - decoder unit case ``ldpc_short`` (codewords of every Z, both slots busy, compared bit for bit with the sequential model)
     - passes

Review of the storage rework
----------------------------

The move of the deinterleaver's and the decoder's stores into SRAM macros was
reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - ``m_job_ready`` low with a burst's SOB at the head of the deinterleaver's event queue. The unit took SOB A, A's codeword, EOB A and SOB B, whose job waited in the second slot, and B's codeword in the other half made a fifth event for a queue of four.
     - medium
     - An SOB, an EOB and the symbol that completes a codeword are accepted only while the event queue has a free entry. Entries are counted from the input, so the events in the write stages hold theirs.
     - deinterleaver unit case ``dil_stall`` (bursts without gaps, 3,000-cycle stalls of both outputs), which lost a codeword and hung before the fix, and the entry assertions of the deinterleaver checker
     - passes
   * - The deinterleaver's drain selected the macro word and placed it over 128 lanes, 11 gate levels, in the cycle after the read, while the clock-to-output of the SG13G2 macro takes about 5.3 ns of the 12.5 ns cycle at the slow corner.
     - low
     - The selected macro output is registered and placed one cycle later. A codeword's last beat now leaves at most 228, 324 and 516 cycles after the start of its drain at Z = 32, 64 and 128 and C = 32, and the decoder's budget counts these figures.
     - static timing of ``make synth`` at the slow corner (macro outputs of ``hhb_dil``) and the drain-time assertion of the checker
     - assertion passes; timing see `Synthesis`
   * - Back-to-back bursts A (C = 32, Rs = 24) and B (C = 9, Rs = 85). Had the drain taken Rs and e from the fill, B's SOB would have reloaded them while A's codeword was still draining.
     - low
     - Every codeword event carries its half, ``ZSEL``, Rs and e, and the drain reads them from the event only. The design already did so, so only the chapter and the checker changed. The checker asserts that each codeword event carries the parameters of its own fill.
     - deinterleaver unit case ``dil_params`` (these bursts and four more, one codeword draining at 25 % ready while the next burst fills)
     - passes, no design change
   * - ``m_dec_tready`` low while 16 empty bursts fill the job store, then ready rises with ``m_job_ready`` low. An entry freed when its EOB left could be rewritten by the next SOB before its job was read back, so a burst left with a later burst's tag and fields, and a read lagging a write by one word hit the same word in one cycle.
     - high
     - An entry counts as used until its job has left the job register, the SOB leaves only with its job in the register, and retirement waits for the job to be passed on after the EOB. A read and a write of one entry never overlap.
     - decoder unit case ``ldpc_job_store`` (20 bursts, decoded output held for 1,500 cycles and jobs for 2,500); assertions on job tag and order and on job entries
     - passes
   * - ``m_dec_tready`` low, seven one-codeword bursts at Z = 32, five empty bursts, then a burst whose SOB takes the 32nd retirement entry. Only the SOB checked for room, so its first DATA beat or EOB made a 33rd push.
     - medium
     - Every push waits for room in the retirement queue, the EOB and the first DATA beat of a codeword as well as the SOB.
     - decoder unit case ``ldpc_retire_queue`` (the failing case, decoded output held for 30,000 cycles); assertion that no push meets a full queue
     - passes
   * - A retirement read repeated until the output took the column needed ``m_dec_tready`` to drive the address of up to 16 macros. Without that path retirement took 2 cycles per column and alignment plus retirement 103 cycles.
     - low
     - Beats pass through a beat register into a two-entry output queue. A beat is issued only while one place is kept for it, so ``m_dec_tready`` only pops the queue. Each column is read once, at two beats in three cycles, and the budget counts 31 cycles of retirement.
     - decoder unit case ``ldpc_out_queue`` (40 % ready); assertions of one read per column and of room for every beat
     - passes
   * - Rate 5/6, D = 23. The search of one slot accumulates new minima while the other slot's update still reads the update register, and the chapter listed no register for them.
     - low
     - The search's own accumulator of min1, min2, idx, S and parity (672 bits per group) is described, and S is stated to live in the accumulator and the update register only.
     - decoder unit case ``ldpc_two_slots`` (rate 5/6 codewords in both slots of every group, compared bit for bit); assertion that the update record changes at window ends only
     - passes
   * - Ports during reset. ``s_job_ready`` followed the job queue's room and ``s_cw_tready`` was high for beats of other kinds, so transfers were taken while ``rst_n`` was low or ``soft_rst`` high.
     - low
     - ``s_cw_tready``, ``s_job_ready``, ``m_dec_tvalid`` and ``m_job_valid`` are forced low while either reset is active, as the reset section states.
     - decoder unit case ``ldpc_soft_reset`` (soft reset for 40 cycles while a job and a beat are offered); assertion of closed ports in reset
     - passes
