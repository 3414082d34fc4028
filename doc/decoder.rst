Decoder
=======

``hhb_ldpc`` decodes the project's quasi-cyclic LDPC codes with a layered
offset min-sum algorithm. It takes whole codewords of 6-bit channel LLRs from
``hhb_dil`` and sends the hard decisions of the information bits, followed by
one result beat per codeword, to ``hhb_out``. Codewords and bursts leave in the
order in which they arrived. The decoder exists in the hub build only.

Codes
-----

Every code is defined by a base matrix of J rows and 24 columns, lifted by Z =
32, 64 or 128 (``ZSEL`` 0, 1 or 2). A codeword has N = 24 Z bits, of which the
first K = (24 - J) Z are information bits. Codeword bit c Z + l is lane l of
column c.

.. list-table::
   :header-rows: 1

   * - ``RATE``
     - Rate
     - J
     - Information columns
     - Edges
     - Row degrees
   * - 0
     - 1/2
     - 12
     - 12
     - 88
     - 7 or 8
   * - 1
     - 2/3
     - 8
     - 16
     - 88
     - 10 to 12
   * - 2
     - 3/4
     - 6
     - 18
     - 87
     - 14 or 15
   * - 3
     - 5/6
     - 4
     - 20
     - 88
     - 21 to 23

A base entry s (0 to 127) places a Z x Z circulant at row block r and column
block c. Check l of row block r (0 <= l < Z) contains bit (l + s mod Z) of
column block c. The entries are defined for Z = 128, and a smaller Z uses s mod
Z. A collision of shift differences modulo 64 or 128 is also one modulo 32, so
the search keeps the differences of every pair of rows distinct modulo 32, and
no lifted graph has a 4-cycle.

The last J columns are the parity part. The first parity column has entry 1 in
rows 0 and J - 1 and entry 0 in row J / 2, and parity column J' (1 <= J' < J)
has entry 0 in rows J' - 1 and J'. The circulants of the first parity column
sum to the identity, so an encoder obtains the first parity block from the sum
of all rows and the others by back-substitution. H has full rank J Z at every
rate and Z.

``rtl/gen/gen_ldpc_codes.py`` searches the matrices from a fixed seed, checks
the edge limit, the parity structure, the absence of 4-cycles and the rank at
every Z, and writes ``rtl/gen/hhb_ldpc_codes.txt`` and the ROM
``rtl/hhb_ldpc_rom.v``. A model imports ``base_matrix(rate)``,
``layer_edges(rate)``, ``lifted_shift(s, z)`` and
``parity_check_matrix(rate, z)`` from it, which read the committed table. The
tables below give the entries, with a dash where there is no edge.

.. csv-table:: Rate 1/2, RATE = 0, J = 12, 88 edges
   :header: "Row", "0", "1", "2", "3", "4", "5", "6", "7", "8", "9", "10", "11", "12", "13", "14", "15", "16", "17", "18", "19", "20", "21", "22", "23"

   0, 34, 72, -, -, 123, -, -, 45, -, -, 51, 88, 1, 0, -, -, -, -, -, -, -, -, -, -
   1, -, 51, 38, -, -, 2, -, 69, 114, -, -, -, -, 0, 0, -, -, -, -, -, -, -, -, -
   2, 80, -, -, 89, 118, -, -, 76, -, 24, -, -, -, -, 0, 0, -, -, -, -, -, -, -, -
   3, 88, 0, -, -, 91, -, -, 23, -, -, 118, -, -, -, -, 0, 0, -, -, -, -, -, -, -
   4, -, 114, 73, 40, -, 30, -, -, -, 118, -, -, -, -, -, -, 0, 0, -, -, -, -, -, -
   5, -, 72, 26, 68, -, -, 1, -, -, -, 78, -, -, -, -, -, -, 0, 0, -, -, -, -, -
   6, 60, 47, -, -, 82, -, 107, -, -, 1, -, -, 0, -, -, -, -, -, 0, 0, -, -, -, -
   7, 116, 46, -, -, 79, -, 2, -, 86, -, -, -, -, -, -, -, -, -, -, 0, 0, -, -, -
   8, 109, -, 83, 2, -, -, 77, -, -, 89, -, 81, -, -, -, -, -, -, -, -, 0, 0, -, -
   9, -, 65, 127, 123, -, 18, -, -, 125, -, -, 39, -, -, -, -, -, -, -, -, -, 0, 0, -
   10, 5, -, -, 81, -, 0, -, 42, -, -, 87, -, -, -, -, -, -, -, -, -, -, -, 0, 0
   11, 15, -, 94, -, -, 43, 103, -, 19, -, -, -, 1, -, -, -, -, -, -, -, -, -, -, 0

