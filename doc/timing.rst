Timing recovery
===============

``hhb_tim`` holds the burst buffer and the symbol timing recovery. Resampled
samples from ``hhb_rsmp`` are written into the buffer as they arrive. A read
engine takes each burst from the buffer twice. Pass 1 interpolates with the
nominal ratio and forwards every matched-filter output at two samples per
symbol for the unique-word search in ``hhb_acq``. When ``hhb_acq`` answers,
pass 2 replays the burst from a few symbols ahead of the unique word with the
interpolator phase preset on the reported timing, closes the Gardner timing
loop and forwards one on-time matched-filter output per symbol. Both passes are
functions of the buffered samples and the job only.

The datapath is a Farrow interpolator, a 25-tap matched filter and, in pass 2,
an AGC, a prefiltered Gardner detector and a PI loop filter that sets the
interpolator step. Every value below is an integer, and every stage is exact
integer arithmetic followed by the stated rounding and saturation.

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
     - clock, active-low reset, active-high soft reset, either resets the unit
   * - ``s_smp_tvalid``, ``s_smp_tdata``, ``s_smp_tkind``
     - in
     - 1, 32, 3
     - resampled stream, I [15:0] and Q [31:16] in Q1.15, no backpressure
   * - ``s_job_valid``, ``s_job_ready``, ``s_job_data``
     - in, out, in
     - 1, 1, 369
     - jobs from ``hhb_rsmp``
   * - ``m_job_valid``, ``m_job_ready``, ``m_job_data``
     - out, in, out
     - 1, 1, 266
     - jobs to ``hhb_acq``
   * - ``m_mf_tvalid``, ``m_mf_tready``, ``m_mf_tdata``, ``m_mf_tkind``
     - out, in, out, out
     - 1, 1, 32, 3
     - matched stream, I [15:0] and Q [31:16] in Q1.15
   * - ``m_res_valid``, ``m_res_ready``, ``m_res_data``
     - out, in, out
     - 1, 1, 17
     - one result record per burst, see `Result record`_
   * - ``s_uw_valid``, ``s_uw_ready``
     - in, out
     - 1 each
     - unique-word answer handshake, one answer per non-empty burst
   * - ``s_uw_found``, ``s_uw_pos``, ``s_uw_frac``
     - in
     - 1, 16, 16
     - answer contents, see `Replay`_
   * - ``ovf_sample``
     - out
     - 1
     - one-cycle pulse for every data sample dropped at the buffer
   * - ``busy``
     - out
     - 1
     - high while the unit holds a job, a marker, a sample or a record

Notation
--------

``rnd(x, s)`` is ``(x + 2^(s-1)) >> s`` with an arithmetic shift, so halves
round towards plus infinity. ``floor(x, s)`` is ``x >> s`` with an arithmetic
shift. ``satN(x)`` clamps x to the N-bit two's complement range
[-2^(N-1), 2^(N-1) - 1]. ``S`` is the job field ``STEP`` (rf in units of
2^-22). I and Q are processed by identical, independent arithmetic unless a
formula combines them.

Burst buffer
------------

The buffer holds 1,024 samples in one two-port RAM of 32-bit words. Data beats
are written in arrival order. Markers do not take RAM words. Each SOB and EOB is
placed in a 16-entry marker FIFO together with its buffer position, so a marker
is never dropped. A burst's length Lb is the number of its data samples that
were written, and buffered sample n (n from 0 to Lb - 1) is the n-th written
sample after its SOB.

A data beat is written when fewer than 1,024 samples are held. Otherwise it is
dropped, ``ovf_sample`` pulses for one cycle and the burst's OVF flag is set. A
data beat outside a burst (after an EOB and before the next SOB) is ignored.
Samples are held from their burst's SOB until they are freed, as follows.

.. list-table::
   :header-rows: 1

   * - Read engine state
     - Samples of the current burst that are held
   * - pass 1, the EOP, or waiting for the answer
     - every sample from the first one
   * - pass 2
     - every sample from the oldest one still in the interpolator window (sample m - 3 of the current interpolant, and at pass-2 start sample m - 3 of the first pass-2 interpolant)
   * - answered with found = 0
     - none, samples are freed as they arrive until the EOB
   * - after the EOB has been issued
     - none

