Control
=======

``hhb_ctl`` holds the APB4 registers, the descriptor queue, the 48-bit sample
counter, the burst issue logic and the loop gain calculator. It registers the
input samples, marks the first and last sample of every burst and hands each
burst's job to ``hhb_rsmp``. The register map and the descriptor format are
those of `Interface`, and this chapter adds the timing and arithmetic that are
not visible there.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1 each
     - clock and synchronous active-low reset
   * - ``s_apb_*``
     - in/out
     -
     - APB4 slave of `Interface`
   * - ``s_axis_tdata``, ``s_axis_tvalid``
     - in
     - 32, 1
     - input samples, no backpressure
   * - ``sync``
     - in
     - 1
     - sample counter load strobe
   * - ``m_smp_tvalid``, ``m_smp_tdata``
     - out
     - 1, 32
     - registered input samples
   * - ``m_smp_sob``
     - out
     - 1
     - first sample of a burst
   * - ``m_smp_eob``
     - out
     - 1
     - end of the active burst
   * - ``m_job_valid``, ``m_job_ready``, ``m_job_data``
     - out, in, out
     - 1, 1, 376
     - job of the burst that starts or is popped late
   * - ``tim_job_ready``
     - in
     - 1
     - ``s_job_ready`` of ``hhb_tim``, read together with ``m_job_ready``
   * - ``soft_rst``
     - out
     - 1
     - soft reset to every other unit
   * - ``unit_busy``
     - in
     - 7
     - busy of rsmp, tim, acq, trk, dil, ldpc and out, from bit 0
   * - ``ovf_sample``
     - in
     - 1
     - one pulse per input sample dropped at the burst buffer
   * - ``status_valid``, ``status_flags``, ``status_cw_fail``
     - in
     - 1, 4, 8
     - one pulse per status record sent, flags {OVF, TRUNC, NO_UW, LATE} with LATE in bit 0, failed codewords of the burst
   * - ``irq``
     - out
     - 1
     - level interrupt

APB slave
---------

A read takes two cycles with no wait state. A write takes two cycles unless
it meets the store of the last push (`Descriptor queue`_). A write to
``DESCk`` waits with PREADY low while word k has not been stored, and a write
to ``PUSH`` waits until all ten words have been. A refused push waits in the
same way. PREADY is low while ``rst_n`` is low and high in every other access
cycle that is not such a wait. Read data is taken from the registers in the
setup cycle and held in the access cycle. Every write, push and clear takes effect at the end of the
access cycle in which PREADY is high, so the registers show it from the next
cycle on.

PSTRB selects the bytes written to the read-write registers (``CTRL``,
``EVENTS``, ``IRQ_ENABLE``, ``SYNC_LO``, ``SYNC_HI``, ``DESC0`` to ``DESC9``
and the loop, level, threshold, ring and decoder registers). A byte whose strobe
is low is neither written nor cleared. A write to ``PUSH`` or to a counter
acts whatever the strobes are.

PSLVERR is asserted in the access cycle for these cases only:

.. list-table::
   :header-rows: 1

   * - Case
     - Event set
   * - address not in the register map
     - ``APB_ERR``
   * - write to ``PUSH`` while 16 descriptors are pending and none is popped, or while the soft reset is active
     - ``PUSH_FULL``
   * - write to ``PUSH`` with an illegal staged descriptor
     - ``DESC_ILLEGAL``

Both cases are judged in the access cycle in which PREADY is high, so a pop
during the wait of a push to a full queue lets the push succeed. A push that is
both refused for room and illegal sets both events. A refused push starts no
store, so the write after it does not wait. The legality rules are those of
`Interface` (section Descriptor).

Register values
---------------

