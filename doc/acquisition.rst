Acquisition
===========

``hhb_acq`` finds the unique word of a burst in the pass-1 stream of
``hhb_tim``, reports its position and fractional timing so that ``hhb_tim`` can
replay the burst, and estimates the carrier frequency, phase, amplitude and
noise variance on the replayed unique-word symbols. It forwards the symbols
that follow the unique word, unchanged, to ``hhb_trk`` together with the job
that carries the estimates.

The unit has an input side and an output side joined by a symbol FIFO and a
queue of finished jobs. The input side handles one burst at a time (search,
replay and estimation), while the output side can still be sending the
previous burst.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 80 MHz clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``soft_rst``
     - in
     - 1
     - synchronous soft reset, active high, same effect as ``rst_n``
   * - ``s_mf_tvalid``, ``s_mf_tready``
     - in, out
     - 1 each
     - matched stream handshake
   * - ``s_mf_tdata``
     - in
     - 32
     - I [15:0], Q [31:16], tag on markers
   * - ``s_mf_tkind``
     - in
     - 3
     - DATA, SOB, EOB, SOR or EOP
   * - ``s_job_valid``, ``s_job_ready``, ``s_job_data``
     - in, out, in
     - 1, 1, 266
     - job from ``hhb_tim``
   * - ``m_job_valid``, ``m_job_ready``, ``m_job_data``
     - out, in, out
     - 1, 1, 238
     - job to ``hhb_trk``
   * - ``m_uw_valid``, ``m_uw_ready``
     - out, in
     - 1 each
     - search answer handshake
   * - ``m_uw_found``
     - out
     - 1
     - 1 when a unique word was found
   * - ``m_uw_pos``
     - out
     - 16
     - pass-1 sample index of the first unique-word symbol, integer part
   * - ``m_uw_frac``
     - out
     - 16
     - fractional part of that position, unsigned, LSB 2^-16 sample
   * - ``m_sym_tvalid``, ``m_sym_tready``
     - out, in
     - 1 each
     - symbol stream handshake
   * - ``m_sym_tdata``
     - out
     - 32
     - I [15:0], Q [31:16], tag on markers
   * - ``m_sym_tkind``
     - out
     - 3
     - DATA, SOB or EOB
   * - ``busy``
     - out
     - 1
     - a job, a beat or an answer is held

Every handshake transfers when valid and ready are both high. A valid output
stays high, with its data stable, until it is accepted.

Job fields
----------

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``TAG``
     - read, matched against the SOB and copied into the output markers
   * - ``UW_LEN``, ``UW``, ``SEARCH``, ``UW_THR``
     - read
   * - ``NO_UW``
     - written, see `Beats and job per burst`_
   * - ``UW_METRIC``, ``UW_POS``, ``UW_FRAC``
     - written by the search
   * - ``FREQ_COARSE``, ``PHASE``, ``AMP``, ``INV_AMP``, ``SNR``
     - written by the estimation, only when pass 2 takes place

The upper part of the record, from ``NCW`` on, is passed on unchanged. The
unique-word fields end here, and the results are added as `Interface`
(section Job records) lays out. Below, L = ``UW_LEN`` + 1 is the
unique-word length in symbols, b_k is bit k of ``UW`` and W = ``SEARCH`` + 1 is
the search window in symbols.

Arithmetic conventions
----------------------

All quantities are integers. ``x >> s`` is an arithmetic shift right, which
rounds towards minus infinity. Where a step rounds, it adds 2^(s-1) before the
shift, and the text writes it out. Every intermediate width given below is wide
enough that nothing wraps unless a saturation is stated. ``sat(x, lo, hi)``
clamps x to the range [lo, hi]. A division written floor(a / b) has a, b >= 0
and is carried out by a restoring shift-subtract divider that returns
min(65535, floor(a / b)).

The vectoring CORDIC used in both passes is defined as follows, with I steps and
G = 2 guard bits. The table ``ATAN`` holds round(2^24 atan(2^-i) / (2 pi)) and is
listed in `Constants`_.

.. code-block:: text

   cordic(x, y, I):
       z = 0
       if x < 0: x, y, z = -x, -y, 2^23
       x = x << 2; y = y << 2
       for i in 0 .. I-1:
           if y >= 0: x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
           else:      x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
       magnitude = x >> 2
       angle = z wrapped into the signed 24-bit range (turns, LSB 2^-24)