The marker FIFO holds the markers of eight bursts. Upstream units must not
place more bursts than that in the buffer at once, and the bound checker flags
a marker that finds the FIFO full.

Interpolator
------------

An interpolant is requested at a position q in buffered samples, an integer
with 24 fractional bits that can be negative. Its base is m = floor(q, 24) and
its fractional interval is mu = (q mod 2^24) >> 8, unsigned 16 bits. The
window is x[m - 3] to x[m + 4], and x[n] is zero for n < 0 and for n >= Lb.

The Farrow structure is cubic in the centred interval t = mu - 2^15 (signed,
LSB 2^-16, from -0.5 to just below 0.5) with eight-tap branch filters c[p][i]
(p = 0 to 3, i = 0 to 7 for samples m - 3 + i), signed 15 bits, LSB 2^-13.
Each branch is symmetric about the window centre for even p and antisymmetric
for odd p (c[p][7 - i] = (-1)^p c[p][i]), so only the newer half
c[p][4..7] is stored and every branch filter takes the sums or differences of
the four sample pairs x[m + 1 + i] and x[m - i]. The branches are a minimax
fit, by iterated weighted least squares with that symmetry imposed, of the
polynomial response to exp(j 2 pi f mu) over abs(f) <= 0.3 cycles per buffered
sample (0.6 Rs at rf = 1) and mu from 0 to 1. The worst interpolation error of
the quantized coefficients over that band is -47.6 dB.
``rtl/gen/gen_tim_tables.py`` generates the coefficients, and its function
``farrow_table()`` returns them as a 4 by 8 integer array.

.. list-table::
   :header-rows: 1

   * - Step
     - Arithmetic
     - Result
   * - branch
     - v_p = sat20(rnd(sum_i c[p][i] x[m - 3 + i], 11))
     - LSB 2^-17
   * - square
     - t2 = floor(t t, 16)
     - unsigned 15 bits, LSB 2^-16
   * - cube
     - t3 = floor(t2 t, 16)
     - signed 14 bits, LSB 2^-16
   * - output
     - z = sat16(rnd(2^16 v_0 + v_1 t + v_2 t2 + v_3 t3, 18))
     - Q1.15

The sum of the coefficient magnitudes of any branch is below 2.8, so the
branch saturation never acts. The polynomial is summed in the power basis with
one rounding rather than in Horner form, because the powers of t are formed
while the branch filters run and the interpolator then takes five clock
cycles. The window and mu are registered at the interpolator's input, and mu
is squared in the pre-add stage, so t2 is ready for the branch stage and t3
for the power-term stage, which registers all three power products before the
final sum. Against the exact polynomial of the same branch outputs the error is
at most 0.5 + abs(v_2) / 2 + 3 abs(v_3) / 4 output LSB (v_p in real units), from the
output rounding and the floors of the powers of t.

Matched filter
--------------

The matched filter has 25 symmetric taps h[n] for n = -12 to 12 (plus and minus
6 symbols), signed 14 bits, LSB 2^-13. The taps are the unit-energy
root-raised-cosine pulse with roll-off 0.2 sampled at half-symbol spacing and
halved, refined by a ridge least-squares fit (weight 0.1 on the distance from
those taps) that drives the combined response with an untruncated transmit
pulse towards a Nyquist pulse. With the quantized taps its truncation ISI is
-65.2 dB, its loss against the ideal matched filter is about 0.001 dB, and its
on-time gain is 1.000013. A noiseless input of unit-amplitude symbols (each
symbol a_k shaped by the unit-energy pulse in symbol time, so that the input
is sum a_k p(t - k)) therefore gives on-time outputs equal to a_k. The function ``mf_table()`` returns the 25 taps.

The output for interpolant j is

  y_j = sat16(rnd(sum_{n=-12..12} h[n] z_{j+n}, 13))

in Q1.15. y_j depends on interpolants j - 12 to j + 12 of the same pass, so
every pass produces 12 interpolants beyond its last forwarded output. The
matched stream carries y_j unscaled, I in [15:0] and Q in [31:16].

