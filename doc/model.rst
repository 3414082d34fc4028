Reference model
===============

The reference model is a Python package, ``hhb_model`` in ``dv/model``. Its
bit-accurate part follows the unit chapters to the bit and produces the
expected value of every beat and job field at every unit boundary. Its
floating-point part runs the same chain without rounding and gives the
reference figures for EVM, loop bandwidth and error rate. The testbench's
channelizer model, which turns bursts into the 12-bit input samples, is part
of the package. Expected values in every test come from this model.

Streams and jobs
----------------

A stream is a list of ``(kind, data)`` tuples, with the kind codes of
`Interface` (section Internal streams) and ``data`` a non-negative integer of
the stream's width. I/Q data carries I in [15:0] and Q in [31:16], each in two's
complement. A job is a dictionary keyed by the lower-case field names of
``rtl/hhb_defs.vh`` without the ``HHB_<link>_JOB_`` prefix, holding the
register-format integers, with the signed fields as signed integers. The
dictionary keeps every field along the chain. ``pack_job()`` and
``unpack_job()`` in ``job.py`` convert between the dictionary and the record of
one link, named by the unit that sends it (``ctl`` to ``dec``), and leave out
the fields that the link does not carry.

Every unit model is a function over a whole sequence of bursts,
``run(jobs, stream_in)``, which returns the jobs and the stream after the
unit. Empty bursts, flushes and the order of bursts are therefore modelled
exactly as the chapters state them.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``channel.py``
     - channelizer model of the testbench
   * - ``fx_ctl.py``
     - descriptor queue, burst issue and loop gain calculator
   * - ``fx_rsmp.py``
     - CIC, fine gain, droop FIR and halfbands
   * - ``fx_tim.py``
     - Farrow interpolator, matched filter, pass 1, replay, AGC, Gardner and PI loop
   * - ``fx_acq.py``
     - unique-word search, fractional timing and the burst estimates
   * - ``fx_trk.py``
     - normalization, angle PLL, derotation and demapping
   * - ``fx_front.py``
     - the four front-end units in sequence
   * - ``fx_dil.py``, ``fx_ldpc.py``, ``fx_out.py``
     - deinterleaver, decoder and output unit
   * - ``fl_front.py``, ``fl_tim.py``, ``fl_trk.py``, ``fl_ldpc.py``
     - floating-point front end, timing loop, tracking and demapping, and decoder
   * - ``measure.py``
     - recovered-symbol EVM and measured timing-loop bandwidth

Every constant table is imported from its generator in ``rtl/gen`` or read
from the table that the generator wrote, so the model and the RTL share their
constants and nothing else.

Channelizer model
-----------------

``channel.render()`` sums a list of bursts into the 80 Msps input and rounds
each component to the nearest integer, ties away from zero, with saturation to
-2048..2047. Each burst is described by the parameters below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
   * - ``symbols``
     - complex symbols, unit mean energy
   * - ``rate``
     - nominal symbol rate in symbols per second
   * - ``start``
     - input sample of the centre of symbol 0
   * - ``amplitude``
     - RMS of the noiseless signal in input LSBs
   * - ``freq``, ``phase``
     - carrier offset in cycles per symbol, carrier phase at symbol 0 in radians
   * - ``ppm``
     - transmit clock offset, positive when the symbols arrive faster
   * - ``timing``
     - delay of every symbol in symbol periods
   * - ``esn0_db``, ``seed``
     - Es/N0 of the burst, and the seed of its noise
   * - ``full_scale``
     - RMS set to full scale, so that the peaks saturate
   * - ``step_symbol``, ``phase_step``, ``freq_step``
     - symbol time of a carrier step, and the phase and frequency added from it on
   * - ``noise_span``
     - first and one-past-last input sample that carry the burst's noise

Symbol k is centred at input sample ``start + (k + timing) 80e6 / (rate (1 +
1e-6 ppm))``. Its root-raised-cosine pulse has roll-off 0.2 and unit energy
and is truncated to +/-24 symbols, outside which less than -50 dB of its
energy lies. With unit-energy pulses, the matched filter of `Timing recovery`
returns the symbol value times the amplitude. The noise is complex white
Gaussian over the whole 80 MHz band, with variance A^2 (80e6 / rate) / (Es/N0)
for amplitude A, so Es/N0 holds at the matched-filter output. The noise is
drawn over the pulse span and kept only from 8 symbols before the first
symbol to 8 symbols after the last, or over ``noise_span`` when it is given,
so bursts sent back to back do not carry each other's noise.
``channel.stream()`` packs the result into the 32-bit input words.

Front-end model
---------------

``fx_front.run(jobs, stream)`` takes the jobs and the input stream of
``hhb_ctl`` and returns the streams and jobs after ``hhb_rsmp``, ``hhb_tim``,
``hhb_acq`` and ``hhb_trk`` under the names of the top-level monitors
(``rsmp``, ``rsmp_job``, ``mf``, ``tim_job``, ``uw``, ``sym``, ``acq_job``,
``llr``, ``trk_job``). It runs pass 1 and the search of each burst first,
because pass 2 depends on the answer.

