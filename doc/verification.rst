Verification
============

The design is verified against one reference model, written from this
specification in Python under ``dv/model/hhb_model``. Its bit-accurate part
(the ``fx_*`` modules) reproduces every unit boundary stream and job bit for
bit. Its floating-point part (the ``fl_*`` modules) is the reference for the
numerical targets. Every expected value in a test comes from the model, never
from the design.

Each bit-accurate unit model is a function ``run(jobs, stream_in)`` over a
whole sequence of bursts, returning the jobs and the stream that leave the
unit. A stream is a list of ``(kind, data)`` beats with the kind codes of
`Interface` (section Internal streams), and a job is a dictionary of the job
record fields, packed and unpacked by ``job.py`` from the positions in
``rtl/hhb_defs.vh``.

Model
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``codes.py``
     - base matrices read from ``rtl/gen/hhb_ldpc_codes.txt``, H, syndrome and a systematic encoder that solves the dual-diagonal parity
   * - ``tx.py``
     - information bits, encoding, row-column interleaving, labels of `Tracking and demapping`, unique word and pilot framing
   * - ``channel.py``
     - channelizer model, RRC bursts with clock, carrier and timing offsets and noise, 12-bit samples
   * - ``fx_ctl.py``
     - loop gain arithmetic, descriptor words and legality, the issue steps of `Control` (section Burst issue) cycle by cycle, and the input-stream strobes
   * - ``fx_rsmp.py`` to ``fx_trk.py``, ``fx_front.py``
     - front end, timing, acquisition and tracking
   * - ``fx_dil.py``
     - the index mapping of `Deinterleaver`
   * - ``fx_ldpc.py``
     - the layered offset min-sum arithmetic and stopping rule of `Decoder`, batched over codewords
   * - ``fx_out.py``
     - m_axis words and the status record
   * - ``fl_ldpc.py``
     - the same layered schedule in double precision, the reference of the FER target
   * - ``demap.py``
     - the demapper metrics of `Tracking and demapping`, for the channel LLRs of the decoder tests
   * - ``vectors.py``, ``top.py``
     - vector files of the decoder bench and of the top-level bench from a case description

``fx_ldpc.py`` checks every codeword that it reports as passing against H and
raises an error otherwise, so a passing word in any expected file satisfies
every parity check.

Top-level testbench
-------------------

``dv/tb/hhb_tb.sv`` instantiates ``hhb_top`` with parameter ``BUILD``, drives
an 80 MHz clock and holds ``rst_n`` low for 16 cycles. Its parts are listed
below.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``hhb_tb_apb``
     - APB4 master that runs ``apb.txt``
   * - ``hhb_tb_src``
     - drives ``s_axis_tdata``, ``s_axis_tvalid``, ``sync`` and the mid-traffic ``rst_n`` from ``samples.txt``, one line per cycle, the 12-bit components sign-extended
   * - ``hhb_tb_sink``
     - ``m_axis_tready`` from a seeded ``$urandom``, with optional periodic stalls and one long hold
   * - ``hhb_tb_mon``
     - compares every transfer of one stream, in order, with its expected file

One monitor watches each internal boundary of ``hhb_top`` by hierarchical
reference, and one watches ``m_axis``. The monitors ignore every cycle in which
``rst_n`` is low, because the outputs of a design held in reset can be random or
unknown. The monitors and the APB master sample
the design at the falling clock edge, half a cycle ahead of the edge that makes
the transfer, so no sample races with the design's own edge in either
simulator. The first mismatch of a stream prints
the stream, the beat index, and the expected and observed beat. A test fails on
any mismatch, on a missing or extra beat, on an APB response that differs from
its command, on a watchdog time-out, and on a failed assertion of a bound
checker. It ends with one line, ``PASS <test>`` or ``FAIL <test>``.

.. list-table::
   :header-rows: 1

   * - File
     - Signals compared
     - Data
   * - ``in.txt``
     - ``in_*``, every cycle with a sample or a strobe
     - {eob, sob, valid, sample or zero}
   * - ``rsmp.txt``, ``mf.txt``, ``sym.txt``, ``llr.txt``, ``cw.txt``, ``dec.txt``
     - the streams of `Interface`
     - tdata, with the kind
   * - ``uw.txt``
     - UW answer
     - {found, pos, frac}
   * - ``tim_res.txt``, ``trk_res.txt``
     - result ports of ``hhb_tim`` and ``hhb_trk`` (``tim_res_*``, ``trk_res_*``)
     - 17-bit record
   * - ``ctl_job.txt`` to ``dec_job.txt``
     - the seven job ports
     - 544-bit job
   * - ``out.txt``
     - ``m_axis``
     - {tuser, tlast, tdata}

