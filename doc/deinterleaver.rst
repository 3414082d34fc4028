Deinterleaver
=============

``hhb_dil`` inverts the row-column bit interleaver of the transmitter. It
takes the LLRs of one symbol per clock from ``hhb_trk``, writes each LLR at its
codeword position into the filling half of a double buffer, and sends every
complete codeword as 24 beats of Z LLRs, one beat per clock. The decoder takes
this stream in the hub build and ``hhb_out`` in the soft build.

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
   * - ``s_llr_tvalid``, ``s_llr_tready``
     - in, out
     - 1 each
     - LLR stream handshake
   * - ``s_llr_tdata``
     - in
     - 24
     - LLR of the symbol's bit i in [6i+5:6i], or the tag in [15:0] on a marker
   * - ``s_llr_tkind``
     - in
     - 3
     - DATA, SOB or EOB
   * - ``s_job_valid``, ``s_job_ready``, ``s_job_data``
     - in, out, in
     - 1, 1, 544
     - jobs from ``hhb_trk``
   * - ``m_job_valid``, ``m_job_ready``, ``m_job_data``
     - out, in, out
     - 1, 1, 544
     - jobs to ``hhb_ldpc`` (hub) or ``hhb_out`` (soft)
   * - ``m_cw_tvalid``, ``m_cw_tready``
     - out, in
     - 1 each
     - codeword stream handshake
   * - ``m_cw_tdata``
     - out
     - 768
     - LLR of codeword bit c Z + l in [6l+5:6l], or the tag in [15:0] on a marker
   * - ``m_cw_tkind``
     - out
     - 3
     - DATA, SOB or EOB
   * - ``busy``
     - out
     - 1
     - a job, a beat or a codeword is held

Interleaver
-----------

The parameters come from the burst's job. m is 2, 3 or 4 for ``MOD`` QPSK, 8PSK
or 16APSK, d = ``DEPTH`` + 1, Z is 32, 64 or 128 for ``ZSEL`` 0, 1 or 2, and
N = 24 Z. The interleaver has C = m d columns and

- Rs = floor(N / C) rows in a short column,
- e = N mod C long columns, which have Rs + 1 rows,
- the long columns are columns 0 to e - 1.

e is always a multiple of m, because m divides N. The transmitter writes the
codeword bits column by column, column 0 first, so column c starts at
codeword index

start(c) = c Rs + min(c, e).

It reads the matrix row by row, and every m consecutive bits form one symbol,
the first bit read being bit 0 of the symbol. Each row holds d symbols. The
last row holds e / m symbols when e > 0.

Index mapping
-------------

The data beats of a burst are numbered in arrival order. Beat t carries symbol
s = t mod (N / m) of codeword t div (N / m). Its LLR i (i from 0 to m - 1) has
serial position p = s m + i in the row-by-row order, row r = floor(p / C) and
column c = p mod C, and is the LLR of codeword bit

n = start(c) + r = c Rs + min(c, e) + r.

The map from p to n is a bijection of 0..N - 1 onto itself. The bit position i
equals c mod m, because C is a multiple of m.

Beat b of an outgoing codeword (b from 0 to 23) carries in lane l the LLR of
codeword bit n = b Z + l for l < Z, unchanged. Lanes Z to 127 are zero.

The hardware computes n with counters and adds only. It keeps the row r and
the column c0 = (s m) mod C of the symbol's bit 0, steps c0 by m per symbol
and r by one when c0 wraps, and keeps base = start(c0) by adding
m Rs + min(m, max(0, e - c0)) per step. LLR i then goes to

n_i = base + r + i Rs + min(i, max(0, e - c0)).

Rs and e are computed per burst by a serial shift-subtract divider of 12
steps when the job is taken.

The index walk is ``hhb_dil_addr``. ``dv/formal/hhb_dil_addr.sby`` checks it
by bounded model checking to a depth of 14 cycles, at every m and d with
N = 24 and N = 48 (C <= N). Each LLR index must lie in the codeword and be
new within it, the indices of one symbol must differ, and the last symbol
must complete the codeword. The depth covers a whole codeword at N = 24 for
every m and at N = 48 for m = 4, and the first 13 symbols otherwise. The
bound checker asserts the same write-once and completeness rules on the RAM
writes at full size in every simulation.

Storage
-------

The double buffer is split into four banks, one per bit position i. LLR i of
every symbol is written into bank i, so the up to four LLRs of a symbol never
meet in one bank and are written in one cycle at independent addresses. Each
bank holds both halves of the double buffer as 48 rows (half h, beat b at row
24 h + b) of 128 lanes of 6 bits, built from twelve ``hhb_ram_2p`` instances of
64 bits by 48 words. Lane l occupies bits [6l+5:6l] of the 768-bit row, so an
LLR that straddles two instances is written into both with the bit mask. The
write port of every bank belongs to the filling half and the read port to the
draining half.

A bank holds only the LLRs of its own columns (c mod m = i), and the other
entries of its rows are stale. A read of beat b therefore reads row b from all
four banks and takes lane l from bank column(b Z + l) mod m. Because every
column has at least Rs >= 3 Z / 4 rows, the Z lanes of a beat span at most
three columns, so the selection needs only the first column of the beat and up
to two column boundaries inside it. The storage is four times the size of one
double buffer (147,456 bits). This buys one symbol per clock at every m and d
without write conflicts.

Throughput
----------

The unit accepts one symbol per clock while the filling half is free and sends
one beat per clock while the consumer is ready, so the two halves overlap.
After each SOB, ``s_llr_tready`` is low for 13 cycles while Rs and e are
computed. An SOB is accepted only while a job is waiting in the input slots. When both halves hold complete codewords, ``s_llr_tready`` stays low
until one has been sent.

Stream
------

Codewords are formed from the data beats in order. Every complete codeword is
sent, and data beats that do not complete a codeword before the EOB are
discarded (``hhb_trk`` always sends whole codewords). For every burst the unit
sends, in this order:

.. list-table::
   :header-rows: 1

   * - Beat
     - Kind
     - ``m_cw_tdata``
   * - start
     - SOB
     - [15:0] tag of the input SOB, other bits zero
   * - beat b of codeword k, for k in order and b = 0 to 23
     - DATA
     - lane l (l < Z) holds the LLR of codeword bit b Z + l, lanes Z to 127 zero
   * - end
     - EOB
     - [15:0] tag of the input EOB, other bits zero

An empty burst produces SOB and EOB only.

Jobs
----

The unit reads ``TAG``, ``MOD``, ``ZSEL`` and ``DEPTH`` and writes no field.
The SOB is accepted together with the head job of the input queue, which
holds two jobs. The job is offered on ``m_job`` before the burst's SOB leaves,
and the SOB waits until it has been transferred. Passing the job with the EOB
would deadlock, because the decoder takes its job at the SOB and the unit can
hold only two codewords of the burst.

Resets
------

``rst_n`` and ``soft_rst`` have the same effect. The unit drops every job,
codeword and marker it holds and returns to idle. While either is asserted,
``s_llr_tready``, ``s_job_ready``, ``m_cw_tvalid`` and ``m_job_valid`` are low.
The buffer contents are not cleared, because every entry that is read has been
written for the codeword being sent.