Pass 1
------

Pass 1 requests interpolants j = -12, -11, ... at q_j = 4 S j, so interpolant 0
falls exactly on the burst's first buffered sample and the ratio is exactly rf.
It forwards y_k as a DATA beat for k = 0, 1, ... while floor(q_k, 24) < Lb,
which is the pass-1 sample index k of the interface. The number of such outputs
is K1 = ceil(2^22 Lb / S).

Pass 1 ends when ``hhb_acq`` answers. Beats of pass 1 that have not been
offered on ``m_mf`` up to the cycle of the answer are dropped, and a beat
already offered is still transferred. The number of pass-1 beats in the stream
can therefore be any prefix of the sequence that includes y_0.

If the burst's samples end first, pass 1 forwards all K1 outputs, sends one
EOP and then waits for the answer. ``hhb_acq`` answers at the EOP at the
latest, so a burst shorter than its search window does not stall the unit. An
answer that arrives before the EOP has been issued cancels it, and an EOP that
has not been offered when the answer arrives is dropped like a pass-1 beat.
The EOP is therefore never offered after the answer, and a burst answered
before its last pass-1 output sends none.

Replay
------

The answer gives the pass-1 index of the first unique-word symbol's on-time
output as tau = pos + frac 2^-16 (``s_uw_pos`` unsigned integer part,
``s_uw_frac`` unsigned fraction). Because pass-1 output k lies at buffered
position k rf and both filters have zero delay by construction, the unique
word's on-time position in buffered samples is

  T = rnd((pos 2^16 + frac) S, 14)

with 24 fractional bits. With found = 1, SOR is sent and pass 2 runs. With
found = 0 the read engine frees the burst's samples and sends EOB when the
burst's EOB marker has arrived.

Pass 2 counts symbols s from 0 and requests the on-time interpolant of symbol s
as j = 2s and its following midpoint as j = 2s + 1. With the replay lead
L = ``HHB_REPLAY_LEAD`` (8), symbol L is the first unique-word symbol. The
interpolants run from j = -14 with

  q_{-14} = T - 4 S (2L + 14)

  q_{j+1} = q_j + w(floor((j + 1)/2))

so the positions are preset on the nominal grid, and the on-time interpolants of
symbols 0 to L fall at pass-1 positions tau - 2L to tau until the loop's first
correction takes effect. The step w(s) is defined in `Timing loop`_.

Pass 2 forwards y_{2s} as a DATA beat for symbols s = 0 to L - 1 and then for
every s >= L while floor(q_{2s}, 24) < Lb. The first symbol that fails this
rule ends the burst, so the last symbol is the last one whose on-time base m
lies inside the burst. The interpolants beyond it are still requested for the
matched filter, and then EOB is sent.

Timing loop
-----------

The loop runs in pass 2 only, on the matched-filter outputs y_j for j >= -2.
Its state (gain, integral, detector history and queued corrections) is
cleared by every marker, so each pass 2 starts from the values below.

AGC
~~~

The AGC scales the detector input and never the forwarded stream. The gain g is
unsigned 20 bits, LSB 2^-12, and the interpolants of symbol s (j = 2s and
2s + 1) are scaled by g_s:

  u_j = sat16(rnd(y_j g_{floor(j/2)}, 12))

Each pass 2 measures the burst's level on symbols L to L + 7, which are the
first eight symbols from the unique word on, loads a start gain computed from
that level and then closes the AGC loop. With the AGC delay A = 8 symbols and
the start symbol s0 = L + 8 + A = 24, the gain is

.. list-table::
   :header-rows: 1

   * - Symbols
     - Gain
   * - -1 to s0 - 1
     - g_s = 0
   * - s0 to s0 + A
     - g_s = G0
   * - above s0 + A
     - g_s = min(max(g_{s-1} + D_{s-1-A}, 2^8), 2^20 - 1)

The timing loop holds the replay timing until the start gain has taken effect
on every input of the detector. Through the prefilter, e_s reads u_{2s-4} to
u_{2s+2}, so the outputs e_{s0-1} to e_{s0+1} would combine zero inputs with
gained ones. Such an error can be twenty times its normal size and would move
the timing by several hundredths of a symbol for about 200 symbols. The
detector output is therefore held at zero up to symbol s0 + 1, and the first
detector output that counts is e_{s0+2}.

