Interface
=========

Holyhead-BDM is seen by the integrator as one module, ``hhb_top``, clocked by a
single 80 MHz clock. Software programs it through an APB4 slave, the
channelizer feeds it complex samples on an AXI4-Stream port without
backpressure, and decoded bursts leave on an AXI4-Stream master. This chapter
gives every port, register, descriptor field, internal stream and record
format, and states the outcome wherever two requests meet on one address or
resource.

Top-level ports
---------------

The ports are the same in both builds. The parameter ``BUILD`` selects the
build (1 for hub, 0 for soft). ``rtl/hhb_hub.f`` and ``rtl/hhb_soft.f`` list
the files of each build, and the soft list contains no decoder file.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 80 MHz clock, also the input sample rate
   * - ``rst_n``
     - in
     - 1
     - synchronous active-low reset, synchronized to ``clk`` by the integrator
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - byte strobes, honoured on read-write registers
   * - ``s_apb_pprot``
     - in
     - 3
     - ignored
   * - ``s_apb_pready``
     - out
     - 1
     - low while ``rst_n`` is low, otherwise high in the access phase except while a staging word or ``PUSH`` write waits for the store of the last push (at most ten cycles, `Control`, section APB slave)
   * - ``s_apb_prdata``
     - out
     - 32
     - read data, zero for writes
   * - ``s_apb_pslverr``
     - out
     - 1
     - error response, see `Errors`_
   * - ``s_axis_tdata``
     - in
     - 32
     - I in [15:0], Q in [31:16], each a 12-bit two's complement value sign-extended to 16 bits
   * - ``s_axis_tvalid``
     - in
     - 1
     - one sample per asserted cycle, there is no TREADY
   * - ``sync``
     - in
     - 1
     - one-cycle pulse, the sample counter loads ``SYNC_VALUE`` at the next valid sample
   * - ``m_axis_tdata``
     - out
     - 32
     - data words, then the status record of the burst
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1 each
     - AXI4-Stream handshake
   * - ``m_axis_tlast``
     - out
     - 1
     - asserted on the last status word of every burst
   * - ``m_axis_tuser``
     - out
     - 17
     - [15:0] burst tag on every beat, [16] high on status words
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of the events enabled in ``IRQ_ENABLE``

Upper bits [15:12] of each input component are not checked. A value outside
-2048..2047 is treated as its sign-extended low 12 bits.

Register map
------------

