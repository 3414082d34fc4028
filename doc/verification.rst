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
     - the same layered schedule in double precision, the reference decoder of the FER target
   * - ``fl_front.py``, ``fl_tim.py``, ``fl_trk.py``
     - the front end, timing loop, estimates, tracking and demapper in double precision, the reference chain of the FER target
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
     - ``m_axis_tready`` from a seeded ``$urandom``, with optional periodic stalls, one long hold and holds ended by a soft reset
   * - ``hhb_tb_mon``
     - compares every transfer of one stream, in order, with its expected file
   * - ``hhb_tb_reset``
     - checks the reset rules of the unit chapters at the ports of every unit and at the top-level ports, with the soft reset rebuilt from the APB write of ``CTRL.SOFT_RESET`` (see `Reset rules`_)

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

Every job and result port holds its valid and data until the transfer, except
the job port of ``hhb_ctl``, whose offer is decided by the readies of the cycle
before (`Control`, section Burst issue). The bound checker of each unit asserts
this at every such port of the unit, on the sending and on the receiving side,
outside the resets of the unit.

The APB master holds the access phase for as long as PREADY is low and takes
PRDATA and PSLVERR in the cycle that completes the transfer. It counts the wait
cycles of every access and fails the test when a read or a write to a register
other than a staging word or ``PUSH`` waits, or when a write waits more than
ten cycles. A write to ``DESCk`` after an accepted push must complete in the
cycle in which the copy stores word k (k + 1 cycles after the push's access
cycle) or in the cycle after it, and a write to ``PUSH`` likewise for word 9.
The specification does not say which of the two cycles, so both are accepted,
and an access that finds the copy already past its word must not wait at all.
Accesses made while ``rst_n`` is low are left out of the count, and ``rst_n``
forgets the last push. A soft reset written after the push abandons the copy at
the end of its first cycle, so an access in that cycle may wait one cycle more
and a later one must not wait. The log gives the number of writes, those that waited
and the longest wait on a ``figure:`` line.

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
     - job record of the link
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
it makes an access in the first cycle after each reset ends. After the reset at
the start of the run, the master takes its first command at the falling edge
after ``rst_n`` rises, so that access has its setup phase in the first cycle
out of reset.

A burst with ``push_in`` set to the name of a ``soft_reset`` or ``rst_n`` event
is pushed in the first cycle after that reset. After a soft reset the staging
words are written during the reset and the ``PUSH`` comes first. After
``rst_n`` the staging words are cleared, so the ten staging writes come first
and the ``PUSH`` follows them, and ``DESC0`` and ``DESC5`` then read back the
staged words. ``push_after_reset`` makes the pushes that wait for no event the
first commands after the reset at the start of the run, ahead of the start of
the samples and of every register access. Both take the reset register values,
so the jobs carry the reset gains whether or not the first gain calculation
has ended.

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

An ``rst_n`` event with ``cycles`` holds ``rst_n`` low for that many lines
without a sample inside them, which gives pulses down to one cycle. A
``soft_reset`` event with ``again`` writes ``CTRL.SOFT_RESET`` a second time
that many lines after the first (at most 63), which starts the 64 cycles
again. When ``again`` is a list, the master writes once more at each line of
the list, counted from the first write, and each write must fall within 63
lines of the one before. Samples are then driven for 56 lines after the last
write, so that they are dropped throughout the longer reset.

A ``soft_reset`` event with ``rst_n_at`` k holds ``rst_n`` low for
``rst_n_cycles`` lines (one by default) from k lines after the setup line of
the ``CTRL`` write. With k = 2 both resets start in the same cycle, and k = 66
places ``rst_n`` in the first cycle after the soft reset. k runs from 2 to 70.
An ``rst_n`` pulse with ``soft_after`` is followed by a write of
``CTRL.SOFT_RESET`` with its setup in the first cycle after the pulse. Neither
pair has a sample in it, and the command file then reads the registers as after
any ``rst_n``, from the first cycle after the later of the two resets. A
``soft_reset`` or ``rst_n`` event with ``sync_at`` k pulses ``sync`` k lines
after the event's line, inside its reset. The counter runs during the soft
reset, so the sample after the pulse takes ``SYNC_VALUE``, while ``rst_n``
clears the pulse with the counter. The START of every later burst and every
``count`` read follow the model's counter.

A ``soft_reset`` event with ``after_status`` n and ``span`` s is followed
by s lines without a sample, and the master writes ``CTRL.SOFT_RESET`` so that
its access cycle falls n cycles after the first cycle in which status word 0 of
the next record is offered on ``m_axis`` (op 9), somewhere in those lines.
Because no sample falls inside the span and the queue is empty, the model does
not depend on the exact cycle. An event with ``horizon`` takes that value in
place of ``cut_horizon`` for its own reset, so a burst between two resets is
compared in full. A burst
pushed by ``push_in`` after ``rst_n`` that starts more than 1,000 samples after
the reset is still queued when the command file reads ``STATUS``, and the read
expects a level of 1. The model refuses a start between 200 and 1,000 samples
after the reset, because the read could then fall on either side of it.

Reset rules
~~~~~~~~~~~

``hhb_tb_reset`` checks the rules below at the falling clock edge when the
plusarg ``reset_rules`` is 1 or more. The soft reset is taken to be active for
64 cycles from the cycle after the access cycle of a write of 1 to
``CTRL.SOFT_RESET``, and for 64 cycles from the last such write while it is
active, as `Control` (section Soft reset) states. "Reset" below means
``rst_n`` low or the soft reset active. No rule applies before the first clock
edge of the run, because Icarus starts every register at X.

.. list-table::
   :header-rows: 1

   * - Ports
     - Low in
     - Rule from
   * - samples, strobes and job valid of ``hhb_ctl``
     - the soft reset, and ``rst_n`` low from its second cycle
     - `Control`, section Soft reset
   * - ``m_smp_tvalid`` and ``m_job_valid`` of ``hhb_rsmp``
     - the second cycle of a reset to the first cycle after it
     - `Front end`, section Resets
   * - ``s_job_ready`` of ``hhb_rsmp``
     - the second cycle of a reset to the first cycle after it
     - `Front end`, section Resets
   * - ``s_job_ready``, ``s_uw_ready`` of ``hhb_tim``
     - reset
     - `Timing recovery`, section Resets
   * - ``m_mf_tvalid``, ``m_res_valid`` of ``hhb_tim``
     - the second cycle of a reset to its last cycle
     - `Timing recovery`, section Resets
   * - ``s_mf_tready``, ``s_job_ready`` of ``hhb_acq``
     - reset
     - `Acquisition`, section Resets
   * - ``m_job_valid``, ``m_uw_valid``, ``m_sym_tvalid`` of ``hhb_acq``
     - the second cycle of a reset to its last cycle
     - `Acquisition`, section Resets
   * - ``s_sym_tready``, ``s_job_ready`` of ``hhb_trk``
     - reset
     - `Tracking and demapping`, section Resets
   * - ``m_llr_tvalid``, ``m_job_valid``, ``m_res_valid`` of ``hhb_trk``
     - the second cycle of a reset to its last cycle
     - `Tracking and demapping`, section Resets
   * - ``s_llr_tready``, ``s_job_ready`` of ``hhb_dil``
     - reset and the cycle after it
     - `Deinterleaver`, section Resets
   * - ``m_cw_tvalid``, ``m_job_valid`` of ``hhb_dil``
     - the second cycle of a reset to the first cycle after it
     - `Deinterleaver`, section Resets
   * - ``s_cw_tready``, ``s_job_ready`` of ``hhb_ldpc`` (hub)
     - reset
     - `Decoder`, section Resets
   * - ``m_dec_tvalid``, ``m_job_valid`` of ``hhb_ldpc`` (hub)
     - the second cycle of a reset to its last cycle
     - `Decoder`, section Resets
   * - PREADY
     - ``rst_n`` low
     - `Interface`, section Resets
   * - ``m_axis_tvalid``
     - ``rst_n`` low from its second cycle and the cycle after it, and with ``reset_rules`` at 2 also the first cycle
     - `Interface`, section Resets
   * - ``irq``
     - ``rst_n`` low from its second cycle and the cycle after it
     - `Control`, section Events, interrupt and counters

With ``reset_rules`` at 3, every unit in the table is held to the rule of
``hhb_dil`` as well, its listed ports being low in the cycle after each reset
too. That level is for units moved to the reset split of `Deinterleaver`
(section Resets) ahead of their own chapters, and no case sets it.

On ``m_axis`` it also checks that an offered beat stays with its data until it
is accepted, whatever the soft reset does, that each soft reset closes at most
one burst with ``ABORT`` and none comes without a soft reset since the last
``rst_n``, and that a burst with data words but no status word on ``m_axis``
when the soft reset starts is closed by an ``ABORT`` record of its tag, behind
at most the two words of the output register and the skid entry
(`Output`, section Resets). A status record of that burst without ``ABORT``
is accepted within those two words, because it may already have begun.

At level 1 the first cycle of ``rst_n`` is left out of the ``m_axis_tvalid``
rule, as in the check of ``hhb_tb``. Level 2 checks that cycle too
(``reset_axis_first_cycle``), and found ``m_axis_tvalid`` high in it until the
output unit gated it with ``rst_n``. The cases ``reset_ports_rst_n_20``,
``reset_close_pairs_20``, ``reset_soft_long_20``, ``reset_sync_20``,
``reset_irq_20`` and ``reset_back_to_back_edges_20`` run at level 2 as well.

With the plusarg ``trace`` at 1, ``hhb_tb`` prints every marker on the matched,
symbol, LLR, codeword and decoded streams and the first word and the TLAST of
each burst on ``m_axis``, with the cycle and the input sample count. The reset
cases take their reset points from such runs.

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
   * - 9
     - place the access cycle of the next access ``addr`` cycles after the first cycle in which status word 0 of the next record not yet used by op 9 is offered on ``m_axis``, an error if that cycle has passed or no record comes within 100,000 cycles

The master takes PRDATA, PSLVERR and PREADY 1 ns into the access phase, ahead
of the edge that completes the transfer, because the PSLVERR of a push depends
on the queue level that this edge changes.

The command files read ``ID``, wait 420 cycles and expect ``STATUS.GAIN_BUSY``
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
``stall_min`` (each stall then lasts a random number of cycles from
``stall_min`` to ``stall_len``), ``stall_end`` (no stall starts from this
cycle on, 0 for none),
``hold_at`` and ``hold_for`` (ready held low for ``hold_for`` cycles from
cycle ``hold_at``), ``soft_release`` and ``soft_holds`` (ready held low from
the start and again after the last word of each record, for ``soft_holds``
holds, each ended at the clock edge ``soft_release`` cycles after the end of
the access cycle of a write of ``CTRL.SOFT_RESET``), ``seed``, ``random_init`` (1 fails the test unless
Verilator was started with ``+verilator+rand+reset+2``), ``dump`` (1 writes every observed transfer to
``<stream>.observed.txt`` in the vector folder), ``irq_low`` (1 by default, which fails the test if ``irq`` rises while no
interrupt is enabled), ``apb_gap`` (idle cycles between APB transfers, 0 by
default, so transfers are back to back), ``apb_verbose`` (prints every APB
command), ``reset_rules`` (0 by default, see `Reset rules`_) and ``trace`` (1
prints the stream markers).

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

Deinterleaver testbench
-----------------------

``dv/tb/hhb_dil_tb.sv`` drives the ports of ``hhb_dil`` directly. LLR beats
come from ``dil_in.txt``, one line of idle cycles, kind and data per beat, and
jobs from ``dil_job_in.txt``, offered as early as the unit takes them. The
bench compares ``m_cw`` with ``cw.txt`` and ``m_job`` with ``dil_job.txt``.
``m_cw_tready`` and ``m_job_ready`` are random (``ready_pct``) and low
throughout periodic stalls (``stall_every``, ``stall_len``). After the last
expected beat the bench waits ``drain`` cycles, and an extra beat or a ``busy``
still set fails the test.

``dv/tests/unit_dil.py``, run by ``make test``, writes the vectors of the
cases of suite ``dil``. Every codeword is random 6-bit LLRs sent through the
interleaver of ``tx.py``, so the expected stream holds the codeword itself.
The script fails a case when ``fx_dil`` or the index mapping of
`Deinterleaver` disagrees with this reference. The marker beats carry random
bits above the tag.

.. list-table::
   :header-rows: 1

   * - Case
     - Simulators
     - Covers
   * - ``dil_sweep``
     - Verilator
     - every m, d and Z, each burst ending in a partial codeword, an empty burst and a burst of a partial codeword only, input gaps on 10 % of the beats, 80 % ready and 4,000-cycle stalls of both outputs every 20,000 cycles
   * - ``dil_stall``
     - Icarus, Verilator
     - seven bursts at Z = 32 with no idle cycle between the last symbol, the EOB and the next SOB, 3,000-cycle stalls of both outputs every 5,000 cycles, which fill the event queue
   * - ``dil_params``
     - Verilator
     - back-to-back bursts of different Z, C and Rs (C = 32 and Rs = 24, then C = 9 and Rs = 85) at 25 % ready, so one burst's codeword drains while the next burst fills

Runner
------

