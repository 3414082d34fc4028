Output
======

``hhb_out`` turns each burst into 32-bit words on ``m_axis`` and closes it with
the six-word status record of `Interface`. The hub build packs the decoded
information bits from ``hhb_ldpc``, and the soft build packs the LLRs of each
codeword from ``hhb_dil``. Bursts leave in the order of their SOB markers.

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
     - clock, reset and soft reset
   * - ``s_dec_tvalid``, ``s_dec_tready``, ``s_dec_tdata``, ``s_dec_tkind``
     - in, out, in, in
     - 1, 1, 128, 3
     - decoded stream (hub build)
   * - ``s_cw_tvalid``, ``s_cw_tready``, ``s_cw_tdata``, ``s_cw_tkind``
     - in, out, in, in
     - 1, 1, 768, 3
     - codeword stream (soft build)
   * - ``s_job_valid``, ``s_job_ready``, ``s_job_data``
     - in, out, in
     - 1, 1, 147
     - job of the burst
   * - ``s_tres_valid``, ``s_tres_ready``, ``s_tres_data``
     - in, out, in
     - 1, 1, 17
     - result record of ``hhb_tim``, [15:0] timing rate offset (signed, LSB 2^-20), [16] OVF
   * - ``s_kres_valid``, ``s_kres_ready``, ``s_kres_data``
     - in, out, in
     - 1, 1, 17
     - result record of ``hhb_trk``, [15:0] tracked frequency (signed, cycles per symbol, LSB 2^-16), [16] TRUNC
   * - ``m_axis_tdata``, ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tlast``, ``m_axis_tuser``
     - out, out, in, out, out
     - 32, 1, 1, 1, 17
     - output stream of `Interface`
   * - ``status_valid``
     - out
     - 1
     - pulse when the last word of a status record is accepted
   * - ``status_flags``
     - out
     - 4
     - {OVF, TRUNC, NO_UW, LATE} of that record, LATE in bit 0
   * - ``status_cw_fail``
     - out
     - 8
     - failed codewords of that record
   * - ``busy``
     - out
     - 1
     - a burst is open, a word is offered or a result record is held

The input of the other build is tied off at the top level. Its ready is held
high.

Burst sequence
--------------

A burst opens with its SOB marker. The tag in the marker's ``tdata[15:0]`` is
sent in ``m_axis_tuser[15:0]`` on every word of the burst and in status word 0.
Data beats are then packed as below until the EOB marker, and the status record
follows.

The unit holds one job at a time. It takes a job from ``s_job_*`` whenever it
holds none and is not sending a status record, and the job is released when the
status record of its burst begins. The two builds receive the job at different
points, because each unit upstream passes it on at a different point:

.. list-table::
   :header-rows: 1

   * - Build
     - Job arrives
     - ``ZSEL`` of the burst taken from
   * - hub
     - after the EOB has left ``hhb_ldpc``
     - bits [17:16] of the SOB marker
   * - soft
     - before the SOB leaves ``hhb_dil``
     - the job

In the soft build the SOB waits until the job is held. In both builds the
status record waits, after the EOB, until the job is held and a record is
present in each result FIFO. A burst with no data beats between SOB and EOB
sends its status only.

Result records
~~~~~~~~~~~~~~

``hhb_tim`` and ``hhb_trk`` push one record per burst, empty bursts included,
when the burst's EOB leaves them. Each port feeds a FIFO of 16 records inside
the unit, and its ready is low only while that FIFO is full. The status record
of a burst begins in the cycle in which the job is held and both FIFOs hold a
record, and exactly one record is popped from each FIFO in that cycle. Because
every unit keeps bursts in order, the head records belong to the burst being
closed.

Hub build
~~~~~~~~~

Every DATA beat on ``s_dec`` holds Z hard bits in ``tdata[Z-1:0]``. It gives
Z / 32 words, word i being ``tdata[32 i + 31:32 i]`` for i from 0 upwards, so
bit n of the codeword lands in bit n mod 32 of word n / 32 of that codeword.
Bits above Z are ignored. A CWE beat sends nothing and counts one codeword
sent.

Soft build
~~~~~~~~~~