Every register is 32 bits wide. Unlisted bits read as zero and ignore writes.
An access to an address that is not in the table completes with PSLVERR and
has no effect. Writes to read-only registers are ignored without error, except
that a write clears a counter.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - [31:16] 0x4842, [15:8] version 0x01, [0] 1 in the hub build, 0 in the soft build
   * - 0x004
     - ``CTRL``
     - RW
     - [0] ``SOFT_RESET``, write 1 to start, reads 1 until the soft reset has finished
   * - 0x008
     - ``STATUS``
     - RO
     - [0] ``IDLE`` (queue empty, no burst active, every unit idle), [1] ``QUEUE_EMPTY``, [2] ``QUEUE_FULL``, [12:8] ``QUEUE_LEVEL`` (0 to 16), [16] ``BURST_ACTIVE``, [17] ``GAIN_BUSY``
   * - 0x00C
     - ``EVENTS``
     - RW1C
     - sticky: [0] ``PUSH_FULL``, [1] ``DESC_ILLEGAL``, [2] ``OVF``, [3] ``LATE``, [4] ``NO_UW``, [5] ``TRUNC``, [6] ``CW_FAIL``, [7] ``STATUS_SENT``, [8] ``APB_ERR``
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - one enable per ``EVENTS`` bit
   * - 0x014
     - ``COUNT_LO``
     - RO
     - sample counter [31:0], a read latches [47:32] into ``COUNT_HI``
   * - 0x018
     - ``COUNT_HI``
     - RO
     - [15:0] sample counter [47:32] as latched by the last ``COUNT_LO`` read
   * - 0x01C
     - ``SYNC_LO``
     - RW
     - ``SYNC_VALUE`` [31:0]
   * - 0x020
     - ``SYNC_HI``
     - RW
     - [15:0] ``SYNC_VALUE`` [47:32]
   * - 0x040 to 0x064
     - ``DESC0`` to ``DESC9``
     - RW
     - descriptor staging words, see `Descriptor`_
   * - 0x07C
     - ``PUSH``
     - WO
     - any write checks the staged descriptor and queues it
   * - 0x080
     - ``TIM_LOOP``
     - RW
     - [15:0] timing loop BnTs, unsigned, LSB 2^-16, [31:16] damping, unsigned, LSB 2^-14
   * - 0x084
     - ``PLL_LOOP``
     - RW
     - [15:0] PLL BnTs, LSB 2^-16, [31:16] damping, LSB 2^-14
   * - 0x088
     - ``AGC_LOOP``
     - RW
     - [15:0] AGC BnTs, LSB 2^-16
   * - 0x08C
     - ``AGC_LEVEL``
     - RW
     - [15:0] target power, [31:16] floor power, both in the units of `Timing recovery` (section AGC)
   * - 0x090
     - ``UW_THRESHOLD``
     - RW
     - [15:0] unique-word detection threshold as a fraction of the window energy, LSB 2^-16, taken by every burst whose descriptor has ``UW_THR`` zero
   * - 0x094
     - ``APSK_RING``
     - RW
     - [15:0] 16APSK outer to inner ring radius ratio, LSB 2^-13
   * - 0x098
     - ``DECODER``
     - RW
     - [5:0] iteration limit (1 to 32), [11:8] min-sum offset in posterior LSBs
   * - 0x0A0
     - ``TIM_K1``
     - RO
     - computed timing loop proportional gain
   * - 0x0A4
     - ``TIM_K2``
     - RO
     - computed timing loop integral gain
   * - 0x0A8
     - ``AGC_K``
     - RO
     - computed AGC loop gain
   * - 0x0AC
     - ``PLL_K1``
     - RO
     - computed PLL proportional gain
   * - 0x0B0
     - ``PLL_K2``
     - RO
     - computed PLL integral gain
   * - 0x0C0
     - ``CNT_BURSTS``
     - RO, a write clears
     - status records sent
   * - 0x0C4
     - ``CNT_LATE``
     - RO, a write clears
     - bursts reported LATE
   * - 0x0C8
     - ``CNT_NO_UW``
     - RO, a write clears
     - bursts reported NO_UW
   * - 0x0CC
     - ``CNT_CW_FAIL``
     - RO, a write clears
     - codewords that ended with a failing syndrome
   * - 0x0D0
     - ``CNT_OVF``
     - RO, a write clears
     - input samples dropped at the burst buffer

Reset values are zero except ``TIM_LOOP`` (BnTs 0.01, damping 0.707),
``PLL_LOOP`` (BnTs 0.01, damping 0.707), ``AGC_LOOP`` (BnTs 0.005),
``AGC_LEVEL`` (target and floor of `Timing recovery`), ``UW_THRESHOLD`` (0.5),
``APSK_RING`` (2.85) and ``DECODER`` (limit 16, offset 1), and the gain
registers, which reset to the gains of these settings (`Control`, section
Register values). Counters saturate at 2^32 - 1.

The gain registers are recomputed after every write with at least one byte
strobe set to ``TIM_LOOP``, ``PLL_LOOP``, ``AGC_LOOP`` or ``AGC_LEVEL``, and
after ``rst_n``. ``STATUS.GAIN_BUSY`` is high while the calculation runs, and
all five gain registers change together and show the new gains at most 381
cycles after the access cycle of the last such write (`Control`, section Loop
gain calculator). Such a write during a calculation abandons it and starts a
new one, so the gain registers skip the abandoned values. A burst takes the
gains, ``UW_THRESHOLD``, ``APSK_RING`` and the decoder settings that are valid
when it starts. A burst that starts while a calculation runs therefore takes
the gains of the previous calculation, never a mixture of the two. A burst
whose descriptor has a non-zero ``UW_THR`` takes that value as its unique-word
threshold instead of ``UW_THRESHOLD``.