The magnitude carries the CORDIC gain of about 1.6468. It is removed by
``gainfix(m) = (m * 39797 + 2^15) >> 16``.

Pass 1, correlator
------------------

The pass-1 samples z_n = I_n + j Q_n, n = 0, 1, ..., are the DATA beats after
the SOB, two per symbol. Samples before n = 0 are zero.

The differential product and the power of each sample are

.. code-block:: text

   dr = I_n I_{n-2} + Q_n Q_{n-2}
   di = Q_n I_{n-2} - I_n Q_{n-2}
   D_n = ((dr + 2^7) >> 8) + j ((di + 2^7) >> 8)        25-bit signed each
   P_n = (I_n^2 + Q_n^2 + 2^7) >> 8                       24-bit unsigned

The reference is real because c_k c*_{k-1} = (1 - 2 b_k)(1 - 2 b_{k-1}). With
s_i = +1 when b_i = b_{i-1} and -1 otherwise, for i = 1 .. L-1, the correlation
and the window energy at sample n are

.. code-block:: text

   C(n)  = sum_{i=1}^{L-1} s_i D_{n - 2(L-1-i)}                        31-bit signed
   E2(n) = sum_{i=1}^{L-1} (P_{n - 2(L-1-i)} + P_{n - 2(L-i)})         32-bit unsigned

so C(n) places the last unique-word symbol on sample n. The correlator is built
in transposed form with 127 taps spaced two samples apart, and E2 is a moving
sum over a delay line of the pair powers. The real and the imaginary part have
one tap chain each (``hhb_acq_corr_taps``), and each chain is laid out as a
separate block (`Synthesis`, section Partition). With L = 1 there are no taps,
C and E2 are zero, and the burst is never found.

The taps are neither reset nor cleared at the start of a burst. The tap of s_1
starts the sum and takes no partial sum from the taps behind it, so C(n) holds
only products of the burst from n = 2(L-2) on. The search never reads C before
n = 2L-3 (the sample ahead of the first candidate), and the correlator passes C
as zero before n = 2(L-2) and for L = 1, so its output never depends on an
earlier burst or on the state after reset.

The correlator, the magnitude and the peak search take one sample per clock.
The differential product is formed with three multipliers, as
I_{n-2} (I_n + Q_n) less Q_n (I_{n-2} - Q_{n-2}) for dr and less
I_n (I_{n-2} + Q_{n-2}) for di, which gives the same integers.

None of these stages is shared over two clocks, because pass 1 delivers a
sample in every clock while it catches up with the burst buffer (Timing,
section Throughput). At 20 Msym/s, a pass 1 held to one sample per two clocks
could never catch up. With the figures of the back-to-back case in that
section, each burst would then start about 265 clocks later than the one
before, until the buffer overflows.

The widths follow from the range of the pass-1 samples. At full scale dr, di
and I^2 + Q^2 reach 2^31 in magnitude, so D_n needs 25 bits and P_n 24 bits.
A sum of k differential products needs 1 + ceil(log2(k 2^23 + 1)) bits, so the
register of the transposed form that holds k products grows from 25 bits at
the far end of the line to 31 bits at the output, and C(n) fits in 31 bits.

The rounding shift of 8 is set by the weakest input that the timing unit's AGC
still handles (Timing, section AGC), 4 LSB RMS or a pass-1 amplitude of about
64 LSB. There the quantization of the input already puts a noise of about 400
(rms, in units of dr) into each product. Rounding D adds about 3 % to that noise
power, while a shift of 9 would add 13 % and a shift of 10 about 50 %. A
narrower D would therefore either saturate strong bursts, which lowers
2 Mc / E2 below the threshold, or lose resolution on weak ones, so D keeps 25
bits and the acquisition tables below are unchanged by the sizing. A shift
chosen per burst is not possible either, because the level of a burst is first
measured in pass 2 (Timing, section AGC).

The metric of sample n is

.. code-block:: text

   Mc(n) = gainfix(cordic(Re C(n), Im C(n), 16).magnitude)