Every DATA beat on ``s_cw`` holds Z LLRs, lane l in ``tdata[6 l + 5:6 l]``.
Lanes above Z are ignored. The LLRs of one codeword, 24 beats in order, are
packed five per word, LLR 5 w + i of the codeword in bits [6 i + 5:6 i] of
word w, and bits [31:30] are zero. The last word of a codeword is padded with
zero LLRs, so a codeword of N = 24 Z LLRs gives ceil(N / 5) words (154, 308
or 615). Every 24th DATA beat of a burst closes a codeword and counts one
codeword sent. DATA beats left over at EOB (fewer than 24) are packed and
padded the same way but are not counted.

Status record
-------------

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Value
   * - 0
     - [15:0]
     - tag of the SOB marker
   * - 0
     - [16], [17]
     - job ``LATE``, ``NO_UW``
   * - 0
     - [18]
     - ``TRUNC`` of the ``hhb_trk`` record
   * - 0
     - [19]
     - ``OVF``, the OR of the job's ``OVF`` and that of the ``hhb_tim`` record
   * - 0
     - [20]
     - ``ABORT``, 1 only for a record closed by the soft reset
   * - 0
     - [23:21]
     - zero
   * - 0
     - [31:24]
     - codewords sent in the burst, saturated at 255
   * - 1
     - [15:0], [31:16]
     - job UW metric, UW position
   * - 2
     - [15:0]
     - job coarse frequency
   * - 2
     - [31:16]
     - tracked frequency of the ``hhb_trk`` record
   * - 3
     - [15:0]
     - timing rate offset of the ``hhb_tim`` record
   * - 3
     - [31:16]
     - job fractional timing
   * - 4
     - [15:0], [31:16]
     - job SNR, amplitude
   * - 5
     - [7:0], [15:8], [31:16]
     - job failed codewords, largest iteration count (6 bits, zero-extended), total iterations

``m_axis_tuser[16]`` is high on the six status words and low on data words.
``m_axis_tlast`` is high on word 5 only. ``status_valid`` pulses in the cycle
word 5 is accepted, with ``status_flags`` = word 0 [19:16] and
``status_cw_fail`` = word 5 [7:0].

Flow control
------------

``m_axis`` is driven from registers through a two-entry skid buffer, so a word
can be accepted in every cycle. Once ``m_axis_tvalid`` is high, TDATA, TUSER
and TLAST hold until TREADY. The input stream is accepted at the rate the
packer needs, one DATA beat for every Z / 32 words in the hub build. Markers
and CWE beats take one cycle each. No value depends on the timing of
``m_axis_tready`` or of the inputs.

Holding ``m_axis``
~~~~~~~~~~~~~~~~~~

The input has no backpressure, so a receiver that holds ``m_axis_tready`` low
for long enough makes the burst buffer of ``hhb_tim`` drop samples. While
``m_axis_tready`` is low, ``hhb_out`` stops taking beats once its skid buffer
is full. Each unit upstream then stops when its own storage is full, which is
the output queue and the slots of ``hhb_ldpc``, the double buffer of
``hhb_dil``, the output queue of ``hhb_trk``, the symbol FIFO of ``hhb_acq``
and the output FIFO of ``hhb_tim``. Empty bursts stop the chain sooner, because
the result FIFOs of ``hhb_out`` take the records of 16 bursts only. Once the
read engine of ``hhb_tim`` has stopped, the buffer takes the data samples of
the bursts in progress at one sample per CIC_R x 2^HB clocks until it holds
1,024 samples.

A hold of H clocks drops no sample when

.. code-block:: text

   H <= (1024 - P) x CIC_R x 2^HB

where P is the number of samples the buffer holds when ``m_axis_tready``
falls. P is at most the samples of a burst from its first sample to its search
outcome, with the samples that the previous burst's pass 2 has not yet read.
`Timing recovery` (section Throughput) puts this at about 390 samples for the
fastest burst, and the table uses P = 512. The bound gives no credit for the
storage downstream, so a longer hold can still pass.

A hold is certain to drop a sample once the whole chain is full, provided the
bursts follow back to back and each one holds more than 1,024 buffered
samples. For bursts of one QPSK rate 1/2 codeword at Z = 64, the storage above
takes 5,344 symbols in the hub build (four codewords in the decoder, two in the
deinterleaver, 512 in the symbol FIFO, 128 in the unique-word buffer, 64 and 32
in the output FIFOs of ``hhb_tim`` and ``hhb_trk``) and 2,272 in the soft
build. With 2 rf buffered samples per symbol, the hold is then
(1024 + 2 rf S) x CIC_R x 2^HB clocks for S symbols.