The matched stream of the model holds every pass-1 output. The RTL stops
pass 1 when the answer arrives, so its pass-1 part can be any prefix that
contains the samples the search needs. A comparison of this stream must
therefore skip the expected pass-1 beats that were not sent, up to the next
marker. Every other stream is compared beat for beat.

The answer is modelled as ``(found, pos, frac)``. A burst whose pass-1 samples
end before an outcome gets an EOP after its last pass-1 output and is answered
not found. An EOP can also end a pass 1 whose answer arrives late, which
depends on timing, so the model lists only the EOPs that every timing requires
and the comparison skips any other. The job field ``UW_FRAC`` holds the
answer's unsigned fraction as the 16-bit two's complement value that
``job.py`` declares for it. The tracking job leaves ahead of its burst, so
``TRUNC`` and the tracked frequency travel only in the result record of
``hhb_trk``, which ``fx_trk.process()`` returns.

Floating-point front end
------------------------

``fl_front.run_burst(job, samples)`` runs one burst from complex input
samples through the same stages with the same filter coefficients, in floating
point and without rounding or saturation. The search uses the crossing rule,
the confirmation span, the parabola and the bias table of `Acquisition`, the
loop has the delays and gains of `Timing recovery`, and the estimates are the
Luise-Reggiannini frequency over the lag ranges of `Acquisition` (section
Frequency) and the correlation phase, amplitude and SNR. It returns the symbols
that follow the unique word, the estimates and the symbols derotated by them.
The receiver FER measurement (``make fer``) takes its resampler, pass 1, search
and estimates, with pass 2 from ``fl_tim``.

Floating-point tracking
-----------------------

``fl_trk.codeword_llrs(job, symbols, estimates)`` turns the symbols that
follow the unique word into natural LLRs in codeword order. It normalizes by
the estimated amplitude, runs the PLL of `Tracking and demapping` on exact
angles in cycles (the same pilot and data decisions, magnitude weight clamped
just below 2.0, loop gains ``PLL_K1`` 2^-16 and ``PLL_K2`` 2^-22 and a loop
delay of two symbols), derotates by the exact phase and forms max-log LLRs
scaled by the estimated SNR, which is capped at the 65535 LSB ceiling of
``SNR``. Data symbols that the burst lacks give zero LLRs.

Measurements
------------

The recovered-symbol EVM is taken on the symbols of the acquisition-to-tracking
stream against the transmitted data symbols. A least-squares fit of one
complex gain g and one frequency f minimizes the sum of
``|r_k - g exp(j 2 pi f k) s_k|^2``, and the EVM is that minimum relative to the
power of the fitted reference, in dB. The frequency is found from the peak of
the spectrum of r_k s_k* and refined by a bounded scalar search.
``measure.evm_db()`` does this on any array of complex symbols, whether from the
model or captured from the RTL.

The timing-loop bandwidth is measured from the loop's response to a step in
the timing rate. Bursts are sent with a clock offset of 2000 ppm, so the
replayed symbols see a rate step at the start of pass 2. For every pass-2
on-time output r_k the timing error is estimated against the known symbols as

.. code-block:: text

   tau_k = Re(conj(d_k) (r_k - s_k)) / abs(d_k)^2
   d_k   = sum over m != 0 of s_{k-m} g'(m)

after the gain and frequency fit above, where g' is the derivative of the
raised-cosine pulse. Numerators and denominators are summed over an ensemble
of bursts with random data to remove the pattern jitter. The loop model of
`Control` (section Loop gain calculator) is fitted to the averaged error by
least squares for every loop delay from 4 to 16 symbols, with the gains and an
initial offset free, and the best fit is kept. The measured BnTs is the noise bandwidth of the fitted loop, the
integral of abs(H(f))^2 from 0 to 0.5 cycles per symbol. ``measure.measure_bnts()``
takes the error terms of ``measure.timing_error()`` from any source.

The command below measures both figures on the bit-accurate model at 20, 2.5
and 0.3125 Msym/s, with no noise and 200 ppm for the EVM.

.. code-block:: text

   python3 dv/tests/unit_front.py --measure chapter --bursts 8 --bnts 0.01

``chapter`` sets the timing and AGC gains from the formulas of `Timing
recovery` at the recommended AGC target, and ``control`` takes them from the
gain calculator at the reset register values. The input amplitude is 32 LSBs,
at which the AGC starts near its target.

Unit testbenches
----------------

``hhb_tim`` and ``hhb_acq`` have testbenches of their own, ``dv/tb/hhb_tim_tb.sv``
and ``dv/tb/hhb_acq_tb.sv``, which run in Icarus and in Verilator.
``dv/tests/unit_front.py`` builds each case of ``dv/tests/cases`` whose suite
is ``front``, writes the vectors into ``build/vfront/vec``, and runs both
benches in both simulators.

.. code-block:: text

   python3 dv/tests/unit_front.py [--case NAME] [--unit tim|acq] [--sim icarus|verilator]

