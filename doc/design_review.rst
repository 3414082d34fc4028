Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
Each row below is a fault shown with a concrete case, the change made, and the
test or run that covers it. The status column says whether that test exists
and passes on the current revision. A status with a figure was measured on
this revision unless it says otherwise, and every other status is that of the
covering test in the run of ``make test`` that the verification chapter
reports.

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
     - top-level cases ``back_to_back`` (2.5, 10 and 2.5 Msym/s, each burst cut by the next start) and ``guard_rates`` (slow then fast and fast then slow at the 8-symbol guard, no TRUNC, every codeword decoded)
     - passes
   * - The PI gains came from the zero-delay formula while the timing loop closes through about 8 symbols of delay. Measured BnTs was 14 % to 85 % high, and a PLL at one symbol per clock could reach 12 to 16 symbols of delay and go unstable.
     - high
     - Every loop has a fixed delay in symbols, the gain calculator applies a delay correction from a model-generated table, and ``hhb_trk`` takes at most one symbol every two clocks.
     - BnTs measured on the RTL at 0.3125, 2.5 and 20 Msym/s by ``make test`` (``measure_timing.py``), and on the model by ``make measure``; top-level case ``pll_step`` (phase and frequency steps within bursts, every codeword decoded); the PLL's bandwidth is not measured
     - passes, RTL within 5.2 % at BnTs 0.01
   * - After an on-time and midpoint swap the timing error at the unique word could still be a quarter symbol, giving 7 % low amplitude, a noise estimate dominated by ISI and a burst EVM of -21 to -27 dB. A 128-period buffer also lost the first unique-word symbols before the peak was confirmed.
     - high
     - Two-pass acquisition with a burst buffer. Pass 1 searches at nominal timing, the fractional timing comes from the correlation peak, and pass 2 replays from just before the unique word with the interpolator phase preset.
     - every top-level case (replay compared bit for bit); EVM measured on the RTL at 0.3125, 2.5 and 20 Msym/s by ``make test``; estimates against the channel at several timing phases in ``carrier_offsets``, ``farrow_max``, ``apsk_ring_high`` and ``apsk_ring_low``
     - passes
   * - The AGC scaled the forwarded stream. A fast AGC put 5 % gain jitter on 16APSK and a slow one left the amplitude estimate at half its final value after a 6 dB step.
     - high
     - The AGC scales only the Gardner detector's input. The matched-filter output is forwarded unscaled.
     - top-level case ``apsk_levels`` (16APSK bursts 6 dB apart, back to back, amplitude estimates and decoding checked) and its EVM variant ``apsk_levels_evm``
     - both pass
   * - 16APSK rate 5/6 at Z = 32, one codeword per burst, 20 Msym/s. Each burst took a whole slot with one of four lane groups active, so the decoder fell behind and the input overflowed.
     - high
     - Each 32-lane group has its own sequencer, addresses and two slots and decodes codewords independently of burst boundaries.
     - decoder bench cases ``ldpc_rate56_z32``, ``ldpc_rate56_z64`` and ``ldpc_rate56_z128`` (every codeword at 16 iterations), top-level cases ``throughput_long`` and ``throughput``
     - passes
   * - A head descriptor at start 1,000,000 while the counter is at 900,000, then a sync loads 2,000,000. Lateness was tested only on arrival at the head, so the head waited about 40 days.
     - high
     - The head is compared with the counter at every valid sample as a modular difference and is late whenever it lies in [1, 2^47).
     - queue proof (``make formal``, ``hhb_queue``); top-level case ``ctl_sync_late`` (a sync past two queued descriptors, both late in order)
     - passes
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
     - ``make fer``, and its short version of 200 bursts per point in ``make test``
     - 0.02 dB at 2,000 bursts per point, measured before this revision and not run since; passes at 200 bursts per point (0.07 dB)
   * - Burst A is mid-data when B, whose start has passed, is pushed, then C. Popping B at once cuts A off; waiting for A's end blocks forever, because A ends only at a next start. With no descriptor after A, A never ends.
     - high
     - A burst ends after its own ``LEN`` samples or at the next start. A late burst is popped only when no burst is active.
     - top-level case ``late_descriptor`` (a descriptor whose start has passed is pushed during a burst, then one more; statuses in push order)
     - passes
   * - Noiseless QPSK at BnTs 0.01. Pattern noise drives the proportional term to about 1.4 % rms, so a +/-0.5 % clamp on the loop output lowers the average gain to about 0.3 of its design value.
     - high
     - Only the integral term is clamped. The proportional term and the NCO step have range for pattern and channel noise at every supported BnTs.
     - BnTs measured on the RTL at 0.3125, 2.5 and 20 Msym/s by ``make test`` (``measure_timing.py``)
     - passes, within 5.2 %
   * - Soft reset while ``hhb_out`` offers a beat that is not accepted. Forcing TVALID low withdraws the beat, and the open burst never gets TLAST, so the receiver merges it with the next.
     - high
     - ``hhb_out`` is exempt from the soft reset. It holds the offered beat and closes the open burst with an ABORT status record and TLAST.
     - assertions of the output checker (beat held until accepted, one record per job); top-level case ``ctl_resets`` (soft reset in a three-codeword burst at 70 % ready, ABORT record with TLAST, both builds)
     - passes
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
     - Beats pass through a beat register and a push register into a three-entry output queue. A beat is issued only while the two registers and the queue together hold at most two beats, so ``m_dec_tready`` only pops the queue. Each column is read once, at three beats in four cycles.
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
     - decoder unit cases ``ldpc_soft_reset`` (soft reset for 40 cycles while a job and a beat are offered) and ``ldpc_reset_mid_*`` (each reset while loading, while every slot decodes and while the output is stalled); assertion of closed ports in reset
     - passes

Review of the landed design
---------------------------