The unique-word threshold must suit the word length. A hub that mixes lengths
sets ``UW_THR`` in every descriptor, so no register write has to be timed
between two starts, and a hub with one length can leave ``UW_THR`` zero and
program ``UW_THRESHOLD`` once. The values to program are given in
`Acquisition` (section Threshold per word length), where ``make measure`` also
gives their false-detection and miss rates.

Descriptor
----------

A descriptor is written into ``DESC0`` to ``DESC9`` and committed by a write to
``PUSH``. The staging words keep their values after a push, so a descriptor
that differs in a few fields needs only those words rewritten.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - ``DESC0``
     - [31:0]
     - ``START`` [31:0]
     - start time on the 48-bit sample counter
   * - ``DESC1``
     - [15:0]
     - ``START`` [47:32]
     -
   * - ``DESC1``
     - [31:16]
     - ``TAG``
     - returned in TUSER and in the status record
   * - ``DESC2``
     - [4:0]
     - ``CIC_R``
     - CIC decimation R, 1 to 16
   * - ``DESC2``
     - [6:5]
     - ``HB``
     - halfband stages in use, 0 to 2
   * - ``DESC2``
     - [9:8]
     - ``MOD``
     - 0 QPSK, 1 8PSK, 2 16APSK
   * - ``DESC2``
     - [11:10]
     - ``RATE``
     - 0 rate 1/2, 1 rate 2/3, 2 rate 3/4, 3 rate 5/6
   * - ``DESC2``
     - [13:12]
     - ``ZSEL``
     - lifting size, 0 Z = 32, 1 Z = 64, 2 Z = 128
   * - ``DESC2``
     - [16:14]
     - ``DEPTH``
     - interleaver depth d minus 1 (d from 1 to 8)
   * - ``DESC2``
     - [23:17]
     - ``UW_LEN``
     - unique word length minus 1 (1 to 128 symbols)
   * - ``DESC2``
     - [29:24]
     - ``SEARCH``
     - search window minus 1 (1 to 64 symbols)
   * - ``DESC3``
     - [23:0]
     - ``STEP``
     - Farrow ratio rf, unsigned, LSB 2^-22, from 1.0 to 2.0 inclusive
   * - ``DESC3``
     - [31:24]
     - ``NCW``
     - codewords in the burst, 1 to 255
   * - ``DESC4``
     - [11:0]
     - ``PILOT_NP``
     - data symbols between pilot blocks, 1 to 4095
   * - ``DESC4``
     - [15:12]
     - ``PILOT_LP``
     - pilot block length, 0 (no pilots) to 15
   * - ``DESC4``
     - [31:16]
     - ``UW_THR``
     - unique-word detection threshold of the burst in the format of ``UW_THRESHOLD`` [15:0], 0 to take ``UW_THRESHOLD`` when the burst starts
   * - ``DESC5``
     - [31:0]
     - ``LEN``
     - burst length in input samples, at least 1
   * - ``DESC6`` to ``DESC9``
     - [31:0] each
     - ``UW``
     - unique word, symbol k is bit k of the 128-bit value formed by ``DESC9:DESC6``

A push is refused with PSLVERR and ``EVENTS.DESC_ILLEGAL`` when ``CIC_R`` is 0
or above 16, ``HB`` is 3, ``CIC_R`` times 2^``HB`` is below 2, ``MOD`` is 3,
``ZSEL`` is 3, ``STEP`` is below 2^22 or above 2^23, ``NCW`` is 0, ``LEN`` is 0,
or ``PILOT_LP`` is non-zero with ``PILOT_NP`` zero. It is refused with PSLVERR
and ``EVENTS.PUSH_FULL`` when 16 descriptors are pending. A refused descriptor
is not queued. Every value of ``UW_THR`` is legal.

Every ``UW`` value is accepted, but the word must have a distinct
autocorrelation peak. A word whose ``UW_LEN`` symbols are all equal, or change
sign at every symbol, gives every reference sign s_i of the differential
correlator the same value (`Acquisition`, section Pass 1, correlator), so the
correlation has no timing peak. Its burst is placed off the symbol timing and
its data is lost. Such words are not supported.

The total decimation from the input to two samples per symbol is
D = CIC_R x 2^HB x rf = 40e6 / Rs. The recommended split takes the largest
R x 2^HB that keeps rf between 1 and 2, with as many halfbands as possible.