Sample n crosses the threshold when Mc(n) > 0 and
Mc(n) 2^17 >= ``UW_THR`` E2(n). For a clean, correctly timed unique word
2 Mc / E2 is 1, so ``UW_THR`` is that ratio with LSB 2^-16.

Pass 1, search window and peak
------------------------------

The candidate position of the first unique-word symbol is p(n) = n - 2(L-1).
Only samples with 0 <= p(n) <= 2 W + 32 can be a first crossing. The 32 extra
samples (16 symbols) cover the delay of the resampler, the interpolator and the
matched filter, so that every unique word that starts between 0 and W symbols
after the start time is inside the window.

After the first crossing at n_c, the peak n_p is the first sample with the
largest Mc over the confirmation span n_c .. n_e, where

.. code-block:: text

   last = 2 W + 32 + 2(L-1)
   n_e  = min(n_c + max(2(L-1), 32), last) + 4

The span reaches one unique-word length past the crossing, because a window
that a unique word fills only partly after silence holds few products and can
cross early, while the true peak never lies beyond the last window position.
A word of 16 symbols or fewer can also cross on the random symbols ahead of it,
so its span is 32 samples, and its own peak then replaces that crossing.
Crossings are not tested again in the span. The values used next are
m0 = Mc(n_p), m- = Mc(n_p - 1) and m+ = Mc(n_p + 1), with Mc = 0 before n = 0.

The search ends with one of three outcomes, each fixed by the sample sequence
alone:

.. list-table::
   :header-rows: 1

   * - Outcome
     - Condition
     - Answer on ``m_uw``
   * - found
     - a crossing in the window, and sample n_e + 1 present
     - found = 1, pos, frac
   * - not found
     - sample ``last`` present and no crossing up to it
     - found = 0, pos = 0, frac = 0
   * - pass 1 ended
     - EOP, and neither condition met by the samples ahead of it
     - found = 0, pos = 0, frac = 0

Every burst with at least one pass-1 sample gets exactly one answer, and an
empty burst gets none. The answer stays offered until accepted.

A burst whose samples run out before an outcome is closed by the EOP that
``hhb_tim`` sends after its last pass-1 sample. The unit then takes no further
beat until it has answered. The samples already taken still pass through the
correlator and the peak search, and the answer is the outcome they decide, or
not found when they decide none. The answer therefore depends on the samples
ahead of the EOP and never on how far the search had come when the EOP
arrived. A found answer can follow the EOP, and ``hhb_tim`` then sends the SOR
as usual. An answer offered before the EOP is kept.

``hhb_tim`` sends an EOB without a prior answer only for an empty burst. A
non-empty burst that ends this way is handled as if an EOP preceded the EOB,
and is answered after it.

Fractional timing
-----------------

The parabola through the three magnitudes gives the offset of the true peak
from n_p in samples. With num = m+ - m- and den = 2 m0 - m- - m+:

.. code-block:: text

   if num == 0:          q = 0
   elif den <= |num|:    q = 32768
   else:                 q = floor(|num| 2^15 / den)            0 .. 32768

q is the magnitude of the parabola offset with LSB 2^-16 sample. The parabola is biased
for the raised-cosine shape of the correlation, so q is corrected by the
65-entry table ``BIAS`` with linear interpolation:

.. code-block:: text

   k = q >> 9;  f = q & 511;  k1 = min(k + 1, 64)
   corr = BIAS[k] + (((BIAS[k1] - BIAS[k]) f) >> 9)

``BIAS[k]`` is the true offset, LSB 2^-16 sample, at which the parabola of the
mean correlation shape returns k / 128. With g the raised-cosine pulse
(roll-off 0.2) and t the offset in symbols, two samples per symbol, that shape
is

.. code-block:: text

   g(t)^2 + g(t - 1) g(t + 1)

The second term comes from the symbols on either side of each product pair.
Their signs cancel against the reference for every word, so the term does not
average out as the other cross terms do. The position is then

.. code-block:: text

   base = n_p - 2(L-1)
   if num >= 0 or corr == 0:  pos = base,     frac = corr
   elif base == 0:            pos = 0,        frac = 0
   else:                      pos = base - 1, frac = 65536 - corr

A position before the first pass-1 sample is clamped to sample 0, because a
unique word cannot start ahead of its burst.

Search results
--------------

