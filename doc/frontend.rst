Front end
=========

``hhb_rsmp`` decimates the 80 Msps input by M = R x 2^HB, where R is the CIC
ratio ``CIC_R`` (1 to 16) and HB the number of halfband stages (0 to 2), and
delivers 16-bit I and Q in Q1.15 to ``hhb_tim``. The chain is a four-stage CIC
with a fine gain, a droop-compensation FIR, and two halfband decimators. At
R = 1 the CIC, the fine gain and the droop FIR are bypassed. The unit takes
one sample per clock, never stalls, and gives unity DC gain from the Q1.11
input to the Q1.15 output.

Every burst is processed as if its input samples were followed by zeros, and
its state starts from zero. The unit finishes the outgoing burst while the new
one enters, so a burst sees its real input up to its end and zeros after it,
and no state of one burst reaches the next.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``, ``soft_rst``
     - in
     - 1 each
     - clock, synchronous active-low reset, synchronous soft reset
   * - ``s_smp_tvalid``, ``s_smp_tdata``
     - in
     - 1, 32
     - input samples from ``hhb_ctl``, I [15:0] and Q [31:16]
   * - ``s_smp_sob``
     - in
     - 1
     - first sample of a burst, in the cycle of its job transfer
   * - ``s_smp_eob``
     - in
     - 1
     - end of the active burst, as `Control` (section Markers and job port) defines it
   * - ``s_job_valid``, ``s_job_ready``, ``s_job_data``
     - in, out, in
     - 1, 1, 376
     - jobs from ``hhb_ctl``, ready announced one cycle ahead
   * - ``m_job_valid``, ``m_job_ready``, ``m_job_data``
     - out, in, out
     - 1, 1, 369
     - jobs to ``hhb_tim``, each ahead of its burst's SOB
   * - ``m_smp_tvalid``, ``m_smp_tdata``, ``m_smp_tkind``
     - out
     - 1, 32, 3
     - resampled stream, no ready
   * - ``busy``
     - out
     - 1
     - a job or a beat is held

Only the low 12 bits of each input component are used, as a two's complement
integer x in -2048..2047 (Q1.11).

Arithmetic
----------

The stages below are given for one component. I and Q are processed
identically and independently. The input samples of a burst are x[n] for n
from 0 to L - 1, where L is the number of samples that belong to the burst,
and x[n] = 0 for n < 0 and for n >= L. floor() rounds towards minus infinity,
and sat16() clamps to -32768..32767. Every product and sum is exact before
the rounding that is shown.

.. list-table::
   :header-rows: 1

   * - Stage
     - Present when
     - Output
   * - CIC
     - R >= 2
     - c[j] = sum over k from 0 to 4R - 4 of b_R[k] x[jR + R - 1 - k]
   * - CIC output shift
     - R >= 2
     - w[j] = floor(c[j] / 2^(S_R - 4)), 16-bit
   * - fine gain
     - R >= 2
     - v[j] = sat16(floor((G_R w[j] + 2^13) / 2^14))
   * - droop FIR
     - R >= 2
     - q[j] = sat16(floor((sum over k from 0 to 6 of a_R[k] v[j - k] + 2^13) / 2^14))
   * - input scaling
     - R = 1
     - q[n] = 16 x[n]
   * - first halfband
     - HB >= 1
     - y1[i] = sat16(floor((sum over k from 0 to 18 of h[k] q[2i + 1 - k] + 2^15) / 2^16))
   * - second halfband
     - HB = 2
     - y2[i] = sat16(floor((sum over k from 0 to 18 of h[k] y1[2i + 1 - k] + 2^15) / 2^16))

b_R is the boxcar of R ones convolved with itself four times, so the CIC is
exact. The hardware integrators and combs are 28 bits wide with wrap-around
arithmetic, which gives the same c[j] because abs(c[j]) stays below 2^27. The
decimation phase is taken from the first sample of the burst, so CIC output j
is formed with input sample jR + R - 1 as its newest sample, and halfband
output i with input 2i + 1 as its newest.

