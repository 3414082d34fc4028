Tracking and demapping
======================

``hhb_trk`` turns the raw on-time symbols that follow the unique word into
6-bit LLRs. Each symbol is normalized to unit amplitude, its angle is measured,
and a second-order PLL tracks the residual carrier phase from the pilot
symbols and from hard decisions between the pilot blocks. The symbol is then
derotated by the coarse frequency, the initial phase and the PLL phase, and a
max-log demapper forms one LLR per bit. Pilots feed the PLL but are not
demapped. The unit counts the data symbols of the burst and always emits
exactly ``NCW`` x N / m LLR beats for a burst that has a unique word.

The PLL works on angles, not on complex products. The detector subtracts the
decided point's angle from the symbol's residual angle, which is linear over
the whole decision region. Each error is weighted by the symbol magnitude, so
weak symbols, whose decisions are the least reliable, move the loop least.
Because the magnitude is known before the symbol reaches the loop, the weight
is folded into the loop gains ahead of it. The loop then contains only a
subtraction, the decision, two gain multiplies and the accumulators, which
closes in the two symbols that the loop delay allows at one symbol every two
clocks. The complex derotation that feeds the demapper sits outside the loop.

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
     - clock, active-low reset, active-high soft reset (either resets the unit)
   * - ``s_sym_tvalid``, ``s_sym_tready``
     - in, out
     - 1 each
     - symbol stream handshake
   * - ``s_sym_tdata``
     - in
     - 32
     - I [15:0], Q [31:16], signed, matched-stream LSBs, or the tag on a marker
   * - ``s_sym_tkind``
     - in
     - 3
     - DATA, SOB or EOB
   * - ``s_job_valid``, ``s_job_ready``, ``s_job_data``
     - in, out, in
     - 1, 1, 238
     - job from ``hhb_acq``
   * - ``m_job_valid``, ``m_job_ready``, ``m_job_data``
     - out, in, out
     - 1, 1, 134
     - job to ``hhb_dil``
   * - ``m_llr_tvalid``, ``m_llr_tready``
     - out, in
     - 1 each
     - LLR stream handshake
   * - ``m_llr_tdata``
     - out
     - 24
     - LLR of the symbol's bit i in [6i+5:6i], or the tag in [15:0] on a marker
   * - ``m_llr_tkind``
     - out
     - 3
     - DATA, SOB or EOB
   * - ``m_res_valid``, ``m_res_ready``
     - out, in
     - 1 each
     - burst result handshake
   * - ``m_res_data``
     - out
     - 17
     - burst result, see `Burst result`_
   * - ``busy``
     - out
     - 1
     - a job, a beat or a result is held

Job fields
----------

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``MOD``, ``ZSEL``, ``NCW``
     - data symbols per codeword and codewords per burst
   * - ``PILOT_NP``, ``PILOT_LP``
     - pilot pattern
   * - ``NO_UW``, ``LATE``
     - either one marks an empty burst
   * - ``FREQ_COARSE``, ``PHASE``
     - open-loop part of the derotation
   * - ``INV_AMP``
     - amplitude normalization
   * - ``SNR``
     - LLR scaling
   * - ``PLL_K1``, ``PLL_K2``
     - loop gains
   * - ``RING``
     - 16APSK ring ratio

The record from ``MOD`` on is passed on unchanged. ``NCW``, the pilot pattern,
``PHASE``, ``INV_AMP``, the loop gains and ``RING`` end here. The input queue holds two jobs. The
head job is taken when the SOB of its burst reaches the input, and it is
offered on ``m_job`` when the SOB is accepted. The SOB leaves ``m_llr`` only
after the job has been transferred. The job is passed ahead of the burst
rather than with the EOB, because ``hhb_dil`` takes its job at the SOB and
holds only two codewords, so waiting for the EOB would deadlock.

The truncation flag and the tracked frequency are known only at the end of
the burst and leave on ``m_res``.

Burst result
------------

One result record leaves ``m_res`` for every burst, empty bursts included.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - [15:0]
     - tracked frequency
     - signed, cycles per symbol, LSB 2^-16, see `Tracked frequency`_
   * - [16]
     - TRUNC
     - 1 when zero beats completed the burst