.. list-table::
   :header-rows: 1

   * - Rs (Msym/s)
     - D
     - CIC_R
     - HB
     - rf
   * - 20
     - 2
     - 1
     - 1
     - 1.0
   * - 10
     - 4
     - 1
     - 2
     - 1.0
   * - 2.5
     - 16
     - 4
     - 2
     - 1.0
   * - 0.3125
     - 128
     - 16
     - 2
     - 2.0

Burst format
~~~~~~~~~~~~

A burst on air consists of a lead-in, the unique word, and the data symbols
with pilot blocks. The first unique-word symbol arrives between 0 and
``SEARCH`` symbols after the start time. The unique word has ``UW_LEN`` symbols,
symbol k being (1 - 2 b_k)(1 + j)/sqrt(2) for bit b_k. The data part carries
``NCW`` codewords of N = 24 Z bits each, so ``NCW`` x N / m data symbols with m
= 2, 3 or 4 bits per symbol. After every ``PILOT_NP`` data symbols a pilot
block of ``PILOT_LP`` symbols (1 + j)/sqrt(2) follows, except after the last
data symbol. Symbols use root-raised-cosine pulses with roll-off 0.2.

Burst lifecycle
---------------

The head of the queue is compared with the sample counter at every valid input
sample as d = (counter - START) mod 2^48. Ordering rules:

- A burst is active from its first input sample until ``LEN`` samples have
  passed or the next burst starts, whichever is first.
- The head starts when d = 0 and the resampler can take its job. The sample at
  which d = 0 is the first sample of the burst. If a burst is still active, it
  ends before that sample.
- Start times must be at least three samples apart. A head whose start lies one
  or two samples after the sample on which the previous burst started, or on
  which a late head was popped, is not started. It is late from then on and is
  popped as described below, and its status record carries ``LATE``.
- The head is late when d lies in [1, 2^47). A late head waits until no burst
  is active and the resampler can take a job, and is then popped as an empty
  burst with the ``LATE`` flag.
- A head with d in [2^47, 2^48) waits.
- A descriptor that a pop moves behind the head is read from the queue memory
  and waits, whatever its d, until it has been read. Each read waits for the
  one before it, so after several pops in quick succession a descriptor can be
  popped late although its start was ahead of the counter when it was pushed.
  The exact rule is given in `Control`, section Storage.

Statuses leave ``m_axis`` in start order, which is the push order.

Internal streams
----------------

Every stream between units is a valid/ready stream with a beat kind beside the
data. Markers are beats of their own and carry the burst tag in
``tdata[15:0]`` with the other data bits zero, except the SOB on the decoded
stream, which also carries the burst's ``ZSEL`` in ``tdata[17:16]`` because
``hhb_out`` receives that burst's job only after its EOB. Markers are never dropped, and
every burst, empty or not, appears as exactly one SOB and one EOB.

.. list-table::
   :header-rows: 1

   * - Kind
     - Code
     - Meaning
   * - DATA
     - 0
     - data beat
   * - SOB
     - 1
     - start of burst
   * - EOB
     - 2
     - end of burst
   * - SOR
     - 3
     - start of replay, on the timing-to-acquisition stream only
   * - CWE
     - 4
     - codeword end with its decoding result, on the decoded stream only
   * - EOP
     - 5
     - end of pass 1 without an answer, on the timing-to-acquisition stream only

.. list-table::
   :header-rows: 1

   * - Stream
     - From, to
     - Data
     - Contents between SOB and EOB
   * - input samples
     - ctl to rsmp
     - 32
     - input samples, no backpressure, with start and end strobes
   * - resampled
     - rsmp to tim
     - 32
     - I [15:0], Q [31:16] at 2 rf samples per symbol, no backpressure
   * - matched
     - tim to acq
     - 32
     - pass 1 samples at 2 samples per symbol, then SOR and pass 2 on-time symbols (see below)
   * - symbols
     - acq to trk
     - 32
     - on-time symbols that follow the unique word, raw (not derotated)
   * - LLR
     - trk to dil
     - 24
     - m LLRs per data symbol, LLR of the symbol's bit i in [6i+5:6i]
   * - codeword
     - dil to ldpc (hub) or out (soft)
     - 768
     - 24 beats per codeword, beat c holds LLR of codeword bit c Z + l in [6l+5:6l]
   * - decoded
     - ldpc to out
     - 128
     - per codeword (24 - J) beats of Z hard bits, bit c Z + l in [l], then a CWE beat