.. list-table::
   :header-rows: 1

   * - Register
     - Reset value
     - Meaning of the reset value
   * - ``ID``
     - 0x48420101 (hub), 0x48420100 (soft)
     -
   * - ``TIM_LOOP``
     - 0x2D3F028F
     - damping 11583 / 2^14, BnTs 655 / 2^16
   * - ``PLL_LOOP``
     - 0x2D3F028F
     - damping 11583 / 2^14, BnTs 655 / 2^16
   * - ``AGC_LOOP``
     - 0x00000148
     - BnTs 328 / 2^16
   * - ``AGC_LEVEL``
     - 0x00104000
     - target 0.25 (LSB 2^-16), floor 2^-20 (LSB 2^-24)
   * - ``UW_THRESHOLD``
     - 0x00008000
     - 0.5
   * - ``APSK_RING``
     - 0x00005B33
     - 23347 / 2^13
   * - ``DECODER``
     - 0x00000110
     - limit 16, offset 1

Every other register resets to zero, except the gain registers. These reset to
the gains that the calculator computes from the reset values of the loop
registers, so a job offered before the first calculation after ``rst_n`` has
ended carries working gains.

.. list-table::
   :header-rows: 1

   * - Register
     - Reset value
   * - ``TIM_K1``
     - 7891
   * - ``TIM_K2``
     - 4693
   * - ``AGC_K``
     - 568
   * - ``PLL_K1``
     - 1654
   * - ``PLL_K2``
     - 1353

``rtl/gen/gen_gain_table.py`` takes these values from the reference model and
writes them with the correction tables. ``TIM_K1``, ``TIM_K2``, ``AGC_K``,
``PLL_K1`` and ``PLL_K2`` carry their 16-bit gain in [15:0].

``CTRL.SOFT_RESET`` reads 1 exactly while ``soft_rst`` is high. ``STATUS`` is
formed from registered state and is at most one cycle old. ``IDLE`` is set when
the queue is empty, no burst is active, no job is offered and every bit of
``unit_busy`` is low.

Events, interrupt and counters
------------------------------

``EVENTS`` bits are set by the sources below and cleared only by writing 1 to
them. When a source sets a bit in the cycle that a write clears it, the bit
stays set. ``irq`` is the registered OR of ``EVENTS & IRQ_ENABLE`` and follows
a change of either register one cycle later.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set by
     - Counter
   * - ``PUSH_FULL``, ``DESC_ILLEGAL``, ``APB_ERR``
     - the APB cases above
     -
   * - ``OVF``
     - ``ovf_sample``
     - ``CNT_OVF`` plus 1 per pulse
   * - ``LATE``
     - ``status_valid`` with ``status_flags[0]``
     - ``CNT_LATE`` plus 1
   * - ``NO_UW``
     - ``status_valid`` with ``status_flags[1]``
     - ``CNT_NO_UW`` plus 1
   * - ``TRUNC``
     - ``status_valid`` with ``status_flags[2]``
     -
   * - ``CW_FAIL``
     - ``status_valid`` with ``status_cw_fail`` non-zero
     - ``CNT_CW_FAIL`` plus ``status_cw_fail``
   * - ``STATUS_SENT``
     - ``status_valid``
     - ``CNT_BURSTS`` plus 1

``status_flags[3]`` (OVF of the burst) sets no event, because ``ovf_sample``
has already set ``OVF``. Counters saturate at 2^32 - 1. A write to a counter
clears it, and an event counted in the same cycle is lost.

Sample counter
--------------

The counter is 48 bits wide and advances once per valid input sample. Each
valid sample is given a count, and the counter register holds the count of the
last valid sample. A valid sample is given the counter plus 1 (mod 2^48),
unless a ``sync`` pulse came in an earlier cycle and no valid sample has
arrived since, in which case it is given ``SYNC_VALUE`` (the value of
``SYNC_HI:SYNC_LO`` in the cycle the sample arrives). A sample in the same cycle
as the ``sync`` pulse is not affected by it. The counter runs during the soft
reset and is cleared by ``rst_n``.

``COUNT_LO`` returns the counter [31:0] of the setup cycle, and the same read
latches the counter [47:32] of that cycle into ``COUNT_HI``.

Descriptor queue
----------------

The queue holds up to 16 descriptors in push order. A push stores the ten
staging words as they are at the access cycle. A descriptor pushed in an access
cycle is compared with every valid sample that arrives on ``s_axis`` in that
cycle or later, once it has been loaded as described below. A push in the cycle
that the head is popped sees the level after the pop.