The record is loaded when the EOB of its burst is accepted on ``m_llr``, and
``m_res_valid`` is high from the next cycle until ``m_res_ready`` is seen.
The data stays stable while it waits. An EOB is not offered on ``m_llr`` while
the record of the previous burst is still held, so the records leave in burst
order and each one is taken before the next burst ends. A receiver that keeps
``m_res_ready`` low therefore stops the unit at the next EOB, and the input
stops behind it as the output queue fills.

For an empty burst (``NO_UW`` or ``LATE``) the record holds ``FREQ_COARSE``
of the job and TRUNC 0.

Symbol sequence
---------------

The symbols that follow SOB are numbered n = 0, 1, 2 and so on, pilots
included. A data symbol counter and a pilot counter classify them. After every
``PILOT_NP`` data symbols a block of ``PILOT_LP`` pilot symbols follows, except
after the last data symbol of the burst. With ``PILOT_LP`` = 0 there are no
pilots. The burst holds ``NCW`` x S data symbols, with S given below.

.. list-table::
   :header-rows: 1

   * - ``MOD``
     - m
     - S at Z = 32
     - S at Z = 64
     - S at Z = 128
   * - QPSK
     - 2
     - 384
     - 768
     - 1536
   * - 8PSK
     - 3
     - 256
     - 512
     - 1024
   * - 16APSK
     - 4
     - 192
     - 384
     - 768

Beats on ``m_llr`` for one burst:

.. list-table::
   :header-rows: 1

   * - Case
     - Beats
     - TRUNC
   * - ``NO_UW`` or ``LATE`` set in the job
     - SOB, EOB (input symbols, if any, are dropped)
     - 0
   * - EOB after the last data symbol
     - SOB, ``NCW`` x S data beats, EOB (symbols after the last data symbol are dropped)
     - 0
   * - EOB before the last data symbol
     - SOB, one data beat per data symbol received, zero beats for the missing ones, EOB
     - 1

Pilot symbols produce no beat. A zero beat has every lane zero. Unused lanes
(bits 23:12 for QPSK, 23:18 for 8PSK) are zero. The markers carry the tag of
the input marker in [15:0] and zero above.

Only the symbols up to and including the last data symbol enter the PLL. The
dropped symbols and the zero beats never touch the loop.

Amplitude normalization
-----------------------

Every symbol y (I and Q, 16-bit signed) is scaled by ``INV_AMP`` (16-bit
unsigned) to a signed 16-bit value with 1.0 at 2^12:

``yn = sat16((y * INV_AMP + 2^11) >> 12)``

for I and Q separately. Here and below ``>>`` is an arithmetic shift right
(floor), and sat16 clamps to -32768..32767.

Angle and magnitude
-------------------

A vectoring CORDIC gives the angle and a scaled magnitude of yn.

1. If yn_i < 0 then x = -4 yn_i, y = -4 yn_q and z = 2^17, otherwise
   x = 4 yn_i, y = 4 yn_q and z = 0.
2. For i = 0 to 15: if y >= 0 then x, y, z become x + (y >> i),
   y - (x >> i), z + AT[i], otherwise x - (y >> i), y + (x >> i), z - AT[i].
   Both shifts use the values from before the step.
3. The angle is a = ((z + 2) >> 2) mod 2^16 and the magnitude is mag = x.

x and y fit 20-bit signed registers and z is kept modulo 2^18 (LSB 2^-18
cycles). AT[i] = round(2^18 atan(2^-i) / (2 pi)):

.. list-table::
   :header-rows: 1

   * - i
     - 0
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
   * - AT[i]
     - 32768
     - 19344
     - 10221
     - 5188
     - 2604
     - 1303
     - 652
     - 326
     - 163
     - 81
     - 41
     - 20
     - 10
     - 5
     - 3
     - 1

The angle a is unsigned with LSB 2^-16 cycles. mag is close to
G ``|yn|`` x 4 with the CORDIC gain G = 1.64676. The loop weight of the symbol is