On the timing-to-acquisition stream, pass 1 of a burst ends when ``hhb_acq``
answers on its UW answer port. A burst whose samples run out first sends EOP
after its last pass-1 sample. If ``hhb_acq`` has not answered before the EOP,
it answers once the samples ahead of the EOP have been searched, with the
outcome those samples decide, or not found if they decide nothing. This keeps a
burst shorter than the search from waiting for an answer that would never
come, and the outcome depends only on the beats. The beats of a burst are SOB, pass-1
samples, an optional EOP, then either SOR, pass-2 symbols and EOB (found), or
EOB (not found).

LLRs are 6-bit two's complement values from -31 to +31. A positive LLR favours
bit 0. The CWE beat carries the iterations used in [5:0] and the syndrome
result in [8] (1 when every parity check holds).

Job handshake
-------------

Every unit has a job port in, a job port out and a ``busy`` output, after the
tagged operation handshake of the floating-point unit in the reference document
on FPnew usage (section 2, configuration and ports). A job transfers when valid
and ready are both high. A job is the descriptor of one burst together with the
settings taken when it starts and the results that units append. Each unit
queues its jobs and takes the head job when the SOB with the same tag arrives.
``busy`` is high while the unit holds a job or a beat of a burst.

A unit that needs its job to process the burst waits for it at the SOB, so
every unit from ``hhb_rsmp`` to ``hhb_trk`` and ``hhb_dil`` offers the job on
its job output before the burst's SOB leaves, and the SOB waits until the job
has been transferred. Passing it with the EOB instead would deadlock, because
the receiving unit would hold the SOB while the sender waits to pass the EOB.
``hhb_ldpc`` passes its job after the burst's EOB has left, because its results
are complete only then, and ``hhb_out`` does not wait for the job at the SOB.

The job port from ``hhb_ctl`` to ``hhb_rsmp`` offers a job only in the cycle
of the sample that starts the burst, or pops it late, so ``m_job_valid`` can
fall without a transfer. Its ready is announced one cycle ahead. A job offered
in cycle t is transferred when ``s_job_ready`` of ``hhb_rsmp`` and
``s_job_ready`` of ``hhb_tim`` were both high in cycle t - 1, and both units
register these two readies. The SOB that goes with the transfer thus comes
from a register of ``hhb_ctl``. ``hhb_out`` holds one job and takes it whenever
it is offered.

Results that a unit knows only at the end of a burst travel on a result port of
their own instead. ``hhb_tim`` and ``hhb_trk`` each push one record per burst,
empty bursts included, when the burst's EOB leaves, and ``hhb_out`` keeps each
in a 16-entry FIFO and reads one record of each when it builds the burst's
status record. A unit holds its EOB while its record cannot be pushed.

.. list-table::
   :header-rows: 1

   * - Port
     - Bits
     - Field
   * - ``hhb_tim`` ``m_res_data``
     - [15:0], [16]
     - timing rate offset (signed, LSB 2^-20), OVF (a sample of the burst was dropped)
   * - ``hhb_trk`` ``m_res_data``
     - [15:0], [16]
     - tracked frequency (signed, cycles per symbol, LSB 2^-16), TRUNC

``hhb_out`` reports OVF as the OR of the job's OVF bit and the record's, and
takes TRUNC, the tracked frequency and the timing rate offset from the records.

Job records
~~~~~~~~~~~