S_R = ceil(4 log2 R) and G_R = round(2^(S_R + 14) / R^4), so R^4 G_R / 2^S_R
is one to within 2^-15. The output shift is an arithmetic shift right, so w
is floored. Values below 2^-15 of full scale are not carried further.

The output of the unit is the output of the last stage present: q for HB = 0,
y1 for HB = 1 and y2 for HB = 2. It is sent with I in [15:0] and Q in [31:16].

Constants
---------

.. list-table::
   :header-rows: 1

   * - R
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
     - 16
   * - S_R
     - 0
     - 4
     - 7
     - 8
     - 10
     - 11
     - 12
     - 12
     - 13
     - 14
     - 14
     - 15
     - 15
     - 16
     - 16
     - 16
   * - G_R
     - 16384
     - 16384
     - 25891
     - 16384
     - 26844
     - 25891
     - 27950
     - 16384
     - 20457
     - 26844
     - 18335
     - 25891
     - 18797
     - 27950
     - 21210
     - 16384

The droop FIR coefficients a_R[0..6] are symmetric (a_R[k] = a_R[6 - k]),
signed with LSB 2^-14, and sum to exactly 2^14 at every R. They are a
least-squares fit of the inverse CIC response over 0 to 0.15 of the CIC output
rate. ``rtl/gen/gen_rsmp_tables.py`` writes them, and its function
``rsmp_tables()`` returns every constant of this chapter as a dictionary with
the keys ``shift``, ``gain``, ``droop`` (lists of seven integers for R from 2
to 16) and ``halfband`` (the 19 taps h[0..18]).

The halfband taps are signed with LSB 2^-16. h[9] = 32768, h[k] = 0 for every
other odd k, h[k] = h[18 - k], and the even taps sum to 32768, so the DC gain
is exactly one.

.. list-table::
   :header-rows: 1

   * - k
     - 0, 18
     - 2, 16
     - 4, 14
     - 6, 12
     - 8, 10
     - 9
   * - h[k]
     - 143
     - -667
     - 2040
     - -5422
     - 20290
     - 32768

Datapath
--------

The droop FIR and the halfbands are folded. Each adds the two samples that
share a coefficient before the multiply. A halfband holds only the
odd-indexed samples that meet a non-zero tap, and takes its centre sample
from a line of the five newest even-indexed samples. Every product and sum is
held in a width that carries its full range, so the folded form gives exactly
the values of `Arithmetic`_. A pre-added pair lies in -2^16..2^16 - 2.

The droop FIR multiplies each pair by the radix-4 digits (-2 to 2) of its
coefficient, which are decoded from the coefficient register of the burst.
A coefficient of width w has w / 2 digits. The width w is the smallest for
which the largest magnitude of the coefficient over every R lies below
2^(w - 1), and the generator writes it with the tables (function
``rsmp_droop_width``). The fine gain uses the same multiplier, with G_R as a
positive 16-bit coefficient of eight digits, because G_R lies in
2^14..2^15 - 1. A halfband tap is a constant, so its product is formed as
a sum of shifted pairs, one for each non-zero digit of the tap in
non-adjacent form.

.. list-table::
   :header-rows: 1

   * - Filter
     - Coefficient widths (bits)
     - Digits per coefficient
     - Sum width (bits)
   * - droop FIR, a_R[0] to a_R[3]
     - 8, 12, 14, 16
     - 4, 6, 7, 8
     - 32
   * - halfband, h[0], h[2], h[4], h[6], h[8]
     - constants
     - 3, 5, 2, 6, 5
     - 33

The combs and every later stage are shared by the bursts and take up to one
item per clock, which they need while a burst is being finished. Each
multiplier of two signals has registered operands and a registered product.
The droop FIR sums its four products and the rounding constant in the clock
after they are registered, and the fine-gain product is rounded and saturated
in the input clock of the droop FIR. The halfband taps are constants, so their
products are summed in the clock in which they are formed.