The start gain is computed from the unscaled power of the measured symbols.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Arithmetic
     - Format
   * - unscaled power
     - r_s = (yI_{2s}^2 + yQ_{2s}^2) >> 6
     - unsigned, LSB 2^-24
   * - level
     - R = r_L + r_{L+1} + ... + r_{L+7}
     - unsigned 29 bits, LSB 2^-24
   * - gain exponent
     - n = lg(T_agc) - lg(R) + 560
     - unsigned 10 bits, 1/32 octave
   * - start gain
     - G0 = floor(E[n mod 32] 2^(floor(n/32) - 15)) for 256 <= n < 640, 2^8 for n < 256, 2^20 - 1 for n >= 640
     - unsigned 20 bits, LSB 2^-12

The logarithm lg counts 16 units per octave. For x >= 1 with e = floor(log2 x)
and f = floor(x 2^(4-e)) - 16 (the four bits below the leading one),
lg(x) = 16 e + M[f], and lg(0) = 0. The tables are M[f] = round(16 log2(1 +
f/16)) for f = 0 to 15 and E[r] = round(2^(15 + r/32)) for r = 0 to 31, which
the functions ``agc_log_table()`` and ``agc_exp_table()`` return. G0 is then
within 0.35 dB of 2^12 sqrt(T_agc 2^-16 / (R 2^-27)), the gain that brings the
mean on-time power of the measured symbols to the target. R includes noise, so
the start gain normalizes signal plus noise, as the loop does.

For every symbol s >= s0 the on-time output gives the scaled power, the error
against the target and the hold decision. Earlier symbols give no change.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Arithmetic
     - Format
   * - scaled power
     - p_s = rnd(uI_{2s}^2 + uQ_{2s}^2, 14)
     - unsigned, LSB 2^-16
   * - error
     - d_s = T_agc - p_s
     - signed 19 bits, LSB 2^-16
   * - hold
     - h_s = r_s < F_agc
     - unscaled power, LSB 2^-24
   * - normalized error
     - m_s = rnd(K_agc d_s, 14)
     - signed 21 bits
   * - gain change
     - D_s = 0 if h_s, else rnd(g_s m_s, 16)
     - signed, LSB 2^-12

T_agc is the job's ``AGC_TARGET`` (unsigned, power LSB 2^-16, full scale of
Q1.15 being power 1), F_agc is ``AGC_FLOOR`` (unsigned, power LSB 2^-24) and
K_agc is ``AGC_K`` (unsigned). Linearized at p = T, the AGC is a first-order
loop on log g with loop gain 2 K_a, where K_a = K_agc 2^-30 T_agc. For a
programmed AGC bandwidth BnTs the gain calculator therefore sets
K_agc = round(2^30 c K_a / T_agc) with K_a = 2 BnTs / (1 + 2 BnTs) and the
delay correction factor c of the gain calculator (`Control`, section Loop gain
calculator), which holds the bandwidth of the delayed loop within 3 % of the
programmed value over the supported AGC range of up to 0.03.

An input of amplitude a LSB RMS gives on-time outputs of power (a / 2048)^2,
so at the recommended target the start gain is 1024 / a. It is in range from
4 LSB RMS (-54 dBFS), where G0 reaches 2^20 - 1, up to full scale, where G0 is
about 0.5, and the loop then starts at its nominal gain over that whole range.
Below 4 LSB RMS the gain stays at its maximum and the detector gain falls with
the level.

The recommended reset values are ``AGC_LEVEL`` = 0x0010_4000 (target power
0.25, so the detector input has amplitude 0.5, and floor power 2^-20, the
on-time power of a 2 LSB RMS input) and ``AGC_LOOP`` = 0x0148 (BnTs 0.005). At
that target the on-time detector inputs stay below 0.55 of full scale for every
constellation. The midpoints stay below 0.74 for QPSK, reach full scale only
for the worst 8PSK pattern, and saturate for fewer than 10^-4 of the 16APSK
midpoints, which only adds detector noise. A higher target leaves less
headroom.