.. csv-table:: Rate 2/3, RATE = 1, J = 8, 88 edges
   :header: "Row", "0", "1", "2", "3", "4", "5", "6", "7", "8", "9", "10", "11", "12", "13", "14", "15", "16", "17", "18", "19", "20", "21", "22", "23"

   0, -, 76, 100, 53, 81, -, 38, -, 19, -, -, 73, 110, -, 108, -, 1, 0, -, -, -, -, -, -
   1, 2, 5, -, 105, -, 106, -, 61, -, 15, -, 47, -, 120, 2, -, -, 0, 0, -, -, -, -, -
   2, 58, 1, -, 0, 29, -, 84, -, 103, -, -, 86, 87, -, -, 78, -, -, 0, 0, -, -, -, -
   3, -, 112, 75, -, 87, 11, 102, -, -, 83, 68, -, -, 19, 1, -, -, -, -, 0, 0, -, -, -
   4, 0, 63, 61, -, -, 32, -, 5, -, 126, -, 33, -, 112, -, 112, 0, -, -, -, 0, 0, -, -
   5, 29, -, 64, 6, 115, -, -, 67, -, 56, 46, -, 18, -, 108, -, -, -, -, -, -, 0, 0, -
   6, 24, -, 10, -, 39, 82, -, 11, 8, -, 102, -, -, 92, -, 81, -, -, -, -, -, -, 0, 0
   7, 29, 17, -, 1, -, 19, 97, -, 97, -, 90, -, 52, -, -, -, 1, -, -, -, -, -, -, 0

.. csv-table:: Rate 3/4, RATE = 2, J = 6, 87 edges
   :header: "Row", "0", "1", "2", "3", "4", "5", "6", "7", "8", "9", "10", "11", "12", "13", "14", "15", "16", "17", "18", "19", "20", "21", "22", "23"

   0, 122, 127, 75, -, 63, 54, 41, -, 85, 108, -, 79, -, 112, 108, -, 34, 120, 1, 0, -, -, -, -
   1, 6, 65, -, 126, 20, 73, -, 80, 83, -, 65, 102, -, 13, 92, 74, -, 60, -, 0, 0, -, -, -
   2, 22, 50, 80, -, 88, 93, 10, -, -, 100, 27, -, 10, 112, 91, 85, -, -, -, -, 0, 0, -, -
   3, 96, 117, -, 93, 42, -, 100, 34, -, 77, 106, 115, 119, -, 81, -, -, 7, 0, -, -, 0, 0, -
   4, 92, 8, 66, 119, -, 121, -, 26, 112, 95, -, 73, 107, -, -, 95, 104, -, -, -, -, -, 0, 0
   5, 95, 110, 123, 121, -, -, 114, 98, 2, -, 22, -, 39, 100, -, 54, 27, -, 1, -, -, -, -, 0

.. csv-table:: Rate 5/6, RATE = 3, J = 4, 88 edges
   :header: "Row", "0", "1", "2", "3", "4", "5", "6", "7", "8", "9", "10", "11", "12", "13", "14", "15", "16", "17", "18", "19", "20", "21", "22", "23"

   0, 115, 88, 43, 21, 1, 17, 78, 36, 95, 98, 3, 127, 94, 43, 125, 98, 0, 20, 48, 122, 1, 0, -, -
   1, 32, 48, 127, 3, 109, 60, 81, 38, 36, 83, 94, 125, 39, 17, 92, 20, 39, 46, 32, 105, -, 0, 0, -
   2, 56, 76, 98, 101, 94, 12, 25, 77, 65, 37, 85, 38, 52, 117, 112, 94, 58, 92, 127, 39, 0, -, 0, 0
   3, 11, 119, 122, 86, 90, 51, 43, 54, 22, 79, 125, 115, 113, 111, 4, 0, 73, 23, 101, -, 1, -, -, 0