Storage
~~~~~~~

Each descriptor takes a slot of 16 words in one 2P 256x32 macro, word k of
slot s at address 16 s + k, with words 10 to 15 unused. The write port copies
the staging words of a push into its slot, one word per cycle in order, in the
ten cycles after the access cycle. The register block holds a write to a
staging word until the copy has passed that word, and a write to ``PUSH``
until the copy has ended, so that every slot receives the words of its own
push. Software that rewrites the staging words in order after a push never
waits, and no write waits longer than ten cycles.

.. list-table::
   :header-rows: 1

   * - Store
     - Instance
     - Words x bits
     - Built as
   * - descriptor slots
     - ``u_queue.u_ram``
     - 256 x 32 (160 used)
     - 2P 256x32
   * - staging words
     - ``u_regs`` (``desc_reg``)
     - 10 x 32
     - flops
   * - head and next records
     - ``u_queue`` (``head_reg``, ``next_reg``)
     - 2 x 320
     - flops

The slots are written whole, so the wrapper may also use the unmasked
2P 64x32, but three of those stacked (157,863 um2) are larger than one
2P 256x32 (96,267 um2), and the wrapper picks the latter.

The head and the entry behind it are also held in two record registers, from
which the start times are compared and the job is formed. A push that lands at
the head or behind it (a level of 0 or 1 after any pop in the same cycle) is
loaded into its record from the staging words at the end of the access cycle.
Every other entry is read from the macro by the read port when a pop moves it
behind the head. The load reads one word per cycle, starting in the cycle after
the pop or in the cycle after the last read of a load still running, whichever
is later. Until its last word has arrived, the entry is treated as absent, so a
head that is not loaded waits whatever its start time.

The issue logic sees a loaded entry from the sample that arrives in the cycle
after its last read. The pop is made in the offer cycle, three cycles after its
sample arrived. An entry moved up by the pop of the sample that arrived in
cycle a is therefore seen from the samples that arrive in cycle

.. code-block:: text

   s = max(a + 14, s_prev + 10)

on, where s_prev is the cycle from which the entry of the previous load from the
macro was seen. The issue rules of `Burst issue`_ then apply to it
as to any head, so an entry whose start has passed by cycle s is popped late.
Because each load waits for the one before it, the delay grows along a run of
pops in quick succession, and a descriptor whose start was ahead of the counter
when it was pushed can still be popped late.

For example, let the queue hold L1 to L4 with their starts already past and
then X, with no burst active and a sample in every cycle. L1 is popped late
with sample a0 and L2, already loaded behind it, with a0 + 3. L3 is seen from
a0 + 14 and popped then, L4 from a0 + 24 and X from a0 + 34. X is popped late
if its start is before the count of the sample of cycle a0 + 34, even though it
may lie 16 cycles after the pop of L3. Late pops in a row are thus spaced 3, 11
and then 10 cycles apart.

Burst issue
-----------

Input samples pass through three registers and leave on ``m_smp_*`` three
cycles after they arrive, in order and without gaps being closed (a sample
leaves exactly three cycles after it arrived). Samples that arrive while
``rst_n`` is low or ``soft_rst`` is high are dropped, and so are the samples
inside the three registers when ``soft_rst`` rises. Dropped samples still
advance the sample counter.

The issue logic walks the valid samples in order. For each sample n with count
c(n) it evaluates the loaded head of the queue (if any) as d = (c(n) - START) mod
2^48 and keeps this state across samples: whether a burst is active, the
number r of samples that the active burst can still take, whether samples
n - 1 and n - 2 offered a job, and whether sample n - 1 belonged to a burst.
These are the steps for sample n, as the reference model must run them:

1. Spacing. If sample n - 1 or sample n - 2 offered a job, sample n offers none.
   Go to step 4.
2. Start. If d = 0, the head's job is offered with sample n. When it is taken,
   the head is popped, an active burst (if any) ends before sample n, sample n
   is the burst's first sample, the burst becomes active and r = ``LEN``.