Detector prefilter
~~~~~~~~~~~~~~~~~~

The Gardner detector has strong self-noise at roll-off 0.2, because the
midpoint samples carry the inter-symbol interference of the neighbouring
symbols. A five-tap prefilter at half-symbol spacing on the detector input
removes most of it. Its taps p[-2..2] are symmetric, signed 16 bits, LSB
2^-12, and for every j >= -2

  f_j = sat16(rnd(p[2] (u_{j-2} + u_{j+2}) + p[1] (u_{j-1} + u_{j+1}) + p[0] u_j, 12))

with u_j = 0 for j < -2. The shape minimizes the detector's self-noise density
at zero frequency for QPSK without noise, which falls by 14.5 dB against the
plain detector, and the scale gives the prefiltered detector the slope of the
plain one below, so the loop gains are unchanged. The function
``prefilter_table()`` of ``rtl/gen/gen_tim_tables.py`` returns the taps
(4145, -9756, 12719, -9756, 4145). The prefilter never changes the forwarded
stream or the AGC.

Gardner detector
~~~~~~~~~~~~~~~~

For every symbol s >= 0 the detector uses the prefiltered on-time outputs of
symbols s - 1 and s and the midpoint between them:

  e_s = rnd((fI_{2s-2} - fI_{2s}) fI_{2s-1} + (fQ_{2s-2} - fQ_{2s}) fQ_{2s-1}, 14)

signed 20 bits, LSB 2^-16, never saturated. For s < s0 + 2 the detector output
is e_s = 0 (see `AGC`_). Because f_{2s} needs u_{2s+2}, e_s
is known after matched-filter output 2s + 2. Its mean is Kd eps, where eps is
the timing error in symbols, positive when the on-time interpolants lie before
the symbol centres (sampling early). With the detector input at power P on
time, and no noise,

  Kd = kappa P,    kappa = 0.6093

in real units of e (e times 2^-16). At AGC lock P equals the target, so
Kd = 0.6093 T_agc 2^-16, which is 0.1523 at the recommended target. The function
``gardner_slope()`` returns kappa, and the quantized prefilter gives 0.6095.

PI loop filter and NCO step
~~~~~~~~~~~~~~~~~~~~~~~~~~~

K1 is ``TIM_K1`` (unsigned, LSB 2^-16) and K2 is ``TIM_K2`` (unsigned, LSB
2^-22). Both include 1/Kd, so the gain calculator sets
K1 = round(2^16 c K1n / Kd) and K2 = round(2^22 c^2 K2n / Kd) from the
normalized second-order gains K1n and K2n and the delay correction c. For
every symbol s >= 0 the PI output reads the integral before it takes e_s:

  v_s = clamp(2^6 K1 e_s + I_{s-1}, 2^37)

  I_s = clamp(I_{s-1} + K2 e_s, 1374389535)

with I_{-1} = 0. The integral I is signed with LSB 2^-38, and clamp(x, b)
limits x to [-b, b]. The integral bound is 0.5 % of the symbol rate. The bound
on v is 0.5, which neither the proportional term nor the noise reaches at any
supported BnTs (0.002 to 0.02), so only the integral term is ever limited.
With D = ``HHB_TIM_LOOP_DELAY`` (8) the step is

  w(s) = 4 S    for s < D + 7

  w(s) = 4 S + rnd(S rnd(v_{s-D-7}, 14), 22)    for s >= D + 7

with 24 fractional bits, which is rf (1 + v). The step w(s) is added twice,
into the on-time interpolant 2s and into the midpoint 2s + 1, so v_k moves the
on-time interpolant of symbol k + D + 7 by half its share and every later
on-time interpolant by all of it. The move of a correction is therefore centred
on the midpoint interpolant 2(k + D + 7) + 1, half a symbol after the on-time
interpolant of symbol k + D + 7. The prefiltered on-time output of symbol
k + D is the first detector input that the correction changes, which is how
the delay of D symbols is counted. The delay is the same at every rate. The
detector sees the move through the matched filter and the prefilter, whose
taps spread it over the outputs of symbols k + D to k + D + 14, and the gain
calculator corrects K1 and K2 for this loop as it stands (`Control`, section
Loop models).