.. list-table::
   :header-rows: 1

   * - File
     - Bench
     - Contents
   * - ``tim_in.txt``
     - tim
     - idle cycles, kind and data of every resampled beat
   * - ``tim_job_in.txt``, ``acq_job_in.txt``
     - tim, acq
     - input jobs
   * - ``tim_uw_in.txt``
     - tim
     - burst index, pass-1 beats to wait for, found, pos and frac of each answer
   * - ``acq_mf_in.txt``
     - acq
     - mode, answer count, kind and data of every matched beat
   * - ``mf.txt``, ``tim_job.txt``
     - tim
     - expected matched stream and jobs
   * - ``uw.txt``, ``sym.txt``, ``acq_job.txt``
     - acq
     - expected answers, symbol stream and jobs

The timing bench plays ``hhb_rsmp`` and ``hhb_acq``. It sends each resampled
beat at the rate of its burst, offers every job as early as the unit takes it,
and gives each answer once the burst's pass-1 beats that the search needs, and
a random number more, have been received. The acquisition bench plays
``hhb_tim``. It sends the pass-1 beats that the search needs and keeps sending
pass-1 beats only until the answer has been accepted, and it holds the SOR or
the EOB that follows an answered pass 1 until then. Both benches drive their
handshakes on the falling clock edge, apply random ready and valid patterns
from a fixed seed, compare every output beat and job field with the model, and
stop with a message when the cycle watchdog expires.

The plusargs ``job_hold_at`` and ``job_hold`` make the timing bench keep
``m_job_ready`` low until that job has been offered for that many cycles. The
held burst is the first of its case, so the buffer keeps all of it from its SOB
while the job waits, and its samples beyond the 1,024 that the buffer holds are
dropped. The script expects that many ``ovf_sample`` pulses and ``OVF`` in the
burst's result record, and the job keeps the ``OVF`` of the first cycle of its
offer, which is clear.

.. list-table::
   :header-rows: 1

   * - Case
     - Contents
   * - ``front_edges``
     - a burst without its unique word, a Farrow ratio just below 2, a full-scale burst and other edges of the rate plan
   * - ``front_rates``
     - 20, 2.5 and 0.3125 Msym/s with clock and carrier offsets, and a late burst
   * - ``front_short``
     - short and cut bursts, back to back, with a late burst
   * - ``front_job_hold``
     - a 1,359-sample burst without its unique word whose job is offered for 3,000 cycles before it is taken, so 335 samples are dropped and its end marker reaches the head of the marker FIFO while the job waits, then a normal burst
   * - ``front_estimates``
     - eleven bursts with unique words of 16 to 128 symbols, carrier offsets up to 4.5 % of the symbol rate, and levels from 4 to 1,200 LSB rms, some with noise

Results
-------

The figures below are measured by ``make measure`` on the bit-accurate model
with the reset gains (timing loop BnTs 0.01, damping 0.707), four bursts per
rate and line. The EVM bursts carry no noise, a clock offset of 200 ppm, a
carrier offset of 0.01 cycles per symbol and two QPSK codewords (768 data
symbols) after a 32-symbol unique word. The EVM is taken over those 768
symbols at the output of the acquisition unit, with the timing loop started
from a zero integral. The BnTs bursts carry a rate step of 2,000 ppm. The
input level is 32 LSB rms in the first line of each rate and 600 LSB rms in
the second. ``make test`` measures the EVM and BnTs of the RTL (`Verification`,
section Timing targets).

.. list-table::
   :header-rows: 1

   * - Rate (Msym/s)
     - Input level (LSB rms)
     - EVM, worst and mean
     - BnTs measured at 0.01
   * - 20
     - 32
     - -38.6 dB, -39.2 dB
     - -8.1 %
   * - 20
     - 600
     - -40.1 dB, -41.0 dB
     - -7.9 %
   * - 2.5
     - 32
     - -39.6 dB, -40.9 dB
     - -8.3 %
   * - 2.5
     - 600
     - -39.9 dB, -41.4 dB
     - -8.1 %
   * - 0.3125
     - 32
     - -37.9 dB, -39.9 dB
     - -7.2 %
   * - 0.3125
     - 600
     - -38.0 dB, -40.0 dB
     - -6.9 %

Every burst is at or below the EVM target of -35 dB, and every BnTs is within
10 % of the programmed value.

Over 40 bursts per rate at 20, 10, 7, 5, 2.5, 1.25, 0.625, 0.47 and 0.3125
Msym/s, with the same conditions at 32 LSB rms, a few bursts miss the target.

.. list-table::
   :header-rows: 1

   * - Data symbols
     - Unique word (symbols)
     - Bursts above -35 dB
     - Worst EVM
   * - 768
     - 32
     - 2 of 360
     - -34.1 dB at 7 Msym/s
   * - 384
     - 64
     - 11 of 360
     - -32.0 dB at 7 Msym/s

These misses come from the pull-in of the timing loop. Pass 2 starts from the
fractional timing of the unique word, which some words put 0.02 symbol or more
off (`Acquisition`, section Accuracy), and the loop starts from a zero
integral with the clock 200 ppm off. The error of those bursts is therefore
held in their first data symbols, and it weighs more the shorter the burst.