3. Late pop. Otherwise, if d lies in [1, 2^47), no burst is active and sample
   n - 1 did not belong to a burst, the head's job is offered with ``LATE``
   set. When it is taken, the head is popped as an empty burst. Sample n does
   not belong to any burst.
4. Length. If a burst is active, sample n belongs to it and r decreases by 1.
   When r reaches 0, the burst ends after sample n and is no longer active.

A head with d in [2^47, 2^48) waits. A start that is not taken leaves the head
in the queue, and it is late from the next sample on. The reference model
takes every offered job, which holds as long as both readies of
`Markers and job port`_ are high in the cycle before every offer.

Step 1 sets the minimum spacing of start times to three samples, the same
number whether the samples arrive in every cycle or with gaps. ``hhb_rsmp``
takes no job in the two cycles after it has taken one (`Front end`, section
Jobs), and the rule keeps every offer out of those cycles. A descriptor whose
start lies one or two samples after the sample of an offer is therefore never
started. Its head is late from the sample after its start time and is popped
as an empty burst with ``LATE`` under step 3, and its status record is sent in
order. Two late pops are at least three samples apart for the same reason.

Markers and job port
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Rule
   * - ``m_smp_tvalid``
     - high for every sample that is not dropped
   * - ``m_smp_sob``
     - high with the first sample of a burst, exactly in the cycle of its job transfer
   * - ``m_smp_eob``
     - high for one cycle when the active burst ends. The burst consists of the valid samples from its SOB up to the cycle before the EOB, so a sample in the EOB cycle never belongs to the ending burst
   * - ``m_job_valid``
     - high in the cycle of a sample that offers a job, low in every other cycle
   * - ``m_job_data``
     - the offered job, valid while ``m_job_valid`` is high

The ready of this port is announced one cycle ahead. A job offered in cycle t
is transferred when ``m_job_ready`` and ``tim_job_ready`` were both high in
cycle t - 1. Both readies are registered here, and ``hhb_rsmp`` registers the
same two, so both units decide the transfer alike from registers. Every output
of the sample stream and of the job port therefore comes from registers, and
the readies only reach registers. ``m_job_valid`` is not held when the job is
not taken, which differs from the other job ports.

A burst that ends by its length has its EOB in the cycle after its last sample
leaves, whether or not that cycle carries a sample. A burst that is cut by the
next start has its EOB in the cycle of the next burst's SOB. EOB and SOB can
therefore be high together, in which case the EOB comes first. A late job is
never offered in the cycle of an EOB, so ``hhb_rsmp`` always sees the end of
the active burst before the job of a late burst. The soft reset ends the active
burst without an EOB, and every unit downstream is reset with it. Each burst
started gets exactly one SOB and, unless a soft reset comes first, exactly one
EOB.

Job fields
~~~~~~~~~~

The job carries the descriptor fields of the head, with the names of
`Interface` (section Job handshake), and the settings below as they are in the
cycle the job is offered. The record carries no result fields. ``LATE`` is set
for a late pop only.

.. list-table::
   :header-rows: 1

   * - Job field
     - Source
   * - timing loop K1, K2
     - ``TIM_K1`` [15:0], ``TIM_K2`` [15:0]
   * - AGC gain, target, floor
     - ``AGC_K`` [15:0], ``AGC_LEVEL`` [15:0], ``AGC_LEVEL`` [31:16]
   * - PLL K1, K2
     - ``PLL_K1`` [15:0], ``PLL_K2`` [15:0]
   * - UW threshold
     - the head's ``UW_THR`` when it is non-zero, otherwise ``UW_THRESHOLD`` [15:0]
   * - ring ratio
     - ``APSK_RING`` [15:0]
   * - iteration limit, offset
     - ``DECODER`` [5:0], ``DECODER`` [11:8]

Loop gain calculator
--------------------