A review of the design as it had landed, and the tests written since, found
the faults below.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - The decoder's check-message memory and the deinterleaver's buffers were split into wrappers of 2,048 and 3,072 bits, so 180,224 and 147,456 bits became flops, about 25 mm2 where macros need about 5.
     - high
     - Every store over 4,096 bits is built from SG13G2 macros (`Deinterleaver`, section Storage, `Decoder`, section Memories, and the memory table of `Synthesis`). The rework had its own review, in the table above.
     - every top-level and decoder case, bit for bit; ``make synth`` lists the macros and the flops per unit
     - passes
   * - ``modcods``, 8PSK rate 3/4 at 18 dB Es/N0: the codeword failed in the model and the RTL alike. The channel model spread the noise of the following 0.3125 Msym/s burst over its +/-24-symbol pulse span, about 3 dB Es/N0 over the last 4,032 samples of the 8PSK burst.
     - high
     - The channel model keeps each burst's noise within 8 symbols of its first and last symbols. Labeling, bit order, interleaver, pilots and scaling were correct.
     - ``modcods`` (decoded bits checked), ``cw_8psk_r34``, and the sweeps ``sweep_qpsk``, ``sweep_8psk``, ``sweep_16apsk``, ``sweep_8psk_r34`` and ``sweep_8psk_r34_z128`` (every modulation, rate and Z, every depth, decoded equal to the sent bits)
     - passes
   * - The EVM and BnTs targets were measured on the bit-accurate model only, and its worst burst gave -33.3 dB. The Gardner detector's pattern noise at roll-off 0.2 set the jitter.
     - high
     - A five-tap prefilter ahead of the detector lowers its self-noise by 14.5 dB. ``make test`` measures EVM and BnTs on the RTL at 0.3125, 2.5 and 20 Msym/s.
     - ``measure_timing.py`` in ``make test`` (RTL) and ``make measure`` (model, four bursts per rate)
     - RTL passes (worst -39.3 dB of 3 bursts per rate); the model's worst of 4 bursts per rate is -37.9 dB, but over 40 bursts at each of nine rates 2 of 360 bursts of 768 data symbols are above -35 dB (worst -34.1 dB, known issue)
   * - Clipped 10 Msym/s QPSK burst with a -0.002 cycles per symbol carrier offset (``saturated``), and a frequency step of 0.002 cycles per symbol inside a burst (``pll_step``), with the PLL reset at BnTs 0.005. The PLL did not pull in the residual frequency error and slipped, so the codewords failed.
     - medium
     - ``PLL_LOOP`` resets to BnTs 0.01. BnTs 0.005 stays the better setting for low-SNR traffic with a small coarse frequency error.
     - top-level cases ``saturated`` and ``pll_step``
     - passes
   * - One-codeword 16APSK bursts at 20 Msym/s with a 128-symbol unique word, back to back at the 8-symbol guard. Pass 2 reads 0.54 buffered samples per clock because the read engine waits for the timing loop, while 0.83 are needed to clear the search backlog, so the burst buffer fills and drops samples.
     - high
     - The loop latency is 17 clocks (interpolator in power form in 4 clocks, shorter matched-filter, AGC and PI pipelines, the step used in the clock it arrives), so pass 2 reads up to 15 samples in 17 clocks at rf = 1 (`Timing recovery`, section Throughput). The loop delay and gains are unchanged.
     - top-level cases ``throughput`` and ``throughput_search64`` (the widest search window), ``measure_timing.py``
     - passes (0.88 samples per clock, buffer peak 390 and 519 samples)
   * - The APB master of the testbench read PSLVERR half a cycle after the edge that completes the transfer, so the 16th push read the queue-full error of the next access.
     - low
     - The master takes the response 1 ns into the access phase.
     - ``sweep_8psk_r34`` (16 pushes before the first sample) and ``ctl_registers``
     - passes
   * - A 16-symbol unique word at 12 dB Es/N0: 17.5 % of QPSK bursts slipped the PLL, because every lag of the frequency estimate dropped the first N symbols of the word.
     - medium
     - Lags m and N+1-m sum over equal symbol ranges starting at max(m, N+1-m), so short words use nearly all their symbol pairs (`Acquisition`, section Frequency).
     - ``front_estimates`` bit for bit, ``make measure`` (``--measure-acq frequency``)
     - passes, 5 % of bursts still slip (listed known issue)
   * - An 8-symbol unique word after 6 random symbols: 45 % of the answers landed on the random symbols ahead of the word.
     - medium
     - The peak confirmation span is at least 32 samples, so a crossing ahead of a short word gives way to the word's own peak.
     - ``front_short``, ``front_edges``, ``modcods``, ``make measure`` (``--measure-acq detection``)
     - passes, 0 of 40
   * - The timing bias table was built from the squared pulse shape only, so 128-symbol words read 0.0076 symbol rms and the model's worst burst at 0.3125 Msym/s gave -33.7 dB.
     - low
     - The table is built from the mean correlation shape, which includes the term of the neighbouring symbols.
     - ``make measure`` (``--measure-acq timing`` and the EVM bursts)
     - 0.0049 symbol at 128 symbols over 640 random words; EVM as in the row of the prefilter above
   * - 16APSK at 10 Msym/s, timing phase 0.5, no noise (``apsk_levels_evm``): the first timing-detector outputs after the AGC start mix zero-gain and gained samples in the prefilter window (one output of 66,093 against about 3,000 in tracking), which moves the timing by 0.05 symbol for about 200 symbols and gives -29.6 dB EVM. QPSK at seven rates and both clock offsets (``ver_evm_rates``) shows the same kick.
     - high
     - The detector output is held at zero until symbol s0 + 2, the first whose prefilter window holds only gained samples (`Timing recovery`, section AGC).
     - ``apsk_levels_evm``, ``apsk_evm_phases``, ``ver_evm_rates``
     - passes (worst -38.5, -38.4 and -37.2 dB)
   * - 8PSK rate 3/4 at 18 dB with a frequency step of 0.002 cycles per symbol at the reset PLL bandwidth: the codeword fails although the tracked frequency ends correct. The peak phase error of the step response is about 19 degrees against the 22.5-degree decision boundary.
     - medium
     - None in the loop. The tracking chapter states that the step pull-in holds for QPSK and 16APSK only.
     - ``ver_pll_step_8psk``
     - fails, known issue
   * - The missing-word case compared streams only: the NO_UW status, the absence of forwarded symbols and the decoding of the next burst were never checked.
     - medium
     - Checks ``no_uw`` and ``status`` compare the status record and the stream with the specification.
     - ``ver_no_uw``, ``ver_trunc``
     - passes

Review of the descriptor queue in a macro
-----------------------------------------