Ports
-----

The port list is that of the instance in ``rtl/hhb_top.v``.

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
   * - ``rst_n``, ``soft_rst``
     - in
     - 1 each
     - synchronous resets, either one returns the unit to idle
   * - ``s_cw_tvalid``, ``s_cw_tready``
     - in, out
     - 1 each
     - codeword stream handshake
   * - ``s_cw_tdata``
     - in
     - 768
     - LLR of lane l in [6l+5:6l], markers carry the tag in [15:0]
   * - ``s_cw_tkind``
     - in
     - 3
     - beat kind
   * - ``s_job_valid``, ``s_job_ready``, ``s_job_data``
     - in, out, in
     - 1, 1, 129
     - job from ``hhb_dil``
   * - ``m_job_valid``, ``m_job_ready``, ``m_job_data``
     - out, in, out
     - 1, 1, 147
     - job to ``hhb_out``
   * - ``m_dec_tvalid``, ``m_dec_tready``
     - out, in
     - 1 each
     - decoded stream handshake
   * - ``m_dec_tdata``
     - out
     - 128
     - hard decisions, result or tag
   * - ``m_dec_tkind``
     - out
     - 3
     - beat kind
   * - ``busy``
     - out
     - 1
     - a job, a beat or a codeword is held

Streams and jobs
----------------

A burst arrives as an SOB, then 24 DATA beats for each codeword, then an EOB.
Beat c of a codeword holds the LLRs of column c in lanes 0 to Z - 1, and lanes
Z to 127 are ignored. An LLR is taken as its 6-bit two's complement value. The
input must hold whole codewords, and the bound checker flags an EOB that
arrives within a codeword. A burst must also be closed by its EOB before the
next SOB, and the bound checker flags an SOB that arrives within a burst.
Between codewords the unit would take such an SOB as the start of a further
burst with the next job. Beats of the other kinds (SOR, CWE, EOP and the codes
6 and 7) between codewords are discarded and do not count towards a codeword.

The SOB is accepted together with the head of the job queue. The unit keeps
``RATE``, ``ZSEL``, ``MAX_ITER`` and ``OFFSET`` of that job for every codeword
of the burst. A ``MAX_ITER`` of 0 is taken as 1 and one above 32 as 32.

For every burst the unit sends, in this order:

.. list-table::
   :header-rows: 1

   * - Beat
     - Kind
     - ``m_dec_tdata``
   * - start
     - SOB
     - [15:0] tag of the input SOB, [17:16] ``ZSEL`` of the burst's job, other bits zero
   * - information column c of a codeword, for c = 0 to 23 - J
     - DATA
     - bit l (l < Z) is 1 when the final posterior of bit c Z + l is negative, bits Z to 127 zero
   * - after the information columns of a codeword
     - CWE
     - [5:0] iterations used, [8] 1 when every parity check holds on the bits sent, other bits zero
   * - end
     - EOB
     - [15:0] tag of the input EOB, other bits zero

An empty burst therefore produces SOB and EOB only. The job is passed on after
the EOB has left. ``RATE``, ``MAX_ITER`` and ``OFFSET`` end here, the other
fields pass unchanged, and the three fields below are added on top.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Value
   * - ``CW_FAIL``
     - [124:117]
     - codewords of the burst whose CWE bit 8 is 0, saturated at 255
   * - ``ITER_MAX``
     - [130:125]
     - largest iteration count of the burst, 0 for an empty burst
   * - ``ITER_TOTAL``
     - [146:131]
     - sum of the iteration counts, saturated at 65535

``busy`` is high while the unit holds a job, a beat or a codeword and low
otherwise. It rises in the cycle after the transfer that brings in a job, an
SOB, an EOB or the first beat of a codeword, and falls in the cycle after the
last job or beat has left. The bound checker asserts both, with no further
delay allowed.