Every line of a stream file is ``kind data flags`` in hexadecimal. Flag bit 0
marks a beat that the design may leave out and bit 1 a beat of a burst cut by a
reset (see `Resets in the testbench`_). The decoded stream and ``dec_job`` are
compared in the hub build only, because in the soft build ``dec_job`` is
``dil_job``.

How many pass-1 samples ``hhb_tim`` forwards before the SOR, and whether an EOP
follows them, depends on the cycle in which the answer of ``hhb_acq`` arrives.
The model therefore lists every pass-1 output of the burst, and ``mf.txt``
sets flag bit 0 on the beats the design may leave out: the pass-1
DATA beats, and an EOP that the model does not require. When the monitor sees a
beat of another kind than an optional expected beat, it skips the optional
beats up to the first one of that kind or the first required beat, so any prefix
of the pass-1 samples followed by an optional EOP is accepted. Every other beat
is compared exactly. The model requires the EOP when the search has no outcome
from all pass-1 samples, because the answer can then only follow the EOP.

The status words take ``TRUNC``, ``OVF``, the tracked frequency and the timing
rate offset from the result records of the model, as the output unit does.

Resets in the testbench
~~~~~~~~~~~~~~~~~~~~~~~

A line of ``samples.txt`` holds ``valid sync data control`` in hexadecimal, and
bit 0 of ``control`` holds ``rst_n`` low in that cycle. A case lists events at
sample indices: ``sync``, ``count`` (a ``COUNT_LO`` and ``COUNT_HI`` read),
``soft_reset`` and ``rst_n``. Four lines without a sample precede every event,
and lines without a sample also open and close each reset, so that the samples
next to an event do not depend on the exact cycle in which it acts. Samples
that fall inside a reset are still driven, so they must be dropped without
``OVF``. The APB master writes ``CTRL.SOFT_RESET`` with its setup phase in a
given line (op 6), which places ``soft_rst`` two cycles later for 64 cycles, and
it makes an access in the first cycle after each reset ends.

What leaves a unit before a reset depends on cycle timing that the model does
not reproduce. These bursts are therefore cut bursts:

- a burst that the reset ends at the input of ``hhb_ctl``,
- a burst whose job ``hhb_ctl`` offered within ``cut_horizon`` cycles (20,000
  unless the case gives it) before the cycle of the reset.

The model runs a cut burst through every unit as if it had not been cut. On
every stream behind ``hhb_ctl`` the monitor accepts any prefix of the beats of
a cut burst, including none, and compares every other beat exactly. On
``m_axis`` the prefix can be followed by a status record with ``ABORT``, whose
word 0 must carry the tag, ``ABORT`` and no other flag, a codeword count within
one of the codewords whose words were sent, and whose other words must be zero.
Every burst needs a tag of its own in such a case. The input stream and the
control unit's job port are compared exactly throughout, with the cut burst
ending without an EOB. The model resets its state at every reset, so the units
behind ``hhb_ctl`` start each epoch between resets from idle, and it clears
the queue and the counter as the specification states. Every case with a reset
ends with bursts after it, and the command file clears the event counters
after a soft reset, so the final counter reads cover the last epoch only.

A line of ``apb.txt`` holds five hexadecimal fields, ``op addr value mask
error``.

.. list-table::
   :header-rows: 1

   * - op
     - Action
   * - 0
     - write ``value`` to ``addr``, expect PSLVERR = ``error``
   * - 1
     - read ``addr``, expect ``(data & mask) = (value & mask)`` and PSLVERR = ``error``
   * - 2
     - wait ``addr`` cycles
   * - 3
     - read ``addr`` every 8 cycles until ``(data & mask) = (value & mask)``, at most 100,000 reads
   * - 4
     - wait until ``addr`` samples have been driven
   * - 5
     - start driving ``samples.txt``
   * - 6
     - place the setup cycle of the next access in the cycle of line ``addr`` of ``samples.txt``, an error if that line has passed
   * - 7
     - write ``value`` to ``addr`` with PSTRB = ``mask`` [3:0], expect PSLVERR = ``error``
   * - 8
     - expect ``irq`` = ``value`` [0]