.. list-table::
   :header-rows: 1

   * - Rs (Msym/s)
     - CIC_R x 2^HB
     - rf
     - Hold without a drop, P = 512 (clocks)
     - Hold with a certain drop, hub (clocks)
     - Hold with a certain drop, soft (clocks)
   * - 20
     - 2
     - 1
     - 1,024
     - 23,424
     - 11,136
   * - 10
     - 4
     - 1
     - 2,048
     - 46,848
     - 22,272
   * - 2.5
     - 16
     - 1
     - 8,192
     - 187,392
     - 89,088
   * - 0.3125
     - 64
     - 2
     - 32,768
     - 1,433,600
     - 647,168

Between the two columns the outcome depends on the cycle timing of every unit
from ``hhb_tim`` to ``hhb_out``, which this specification does not state, and
the bit-accurate model, which has no timing, does not predict it. The figures
are derived from the storage sizes of the unit chapters and have not been
confirmed against the design.

When samples are dropped, the records follow these rules:

- ``ovf_sample`` pulses once per dropped sample, so ``EVENTS.OVF`` is set and
  ``CNT_OVF`` counts the samples.
- A burst that loses a data sample carries ``OVF`` in word 0 of its status
  record. The flag comes from the job when the sample was dropped before
  ``hhb_tim`` passed the job on and from the ``hhb_tim`` record otherwise.
  Its data words and the other fields are those of the samples that were kept,
  and it sends the words of the codewords it counts as sent. It also carries
  ``TRUNC`` when the samples kept end before its last data symbol. A burst that
  loses the samples of its unique word also carries ``NO_UW`` and sends its
  status only.
- While the job queue of ``hhb_tim`` is full, ``hhb_rsmp`` takes no job and
  starts are refused (`Front end`, section Jobs). A burst whose start is
  refused is popped later as an empty burst with ``LATE``, without ``OVF``,
  and so is every queued burst behind it whose start has passed by the time it
  reaches the head. The pops are made at valid input samples (`Control`,
  section Burst issue), so these records follow only while input arrives.
- Every burst keeps its status record, statuses leave in start order, and the
  bursts that start after the chain has drained are clean.

Resets
------

``rst_n`` clears every register, drops every word and empties both result
FIFOs. The output register is cleared at the end of the first reset cycle, so
``m_axis_tvalid`` is also gated by ``rst_n`` and is low from the first cycle of
the reset. ``status_valid`` is not gated, because ``hhb_ctl`` counts no status
while ``rst_n`` is low, and a path from ``rst_n`` to it would have only the
0.625 ns of a reset-to-valid path (`Synthesis`, section Port budgets).
``soft_rst`` does not reset the unit. While it is high, the unit:

- sends the words already in its output register and skid entry, each held
  until it is accepted,
- closes a burst whose SOB it has taken but whose status it has not begun with
  a status record in which ``ABORT`` is set, the tag and codewords sent are
  those of the burst so far, and every job and result field is zero (neither
  the job nor the records are waited for), after dropping the words of the
  burst still in the packer,
- finishes a status record it has already begun, unchanged, with the records
  it popped when the record began,
- empties both result FIFOs,
- accepts and drops every input beat, job and result record offered while it
  is high.

A burst whose SOB arrives after ``soft_rst`` has fallen is handled normally.

Checks
------

The bound checker ``dv/checkers/hhb_out_chk.sv`` holds the AXI4-Stream rules on
``m_axis``, six status words per record with TLAST on the last only and one tag
throughout, ``status_valid`` on the last accepted status word, and one status
record per job taken outside a soft reset. A record begun before a soft reset
may be sent after it, so the soft reset keeps such a record in the count. On
the job and result ports it checks that valid is held until ready with the
data stable, and on the result ports that no record is pushed into a
full FIFO, that each FIFO holds exactly the records pushed and not yet popped,
and that exactly one record of each FIFO is popped per status record sent
without ``ABORT``. It also checks that such a record carries ``TRUNC``, the
tracked frequency and the timing rate offset of the records popped for it,
``OVF`` whenever the ``hhb_tim`` record has it, and that ``status_flags``
matches word 0 [19:16].