The calculator starts in the cycle after the access cycle of a write with at
least one strobe set to ``TIM_LOOP``, ``PLL_LOOP``, ``AGC_LOOP`` or
``AGC_LEVEL``, and in the first cycle after ``rst_n``. A write without a strobe
set does not start it. It computes the timing loop, the PLL and the AGC in
turn on one shared multiply-divide unit (``u_muldiv``), which multiplies two
bits per clock and divides one bit per clock. The timing and PLL steps of
`Fixed-point steps`_ run on one sequencer (``u_pi``), and the AGC steps on a
second one (``u_agc``). The gains of the first loop are held until the last
loop has ended, and the five gain registers are updated together in the last
cycle.

.. list-table::
   :header-rows: 1

   * - Part
     - Operations
     - Clocks, at most
   * - timing loop
     - 9 multiplies, 3 divides
     - 173
   * - PLL
     - 8 multiplies, 3 divides
     - 162
   * - AGC
     - 2 multiplies, 1 divide
     - 43
   * - from the start cycle until the gain registers show the new gains
     -
     - 380

A divide whose quotient would not fit is saturated without iterating, so
some settings finish earlier. ``STATUS.GAIN_BUSY`` is high from the cycle
after the start until the gain registers have been updated.

A write that starts the calculator while it runs abandons the running
calculation and starts again from the beginning with the timing loop, so the
new gains are seen at most 380 cycles after the start by the last such write.
The gain registers are never updated with a mixture of two calculations. A job offered
while the calculation runs takes the gain registers as they are, which are the
gains of the last calculation that ended, or after ``rst_n`` the reset values
of `Register values`_. Software that changes a loop register before a burst
must therefore wait for ``GAIN_BUSY`` low, or leave 380 cycles, before the
burst's start.

Loop models
~~~~~~~~~~~

The PLL applies a correction two symbols after its error (`Tracking`, section
Loop filter and NCO), and it follows the loop model below with D = 1. Kd is
the detector gain, so the loop gains of the model are K1 Kd and K2 Kd.

.. code-block:: text

   e[k]     = theta_in[k] - est[k]
   acc[k]   = acc[k-1] + K2 Kd e[k-D]
   est[k+1] = est[k] + K1 Kd e[k-D] + acc[k]

The timing loop follows the equations of `Timing recovery` (section PI loop
filter and NCO step) instead. Its PI stage reads the integral before the
update, its correction moves the interpolant positions half a symbol at a
time, and its detector sees the positions through the matched filter and the
prefilter. In symbols s, with the positions p[j] of interpolant j in symbols,
the linearized loop is

.. code-block:: text

   e[s]       = sum over i of w[i] (theta_in - p[2s + i]),  i = -16 to 14
   v[s]       = K1 Kd e[s] + acc[s-1]
   acc[s]     = acc[s-1] + K2 Kd e[s]
   p[2s]      = p[2s-1] + v[s-15] / 2
   p[2s+1]    = p[2s] + v[s-15] / 2

where w[i] is the mean detector output per late shift of interpolant 2s + i
alone, for unit-power symbols, divided by the detector gain that the
calculator assumes (0.609375 T 2^-16, `Detector gains`_). The weights are
symmetric about the midpoint 2s - 1 and sum to 1.0003, because the quantized
prefilter gives the detector a slope of 0.6095. ``detector_weights()`` of
``rtl/gen/gen_gain_table.py`` computes them from the matched filter and
prefilter taps and the transmit pulse of `Timing recovery`.

The noise bandwidth Bn Ts is the integral of ``|H(f)|^2`` over f from 0 to 0.5
cycles per symbol, where H is the closed-loop transfer from theta_in to est
(for the timing loop, to the on-time position p[2s]). With no delay the usual
formulas give the programmed BnTs. With the delays above the bandwidth is
higher (0.0168 instead of 0.01 for the timing loop at the reset damping, and
0.08 to 0.15 at BnTs 0.02), so K1 is multiplied by a correction factor c and
K2 by c^2. The square keeps K1 / sqrt(K2), and with it the damping, as
programmed, which a common factor on both gains would lower.

Fixed-point steps
~~~~~~~~~~~~~~~~~