The master takes PRDATA, PSLVERR and PREADY 1 ns into the access phase, ahead
of the edge that completes the transfer, because the PSLVERR of a push depends
on the queue level that this edge changes.

The command files read ``ID``, wait 200 cycles and expect ``STATUS.GAIN_BUSY``
low, read the five gain registers, push every descriptor of the case, start the
samples, and once the last burst has ended and ``STATUS.IDLE`` is set read the
event counters and expect ``EVENTS.OVF`` clear. A descriptor pushed at a given
sample reaches the model 24 samples later, which is the length of its ten
staging writes and the push. Cases place such pushes where a few samples more
or less change nothing.

Plusargs are ``vec`` (vector folder), ``test`` (name on the result line),
``timeout`` (cycles, default 2,000,000), ``drain`` (cycles after completion in
which an extra beat still fails the test, default 2,000), ``ready_pct``
(probability of ``m_axis_tready`` in percent, default 100), ``stall_every`` and
``stall_len`` (a stall of ``stall_len`` cycles every ``stall_every`` cycles),
``hold_at`` and ``hold_for`` (ready held low for ``hold_for`` cycles from
cycle ``hold_at``), ``seed``, ``random_init`` (1 fails the test unless
Verilator was started with ``+verilator+rand+reset+2``), ``dump`` (1 writes every observed transfer to
``<stream>.observed.txt`` in the vector folder), ``irq_low`` (1 by default, which fails the test if ``irq`` rises while no
interrupt is enabled), ``apb_gap`` (idle cycles between APB transfers, 0 by
default, so transfers are back to back) and ``apb_verbose`` (prints every APB
command).

After a run with ``+dump=1``, ``dv/tests/replay.py <folder>`` feeds the
observed input of ``hhb_dil``, ``hhb_ldpc`` and ``hhb_out`` to their models
and compares the answers with the observed outputs. A unit that disagrees with
the model on its own input is the first one at fault, whatever happened
upstream.

Decoder testbench
-----------------

``dv/tb/hhb_ldpc_tb.sv`` drives the ports of ``hhb_ldpc`` directly. Codewords
of channel LLRs come from ``cw.txt`` with random gaps (``valid_pct``), jobs from
``dil_job.txt``, and both outputs see random backpressure (``ready_pct``).
``dec.txt`` and ``dec_job.txt`` hold the expected output of ``fx_ldpc``. The
bench also compares the decoded bits with the transmitted information bits of
``info.txt`` and prints one line
``FER frames F errors E syndrome_fails S undetected U iterations I cycles C``.

The channel LLRs are QPSK over AWGN, quantized to 1.0 at 2^12 and passed
through the demapper arithmetic with ``SNR`` = round(256 Es/N0). Codeword bits
2k and 2k + 1 form symbol k, because the decoder bench has no interleaver.

Runner
------