Decoding algorithm
------------------

Each codeword is decoded on its own. The arithmetic below is the whole
definition, and a sequential decoder that follows it reproduces the unit's
output bit for bit. Nothing depends on which lane group or slot decodes the
codeword, on other codewords or on stalls.

Values and saturation
~~~~~~~~~~~~~~~~~~~~~

Posteriors P and the intermediate values q are 8-bit two's complement
numbers limited to -127..127. The function sat(x) returns -127 for x < -127,
127 for x > 127 and x otherwise. Magnitudes are 7-bit unsigned numbers (0 to
127). The offset o is ``OFFSET`` (0 to 15).

Check-message magnitudes are limited to M_MAX = 31, a quarter of the posterior
range. A posterior held at 127 by saturation is less than its channel LLR plus
the messages it has received, and the next layer subtracts the old message from
that clipped value. With messages up to 127 a reliable bit can lose its
magnitude or change sign there, and at high Es/N0, where most channel LLRs are
at their limit of 31, decoding then fails. With the limit, q stays at 96 or
more for a posterior at 127. The decoder-bench case ``ldpc_high_snr`` of
``make test`` decodes 200 rate-1/2 codewords at 7 dB with no error, which
fails without the limit.

Initialization
~~~~~~~~~~~~~~

P[c][l] is set to the channel LLR of bit c Z + l. Every check message is zero
before the first iteration.

Layer update
~~~~~~~~~~~~

An iteration processes the layers (the rows of the base matrix) in order 0 to
J - 1. The edges of a layer are numbered e = 0, 1, ... in ascending column
order. Edge e has column c_e and shift s_e = (base entry) mod Z. For every
check lane l from 0 to Z - 1 of the layer, with v_e = (l + s_e) mod Z:

1. Read p_e = P[c_e][v_e] for every edge. The hard decision read is
   h_e = 1 when p_e < 0.
2. q_e = sat(p_e - r_e), where r_e is the message of edge e stored for this
   layer and lane by the previous iteration (zero in the first iteration).
3. a_e = abs(q_e) and t_e = 1 when q_e < 0.
4. min1 is the smallest a_e, and idx is the smallest e with a_e = min1. min2 is
   the smallest a_e over the edges other than idx, so min2 = min1 when the
   minimum occurs twice.
5. S is the exclusive OR of all t_e. m1 = min(max(min1 - o, 0), M_MAX) and
   m2 = min(max(min2 - o, 0), M_MAX).
6. The new message of edge e has magnitude m2 for e = idx and m1 otherwise,
   and is negative when S XOR t_e is 1.
7. P[c_e][v_e] = sat(q_e + new message of edge e), written for every edge.
   The new hard decision is 1 when the written value is negative.
8. The layer's parity for lane l is the exclusive OR of the h_e.

Because no column appears twice in a layer, the order of the writes within a
layer does not matter. Layer i + 1 reads the posteriors that layer i wrote.

The stored message of edge e of a layer and lane is rebuilt as in step 6 from
m1, m2 and idx of the lane and the sign S XOR t_e of the edge.

Stopping and results
~~~~~~~~~~~~~~~~~~~~

Iterations are counted from 1. After iteration t the codeword stops when both
hold:

- every layer's parity was 0 on every lane in iteration t, and
- no written hard decision of iteration t differs from the h_e read for the
  same edge and lane.

It then reports t iterations and a result bit of 1. These two conditions
imply that the hard decisions satisfy every check. Otherwise, if t equals the
limit, it stops with t iterations, and its result bit is 1 exactly when every
check of H holds on the final hard decisions (the unit finds this with one
more pass over the layers that reads and does not write). Otherwise the next
iteration follows.

The bits sent are the signs of the final posteriors of columns 0 to 23 - J.

Architecture
------------

Lane groups and slots
~~~~~~~~~~~~~~~~~~~~~