The delay is counted at the prefilter output, not at the interpolant, because
e_k is available only after interpolant 2k + 14. Counted at the interpolant, a
delay of 8 symbols would leave 2 interpolants for the whole interpolator,
filter and loop pipeline, and pass 2 would run at a small fraction of an
interpolant per clock.

The rate offset of a burst is sat16(rnd(I_{last-1}, 18)) (signed, LSB
2^-20), where last is the last forwarded symbol. The last detector output that
reaches the integral is e_{last-1}, which needs matched-filter outputs up to
y_{2 last}. The detector output of the last symbol would need matched-filter
outputs beyond the end of the pass, so it is never formed. The integral bound
keeps the offset within -5243 to 5243, so the saturation never acts. It is
known only at the end of pass 2, after the job has left (see `Jobs`_), and
leaves on the result port instead.

Because the EOB clears the loop, the read engine offers the EOB of a pass 2
only when three conditions hold together: the burst's EOB marker has arrived,
every beat that the read engine has issued has been written into the output
FIFO, and the AGC, prefilter, detector and loop stages hold no symbol. The
last of these is met in the clock after I_{last-1} has been written, so the
EOB never clears an integral that is still waiting for a detector output.

Supported ratios
~~~~~~~~~~~~~~~~

The interpolator and the read engine support every step w from 2^23 to
3 2^24 in units of 2^-24 buffered samples, which is a ratio of buffered samples
per interpolant from 0.5 to 3. That covers the descriptor's range of rf from 1
to 2 with the largest correction that v can carry (plus or minus 0.5), and so
contains every ratio from 1 less 1,000 ppm to 2 plus 1,000 ppm plus the
integral bound. The fractional position and the step add to at most
2^26 - 1, so the integer advance of an interpolant is 0 to 3 buffered samples
and fits the 2-bit carry. An advance of 0 repeats the window (ratios below 1),
and an advance of 3 shifts three samples into it (ratios above 2). Only the
rate changes with the advance. At ratios above 2 the window takes up to three
clocks per interpolant, and pass 2 then reads one buffered sample per clock.

Flush and burst boundaries
--------------------------

Samples beyond the burst's last buffered sample and before its first one read
as zero, and each pass requests interpolants 12 beyond its last forwarded
output, so the last symbols see zeros across the filters' span. The next burst
starts with the interpolator window, the matched-filter delay line and the loop
state cleared. The read engine finishes one burst before it starts the next,
so the outgoing burst's flush uses no state of the incoming one.

Stream contents
---------------

.. list-table::
   :header-rows: 1

   * - Case
     - Beats on ``m_mf`` for the burst
   * - empty burst (SOB directly followed by EOB)
     - SOB, EOB, no answer expected
   * - unique word found during pass 1
     - SOB, a prefix of the pass-1 outputs, SOR, the pass-2 symbols, EOB
   * - unique word found at the EOP
     - SOB, all K1 pass-1 outputs, EOP, SOR, the pass-2 symbols, EOB
   * - no unique word, answered during pass 1
     - SOB, a prefix of the pass-1 outputs, EOB
   * - no unique word, answered at the EOP
     - SOB, all K1 pass-1 outputs, EOP, EOB

Every marker (SOB, SOR, EOP and EOB) carries the tag in ``tdata[15:0]`` with
the other bits zero.

Jobs
----

Up to four jobs are queued, and ``s_job_ready`` is high while the queue has
room. The read engine takes the head job when it starts a burst at its SOB,
and a SOB waits in the marker FIFO until a job is queued. It reads
``TAG``, ``STEP``, ``TIM_K1``, ``TIM_K2``, ``AGC_K``, ``AGC_TARGET`` and
``AGC_FLOOR``, and offers the job on ``m_job`` before it sends the SOB. The
SOB waits until the job has been transferred. Passing the job with the EOB
would deadlock, because ``hhb_acq`` waits for the job at the SOB and answers
only after pass 1, while the EOB waits for the answer.