Every operation is on non-negative integers. Every shift right is a floor.
floor(N / D) is the integer quotient and round(N / D) is floor((2 N + D) / (2 D)),
which rounds halves up. sat16(x) is min(x, 65535), and a quotient with D = 0
gives 65535. For a second-order loop with BnTs b (``*_LOOP`` [15:0]), damping
z (``*_LOOP`` [31:16]), detector gain kd and correction table T:

.. list-table::
   :header-rows: 1

   * - Step
     - Value
     - Meaning
   * - 1
     - zz = z z
     - z^2, LSB 2^-28
   * - 2
     - dt = 4 zz + 2^28
     - 4 z^2 + 1, LSB 2^-28
   * - 3
     - nt = z b
     - z b, LSB 2^-30
   * - 4
     - theta = floor(nt 2^24 / dt)
     - theta, LSB 2^-24, always below 2^24
   * - 5
     - t2 = (theta theta) >> 24
     - theta^2, LSB 2^-24
   * - 6
     - zt = (z theta) >> 14
     - z theta, LSB 2^-24
   * - 7
     - den = 2^24 + 2 zt + t2
     - 1 + 2 z theta + theta^2, LSB 2^-24
   * - 8
     - c = T[32 r + min(b >> 7, 31)] with r = min(max(z >> 10, 8), 15) - 8
     - correction, LSB 2^-15
   * - 9
     - cc = (c c) >> 15
     - c^2, LSB 2^-15
   * - 10
     - dk = den kd
     - LSB 2^-36
   * - 11
     - K1 = sat16(round(zt c 2^15 / dk))
     - LSB 2^-16
   * - 12
     - K2 = sat16(round(t2 cc 2^21 / dk))
     - LSB 2^-22

The AGC is a first-order loop on the logarithm of its gain. Without delay, a
first-order loop with loop gain alpha has Bn Ts = alpha / (2 (2 - alpha)), so
alpha = 4 BnTs / (1 + 2 BnTs). `Timing recovery` (section AGC) gives the loop
gain as 2 K_agc 2^-30 T for ``AGC_K`` = K_agc and target T = ``AGC_LEVEL``
[15:0]. The AGC applies the change of symbol s first to symbol s + 9 (delay
A = 8 symbols), so its linearized error follows

.. code-block:: text

   x[s] = x[s-1] - alpha x[s-9]

Left uncorrected, this loop has 1.17 times the programmed bandwidth at BnTs
0.005, 1.38 times at 0.01 and 1.95 times at 0.02, and it is unstable above
about 0.05. The gain is therefore multiplied by a correction factor c from a
table of 32 entries on BnTs. With b = ``AGC_LOOP`` [15:0]:

.. code-block:: text

   c     = A[min(b >> 7, 31)]
   AGC_K = sat16(round(b c 2^16 / ((2^16 + 2 b) T)))

Detector gains
~~~~~~~~~~~~~~

Each detector gain kd is a 16-bit unsigned value with LSB 2^-12. The Gardner
detector has Kd = 0.6093 T 2^-16 at AGC lock (`Timing recovery`, section
Gardner detector), and the PLL detector has Kd = 1 (`Tracking`, section Loop
filter and NCO).

.. list-table::
   :header-rows: 1

   * - Loop
     - kd
   * - timing
     - sat16((T 2496) >> 16)
   * - PLL
     - 4096

Correction tables
~~~~~~~~~~~~~~~~~

Each second-order table has 256 entries, unsigned with LSB 2^-15, in 8 rows of
32. Column i covers the BnTs codes 128 i to 128 i + 127 (about 0.002 wide),
and row r covers the damping codes from 1024 (r + 8) to 1024 (r + 8) + 1023
(0.0625 wide, from 0.5). ``rtl/gen/gen_gain_table.py`` computes each entry at
the centre of its bin as the factor c that makes the loop model of
`Loop models`_ reach the programmed bandwidth with the gains c K1 and c^2 K2,
rounded to the nearest LSB. The timing table uses the timing loop's model and
the PLL table the model with D = 1. A bin in which the zero-delay gains do not
exceed the bandwidth gets 1.0. In the timing table c falls from 0.92 at BnTs
0.002 to 0.71 at 0.01 and 0.55 at 0.02, and it changes by less than 0.03
across the damping rows.