The 128 lanes form four lane groups of 32. Each group has its own sequencer,
posterior memories, check-message memories, a buffer of q values and a
processing lane array of 32 lanes, and it has two slots, each of which holds
one codeword. A codeword at Z = 32 occupies one slot of one group, one at
Z = 64 the same slot of groups 0 and 1 or of groups 2 and 3, and one at Z = 128
the same slot of all four groups. Lane l of the codeword is lane l mod 32 of
group base + l / 32. The groups of one codeword hold identical sequencer state
and run in lock step. A group whose slot holds no codeword takes part in no
decision and is never waited on. A group is the module ``hhb_ldpc_group``, so
that the layout hardens it once for its four instances. The window controller
and the two rotators stay in ``hhb_ldpc_core``.

Every output of a group is driven by a register, so that it meets the output
budget between blocks (`Synthesis`, section Port budgets). The slot flags
``ok``, ``slot_idle`` and ``slot_done`` are registered from the next values of
the states they report, so they change in the same cycle as the states. A group
registers the largest degree of its layers at the start of a window, and the
window controller takes it in count 1, where no window can end. The hard
decisions of a posterior read are registered in the group in the cycle after
the read. Each group combines the stop flags of its slots with those of the
other three groups itself, according to the slot's ``ZSEL``, so the flags pass
between the groups as wires. A slot is claimed one cycle after the first beat
of its codeword is accepted, together with the write of that beat.

A codeword is loaded into the first free allocation in the order slot 0 of
groups 0, 1, 2, 3, then slot 1 of groups 0, 1, 2, 3 (pairs 0-1 and 2-3 at Z =
64). Loading writes one column per accepted beat, so it lasts as long as the
deinterleaver's drain of the codeword, and it runs while the other slots
decode. When no allocation is free, the first DATA
beat of the codeword waits.

Queues
~~~~~~

Jobs from ``hhb_dil`` enter a two-entry queue. An accepted SOB moves the head
job into a job store of 16 entries. The store keeps the 117 bits that are
passed on, ``HHB_DIL_JOB_ONWARD``, because the decoder fields are read at the
SOB and the results are added on the way out. A job is written as four words
of 32 bits in four cycles, during which the next SOB waits. The oldest job is
read back in the same way into the job register once all its words are written
and the register is empty. The burst's
SOB leaves only when its job is in the register, and the job is passed on from
the register after the burst's EOB has left. Retirement takes no further entry
until the job has been passed on. An entry counts as used from the SOB that
writes it until its job has left the register, and an SOB waits while all 16
are used. A job is therefore read only after all its words are written, its
entry is written again only after the job has left, and a read and a write of
one entry never overlap.

A retirement queue of 32 entries records every SOB, codeword and EOB in input
order. An entry of 18 bits holds its kind and either the tag of the SOB or EOB
or the rate, ``ZSEL``, base group and slot of the codeword. The SOB beat takes
``ZSEL`` from the job register. Every push waits for room. The SOB also waits for a free job entry, and
the EOB and the first DATA beat of a codeword wait for a free queue entry
alone. Only retirement drains the queue, and it never waits for the input, so
a full queue holds back the input and loses nothing. With eight slots, 16 jobs
and 32 entries, these queues never limit the decoding of one-codeword bursts,
which occupy at least 26 input beats each.

Retirement takes the head entry, waits for the head codeword's slot to finish
in its base group, reads the hard decisions of one column per issued beat,
issues the CWE and frees the slot. Every beat passes through a beat register
and a push register into a three-entry output queue, which drives
``m_dec_tvalid``, ``m_dec_tdata`` and ``m_dec_tkind``. The hard decisions of a
column join their beat in the push register, two cycles after the read is
issued. A beat is issued only while the two registers and the output queue
together hold at most two beats, so the beat finds room two cycles later
whatever ``m_dec_tready`` does. ``m_dec_tready`` only pops the output queue and
reaches no memory enable or address. While the output is ready, retirement
issues three beats in every four cycles.

Windows
~~~~~~~

All groups step through common windows. In even windows slot 0 of every group
runs the minimum search of its current layer and slot 1 runs the update of the
layer it has just searched, and odd windows swap the roles. A slot alone still
alternates, so it searches in one window and updates in the next. A window
lasts the largest degree among the layers being processed in it, plus 8 cycles
of pipeline. The window ends only after every posterior write of its updates,
so the next layer of the same slot always reads updated columns. This removes
the read-after-write hazard between consecutive layers that share columns,
whether one or both slots decode, at a cost of 8 cycles per window.