.. code-block:: text

   UW_METRIC = 65535                            if E2(n_p) == 0
             = floor(m0 2^17 / E2(n_p))         otherwise

``UW_METRIC`` is 2 Mc / E2 at the peak with LSB 2^-16, saturated. On a found
burst ``UW_POS`` = pos and ``UW_FRAC`` = frac. Otherwise the three fields are
written zero, except on an empty burst.

Pass 2
------

After the SOR, pass-2 beats are counted from j = 0. Beats j < 8
(```HHB_REPLAY_LEAD``) are dropped. Beats 8 .. 8 + L - 1 are the unique-word
symbols u_k, k = j - 8. Every later DATA beat is a data symbol and enters the
symbol FIFO unchanged. If the EOB arrives before all L unique-word symbols, the
missing u_k are zero.

Modulation is removed without a multiply, giving sqrt(2) u_k conj(c_k):

.. code-block:: text

   r_k = (1 - 2 b_k) ((I_k + Q_k) + j (Q_k - I_k))           18-bit signed each

Frequency
~~~~~~~~~

The Luise-Reggiannini estimator uses N = min(8, L-1) lags. Lag m sums over
the symbols k = max(m, N+1-m) .. L-1, so lags m and N+1-m hold the same number
of products. The angle of S is then pi (N+1) f for a clean word without a
normalization per lag, and a short word still uses nearly all its symbol
pairs:

.. code-block:: text

   B_k = sum_{m=max(1, N+1-k)}^{min(N, k)} r_{k-m}            21-bit signed each
   gr = Re r_k Re B_k + Im r_k Im B_k
   gi = Im r_k Re B_k - Re r_k Im B_k
   S = sum_{k=1, 2k>N}^{L-1} ((gr + 2^7) >> 8) + j ((gi + 2^7) >> 8)   40-bit signed each
   a = cordic(Re S, Im S, 20).angle                           turns, LSB 2^-24
   FREQ_COARSE = sat((a FQ[N] + 2^30) >> 31, -32768, 32767)

``FQ[N]`` = round(2^24 / (N + 1)). The range is +/-1/(N+1) cycles per symbol,
1/9 with 8 lags. With L = 1, N is 0 and ``FREQ_COARSE`` is 0.

Phase, amplitude and noise
~~~~~~~~~~~~~~~~~~~~~~~~~~

One sweep over the unique-word buffer derotates r_k by the estimated
frequency F = ``FREQ_COARSE``, using the sine function of `Constants`_:

.. code-block:: text

   for k in 0 .. L-1:
       t = ((((k F) mod 2^16) + 32) >> 6) mod 1024
       c = SIN((t + 256) mod 1024);  s = SIN(t)
       vr = (Re r_k c + Im r_k s + 2^14) >> 15
       vi = (Im r_k c - Re r_k s + 2^14) >> 15
   Y  = sum_k vr + j vi                                       26-bit signed each
   Pr = sum_k (Re r_k)^2 + (Im r_k)^2                         41-bit unsigned

Pr is twice the unique-word energy. The correlation and the results follow:

.. code-block:: text

   (M, theta) = cordic(Re Y, Im Y, 20)
   Ym = gainfix(M)                                            about sqrt(2) L A
   P24 = (theta + 256 L F) mod 2^24
   PHASE = ((P24 + 128) >> 8) mod 2^16                        two's complement
   A8 = (Ym AS[L] + 2^15) >> 16                               A with LSB 2^-8
   AMP = min(65535, (A8 + 128) >> 8)
   INV_AMP = 65535                               if A8 == 0
           = floor((2^33 + A8) / (2 A8))          otherwise
   Ysq = Ym^2
   V = L Pr - Ysq                                 2 L^2 sigma^2
   SNR = 65535                                    if V <= 0
       = floor(Ysq 2^8 / V)                       otherwise

``AS[L]`` = round(2^24 / (sqrt(2) L)). ``PHASE`` is the carrier phase
extrapolated to the first symbol after the unique word with LSB pi 2^-15, so
``hhb_trk`` derotates the n-th data symbol by -(``PHASE`` + 2 pi F n 2^-16).
``INV_AMP`` is round(2^24 / A). ``SNR`` is A^2 / sigma^2 with LSB 2^-8, where
sigma^2 is the mean symbol power minus A^2. A negative or zero variance
estimate gives 65535.

Estimation starts when the last unique-word symbol, or an early EOB, has been
taken, and ends within 300 clocks.

Schedule
~~~~~~~~

The estimation shares three multipliers between the intake of the unique word
and the derotation sweep, which never overlap, a fourth between its scalar
products and one divider between its two quotients. The intake takes at most one unique-word symbol every other clock and
forms the real lag products and Re r_k squared in the first clock, the
imaginary lag products and Im r_k squared in the second, so Pr is complete when
the last symbol has passed. The sweep forms vr and vi from three products,
c (Re r_k + Im r_k), Im r_k (s - c) and Re r_k (c + s), which give the same
integers as the four products of the definition. The scalar multiplier takes
the frequency scaling, the gain fix, A8, Ysq and L Pr in turn, the last in two
halves of Pr split at bit 24.

.. list-table::
   :header-rows: 1

   * - Step
     - Clocks
   * - intake, per unique-word symbol
     - 2
   * - pipeline drain after the last symbol
     - 7
   * - frequency angle, CORDIC and scaling
     - 25
   * - derotation sweep, per symbol
     - 1
   * - sweep drain and correlation CORDIC
     - 28
   * - gain, amplitude and noise products
     - 8
   * - divisions for ``INV_AMP`` and ``SNR``, in turn on one divider
     - 36

From the clock that takes the last symbol to the end of the estimation this is
L + 105 clocks, 233 for a 128-symbol word.

Beats and job per burst
-----------------------

The output side passes the finished job on ``m_job`` first, then sends the SOB,
the data symbols and the EOB on ``m_sym``. Markers carry the job tag in
[15:0] with the other bits zero.

.. list-table::
   :header-rows: 1

   * - Input after SOB
     - ``m_uw``
     - ``m_sym``
     - Job
   * - EOB
     - none
     - SOB, EOB
     - unchanged
   * - pass 1, answer found, SOR, pass 2, EOB
     - found
     - SOB, data symbols, EOB
     - search and estimation fields, ``NO_UW`` = 0
   * - pass 1, answer found, EOB
     - found
     - SOB, EOB
     - search fields, ``NO_UW`` = 1
   * - pass 1, answer not found, EOB
     - not found
     - SOB, EOB
     - search fields zero, ``NO_UW`` = 1
   * - pass 1, EOP, answer found, SOR, pass 2, EOB
     - found
     - SOB, data symbols, EOB
     - search and estimation fields, ``NO_UW`` = 0
   * - pass 1, EOP, answer not found, EOB
     - not found
     - SOB, EOB
     - search fields zero, ``NO_UW`` = 1

Pass-1 beats that arrive after the answer are taken and ignored. An SOR is only
legal after a found answer, and an EOP only in pass 1 before the answer has
been accepted.

The job is passed on before the SOB leaves rather than with the EOB, because
``hhb_trk`` needs the estimates for the first symbol. Passing it with the EOB
would deadlock against a receiver that waits for the job at its SOB. For the
same reason the input side waits at the SOB until the job from ``hhb_tim`` has
arrived.

Flow control
------------

The input side takes one beat per clock during pass 1, except between an EOP
and the acceptance of the answer. In pass 2, a unique-word symbol is not taken
in the clock after another one, which costs nothing behind ``hhb_tim`` because
its replay forwards at most one symbol per two interpolants. Data symbols and
the EOB wait for room in the symbol FIFO, which holds 512 entries (data symbols and one end
entry per burst). The job of a replayed burst enters the
queue of finished jobs, which holds two jobs, as soon as its estimation ends.
Its data symbols can therefore leave before its EOB arrives, and a full FIFO
never waits on its own burst, since at most 300 symbols arrive during the
estimation. The next SOB is taken only when the previous burst's job has
entered the queue. Stalls on either side never change a value.

Resets
------

``rst_n`` and ``soft_rst`` have the same effect. They clear every control
register, the FIFO, the job queue and the pending answer, and a burst in
progress is dropped. While either is asserted, and in the cycle after,
``s_mf_tready`` and ``s_job_ready`` are low. ``m_job_valid``, ``m_uw_valid``
and ``m_sym_tvalid`` are low from the second cycle of a reset to the cycle
after it. They can still be high in the first cycle of a reset, but no
transfer takes place in that cycle, because ``hhb_tim`` holds ``s_uw_ready``
low and ``hhb_trk`` holds ``s_job_ready`` and ``s_sym_tready`` low while either
reset is asserted (`Timing recovery` and `Tracking and demapping`, each in its
section Resets). ``busy`` is low from the second cycle of a reset to the first
cycle after it. Datapath registers, including the correlator taps, are not
reset. Every value that leaves the unit or steers its control is either reset
or written from the burst before it is read, as `Pass 1, correlator`_
describes for the taps.

Most registers are reset from a flop of the two reset inputs, so they leave
reset one cycle after the inputs are released, and the readies stay low in
that cycle. The readies are gated by the reset inputs. The output state, the
symbol FIFO, the job queue and the peak search, which hold the valid outputs,
are reset from the first cycle of a reset, and ``m_job_valid``, ``m_uw_valid``
and ``m_sym_tvalid`` are driven by them with no gate from the reset inputs.
``busy`` is gated by the registered reset only. A reset input arrives at 30 %
of the clock period and the valid outputs are due at 35 % (`Synthesis`,
section Port budgets), which leaves no time for a gate between the two pins,
nor for the buffer tree of the unit's reset.

Accuracy
--------

The figures below come from the bit-accurate model at 2.5 Msym/s, with the
resampler, interpolator and matched filter of the timing unit ahead of the
search. Each table is printed by
``python3 dv/tests/unit_front.py --measure-acq NAME --bursts 40``, with the
name given in its heading, ``--bursts 640`` for the timing table and
``--esn0 3`` for the detection table. ``make measure`` runs all four.

Fractional timing (``timing``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bursts carry a random word of their own, no noise, a lead of 2 random QPSK
symbols, QPSK data after the word, timing offsets spread over one symbol and
carrier offsets up to 0.04 cycles per symbol, 640 bursts per length. The error
is the found position in symbols minus the sent one, less the delay of the
rate plan, which is taken as the mean offset of 128-symbol words. Answers more
than half a symbol off are counted as misses and left out of the error and of
the share above 0.02 symbol. The ideal column is the position at which the
magnitude of C of the sent raised-cosine waveform is largest, found without
sampling or rounding.

.. list-table::
   :header-rows: 1

   * - L
     - Within half a symbol
     - RMS error (symbol)
     - Largest error (symbol)
     - Above 0.02 symbol
     - Ideal maximum, RMS (symbol)
   * - 2
     - 23 of 640
     - 0.4062
     - 0.4996
     - 100.0 %
     - 0.5136
   * - 4
     - 347 of 640
     - 0.1483
     - 0.4626
     - 89.0 %
     - 0.0994
   * - 8
     - 627 of 640
     - 0.0637
     - 0.4158
     - 69.4 %
     - 0.0366
   * - 12
     - 639 of 640
     - 0.0389
     - 0.1949
     - 54.9 %
     - 0.0240
   * - 16
     - 640 of 640
     - 0.0286
     - 0.1310
     - 43.1 %
     - 0.0176
   * - 24
     - 640 of 640
     - 0.0199
     - 0.1113
     - 28.1 %
     - 0.0115
   * - 32
     - 640 of 640
     - 0.0150
     - 0.1047
     - 14.2 %
     - 0.0082
   * - 48
     - 640 of 640
     - 0.0105
     - 0.0481
     - 6.7 %
     - 0.0053
   * - 64
     - 640 of 640
     - 0.0088
     - 0.0474
     - 3.3 %
     - 0.0041
   * - 96
     - 640 of 640
     - 0.0063
     - 0.0261
     - 0.3 %
     - 0.0027
   * - 128
     - 640 of 640
     - 0.0049
     - 0.0159
     - 0.0 %
     - 0.0015

The requirement of 0.01 symbol with no noise is met for words of 64 symbols or
more, which is the supported range of that figure. At 48 symbols the RMS error
is 0.0105 symbol, and 6.7 % of the bursts are more than 0.02 symbol off. The
correlation around the peak holds cross terms of the word's own pattern and of
the unknown symbols on either side of it. Their share falls with the length
but depends on the word, so a few words of every length are off by several
times the RMS error. Even the ideal maximum is more than 0.01 symbol off for
words of 24 symbols or fewer, so no interpolation of the correlation
magnitudes reaches the target there.

Detection (``detection``)
~~~~~~~~~~~~~~~~~~~~~~~~~

Bursts have a search window of 16 symbols and 6 random QPSK symbols ahead of
the word. A false detection is a found answer on a burst whose word is replaced
by random symbols, and a wrong one is an answer more than one symbol off on a
burst with its word, both without noise. A miss is any answer other than found
within one symbol, at Es/N0 3 dB. The rates are fractions of 40 bursts.

.. list-table::
   :header-rows: 1

   * - L
     - Outcome
     - ``UW_THR`` 0.5
     - 0.6
     - 0.7
     - 0.8
     - 0.9
   * - 4
     - false
     - 1.000
     - 1.000
     - 1.000
     - 0.925
     - 0.825
   * - 4
     - wrong
     - 0.450
     - 0.450
     - 0.475
     - 0.500
     - 0.550
   * - 4
     - missed at 3 dB
     - 0.800
     - 0.800
     - 0.800
     - 0.825
     - 0.925
   * - 8
     - false
     - 1.000
     - 0.900
     - 0.475
     - 0.100
     - 0.025
   * - 8
     - wrong
     - 0.000
     - 0.000
     - 0.000
     - 0.000
     - 0.000
   * - 8
     - missed at 3 dB
     - 0.550
     - 0.625
     - 0.775
     - 0.875
     - 1.000
   * - 12
     - false
     - 0.925
     - 0.450
     - 0.050
     - 0.000
     - 0.000
   * - 12
     - wrong
     - 0.000
     - 0.000
     - 0.000
     - 0.000
     - 0.000
   * - 12
     - missed at 3 dB
     - 0.275
     - 0.525
     - 0.750
     - 0.900
     - 1.000
   * - 16
     - false
     - 0.450
     - 0.125
     - 0.000
     - 0.000
     - 0.000
   * - 16
     - wrong
     - 0.000
     - 0.000
     - 0.000
     - 0.000
     - 0.000
   * - 16
     - missed at 3 dB
     - 0.325
     - 0.575
     - 0.925
     - 1.000
     - 1.000
   * - 24
     - false
     - 0.075
     - 0.000
     - 0.000
     - 0.000
     - 0.000
   * - 24
     - wrong
     - 0.000
     - 0.000
     - 0.000
     - 0.000
     - 0.000
   * - 24
     - missed at 3 dB
     - 0.075
     - 0.400
     - 0.800
     - 1.000
     - 1.000
   * - 32
     - false
     - 0.000
     - 0.000
     - 0.000
     - 0.000
     - 0.000
   * - 32
     - wrong
     - 0.000
     - 0.000
     - 0.000
     - 0.000
     - 0.000
   * - 32
     - missed at 3 dB
     - 0.025
     - 0.450
     - 0.850
     - 1.000
     - 1.000

With ``UW_THR`` at 0.5, the reset value of ``UW_THRESHOLD``, words of 16
symbols or fewer are often found in random symbols and words of 24 symbols
sometimes, because a few random products can hold half the window energy in
one phase pattern. A threshold that keeps them out misses most of these words
at low Es/N0. The minimum confirmation span of 32 samples removes the wrong
answers of words of 8 symbols and more. Words of 4 symbols or fewer are not usable.

Threshold per word length (``threshold``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives the ``UW_THR`` to program for each unique-word length. It is
set in the descriptor of every burst (`Interface`, section Descriptor), so
bursts of different lengths can follow each other in the queue, and
``UW_THRESHOLD`` holds it for the descriptors that leave the field zero. Bursts
are those of the detection table, at Es/N0 0 dB and 12 dB. A false detection is
a found answer on a burst whose word is replaced by random symbols, and a miss
is any answer other than found within one symbol on a burst with its word, both
at the Es/N0 of the column. Each rate is a fraction of 40 bursts. The threshold
is the lowest of 0.30, 0.35 to 0.95 that gives no false detection at either
Es/N0, and the command also prints the rates at every step.

.. list-table::
   :header-rows: 1

   * - L
     - ``UW_THR``
     - Field value
     - False at 0 dB
     - False at 12 dB
     - Missed at 0 dB
     - Missed at 12 dB
   * - 8
     - 0.90
     - ``0xE666``
     - 0.000
     - 0.000
     - 1.000
     - 0.550
   * - 16
     - 0.70
     - ``0xB333``
     - 0.000
     - 0.000
     - 0.950
     - 0.000
   * - 32
     - 0.55
     - ``0x8CCD``
     - 0.000
     - 0.000
     - 0.625
     - 0.000
   * - 64
     - 0.35
     - ``0x599A``
     - 0.000
     - 0.000
     - 0.075
     - 0.000
   * - 128
     - 0.30
     - ``0x4CCD``
     - 0.000
     - 0.000
     - 0.000
     - 0.000

A clean word gives a ratio near Es / (Es + N0), about 0.5 at 0 dB, so the
thresholds that keep random symbols out of words of 32 symbols or fewer also
miss most of these words at 0 dB. Words of 64 symbols or more are found at
0 dB with thresholds well below 0.5. An 8-symbol word has no setting that
keeps random symbols out and still finds most words at 12 dB, because random
symbols reach 0.85 in some bursts. At the reset value of 0.5, 5 % of the
32-symbol bursts without a word are found at 12 dB.

Coarse frequency (``frequency``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bursts are QPSK at Es/N0 12 dB with carrier offsets uniform in +/-0.05 cycles
per symbol and one codeword of data without pilots. The PLL runs at its reset
bandwidth (BnTs 0.01) in the model of ``hhb_trk``. A burst counts as a slip
when more than 2 % of its data symbols are decided wrongly after derotation.

.. list-table::
   :header-rows: 1

   * - L
     - RMS error (cycles per symbol)
     - Largest error (cycles per symbol)
     - Bursts above 0.004
     - Bursts with a slip
   * - 16
     - 0.00197
     - 0.00485
     - 0.025
     - 0.050
   * - 32
     - 0.00072
     - 0.00156
     - 0.000
     - 0.000
   * - 64
     - 0.00029
     - 0.00066
     - 0.000
     - 0.000
   * - 128
     - 0.00014
     - 0.00031
     - 0.000
     - 0.000

A second table adds a fixed error to the estimate of 128-symbol words, which
are otherwise within 0.0004 cycles per symbol:

.. list-table::
   :header-rows: 1

   * - Added error (cycles per symbol)
     - Bursts with a slip
   * - 0.002
     - 0.000
   * - 0.003
     - 0.425
   * - 0.004
     - 1.000
   * - 0.005
     - 1.000
   * - 0.006
     - 1.000
   * - 0.008
     - 1.000

The PLL therefore pulls in a residual error of 0.002 cycles per symbol, slips
on about half the bursts at 0.003 and on every burst from 0.004. Words of 32
symbols or more stay well inside that range at 12 dB, while words of 16
symbols still leave some bursts outside it.

Constants
---------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
   * - ``ATAN[0..19]``
     - 2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430,
       5215, 2608, 1304, 652, 326, 163, 81, 41, 20, 10, 5
   * - ``FQ[1..8]``
     - 8388608, 5592405, 4194304, 3355443, 2796203, 2396745, 2097152, 1864135
   * - CORDIC gain fix
     - 39797 (round(2^16 / 1.646760))
   * - confirmation span
     - one unique-word length, at least 32 samples, plus 4 samples, capped at
       the window
   * - window extension
     - 32 samples
   * - symbol FIFO
     - 512 entries

``SIN(t)`` for t in 0 .. 1023 is built from the quarter-wave table
``SINQ[i]`` = round(32767 sin(pi i / 512)), i = 0 .. 256. With h = t >> 8 and
a = t & 255 it is ``SINQ[a]``, ``SINQ[256 - a]``, ``-SINQ[a]`` or
``-SINQ[256 - a]`` for h = 0, 1, 2 or 3.

The tables ``SINQ``, ``ATAN``, ``BIAS``, ``AS`` and ``FQ`` are written into
``rtl/hhb_acq_tables.vh`` by ``rtl/gen/gen_acq_tables.py``, whose functions
``sine_quarter()``, ``atan_table()``, ``bias_table()``, ``amp_scale_table()``
(index L - 1) and ``freq_scale_table()`` (index N - 1) return the same values
for the model.