The job carries ``OVF`` set when a sample of the burst had been dropped before the
first cycle of the offer. ``OVF`` is fixed in that cycle, and ``m_job_valid``
stays high with ``m_job_data`` stable until ``m_job_ready`` is high. The timing
fields end here, and the record from ``UW`` on passes unchanged with ``OVF`` on
top. A later drop, including one while the job waits, shows on ``ovf_sample``
and in the burst's result record.

Result record
-------------

Every burst, empty bursts included, pushes one record on ``m_res`` when its EOB
is transferred on ``m_mf``. Records therefore leave in burst order.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [15:0]
     - timing rate offset of `Timing loop`_, signed, LSB 2^-20, zero for a burst without pass 2
   * - [16]
     - OVF, 1 when any data sample of the burst was dropped at the buffer

The rate offset travels with the EOB through the output FIFO. When the EOB is
transferred, the record is placed in a one-entry register, and ``m_res_valid``
stays high with ``m_res_data`` stable until ``m_res_ready`` is high. An EOB at
the head of the output FIFO is not offered while that register is full, so an
EOB is held as long as the previous burst's record has not been accepted.

Throughput
----------

Pass 1 requests up to one interpolant per clock and pass 2 reads up to one
buffered sample per clock. In pass 2 the step of symbol s needs v_{s-D-7},
which needs interpolant 2(s - D - 7) + 14 = 2s - 16. The step is taken when
interpolant 2s - 1 is requested, because it sets the position of interpolant
2s. The latency from the request of interpolant 2s - 16 to the step is 17
clocks, so interpolant 2s - 1 can be requested no earlier than 17 clocks
after interpolant 2s - 16, and the read engine then waits for the loop.

.. list-table::
   :header-rows: 1

   * - Stage
     - Clocks
   * - interpolator (input register, pre-add, branch products and outputs, power terms, sum)
     - 5
   * - matched filter (pre-add and products, sum)
     - 2
   * - AGC (capture, scaling)
     - 2
   * - prefilter (saturation and pre-add, products, sum)
     - 3
   * - detector and loop filter (products, error, gains, PI output, ratio)
     - 5

The interpolator and the matched filter take one interpolant per clock in both
passes. The AGC and the detector take one symbol per two clocks, which pass 2
never exceeds because every symbol has two interpolants. Each of their
multipliers serves two products of a symbol on two clocks, as follows.

.. list-table::
   :header-rows: 1

   * - Multiplier
     - First clock
     - Second clock
   * - AGC squarer, one per component
     - unscaled on-time output, for r_s
     - scaled on-time output, for p_s
   * - AGC loop multiplier
     - K_agc d_s
     - g_s floor(K_agc d_s, 14), with g_s added once more in the next clock where bit 13 of K_agc d_s is set, which gives g_s m_s
   * - detector product, one per component
     - previous on-time input times the midpoint, at the midpoint
     - midpoint times the new on-time input, at the on-time input
   * - loop gain multiplier
     - K1 e_s, on the loop path
     - K2 e_s, one clock later

The integral takes K2 e_s one clock after the proportional path has read it,
which is in time because the next symbol's detector output comes at least two
clocks later.

A step that arrives while the read engine waits for it is used in the same
clock. Because each such window overlaps the next by 14 interpolants, pass 2
requests at most 15 interpolants in 17 clocks (0.88 per clock), which is 0.88
buffered samples per clock at rf = 1 and one sample per clock at rf of 1.14
and above. The waiting changes no value. ``m_mf``
backpressure stops the read engine through a 64-beat output FIFO, and the
buffer keeps accepting input.

Back-to-back bursts need this rate. The shortest burst at 20 Msym/s, where
rf = 1 and 0.5 samples arrive per clock, carries one codeword at Z = 32 in
16APSK rate 5/6 (192 data symbols, no pilots), a 128-symbol unique word at the
start of its search window and half the 8-symbol guard at each end, so it
lasts 328 symbols or 1,312 clocks. Its answer comes about 755 clocks after its
first sample, when pass 1 has read about 308 samples. Pass 2 then reads about
694 buffered samples, and the read engine spends about 33 clocks of every
burst outside the passes (6 from the answer to pass 2 and 27 from the last
interpolant to the next SOB). The next burst's pass 1 catches up with the input
before its own answer only when it starts at most about 308 clocks late. Pass
2 must therefore read at least 694 / (1312 - 755 - 33 + 308) = 0.83 buffered
samples per clock, or the backlog grows by every burst until the buffer
overflows.