.. list-table::
   :header-rows: 1

   * - Stage
     - Clocks per output, at least
     - Multipliers
     - Latency (clocks)
   * - fine gain
     - 1
     - 2
     - 1
   * - droop FIR
     - 1
     - 8, one set for I and one for Q
     - 4
   * - first halfband
     - 1 at R = 1, 2 otherwise
     - 10, one set for I and one for Q
     - 4
   * - second halfband
     - 2
     - 5, shared by I and Q
     - 5

The second halfband computes I in the clock after its samples are complete
and Q in the next, and I waits one clock in a register. The droop FIR and
the first halfband are not shared, because they must run at one item per
clock while a burst is being finished. The shared stages have to empty the
sample queue faster than a burst at M = 2 fills it, which takes more than one
item every two clocks.

The CIC integrators have no reset. The start of a burst loads the first
integrator of the live copy with the burst's first sample and clears the
other three, and the shadow copy is loaded whole from the live one, so no
integrator step or output reads a value from before the reset. The decimation
phase and the warm-up count are control state and are reset. The combs, the
droop FIR and the halfbands are cleared between bursts, because the next
burst reads their delay lines. Pipeline registers that travel beside a valid
have no reset.

Burst length and flush
----------------------

A burst's output is its first N_out values of the last stage, computed with
the zero extension above. Every value between index 0 and N_out - 1 depends on
at least one input sample of the burst, and every value that depends on one is
included. N_out follows from the length of each stage's sequence.

.. list-table::
   :header-rows: 1

   * - Sequence
     - Length
   * - c, w, v (R >= 2)
     - Lc = floor((L + 4R - 4) / R)
   * - q (R >= 2)
     - Lq = Lc + 6
   * - q (R = 1)
     - Lq = L + (L mod 2)
   * - y1
     - floor((Lq + 18) / 2)
   * - y2
     - floor((length of y1 + 18) / 2)

At R = 1 the samples enter the first halfband in pairs, so a burst of odd
length gets one zero sample appended. This changes only the count.

Each stage therefore finishes a burst by processing zeros for its own span:
4R - 4 input samples for the CIC, six samples for the droop FIR and 18 samples
for each halfband. The hardware starts this flush when the burst ends,
whether it ends by its length or at the next burst's first sample. The CIC
integrators have a shadow copy, which takes over the outgoing burst's state
and runs its remaining 4R - 1 integrator steps with zero input at one step per
clock, while the live copy starts the new burst from zero. The combs and every
later stage are shared. The new burst's integrator samples wait in a
128-entry queue (a two-port RAM) while the shared stages finish the outgoing
burst at one item per clock, which is possible because M >= 2. The shared
stages are then cleared and take the new burst. At R = 1 the samples wait in
the queue as pairs, and the first halfband takes one pair per clock.

A burst that ends by its length also uses the shadow copy when it is free.
When it is still busy with the previous burst, the live copy runs the flush
itself, and no burst can start until it is done.

An empty burst (L = 0) has N_out = 0.

Stream and markers
------------------

For every burst the unit emits, in this order, one SOB, N_out DATA beats and
one EOB. The markers carry the burst tag in ``tdata[15:0]`` and zero in
``tdata[31:16]``. Bursts leave in the order they started, so every beat of a
burst, its EOB included, leaves before the next burst's SOB.

.. list-table::
   :header-rows: 1

   * - Case
     - Beats
   * - burst of L >= 1 samples
     - SOB, N_out DATA, EOB
   * - job with ``LATE`` set (no SOB on the input)
     - SOB, EOB
   * - soft reset or ``rst_n`` during a burst
     - nothing after the first reset cycle for any burst held by the unit

DATA beats leave at most one per clock. In steady state they come every M
clocks, and while a burst is being finished they can come on consecutive
clocks. ``hhb_tim`` takes every beat.

Jobs
----