The move of the descriptor queue from flops into one 2P 256x32 macro, and the rework of the timing loop for pass-2 throughput, were reviewed from the specification alone. The rows of the review, and those of the queue design itself, follow.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
     - Status
   * - Ten staging words are copied into the macro per push, with pushes possible every other cycle, through one 32-bit write port.
     - high
     - A PUSH waits until the store of the previous push ends, and a write to DESCk waits until word k of it is stored (`Interface`, section Registers).
     - checker bounds on the wait, queue proof, ``apb_wait_push``, ``apb_wait_desc9``, ``apb_wait_full`` (every APB access's wait checked against the rule)
     - passes
   * - Late pops every other sample need a 320-bit record every two cycles from one 32-bit read port.
     - high
     - Head and next records in registers, a 10-cycle load for the entries behind, and an unloaded entry counts as absent (`Control`, section Storage).
     - ``ctl_registers`` (16 late bursts), ``ctl_sync_late``, ``apb_wait_late``, queue proof
     - passes
   * - An entry moved behind the head while its own push is still being stored could read words not yet written.
     - high
     - The store writes word j at push + 1 + j and the load reads it at pop + 2 + j at the earliest.
     - queue proof invariant
     - passes
   * - L1 to L4 past their start, then X starting 30 samples later: L4's load waits for L3's, X's for L4's, and X is popped late although its start is 16 cycles after L3's pop, which the stated 14-cycle rule calls on time.
     - medium
     - The specification states the full rule: an entry is seen from cycle max(a + 14, start of the previous load + 10). The checker predicts every load cycle.
     - ``ctl_late_chain``, checker load-time assertions
     - passes
   * - The load start was stated as the last read cycle of the running load, which would put two reads on the port in one cycle.
     - low
     - The text says the cycle after the last read, as the logic does.
     - checker load-time assertions
     - passes
   * - A push in the first cycles after ``rst_n`` with START = 100 ran with every loop gain at zero, because the gain registers reset to zero until the first calculation ended.
     - low
     - The gain registers reset to the gains of the reset settings, from the generator of the correction tables.
     - checker assertion that the first calculation keeps them, in every Verilator case; ``ctl_gains_after_reset`` (pushes in the first cycles after ``rst_n`` at the start of the run and in mid-traffic, and after a soft reset, both builds)
     - passes
   * - The AGC loop delay of 8 symbols gave 1.17 to 1.95 times the programmed bandwidth from BnTs 0.005 to 0.02 and an unstable loop above about 0.05, within the supported range of 0.06.
     - medium
     - A delay correction table on the AGC gain, and the supported AGC range capped at 0.03.
     - every bit-exact case, ``measure_timing.py``
     - passes (bandwidth within 3 % in the generator's loop model, no make target measures it)
   * - Soft reset during a store, a refused PUSH, the issue state after a soft reset, the spacing of late pops and the gain calculation bound were stated differently or not at all.
     - low
     - One rule each in the control and interface chapters: the store is abandoned in the first soft-reset cycle, a refused PUSH waits and starts no store, the issue state is cleared, late pops follow 3, 11 and then 10 cycles apart, and the new gains are seen at most 380 cycles after the last start.
     - checker assertions, ``ctl_resets``, ``ctl_registers``, ``ctl_late_chain``
     - passes
   * - The timing correction table is computed from a loop in which the whole correction moves the on-time interpolant of symbol k + D and the integral includes the current error, while the specified loop moves it by half and adds the error later. The bandwidth comes out 1 to 3 % high at BnTs 0.01 and damping 0.707, 5 to 9 % at 0.02, and 34 to 42 % at damping 0.5 and BnTs 0.02.
     - medium
     - The table is computed from the pass-2 loop (detector weights through the matched filter and prefilter, half steps, the integral read before its update), and K2 takes the square of the factor so that the damping is kept. The loop-model bandwidth is within 5.9 % over the supported range.
     - ``measure_timing.py`` in ``make test`` (reset setting, and BnTs 0.02 with damping 0.5) and in ``make measure`` (BnTs 0.002, 0.01 and 0.02 by damping 0.5, 0.707 and 1.0), ``ver_bnts_*``
     - 20 Msym/s within 10 % at every setting; 2.5 Msym/s at BnTs 0.002 and 0.3125 Msym/s at BnTs 0.01 and 0.02 miss, listed known issues
   * - The pass-2 rate was stated as 16 interpolants in 18 clocks, but the windows overlap by 14 interpolants.
     - low
     - The text states 15 in 17 clocks (0.88 per clock).
     - ``throughput`` (699 interpolants in 791 clocks)
     - passes
   * - A wide search window at 20 Msym/s could delay the answer of the search enough that the backlog exceeds what 0.88 samples per clock clears.
     - high if confirmed
     - Measured, not confirmed: with SEARCH = 64 the back-to-back one-codeword bursts keep the buffer at 519 of 1,024 samples.
     - ``throughput_search64``
     - passes
   * - No top-level case made an APB write wait for the store, so PREADY timing was covered by the checker and the proof only.
     - medium
     - The testbench's APB master checks the wait of every access against the store rule.
     - ``apb_wait_push``, ``apb_wait_desc9``, ``apb_wait_full``, ``apb_wait_late``
     - passes
   * - The correlator's delay-line macro fed the moving-sum adders of the window energy directly. Its clock-to-output of about 5.3 ns and two 32-bit adders left +1.00 ns before placement, the worst path of the hub, which wires would take.
     - medium
     - The read is issued one stage early and its data registered, so the adders start from a flop and no latency changes.
     - ``make synth SYNTH_TOP=hhb_acq`` (worst slack +1.59 ns, no path from the macro among the worst endpoints); unit bench of ``hhb_acq`` in both simulators and ``short_qpsk``, bit exact
     - passes
   * - Two descriptors whose starts lie two samples apart. ``hhb_rsmp`` takes no job in the two cycles after one, so the design reported the second burst LATE, while the reference model started it.
     - medium
     - Starts must lie at least three samples apart. ``hhb_ctl`` makes no offer in the two samples after an offer, and the model follows the same rule, so such a descriptor is popped late in both.
     - ``apb_wait_close_starts``
     - passes
   * - The demapper and the angle CORDIC of ``hhb_trk`` take two clocks per symbol on shared stages, but an EOB can follow the last data symbol in the next clock and zero beats of a truncated burst come one per clock, so a beat could meet the second half of the symbol ahead of it.
     - high
     - Markers and zero beats use no shared stage and keep their place in a beat pipeline of the same latency. Only symbols, which the input takes at most every second clock, enter the stages.
     - ``trunc_burst``, ``ver_trunc``, every bit-exact case, and checker assertions that no two symbols reach the demapper or the CORDIC in consecutive clocks
     - passes
   * - With one multiply-divide unit for all loops, a loop write that arrives while the unit serves the AGC steps restarts the timing steps, while the AGC sequencer still waits for its answer and could take a result of the timing steps as its own.
     - medium
     - The restart cancels the AGC sequencer, the unit's operands and its done pulse are switched to the sequencer of the current loop only, and a step takes a done pulse only after it has issued its own operation.
     - ``ctl_registers`` (restart during the timing steps), ``ctl_gain_restart_pll`` and ``ctl_gain_restart_agc`` (a loop write 250 and 355 cycles into a calculation, ``GAIN_BUSY`` read just before it, the gains of the next bursts against the model)
     - passes
   * - A calculation now takes up to 380 cycles instead of 165, so a burst that starts within 380 cycles of a loop write takes the previous gains.
     - low
     - None. The calculation runs once per register write, and the interface chapter states the bound and that a burst takes the gains of the last finished calculation, never a mixture.
     - ``ctl_registers``, ``ctl_gains_after_reset`` (STATUS.GAIN_BUSY read after the stated bound)
     - passes
   * - ``hhb_tim`` took 151,451 cells in ``make synth``. Its Farrow branches were fitted in powers of mu, where no branch is symmetric, so every branch filter ran eight full products with 20-bit coefficients. The matched-filter taps had 18 bits, and the AGC and the detector had a multiplier for every product although a symbol leaves them at least two clocks.
     - medium
     - The branches are fitted in powers of mu - 1/2 with even branches symmetric and odd ones antisymmetric, folded with pre-adders and held in 15 bits (worst interpolation error -47.6 dB as before). The matched-filter taps have 14 bits (ISI -65.2 dB). The AGC squarers, the AGC loop multiplier, the detector products and the loop gains each serve two products of a symbol. The unit takes 111,195 cells.
     - timing unit bench, ``measure_timing.py``, ``throughput``, ``throughput_search64``, ``ver_evm_rates``, ``ver_bnts_*``
     - passes
   * - The decoder (131,883 cells) is larger than one layout run of the OpenROAD flow can finish in five hours, while its four 32-lane groups are identical.
     - low
     - The 32-lane group is a module of its own (``hhb_ldpc_group``), instantiated four times by ``hhb_ldpc_core``, so the layout hardens it once. The logic is unchanged and instance paths gain ``u_group``.
     - ``ldpc_short`` and every decoder case, bit exact in both simulators; ``make pnr BLOCK=hhb_ldpc_group``
     - passes; the group's layout has not finished
   * - The job store of the decoder wrote 16 words of 32 bits per job, although the job record into the decoder is 129 bits and its onward part 117, so a job took 16 cycles of the store where 4 would do.
     - low
     - The store writes and reads four words per job in one 2P 64 x 32 macro, so the next start of codeword waits 4 cycles.
     - ``ldpc_job_store``, ``ldpc_two_slots``, the six ``ldpc_reset_mid_*`` cases, ``ldpc_short`` in both simulators; the wait itself is not measured by a case
     - passes
   * - A hub that leaves ``UW_THR`` at zero takes ``UW_THRESHOLD`` at each burst's start, and a register write cannot be timed between two starts of a full queue.
     - low
     - A descriptor's ``UW_THR`` sets the threshold per burst, and the acquisition chapter gives the value per word length. The register serves only hubs with one word length.
     - ``uw_thr_desc``
     - passes
   * - ``hhb_ctl`` built ``m_smp_sob`` and ``m_smp_eob`` from ``m_job_ready`` in the same cycle, so a ready input reached the sample outputs. At its floorplan this missed the port budgets by 5.46 ns, and in the chip it was a path through two units in one clock.
     - high
     - ``hhb_rsmp`` raises its job ready a cycle ahead. ``hhb_ctl`` and ``hhb_rsmp`` both register it together with the job-queue ready of ``hhb_tim`` and decide the transfer from those registers, so no ready input reaches an output of either unit. A job offered with the first sample after an R = 1 burst that ends by its length is refused while the shadow copy still finishes an earlier burst.
     - ``make ports SYNTH_TOP=hhb_ctl`` and ``SYNTH_TOP=hhb_rsmp`` (no path from a ready input to an output); checker assertions ``a_take_needs_ready``, ``a_pop_is_transfer`` and ``a_offer_spacing`` in every case; ``short_qpsk``, ``back_to_back``, ``guard_rates``, ``late_descriptor``, ``ctl_late_chain``, ``ctl_resets``, ``apb_wait_close_starts``, ``throughput``
     - passes; ``hhb_ctl`` not laid out again
   * - The correlator of ``hhb_acq`` reset and cleared all four registers of each of its 127 taps (about 16,000 flops), and the estimator cleared its eight-symbol history at every burst.
     - low
     - The taps are neither reset nor cleared. The tap of the first word symbol ignores the partial sum behind it, and the correlation is forced to zero before sample 2(L - 2) and for one-symbol words, so no output reads a tap from before the burst. The lag sum reads only lags up to the symbol index, so the history needs no clear. ``hhb_acq`` fell from 196,800 to 166,325 cells (``make synth SYNTH_TOP=hhb_acq``).
     - ``cov_uw_lengths`` (a one-symbol word, and a 63-symbol word after a 127-symbol one), ``random_init``, ``random_init_seed7``, ``front_short`` and ``short_qpsk`` in Icarus from unknown tap values, ``front_estimates``, ``front_rates``
     - passes
   * - The matched-filter delay line of ``hhb_tim``, the CIC integrators of ``hhb_rsmp`` and the decoder's beat and result registers were reset although no output reads them before they are written.
     - low
     - Their resets are removed. A pass starts 12 interpolants ahead of its first output, a start or a load writes every integrator before a step, and the decoder's data registers are read only under their valid.
     - ``short_qpsk`` in Icarus from unknown values, timing unit bench, ``front_short``, ``cov_rsmp_flush``, every ``ldpc_*`` case; ``make gls`` of these units not run
     - passes
   * - The specification gave no bound on holding ``m_axis`` and no rule for the records of bursts that lose input samples while it is held.
     - medium
     - The output chapter (section Holding m_axis) gives per rate the hold that never drops a sample and the hold after which back-to-back bursts always drop one, derived from the storage sizes, and the flags of the records affected.
     - ``bp_hold_inside_20``, ``bp_hold_inside_2_5``, ``bp_hold_past_20`` in ``make test``; ``bp_hold_inside_0_3125``, ``bp_hold_past_2_5`` in ``make regress``; ``cov_trk_held``
     - passes; outcomes between the two bounds depend on unit timing that neither the specification nor the model states
   * - The register table of the control chapter gave 4692 as the reset value of ``TIM_K2``, where the generated table, the model and the RTL hold 4693.
     - low
     - The table gives 4693.
     - ``ctl_registers``, ``ctl_resets``
     - passes
   * - At 0.3125 Msym/s the timing-loop BnTs read +10.8 to +112 % at BnTs 0.01 and 0.02 on four rate-step pairs of one seed. A double-precision timing recovery written from the timing chapter reads the same figures within 3.9 % of the programmed value on the same front-end output, the misreading moves to 20 Msym/s when the seeds of the two rates are exchanged, and 16 pairs read within 10 % at both rates. The interpolator's ratio above 2 is not the cause.
     - medium
     - The measurement, not the loop, was at fault: four pairs of one seed are too few for a 10 % figure. The next row but one gives the measurement now used.
     - ``measure_fl_timing.py`` (double-precision loop beside the bit-accurate model, seeds exchanged, 16 pairs, ideal and committed coefficients)
     - run on this revision
   * - At Farrow ratios just above 2 and just below 1 with 900 ppm clock offsets (``farrow_above_two``, ``farrow_below_one``), the recovered-symbol EVM is -33.9 and -32.6 dB. The loss lies in the first 250 to 350 symbols while the loop pulls in from a zero integral, and every later 64-symbol block reads below -40 dB through four to six phase wraps. The double-precision loop gives -34.0 and -32.5 dB on the same samples.
     - low
     - None. The requirement's EVM figure is at 200 ppm, where both ratios pass (``farrow_above_two_200`` -45.2 dB, ``farrow_below_one_200`` -46.5 dB). A preset of the integral from an estimate of the rate offset would shorten the pull-in.
     - ``farrow_above_two``, ``farrow_below_one`` (known issues), ``farrow_above_two_200``, ``farrow_below_one_200``, all in ``make regress``
     - known issues at 900 ppm, pass at 200 ppm
   * - The timing-loop BnTs figure came from four rate-step pairs per setting with a fit window of 1,100 symbols. The Gardner detector's gain over a step response depends on the data pattern, so on random data single pairs read 0.014 to 0.041 at a programmed 0.02 and groups of four read -17 to +29 %. BnTs 0.02 at damping 0.5 read +65.8 % at 0.3125 Msym/s and BnTs 0.002 read -10.6 to -15.0 % at 2.5 Msym/s, in the model and the RTL alike.
     - medium
     - The offset now switches between +/-500 ppm and zero every ceil(6 / BnTs) symbols, the fit models the whole rate pattern, each setting takes enough pairs to hold 28,000 symbols after the steps (25 pairs at BnTs 0.01 and 0.02, 9 pairs of 10 codewords at 0.002), and a check fails when the fit reads the linearized loop's own bandwidth more than 5 % off. No change of the loop, model or RTL.
     - ``make test`` (``measure_timing.py``, BnTs 0.01 and 0.02 with damping 0.5 at three rates), ``make measure`` (grid)
     - passes in ``make test``; grid within 10 % except BnTs 0.002, damping 1.0 at 2.5 Msym/s (-10.8 %, known issue)
   * - The timing chapter left four points to the model: the order of the integral update in the PI stage, the last detector output of the end-of-burst rule, the end-of-burst delay and the symbol on which a correction's move is centred.
     - low
     - The chapter states each exactly (section PI loop filter and NCO step), and the model already followed the statements.
     - timing unit bench, every top-level case (bit exact against the model)
     - passes
   * - The range of interpolation ratios that the interpolator and the read engine support was not stated, and no case ran at a ratio beyond either end of the rate plan.
     - low
     - The timing chapter (section Supported ratios) gives steps from 2^23 to 3 x 2^24, a ratio of 0.5 to 3, with integer advances of 0 to 3 buffered samples. Ratio bursts at 200 ppm beyond both ends run in ``make test`` with mu wrapping about three times a burst.
     - ``make test`` (``measure_timing.py`` ratio bursts, bit exact, EVM at or below -35 dB, mean timing error from symbol 400 at most 0.01 symbol); ``farrow_above_two_200`` and ``farrow_below_one_200`` at the top level in ``make regress``
     - passes
   * - ``make pnr BLOCK=hhb_dil``, first attempt: the reset inputs reached ``m_job_valid`` and ``m_cw_tvalid`` through the buffer tree that resets about 1,600 flops, and missed the valids' budget by 0.39 ns.
     - high
     - The valid outputs are gated by the reset inputs alone, the other registers are reset from a flop one cycle after the reset inputs, and the readies stay low for that cycle (`Deinterleaver`, section Resets). A pin group places the reset inputs beside the outputs they reach.
     - ``make pnr BLOCK=hhb_dil`` second attempt (+0.20 ns on these paths after global routing), ``make gls BLOCK=hhb_dil``, deinterleaver unit bench, ``short_qpsk``, ``ctl_resets``, ``random_init``
     - passes on these paths
   * - ``make pnr BLOCK=hhb_dil``, second attempt: ``s_llr_tkind`` to ``s_llr_tready`` misses by 0.60 ns after global routing, because the ready logic is combinational from the kind input and was placed about 350 um from the pins.
     - high
     - The ready of each beat kind comes from a register loaded from the next state of the fill logic, so only the select by ``s_llr_tkind`` and the reset gate sit between the pins. Before placement the path reads 0.746 ns against 0.701 ns, because the netlist is not resized, and the layout has not been run again.
     - ``make ports SYNTH_TOP=hhb_dil``; checker assertion ``a_ready_rule`` (the registered ready equals the former rule in every cycle) in the deinterleaver unit bench and the top-level cases; ``make pnr BLOCK=hhb_dil`` not run since
     - passes in simulation; layout open
   * - ``make pnr BLOCK=hhb_ldpc_group``: ``degree_max`` has no register between ``win_parity`` and the output, and ``hd_data`` comes straight from the posterior macros, so the block misses its port budgets by 4.52 ns at the clock tree while its register-to-register paths meet timing.
     - high
     - Every output of the group leaves a flop. ``hd_data`` is registered in the group, ``degree_max`` is registered at the window start and taken in the window's second count, where no window can end, and ``ok``, ``slot_idle`` and ``slot_done`` are loaded from the next values of their sources. The stop decision over the groups of a codeword moved into the groups (input ``peer_ok``), so no path runs from a group input to a group output (`Decoder`, section Lane groups and slots).
     - ``make ports SYNTH_TOP=hhb_ldpc_group`` (no port-to-port path); decoder bench ``ldpc_*`` cases and ``ldpc_reset_mid_*``, ``make formal`` (``hhb_ldpc:prove``, ``hhb_ldpc:cover``), ``short_qpsk``; ``make pnr BLOCK=hhb_ldpc_group``
     - passes in simulation and before placement; layout in the synthesis chapter
   * - ``make gls BLOCK=hhb_ldpc_group`` failed on X in group data outputs that hold unwritten macro words or unreset slot parameters until a slot's first codeword.
     - low
     - None in the design, because no receiver reads these outputs for a slot that holds no codeword. The netlist shell checks the slot outputs while their slot holds a codeword, and leaves the window outputs to the decoder bench, which compares every output beat.
     - ``make gls BLOCK=hhb_ldpc_group``
     - passes
   * - ``rst_n`` and ``soft_rst`` reached ``m_smp_tvalid`` of ``hhb_rsmp`` in 0.86 ns before placement, over the 0.625 ns budget of a reset-to-valid path, because the valids were gated by the net that resets the whole unit.
     - medium
     - As in ``hhb_dil``: the registers are reset from a flop of the reset inputs, ``m_smp_tvalid`` and ``m_job_valid`` come straight from flops cleared in the first reset cycle with no gate from the reset inputs, no job is taken until that flop falls, and the job ready is loaded for an empty unit in the cycle after reset, so the handshake with ``hhb_ctl`` keeps its timing (`Front end`, section Resets).
     - ``make ports SYNTH_TOP=hhb_rsmp`` (no input reaches an output); checker assertions ``a_quiet_in_reset``, ``a_valid_in_reset``, ``a_ready_low_after_reset``, ``a_idle_after_reset``; the top-level reset rules; ``reset_*``, ``stress_*reset*``, ``ctl_resets``, ``random_init*``, ``short_qpsk`` in both builds
     - passes
   * - The reset inputs reached the valid outputs of ``hhb_tim``, ``hhb_acq``, ``hhb_trk`` and ``hhb_ldpc`` (and ``busy`` of ``hhb_acq``) in 0.64 to 0.99 ns before placement, over the 0.625 ns budget, through the gates that also reset each unit.
     - medium
     - The four units use the reset split of ``hhb_dil`` and ``hhb_rsmp`` (``hhb_rst_port``): the valids come straight from flops cleared in the first reset cycle, the other registers are reset from a flop a cycle later, and the readies stay low for that cycle. ``busy`` follows the registered reset. Each unit chapter states the rule in its section Resets.
     - ``make ports`` per unit (no path from a reset input to a valid or ``busy`` output of ``hhb_tim``, ``hhb_acq``, ``hhb_trk`` or ``hhb_ldpc``); checker assertions of valids low from the second reset cycle and of quiet readies; the top-level reset rules; ``reset_*``, ``ctl_resets``, ``random_init*``, ``ldpc_reset_*``, ``short_qpsk``, unit benches
     - passes
   * - ``hhb_tim`` (about 151,000 cells in the flow) and ``hhb_acq`` (its correlator alone 114,207 cells in ``make synth``) were over the size of one hardened block.
     - medium
     - ``hhb_tim`` is split where the read engine hands its tokens to the interpolator: the interpolator and the matched filter form ``hhb_tim_filter`` (52,639 cells), whose inputs come from flops of ``hhb_tim`` and end at flops of the block, and whose outputs leave flops. The interpolator registers the window and mu at its input and takes five clocks, the matched filter pre-adds and multiplies in one stage and takes two, so the block still takes seven clocks and the timing loop 17. The real and imaginary tap chains of the correlator are two instances of ``hhb_acq_corr_taps`` (52,894 cells each) with register inputs and a register output, and the estimator stays in the rest of ``hhb_acq`` with the register that drives its word length (`Synthesis`, section Partition).
     - ``make synth`` and ``make ports`` of each block (no port-to-port path); timing and acquisition unit benches, ``short_qpsk``, ``throughput``, ``throughput_search64``, ``farrow_*``, ``ver_evm_rates``, acquisition cases, mutants of both units
     - passes before placement; layout of the sub-blocks in the synthesis chapter, the rests of both units not laid out
   * - ``make pnr BLOCK=hhb_ctl``: ``soft_rst`` left the block at 1.85 ns after global routing against a budget of 1.25 ns, because the block's own clock tree took 1.17 ns of it.
     - medium
     - The soft reset's budget from its flop in ``hhb_ctl`` to the pin is 20 % of the period, its tree across the die 10 %, so it still arrives with ``rst_n`` at 30 % (`Synthesis`, section Port budgets).
     - ``make pnr BLOCK=hhb_ctl``
     - layout in the synthesis chapter
   * - A block inside a unit (``hhb_tim_filter``, ``hhb_acq_corr_taps``) has no ``rst_n`` or ``soft_rst`` port, and the pin script's path search from an empty port list stopped the flow. ``make synth`` of such a block failed on an empty memory list.
     - low
     - The pin script forms the reset pin group only where reset inputs exist, and the memory list ends with its count.
     - ``make pnr BLOCK=hhb_tim_filter``; ``make synth SYNTH_TOP=hhb_out``
     - passes
   * - ``hhb_out`` kept ``m_axis_tvalid`` high in the first cycle of ``rst_n``, against the Interface chapter (section Resets). With a one-cycle ``rst_n`` and TREADY high, the receiver took one word of a burst that the reset then dropped, without TLAST.
     - high
     - ``m_axis_tvalid`` is gated by ``rst_n``, a chip-boundary path with 5 ns between its budgets. ``status_valid`` is not gated, because ``hhb_ctl`` counts no status while ``rst_n`` is low and a first layout run that gated it missed the reset-to-valid budget by 0.155 ns after global routing (`Output`, section Resets).
     - ``reset_axis_first_cycle`` (a one-cycle ``rst_n`` while a beat is offered, reset-rule checker at level 2), ``reset_rst_n_20``, ``bp_hold_inside_20``, ``short_qpsk``; ``make pnr BLOCK=hhb_out``
     - passes in simulation; layout in the synthesis chapter
   * - The Interface chapter dropped without status every burst whose output had not begun, while the Output chapter closes with an ``ABORT`` record every burst whose start marker ``hhb_out`` has taken, also with no word sent.
     - low
     - The Interface chapter (section Resets) now gives the Output chapter's rule. The design already followed it.
     - ``reset_soft_*`` cases, whose expected records from the model include ``ABORT`` records of bursts with no word sent
     - passes
   * - ``make pnr BLOCK=hhb_dil``, third attempt: ``soft_rst`` to ``s_llr_tready`` misses by 0.19 ns after global routing, through a chain of single buffers that the repair placed on a net shared with registers of the block.
     - medium
     - Not fixed in this revision. The minimum input delay of 0.3 ns does not count the driving block's clock tree, so every input path to a register gets about 1 ns of hold delay, which can land on a net shared with a port-to-port path. A minimum input delay that counts the driving block's clock tree is the change to make (`Synthesis`, section Results).
     - ``make pnr BLOCK=hhb_dil``
     - open, listed after three attempts
   * - ``make pnr BLOCK=hhb_rsmp``, first attempt: global routing fails on congestion, with 597 of its 676 overflows on Metal4 and Metal5 beside the two 2P macros.
     - medium
     - Not fixed in this revision. The macros need more room than the 20 um halo that every block shares.
     - ``make pnr BLOCK=hhb_rsmp``
     - open
   * - The test runner dropped a case that was named in full but belongs to another suite or to ``make regress``, with no message, so a named check could silently not run.
     - low
     - A case named in full that the run does not take is reported as a failure.
     - ``run.py --case`` with a unit-bench case name
     - passes
   * - While the job queue of ``hhb_acq`` is full, ``hhb_tim`` offers the next job with ``m_job_ready`` low. A sample dropped at the burst buffer, or the burst's end marker reaching the head of the marker FIFO, changed the ``OVF`` bit of ``m_job_data`` while ``m_job_valid`` stayed high (hub build with a decoder backlog at 20 Msym/s, soft build with ``m_axis`` held). The status records were right.
     - medium
     - ``OVF`` is fixed in the first cycle of the offer and held with the rest of the job until the transfer. A later drop reaches the status through the result record (`Timing recovery`, section Jobs). Every other job and result port was read for fields formed from live state while offered, and none was found.
     - timing unit-bench case ``front_job_hold``, top-level cases ``decoder_backlog_20`` (hub) and ``bp_hold_repeat_20`` (soft), each of which fails on the previous design on ``job_stable``
     - passes
   * - A status record begun before a soft reset and accepted 64 or more cycles after the ``CTRL.SOFT_RESET`` write, with ``m_axis_tready`` low. The design finishes the record as the Output chapter (section Resets) states, but the output checker cleared its record counts during the soft reset and then counted the record's word 0, so ``a_record_has_job`` fired.
     - low
     - The checker keeps the records begun and not yet sent across the soft reset.
     - ``out_soft_reset_record`` (hub and soft)
     - passes
   * - A push that lands as the entry behind a head that a pop has just moved and that is still being read from the queue macro. The design loads the entry from the staging words as the Control chapter (section Storage) states, but the queue checker's ``a_next_exists`` also required a loaded head.
     - low
     - The property requires only that the entry exists. The cover property ``c_next_before_head`` counts the cycles in which the entry behind is loaded and the head is not.
     - ``ctl_push_behind_head`` (hub and soft)
     - passes
   * - The hold rule of the job ports was asserted on the sending side only at the job inputs of ``hhb_tim``, ``hhb_dil`` and ``hhb_out`` and at the answer input of ``hhb_tim``.
     - low
     - Receiving-side hold assertions added, so every job and result port except the control unit's is checked at both ends.
     - ``short_qpsk``, ``back_to_back``, ``throughput``, ``bp_hold_past_20``, ``front_short``, ``dil_stall``
     - passes
   * - The Tracking chapter (section Loop bandwidth) promised the pull-in of a 0.002 cycles per symbol step for 16APSK at the reset PLL setting, while its own peak phase error for that step (about 19 degrees) passes the 15 degrees to the decision boundary of the outer ring.
     - medium
     - The chapter limits 16APSK to steps up to 0.001 cycles per symbol without noise, says that with noise the loop slips on these steps and on smaller ones, and states the clipping level and offsets for which the pull-in holds.
     - none for 16APSK steps (known issue)
     - open
   * - The Acquisition chapter (section Fractional timing) met 0.01 symbol from 48-symbol words on 40 bursts, which hold too few of the outliers that random words produce.
     - low
     - The table is taken over 640 random words, and the supported range of the 0.01 figure starts at 64 symbols.
     - ``make measure`` (``--measure-acq timing``)
     - 0.0088 symbol at 64 symbols, 0.0105 at 48 (known issue)
   * - The Interface chapter gave the counters the access RC, and every 128-bit unique word was legal, although a word with all symbols equal or a sign change at every symbol gives the differential correlator no timing peak.
     - low
     - The counters read "RO, a write clears". The Descriptor section requires a distinct autocorrelation peak and excludes those words.
     - document change only
     - closed
   * - The Decoder chapter (section Cycle budget) promised only 16APSK rate 5/6 at 16 iterations, and said nothing of the other codes, of which 16APSK rate 1/2 at 16 iterations falls behind at 20 Msym/s.
     - medium
     - The chapter gives the largest iteration limit that keeps up for every modulation and rate, and states that traffic beyond it drops samples with OVF.
     - decoder-bench cases ``ldpc_limit_*`` (each table entry at its limit within the cycle budget)
     - passes
   * - Noise white over the 80 MHz input folds onto the band through the Farrow interpolator, which has no filter ahead of it, and the Front end chapter did not say which input band is expected.
     - medium
     - The Front end chapter (section Response) requires an input band-limited to the carrier and gives the SNR loss of white noise against rf.
     - ``make measure`` (``--measure-acq band``)
     - 0.65 dB at rf 1.7, 1.82 dB at rf 2.0 with white noise (known issue)
   * - The EVM figures named no burst length, while the timing loop pulls in from a zero integral at the start of every burst, so short bursts at 200 ppm can miss -35 dB.
     - medium
     - Every EVM figure names its burst length and the symbols it is taken over. The model measures 40 bursts at each of nine rates.
     - ``make measure`` (EVM lines over nine rates)
     - 11 of 360 bursts of 384 data symbols above -35 dB (known issue)
   * - Mutant M29 (the status record's OVF flag, ``||`` changed to ``&&``) was waived because no bit-exact case was thought to hold a dropped sample, although ``bp_hold_past_20`` drops samples and a decoder backlog at 20 Msym/s drops samples after the timing unit has passed the job.
     - low
     - The row names ``decoder_backlog_20``, whose OVF of one burst comes from the timing unit's result record alone. ``bp_hold_past_20`` does not kill it, because every burst with OVF there already has the flag in its job.
     - ``make mutants`` (row M29)
     - killed
   * - The FER target was measured on the decoder alone, on symbol-spaced LLRs with ideal timing, carrier and amplitude, while the requirement is a receiver figure. Through the whole chain, QPSK 1/2 at Z = 128 gives FER 0.030 at 6.0 dB and 0.25 at 7.0 dB, against 0.014 and 0.0015 for the floating-point chain.
     - high
     - ``make fer`` measures the receiver on sampled bursts against a floating-point model of the same chain and states every burst condition (`Verification`, section FER target). The loss lay in the fixed-point decoder on the large LLRs of high Es/N0, fixed by the bound on check messages in the row below.
     - ``make fer``
     - passes, 6.29 dB against 6.28 dB
   * - Decoder alone, QPSK 1/2 at Z = 128: 56 of 200 codewords failed at 7 dB and 8 at 8 dB, none in the floating-point decoder. Posteriors saturate at 127 while check messages reached 127, so the layered update subtracted a large old message from a clipped posterior, and reliable bits lost their magnitude or changed sign.
     - high
     - Check-message magnitudes are limited to 31 where the offset is applied, in the design and the bit-accurate model (`Decoder`, section Values and saturation). The threshold at FER 1e-2 is unchanged.
     - decoder-bench case ``ldpc_high_snr`` (fails with 40 of 200 codewords wrong without the limit), ``make fer``
     - passes
   * - ``make pnr`` exited 0 on a run with negative slack or KLayout violations: the figures script read only slow-corner setup and fast-corner hold and failed only on a missing report, the DRC script passed whatever the deck found, and nothing counted unrouted nets.
     - medium
     - The figures script reads all four slacks and fails, naming the check, on negative setup or hold at either corner, router DRC, unrouted nets counted in the final DEF, and KLayout violations outside the minimum global densities left to chip level (`Synthesis`, section Layout).
     - ``make pnr BLOCK=hhb_out_pack`` (the check pair's packer, fails on setup at both corners), ``make pnr BLOCK=hhb_out`` (passes)
     - passes
   * - ``make pnr BLOCK=hhb_dil`` under the gate: setup -0.086 ns on ``soft_rst`` to ``m_cw_tvalid``, a reset-to-valid path with 0.625 ns between its port budgets.
     - medium
     - The valids of ``hhb_dil`` come from flops that clear at the end of the first reset cycle. The receivers take no transfer in that cycle, because ``hhb_ldpc`` holds its readies low while either reset is asserted and ``hhb_out`` drops what it takes during a reset (`Deinterleaver`, section Resets).
     - checker ``a_valid_in_reset``, the top-level reset rules, ``make ports SYNTH_TOP=hhb_dil`` (no input reaches a valid), ``reset_*``, ``ldpc_reset_*``, ``random_init*``, ``make pnr BLOCK=hhb_dil``
     - passes, +0.325 / +1.253 ns setup
   * - 3,072 ``metal1_pin_Offgrid`` violations in every layout of ``hhb_dil``.
     - medium
     - The single-port SRAM macros of the PDK carry Metal1 pin boxes 1 nm off the 5 nm grid in their own GDS. The gate waives a marker of that rule only when all its corners lie inside a placed macro that the block's row lists, prints the count, and fails every other marker (`Synthesis`, section Layout).
     - ``syn/pnr/figures_test.py`` (``make test``), ``figures.py`` on the ``hhb_dil`` run (3,072 waived)
     - passes
   * - ``make gls BLOCK=hhb_dil``: ``u_drain.lane_reg[5]`` stays X in Icarus. The flop is reset in the RTL, but synthesis folded the reset into the XOR of its adder, so both terms of an ``a22oi`` read the flop's own output and the cell model keeps the unknown.
     - low
     - ``gls.py`` starts every flop of ``hhb_dil`` at a defined random value (seed 1) until the first clock edge in reset, as silicon does. The netlist run of this block therefore does not check that its control flops are reset, which the Icarus runs of the RTL check.
     - ``make gls BLOCK=hhb_dil`` on the netlists of both layout runs
     - passes
   * - ``make pnr BLOCK=hhb_dil`` with the flop-driven valids: OpenROAD stopped in global routing with ``GRT-0183`` (heap underflow during 3D maze routing) inside the incremental routing of ``repair_design``. The run resumed with ``SKIP_INCREMENTAL_REPAIR=1`` met every slack but left 25 max-slew and 40 max-capacitance violations (slews up to 1.49 ns at macro address pins against 0.60 ns), which the gate did not read.
     - medium
     - The gate fails a run whose final report counts a max-slew or max-capacitance violation. The run of this revision completed its repair after global routing and still counts 32 max-slew and 8 max-capacitance violations.
     - ``make pnr BLOCK=hhb_dil``
     - open
   * - The C header lacked the ``APSK_RING`` field, the reset values of ``AGC_LEVEL``, ``APSK_RING`` and ``DECODER`` and the ID version value that the control chapter gives.
     - low
     - Added to ``include/hhb_regs.h``. ``check_regs.py`` compares the register map, descriptor and status tables of `Interface` and the register values of `Control` with the header, the model and the bench.
     - ``check_regs.py`` (``make test``), cases ``regs_*``
     - passes
   * - The store table of `Synthesis` disagreed with the RTL: a drain FIFO that does not exist, wrong sizes of the event queue, the staging words, the estimator history and the tracking output FIFO, and no rows for the decoder's output queue and the control records.
     - low
     - The table was rewritten from the elaborated RTL of both builds, and ``check_stores.py`` compares it with the slang elaboration.
     - ``check_stores.py`` (``make test``)
     - passes
   * - Beats of other kinds (SOR, CWE) between the codewords of a burst on the decoder input: the model stopped with a partial codeword, and 24 such beats made it decode a codeword that was never sent. The decoder chapter discards them and the RTL does.
     - medium
     - The model discards those kinds between codewords and refuses input that the chapter does not allow.
     - decoder-bench cases ``ldpc_v_stray_beats``, ``ldpc_v_stray_codeword``; ``check_ldpc_ref.py``
     - passes
   * - An SOB between two codewords of a burst on the decoder input: the chapter did not define it and the checker did not flag it. The RTL passes a second SOB, the jobs fall out of step and the bench stops on its watchdog.
     - low
     - The decoder chapter forbids an SOB inside a burst and ``hhb_ldpc_chk`` flags it (``a_sob_outside_burst``). ``hhb_dil`` never sends one (`Deinterleaver`, section Stream). The RTL is unchanged.
     - a hand-run decoder bench with that stimulus stops on the assertion; no listed case, because the runner cannot expect an assertion failure
     - open (not in CI)
   * - No decoder case told a message bound of 30 or 32, a posterior saturating at 126, an unsaturated q, the order of offset and bound, or a stop on parity alone apart from the decoder chapter, so such a fault in model and RTL together would have passed.
     - medium
     - A decoder reference written from the chapter alone is checked against the model on random bursts and every decoder-bench case, and new decoder-bench cases drive the corners that separate those variants.
     - ``check_ldpc_ref.py``, ``ldpc_v_saturation``, ``ldpc_v_stop_held``, ``ldpc_v_llr_full_scale``
     - passes
   * - ``stress_resets_again63``: a soft reset written again 63 cycles after the first and a push in the first cycle after it. The model dropped the push, the RTL started the burst.
     - medium
     - The control model keeps a push accessed after a soft reset when no sample has arrived since (`Control`, section Soft reset).
     - ``stress_resets_again63``
     - passes
   * - Every unit gates its valid and ``busy`` outputs with ``rst_n`` and ``soft_rst`` through logic, with 0.625 ns between the reset input budget and the output budget. ``hhb_trk`` misses setup by 0.12 ns after global routing on ``rst_n`` to ``m_job_valid``, and ``hhb_rsmp``, ``hhb_tim``, ``hhb_acq`` and ``hhb_ldpc`` have the same path.
     - high
     - The valids of every unit come from flops cleared in the first reset cycle, as in ``hhb_dil``, and every receiver takes nothing in that cycle (each unit chapter, section Resets).
     - ``make ports`` per unit; the checkers and top-level reset rules above; ``reset_ports_rst_n_20``, ``reset_close_pairs_20``, ``reset_sync_20``, ``reset_irq_20``, ``reset_soft_long_20``, ``reset_back_to_back_edges_20``; ``make pnr``
     - passes in simulation and before placement; layouts in the synthesis chapter
   * - ``m_axis_tready`` reaches ``status_valid`` of ``hhb_out`` through logic, with 0.625 ns between the port budgets. It is the worst path of the ``hhb_out`` layout.
     - medium
     - Not changed. The output chapter specifies the pulse in the accepting cycle; a registered pulse needs a change of that chapter and of ``hhb_ctl``'s counting.
     - ``make pnr BLOCK=hhb_out``
     - passes, +0.151 ns
   * - ``s_sym_tready`` of ``hhb_trk`` depends on ``s_sym_tvalid``, which the port-budget rule of `Synthesis` does not allow, and the comment above it says otherwise.
     - low
     - Not changed in this revision (layout running). The ready can drop the valid term, which is harmless when valid is low.
     - trk unit bench and top-level cases after the change
     - open
   * - The Farrow cube product of ``hhb_tim`` feeds the five-term sum and its saturation in the same cycle, and the AGC loop multiplier takes its input from a 35-bit rounding adder, so neither multiply is registered on both sides.
     - low
     - The interpolator squares mu after its input register and registers all three power products before the sum. The AGC loop multiplier takes the floored quotient, and the next stage adds the gain once more where the rounding bit is set, which gives the same step. A reading of every multiply of the RTL found three more products that passed an adder or took an adder's output (the droop FIR and the fine gain of ``hhb_rsmp``, the record base of the decoder sequencer), now registered without a change of latency. The overview (section Numerics) states the rule, with products of constant coefficients summed in their filters.
     - timing and deinterleaver unit benches, ``make test`` and ``make regress`` bit-exact cases, ``make synth SYNTH_TOP=hhb_tim_filter``
     - passes in simulation (timing and deinterleaver benches, ``make test``); ``make synth SYNTH_TOP=hhb_tim_filter`` +4.17 ns; layout of ``hhb_tim_filter`` in the synthesis chapter
   * - ``make pnr BLOCK=hhb_rsmp`` (second attempt) and ``BLOCK=hhb_ldpc_group``: global routing fails on congestion at the macros (644 and 13,042 overflows).
     - medium
     - ``syn/pnr/macros.tcl`` places the macros of a block with two or more in the arrangement of its row in ``blocks.txt``, every pin edge facing at least 200 um of cells: edge columns, or for the decoder group upright macros in bottom and top bands (`Synthesis`, section Flow settings).
     - ``make pnr``
     - ``hhb_rsmp`` routes globally with 0 overflows; ``hhb_ldpc_group`` still fails, 1,129 overflows in the best of four arrangements, open
   * - ``make pnr BLOCK=hhb_ctl`` under the gate: every slack positive at both corners and no router violation, but seven KLayout fill-density violations (``M1Fil.h`` 2, ``M2Fil.h`` 3, ``M3Fil.h`` 2), because the platform's single 2 um by 5 um fill shape leaves the routed cell area and the gaps at the macro below 25 % in an 800 um window.
     - low
     - The project's fill (``syn/pnr/fill.json``, and ``fill_child.json`` without TopMetal2) has four shape sizes, 0.8 um between fills on Metal1 to Metal3 and 1.2 um on Metal4 and Metal5, which keeps Metal5 under the 60 % maximum over the die.
     - ``make pnr BLOCK=hhb_ctl`` (fill, report, GDS and abstract steps re-run on the routed database, then ``drc.py`` and ``figures.py``)
     - passes
   * - ``make pnr`` without ``BLOCK`` laid out ``hhb_out`` alone, passed, and left its run in ``../pnr-runs`` beside the checkout, so a plain call neither covered the blocks nor left a layout in the checkout.
     - high
     - ``make pnr`` lays out every block of ``blocks.txt``, children before their parents, runs DRC, the figures and the netlist simulation of each, goes on after a failure and fails if any block fails. Runs are in ``build/pnr``. ``BLOCK=<name>`` lays out one block (`Synthesis`, section Layout).
     - ``make pnr PNR_BLOCKS=hhb_out_pack`` (the aggregate target on one block of the check pair, which fails on setup as it must); ``make -n pnr``
     - the full target was not run to its end in this revision
   * - ``make pnr BLOCK=hhb_tim_filter``: -1.05 ns after global routing. The hold repair padded the window and mu inputs, which entered the pre-add and the squarer before their first flop.
     - high
     - Every input of the filter block enters a flop at the pin. The interpolator takes five clocks, the matched filter pre-adds and multiplies in one stage and takes two, so the block and the loop keep their latency (`Timing recovery`, section Filter block).
     - timing unit bench, ``measure_timing.py``, ``throughput*``, ``farrow_*``, ``short_qpsk``; ``make ports SYNTH_TOP=hhb_tim_filter``; ``make pnr BLOCK=hhb_tim_filter``
     - passes in simulation; +0.051 ns after global routing, detailed routing not finished
   * - ``make pnr BLOCK=hhb_dil`` stopped in macro placement: a channel of 149.6 um in front of a macro pin edge on the 900 um die.
     - medium
     - The die is 1,020 um high.
     - ``make pnr BLOCK=hhb_dil``
     - passes this step; the run misses setup by 1.116 ns after detailed routing (row below)
   * - ``make pnr BLOCK=hhb_dil``: setup +0.038 ns after global routing, -1.116 ns at the slow corner after detailed routing, from ``long_reg`` to ``b_index_reg``.
     - medium
     - Not fixed in this revision.
     - ``make pnr BLOCK=hhb_dil``
     - open
   * - ``make pnr BLOCK=hhb_rsmp``: -0.351 ns after global routing from ``s_smp_tdata`` through the hold cells of the input and the CIC integrator's adder into ``u_main.acc_reg``.
     - medium
     - Not fixed in this revision. An input register as in ``hhb_tim_filter`` is the remedy.
     - ``make pnr BLOCK=hhb_rsmp``
     - open
   * - A parent's synthesis stopped on the parameters that its instance of a child sets, because the black box from the child's model has none.
     - medium
     - A parent's synthesis drops those overrides, and the child's own netlist run fails if the unit sets a value other than the child's defaults (`Synthesis`, section Netlist simulation). A parent's netlist runs with the netlists of its children.
     - the flow's floorplan of ``hhb_tim``, ``hhb_acq`` and ``hhb_ldpc`` on abstracts of their children; ``make gls`` of a parent
     - floorplans complete; no parent netlist run, because no child run finished
   * - Only one case checked ``m_axis_tvalid`` in the first cycle of ``rst_n``, and none had two resets close together, a soft reset longer than 127 cycles, ``sync`` inside a reset or ``irq`` high when a reset comes, while every unit's valids became able to stay high in the first reset cycle.
     - medium
     - Top-level cases with the reset-rule checker at level 2 cover ``rst_n`` at every burst phase, resets within a cycle of each other, soft resets up to 308 cycles, ``sync`` inside a reset and ``irq`` across resets (`Verification`, section Resets in the testbench).
     - ``reset_ports_rst_n_20``, ``reset_close_pairs_20``, ``reset_sync_20``, ``reset_irq_20`` (``make test``), ``reset_soft_long_20``, ``reset_back_to_back_edges_20`` (``make regress``)
     - pass in Verilator on this revision; ``reset_close_pairs_20`` in Icarus stopped on its wall-clock limit on the loaded machine
