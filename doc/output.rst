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

Resets
------

``rst_n`` clears every register, drops every word and empties both result
FIFOs. ``soft_rst`` does not reset the unit. While it is high, the unit:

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
record per job taken outside a soft reset. On the result ports it checks that
valid is held until ready with the data stable, that no record is pushed into a
full FIFO, that each FIFO holds exactly the records pushed and not yet popped,
and that exactly one record of each FIFO is popped per status record sent
without ``ABORT``. It also checks that such a record carries ``TRUNC``, the
tracked frequency and the timing rate offset of the records popped for it,
``OVF`` whenever the ``hhb_tim`` record has it, and that ``status_flags``
matches word 0 [19:16].