``make test`` runs ``dv/tests/run.py``. For every case in
``dv/tests/cases/*.json`` with ``"suite"`` absent or ``"test"``, and for every
build and simulator it lists, the runner writes the vectors into the build
folder, compiles each bench once per simulator and build, runs it and prints a
``PASS`` or ``FAIL`` line per test and ``N passed, N failed`` at the end. A
missing tool, file, build or vector is a failure. ``--case`` (a name pattern),
``--sim`` and ``--build`` select a subset. ``--jobs N`` runs up to N
simulations at once, by default as many as ``nproc`` reports. Vectors are
still written one case at a time, because the model builds its tables once per
process.

A case marked ``"tier": "regress"`` runs only in ``make regress``, and a case
with ``"ci_sims"`` runs in ``make test`` in those simulators alone. The runner
and the unit scripts ``unit_front.py`` and ``unit_dil.py`` take ``--all`` to
run every case in every simulator that its ``"sims"`` lists, as ``make
regress`` does. A case without either field runs in both targets, so a new case
joins CI unless it is marked.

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
covers the lead, the burst and 8 symbols of tail unless the case gives it. A
burst without ``uw_thr`` gets 0 in ``DESC4`` [31:16] and so takes
``UW_THRESHOLD``.
A burst with ``guard`` g and no ``LEN`` gets a lead of g / 2 symbols and a
``LEN`` that ends g / 2 symbol periods after its last symbol, so two such bursts
without start samples leave g symbol periods between them. ``step_symbol``,
``phase_step`` (radians) and ``freq_step`` (cycles per symbol) add a carrier
step from that symbol time on. ``air_uw`` (hexadecimal) sends another unique
word than the descriptor holds, and ``same_as`` (a tag) sends the symbols of
an earlier burst of the same format again. ``wrong_bits`` (a fraction) sends
that share of the coded bits of every codeword inverted, at positions drawn
from the case seed, so that its codewords fail and run to the iteration limit
without noise. The noise of a burst covers its
whole pulse span unless ``noise_window`` is ``len`` (for the case or the
burst), which limits it to the burst's ``LEN`` samples. A slow burst's noise per input sample is far
above that of a fast one, so without the window it would bury the first
symbols of a fast burst that follows at a short guard. Later tests add case
files only.

A burst with ``push_with`` (a tag) is staged 100 samples before the start of
that burst, and its ``PUSH`` is accessed ``push_offset`` lines after the line of
that start (negative for before).

``apb_shape`` rearranges the staging writes of the command file so that they
meet the store of the last push. With ``sparse`` a write that leaves its
staging word unchanged is dropped, so two pushes of one descriptor follow each
other at once and a descriptor that differs in its start and tag is staged by
two writes. ``descending`` writes each run of staging words from the highest
down, so ``DESC9`` follows the push, and ``read_after_push`` reads ``ID`` after
every accepted push while the copy runs. The staged values at every push are
unchanged, and the option is refused in a case with events. ``expect_late``
lists the bursts, by push order, that the late-detection rule of `Control`
(section Descriptor queue) makes late. It is checked against the model's jobs
and needs a ``checks`` section, because the result is written with the other
checks.

``gain_steps`` lists loop-register writes and gain reads at given samples. A
step with ``write`` accesses its register in the line of its sample, so the
calculation starts in the next line, and a step with ``read`` reads
``STATUS.GAIN_BUSY`` and the five gain registers from that line on. The model
follows the calculations of `Control` (section Loop gain calculator). A
calculation shows its gains 380 cycles after its start unless a later write
abandons it first, and each job takes the gains shown in its offer cycle. The
specification bounds the calculation time only from above, so the model
refuses a case in which a job, a read or a write falls within 10 cycles of the
end of a calculation that completes.

``apb_before``, ``apb_timed`` and ``apb_after`` list APB steps that the case
adds: after the first gain reads and before the pushes, at given samples, and
after the closing counter reads. Each step is an operation with its arguments
(``write``, ``strobe``, ``read``, ``nonzero``, ``poll``, ``idle``, ``irq``,
``pprot``, ``at_sample``, ``at_status``, ``gains``, ``unmapped``, ``tally``
and ``tally_check``, described with ``case_steps()`` of
``dv/model/hhb_model/top.py``). Four steps take their expected values from the
model: ``count_at`` reads the running sample counter with its setup in the line
of a sample, ``count_end`` reads it after the last sample, ``events`` reads
``EVENTS`` as the model's status records set it, and ``counters`` reads the
counters of those records. ``irq_each`` enables each event alone and then clears
each set event alone, with ``irq`` read one cycle after every write. A case whose
steps clear the counters while bursts are sent sets ``counters_cleared``, which
leaves out the model's closing counter reads. The plusarg ``apb_strict`` fails
a write whose PRDATA is not zero.

``ovf_window`` lists the tags of bursts whose input may be dropped while
``m_axis`` is held (`Output`, section Holding m_axis). Their lines on
``m_axis`` are flagged, and the monitor takes each such burst's words up to its
last status word. A record without ``OVF`` or ``LATE`` must then match the
model word for word, a ``LATE`` record must come without data words, and a
record with ``OVF`` may carry any values but must not carry ``LATE`` or
``ABORT``, and its data words must be those of the codewords it counts as
sent. The plusarg ``ovf_min`` sets the
number of records with ``OVF`` that must be seen. Every word must carry the
burst's tag, so the statuses stay in start order. The command file reads
``CNT_BURSTS`` and expects ``EVENTS.OVF`` set, unless ``ovf_event`` is false
for a case in which the specification leaves open whether a sample is dropped.
It does not read the other counters, whose values depend on which bursts lost
samples. The plusarg
``out_only`` leaves every monitor but that of ``m_axis`` out, because the
internal streams of such a case do not follow the model. The bound checkers
stay in.

Checks
~~~~~~

A top-level case can carry a ``checks`` section, and a burst a ``checks``
section of its own that overrides the case's entries for that burst (``null``
removes one). The runner evaluates them when it writes the vectors, on the
model's expected streams and jobs, the transmitted information bits and the
channel parameters. Each failed check adds a line ``ERROR check:
<burst>: <reason>`` to the test log and fails the test, whatever the
simulation gave. The measured values are listed in ``checks.txt`` in the vector
folder. A burst whose entries are all ``null`` is not evaluated and gets the
note ``no checks``, because a burst that a reset stops before its first sample
has no job in the model.

.. list-table::
   :header-rows: 1

   * - Key
     - Value
     - Fails when
   * - ``found``
     - true
     - a burst is LATE or NO_UW
   * - ``decode``
     - ``pass``
     - the burst's decoded stream holds other than ``NCW`` codewords, or a codeword fails its syndrome, uses the iteration limit, or differs from the transmitted information bits
   * - ``decode``
     - ``exhaust``
     - other than ``NCW`` codewords, or a codeword stops before the iteration limit
   * - ``no_ovf``
     - true
     - the expected job or timing record carries OVF. The command file also reads ``EVENTS`` at the end and expects ``OVF`` clear, besides the ``CNT_OVF`` read of every case
   * - ``trunc``
     - true or false
     - TRUNC of the tracking record differs. A truncated burst must also have ``NCW`` x S LLR beats ending with a zero beat
   * - ``estimates``
     - list of ``freq``, ``phase``, ``amplitude``, ``snr``, ``timing``, ``timing_absolute``, ``tracked``
     - an estimate is outside its tolerance below
   * - ``evm_db``
     - limit in dB
     - the recovered-symbol EVM of the symbol stream, after a least-squares fit of gain, phase and frequency against the transmitted symbols that follow the unique word, is above the limit
   * - ``no_uw``
     - true
     - the burst is not reported ``NO_UW``, the search answers found or leaves a search field non-zero, or a beat of the burst reaches the symbol, LLR or decoded stream
   * - ``status``
     - true
     - word 0 of the burst's status record on ``m_axis`` carries ``LATE`` or ``ABORT``, ``NO_UW`` other than the ``no_uw`` check asks, ``TRUNC`` other than the ``trunc`` check asks, or ``OVF`` under ``no_ovf``, or the codewords sent and the data words ahead of the status differ from ``NCW`` codewords (none for an empty burst)
   * - ``bnts``
     - true
     - the noise bandwidth of the timing loop, fitted per rate plan to the mean data-aided timing error of the bursts with a clock step, is more than 10 % from ``TIM_LOOP``

The decoder checks apply to the hub build. In the soft build they are listed as
not evaluated.

Estimates are compared with the channel truth of each burst below, where L is
the unique-word length, rho = 1 / (1 / (Es/N0) + 10^-3.5) the Es/N0 with the
-35 dB EVM target as a distortion floor (10^3.5 without noise), f the carrier
offset and g(f) the on-time gain of the matched filter for a pulse offset by f
(0.986 at 5 % of the symbol rate). The matched stream carries the input with 16
times its LSB weight (Q1.11 in, Q1.15 out, unity gain through the front end and
the matched filter). Each tolerance is four standard deviations of the
estimator at its Cramer-Rao bound, sigma_f = sqrt(3 / (2 pi^2 rho L (L^2 - 1)))
for the frequency, plus a floor for effects that noise does not set.

.. list-table::
   :header-rows: 1

   * - Estimate
     - Truth
     - Tolerance
   * - ``FREQ_COARSE``
     - f
     - 4 sigma_f + 2^-12 cycles per symbol
   * - ``PHASE``
     - carrier phase at symbol L, the first symbol after the unique word
     - 4 sqrt(1 / (2 L rho) + (pi (L + 1) sigma_f)^2) + 0.05 rad
   * - ``AMP``
     - 16 x amplitude x g(f)
     - 4 sqrt(1 / (2 L rho)) + 3 %
   * - ``SNR``
     - rho g(f)^2, at most 65535 x 2^-8
     - 4 x 4.34 / sqrt(L - 1) + 0.5 dB
   * - ``UW_POS``, ``UW_FRAC``
     - lead and timing in symbols, less the median over the case's bursts of the same rate plan, whose front-end delay the specification does not give
     - 4 (sqrt(1 / (6.7 L rho)) + 0.01) symbols, 0.01 being the rms target of the search
   * - tracked frequency
     - f, plus the frequency step
     - 4 sigma_f over 1 / (2 BnTs) symbols of the PLL, plus 2^-12 cycles per symbol
   * - ``UW_POS``, ``UW_FRAC`` (``timing_absolute``)
     - lead and timing in symbols plus the delay of the front end
     - the tolerance of ``UW_POS`` and ``UW_FRAC`` above

The delay of the front end follows from the centre taps of its filters in
`Front end` (section Arithmetic), because the Farrow interpolator and the
matched filter add none. It is 4R - 1 input samples for the CIC and the droop
FIR at R >= 2, none at R = 1, and 8R input samples for the first halfband and
16R for the second.

A burst of a ``bnts`` case carries ``rate_step_symbol`` and ``rate_step_ppm``,
and its clock offset changes to ``rate_step_ppm`` from that symbol on. The fit
is the one of `Timing targets`_, with the loop delay of 14 symbols of `Timing
recovery` (section PI loop filter and NCO step), on the symbol stream from the
step on. A burst that repeats another (``same_as``) with the opposite step
enters the fit as half the difference of the two timing errors. The two bursts
carry the same symbols and are identical up to the step, so the difference
removes most of the pattern jitter and leaves the response to the step.

A timing check needs two bursts of one rate plan in the case. Cases that check
``SNR`` run at 18 dB or below, where noise rather than the residual timing
error of the replay sets the estimate.

A decoder-bench case can carry ``per_frame`` with ``max_cycles`` and
``iterations``. The runner divides the cycles, iterations and codewords of the
bench's ``FER`` line and fails the test when a codeword takes more cycles on
average, or a different number of iterations. The average includes the fill
and drain of the decoder, so it is never below the sustained figure. It is
printed below the ``PASS`` line.

Icarus runs the full design at a few hundred cycles per second, so only
``short_qpsk`` (one short burst through the whole chain, about 6,300 cycles and
half a minute per build), ``apb_wait_push`` and the decoder bench run in both
simulators. ``main_qpsk`` and the other top-level cases list Verilator alone.
``main_qpsk`` and the ``apb_wait_*`` cases make every APB transfer back to
back, and the other top-level cases leave one idle cycle between transfers
(``apb_gap`` 1), so a fault in back-to-back transfers fails only those cases.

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
   * - ``apsk16_short``
     - hub, soft
     - one 16APSK rate 2/3 burst at 20 Msym/s, Z = 32, 20 dB Es/N0, demapper LLRs compared bit for bit
   * - ``cw_8psk_r34``
     - hub, soft
     - the 8PSK rate 3/4 burst of ``modcods`` on its own (10 Msym/s, Z = 64, depth 3, 18 dB Es/N0)
   * - ``cut_burst``
     - hub, soft
     - a burst of 150 samples at 20 Msym/s, which ends before the search has an outcome, then a normal burst
   * - ``ctl_registers``
     - hub, soft
     - unmapped addresses, PSTRB on read-write registers and on ``EVENTS``, writes to read-only registers, the gain calculator after loop writes (restarted while it runs, quotients by zero, done within 380 cycles, not started by a write without strobes), every illegal descriptor field, 16 pushes with the level read after each and a refused 17th, events, masks and ``irq``, counters cleared by a write, 16 late bursts and one normal burst
   * - ``ctl_gain_restart_pll``
     - hub, soft
     - a ``TIM_LOOP`` write, then a ``PLL_LOOP`` write 250 cycles after the calculation started, in its PLL steps (cycles 173 to 334 after the start by the clock counts of `Control`, section Loop gain calculator, for settings whose quotients fit), with ``GAIN_BUSY`` and the old gains read before the restart and 400 cycles after the first start, a burst offered after the abandoned calculation would have ended taking the old gains, the gains of both writes read back and taken by the next burst
   * - ``ctl_gain_restart_agc``
     - hub, soft
     - the same with an ``AGC_LOOP`` write 355 cycles after the start, in the AGC steps (cycles 335 to 377). Both cases run in Verilator in ``make test`` and in Icarus as well in ``make regress``
   * - ``ctl_sync_late``
     - hub, soft
     - a descriptor behind a later one (late after it), ``sync`` moving the counter past two queued descriptors (both late, in order) while the next one waits for its start on the new count, two descriptors with one start time, ``COUNT_LO`` and ``COUNT_HI`` before and after the sync
   * - ``ctl_resets``
     - hub, soft
     - ``rst_n`` with a descriptor queued, a soft reset with a descriptor queued, a soft reset in the middle of a three-codeword burst with 70 % ready, ``rst_n`` in the middle of another, an access in the first cycle after each, samples dropped without ``OVF``, register values and gains after each reset with a gain calculation running when it starts, a push refused during the soft reset
   * - ``regs_map``
     - hub, soft
     - every APB access with PPROT 7 and no idle cycle between transfers, PRDATA zero on every write: byte-address aliases, reserved bits of every read-write and read-only register, strobes on a single byte of the loop, threshold, ring, decoder, staging and sync registers, the gain calculator started by a strobe on the unused bytes of ``AGC_LOOP`` and not by the other registers, ``PUSH`` read as zero without a push and acting on a write without strobes, writes to every read-only register, every word address outside the map read and written with PSLVERR, ``APB_ERR`` and no other effect, ``irq`` one cycle after a change of ``EVENTS`` or ``IRQ_ENABLE``, then one burst. Verilator in ``make test``, Icarus as well in ``make regress``
   * - ``regs_soft_reset``
     - hub
     - writes while a push is stored (other registers without a wait, a refused push waiting like a push), a soft reset two cycles after a push with ``DESC9`` written two cycles later without a wait, a soft reset with a descriptor queued and a gain calculation running: ``CTRL`` read 1 until about cycle 64 and 0 after it, a push refused with ``PUSH_FULL``, every read-write register, staging word, event and ``irq`` kept, the calculation's gains shown, a second write restarting the 64 cycles, a write of 0 ignored. A sync to a 48-bit value 4,096 below a 32-bit wrap, ``COUNT_HI`` read stale, latched by ``COUNT_LO`` and carried over the wrap, ``COUNT_LO`` read on the running counter after a write to it, ``BURST_ACTIVE`` inside and outside a burst and ``IDLE`` low after a burst's last sample, three bursts on either side of the wrap, and after them a soft reset that keeps the counter, events and counters. Verilator in ``make test``, Icarus as well in ``make regress``
   * - ``regs_events``
     - hub, soft
     - a normal burst, one whose unique word is not found, a truncated one, one whose codewords fail (hub) and a late one, then ``EVENTS`` as the status records set it, ``irq`` for each enable alone, each event cleared alone and every counter cleared by a write with another strobe
   * - ``regs_races``
     - hub, soft
     - ``CNT_BURSTS``, ``CNT_NO_UW`` and ``STATUS_SENT`` cleared 1 to 12 cycles after status word 0 of 36 empty bursts and read at once: every counter read is 0, and ``STATUS_SENT`` is found set again at one offset, where the clear meets the set
   * - ``regs_ovf_20``
     - hub
     - the bursts and hold of ``bp_hold_past_20``, with ``CNT_OVF`` and ``OVF`` cleared in eight cycles of alternate parity while samples are dropped about every other cycle: ``CNT_OVF`` reads 0 at once every time and ``OVF`` is set again in at least one, then ``OVF`` with its ``irq`` and ``CNT_OVF`` cleared by a write without strobes
   * - ``ctl_gains_after_reset``
     - hub, soft
     - a push in the first cycles after the reset at the start of the run with START = 40, a push in the first cycle after a soft reset and one in the first cycles after a mid-traffic ``rst_n``, the bursts pushed after ``rst_n`` starting within 80 samples of its end, while the first gain calculation may still run, and the reset gains read back after each reset
   * - ``reset_soft_20``, ``reset_soft_2_5``, ``reset_soft_0_3125``
     - hub, soft at 20 Msym/s, hub at the other rates
     - a soft reset at one random point inside each of seven phases of a burst: pass 1, the pass-2 replay before the first symbol, tracking, deinterleaving after the last LLR, decoding after the last codeword beat, the output held on ``m_axis`` after the last codeword is decoded, and tracking after the SOB has reached ``hhb_out`` but before its first word leaves. In the pass-1, tracking and decoding phases ``CTRL.SOFT_RESET`` is written again 60 cycles after the first write, so the reset lasts 124 cycles. Each burst cut so is followed by one pushed in the first cycle after the reset, which must match the model bit for bit and decode. Reset rules at level 1, watchdog 20,000 cycles after the last burst's output. QPSK rate 1/2 at 16 dB, two codewords at Z = 64 and depth 2 (20 and 2.5 Msym/s) or one at Z = 32 (0.3125 Msym/s)
   * - ``reset_rst_n_20``, ``reset_rst_n_2_5``, ``reset_rst_n_0_3125``
     - as ``reset_soft_*``
     - the same with ``rst_n`` held for 40 cycles, 28 samples dropped inside it, in the output, replay, deinterleaving and last tracking phases, and for 2 to 17 cycles without samples in the other three
   * - ``reset_pulse_20``, ``reset_pulse_2_5``, ``reset_pulse_0_3125``
     - as ``reset_soft_*``
     - the same with an ``rst_n`` pulse of one cycle in every phase
   * - ``reset_soft_20_seed3``, ``reset_soft_20_seed6``, ``reset_rst_n_20_seed4``, ``reset_rst_n_20_seed7``, ``reset_pulse_20_seed5``, ``reset_pulse_20_seed8``
     - hub, soft
     - the 20 Msym/s cases above with other random points in each phase
   * - ``reset_burst_start_20``
     - hub, soft
     - a soft reset, a one-cycle ``rst_n`` pulse and a three-cycle ``rst_n`` in turn, from the first sample of a burst to 11 samples after it, while its job passes from ``hhb_ctl`` to the units behind it, each followed by a burst that must match the model. QPSK rate 1/2, one codeword at Z = 32, 20 Msym/s. Verilator in ``make test``, Icarus as well in ``make regress``
   * - ``reset_back_to_back_20``
     - hub, soft
     - back-to-back one-codeword bursts at the 8-symbol guard, ``m_axis`` held for 1,000 cycles so that the third burst waits at the output with a beat offered while the fourth is tracked, a soft reset in that hold (in the hub build the third is closed with ``ABORT`` behind its two held words and the fourth is dropped), three bursts pushed in the first cycle after it, a one-cycle ``rst_n`` pulse while the last of them is tracked, then four bursts that must match the model
   * - ``reset_ports_rst_n_20``
     - hub, soft
     - the seven phases of ``reset_rst_n_20`` at other points, with ``rst_n`` held for 40 cycles in the output, replay and decoding phases and a one-cycle pulse in the other four, 60 % ready on ``m_axis`` throughout, and ``m_axis_tvalid`` checked in the first cycle of ``rst_n`` (``reset_rules`` 2)
   * - ``reset_close_pairs_20``
     - hub, soft
     - the seven phases with two resets close together: ``rst_n`` in the first cycle of a soft reset (output), three cycles of ``rst_n`` 38 cycles into one (pass 1), two cycles from its second cycle (decoding), ``rst_n`` in the last cycle of a soft reset (tracking after the SOB has reached ``hhb_out``) and in the first cycle after one (tracking), and a soft reset written in the first cycle after a one-cycle and a three-cycle ``rst_n`` (replay, deinterleaving). Every register reads its ``rst_n`` value after each pair, 70 % ready, ``reset_rules`` 2. Verilator in ``make test``, Icarus as well in ``make regress``
   * - ``reset_soft_long_20``
     - hub, soft
     - the seven phases with soft resets of two to five writes of ``CTRL.SOFT_RESET``, 60 to 63 lines apart, so the resets last 127 to 308 cycles with samples dropped throughout, 60 % ready, ``reset_rules`` 2
   * - ``reset_sync_20``
     - hub, soft
     - ``sync`` 38 cycles into a 124-cycle soft reset among dropped samples and in the last cycle of another soft reset, each followed by a ``COUNT_LO`` and ``COUNT_HI`` read and by a burst whose START is on the new count, then ``sync`` inside a 40-cycle ``rst_n``, which clears the counter, with bursts started on the count from zero. One-codeword QPSK rate 1/2 bursts at Z = 32 and 20 Msym/s, 70 % ready, ``reset_rules`` 2. Verilator in ``make test``, Icarus as well in ``make regress``
   * - ``reset_irq_20``
     - hub, soft
     - ``irq`` high from ``APB_ERR`` with its enable set across a 124-cycle soft reset, which keeps both, and across a one-cycle ``rst_n``, a 40-cycle ``rst_n`` and a one-cycle ``rst_n`` followed by a soft reset, each of which must clear it (``irq_low`` 0). The enable is written again and ``APB_ERR`` set by an unmapped read after each ``rst_n``. The bursts are those of ``reset_sync_20`` in format, 70 % ready, ``reset_rules`` 2
   * - ``reset_back_to_back_edges_20``
     - hub, soft
     - pairs of back-to-back one-codeword bursts at the 8-symbol guard, with one reset each from the end of the first burst's last symbol to 8 samples into the second, while the first is tracked and before or after the second's job is offered: a soft reset, a one-cycle ``rst_n``, a soft reset with ``rst_n`` in its first cycle, a 40-cycle ``rst_n``, a one-cycle ``rst_n`` followed by a soft reset, and a 124-cycle soft reset. Each is followed by a burst that must match the model, 70 % ready, ``reset_rules`` 2
   * - ``out_soft_reset_record``
     - hub, soft
     - three bursts of 150 samples without a signal, each of which sends its status only, with ``m_axis`` held from before status word 0 is offered. ``CTRL.SOFT_RESET`` is written 1, 1,500 and 3,000 cycles after word 0 is first offered, and ``m_axis_tready`` rises at the clock edge 64 cycles after the end of the access cycle of the write, so word 0 is accepted in the first cycle after the soft reset. Each record leaves whole and unchanged. A burst pushed in the first cycle after each soft reset follows, the last one a QPSK rate 1/2 burst at Z = 32 and 20 Msym/s that must match the model and decode. Reset rules at level 1
   * - ``ctl_push_behind_head``
     - hub, soft
     - eight groups of four bursts at 20 Msym/s: A (START S, ``LEN`` 2), B (S + 3) and C (S + 40), all without a signal and pushed well ahead, and D, a QPSK rate 1/2 burst at Z = 32 starting at S + 300. The ``PUSH`` of D is accessed 3 to 10 lines after the line of B's start, from the cycle in which B is popped to 7 cycles after it, so D is loaded from the staging words as the entry behind C while C is still read from the macro (`Control`, section Storage). Every burst matches the model and D decodes
   * - ``reset_axis_first_cycle``
     - hub, soft
     - a one-cycle ``rst_n`` pulse while ``m_axis`` is held with a beat offered, after the last codeword of a 20 Msym/s burst is decoded, then a clean burst, with ``m_axis_tvalid`` checked in the first cycle of ``rst_n`` as well (``reset_rules`` 2)
   * - ``apb_wait_push``
     - hub, soft
     - two pushes of one descriptor back to back (the second waits, starts at the same time and is late), then a push after rewriting ``DESC0`` and ``DESC1`` in order (``DESC0`` in the cycle after the push, the ``PUSH`` waits), in Icarus and Verilator
   * - ``apb_wait_desc9``
     - hub, soft
     - two bursts with 128-symbol unique words, the staging words rewritten from ``DESC9`` down, so ``DESC9`` waits in the cycle after the push
   * - ``apb_wait_full``
     - hub, soft
     - the 16 pushes, illegal pushes and refused 17th push of ``ctl_registers`` with only the changed staging words rewritten (start and tag), so each push meets the end of the copy of the push before it, with ``STATUS`` and ``ID`` read while the copy runs, 14 empty bursts between two normal ones
   * - ``apb_wait_late``
     - hub, soft
     - four groups of a one-sample burst, a descriptor already late and a third descriptor: the third starts 14 cycles after the first (on time) or 13 cycles after it (late), then two late pops 10 cycles apart, and a burst that starts 10 cycles after a late pop, just in time, ``CNT_LATE`` 8. In the model, each of the four boundary starts moved by one cycle toward the other outcome takes that outcome
   * - ``apb_wait_close_starts``
     - hub, soft
     - the groups of ``apb_wait_late`` with a second burst that starts two samples after the first instead of a late descriptor, which is popped late
   * - ``backpressure_hold``
     - hub, soft
     - ``m_axis`` held low for 9,000 cycles, longer than a burst's output, while the output of one burst waits and two more bursts arrive, then 40 % ready, four bursts with QPSK and 8PSK
   * - ``bp_hold_inside_20``, ``bp_hold_inside_2_5``, ``bp_hold_inside_0_3125``
     - hub, soft
     - back-to-back bursts of one QPSK rate 1/2 codeword at Z = 64 and 16 dB, with ``m_axis`` held inside the bound without a drop of `Output` (section Holding m_axis) at P = 512, for 1,000, 8,000 and 32,000 cycles at 20, 2.5 and 0.3125 Msym/s, every burst bit for bit, decoded, without ``OVF`` or ``TRUNC``
   * - ``bp_hold_past_20``
     - hub, soft
     - 14 back-to-back bursts of the same format at 20 Msym/s with ``m_axis`` held for 40,000 cycles from the second burst on, past the hold with a certain drop, then two bursts 20,000 samples after the hold. At least one record carries ``OVF``, every record without ``OVF`` or ``LATE`` matches the model, the statuses leave in order, ``EVENTS.OVF`` is set and the two later bursts match the model
   * - ``bp_hold_past_2_5``
     - hub, soft
     - the same at 2.5 Msym/s with 16APSK rate 1/2 at Z = 128 and 20 dB, nine bursts with ``m_axis`` held for 160,000 cycles from the second, against 138,240 and 89,088 cycles for a certain drop in the hub and soft builds (two decoder codewords at Z = 128), then two bursts about 90,000 samples after the hold
   * - ``decoder_backlog_20``
     - hub
     - ten back-to-back 16APSK bursts at 20 Msym/s and the 8-symbol guard, Z = 128, 32, 64, 32, 128, 64, 64, 32, 32, 128 at rates 1/2, 3/4, 2/3, 2/3, 1/2, 3/4, 5/6, 5/6, 1/2, 5/6 with 2, 1, 2, 3, 1, 1, 3, 1, 2 and 3 codewords, every other burst from the first with 12 % of its coded bits inverted at 20 dB, so its codewords run to the limit of 16, the others at 14 dB, where they decode in 2 to 4 iterations. The rate-1/2 codewords outrun the decoder and the backlog reaches the burst buffer, so the job of the last burst waits on the job port of ``hhb_tim`` while its samples are dropped. At least one record must carry ``OVF`` (that of the last burst, whose flag then comes from the result record alone), every record without ``OVF`` must match the model, and so must two bursts after the chain has drained. The model's decoded streams must run the inverted bursts to the limit and decode the others
   * - ``bp_hold_repeat_20``
     - soft
     - 16 back-to-back bursts of one or two codewords at 20 Msym/s, QPSK to 16APSK, Z = 32 or 64, with ``m_axis_tready`` low for 2,000 to 16,000 cycles in every 20,000 (about every four bursts), which holds a job on the job port of ``hhb_tim`` while its burst overflows the buffer, then two bursts after the last stall. The records are judged as in ``bp_hold_past_20``, but no ``OVF`` is required, because `Output` (section Holding m_axis) makes a drop certain only for bursts that each hold more than 1,024 buffered samples
   * - ``random_init``
     - hub
     - ``short_qpsk`` with every flop random before ``rst_n`` (``+verilator+rand+reset+2``, seed 11, given in the case's ``sim_args``)
   * - ``random_init_seed7``
     - hub
     - the same with seed 7
   * - ``stress_mix_rates_ready``, ``stress_mix_rates_stall``
     - both
     - back-to-back bursts that change modulation, rate, Z and symbol rate at the shortest guards, under random ``m_axis_tready`` and, in the second, long stalls
   * - ``stress_desc_timing``, ``stress_queue_full_mix``
     - both
     - descriptors pushed late, just in time and cut by the next burst, and traffic with all 16 queue entries taken
   * - ``stress_bad_bursts``, ``stress_clipped_offsets``
     - both
     - bursts with no word found, too short for their word or truncated, and clipped QPSK at 2,800 LSB rms with carrier offsets up to 0.05 cycles per symbol at 20, 10 and 2.5 Msym/s
   * - ``stress_soft_reset_traffic``, ``stress_soft_reset_queue_full``, ``stress_soft_reset_status``, ``stress_rst_n_traffic``, ``stress_resets_again63``
     - both
     - soft resets and ``rst_n`` inside traffic, with the queue full, with ``m_axis`` held over the reset and mid status record, and a soft reset written again 63 cycles after the first followed at once by a push
   * - ``stress_counter_wrap``, ``stress_sync_mid_burst``, ``stress_gain_traffic``
     - both
     - the sample counter across a 32-bit wrap, sync inside active bursts and loop-gain writes during traffic (the first also in Icarus in ``make regress``)
   * - ``stress_field_limits``, ``stress_long_burst``, ``stress_zero_gap``
     - both
     - descriptor fields at their limits (128-symbol word with a 64-symbol search, a pilot block after every symbol, no pilots, a one-symbol word, the lowest threshold, 32 iterations, rf 2.0), a 255-codeword burst, and bursts with no gap across R = 16 and R = 1
   * - ``stress_backlog_stall``, ``stress_hold_past_mixed_hub``, ``stress_hold_past_mixed_soft``, ``stress_empty_flood_hold``, ``stress_empty_flood_hold_soft``
     - as named
     - decoder backlog with output stalls, ``m_axis`` held past the drop bound with mixed bursts, and empty bursts that fill the result FIFOs while ``m_axis`` is held
   * - ``ldpc_short``
     - hub
     - decoder bench, every rate and Z, iteration exhaustion, limits 4 and 40, offsets 0 to 2, an empty burst, gaps and backpressure
   * - ``ldpc_job_store``, ``ldpc_retire_queue``
     - hub
     - decoder bench, the job store and the retirement queue filled to their limits while the outputs are held
   * - ``ldpc_out_queue``, ``ldpc_two_slots``
     - hub
     - decoder bench, 40 % ready on the decoded stream, rate 5/6 codewords in both slots of every group
   * - ``ldpc_soft_reset``
     - hub
     - decoder bench, a soft reset while the sources offer their first job and beat, no transfer during the reset
   * - ``ldpc_reset_mid_load_soft``, ``ldpc_reset_mid_load_rst_n``
     - hub
     - decoder bench, ``soft_rst`` for 6 cycles or ``rst_n`` for 16 while the second Z = 128 codeword of a burst is loaded and the first decodes, 70 % valid and 80 % ready, then two bursts of other codes
   * - ``ldpc_reset_mid_decode_soft``, ``ldpc_reset_mid_decode_rst_n``
     - hub
     - decoder bench, either reset while eight rate 5/6 Z = 32 codewords at 0 dB decode in both slots of every group, then eight more, all of which must be loaded while the decoded stream is held for 1,500 cycles
   * - ``ldpc_reset_mid_output_soft``, ``ldpc_reset_mid_output_rst_n``
     - hub
     - decoder bench, either reset while a Z = 128 codeword leaves at 30 % ready and the next burst waits for a slot, then three bursts, one of them empty
   * - ``sweep_qpsk``, ``sweep_8psk``, ``sweep_16apsk``
     - hub
     - every rate and Z of one modulation, one codeword per burst, back to back at 20 and 10 Msym/s, depths 1 to 8 in turn, 32-symbol UW, no noise or 25 dB, every codeword decoded below the limit and equal to the sent bits
   * - ``sweep_8psk_r34``, ``sweep_8psk_r34_z128``
     - hub
     - 8PSK rate 3/4 at every Z and every depth, 10 and 20 Msym/s, split in two because the queue holds 16 descriptors
   * - ``ldpc_rate56_z32``, ``ldpc_rate56_z64``, ``ldpc_rate56_z128``
     - hub
     - decoder bench, rate 5/6 at 0 dB, 64, 32 and 16 codewords back to back, every one at the limit of 16, cycles per codeword at most 24 Z, the arrival interval of 16APSK at 20 Msym/s
   * - ``ldpc_limit_rate12_16apsk_z32``, ``ldpc_limit_rate23_16apsk_z32``, ``ldpc_limit_rate34_16apsk_z32``, ``ldpc_limit_rate56_16apsk_z32``, ``ldpc_limit_rate12_16apsk_z128``, ``ldpc_limit_rate56_16apsk_z128``
     - hub
     - decoder bench, one rate at -3 dB, 64 codewords at Z = 32 or 16 at Z = 128 back to back, every one at the 16APSK limit of `Decoder` (section Cycle budget), 13, 16, 19 and 21 for rates 1/2 to 5/6, cycles per codeword at most 24 Z
   * - ``ldpc_limit_rate12_8psk_z32``, ``ldpc_limit_rate23_8psk_z32``, ``ldpc_limit_rate34_8psk_z32``, ``ldpc_limit_rate56_8psk_z32``, ``ldpc_limit_rate12_qpsk_z32``
     - hub
     - the same at Z = 32 at the 8PSK limits 18, 22, 26 and 29, cycles per codeword at most 32 Z, and at the QPSK limit 29 of rate 1/2, at most 48 Z
   * - ``ldpc_high_snr``
     - hub
     - decoder bench, QPSK rate 1/2 at Z = 128 and 7 dB, 200 codewords in four bursts, most channel LLRs at their limit of 31, every codeword decoded equal to the sent bits (``max_errors`` 0 on the bench's FER line)
   * - ``ldpc_v_iter_one``, ``ldpc_v_iter_max``
     - hub
     - decoder bench, iteration limits 0 and 1 (taken as 1) and 32 and above (taken as 32) at every rate
   * - ``ldpc_v_llr_full_scale``, ``ldpc_v_llr_zero``, ``ldpc_v_saturation``
     - hub
     - decoder bench, channel LLRs at full scale of both signs with a few inverted, all-zero LLRs, and full-scale LLRs at offsets 0 to 15, so that saturation of the posterior, the message bound and the order of offset and bound change the output
   * - ``ldpc_v_codes_backpressure``
     - hub
     - decoder bench, every rate and Z back to back with 20 % ready on the decoded stream and the job and decoded outputs held for 6,000 and 4,000 cycles
   * - ``ldpc_v_last_iteration``, ``ldpc_v_one_iteration_short``
     - hub
     - decoder bench, codewords that converge on their last allowed iteration, and one iteration short of it at 50 % ready
   * - ``ldpc_v_stop_held``
     - hub
     - decoder bench, a codeword whose read parity holds in every layer while a write changes a decision, so that only the second stop condition keeps it decoding
   * - ``ldpc_v_cw_fail_saturate``, ``ldpc_v_iter_total_saturate``
     - hub
     - decoder bench, ``CW_FAIL`` and ``ITER_TOTAL`` of one burst driven to their saturation (the second in ``make regress`` only, 2,050 codewords at 32 iterations)
   * - ``ldpc_v_upper_lanes``
     - hub
     - decoder bench, values in the lanes above Z of every LLR beat, which the decoder must ignore
   * - ``ldpc_v_stray_beats``, ``ldpc_v_stray_codeword``
     - hub
     - decoder bench, beats of other kinds between the codewords of a burst, which the decoder discards, the second with runs of 24 such beats at random valid and ready
   * - ``throughput``
     - hub
     - 16APSK rate 5/6 at 20 Msym/s, 5 dB Es/N0 with a 128-symbol UW, every codeword at the limit of 16 iterations, no OVF, 11 bursts at the 8-symbol guard: Z = 128 with 3 codewords, four Z = 32 and three Z = 64 bursts of one codeword, then Z = 32 with 8, Z = 64 with 4 and Z = 128 with 2
   * - ``throughput_long``
     - hub
     - the same with bursts of at least 1,536 symbols only: Z = 128 with 3 and 2 codewords, Z = 64 with 4, Z = 32 with 8
   * - ``guard_rates``
     - hub
     - 20, 2.5, 20, 0.3125, 10, 2.5 and 20 Msym/s at the 8-symbol guard, every modulation, 20 dB
   * - ``saturated``
     - hub
     - QPSK at full-scale RMS and at 4,000 LSB RMS, clipped at the input, through R = 2 without halfbands, R = 1 with one and with two, R = 8 with one, R = 16 with two
   * - ``farrow_max``
     - hub
     - STEP = 2^23 - 1 at R = 1 with one halfband (10.000001 Msym/s) and at R = 4 with two, two bursts each, estimates checked
   * - ``apsk_levels``
     - hub
     - four 16APSK bursts at 10 Msym/s, 200 ppm, no noise, alternately 6 dB apart, at the 8-symbol guard, every rate, amplitude, phase and frequency estimates
   * - ``apsk_levels_evm``
     - hub
     - the same bursts against the -35 dB EVM target
   * - ``carrier_offsets``
     - hub, soft
     - offsets of -5 % to +5 % of the symbol rate, every modulation, 18 dB, every estimate checked
   * - ``apsk_ring_high``, ``apsk_ring_low``
     - hub
     - ``APSK_RING`` of 3.15 and 2.6, 16APSK rates 2/3 and 5/6, every estimate checked
   * - ``pll_step``
     - hub
     - a 0.5 rad phase step, a 0.002 cycle per symbol frequency step and a -0.25 rad step on 8PSK within bursts, tracked frequency checked
   * - ``trunc_burst``
     - hub, soft
     - two bursts whose ``LEN`` ends inside the data (QPSK, and 16APSK in its second codeword), TRUNC and zero LLRs, each followed by a whole burst
   * - ``ver_no_uw``
     - hub, soft
     - four bursts without a usable unique word, each followed by a normal burst: another word on air than the descriptor holds, the word 40 symbols after the start with a 16-symbol window, noise only, and 150 samples of noise that end before the search, every one reported ``NO_UW`` with nothing forwarded
   * - ``uw_thr_desc``
     - hub, soft
     - seven bursts back to back at 20 Msym/s with unique words of 8, 16, 128, 8, 8, 32 and 64 symbols, ``UW_THRESHOLD`` 0.30 and ``UW_THR`` 0.90, 0.70, 0, 0.90, 0, 0.55 and 0.35. The fourth burst carries another word on air and is reported ``NO_UW``, and the fifth sends the same symbols with ``UW_THR`` zero, so the register's 0.30 finds a word in them
   * - ``ver_levels``
     - hub, soft
     - bursts 6 dB apart (amplitudes 800 and 400, 600 and 300) at the 8-symbol guard, strong then weak and weak then strong, at 20 and 2.5 Msym/s and across the rate change, every modulation, 18 dB, every estimate checked
   * - ``ver_decimation``
     - hub, soft
     - total decimation of 2 with R = 1 and one halfband (rf exactly 1) and with R = 2 alone, and of 128 (R = 16, two halfbands, rf = 2), two bursts each, 18 dB, every estimate checked
   * - ``ver_offsets``
     - hub, soft
     - carrier offsets of +/-5 % of the symbol rate at 2.5 and 0.625 Msym/s, every modulation, 18 dB, every estimate and the tracked frequency checked
   * - ``ver_guard_rates``
     - hub, soft
     - 0.3125, 20, 0.3125, 20, 2.5, 20 and 10 Msym/s at the 8-symbol guard, so both slow then fast and fast then slow at the ends of the rate range, every modulation, 20 dB, no TRUNC
   * - ``ver_evm_rates``
     - hub, soft
     - recovered-symbol EVM against -35 dB at 20, 10, 7, 5, 2.5, 1.25 and 0.3125 Msym/s, no noise, +200 and -200 ppm, timing phases across the symbol, carrier offsets up to 1 % of the symbol rate
   * - ``farrow_above_two``, ``farrow_below_one``, ``farrow_above_two_200``, ``farrow_below_one_200``
     - hub, soft
     - Farrow ratio just above 2 at 0.3125 Msym/s and just below 1 at 20 Msym/s for whole bursts, clock offsets of 900 and 200 ppm, no noise, EVM against -35 dB (see `Farrow ratio cases`_), the first two known issues
   * - ``ver_bnts_20``, ``ver_bnts_2_5``, ``ver_bnts_0_3125``
     - hub, soft
     - timing-loop BnTs at 20, 2.5 and 0.3125 Msym/s from four pairs of QPSK bursts of four codewords per rate, each pair one burst sent twice with clock steps of +2,000 and -2,000 ppm, timing phases across the symbol, no noise
   * - ``ver_pll_step``
     - hub, soft
     - phase steps of 0.2 and -0.2 rad on 16APSK and a frequency step of 0.002 cycles per symbol on QPSK within bursts, tracked frequency checked
   * - ``ver_pll_step_8psk``
     - hub, soft
     - a frequency step of -0.002 cycles per symbol on 8PSK rate 3/4 at 18 dB, then a QPSK burst
   * - ``ver_saturated``
     - hub, soft
     - QPSK and 8PSK at full-scale RMS without noise and at 4,000 LSB RMS at 25 dB, clipped at the input, at 20 (R = 1 and R = 2), 10, 5, 2.5 and 0.3125 Msym/s, 200 ppm, no OVF
   * - ``ver_trunc``
     - hub, soft
     - ``LEN`` ending inside the second 8PSK codeword at 2.5 Msym/s and 40 symbols after the unique word at 20 Msym/s (TRUNC, zero LLRs), and 10 symbols after the unique word, inside the confirmation span of the search (``NO_UW``), each followed by a whole burst

CI and regression
-----------------

``.ci/run`` installs the missing tools and packages and runs ``make lint elab
test coverage formal`` and then ``make mutants``. ``make test`` runs one case
of every feature and corner case of the requirements and of every cover point
of the test plan, every case that a mutant row names, the decoder throughput
cases ``ldpc_rate56_*`` and ``ldpc_limit_*``, the timing measurement on the
RTL and the short decoder-alone FER check. ``make regress`` runs every case in
every build and simulator that the
case lists, and then the coverage report over those runs
(``coverage_report.py --all``), with its results in ``build/coverage_regress``.
The measurements of ``make test`` are not repeated there. Both targets use the
same bench folders, so after ``make test`` Verilator finds every bench current
and ``make regress`` builds none of them again.

Job counts follow ``nproc``: ``JOBS``, ``MUTANT_JOBS``, the ``--jobs``
defaults of the scripts and the ``-j`` of every Verilator build. ``.ci/run``
sets ``OBJCACHE=ccache``, so the mutant builds of one bench share the objects
that a row does not change.

The cases below run in ``make regress`` only. Each names the cases of ``make
test`` that cover the same feature.

.. list-table::
   :header-rows: 1

   * - Cases in ``make regress`` only
     - Same feature in ``make test``
   * - ``ver_no_uw``
     - ``no_uw``, ``cut_burst``
   * - ``ver_guard_rates``
     - ``guard_rates``, ``back_to_back``
   * - ``ver_saturated``
     - ``saturated``
   * - ``reset_*_2_5``, ``reset_*_0_3125``, ``reset_*_20_seed*``
     - ``reset_soft_20``, ``reset_rst_n_20``, ``reset_pulse_20``
   * - ``reset_soft_long_20``
     - ``reset_soft_20``, ``reset_close_pairs_20``
   * - ``reset_back_to_back_edges_20``
     - ``reset_back_to_back_20``, ``reset_burst_start_20``, ``reset_close_pairs_20``
   * - ``ver_levels``, ``apsk_levels_evm``
     - ``apsk_levels``
   * - ``ver_offsets``
     - ``carrier_offsets``
   * - ``ver_pll_step``, ``ver_pll_step_8psk`` (known issue)
     - ``pll_step``
   * - ``ver_trunc``
     - ``trunc_burst``
   * - ``ver_bnts_20``, ``ver_bnts_2_5``, ``ver_bnts_0_3125``
     - ``measure_timing.py`` at the same three rates
   * - ``apsk_evm_phases``
     - ``ver_evm_rates``, ``measure_timing.py``
   * - ``farrow_above_two``, ``farrow_below_one`` (known issues), ``farrow_above_two_200``, ``farrow_below_one_200``
     - ``ver_evm_rates``, ``modcods``
   * - ``apsk_ring_low``
     - ``apsk_ring_high``
   * - ``cw_8psk_r34``, ``sweep_qpsk``, ``sweep_8psk``, ``sweep_8psk_r34``, ``sweep_8psk_r34_z128``
     - ``modcods``, ``sweep_16apsk``
   * - ``throughput_long``, ``throughput_search64``
     - ``throughput``
   * - ``ctl_late_chain``
     - ``late_descriptor``, ``ctl_sync_late``
   * - ``apb_wait_desc9``, ``apb_wait_full``, ``apb_wait_late``
     - ``apb_wait_push``, ``ctl_registers``
   * - ``backpressure_hold``
     - ``backpressure``
   * - ``bp_hold_inside_0_3125``, ``bp_hold_past_2_5``
     - ``bp_hold_inside_20``, ``bp_hold_inside_2_5``, ``bp_hold_past_20``
   * - ``random_init_seed7``
     - ``random_init``
   * - ``ldpc_job_store``, ``ldpc_retire_queue``, ``ldpc_out_queue``, ``ldpc_two_slots``
     - ``ldpc_short``, ``ldpc_rate56_*``
   * - ``ldpc_soft_reset`` and the six ``ldpc_reset_mid_*`` cases
     - ``ctl_resets``

On this revision ``.ci/run`` took 21 min 18 s and 2,175 CPU seconds on a clean
clone with an empty ``HOME``, restricted to two cores with ``taskset -c 0,1``.
Its step times were not recorded. The times below come from one run of
``.ci/run`` on an earlier revision, with an empty ``HOME``, the whole run
restricted to two cores on an 8-core machine that other builds kept at a load
average between 32 and 49. The run took 57 min 43 s and 3,030 CPU seconds, so it had less than one
core on average, and every step passed. Peak memory of all its processes
together was 2.6 GB, with 2.0 GB in the largest one. The coverage cases
``cov_acq_edges``, ``cov_eop_found``, ``cov_push_pop``, ``cov_result_queues``
and ``cov_rsmp_flush`` came later and are not in these figures.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
     - Result
   * - ``make lint elab``
     - 1 min
     - clean
   * - ``make test``, front-end response and unit benches
     - 3 min
     - 11 timing and acquisition and 4 deinterleaver runs pass
   * - ``make test``, ``run.py``
     - 22 min, 13 of them bench builds
     - 52 runs and ``check_codes`` pass, ``53 passed, 0 failed``
   * - ``make test``, ``measure_timing.py`` and ``fer.py --decoder-only --bursts 200``
     - 4 min
     - pass
   * - ``make coverage``
     - 10 s
     - 99.4 % lines, 98.1 % branches, every cover point of the test plan hit
   * - ``make formal``
     - 3.5 min
     - four jobs pass
   * - ``make mutants``
     - 24 min
     - 28 passed, 0 failed, M09 and M29 waived, 334 of 495 compiles taken from ccache

``make regress JOBS=2`` was run once on this revision, on a shared 8-core
machine at a load average between 8 and 20, and took 62 min. The results are
listed below. A run of the previous revision gave the same results.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
   * - table, register, store and front-end response checks
     - 9 tables, 204 register checks and 33 store rows pass, no response miss
   * - ``check_ldpc_ref.py --all``
     - every decoder-bench case agrees with the reference
   * - ``unit_front.py --all``
     - 20 runs pass
   * - ``unit_dil.py --all``
     - 4 runs pass
   * - ``run.py --all``
     - 264 runs and ``check_codes`` pass, ``265 passed, 0 failed``, and the known issues ``farrow_above_two``, ``farrow_below_one`` (both builds) and ``ver_pll_step_8psk`` (hub) fail as listed
   * - ``coverage_report.py --all``
     - 262 runs merged, 99.6 % lines (2,061 of 2,069), 99.1 % branches (1,478 of 1,491), every cover point of the test plan hit, 5 cover properties of the checkers with no hit

In ``make test`` Icarus runs ``short_qpsk`` in both builds, ``ldpc_short``
and the unit-bench cases ``front_short`` and ``dil_stall``. The other Icarus
runs (``apb_wait_push``, ``ldpc_soft_reset``, ``ldpc_reset_mid_load_*``,
``ldpc_reset_mid_output_*``, ``front_edges``, ``front_estimates``,
``front_job_hold`` and ``front_rates``) are made by ``make regress``.

Code checks
-----------

``dv/tests/check_codes.py`` uses galois to confirm over GF(2) that H has rank J
Z at every rate and Z, and that 20 random words from the model's encoder
satisfy H and carry their information bits unchanged. The runner runs it as the
test ``check_codes``.

Register map check
------------------

``dv/tests/check_regs.py`` reads the register map, descriptor and status record
tables of `Interface` and the register values of `Control`, and compares them
with ``include/hhb_regs.h`` and the model. It checks every offset, access type
and field position against the header macros, the reset values against the
header, the model and the values in real units that both chapters give, the
gain reset values against the model's calculator, the event bits and field
codes, the descriptor packing of the model field by field, and that the
registers that PSTRB selects are exactly the read-write registers of the map,
and the register addresses that the testbench holds as constants.
It prints one line per check and fails on any difference or on a table it
cannot find. ``make test`` and ``make regress`` run it after
``check_tables.py``.

Decoder reference
-----------------

``dv/tests/check_ldpc_ref.py`` is a second decoder written from `Decoder`
alone. It reads the base matrices from the chapter and checks them against the
generated code table, builds H, encodes with the chapter's parity solution and
decodes layer by layer with the chapter's quantization, message bound, offset,
iteration limits, both stop conditions and result fields. It compares every
decision, iteration count and result field with the model on random bursts of
every rate and Z (AWGN, full-scale, zero and partly inverted LLRs, limits 0 to
63, offsets 0 to 15) and on every decoder-bench case of ``make test``, and it
requires every codeword reported as passed to satisfy H. ``make test`` runs it
with 96 random bursts; ``--trials`` and ``--all`` widen it to more bursts and
every decoder-bench case.

Store table check
-----------------

``dv/tests/check_stores.py`` compares the store table of `Synthesis` (section
Stores) with the slang elaboration of both builds. ``make test`` and ``make
regress`` run it after ``check_regs.py``.

FER target
----------

The requirement is a burst-receiver figure, so ``make fer`` runs
``dv/tests/fer.py`` on sampled bursts that pass through the whole chain. At
each Es/N0 point 2,000 single-codeword bursts are drawn with ``channel.py``
under the conditions below, and the same 12-bit input samples of every burst
(the DATA beats that ``hhb_ctl`` cuts for it) enter both sides.

.. list-table::
   :header-rows: 1

   * - Condition
     - Value
   * - Code and modulation
     - QPSK, rate 1/2, Z = 128, ``NCW`` 1 (1,536 data symbols), ``DEPTH`` 3
   * - Symbol rate and rate plan
     - 20 Msym/s, ``CIC_R`` 1, ``HB`` 1, ``STEP`` 2^22 (rf 1.0)
   * - Unique word
     - 128 symbols (``UW_LEN`` 127), random per burst, ``UW_THR`` 19661 (0.30), ``SEARCH`` 31, 8 symbols of lead
   * - Pilots
     - 2 pilot symbols after every 32 data symbols (``PILOT_LP`` 2, ``PILOT_NP`` 32)
   * - Carrier
     - frequency offset uniform within +/-0.001 cycles per symbol, phase uniform
   * - Clock
     - no clock offset, timing offset uniform over one symbol
   * - Input level
     - symbol amplitude 400 LSB rms at the 12-bit input
   * - Noise
     - complex white Gaussian over the 80 MHz input band, from 8 symbols before the burst to 8 symbols after it, at the Es/N0 of an ideal matched filter
   * - Loop registers
     - ``TIM_LOOP``, ``AGC_LOOP`` and ``AGC_LEVEL`` at reset (timing loop BnTs 0.01, damping 0.707), ``PLL_LOOP`` 0x2D3F0148 (BnTs 0.005, damping 0.707)
   * - Decoder
     - ``DECODER`` at reset, iteration limit 16, offset 1

The receiver side runs the bit-accurate model from ``hhb_ctl`` to
``hhb_dil``, which matches the RTL bit for bit at every unit boundary in
``make test``, and then the RTL decoder on the decoder bench in Verilator,
which must be bit exact against ``fx_ldpc`` at every point. A burst whose
unique word is not found counts as a frame error.

The floating-point side runs the double-precision model of the same chain:
the resampler, pass 1 and search of ``fl_front``, pass 2 of ``fl_tim`` with the
integer loop gains of the job read as real gains, the unique-word estimates of
``fl_front``, and the PLL, derotation and max-log demapper of ``fl_trk``
followed by the deinterleaver order and ``fl_ldpc`` with an offset of 0.5,
which is one LLR LSB in natural units. ``fl_trk`` follows `Tracking and
demapping` with the same loop delay, weights and gains, but takes exact angles
and rotations and neither rounds, saturates nor clips the LLRs. Its LLRs are
scaled by the estimated SNR, as the receiver's are.

The required Es/N0 at FER 1e-2 is interpolated on log10 FER for both sides,
at the first pair of points that brackets it. The run passes when the decoder
bench is bit exact at every point and the receiver needs at most 0.3 dB more
than the floating-point chain. A receiver whose FER stays above 1e-2 at every
point fails, and the lowest FER is printed.

Each point also decodes the receiver's own 6-bit LLRs with ``fl_ldpc`` (offset
0.5), which tells a loss in the chain up to the decoder input from a loss in
the decoder's arithmetic. This count is printed beside the two FERs and does
not enter the pass criterion.

The default points are 5.0, 5.5, 6.0, 6.25, 6.5, 7.0 and 8.0 dB. Burst n of every point
carries the same information, unique word, offsets and noise shape, so the
points differ in the noise level alone. The model results of each point are
kept in chunks of 25 bursts under ``build/fer/receiver_<digest>_<Es/N0>``, where
the digest is taken over the model sources and the script, so a stopped run
resumes from them and a changed model starts afresh. The decoder bench runs on
every call, so its figure is always that of the current RTL. ``--bursts`` and
``--points`` choose the run, and up to three worker processes (``--workers``)
run the models.

``fer.py --decoder-only`` measures the decoder alone. At 1.25, 1.5, 1.75, 2.0
and 2.25 dB it feeds the decoder bench with the demapper arithmetic applied to
symbol-spaced AWGN, with perfect timing, carrier and amplitude and an LLR scale
from the true Es/N0, and decodes the same channel values with ``fl_ldpc`` on
the unquantized max-log LLRs. It holds none of the front end, acquisition,
tracking or noise estimate, so it is not the receiver figure. ``make test``
runs it with 200 bursts per point as a short check of the decoder. It fails on
any mismatch with the model and on a gap above 0.3 dB, and prints every line
as the decoder alone.

Timing targets
--------------

``make test`` ends with ``dv/tests/measure_timing.py``, which measures the
EVM and timing-loop BnTs targets on the RTL of ``hhb_tim``. At 20, 2.5 and
0.3125 Msym/s it builds one case of noiseless QPSK bursts at 32 LSB rms with
the model and runs it through the timing bench in Verilator with ``+dump=1``,
so the bench checks the matched stream against the model and also writes the
beats that the RTL produced. The cases run at the reset loop registers, and
the BnTs bursts run again with ``TIM_LOOP`` at BnTs 0.02 and damping 0.5, the
setting furthest from a loop without delay. ``make measure`` runs the BnTs cases alone on the
grid of BnTs 0.002, 0.01 and 0.02 and damping 0.5, 0.707 and 1.0 at the three
rates. The figures are computed in Python from the dumped pass-2 symbols,
never from the model's.

.. list-table::
   :header-rows: 1

   * - Figure
     - Bursts per rate
     - Computation
     - Passes when
   * - EVM
     - 3, clock offset 200 ppm, random timing phase, carrier offset 0.01 of the symbol rate, two codewords
     - data symbols after a least-squares fit of gain, phase and frequency
     - the worst burst is at or below -35 dB
   * - EVM and timing error at the ends of the ratio range
     - 2, clock offset 200 ppm with the sign that takes the interpolator below a ratio of 1 (20 and 2.5 Msym/s) or above 2 (0.3125 Msym/s), random timing phase, carrier offset 0.01 of the symbol rate, long enough for mu to wrap three times (20 codewords at rf = 1, 11 at rf = 2)
     - EVM of the data symbols as above, and the data-aided timing error averaged over 100-symbol windows from pass-2 symbol 400 on
     - the worst burst is at or below -35 dB, and every window is within 0.01 symbol (the timing target of the unique-word search)
   * - BnTs
     - as many pairs as hold 28,000 symbols from the step on (25 at BnTs 0.01 and 0.02, 9 at 0.002), each one burst sent twice, no clock offset up to 400 symbols after the unique word, then +500 or -500 ppm and no offset in turn for ceil(6 / BnTs) symbols each, at least four codewords and at least one such period after the step (ten codewords at BnTs 0.002)
     - data-aided timing error from the step to 8 symbols before the end of the shortest burst, with the sign of the step removed and averaged over the bursts so that the pattern jitter of each pair cancels, fitted with the loop model of `Control` (section Loop models) with D = 14 to the rate pattern of the bursts, noise bandwidth of the fit
     - within 10 % of the programmed value

The gain of the Gardner detector over the few hundred symbols of a step
response depends on their data pattern. The two bursts of a pair cancel the
pattern's additive jitter but not its gain, so a single pair can read a wide
bandwidth with ringing or a narrow one, by as much at 0.3125 Msym/s as at any
other rate. Every setting therefore averages the same number of symbols from
the step on, and the offset changes every ceil(6 / BnTs) symbols, which leaves
the loop settled before each change (the step response of BnTs 0.002 takes
about 1,500 symbols) and gives the wider settings several steps per burst. At 0.3125 Msym/s the bursts with
the -500 ppm step run the interpolator above a ratio of 2.

The fitted model is simpler than the timing loop. ``measure_timing.py`` fits it
to the noiseless response of the linearized timing loop of `Control` to the
same rate pattern over the same number of symbols for every setting it runs,
and fails when the fit reads that loop's own bandwidth more than 5 % off. It
reads 0.3 % below to 0.2 % above at BnTs 0.002, 1.1 % below to 0.1 % below at
0.01 and 2.2 to 2.8 % below at 0.02 (``make measure``).

The unique-word answers come from the acquisition model, which the acquisition
bench matches bit for bit. A figure that misses its target fails the test
unless the script lists it as a known issue with its reason, and it is then
reported as KNOWN. The cases run up to three at a time (``--jobs``) on one
Verilator build of the bench, which ``make test`` takes from ``build/front``,
where ``unit_front.py`` has just built it. Verilator finds its sources and
options unchanged and skips the build. ``make measure`` runs the longer sweep
of the bit-accurate model and the BnTs grid on the RTL.

The figures of this revision follow. The model columns of ``make measure``
(``unit_front.py --measure control``) were not run again after the change of
the timing correction table, so they are not given here.

.. list-table::
   :header-rows: 1

   * - Rate (Msym/s)
     - EVM, worst and mean, reset setting
     - EVM and timing error, ratio bursts
     - BnTs, reset setting (0.00999)
     - BnTs, BnTs 0.02 and damping 0.5
   * - 20
     - -39.3 dB, -40.2 dB
     - -41.5 dB, 0.0045 symbol (+200 ppm)
     - 0.00968 (-3.1 %)
     - 0.01938 (-3.1 %)
   * - 2.5
     - -40.7 dB, -42.3 dB
     - -42.8 dB, 0.0030 symbol (+200 ppm)
     - 0.00985 (-1.4 %)
     - 0.02030 (+1.5 %)
   * - 0.3125
     - -39.6 dB, -41.6 dB
     - -37.0 dB, 0.0028 symbol (-200 ppm)
     - 0.00968 (-3.2 %)
     - 0.01940 (-3.0 %)

Every figure in this table is from ``make test`` on the RTL, whose bench runs
matched the model bit for bit, the ratio bursts included. The ratio bursts give
the worst burst's EVM and the worst 100-symbol mean timing error. The run took
941 s with two jobs on a loaded machine, against 339 s with four pairs.

The BnTs grid of ``make measure`` on the RTL follows. The 20 and 2.5 Msym/s
columns are from one run of the grid's command restricted to those rates
(``--rates 20 2.5``). The 0.3125 Msym/s column is from runs of the same
command with ``--rates 0.3125`` and a few settings at a time, and two of its
figures are from ``make test``. A figure outside 10 % is a listed known issue
of ``measure_timing.py``.

.. list-table::
   :header-rows: 1

   * - BnTs, damping
     - 20 Msym/s
     - 2.5 Msym/s
     - 0.3125 Msym/s
   * - 0.002, 0.5
     - 0.00194 (-2.9 %)
     - 0.00185 (-7.6 %)
     - 0.00191 (-4.6 %)
   * - 0.002, 0.707
     - 0.00192 (-3.9 %)
     - 0.00180 (-9.7 %)
     - 0.00187 (-6.6 %)
   * - 0.002, 1
     - 0.00192 (-4.1 %)
     - 0.00178 (-10.8 %), known issue
     - 0.00185 (-7.3 %)
   * - 0.01, 0.5
     - 0.00972 (-2.8 %)
     - 0.00943 (-5.6 %)
     - 0.00978 (-2.1 %)
   * - 0.01, 0.707
     - 0.00954 (-4.5 %)
     - 0.00980 (-1.9 %)
     - 0.00968 (-3.2 %), ``make test`` (BnTs 0.00999)
   * - 0.01, 1
     - 0.00961 (-3.9 %)
     - 0.00990 (-0.9 %)
     - 0.01029 (+3.0 %)
   * - 0.02, 0.5
     - 0.01938 (-3.1 %)
     - 0.02030 (+1.5 %)
     - 0.01940 (-3.0 %), ``make test``
   * - 0.02, 0.707
     - 0.01885 (-5.8 %)
     - 0.01969 (-1.6 %)
     - 0.01960 (-2.0 %)
   * - 0.02, 1
     - 0.01873 (-6.4 %)
     - 0.01975 (-1.3 %)
     - 0.01966 (-1.7 %)

At 2.5 Msym/s and BnTs 0.002 the nine pairs read 7.6 to 10.8 % low, against
2.9 to 4.1 % low at 20 Msym/s and 4.6 to 7.3 % low at 0.3125 Msym/s with other
data. No make target gives the cause.
In runs outside them with the earlier measurement of four pairs and one step,
a double-precision timing recovery read the same as the RTL pair by pair, on
the same resampler output and also on input built from the same symbols
without the front end, which points at the data of these bursts rather than
the fixed-point design. BnTs 0.002 was not measured with more pairs.

Every burst meets the EVM target. At an input of 600 LSB rms the model gives
-39.0, -38.7 and -36.2 dB on its worst bursts (``make measure``).

Floating-point timing reference
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fl_tim.py`` is pass 2 of `Timing recovery` in double precision, written from
the specification. It keeps the interpolant positions from the replay preset
on, the cubic Farrow interpolator, the 25-tap matched filter, the AGC with its
start gain and hold, the five-tap prefilter, the Gardner detector held up to
symbol s0 + 1 and the PI loop whose output moves the on-time interpolant 15
symbols later. It has no rounding and no word widths, and only the integral and
PI bounds limit a value. The Farrow branches and the matched-filter taps are
read as constants from the committed includes in ``rtl/gen``. A Kaiser-windowed
sinc of 32 taps (beta 9) evaluated at the exact position and the halved RRC
taps can replace them. The loop gains follow the formulas of `Control` (section
Fixed-point steps) in double precision with the committed correction tables.
Pass 2 starts from the unique-word answer of the acquisition model, so both
implementations replay from the same timing.

``dv/tests/measure_fl_timing.py`` builds the rate-step bursts of
``measure_timing.py`` with its generator, seeds and fit, and runs ``fl_tim`` on
the resampler output of the bit-accurate model. The model's own pass-2 stream,
which the timing bench matches bit for bit, is measured beside it. Each pair is
also fitted alone, and the 32-symbol average of its timing error is compared
with the step response of the linearized loop of `Control` (section Loop
models). A pair is reported as ringing when the largest difference exceeds half
of the peak of that response. To check the data-aided estimate, the timing
error of the floating-point loop is also computed from its interpolant
positions and the symbol times of the channel, relative to its mean over the
128 symbols ahead of the step.

.. list-table::
   :header-rows: 1

   * - BnTs, damping
     - 0.3125 Msym/s, floating point
     - 0.3125 Msym/s, RTL
     - 20 Msym/s, floating point
     - 20 Msym/s, RTL
   * - 0.002, 0.5
     - -4.7 %
     - -4.8 %
     - -2.8 %
     - -2.8 %
   * - 0.002, 0.707
     - -7.0 %
     - -7.0 %
     - -3.4 %
     - -3.4 %
   * - 0.002, 1
     - -9.0 %
     - -9.0 %
     - -4.4 %
     - -4.3 %
   * - 0.01, 0.5
     - +10.9 %
     - +10.8 %
     - +9.2 %
     - +9.2 %
   * - 0.01, 0.707
     - +38.3 %
     - +37.5 %
     - +6.5 %
     - +6.9 %
   * - 0.01, 1
     - +50.6 %
     - +49.3 %
     - +8.1 %
     - +7.8 %
   * - 0.02, 0.5
     - +62.7 %
     - +65.8 %
     - +7.3 %
     - +7.1 %
   * - 0.02, 0.707
     - +92.4 %
     - +95.6 %
     - -0.5 %
     - -1.2 %
   * - 0.02, 1
     - +115.9 %
     - +112.0 %
     - -5.6 %
     - -7.3 %

The floating-point columns come from ``measure_fl_timing.py`` with its
defaults, and the RTL columns from the grid of ``make measure``
(``measure_timing.py``), run one rate at a time with the same seeds. The
bit-accurate model gives the RTL figures exactly.

The floating-point and RTL figures differ by at most 3.9 % of the programmed
value. At 0.3125 Msym/s and BnTs 0.01 and 0.02 the same pair departs from the
loop model in both, and fitted alone it reads +181 to +819 %. The timing error
taken from the interpolant positions follows the data-aided estimate within
0.32 of the model's peak, while that pair departs by 0.96 to 1.70, so the
estimate is right and the loop does move that way. The fixed-point arithmetic
and the Farrow ratio above 2 are therefore not the cause, and the misreading
follows the symbols of the bursts. ``measure_timing.py`` seeds each rate
differently (71 plus the rate's index), and with the seeds exchanged the
figures follow the symbols (``--seed 73`` at 20 Msym/s and ``--seed 69`` at
0.3125 Msym/s).

.. list-table::
   :header-rows: 1

   * - BnTs, damping
     - 20 Msym/s, symbols of 0.3125 Msym/s, floating point
     - 20 Msym/s, same, bit-accurate
     - 0.3125 Msym/s, symbols of 20 Msym/s, floating point
     - 0.3125 Msym/s, same, bit-accurate
   * - 0.01, 0.5
     - +11.8 %
     - +11.7 %
     - +11.4 %
     - +11.5 %
   * - 0.01, 0.707
     - +40.3 %
     - +38.9 %
     - +7.9 %
     - +7.9 %
   * - 0.01, 1
     - +53.0 %
     - +51.7 %
     - +8.8 %
     - +9.2 %
   * - 0.02, 0.5
     - +67.9 %
     - +64.1 %
     - +4.7 %
     - +4.5 %
   * - 0.02, 0.707
     - +100.9 %
     - +101.6 %
     - -1.3 %
     - -0.4 %
   * - 0.02, 1
     - +114.6 %
     - +119.7 %
     - -6.1 %
     - -5.3 %

With 16 pairs per point (``--bnts-pairs 16``, damping 0.707) the floating-point
loop reads -1.1 and +8.9 % at 0.3125 Msym/s and -4.7 and -9.7 % at 20 Msym/s
for BnTs 0.01 and 0.02, and the bit-accurate model -1.2, +9.6, -4.8 and
-10.1 %. Pairs fitted alone read from -33 to +316 % at both rates, and 6 to 8
of the 16 pairs of each point depart from the model by more than half its
peak. The pair difference removes the pattern jitter but not the dependence of
the loop's response on the symbols, so four pairs of one seed do not hold the
figure within 10 %.

With the windowed sinc and the halved RRC taps in place of the committed
coefficients (``--interpolator sinc --matched rrc``), the floating-point loop
reads +12.3, +41.0 and +54.6 % at BnTs 0.01 and +66.5, +95.3 and +115.6 % at
BnTs 0.02 (damping 0.5, 0.707 and 1) at 0.3125 Msym/s, as with the committed
ones, so neither the Farrow fit nor the matched-filter taps cause the
misreading.

Farrow ratio cases
~~~~~~~~~~~~~~~~~~

``STEP`` ranges from 2^22 to 2^23 (rf from 1.0 to 2.0). The loop sets the
ratio to rf (1 + v), and the integral bound holds the mean of v within 0.5 %,
so the interpolator must take ratios from 0.995 to 2.01 and, with the noise of
the proportional term, somewhat beyond (2.028 in the grid above). The other
cases reach rf = 2 and rf = 1 only with clock offsets that keep the ratio
between 1 and 2. The four cases below hold it just outside that range for a
whole burst of noiseless QPSK at 500 LSB rms, so the interpolator phase wraps
with an advance of 3 samples above 2 and of 0 below 1. A positive offset in the
channel model makes the symbols faster, so a ratio above 2 needs a negative
offset. Every case checks the -35 dB EVM target over the data symbols, the
decoded bits, OVF and the status record.

.. list-table::
   :header-rows: 1

   * - Case
     - Rate, ``STEP``, clock offset
     - Bursts
     - Phase wraps per burst
     - EVM
   * - ``farrow_above_two`` (known issue)
     - 0.3125 Msym/s, 2^23, -900 ppm (ratio 2.0018)
     - one of four Z = 32 codewords
     - 6
     - -33.9 dB
   * - ``farrow_below_one`` (known issue)
     - 20 Msym/s, 2^22, +900 ppm (ratio 0.9991)
     - two of three Z = 64 codewords
     - 4
     - -39.5 and -32.6 dB
   * - ``farrow_above_two_200``
     - 0.3125 Msym/s, 2^23, -200 ppm (ratio 2.0004)
     - one of two Z = 128 codewords
     - 3
     - -45.2 dB
   * - ``farrow_below_one_200``
     - 20 Msym/s, 2^22, +200 ppm (ratio 0.9998)
     - one of four Z = 128 codewords
     - 2
     - -46.5 dB

Every stream of the four cases matches the model bit for bit in both builds.
At 900 ppm the loop starts pass 2 with a zero integral and pulls in over the
first 250 to 350 symbols, where the error of 64-symbol blocks is -23 to
-28 dB. After the pull-in every block is below -40 dB across every wrap of the
phase. ``fl_tim`` gives -34.0 and -32.5 dB on the same samples, so the miss
comes from the pull-in and not from the interpolator. The EVM target is stated
at 200 ppm, and the specification sets no limit on the clock offset other than
the integral bound. The top-level checks cover EVM but not the timing-error trace,
which ``measure_fl_timing.py`` follows at ratios above 2 at every 0.3125 Msym/s
point of the grid (10 to 54 on-time advances of 5 samples per point).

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
   * - every modulation, rate and Z, every interleaver depth, decoded equal to the sent bits
     - ``sweep_qpsk``, ``sweep_8psk``, ``sweep_16apsk``
   * - every codeword at the iteration limit at 20 Msym/s, eight Z = 32 codewords in flight
     - ``throughput``, ``throughput_long``
   * - decoder throughput at the limit of 16 iterations, every Z
     - ``ldpc_rate56_z32``, ``ldpc_rate56_z64``, ``ldpc_rate56_z128``
   * - decoder throughput at the largest iteration limits that keep up at 20 Msym/s, every rate
     - ``ldpc_limit_rate12_16apsk_z32``, ``ldpc_limit_rate12_16apsk_z128``, ``ldpc_limit_rate12_8psk_z32``, ``ldpc_limit_rate12_qpsk_z32``, ``ldpc_limit_rate23_16apsk_z32``, ``ldpc_limit_rate23_8psk_z32``, ``ldpc_limit_rate34_16apsk_z32``, ``ldpc_limit_rate34_8psk_z32``, ``ldpc_limit_rate56_16apsk_z32``, ``ldpc_limit_rate56_16apsk_z128``, ``ldpc_limit_rate56_8psk_z32``
   * - decoder at high Es/N0 with most channel LLRs at their limit, no codeword decoded wrong
     - ``ldpc_high_snr``
   * - slow then fast and fast then slow at the 8-symbol guard
     - ``guard_rates``
   * - input clipped at full scale through every CIC ratio and halfband count in use
     - ``saturated``
   * - Farrow ratio just below 2
     - ``farrow_max``
   * - estimates against the channel at timing phases across the symbol and at every modulation
     - ``carrier_offsets``, ``farrow_max``, ``apsk_ring_high``, ``apsk_ring_low``
   * - 6 dB level step between back-to-back bursts
     - ``apsk_levels``
   * - carrier offset of 5 % of the symbol rate
     - ``carrier_offsets``
   * - 16APSK ring ratio other than the reset value
     - ``apsk_ring_high``, ``apsk_ring_low``
   * - phase and frequency step within a burst
     - ``pll_step``
   * - burst truncated inside its data, TRUNC
     - ``trunc_burst``
   * - queue full, a push refused for room, an illegal push
     - ``ctl_registers``
   * - late pop after a sync past queued descriptors
     - ``ctl_sync_late``
   * - soft reset and ``rst_n`` with a burst active, ABORT record
     - ``ctl_resets``
   * - APB wait states and queue load latency
     - ``apb_wait_push``, ``apb_wait_desc9``, ``apb_wait_full``, ``apb_wait_late``

Coverage
--------

Every Verilator bench of ``make test`` and ``make regress`` is built with
``--coverage-line`` and ``--coverage-user``: the top-level and decoder benches
of ``run.py`` and the timing, acquisition and deinterleaver unit benches. Each
Verilator run writes its own data file, ``test/coverage/<test>.dat`` for
``run.py`` and ``<test>.dat`` beside the bench build (``front/acq-verilator``
for example) for the unit benches. The unit scripts pass no coverage plusarg,
so the small module ``dv/tests/hhb_cov_file.sv`` is bound into their benches
and names the file from ``+test``. It removes an old file of that name at the
start of the run, so a run that ends early leaves no data behind. Icarus runs
are not instrumented, and neither are the benches that the FER script and the
mutant runner build through ``run.py``. The timing measurement builds its bench
through ``unit_front.py``, so it is instrumented, but its data is not merged.

The instrumented C++ is compiled at ``-O1`` (``OPT_FAST``) instead of the
default ``-Os``, because GCC at ``-Os`` spent more than six CPU minutes on
single files of the hub bench once the coverage counters were added. At
``-O1`` the same file took 21 s. The unit scripts leave ``OPT_FAST`` alone when
``MAKEFLAGS`` already sets it, as the mutant runner does.

``make coverage`` runs no simulation. ``dv/tests/coverage_report.py`` lists,
from the case files, every Verilator run that ``make test`` makes (``make
regress`` with ``--all``) and fails unless each one has its log and a data file
newer than every file of ``rtl/``, ``rtl/gen/``, ``dv/checkers/``, ``dv/tb/``
and ``dv/models/``. So ``make test`` must run first, in the same build folder,
and a run with ``--case`` or ``--sim icarus`` alone does not produce a complete
set. The script merges the data files with ``verilator_coverage`` and writes
``merged.dat``, the annotated sources, an lcov ``coverage.info`` and the list
of points never hit (``uncovered.txt``) into ``coverage`` of the build folder.

Only points in files under ``rtl/`` count, including the included tables. A
line is a statement block (Verilator type ``line``) and a branch an arm of an
``if``, ``?:`` or ``case`` (type ``branch``). Each point is counted once, as hit
when any instance in either build and any run hit it. The script prints lines
and branches per unit, with ``hhb_fifo``, the RAM wrappers and ``hhb_top`` as
wrappers, the totals, and the hit count of every cover property of the
checkers.

The target fails when either total is below 90 %, when a cover point of the
test plan is not hit, and when a step cannot run: a missing tool, log or data
file, a data file older than the sources, an unparsed line in a data file, a
coverage point of another type, or a waiver that no longer matches its line or
any point. A cover point of the test plan is hit when at least one of its cases
passed (a ``PASS`` line and no error in its log) and every cover property
listed for it below counted at least once. The other points are scenarios,
which the case's own checks decide. Cover properties of the checkers outside
this table are printed with their counts and do not fail the target.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Cover properties
   * - burst cut by the next start, EOB and SOB in one cycle
     - ``hhb_ctl_chk`` ``c_cut_burst``
   * - late pop while a burst is active, status in push order
     - ``hhb_ctl_chk`` ``c_late_pop``
   * - m_axis stalled for longer than a burst's output
     - ``hhb_out_chk`` ``c_stall``
   * - no unique word in the search window, no hang
     - ``hhb_acq_chk`` ``c_not_found``
   * - pass 1 ended by EOP, not-found answer at the end of pass 1
     - ``hhb_acq_chk`` ``c_eop_not_found``, ``hhb_tim_chk`` ``cover_eop``
   * - pass 1 cut short by the answer, SOR before the last pass-1 sample
     - ``hhb_acq_chk`` ``c_found``, ``hhb_tim_chk`` ``cover_replay``
   * - burst truncated inside its data, TRUNC
     - ``hhb_trk_chk``, the record with ``RES_TRUNC``
   * - queue full, a push refused for room, an illegal push
     - ``hhb_ctl_chk`` ``c_queue_full``
   * - soft reset and ``rst_n`` with a burst active, ABORT record
     - ``hhb_out_chk`` ``c_abort``

Waivers are kept in ``dv/tests/coverage_waivers.txt``, one per line as
``file | lines | text | reason``, where the text must still stand on the first
line. A point is waived only when no legal input can reach it. The waivers are
of four kinds: the default arm of a table whose items already list every value
its callers can give, a table entry for a setting that the specification never
lets through (a one-symbol unique word is never found), the default of a state
machine whose register only takes named states, and constant functions of the
RAM wrappers that run only during elaboration. Code that is merely hard to
reach is not waived, and neither is logic of a feature that the tests do not
use.

Seven cases exist for coverage. They are short and run in Verilator only.

.. list-table::
   :header-rows: 1

   * - Case
     - Bench
     - Covers
   * - ``cov_uw_lengths``
     - acquisition
     - one 20 Msym/s burst for each unique-word length from 1 to 128 that no other case uses, each cut a few symbols past its window, with random ready and valid
   * - ``cov_cic_ratios``
     - top level, hub
     - one burst at each CIC ratio that no other case uses (3, 5, 6, 7 and 9 to 14), every modulation, ``UW_THRESHOLD`` of 0.4375 and a write to ``CNT_OVF``, every codeword decoded
   * - ``cov_acq_edges``
     - acquisition
     - two bursts of two codewords and one codeword (Z = 64, QPSK) at 10 % ready, so the symbol FIFO fills, and four bursts whose samples end with the last sample that their search needs (unique words of 16, 32, 64 and 128 symbols)
   * - ``cov_eop_found``
     - top level, hub
     - two bursts whose samples end with the last sample that their search needs, so ``hhb_tim`` sends the EOP before the found answer arrives, then a normal burst
   * - ``cov_push_pop``
     - top level, hub
     - eight empty bursts, each followed by one whose ``PUSH`` is accessed 2 lines before to 5 lines after the start line of the first, so that one push falls in the cycle of a pop, then a normal burst
   * - ``cov_result_queues``
     - top level, hub
     - 17 empty bursts while ``m_axis`` is held for 25,000 cycles, so both result-record FIFOs of ``hhb_out`` fill and ``hhb_trk`` holds its record, then a normal burst
   * - ``cov_trk_held``
     - top level, hub, soft
     - 20 empty bursts and a data burst while ``m_axis`` is held for 25,000 cycles, with the input running 15,000 samples past the hold so that refused starts are popped late. Every burst after the first may lose samples or start late (``ovf_window``)
   * - ``cov_rsmp_flush``
     - top level, hub
     - two pairs of bursts at R = 16, each pair a burst that ends by its length and a burst of 30 or 12 samples that starts 8 or 2 samples later and ends while the shadow copy still finishes the first, then a normal burst

The figures below come from one run of ``make test`` with ``JOBS=6``, made when
it still ran every case as ``make regress`` does now, followed by ``make
coverage`` on an 8-core machine. All 120 Verilator runs wrote a data file. The
known issues ``apb_wait_close_starts`` and ``ver_pll_step_8psk`` failed their
checks, and their coverage is not counted. Every cover point of the test plan
was hit. The 16 waivers take out 25 lines and 66 branches.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``hhb_ctl``
     - 136 of 136, 100 %
     - 132 of 136, 97.1 %
   * - ``hhb_rsmp``
     - 199 of 201, 99.0 %
     - 129 of 131, 98.5 %
   * - ``hhb_tim``
     - 118 of 123, 95.9 %
     - 181 of 189, 95.8 %
   * - ``hhb_acq``
     - 605 of 606, 99.8 %
     - 311 of 314, 99.0 %
   * - ``hhb_trk``
     - 399 of 399, 100 %
     - 154 of 155, 99.4 %
   * - ``hhb_dil``
     - 48 of 48, 100 %
     - 111 of 111, 100 %
   * - ``hhb_ldpc``
     - 464 of 464, 100 %
     - 179 of 181, 98.9 %
   * - ``hhb_out``
     - 36 of 38, 94.7 %
     - 62 of 63, 98.4 %
   * - wrappers
     - 3 of 3, 100 %
     - 14 of 14, 100 %
   * - total
     - 2,008 of 2,018, 99.5 %
     - 1,273 of 1,294, 98.4 %

The 31 points that were not hit and are not waived fall in the groups below.
``make coverage`` writes them one by one to ``uncovered.txt`` in its report
folder.

.. list-table::
   :header-rows: 1

   * - Unit
     - Points not hit
   * - ``hhb_acq``
     - saturation of the coarse frequency above +32767 and of the amplitude above 65535, and a peak at the first sample of the window with a negative correction
   * - ``hhb_ctl``
     - a push in the same cycle as a pop at queue levels 1 and 2, and the saturation of the event counters, which takes 2^32 events
   * - ``hhb_ldpc``
     - saturation of a burst's iteration total at 65535 and of its codeword count at 255. Neither can occur, because a burst holds at most 255 codewords of at most 32 iterations, but a waiver would also take out the arm of the same line that is hit
   * - ``hhb_out``
     - a soft reset while the output waits for a result record, and a flush of the LLR packer in the soft build
   * - ``hhb_rsmp``
     - an end of burst flushed in place, an end token left pending, and the sequencer waiting at an SOB
   * - ``hhb_tim``
     - saturation of the loop integrator and of the AGC gain at its minimum, and in the sequencer a first pass-2 fetch inside the buffer, an end marker without a start, an answer that arrives in the EOP state, and a wait for marker credit at the SOB and the SOR
   * - ``hhb_trk``
     - a result record held by ``m_res_ready``

The 13 cover properties of the checkers below had no hits in that run. The
five coverage cases added since reach seven of them. This was read from the
coverage data of those cases alone, each run once in Verilator. ``make test``
and ``make coverage`` were not run again, so the figures above do not include
them.

.. list-table::
   :header-rows: 1

   * - Checker
     - Cover property
     - Reached by, or why not
   * - ``hhb_acq_chk``
     - ``c_eop_found``
     - ``cov_eop_found`` (2 hits). The acquisition bench cannot reach it, because its input is the model's matched stream, which has an EOP only where every timing needs one.
   * - ``hhb_acq_chk``
     - ``c_fifo_full``
     - ``cov_acq_edges``
   * - ``hhb_ctl_chk``
     - ``c_push_and_pop``
     - ``cov_push_pop`` (1 hit)
   * - ``hhb_out_chk``
     - ``c_tres_full``, ``c_kres_full``
     - ``cov_result_queues``
   * - ``hhb_trk_chk``
     - result output held
     - ``cov_result_queues``
   * - ``hhb_trk_chk``
     - job output held
     - ``cov_trk_held``, soft build only (22,774 cycles in the coverage data of its run)
   * - ``hhb_rsmp_chk``
     - ``c_flush_in_place``
     - ``cov_rsmp_flush``
   * - ``hhb_out_chk``
     - ``c_back_to_back_status``
     - Cannot be reached. ``status_valid`` pulses when word 5 of a status record is accepted, and every record has six words, so two pulses are at least six cycles apart.
   * - ``hhb_out_chk``
     - ``c_wait_for_record``
     - Not reached. ``hhb_tim`` pushes a burst's record when the burst's EOB leaves it, and that EOB still has to pass ``hhb_acq``, ``hhb_trk`` and ``hhb_dil`` before ``hhb_out`` can begin the status record, so the record is always queued first. Only a bench of ``hhb_out`` alone could reach it, and there is none.
   * - ``hhb_rsmp_chk``
     - ``c_job_held``
     - Cannot be reached. ``hhb_rsmp`` takes a job only while the job queue of ``hhb_tim`` has room, and that room shrinks only at a transfer from ``hhb_rsmp``, so every job is transferred in the first cycle it is offered (`Front end`, section Jobs).
   * - ``hhb_rsmp_chk``
     - ``c_sob_waits``
     - Not reached. The front-end chapter does not describe the sequencer state it watches, so no case could be derived from the specification.
   * - ``hhb_trk_chk``
     - end of burst held
     - Not reached. It needs a later burst's EOB to reach the head of the output queue of ``hhb_trk`` while its record is held. In ``cov_result_queues`` the result FIFOs of ``hhb_out`` fill first, and in ``cov_trk_held`` the held output fills the burst buffer of ``hhb_tim`` or the job queues first, which `Output` (section Holding m_axis) predicts.

Coverage costs little in ``make test``. The hub top-level bench built and
ran ``short_qpsk``, ``cut_burst`` and ``ctl_registers`` in 649 s and 487 CPU
seconds instrumented against 721 s and 425 CPU seconds plain, with both builds
started together on the same machine. The instrumented build is faster in wall
time because of ``-O1``. A simulation takes about four times the CPU time of a
plain one plus about 0.6 s of start-up (1.05 s against 0.21 s for
``short_qpsk``). The 72 instrumented Verilator runs of ``make test`` took 265
CPU seconds together, the longest ``throughput`` with 22 s. The whole
``make test`` with ``JOBS=3`` took 49 minutes (3,058 CPU seconds) at a load
average between 6 and 45 on 8 cores, and ``make coverage`` takes 10 s. The two
coverage cases add about two minutes, most of it vector generation
(``cov_cic_ratios`` simulates for 12 CPU seconds, ``cov_uw_lengths`` for
0.7 s).

Mutants
-------

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs. Each is a
one-line fault in the RTL, given as the old and the new text of one line, with
the test that must catch it and a note. ``dv/mutants/draw.py`` drew the lines
once with ``shuf`` from a fixed random source, 15 in control logic and 15 in
datapath logic, at most three per unit and class, and took each fault from a
fixed ordered list of operators. The table was committed before any run. A row
leaves the table only when its mutant does not build or its line is gone, and
is then listed in ``dv/mutants/removed.tsv`` with the reason, so that its number
is never used again. Later draws only add rows (``draw.py --add N``). They first
even out the control and datapath counts and then take lines from the units
with the fewest rows of that class.

The test of each row is the cheapest existing test that fails on the mutant,
and it is always a case of ``make test``. A unit bench is cheaper than the
decoder bench, which is cheaper than the top-level bench, and for one bench the
case with fewer simulated cycles is cheaper. The test column takes one of three
forms.

.. list-table::
   :header-rows: 1

   * - Form
     - Test
   * - ``case:sim:build``
     - a case of ``dv/tests/run.py`` (top-level or decoder bench) in build ``hub`` or ``soft``
   * - ``case:sim:unit``
     - a case of ``dv/tests/unit_front.py`` on the unit bench ``tim`` or ``acq``
   * - ``equiv:top:nets``
     - no test, the mutant is proved equivalent to the design in module ``top`` with Yosys ``equiv_make``, ``equiv_simple`` and ``equiv_induct``, the listed nets (the mutated net and its aliases) left unmatched

A row may instead be marked ``waived`` with its reason in the note. At most two
rows of the table can be waived, and ``make mutants`` fails on a third. A row
proved equivalent is not waived, because the proof shows that no test can kill
it.

``make mutants`` runs every row, or the rows of the units listed in
``MUTANT_UNITS``, with ``MUTANT_JOBS`` rows in parallel (``nproc`` by default).
It writes the vectors of every case that a row names once, from the unmutated
model, then copies the tree for each row, applies the row and compiles only the
bench that its test needs. The C++ of these builds is compiled without
optimization, because the builds take far longer than the runs. A row counts as
killed only when its test fails on its own checks, a bound checker or its cycle
watchdog. A build error, a crash of the runner, the wall-clock limit of 900 s
per run, or a case marked as a known issue is not a kill. Every row prints one
line, ``PASS`` when killed or proved equivalent, ``WAIVED`` when waived, or
``FAIL`` when it survived, was not killed, lost its line or failed its proof.
The run ends with ``N passed, N failed``, in which waived rows count in
neither.

``dv/mutants/run.py --try`` runs a list of tests in order on one build of each
mutant and stops at the first that fails. It is how the tests of the table
were chosen.

The results below come from the run of ``make mutants`` in ``.ci/run`` on this
revision, on an 8-core machine shared with layout runs, which ended with
``29 passed, 0 failed`` and M09 waived. Of the 30 rows, 26 are killed by their
test, M02, M16 and M32 are proved equivalent, and M09 is waived.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Class
     - Test
     - Result
   * - M01
     - acq
     - data
     - ``front_short:verilator:acq``
     - killed, bound checker (``a_eop_holds_input``)
   * - M02
     - ctl
     - data
     - ``equiv:hhb_ctl_gain``
     - proved equivalent
   * - M03
     - rsmp
     - control
     - ``short_qpsk:verilator:hub``
     - killed
   * - M04
     - acq
     - data
     - ``front_rates:verilator:acq``
     - killed, stream mismatch
   * - M05
     - ctl
     - control
     - ``short_qpsk:verilator:hub``
     - killed
   * - M06
     - rsmp
     - control
     - ``short_qpsk:verilator:hub``
     - killed
   * - M07
     - trk
     - data
     - ``apsk16_short:verilator:hub``
     - killed
   * - M08
     - ctl
     - control
     - ``ctl_registers:verilator:hub``
     - killed
   * - M09
     - ctl
     - control
     - ``waived``
     - waived
   * - M11
     - trk
     - data
     - ``apsk16_short:verilator:hub``
     - killed
   * - M12
     - acq
     - data
     - ``front_estimates:verilator:acq``
     - killed, stream mismatch
   * - M13
     - acq
     - control
     - ``front_rates:verilator:acq``
     - killed, stream mismatch
   * - M14
     - rsmp
     - control
     - ``short_qpsk:verilator:hub``
     - killed
   * - M15
     - tim
     - control
     - ``front_short:verilator:tim``
     - killed, bound checker (``job_tag_match``)
   * - M16
     - ctl
     - data
     - ``equiv:hhb_ctl_gain``
     - proved equivalent
   * - M17
     - acq
     - control
     - ``front_rates:verilator:acq``
     - killed, stream mismatch
   * - M19
     - tim
     - data
     - ``front_rates:verilator:tim``
     - killed, stream mismatch
   * - M20
     - rsmp
     - data
     - ``short_qpsk:verilator:hub``
     - killed
   * - M21
     - acq
     - control
     - ``front_short:verilator:acq``
     - killed, bound checker (``a_eop_unanswered``)
   * - M22
     - ctl
     - data
     - ``short_qpsk:verilator:hub``
     - killed
   * - M23
     - ldpc
     - data
     - ``ldpc_short:verilator:hub``
     - killed
   * - M24
     - rsmp
     - data
     - ``short_qpsk:verilator:hub``
     - killed
   * - M25
     - ldpc
     - data
     - ``ldpc_short:verilator:hub``
     - killed
   * - M27
     - dil
     - control
     - ``short_qpsk:verilator:hub``
     - killed
   * - M28
     - tim
     - control
     - ``front_short:verilator:tim``
     - killed, cycle watchdog
   * - M29
     - out
     - control
     - ``decoder_backlog_20:verilator:hub``
     - killed
   * - M30
     - tim
     - control
     - ``front_rates:verilator:tim``
     - killed, bound checker (``agc_change_room``)
   * - M31
     - ldpc
     - control
     - ``ldpc_short:verilator:hub``
     - killed
   * - M32
     - out
     - data
     - ``equiv:hhb_out_pack_soft``
     - proved equivalent
   * - M33
     - dil
     - data
     - ``short_qpsk:verilator:hub``
     - killed

M10 and M26 left the table because their mutants do not build. Both turn the
step of a loop header around, so the loop never ends, and draws now skip loop
headers. M18 left because its line was rewritten when the deinterleaver's
buffer moved into macros. M32 and M33 were drawn in their place
(``draw.py --add 2``), which keeps 15 control and 15 datapath rows.

Short notes on the rows that needed more than the first case:

* M01 clears the peak search state only when the reset and a burst start
  coincide, so neither clears it alone. The first burst after power-up still
  starts in the search state, so ``short_qpsk`` with its single burst passes.
  The second burst of any case finds the search already answered, which the
  bound checker of the acquisition bench flags on ``front_short``.
* M02, M16 and M32 are equivalent. M02 sets the divide select only in the idle
  state, in which no multiplier step starts. M16 and M32 widen a zero fill that
  the assignment truncates again.
* M07 (the sign of one inner-ring point in the demapper) and M11 (the outer-ring
  phase error of the PLL) act on 16APSK alone. ``apsk16_short`` (one 16APSK
  rate 2/3 burst at 20 Msym/s, Z = 32, 20 dB Es/N0) compares its demapper LLRs
  bit for bit and fails both.
* M08 inverts ``STATUS.QUEUE_FULL``. ``ctl_registers`` reads the queue fields
  after every push, and the control checker compares them on every read.
* M09 starts the multiplier busy after reset. Its counter then runs down once and
  gives a done pulse that both callers ignore, because no step has been issued,
  and every start reloads the counter. It is waived, because an induction proof
  on one gain engine did not conclude within 20 minutes.
* M12 moves the rounding constant of one Luise-Reggiannini term by one LSB of
  the term, which the frequency estimate absorbs unless the burst is weak.
  ``front_estimates`` on the acquisition bench holds bursts of 4 to 12 LSB rms
  with frequency offsets near 4 % of the symbol rate, where it shows.
* M29 keeps the OVF flag of the timing result out of the status record, so a
  burst shows OVF only when its job carries it. ``bp_hold_past_20`` does not
  kill it in either build, because each of its bursts with OVF had lost a
  sample before ``hhb_tim`` passed its job on. In ``decoder_backlog_20`` the
  last burst starts to lose samples while its job waits on the job port, and
  the job keeps the OVF bit of its first offered cycle (`Timing recovery`,
  section Jobs), so that burst's OVF comes from the result record alone. The
  output checker flags the missing flag, and the case also requires one record
  with OVF.

Runs
----

``make fer`` measured the receiver on 2,000 bursts per point under the
conditions of section FER target. The decoder bench was bit exact against
``fx_ldpc`` at every point, and every burst's unique word was found on both
sides.

.. list-table::
   :header-rows: 1

   * - Es/N0 (dB)
     - FER, receiver
     - FER, floating-point chain
     - Errors of ``fl_ldpc`` on the receiver's LLRs
   * - 5.00
     - 0.0420
     - 0.0430
     - 84
   * - 5.50
     - 0.0225
     - 0.0225
     - 45
   * - 6.00
     - 0.0135
     - 0.0140
     - 27
   * - 6.25
     - 0.0105
     - 0.0105
     - 21
   * - 6.50
     - 0.0075
     - 0.0070
     - 15
   * - 7.00
     - 0.0015
     - 0.0015
     - 3
   * - 8.00
     - 0
     - 0
     - 0

The receiver reaches FER 1e-2 at 6.29 dB and the floating-point chain at 6.28
dB, a gap of 0.01 dB, so the target is met. The floating-point decoder on the
receiver's own LLRs fails as often as the receiver, so neither the chain up to
the decoder input nor the decoder's arithmetic loses against double precision.
Both sides lose the same bursts below about 6 dB in the specified
synchronization, which is why the chain needs 6.28 dB against about 1.7 dB for
the decoder alone.

The decoder-alone measurement (``fer.py --decoder-only``, 2,000 bursts per
point, Verilator) gave the figures below.

.. list-table::
   :header-rows: 1

   * - Es/N0 (dB)
     - FER, RTL decoder
     - FER, floating-point decoder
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
     - 0
     - 0
   * - 2.25
     - 0
     - 0

The decoder alone needs 1.73 dB at FER 1e-2 against 1.71 dB for the
floating-point decoder, a gap of 0.02 dB. This is not the receiver figure of
the target.

``check_codes`` passes. In the run of ``.ci/run`` on this revision (a clean
clone, empty HOME, 8 cores shared with layout runs) ``check_tables.py`` found
all 9 generated tables equal to their generators, the runner reported 162
passing top-level, decoder-bench and code-check runs with no failure, the
timing and acquisition benches passed 13 runs and the deinterleaver bench 4,
``measure_timing.py`` passed its 14 figures, and the short decoder-alone FER
check passed. ``make coverage`` over those 172 runs gave 99.5 % of lines and
99.0 % of branches with 18 waivers, every test-plan cover point hit and five
checker cover properties not hit (section Cover points). The figures of
``make formal`` and ``make mutants`` are those of the README's table of
results.
``make regress`` was not run on this revision. On the revision before it
passed with the five known issues (``farrow_above_two`` and
``farrow_below_one`` in both builds, ``ver_pll_step_8psk``), as listed in
section CI and regression. In the passing cases every internal stream, job port and result
port matched the model bit for bit and every check held.

The decoder cases at the limit of 16 iterations gave the figures below
(``make test``, cases ``ldpc_rate56_z32`` to ``ldpc_rate56_z128``, rate 5/6,
Verilator), against the interval at which 16APSK codewords arrive at
20 Msym/s.

.. list-table::
   :header-rows: 1

   * - Z
     - Codewords
     - Cycles per codeword
     - Arrival interval
   * - 32
     - 64
     - 537.6
     - 768
   * - 64
     - 32
     - 1,058.4
     - 1,536
   * - 128
     - 16
     - 2,075.1
     - 3,072

The cases at the largest iteration limits of `Decoder` (section Cycle budget)
gave the figures below (``make test``, cases ``ldpc_limit_*``, Verilator).
Every codeword ran to the limit and every case passed. The bench offers the
beats of a codeword back to back, so a slot loads in about 24 cycles rather
than in the deinterleaver's drain time, and the cases do not exercise the
allowance of 616 cycles for loading, waiting and retirement.

.. list-table::
   :header-rows: 1

   * - Rate
     - Modulation
     - Z
     - Limit
     - Cycles per codeword
     - Arrival interval
   * - 1/2
     - 16APSK
     - 32
     - 13
     - 679.1
     - 768
   * - 1/2
     - 16APSK
     - 128
     - 13
     - 2,637.9
     - 3,072
   * - 1/2
     - 8PSK
     - 32
     - 18
     - 919.1
     - 1,024
   * - 1/2
     - QPSK
     - 32
     - 29
     - 1,447.1
     - 1,536
   * - 2/3
     - 16APSK
     - 32
     - 16
     - 683.3
     - 768
   * - 2/3
     - 8PSK
     - 32
     - 22
     - 921.8
     - 1,024
   * - 3/4
     - 16APSK
     - 32
     - 19
     - 699.8
     - 768
   * - 3/4
     - 8PSK
     - 32
     - 26
     - 941.3
     - 1,024
   * - 5/6
     - 16APSK
     - 32
     - 21
     - 692.6
     - 768
   * - 5/6
     - 16APSK
     - 128
     - 21
     - 2,680.1
     - 3,072
   * - 5/6
     - 8PSK
     - 32
     - 29
     - 940.6
     - 1,024

``throughput`` passes. Pass 2 of its fastest burst requests 699 interpolants
in 791 clocks and the burst buffer peaks at 390 of 1,024 samples; with the
widest search window (``throughput_search64``) the peak is 523 samples (``make regress``).
``ver_pll_step_8psk`` loses its codeword after the frequency step, as the
tracking chapter states for 8PSK at rate 3/4.

With the descriptor threshold of `Interface` (section Descriptor),
``uw_thr_desc``, ``ctl_registers``, ``ctl_resets``, ``no_uw``, ``ver_no_uw``,
``apb_wait_push`` and ``short_qpsk`` passed in Verilator in both builds,
``short_qpsk`` in Icarus in both builds, and ``cov_uw_lengths`` on the
acquisition bench. The rest of ``make test`` was not run again. With the
control unit of the revision before, ``uw_thr_desc`` fails at the first job and
``ctl_registers`` at the read-back of ``DESC4`` (hub build, Verilator).

The main path ``main_qpsk`` in the hub build also passed once in Icarus, outside
the suite, with ``run.py --case main_qpsk --sim icarus --build hub --all-sims``.
It takes about 15 minutes there, which is why the suite runs it in Verilator
only.