.. list-table::
   :header-rows: 1

   * - Figure
     - Required
     - Measured
     - Make target
   * - pass-2 rate of the fastest burst, one codeword at 20 Msym/s
     - 0.83 samples per clock
     - 0.88 (699 interpolants in 791 clocks)
     - ``make test`` (case ``throughput``)
   * - burst buffer peak in the same case
     - 1,024 samples
     - 390 samples
     - ``make test`` (case ``throughput``)

The case prints both figures, which the timing checker collects when the
plusarg ``tim_figures`` is given. The peak is reached during the first burst,
and the one-codeword bursts that follow stay below it.

Filter block
------------

The interpolator and the matched filter form ``hhb_tim_filter``, which is
hardened as a block of its own and placed in the layout of ``hhb_tim`` as a
macro (`Synthesis`, section Partition). Its default parameters are those that
``hhb_tim`` gives it. Every input of the block enters a flop directly, the
valid through the gate of its synchronous reset, and every output leaves a
flop. The layout's hold repair pads
every input path to the insertion delay of the block's clock tree, and a pad
ahead of logic would take its delay from the setup slack of a full stage.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst``
     - in
     - 1 each
     - clock, and the unit's registered reset
   * - ``s_tok_window``, ``s_tok_mu``
     - in
     - 256, 16
     - interpolator window and mu of a token, from registers of the read engine
   * - ``s_tok_valid``, ``s_tok_side``
     - in
     - 1, 24
     - valid and side fields of the same token, one clock after its window and mu
   * - ``interp_valid``
     - out
     - 1
     - interpolator output valid, for ``busy``
   * - ``m_valid``, ``m_data``, ``m_side``
     - out
     - 1, 32, 24
     - matched-filter output with the token's side fields

The read engine decides a token in the clock it issues it, from the loop step
and the answer of ``hhb_acq``, so its valid and side fields are registered in
``hhb_tim`` before they enter the block. The window and mu are registers of the
read engine and are registered once more at the interpolator's input, where the
valid and the side fields enter its delay line, which is therefore one stage
shorter than its datapath. The matched filter forms its pre-add and its
products in one stage, so the block takes seven clocks from the window to the
matched-filter output, and the loop latency of `Throughput`_ is 17 clocks.

Resets
------

``rst_n`` and ``soft_rst`` have the same effect. The unit drops every job,
marker and queued beat, clears all loop state, frees the whole buffer and
empties the record register. While either is asserted, and in the cycle after,
``s_job_ready`` and ``s_uw_ready`` are low and input beats are ignored without
``ovf_sample``. ``m_job_valid``, ``m_mf_tvalid`` and ``m_res_valid`` are low
from the second cycle of a reset to the cycle after it, and ``busy`` is low in
the cycle after. The valids can still be high in the first cycle of a reset,
but no transfer takes place in that cycle, because ``hhb_acq`` holds
``s_mf_tready`` and ``s_job_ready`` low while either reset is asserted
(`Acquisition`, section Resets) and ``hhb_out`` drops every result record it
takes during a reset (`Output`, section Resets).

Most registers are reset from a flop of the two reset inputs, so they leave
reset one cycle after the inputs are released, and the readies stay low in
that cycle. The readies are gated by the reset inputs. The read engine's state,
the output FIFO and the record register hold the sources of the valid outputs
and are reset from the first cycle of a reset, and ``m_job_valid``,
``m_mf_tvalid`` and ``m_res_valid`` are driven by them with no gate from the
reset inputs. A reset input arrives at 30 % of the clock period and the valid
outputs are due at 35 % (`Synthesis`, section Port budgets), which leaves no
time for a gate between the two pins, nor for the buffer tree of the unit's
reset.
``hhb_tim_filter`` takes the registered reset, which reaches none of its
outputs.