``make test`` runs ``dv/tests/run.py``. For every case in
``dv/tests/cases/*.json`` with ``"suite"`` absent or ``"test"``, and for every
build and simulator it lists, the runner writes the vectors into the build
folder, compiles each bench once per simulator and build, runs it and prints a
``PASS`` or ``FAIL`` line per test and ``N passed, N failed`` at the end. A
missing tool, file, build or vector is a failure. ``--case`` (a name pattern),
``--sim`` and ``--build`` select a subset.

A case that fails because of a reported design fault carries ``"known_issue"``
with a one-line reason. It is still run. When it fails the runner prints
``KNOWN <test>: <reason>`` and counts it neither as passed nor as failed, and
when it passes it prints ``PASS`` and counts it as passed. Model and testbench
faults are fixed instead.

Icarus starts every register at X, so each Icarus run also checks that
``rst_n`` alone brings the design out of an unknown state. Verilator starts
them at zero unless ``+verilator+rand+reset+2`` makes them random, which the
case ``random_init`` asks for in its ``sim_args`` and checks with the plusarg
``random_init``.

Icarus is run with ``-g2012``. Verilator is run with ``--binary --timing
--assert`` and compiles every ``dv/checkers/*.sv``. Icarus cannot parse the
concurrent assertions or the ``bind`` statements of the checkers, so they are
left out of its builds.

Case files
----------

A case names its bench (``top`` by default, or ``ldpc``), its builds (default
hub and soft), its simulators, its seed and plusargs, optional register values
and its bursts. A top-level burst gives the descriptor fields by their job
names, the symbol rate, the start sample (or none, to start where the previous
burst ends), the lead in symbols ahead of the unique word, the channel
parameters of ``channel.Burst`` and an optional ``push_at`` sample. ``LEN``
covers the lead, the burst and 8 symbols of tail unless the case gives it.
Later tests add case files only.

Icarus runs the full design at a few hundred cycles per second, so only
``short_qpsk`` (one short burst through the whole chain, about 6,300 cycles and
half a minute per build) and the decoder bench run in both simulators.
``main_qpsk`` and the other top-level cases list Verilator alone. ``main_qpsk`` makes every APB transfer back to back,
and the other top-level cases leave one idle cycle between transfers
(``apb_gap`` 1), so a fault in back-to-back transfers fails the main path only.

.. list-table::
   :header-rows: 1

   * - Case
     - Builds
     - Covers
   * - ``short_qpsk``
     - hub, soft
     - one burst at 20 Msym/s (decimation 2), QPSK rate 1/2, Z = 64, depth 2, 32-symbol UW, pilots 2 every 64, 16 dB Es/N0, in Icarus and Verilator
   * - ``main_qpsk``
     - hub, soft
     - one burst at 2.5 Msym/s, QPSK rate 1/2, Z = 128, depth 4, 64-symbol UW, pilots 4 every 256, 14 dB Es/N0
   * - ``soft_qpsk``
     - soft
     - the same path with other offsets, packed LLRs on m_axis
   * - ``back_to_back``
     - hub, soft
     - three bursts without gaps at 2.5, 10 and 2.5 Msym/s, Z = 128, 32 and 64, depths 4, 2 and 8
   * - ``late_descriptor``
     - hub, soft
     - a descriptor pushed after its start time during an active burst, then a burst pushed in time behind it
   * - ``backpressure``
     - hub, soft
     - two bursts with 30 % ready and 1,500-cycle stalls on m_axis
   * - ``no_uw``
     - hub, soft
     - a burst of noise only, reported NO_UW, then a normal burst
   * - ``modcods``
     - hub, soft
     - 16APSK rate 5/6 at 20 Msym/s (decimation 2), 8PSK rate 3/4 at 10 Msym/s, QPSK rate 2/3 at 0.3125 Msym/s (decimation 128, rf = 2)
   * - ``cut_burst``
     - hub, soft
     - a burst of 150 samples at 20 Msym/s, which ends before the search has an outcome, then a normal burst
   * - ``ctl_registers``
     - hub, soft
     - unmapped addresses, PSTRB on read-write registers and on ``EVENTS``, writes to read-only registers, the gain calculator after loop writes (restarted while it runs, quotients by zero, done within 165 cycles, not started by a write without strobes), every illegal descriptor field, 16 pushes with the level read after each and a refused 17th, events, masks and ``irq``, counters cleared by a write, 16 late bursts and one normal burst
   * - ``ctl_sync_late``
     - hub, soft
     - a descriptor behind a later one (late after it), ``sync`` moving the counter past two queued descriptors (both late, in order) while the next one waits for its start on the new count, two descriptors with one start time, ``COUNT_LO`` and ``COUNT_HI`` before and after the sync
   * - ``ctl_resets``
     - hub, soft
     - ``rst_n`` with a descriptor queued, a soft reset with a descriptor queued, a soft reset in the middle of a three-codeword burst with 70 % ready, ``rst_n`` in the middle of another, an access in the first cycle after each, samples dropped without ``OVF``, register values and gains after each reset with a gain calculation running when it starts, a push refused during the soft reset
   * - ``backpressure_hold``
     - hub, soft
     - ``m_axis`` held low for 9,000 cycles, longer than a burst's output, while the output of one burst waits and two more bursts arrive, then 40 % ready, four bursts with QPSK and 8PSK
   * - ``random_init``
     - hub
     - ``short_qpsk`` with every flop random before ``rst_n`` (``+verilator+rand+reset+2``, seed 11, given in the case's ``sim_args``)
   * - ``random_init_seed7``
     - hub
     - the same with seed 7
   * - ``ldpc_short``
     - hub
     - decoder bench, every rate and Z, iteration exhaustion, limits 4 and 40, offsets 0 to 2, an empty burst, gaps and backpressure

Code checks
-----------

``dv/tests/check_codes.py`` uses galois to confirm over GF(2) that H has rank J
Z at every rate and Z, and that 20 random words from the model's encoder
satisfy H and carry their information bits unchanged. The runner runs it as the
test ``check_codes``.

FER target
----------

``make fer`` runs ``dv/tests/fer.py``. At Es/N0 of 1.25, 1.5, 1.75, 2.0 and
2.25 dB it sends 2,000 single-codeword bursts of QPSK rate 1/2 at Z = 128,
iteration limit 16 and offset 1 through the decoder bench in Verilator, and
decodes the same channel realizations with ``fl_ldpc`` on the unquantized
max-log LLRs with an offset of 0.5, which is one LLR LSB in natural units. The
required Es/N0 at FER 1e-2 is interpolated on log10 FER for both, and the run
passes when the bench is bit exact at every point and its required Es/N0 is at
most 0.3 dB above that of the floating-point decoder.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Point
     - Case
   * - burst started on the sample counter, ended by its length
     - ``main_qpsk``
   * - burst cut by the next start, EOB and SOB in one cycle
     - ``back_to_back``
   * - late pop while a burst is active, status in push order
     - ``late_descriptor``
   * - m_axis stalled for longer than a burst's output
     - ``backpressure``
   * - codeword at the iteration limit with a failing syndrome
     - ``ldpc_short``
   * - iteration limit above 32 taken as 32
     - ``ldpc_short``
   * - codewords of every Z in one stream, both slots busy
     - ``ldpc_short``
   * - empty burst through the decoder
     - ``ldpc_short``
   * - no unique word in the search window, no hang
     - ``no_uw``
   * - pass 1 ended by EOP, not-found answer at the end of pass 1
     - ``cut_burst``
   * - pass 1 cut short by the answer, SOR before the last pass-1 sample
     - every top-level case
   * - decimation 2 and 128, Farrow ratio 2.0
     - ``modcods``
   * - queue full, a push refused for room, an illegal push
     - ``ctl_registers``
   * - late pop after a sync past queued descriptors
     - ``ctl_sync_late``
   * - soft reset and ``rst_n`` with a burst active, ABORT record
     - ``ctl_resets``

Mutants
-------

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs. Each is a one-line
fault in the RTL, given as the old and the new text of one line with the test
that must catch it. ``dv/mutants/draw.py`` drew the lines once with ``shuf``
from a fixed random source, 15 in control logic and 15 in datapath logic,
spread across the units, and took each fault from a fixed ordered list of
operators. The table was committed before any run. A row leaves the table only
when its mutant does not build or its line is gone, and later draws only add
rows (``draw.py --add N``). ``make mutants`` applies each selected row to a
copy of the tree and runs its test there. A row counts as killed only when the
test fails on its own checks or its cycle watchdog. A build error or a
wall-clock time-out is not a kill.

Runs
----

The FER measurement was run with the figures below (2,000 bursts per point,
Verilator). The decoder bench was bit exact at every point.

.. list-table::
   :header-rows: 1

   * - Es/N0 (dB)
     - FER, RTL
     - FER, floating point
   * - 1.25
     - 0.5055
     - 0.4635
   * - 1.50
     - 0.1025
     - 0.0760
   * - 1.75
     - 0.0080
     - 0.0070
   * - 2.00
     - 0.0005
     - 0
   * - 2.25
     - 0
     - 0

The required Es/N0 at FER 1e-2 is 1.73 dB for the RTL and 1.71 dB for the
floating-point decoder, a gap of 0.02 dB against the 0.3 dB allowed.

``check_codes`` passes. Every top-level case passes in Verilator in each of
its builds, ``short_qpsk`` passes in Icarus in both builds, and ``ldpc_short``
passes in both simulators. Every internal stream, job port and result port
matched the model bit for bit, and every case read ``CNT_OVF`` as zero.

The main path ``main_qpsk`` in the hub build also passed once in Icarus, outside
the suite, with ``run.py --case main_qpsk --sim icarus --build hub --all-sims``.
It takes about 15 minutes there, which is why the suite runs it in Verilator
only.