``W = min((mag x 9949 + 2^15) >> 16, 8191)``

which is ``|yn|`` with 1.0 at 4096, clamped just below 2.0. 9949 is
round(2^14 / G).

Phase-locked loop
-----------------

Phases are kept in cycles. ``PHASE`` with its LSB of pi 2^-15 is a phase with
LSB 2^-16 cycles, and ``FREQ_COARSE`` is in the same LSB per symbol.

Phase of symbol n
~~~~~~~~~~~~~~~~~

The NCO phase Phi has LSB 2^-38 cycles and is kept modulo 2^38. The open-loop
phase is B[0] = ``PHASE`` and B[n+1] = (B[n] + ``FREQ_COARSE``) mod 2^16. The
total phase of symbol n is

``theta[n] = (B[n] + (Phi[n] >> 22)) mod 2^16``

and the residual angle is r[n] = (a[n] - theta[n]) mod 2^16, in 0..65535.

Decision and phase error
~~~~~~~~~~~~~~~~~~~~~~~~

The phase error e[n] is signed with LSB 2^-16 cycles. For a pilot it is
r[n] - 8192 taken modulo 2^16 as a signed 16-bit value. For a data symbol it
depends on ``MOD``:

.. list-table::
   :header-rows: 1

   * - Symbol
     - e[n]
   * - QPSK
     - (r mod 16384) - 8192
   * - 8PSK
     - ((r + 4096) mod 8192) - 4096
   * - 16APSK, mag < T
     - (r mod 16384) - 8192
   * - 16APSK, mag >= T
     - r - C[k] with k = floor(12 r / 65536)

The ring threshold T is given with the ring radii below. C[k] =
round((2k + 1) 65536 / 24):

.. list-table::
   :header-rows: 1

   * - k
     - 0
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
   * - C[k]
     - 2731
     - 8192
     - 13653
     - 19115
     - 24576
     - 30037
     - 35499
     - 40960
     - 46421
     - 51883
     - 57344
     - 62805

Loop filter and NCO
~~~~~~~~~~~~~~~~~~~

With K1 = ``PLL_K1`` and K2 = ``PLL_K2`` as unsigned integers, the gains of
symbol n are

``G1[n] = (K1 W[n] + 2^11) >> 12``, ``G2[n] = (K2 W[n] + 2^11) >> 12``

and the loop runs

``I[n+1] = I[n] + G2[n] e[n]``

``u[n] = 64 G1[n] e[n] + I[n+1]``

``Phi[n+2] = (Phi[n+1] + u[n]) mod 2^38``

with I[0] = 0 and Phi[0] = Phi[1] = 0, so Phi[n] is the sum of u[0] to
u[n-2]. The integrator I has LSB 2^-38 cycles per symbol. It is exact and never
wraps, because a burst has fewer than 2^23 symbols and each step is below
2^32 in magnitude (the RTL keeps 56 bits).
The correction computed from symbol n takes effect from symbol n + 2, which is
``HHB_PLL_LOOP_DELAY``.

The detector gain is Kd = 1, because e and Phi are both phases in cycles, e
equals the phase error over the whole decision region, and a symbol of
magnitude 1 has the weight 4096. For 16APSK the mean weight is the mean
symbol magnitude (0.947 at a ring ratio of 2.85), and noise raises the weight
of every modulation a little at low SNR. ``PLL_K1`` (LSB 2^-16)
and ``PLL_K2`` (LSB 2^-22) are the usual proportional and integral gains divided
by Kd. With the loop delay the phase error obeys the characteristic equation

``(1 - z^-1)^2 + (k1 + k2) z^-2 - k1 z^-3 = 0``

with k1 = ``PLL_K1`` 2^-16 and k2 = ``PLL_K2`` 2^-22.

Loop bandwidth
~~~~~~~~~~~~~~

``PLL_LOOP`` resets to a BnTs of 0.01, which pulls in the residual error of
the coarse frequency estimate. On QPSK bursts clipped at the input this holds
up to 2,800 LSB RMS (1.4 times the full scale of one component) at carrier
offsets up to 0.05 cycles per symbol. Clipping I and Q apart biases the coarse
frequency estimate more as the level rises, so the specification ends there.
No case runs it at large offsets, and the clipped cases (``saturated`` and
``ver_saturated``) keep their offsets within 0.003 cycles per symbol.