The AGC table A has one row of 32 entries with the same BnTs columns and the
same LSB. Each entry is the factor on alpha that gives the delayed first-order
loop the programmed bandwidth at the centre of its column. It is 0.874 in the
column of the reset value (BnTs 0.005) and 0.772, 0.659 and 0.583 in the columns
of BnTs 0.01, 0.02 and 0.03.

The script writes ``rtl/gen/hhb_ctl_gain_table.vh``, with the gains of the reset
register values at its end. The model imports ``timing_correction_table()``,
``correction_table(delay)`` and ``agc_correction_table(delay)`` from it, which
return a table as a list of integers, and ``table_index(b, z)`` and
``agc_index(b)``, which return the entry used for the register codes. The
timing table depends on the matched filter and prefilter taps, so the script
must be run again whenever those change.

The supported range is BnTs from 0.002 to 0.02 for the timing loop, from 0.002
to 0.06 for the PLL and from 0.002 to 0.03 for the AGC, with damping from 0.5
to 1.0. Over it the model bandwidth of the computed gains is within 4.4 % of
the programmed BnTs for the timing loop at damping 0.55 to 1.0 and within 5.9 %
at damping 0.5, within 1.2 % for the PLL and within 3 % for the AGC at the
reset target. Most of the timing-loop deviation comes from the width of the
bins, because an entry is exact only at the centre of its bin (BnTs 0.002 is
read from the bin centred on 0.0029, which gives 4 % less). The AGC range
stops at 0.03 to keep a gain margin above 2.5 with the delay. Outside the
ranges the arithmetic is the same, but the bandwidth is not held.

Soft reset
----------

A write of 1 to ``CTRL.SOFT_RESET`` raises ``soft_rst`` in the next cycle for
64 cycles. A write of 1 while it is high starts the 64 cycles again. The soft
reset empties the queue, ends the active burst without an EOB, withdraws any
offered job and drops samples as described in `Burst issue`_. Registers,
events, counters, the gain calculator and the sample counter keep running.

A store or load still running is abandoned at the end of the first cycle of the
soft reset. A staging word or ``PUSH`` write whose access falls in that cycle
can still wait one cycle for it. From the second cycle on no write waits, and
the staging words can be rewritten at once. For example, with a push in the
access cycle t and the soft reset written in the access cycle t + 2, ``soft_rst``
is high from t + 3, and a write to ``DESC9`` accessed in t + 4 completes in
that cycle. Every push during the soft reset is refused with ``PUSH_FULL``.

The soft reset also clears the issue state of `Burst issue`_. No burst is
active, and the last sample walked is taken as one that offered no job and
belonged to no burst. Samples dropped by the soft reset are not walked, so a
late head pushed after the soft reset is popped with the first sample that
sees it loaded.

Checks
------

The bound checker ``dv/checkers/hhb_ctl_chk.sv`` holds the APB protocol, the
wait states, the marker and job rules above with the transfer decided from the
readies of the cycle before, two cycles without an offer after each offer, the
soft reset length and a shadow model of the queue. The head record and the
start time of the entry behind it are compared with the shadow whenever they
are loaded, and the entry behind the head may be loaded before the head. Every staging
word must stay unchanged until it has been stored, outside the soft reset. The
queue may hold entries with the head record not loaded for at most 25 cycles in
a row. The cycle in which an entry loaded from the macro is first seen must
follow the rule of `Storage`_.

``dv/formal/hhb_queue.sby`` proves the queue with the RAM wrapper at a depth of
4 entries of three 4-bit words, by k-induction over 16 steps. Every accepted
push carries the next sequence number, and the proof shows that a loaded head
and the loaded entry behind it always carry the numbers of the n-th and n+1-th
accepted pushes after n pops, so that no descriptor is lost or duplicated and
pops follow push order. The harness allows what the register block allows:
staging words rewritten once stored, a push only after the last store has
ended, and a pop only of a loaded head. It runs from ``dv/formal`` with
``sby -f -d ../../build/formal/hhb_queue hhb_queue.sby``.