.. list-table::
   :header-rows: 1

   * - Stage
     - Minimum search
     - Update
   * - issue
     - edge counter, ROM lookup of column and shift
     - edge counter, ROM lookup, q buffer read, new magnitude selected
   * - 1
     - posterior read
     - sat(q + message) with the sign S XOR t_e, new hard decision
   * - 2
     - posterior register
     - inverse rotator, shifts 1 to 8, message sign write
   * - 3
     - rotator, shifts 1 to 8, message sign read
     - inverse rotator, shift 16 and group select
   * - 4
     - rotator, shift 16 and group select, old magnitude selected
     - posterior write
   * - 5
     - q = sat(p - r)
     -
   * - 6
     - minimum, sign and parity accumulation, q buffer write
     -

The segmented rotator moves lane v_e to check lane l within each codeword's
lanes, so a Z = 64 codeword rotates over 64 lanes of two groups while the other
groups rotate within their own 32 lanes. It first rotates the 32 lanes of every
group by s mod 32. Lane i of a group then takes lane i of the group that lies
floor(s / 32) groups further on within the codeword's lanes, or one group more
when the first rotation wrapped lane i around (i + (s mod 32) >= 32), counted
modulo the codeword's number of groups. The inverse rotator mirrors both steps
and returns the updated values to their columns. Stage 2 registers the
posterior macro's output before the rotator, because the macro's
clock-to-output delay leaves too little
of the cycle for the first rotator stages.

Memories
~~~~~~~~

Every array of more than 4,096 bits is built from SG13G2 SRAM macros through
the RAM wrappers, and the smaller queues are flops. Reads are synchronous, and
no store reads a word in the cycle in which it is written or relies on its
contents after reset.

The posteriors of a slot are held in their own single-port memory of one
256-bit word (32 lanes of 8 bits) per column. In any cycle a slot makes at most
one access: a load write, a search read, an update write or a retirement read,
because its search and its update fall in different windows and a slot being
loaded or retired does not decode. Two single-port arrays per group therefore
carry the same traffic as one dual-port array of 48 words, with the same
number of macros. Retirement reads each column once and registers the hard
decisions of the word in the next cycle, so it does not depend on the macro
holding its output.

The check-message record of a layer and lane is split by its access pattern.
The message sign of every edge, S XOR t_e, is one bit per lane and edge. It is
written once per edge by the update and read once per edge by the search of
the next iteration, so one 32-bit word per edge of the code lies at address
128 s + (edges of the earlier layers) + e for slot s. In every window the search
reads one slot's half and the update writes the other's. In the first
iteration the signs read are replaced by zero.

The minima (m1, m2 and idx, 19 bits per lane, 608 bits per group) are read and
written once per layer window. They are stored as ten 64-bit words per slot and
layer, the record of layer i of slot s starting at word 10 (12 s + i). During
the window in which a slot updates layer i, its record is written from the
update register in counts 1 to 10, and the record of its next layer is read in
the same counts into a prefetch register. The slot searches that layer in the
following window, which copies the prefetch register into the search register
in count 1, or zero in the first iteration. An update window lasts at least 15
cycles, so the ten words always arrive in time, and the two records differ
because every code has at least four layers.

The search collects min1, min2, idx, S and the lane's parity in an accumulator
of its own (21 bits per lane), which its first edge restarts. At the end of the
window the accumulator, with the offset and the limit M_MAX applied to min1
and min2, is copied into the update register for the update of the next
window. The accumulator is needed because the other slot's update still reads
the update register during the search. At rate 5/6 (D = 23), for example,
slot 1 reads the update register at counts 0 to 23 and writes it to the minima
store in counts 1 to 10, its prefetch lands in counts 2 to 11, and slot 0
searches with its old record at counts 4 to 26 and accumulates its new minima
at counts 6 to 28. S is held in the accumulator and then in the update
register. It is not written to the minima store, because the message sign
store already holds S XOR t_e for every edge.