The unit reads the fields ``TAG``, ``CIC_R``, ``HB`` and ``LATE`` and writes
no field. A job is taken at the handshake with ``hhb_ctl`` and is offered to
``hhb_tim`` from the next cycle on, without ``CIC_R`` and ``HB``. The burst's SOB leaves
``m_smp`` only after its job has been transferred. While ``m_job_ready`` is
low, the SOB and every beat after it wait in the sample queue, and the input
is taken as usual.

The unit holds at most one job for ``hhb_tim`` and the settings of at most
four bursts, each from the job handshake until its EOB has left.
``hhb_tim`` raises ``m_job_ready`` while its job queue has room (`Timing
recovery`, section Jobs), and that room shrinks only at a transfer from this
unit. A ready seen while no job is offered therefore still holds when the
next job is offered, so a job taken under the rule below is transferred in
the first cycle it is offered, before its SOB reaches the output. When the
job queue of ``hhb_tim`` is full, starts are refused and become late in
``hhb_ctl``. Samples are never lost for this.

``s_job_ready`` is a register that announces the ready one cycle ahead. A job
offered in cycle t is taken when ``s_job_ready`` and ``m_job_ready`` were both
high in cycle t - 1, and ``hhb_ctl`` decides the transfer from the same two
readies (`Control`, section Markers and job port). ``s_job_ready`` is high in
cycle t - 1 when the state that cycle t - 2 leaves for cycle t - 1 meets all of
these:

- the settings of fewer than four bursts are held,
- no job is held for ``hhb_tim`` (a job taken in cycle t - 2 is held, and a
  held job transferred in cycle t - 2 is not),
- the live CIC copy is not running a flush, which lasts at most 4R + 1 cycles
  after the EOB of a burst that ended by its length while the shadow copy was
  busy,
- the sample queue holds at most 40 entries,
- if a burst is active, the shadow copy is idle and its output queue holds at
  most four entries.

An EOB in cycle t - 1 is not seen by the rule, so an active burst needs an idle
shadow copy whether it ends there or not. A job offered with the first sample
after a burst at R = 1 that ends by its length is therefore refused while the
shadow copy still finishes an earlier burst.

After a job is taken in cycle t, ``s_job_ready`` is low in cycle t + 1, so no
job is taken in cycle t + 2. The ready for cycle t + 1 is set before the take,
so the unit relies on ``hhb_ctl`` to make no offer in the two samples after an
offer (`Control`, section Burst issue), and a start is never refused for this.
The bound checker flags an offer in either of the two cycles after one. The
shadow copy is busy for 4R - 1 cycles after each burst end (R of the ending
burst). The worst case for the queue follows a burst at R = 16 and HB = 2 with
a burst at R = 1, where the outgoing burst needs about 150 cycles in the shared
stages and the queue grows by about 75 entries, so 40 plus the growth stays
below 128. Bursts of at least 300 input samples never see ``s_job_ready`` low
at their end, unless the job queue of ``hhb_tim`` is full. A start that meets
either ready low is refused and reported late by ``hhb_ctl``.

A neighbour that lowers ``m_job_ready`` without a transfer delays the SOB by
as long, and the sample queue holds the burst meanwhile. Only the room that
the worst case above leaves is available for this, and a longer delay would
overflow the queue, which the bound checker flags.

Resets
------

``rst_n`` and ``soft_rst`` have the same effect. The unit drops every job,
every queued sample and every marker, and clears all filter state.
``m_smp_tvalid``, ``m_job_valid`` and ``s_job_ready`` are low from the second
cycle of the reset to the first cycle after it. The two valids can still be
high in the first cycle of a reset, but no transfer takes place in that cycle,
because ``hhb_tim`` ignores its input beats and holds its job ready low while
either reset is asserted (`Timing recovery`, section Resets). No job is taken
while either reset input is asserted, nor in the cycle after, and ``busy`` is
low in that cycle.