Each link carries only the fields that a later unit or the status record
reads, so the record shrinks along the chain. The fields of a record are
stacked from bit 0 in the order in which they are dropped. The fields that the
receiving unit is the last to read lie at the bottom, and the fields that reach
``hhb_out`` lie at the top. A unit passes on the upper part of its input record
unchanged and adds its results to it: ``hhb_tim`` places OVF on top,
``hhb_acq`` places PHASE and INV_AMP below the passed part and its other
results on top, and ``hhb_ldpc`` places its three counts on top. In the soft
build ``hhb_top`` forms the record for ``hhb_out`` from the deinterleaver's
record with the three counts at zero. The tag travels on every link, so that
the checkers and the testbench can match each record with its burst. The
macros ``HHB_<link>_JOB_<field>`` of ``rtl/hhb_defs.vh`` give every position,
and ``HHB_<link>_JOB_ONWARD`` gives the part that the receiving unit passes on.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Value
     - Written by
     - Last read by
   * - CIC_R, HB, STEP
     - 5, 2, 24
     - descriptor
     - ctl
     - rsmp, rsmp, tim
   * - TIM_K1, TIM_K2
     - 16 each
     - timing loop K1, K2
     - ctl
     - tim
   * - AGC_K, AGC_TARGET, AGC_FLOOR
     - 16 each
     - AGC gain, target, floor
     - ctl
     - tim
   * - UW, UW_LEN, SEARCH
     - 128, 7, 6
     - descriptor
     - ctl
     - acq
   * - UW_THR
     - 16
     - UW threshold
     - ctl
     - acq
   * - NCW, PILOT_NP, PILOT_LP
     - 8, 12, 4
     - descriptor
     - ctl
     - trk
   * - PLL_K1, PLL_K2, RING
     - 16 each
     - PLL K1, K2, 16APSK ring ratio
     - ctl
     - trk
   * - MOD, DEPTH
     - 2, 3
     - descriptor
     - ctl
     - dil
   * - RATE, MAX_ITER, OFFSET
     - 2, 6, 4
     - code rate, iteration limit, offset
     - ctl
     - ldpc
   * - TAG, ZSEL
     - 16, 2
     - descriptor
     - ctl
     - out
   * - LATE
     - 1
     - the burst started late
     - ctl
     - out
   * - OVF
     - 1
     - a sample of the burst was dropped
     - tim
     - out
   * - PHASE
     - 16
     - initial phase, signed, LSB pi 2^-15
     - acq
     - trk
   * - INV_AMP
     - 16
     - inverse amplitude, round(2^24 / A) saturated to 65535
     - acq
     - trk
   * - NO_UW
     - 1
     - no unique word found
     - acq
     - out
   * - UW_METRIC, UW_POS, UW_FRAC
     - 16 each
     - UW metric, UW position, fractional timing
     - acq
     - out
   * - FREQ_COARSE
     - 16
     - coarse frequency, signed, cycles per symbol, LSB 2^-16
     - acq
     - out
   * - AMP
     - 16
     - amplitude A, in matched-stream LSBs
     - acq
     - out
   * - SNR
     - 16
     - A^2 / sigma^2, unsigned, LSB 2^-8, saturated
     - acq
     - out
   * - CW_FAIL, ITER_MAX, ITER_TOTAL
     - 8, 6, 16
     - failed codewords, largest and total iterations
     - ldpc
     - out

The fields of each link, from bit 0:

.. list-table::
   :header-rows: 1

   * - Link
     - Width
     - Fields
   * - ``hhb_ctl`` to ``hhb_rsmp``
     - 376
     - CIC_R, HB, STEP, TIM_K1, TIM_K2, AGC_K, AGC_TARGET, AGC_FLOOR, UW,
       UW_LEN, SEARCH, UW_THR, NCW, PILOT_NP, PILOT_LP, PLL_K1, PLL_K2, RING,
       MOD, DEPTH, RATE, MAX_ITER, OFFSET, TAG, LATE, ZSEL
   * - ``hhb_rsmp`` to ``hhb_tim``
     - 369
     - the previous link from STEP on
   * - ``hhb_tim`` to ``hhb_acq``
     - 266
     - the previous link from UW on, then OVF
   * - ``hhb_acq`` to ``hhb_trk``
     - 238
     - PHASE, INV_AMP, the previous link from NCW on, then NO_UW, UW_METRIC,
       UW_POS, UW_FRAC, FREQ_COARSE, AMP, SNR
   * - ``hhb_trk`` to ``hhb_dil``
     - 134
     - the previous link from MOD on
   * - ``hhb_dil`` to ``hhb_ldpc``, or to ``hhb_out`` in the soft build
     - 129
     - the previous link from RATE on
   * - ``hhb_ldpc`` to ``hhb_out``
     - 147
     - the previous link from TAG on, then CW_FAIL, ITER_MAX, ITER_TOTAL