The q buffer holds q and the hard decision read (9 bits per lane) for every
edge of the layer being searched, one half per slot. The search writes one
slot's half while the update reads the other's.

.. list-table::
   :header-rows: 1

   * - Store
     - Instance
     - Words x bits
     - Count
     - Total bits
     - Built as
     - Reason
   * - posteriors
     - ``g_group[g].u_group.g_post[s].u_post``
     - 64 x 256 (24 used)
     - 8
     - 131,072
     - 4 1P 64x64 each
     - one access per slot and cycle, 256 bits wide
   * - message signs
     - ``g_group[g].u_group.u_signs``
     - 256 x 32 (176 used)
     - 4
     - 32,768
     - 2P 256x32
     - one read and one write of one edge per cycle
   * - minima
     - ``g_group[g].u_group.u_minima``
     - 256 x 64 (240 used)
     - 4
     - 65,536
     - 2 2P 256x32 each
     - one read and one write of a record per window, ten words each
   * - q buffer
     - ``g_group[g].u_group.u_cnu.u_qbuf``
     - 64 x 288 (48 used)
     - 4
     - 73,728
     - 9 2P 64x32 each
     - one read and one write of 288 bits per cycle, whole words only, so the wrapper's full-word option admits the unmasked shape
   * - job store
     - ``u_job_held.u_ram``
     - 64 x 32
     - 1
     - 2,048
     - 2P 64x32
     - one job of four words in and one out at a time, whole words only, and one unmasked macro is smaller than 2,048 flops
   * - job input queue
     - ``u_job_in``
     - 2 x 129
     - 1
     - 258
     - flops
     - under 4,096 bits
   * - retirement queue
     - ``u_retire_queue``
     - 32 x 18
     - 1
     - 576
     - flops
     - under 4,096 bits
   * - output queue
     - ``u_out``
     - 3 x 131
     - 1
     - 393
     - flops
     - under 4,096 bits

The decoder thus uses 32 macros 1P 64x64, 37 macros 2P 64x32 and 12 macros
2P 256x32. The record registers of a group (prefetch 640, search 608,
accumulator 672 and update 640 bits) are pipeline registers, not arrays.

Cycle budget
~~~~~~~~~~~~

An iteration is 2 J windows, and a window lasts at most D + 8 cycles, D being
the largest layer degree of the codes in flight. A slot that decodes alone
spends 2 E + 16 J cycles per iteration on a code of E edges. Two slots share
the windows, so both advance by one iteration in at most 2 J (D + 8) cycles.
At rate 5/6 (layer degrees 22, 22, 23 and 21) an iteration takes at most
8 x 31 = 248 cycles, 16 iterations 3,968 cycles, and a failing codeword at the
limit 4,216 cycles with its final check pass. Loading lasts at most 228, 324
and 516 cycles at Z = 32, 64 and 128 (`Deinterleaver`, section Storage). The
wait for the first window of the right parity (at most 62 cycles) and
retirement add less than 100 cycles. Retirement issues the 21 beats of a rate
5/6 codeword at three beats in four cycles while the output is ready, and it
frees the slot with the CWE within 31 cycles of the codeword's finish.

.. list-table::
   :header-rows: 1

   * - Z
     - Codeword arrival at 20 Msym/s 16APSK
     - Slots in parallel
     - Time per slot available
     - Time per slot needed
   * - 32
     - 768 cycles
     - 8
     - 6,144 cycles
     - 4,544 cycles
   * - 64
     - 1,536 cycles
     - 4
     - 6,144 cycles
     - 4,640 cycles
   * - 128
     - 3,072 cycles
     - 2
     - 6,144 cycles
     - 4,832 cycles

Groups decode codewords independently of burst boundaries, so the budget
holds for one-codeword bursts as well.

The same budget covers the other codes. At the iteration limit L a slot needs
(L + 1) 2 J (D + 8) cycles to decode and check a codeword, and at most 616
more to load it at Z = 128, wait for its window and retire it. A codeword takes
24 Z / m symbols of four clocks each at 20 Msym/s, and 256 / Z of them decode
in parallel, so a slot has 24,576 / m cycles per codeword at any Z (12,288 for
QPSK, 8,192 for 8PSK and 6,144 for 16APSK). With one rate in flight, these
are the largest iteration limits that keep up at 20 Msym/s:

.. list-table::
   :header-rows: 1

   * - Rate
     - J, D
     - Cycles per iteration
     - QPSK
     - 8PSK
     - 16APSK
   * - 1/2
     - 12, 8
     - 384
     - 29
     - 18
     - 13
   * - 2/3
     - 8, 12
     - 320
     - 32
     - 22
     - 16
   * - 3/4
     - 6, 15
     - 276
     - 32
     - 26
     - 19
   * - 5/6
     - 4, 23
     - 248
     - 32
     - 29
     - 21

The decoder testbench checks every rate at its 16APSK and 8PSK limits, and
rate 1/2 at its QPSK limit, against the codeword arrival interval (``make
test``, cases ``ldpc_limit_*``).

With rates mixed, D is that of the highest rate in flight, which lowers the
limits of the lower rates. The budget also assumes one lifting size. With
lifting sizes mixed, a codeword waits until an allocation of its own size is
free, which the budget does not bound, and only 16APSK rate 5/6 at the limit
16 is run that way (cases ``throughput`` and ``throughput_long``). Traffic
outside these limits can fall behind, and the burst buffer of ``hhb_tim`` then
drops input samples, flagged OVF (`Interface`, section Errors). Below 20 Msym/s
the time available grows in proportion.

Completion bound
~~~~~~~~~~~~~~~~

A codeword that uses I iterations is finished, counted from the cycle after
its last beat was accepted, within (2 J (I + 1) + 2) x 31 cycles. It then waits
only for the codewords loaded before it to leave. The bound checker asserts
this bound and that codewords retire in load order, none lost and none
duplicated.

The bound is counted in windows, at most 2 J (I + 1) + 2 of them, each no
longer than the longest layer plus the pipeline. ``dv/formal/hhb_ldpc.sby``
proves it by k-induction on one sequencer and the window controller at a small
size: 4 layers of one edge each, 3 cycles of pipeline, two slots and limits of
1 or 2 iterations, with the lane array's parity and change flags left free.
The same proof shows that a slot without a codeword is never sequenced, that
the minima record read in a window is never the one written in it, and that
the registered flags ``ok``, ``slot_idle`` and ``slot_done`` always equal the
conditions on the slot's current state.

Resets
------

``rst_n`` and ``soft_rst`` have the same effect. Every slot becomes free, and
the job queues, the retirement queue, the beat and push registers and the
output queue are emptied. While either is asserted, and in the cycle after,
``s_cw_tready`` and ``s_job_ready`` are low. ``m_dec_tvalid`` and
``m_job_valid`` are low from the second cycle of a reset to the cycle after
it. They can still be high in the first cycle of a reset, but no transfer
takes place in that cycle, because ``hhb_out`` drops every beat and job it
takes during a reset (`Output`, section Resets). The bound checker asserts
these rules. The contents of the memories are not cleared, because a slot is
always loaded in full before it is read, the first iteration replaces the
check messages it reads by zero, and a job is read only after all its words
are written.

Most registers, the lane groups included, are reset from a flop of the two
reset inputs, so they leave reset one cycle after the inputs are released,
and ``s_cw_tready`` and ``s_job_ready`` stay low in that cycle. The readies
are gated by the reset inputs. The retirement state, the beat and push
registers and the output queue are reset from the first cycle of a reset, and
``m_dec_tvalid`` and ``m_job_valid`` are driven by them with no gate from the
reset inputs. A reset input arrives at 30 % of the clock period and the valid
outputs are due at 35 % (`Synthesis`, section Port budgets), which leaves no
time for a gate between the two pins, nor for the buffer tree of the
decoder's reset.

Datapath registers are not reset. The lane registers of the groups, the
rotators, the load register, the contents of the beat and push registers and
the burst results are written before they are read, the burst results by the
burst's SOB. The state machines, valid flags and queue pointers are reset.