Most registers are reset from a flop of the two reset inputs, so they leave
reset one cycle after the inputs are released. The output valid flops and the
job readies are reset from the first cycle of a reset, and ``m_smp_tvalid`` and
``m_job_valid`` are driven by those flops with no gate from the reset inputs. A
reset input arrives at 30 % of the clock period and the valid outputs are due
at 35 % (`Synthesis`, section Port budgets), which leaves no time for a gate
between the two pins, nor for the buffer tree of the unit's reset. In the cycle
after the reset inputs are released the job ready is loaded with its value for
an empty unit, so ``s_job_ready`` rises in the same cycle as it would if every
register were reset by the inputs directly.

Response
--------

The EVM contribution of the chain is the power of the error between the
chain's output and an ideal band-limited decimator, relative to the signal,
for a root-raised-cosine signal with roll-off 0.2 at Rs = 80e6 / (2 M rf)
symbols per second and rf from 1 to 2. It has two parts:

- in-band ripple, the raised-cosine weighted mean of abs(H(f) / H(0) - 1)^2 over
  abs(f) < 0.6 Rs,
- alias, the power that folds onto abs(f) < 0.6 Rs at the output rate from an
  adjacent carrier of the same spectrum centred on every alias frequency
  k 80e6 / M, for k from 1 to M - 1.

H is the whole chain with the quantized coefficients of `Constants`_. The sum
of both parts must be below -50 dB at every R from 1 to 16 with HB = 1 or 2.
The recommended rate split of `Interface` uses only these combinations. With
HB = 0, which is legal only for R >= 2, the CIC alone rejects the alias bands
and the figure is reported but not required.
``dv/tests/check_frontend_response.py`` evaluates every combination at rf of
1, 1.5 and 2, prints one line per check and exits non-zero on a miss.

.. list-table::
   :header-rows: 1

   * - Combination
     - Worst total
     - At
   * - HB = 1 or 2, every R
     - -60.8 dB
     - R = 1, HB = 2, rf = 1
   * - HB = 0 (reported only)
     - -39.0 dB
     - R = 2, rf = 1

The input is expected to be the channelizer's output band-limited to the
carrier (abs(f) < 0.6 Rs about its centre). The halfbands pass noise up to
about the Nyquist frequency of their output, rf Rs, and the Farrow interpolator
resamples to two samples per symbol with no filter ahead of it, so noise
between 1.4 Rs and rf Rs folds onto the band of the matched filter. Noise
that is white over the 80 MHz input therefore lowers the SNR by an amount
that grows with rf. The table gives the mean loss of the unique-word SNR
estimate (`Acquisition`, section Phase, amplitude and noise) against the
same estimate after an ideal matched filter on the same input at the exact
symbol times. The bursts are QPSK at Es/N0 10 dB with 128-symbol words, 40 per
line, on the bit-accurate model, as measured by ``make measure``
(``unit_front.py --measure-acq band``). In the last column the noise has the
same density inside abs(f) < 0.6 Rs and none outside.

.. list-table::
   :header-rows: 1

   * - R, HB
     - rf
     - Loss, white noise
     - Loss, noise band-limited to the carrier
   * - 1, 1
     - 1.0
     - 0.12 dB
     - 0.13 dB
   * - 1, 1
     - 1.4
     - 0.17 dB
     - 0.10 dB
   * - 1, 1
     - 1.7
     - 0.65 dB
     - 0.10 dB
   * - 1, 1
     - 2.0
     - 1.82 dB
     - 0.09 dB
   * - 4, 2
     - 1.0
     - 0.14 dB
     - 0.13 dB
   * - 4, 2
     - 1.7
     - 0.57 dB
     - 0.14 dB
   * - 4, 2
     - 2.0
     - 1.73 dB
     - 0.16 dB
   * - 16, 2
     - 1.0
     - 0.19 dB
     - 0.14 dB
   * - 16, 2
     - 2.0
     - 1.76 dB
     - 0.12 dB

With noise band-limited to the carrier the loss is 0.1 to 0.2 dB at every
rf. With white noise it stays within 0.1 dB of that up to rf 1.4 and grows to
about 0.6 dB at rf 1.7 and 1.8 dB at rf 2, whatever R and HB.
