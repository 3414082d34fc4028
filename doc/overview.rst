Overview
========

Holyhead-BDM demodulates and decodes the return-link bursts of an MF-TDMA hub
from one channelizer output. The hub scheduler knows the terminal, symbol rate,
modulation and code of every slot, so it posts a descriptor ahead of each burst
and the block never searches for them. The whole design runs on one 80 MHz
clock, which is also the complex sample rate of the input. Symbol rates from
0.3125 to 20 Msym/s are supported, with QPSK, 8PSK and 16APSK and four LDPC code
rates at three block lengths, all chosen burst by burst. At the highest symbol
rates the decoder's iteration limit decides which codes keep up (`Decoder`,
section Cycle budget).

Block diagram
-------------

.. code-block:: text

    s_axis (80 Msps, no TREADY)
      |
    hhb_ctl     APB4 registers, descriptor queue, sample counter, job issue
      |
    hhb_rsmp    CIC /R, fine gain, droop FIR, halfband /2, halfband /2
      |         16-bit I/Q at 2 rf samples per symbol
    hhb_tim     burst buffer, Farrow /rf, matched filter, Gardner with AGC, PI loop
      |         pass 1 at nominal timing, pass 2 replayed from the unique word
    hhb_acq     differential UW correlator, frequency, phase, amplitude, noise
      |         symbols after the unique word, with the burst estimates
    hhb_trk     derotator, second-order PLL, max-log demapper, 6-bit LLRs
      |
    hhb_dil     row-column deinterleaver into a double codeword buffer
      |
    hhb_ldpc    four 32-lane groups with two slots each (hub build only)
      |
    hhb_out     32-bit AXI4-Stream, tag in TUSER, status record per burst
      |
    m_axis

Every unit has a job port in, a job port out and a ``busy`` output. A burst
travels through the units as a job and as a start and an end marker on the data
streams between them, so units never reorder bursts and statuses leave in
start order. The soft build omits the decoder and sends packed LLRs.

Rate plan
---------

The total decimation to two samples per symbol is D = 40e6 / Rs, from 2 at
20 Msym/s to 128 at 0.3125 Msym/s. It is split as D = R x 2^h x rf, with the CIC
ratio R from 1 to 16, h halfband stages from 0 to 2, and the Farrow ratio rf
from 1 to 2 inclusive. R x 2^h must be at least 2, so the Farrow input never
exceeds 40 Msps and every unit from the burst buffer on has at least two clocks
per input item.

Burst switching
---------------

A burst's input ends after its programmed length or at the next burst's start,
whichever is first. The guard of 8 symbols between bursts is split at the start
time. The outgoing burst needs about 9 to 10 symbols of lookahead through the
filters, so every stage of ``hhb_rsmp`` and ``hhb_tim`` finishes it with zero
input for its own span, using spare cycles and a shadow copy of its state where
it has none, while the new burst enters with cleared state. The outgoing burst
sees its real signal up to the start time and zeros after it, which costs less
than -70 dB on its last symbol.

Two-pass acquisition
--------------------

The burst buffer ahead of the timing loop keeps every sample of a burst until
its unique word has been found. Pass 1 runs at nominal timing and feeds the
correlator. The correlator estimates the fractional timing of the unique word,
and pass 2 replays the burst from a few symbols before it with the interpolator
phase preset, so the estimators and the tracking loops start on correctly timed
symbols. Both passes depend only on the buffered samples, so every stream is a
function of the input and the descriptor and never of cycle timing.

Numerics
--------

Every unit's outputs depend only on its input sequence and its job. Loops apply
their corrections with delays counted in symbols or samples, and the replay
point is a sample index. The bit-accurate model follows the same arithmetic and
matches the RTL bit for bit on every stream at every unit boundary. Every
multiply of two signals is registered at its inputs and at its output. A
shared multiplier selects between registered operands. A product with a
constant coefficient is summed with the other products of its filter before
the register.

Changes to the reviewed plan
----------------------------

The plan was changed in the places below, for the reasons given.

.. list-table::
   :header-rows: 1

   * - Plan
     - Change
     - Reason
   * - A burst ends at the next start time.
     - A burst ends after its descriptor's ``LEN`` samples or at the next start, whichever is first. A late burst is popped only when no burst is active.
     - A late descriptor pushed during a burst would otherwise either cut the burst off or wait forever, and the last burst of a queue would never end.
   * - The PI output of the timing loop is clamped to +/-0.5 %.
     - Only the integral term is clamped.
     - Pattern noise alone drives the proportional term to about 1.4 % rms at BnTs 0.01, so a clamp on the sum lowers the loop gain and the bandwidth.
   * - Every unit returns to idle on the soft reset and ``m_axis_tvalid`` is forced low.
     - ``hhb_out`` is not reset by the soft reset. It holds an offered beat until it is accepted and closes an open burst with an aborted status record.
     - Withdrawing an offered beat breaks AXI4-Stream, and a burst left without TLAST would merge with the next one at the receiver.
   * - The decoder stalls between layers only when a slot decodes alone.
     - The column-overlap stall applies whether one or both slots decode.
     - With both slots busy, consecutive layers of one slot still meet on shared columns, so stale posteriors would be read and results would depend on the other slot's load.
   * - Each unit passes a burst's job on when the burst's marker leaves it.
     - Units that need the job at the SOB receive it ahead of the SOB. Results known only at a burst's end (timing rate offset, late OVF, TRUNC, tracked frequency) travel on result ports to ``hhb_out``.
     - A receiver that waits for its job at the SOB would deadlock against a sender that passes the job with the EOB.
   * - Pass 1 waits for the correlator's answer.
     - A burst whose samples run out first sends an end-of-pass-1 marker, and the correlator answers from the samples ahead of it.
     - A burst shorter than the search would otherwise wait for an answer forever.
   * - The AGC of the timing detector starts from a fixed gain.
     - Each pass 2 starts the AGC at a gain computed from the level of the first eight unique-word symbols.
     - A fixed start gain saturated the detector above about -36 dBFS, and the loop slipped.
   * - Every multiply is registered at its inputs and its output.
     - A product with a constant coefficient, which synthesis builds from shifted copies of its operand, is summed with the other products of its filter before the register.
     - Registering each constant product would add a clock to the interpolator, whose five clocks and the matched filter's two hold the pass-2 rate above the required 0.83 samples per clock (`Timing recovery`, section Throughput), and a register per tap to every filter.