Without noise, the reset setting also pulls in frequency steps, for QPSK on
steps of 0.002 and for 16APSK on steps up to 0.001 cycles per symbol, and a
step of 0.005 slips. With noise it slips on these steps and on smaller ones.
Of 16 bursts of one codeword at Z = 32 without pilots (soft build, 20 Msym/s),
16APSK slips on a step of 0.001 in 14 at 16 dB and on 0.0005 in 11 at 11 dB,
and QPSK on 0.002 in 12 at 6 dB; no make target runs a step with noise.
The linear loop's peak phase error after a step of 0.002 is about 19 degrees.
That is past the 15 degrees to the decision boundary of the 12-point outer
ring, so 16APSK slips on that step with or without pilots. It is also
close to the 8PSK decision boundary of 22.5 degrees, and an 8PSK burst at rate
3/4 and 18 dB slips on the same step because noise carries it across (case
``ver_pll_step_8psk``, a listed known issue). No case runs a 16APSK frequency
step. With QPSK at Es/N0 = 1.5 dB the loop shows cycle slips at BnTs 0.01 and
fewer at 0.005, so 0.005 is the better setting for low-SNR traffic whose
coarse frequency error is small.

The bandwidth is measured with ``dv/tests/measure_pll.py`` on the bit-accurate
model. Eight noiseless QPSK bursts of 1,536 symbols without pilots each see a
frequency step of 0.001 cycles per symbol from their first symbol. The phase
error of every derotated symbol against the sent one is averaged over the
bursts, the loop of this section is fitted to it, and the noise bandwidth of
the fitted loop is reported.

.. list-table::
   :header-rows: 1

   * - ``PLL_LOOP`` setting
     - ``PLL_K1``, ``PLL_K2``
     - Measured BnTs
     - Make target
   * - BnTs 0.01, damping 0.707 (reset)
     - 1654, 1353
     - 0.00997 (-0.3 %)
     - ``make measure``
   * - BnTs 0.05, damping 0.707
     - 6928, 25056
     - 0.05021 (+0.4 %)
     - ``make measure``

Tracked frequency
~~~~~~~~~~~~~~~~~

The frequency in the burst result is

``sat16(FREQ_COARSE + ((I + 2^21) >> 22))``

where I is the integrator after the last symbol that entered the loop. For a
burst in which no symbol entered the loop, I = 0 and the result equals
``FREQ_COARSE``. The integrator has settled several cycles before the EOB
reaches the output queue.

Derotation
----------

The derotated symbol w (16-bit signed, 1.0 at 2^12) uses the sine table entry
nearest to theta[n]:

``k = ((theta[n] + 32) >> 6) mod 1024``

``c = SIN[(k + 256) mod 1024]``, ``s = SIN[k]``

``w_i = sat16((yn_i c + yn_q s + 2^13) >> 14)``

``w_q = sat16((yn_q c - yn_i s + 2^13) >> 14)``

with SIN[k] = round(16384 sin(2 pi k / 1024)). ``sin_table()`` in
``rtl/gen/gen_trk_tables.py`` returns the 1024 entries. The RTL stores the
quarter wave (k = 0 to 256) and unfolds it, which gives the same values.

Ring radii
----------

Every constellation has mean power 1. QPSK and 8PSK points lie on one ring of
radius 1. The 16APSK inner ring radius is r1 = 2 / sqrt(1 + 3 g^2) and the
outer ring radius r2 = g r1, where g = ``RING`` 2^-13. At the start of every
burst the radii are computed in Q2.14 with exact integer steps:

.. list-table::
   :header-rows: 1

   * - Step
     - Value
   * - X
     - ``2^26 + 3 RING^2``
   * - S
     - floor(sqrt(64 X)), exact integer square root
   * - R1
     - floor(2^31 / S)
   * - R2
     - (``RING`` R1 + 2^12) >> 13
   * - Q1, Q2
     - (R1^2 + 2^15) >> 16, (R2^2 + 2^15) >> 16
   * - T
     - (26981 (R1 + R2) + 2^14) >> 15