Status record
-------------

Each burst ends on ``m_axis`` with six status words. TUSER[16] is high on them
and TLAST on the last.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [15:0], [16], [17], [18], [19], [20], [31:24]
     - tag, LATE, NO_UW, TRUNC, OVF, ABORT, codewords sent
   * - 1
     - [15:0], [31:16]
     - UW metric, UW position
   * - 2
     - [15:0], [31:16]
     - coarse frequency, tracked frequency
   * - 3
     - [15:0], [31:16]
     - timing rate offset, fractional timing
   * - 4
     - [15:0], [31:16]
     - SNR, amplitude
   * - 5
     - [7:0], [15:8], [31:16]
     - failed codewords, largest iteration count, total iterations

The hub build sends, ahead of the status, the K = (24 - J) Z information bits
of every codeword, 32 per word, bit n of the codeword in bit n mod 32 of word
n / 32. The soft build sends the N LLRs of every codeword in codeword order,
five per word in bits [6i+5:6i] for i from 0 to 4, with the last word padded
with zero LLRs. An empty burst sends its status only.

Resets
------

``rst_n`` resets the whole block, registers included. The soft reset, started
by ``CTRL.SOFT_RESET``, lasts 64 cycles. It empties the queue, ends the active
burst and returns every unit from ``hhb_rsmp`` to ``hhb_ldpc`` to idle, while
the registers and the sample counter keep their values. The output unit is not
reset. A beat it offers stays stable until it is accepted. A burst whose start
marker the output unit has taken is closed with a status record that carries
``ABORT`` and TLAST, even when none of its words has been sent yet (`Output`,
section Resets). Bursts that had not reached the output unit are dropped
without status.

While ``rst_n`` is low, PREADY is low, input samples are dropped without
setting ``OVF`` and ``m_axis_tvalid`` is low. During a soft reset, input samples
are dropped without setting ``OVF`` and a push completes with PSLVERR and
``PUSH_FULL``. The store of a push still running is abandoned in the first
cycle of the soft reset, so from the second cycle on no APB access waits.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - APB access to an unmapped address
     - PSLVERR, no effect, ``APB_ERR``
   * - Push into a full queue, judged in the access cycle with PREADY high
     - PSLVERR, not queued, ``PUSH_FULL``, no store and so no wait for the next write
   * - Push of an illegal descriptor
     - PSLVERR, not queued, ``DESC_ILLEGAL``
   * - Start time already past, or start not taken
     - empty burst with LATE, status in order
   * - No unique word found in the search window
     - empty burst with NO_UW, status in order
   * - Symbol stream ends before the last data symbol
     - zero LLRs complete the burst, TRUNC
   * - Input sample dropped at the burst buffer
     - ``OVF`` event, OVF in the burst status (`Output`, section Holding m_axis, gives how long ``m_axis`` may be held)
   * - Iteration limit reached with a failing syndrome
     - hard decisions sent, counted as failed

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``sync`` and a valid sample in the same cycle
     - the sample after the sync pulse carries ``SYNC_VALUE``, the sample in the sync cycle carries the old count plus one
   * - ``EVENTS`` write-one-to-clear in the cycle an event sets the same bit
     - the bit stays set
   * - counter write-to-clear in the cycle an event counts
     - the counter reads 0 afterwards, the event is lost
   * - ``PUSH`` in the cycle the head is popped
     - the push sees the level after the pop
   * - soft reset written while a descriptor push is in the same access
     - not possible, one APB access at a time
   * - soft reset written while the store of a push runs
     - the store is abandoned, and staging word writes from the second cycle of the soft reset on complete without waiting
   * - pop during the wait of a push to a full queue
     - the push succeeds, because room is judged in the access cycle with PREADY high
   * - two descriptors with the same start time
     - the first starts, the second is late
   * - a start time one or two samples after another start
     - the first starts, the second is late
   * - a start time inside the active burst
     - the active burst ends before the new burst's first sample