For QPSK and 8PSK, R1 = R2 = 16384 and Q1 = Q2 = 4096. Q1 and Q2 are the
squared radii with LSB 2^-12. T is the ring threshold in the units of mag,
where 26981 is round(G 2^14).

Demapper
--------

Constellations
~~~~~~~~~~~~~~

The label is b0 b1 ... b(m-1), written as a number with b0 in the most
significant place. b0 is the first bit the interleaver placed in the symbol.
Angles are in degrees and the labels follow DVB-S2.

.. list-table::
   :header-rows: 1

   * - ``MOD``
     - Ring
     - Label and angle
   * - QPSK
     - 1
     - 00 45, 01 315, 10 135, 11 225
   * - 8PSK
     - 1
     - 000 45, 001 0, 010 180, 011 225, 100 90, 101 315, 110 135, 111 270
   * - 16APSK
     - R2
     - 0000 45, 0001 315, 0010 135, 0011 225, 0100 15, 0101 345, 0110 165,
       0111 195, 1000 75, 1001 285, 1010 105, 1011 255
   * - 16APSK
     - R1
     - 1100 45, 1101 315, 1110 135, 1111 225

Each point s has the integer coefficients Cs = round(16384 cos phi) and
Ss = round(16384 sin phi), which take the values 0, +/-4240, +/-11585,
+/-15826 and +/-16384. ``constellation(mod)`` in
``rtl/gen/gen_trk_tables.py`` returns, for every label, the ring (1 or 2), Cs
and Ss.

Metrics
~~~~~~~

For each ring j (R1, or R2):

``vj = (w Rj + 2^13) >> 14``

for I and Q separately, which is the symbol scaled by the ring radius with LSB
2^-12. For each point s on ring j:

``Ps = (vj_i Cs + vj_q Ss + 2^13) >> 14``

``Ds = Qj - 2 Ps``

Ds equals ``|w - s|^2 - |w|^2`` with LSB 2^-12. For bit i:

``delta_i = min(Ds over labels with b_i = 1) - min(Ds over labels with b_i = 0)``

``LLR_i = clamp((delta_i SNR + 2^18) >> 19, -31, 31)``

This is the max-log LLR times SNR times 2, so the LLR LSB is half a natural
unit. With QPSK near 1.5 dB Es/N0 the mean LLR magnitude is about 6 LSBs and
few values saturate. LLR_i is placed in m_llr_tdata [6i+5:6i] as a 6-bit two's
complement value.

Over every ``RING`` value R1 is at most 32768 (at ``RING`` = 0) and R2 at
most 18869, and Q1 and Q2 lie in 0..16384. With w in -32768..32767, vj
therefore lies in -65536..65534, Ps in -92680..92680, Ds in -185360..201744
and delta_i in -387104..387104. The RTL holds vj in 17 bits, Ps in 18, Ds in
19 and delta_i in 20 (all signed). A label that the modulation does not use
takes the metric 2^18 - 1, which is above every real Ds and so never wins. The
bit-accurate model checks each of these ranges.

Burst boundaries
----------------

A burst starts when its SOB is accepted. At that point I, Phi, B, the symbol
counters and the ring values are loaded for the new burst, and no symbol of
the previous burst is still in the datapath, because the SOB is accepted only
after the previous EOB has left ``m_llr`` and the previous job has been
transferred. The ring values are computed in about 50 cycles after the SOB
reaches the input, and the first symbol of the burst waits for them.

Throughput and latency
----------------------

A symbol is accepted at most every second clock. Dropped symbols are accepted
at one per clock. Zero beats of a truncated burst are generated at one per
clock. The datapath has no internal stall. An input symbol is accepted only
while the datapath and the 32-entry output queue together hold fewer than 32
beats, so backpressure on ``m_llr`` stops the input without changing any value.
Output values depend only on the input symbols and the job.

The oldest beat of the output queue is held in a register that drives
``m_llr_tdata`` and ``m_llr_tkind``, and a beat that finds the queue empty is
loaded into it directly, so the register adds no clock. ``m_llr_tvalid`` is
registered as well, from the next state of that register and of the job and
result registers, which hold back an SOB while its job is offered and an EOB
while the previous record is held.

The ready of each input kind (SOB, DATA, EOB, and every other kind together)
is computed a cycle ahead and held in its own register, and so is the credit
test above. Between the symbol inputs and ``s_sym_tready`` there is only the
select by ``s_sym_tkind``, the gating by ``s_sym_tvalid`` and the reset gating,
because a data input arrives too late in the cycle for more logic ahead of a
ready (`Synthesis`, section Port budgets). The SOB that starts a burst is
still offered when its ring values are ready, so its take reads no input.

The demapper takes two clocks per symbol. Its ring scaling, projections,
metrics, minima and noise scaling are built once for eight labels and two
bits, and each symbol passes through them twice, with labels 0 to 7 and bits
0 and 1 in the first clock and labels 8 to 15 and bits 2 and 3 in the second.
For QPSK and 8PSK the first pass takes its points from the outer-ring values,
which equal the inner-ring values because R1 = R2 = 16384. Markers and zero
beats use none of the shared stages, so they may follow a symbol in the next
clock. Every beat leaves the demapper 11 clocks after it enters.

The vectoring CORDIC shares its steps in the same way. Each of its eight
stages runs steps 2k and 2k + 1 of one symbol in two clocks, and the angle and
magnitude leave 16 clocks after the folded input, as they did with one stage
per step. Markers and zero beats pass beside the stages, and their angle and
magnitude are not used.

The other multipliers outside the loop are shared over the two clocks of a
symbol as well.

.. list-table::
   :header-rows: 1

   * - Step
     - Multipliers
     - First clock
     - Second clock
   * - amplitude normalization
     - 1
     - y_i ``INV_AMP``
     - y_q ``INV_AMP``
   * - loop gains
     - 1
     - K1 W
     - K2 W
   * - derotation
     - 2
     - yn_i c and yn_q s, summed into w_i
     - yn_q c and yn_i s, subtracted into w_q

The rounded yn_q and G2 are taken from their product registers in the clock
in which the symbol moves on, so normalization and gains add no clock. The
derotated I waits one clock for Q, and the derotation takes four clocks. The
two loop gain multiplies inside the PLL are not shared, because the loop
closes in two symbols. Values held for the second clock are loaded only by
symbols, so a marker or zero beat in between leaves them unchanged.

Resets
------

``rst_n`` and ``soft_rst`` have the same effect. The unit empties the job
queue, the output queue, the outgoing job register, the result register and the
datapath and returns to idle. While either is asserted, and in the cycle after,
``s_sym_tready`` and ``s_job_ready`` are low. ``m_llr_tvalid``, ``m_job_valid``
and ``m_res_valid`` are low from the second cycle of a reset to the cycle after
it, and ``busy`` is low from the second cycle of a reset. The valids can still
be high in the first cycle of a reset, but no transfer takes place in that
cycle, because ``hhb_dil`` holds ``s_llr_tready`` and ``s_job_ready`` low while
either reset is asserted (`Deinterleaver`, section Resets) and ``hhb_out``
drops every result record it takes during a reset (`Output`, section Resets).

Most registers are reset from a flop of the two reset inputs, so they leave
reset one cycle after the inputs are released, and ``s_sym_tready`` and
``s_job_ready`` stay low in that cycle. The readies are gated by the reset
inputs. The flops behind the three valid outputs and the valid of the output
register are cleared at the end of the first reset cycle, and
``m_llr_tvalid``, ``m_job_valid`` and ``m_res_valid`` are driven by them with no
gate from the reset inputs. ``busy`` is driven from flops and the registered
reset. A reset input arrives at 30 % of the clock period and the valid outputs
are due at 35 % (`Synthesis`, section Port budgets), which leaves no time for a
gate between the two pins, nor for the buffer tree that the reset of about
5,000 flops needs.
