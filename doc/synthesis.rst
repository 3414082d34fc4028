Synthesis
=========

The hub build is synthesized with Yosys for the IHP SG13G2 standard cells at
the slow corner (1.08 V, 125 °C) and timed with OpenSTA at 80 MHz. The
``make synth`` target runs both and writes its reports into
``$(BUILD_DIR)/synth``. It runs outside the per-landing CI. The layout (below)
keeps this SDC's budgets at the chip's ports.

Flow
----

Yosys reads the sources of ``rtl/hhb_hub.f`` with its slang front end
(``read_slang``) and the SRAM macros as black boxes from their liberty views.
The eight unit modules keep their boundaries, so that the statistics can be
given per unit, and everything below a unit is flattened. Generic synthesis
runs without ABC, then every memory that is left is listed. A writable memory
over 4,096 bits stops the run, because such a store must be built from macros
by its wrapper. Tables that elaborate into read-only memories become logic.
Adders are mapped to Kogge-Stone carry trees (the map of the OpenROAD flow)
and flip-flops from the liberty file. Only one cleanup pass runs on the gates
before ABC, because the full optimization loop removes a few flop bits per
round on about 900,000 gates and takes longer than the rest of the run. ABC
maps the logic for a 12.5 ns delay target with the default script less its SAT
sweeps, which are slow on the carry trees. The run fails if a memory, a latch
or an unmapped cell is left in the netlist.

The netlist is timed with the OpenSTA engine of OpenROAD. OpenROAD reads the LEF
and slow-corner liberty views of the standard cells and macros, the netlist and
``syn/hhb_top.sdc``. ``repair_design -pre_placement`` then buffers every net to
a fanout of 16 and a transition of 1 ns by gain, because the plain repair needs
cell locations and leaves flop outputs with several hundred loads before
placement. There are no wires. ``syn/summary.py`` checks that every report
and value is there and prints the cells, flops and macros per unit, the macro
list, the area and the worst paths with the unit of their endpoint. It fails
on a missing report, an unparsed path line, unit areas that do not add up to
the design area, and negative setup slack, after printing the paths.

``make synth SYNTH_TOP=hhb_rsmp`` runs the same flow on one unit as the top,
with the hub build's parameters, and writes its reports into
``$(BUILD_DIR)/synth_hhb_rsmp``. The port delays of the SDC then apply to the
unit's ports, so a path between two units is timed with 3.75 ns at each end
and is pessimistic. The figures given below come from the full run.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``syn/synth.tcl``
     - Yosys script, arguments build, file list and output folder
   * - ``syn/hhb_top.sdc``
     - clock, port delays and timing exceptions
   * - ``syn/sta.tcl``
     - OpenROAD script (buffering and timing), reads ``SYNTH_DIR``
   * - ``syn/read_netlist.tcl``
     - cells, SRAM macros and netlist at the slow corner, for ``sta.tcl`` and ``ports.tcl``
   * - ``syn/summary.py``
     - report checks and summary
   * - ``syn/elab.tcl``
     - elaboration check of ``make elab``

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
     - Reason
   * - clock ``clk``
     - 12.5 ns
     - the channelizer's sample rate of 80 MHz
   * - input and output delay, maximum
     - 3.75 ns (30 % of the period)
     - the neighbours on the die launch and capture in registers on the same clock, and the rest of the period is left to their clock-to-output time and the wiring
   * - input and output delay, minimum
     - 0.5 ns
     - the shortest path in the neighbouring block
   * - input drive, output load
     - ``sg13g2_buf_4``, 6 fF
     - a buffered port and about two cell inputs
   * - false path from ``rst_n`` and from ``soft_rst_reg`` (from the ``soft_rst`` input in a run of one unit)
     - none
     - both resets reach every unit unbuffered until placement, so only data paths are timed before placement

The clock is ideal, without uncertainty, and there are no wires, so the slack
given here is an upper bound of the slack after layout.

RAM macros
----------

Every RAM sits behind one of three wrappers, ``hhb_ram_1p`` (one read-write
port), ``hhb_ram_2p`` (one write port, one read port) and ``hhb_ram_dp`` (two
read-write ports). A wrapper of 4,096 bits or less is built from flops. A
larger one is built from SG13G2 SRAM macros, 1P macros for ``hhb_ram_1p`` and
2P macros for the other two. Every wrapper reads one cycle after the address
and writes through a bit mask, so only macro shapes with a bit mask are used
unless a 2P wrapper sets ``FULL_WORD``.

.. list-table::
   :header-rows: 1

   * - Kind
     - Shapes (words x bits)
   * - 2P
     - 256 x 8, 16, 32; 512 x 8, 16, 32; 1024 x 16, 32
   * - 1P
     - 64 x 64; 256 x 8, 16, 32, 48, 64; 512 x 8, 16, 32, 64; 1024 x 8, 16, 32, 64; 2048 x 64; 4096 x 8, 16

The 2P shapes 64 x 32 and 64 x 22 and the 1P shape 8192 x 32 have no bit mask.
The 2P wrappers admit the two 2P shapes only with the ``FULL_WORD`` parameter,
for stores that are always written whole (the decoder's q buffers), and the 1P
shape is not used. The decoder's job store is the one store that instantiates
``hhb_sram_2p`` itself, for one 2P 64 x 32 macro. Two 1P 4096 x 16 macros also
hold 8192 x 32 in less area.

The wrapper chooses the macro depth that gives the least total macro area. At
that depth the word is split into columns, each the widest shape, and the last
one the narrowest shape that covers the remaining bits. Columns are placed side
by side for the width, and rows of columns are stacked for the depth. The row
is chosen by the upper address bits, and the output multiplexer follows the
row of the last read, because a macro holds its output until its next read.
Unused data bits are tied low.

The macro instances are in the adapters ``hhb_sram_1p`` and ``hhb_sram_2p``,
one macro each. An adapter ties ``A_DLY`` and ``B_DLY`` to 1 and the BIST
inputs low, and holds the read enable low during a write, so the output keeps
the last word read as the flop version does. ``hhb_ram_2p`` uses port A of its
macros for writes and port B for reads.

The 2P macro has no conflict handling. A read of a word that the other port
writes in the same cycle is undefined, and so are two writes of one word.
Behavioral models of every macro shape listed above are in ``dv/models``, with
the ports of the PDK's views. They are part of the simulation and lint source
lists, never of synthesis. The 2P model returns X for the written bits on a
conflicting read and prints the first conflict of every instance. The short
and main top-level cases, back-to-back bursts and the unit benches of timing
and acquisition pass through the macro models.

Results
-------

The figures below were measured by ``make synth`` on the hub build at the slow
corner, at the start of the area work, after each of its two reworks, and after
the changes that fit the units for hardening (registered block boundaries, the
reset split of every unit and the split of ``hhb_tim`` and ``hhb_acq`` into
blocks). The first rework folded the symmetric filters, shared the multipliers
of the estimator, the detector, the AGC, the demapper and the gain calculator,
and trimmed the job records. The second removed the resets of datapath
registers that no output reads before they are written, shared the tracking
unit's multipliers over the two clocks of a symbol, rebuilt the decoder's
rotators per lane group and narrowed its job store to four words a job. Cells
and area are counted in the Yosys netlist, before the buffers of
``repair_design``. A unit's figures include its flop-built stores. Flops and
cell area are those of this revision's run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at start
     - Cells, first rework
     - Cells, second rework
     - Cells, fit for hardening
     - Cells, this revision
     - Flops
     - Cell area (um²)
   * - ``hhb_ctl``
     - 29,599
     - 20,280
     - 20,321
     - 20,214
     - 20,173
     - 3,200
     - 318,604
   * - ``hhb_rsmp``
     - 52,890
     - 36,044
     - 36,039
     - 35,943
     - 36,790
     - 4,911
     - 575,871
   * - ``hhb_tim``
     - 151,451
     - 107,888
     - 106,972
     - 106,860
     - 107,025
     - 10,761
     - 1,575,105
   * - ``hhb_acq``
     - 230,090
     - 196,638
     - 166,228
     - 169,549
     - 169,241
     - 22,020
     - 2,576,160
   * - ``hhb_trk``
     - 70,907
     - 53,540
     - 47,044
     - 47,445
     - 47,409
     - 4,935
     - 673,898
   * - ``hhb_dil``
     - 5,989
     - 6,020
     - 5,981
     - 5,978
     - 5,981
     - 1,605
     - 130,050
   * - ``hhb_ldpc``
     - 131,883
     - 127,863
     - 111,443
     - 112,913
     - 113,332
     - 23,340
     - 2,250,285
   * - ``hhb_out``
     - 3,945
     - 3,945
     - 3,920
     - 3,944
     - 3,944
     - 1,033
     - 85,968
   * - total
     - 678,806
     - 552,218
     - 497,948
     - 502,846
     - 503,895
     - 71,805
     - 8,185,942

The hub takes 503,895 cells against the target of 480,000, so the target is
missed after two reworks. The block fit added 4,898 cells, most of them the
new boundary registers of the decoder groups and the tracking unit and the
remapping of the correlator's gates when its tap chains became modules of
their own. The blocks that hold it up are the correlator of
``hhb_acq`` (114,207 cells in a run of its own, its 127 transposed taps of 25
to 31 bits in I and Q, which pass 1 must update at one sample per clock to keep
up with back-to-back bursts at 20 Msym/s), the Farrow power-term multipliers of
``hhb_tim``, which serve one interpolant per clock, and the decoder's four lane
groups. Registering the products of the interpolator, the AGC loop, the droop
FIR and the fine gain added 208 flops. Tap adders written as 4-bit slices took
9,007 further cells out of the correlator, but grew its Verilator model about
27 times and were not kept. The total area is 14.18 mm², of which the standard
cells take 8.19 mm² and the 94 macros 5.99 mm².

.. list-table::
   :header-rows: 1

   * - Macro
     - Count
     - Area (um²)
   * - 1P 256 x 48
     - 4
     - 283,400
   * - 1P 64 x 64
     - 32
     - 1,615,652
   * - 2P 1024 x 32
     - 1
     - 264,167
   * - 2P 256 x 32
     - 17
     - 1,636,533
   * - 2P 256 x 8
     - 1
     - 38,148
   * - 2P 512 x 32
     - 1
     - 150,650
   * - 2P 512 x 8
     - 1
     - 57,397
   * - 2P 64 x 32 (no bit mask)
     - 37
     - 1,946,973

The worst setup slack is +1.91 ns, with no failing endpoint. The 10 worst
endpoints are in ``hhb_acq``, between +1.91 ns and +2.60 ns, and all run
from the unique-word length of the job record (``pair_delay_reg``) through the
estimator's lag sum into its hold registers (``u_est.hold_b_re_reg``,
``u_est.hold_b_im_reg``).

The per-unit runs (``make synth SYNTH_TOP=<unit>``) time each unit with 3.75 ns
at each port and gave these worst slacks after the rework: ``hhb_ctl`` +2.36
ns, ``hhb_rsmp`` +4.14 ns, ``hhb_tim`` +3.87 ns, ``hhb_acq`` +1.59 ns,
``hhb_trk`` +3.80 ns.

Datapath resets and multiplier sharing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table below compares per-unit runs (``make synth SYNTH_TOP=<unit>``)
before and after the following changes. The integrators of both CIC copies in
``hhb_rsmp`` and the matched-filter delay line of ``hhb_tim`` have no reset,
because no output reads them before a start, a load or a refill overwrites
them. ``hhb_trk`` shares its normalization, loop-gain and derotation
multipliers over the two clocks of a symbol, and its demapper holds the
ring-scaled symbol, the metrics and the bit differences in the widths of their
range (`Tracking and demapping`, section Metrics). In the Farrow interpolator
and the tracking datapath only the valids were reset already. The combs, the
droop FIR and the halfbands keep their clear between bursts, which the
specification requires. The hub figures above include these changes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells before
     - Cells after
     - Flops before
     - Flops after
     - Cell area before (um²)
     - Cell area after (um²)
     - Worst slack before (ns)
     - Worst slack after (ns)
   * - ``hhb_rsmp``
     - 36,149
     - 35,854
     - 4,777
     - 4,777
     - 564,755
     - 563,450
     - +4.33
     - +3.86
   * - ``hhb_tim``
     - 107,607
     - 107,385
     - 10,725
     - 10,725
     - 1,572,311
     - 1,576,241
     - +3.55
     - +3.87
   * - ``hhb_trk``
     - 53,425
     - 47,001
     - 5,060
     - 4,927
     - 742,499
     - 671,788
     - +3.80
     - +3.77

The three units lose 6,941 cells together. The removed resets covered 448
flops in ``hhb_rsmp`` and 800 in ``hhb_tim``. The cell area of ``hhb_tim``
rose by 0.25 % while its cell count fell. ``hhb_tim`` stays above
the layout's limit of about 100,000 cells for one hardened block.

The run does not cover placement, routing, wire parasitics, the clock tree,
hold timing, the fast corner or the timing of the two resets.

``hhb_acq`` was reworked again after that run, and the table below gives its
own runs before and after (``make synth SYNTH_TOP=hhb_acq``, and
``SYNTH_TOP=hhb_acq_corr`` for the correlator alone, both timed with 3.75 ns at
each port). The correlator taps are no longer reset or cleared (`Acquisition`,
section Pass 1, correlator), and the estimator's symbol history is no longer
cleared. No width changed, so the acquisition tables of ``make measure`` are
unchanged.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Flops
     - Cell area (um²)
     - Worst slack (ns)
   * - ``hhb_acq`` before
     - 196,800
     - 22,054
     - 2,720,765
     - +1.85
   * - ``hhb_acq`` after
     - 166,325
     - 22,019
     - 2,572,107
     - +1.86
   * - ``hhb_acq_corr`` before
     - 132,462
     - 16,085
     - 1,911,706
     - +3.03
   * - ``hhb_acq_corr`` after
     - 114,207
     - 16,086
     - 1,791,335
     - +2.90

Removing the reset and clear of the taps saved 18,255 cells in the run of the
correlator, and the run of the unit shrank by 30,475 cells. Its worst paths
are still those from the unique-word length into the estimator's lag sum. The correlator is
still over the limit of about 100,000 cells for a hardened block. Its 16,086
flops follow from the word length and the widths (two registers per tap and
component), and each keeps a hold multiplexer, because pass 1 can deliver a
sample in any clock and the flow uses no clock gates. Writing the tap adders as
four-bit slices with a rippled carry, instead of one sum that the flow's carry
map turns into a prefix adder, took 9,007 cells more off the correlator at
+1.64 ns. It was not kept, because Verilator then generates about 27 times the
C++ code for the correlator (``verilator --cc`` of ``hhb_acq_corr`` alone),
which every bench build of the hub would have to compile.

Stores
------

Every store of more than 64 bits in the hub build is listed below by its
instance path in the elaborated design. The soft build contains the same
stores except those below ``g_hub.u_ldpc``. Arrays that are pipeline registers,
tap lines or constant tables are not stores and are not listed. A store of
more than 4,096 bits is built from SRAM macros through the RAM wrappers and a
smaller one from flops, with the decoder's job store as the one exception.
Words x bits is the size of one instance as the RTL declares it, and Built
from gives the macros of one instance.

.. list-table::
   :header-rows: 1

   * - Instance
     - Words x bits
     - Count
     - Total bits
     - Built from
     - Reason
   * - ``u_tim.u_buf.u_ram``
     - 1,024 x 32
     - 1
     - 32,768
     - 2P 1024x32
     - sample buffer
   * - ``u_acq.u_sym_fifo.u_ram``
     - 512 x 33
     - 1
     - 16,896
     - 2P 512x32, 2P 512x8
     - symbol FIFO
   * - ``u_rsmp.u_data_fifo.u_ram``
     - 128 x 60
     - 1
     - 7,680
     - 2 2P 256x32
     - output queue, half the depth unused because no 2P shape with a mask is shallower
   * - ``u_acq.u_corr.u_delay``
     - 256 x 25
     - 1
     - 6,400
     - 2P 256x32
     - correlator delay line
   * - ``u_acq.u_est.u_buffer``
     - 128 x 36
     - 1
     - 4,608
     - 2P 256x32, 2P 256x8
     - unique-word buffer, half the depth unused
   * - ``u_dil.u_buf.g_half[*].g_bank[*].u_ram``
     - 256 x 48
     - 4
     - 49,152
     - 1P 256x48
     - the deinterleaver's double buffer (`Deinterleaver`, section Storage)
   * - ``g_hub.u_ldpc.u_core.g_group[*].u_group.g_post[*].u_post``
     - 64 x 256 (24 used)
     - 8
     - 131,072
     - 4 1P 64x64
     - posteriors of one slot (`Decoder`, section Memories)
   * - ``g_hub.u_ldpc.u_core.g_group[*].u_group.u_signs``
     - 256 x 32 (176 used)
     - 4
     - 32,768
     - 2P 256x32
     - message signs per edge
   * - ``g_hub.u_ldpc.u_core.g_group[*].u_group.u_minima``
     - 256 x 64 (240 used)
     - 4
     - 65,536
     - 2 2P 256x32
     - minima records read over ten cycles
   * - ``g_hub.u_ldpc.u_core.g_group[*].u_group.u_cnu.u_qbuf``
     - 64 x 288 (48 used)
     - 4
     - 73,728
     - 9 2P 64x32
     - always written whole, so the wrapper's ``FULL_WORD`` option admits the unmasked shape
   * - ``u_ctl.u_queue.u_ram``
     - 256 x 32 (160 used)
     - 1
     - 8,192
     - 2P 256x32
     - one descriptor word stored and one loaded per cycle, and three unmasked 64 x 32 would be larger
   * - ``g_hub.u_ldpc.u_job_held.u_ram``
     - 64 x 32
     - 1
     - 2,048
     - 2P 64x32
     - job store of four whole words per job, placed through ``hhb_sram_2p`` because one unmasked macro is smaller than 2,048 flops
   * - ``u_dil.u_drain.beat_data_reg``
     - 1 x 768
     - 1
     - 768
     - flops
     - output beat register
   * - ``u_ctl.u_queue.head_reg``, ``u_ctl.u_queue.next_reg``
     - 1 x 320
     - 2
     - 640
     - flops
     - head and next descriptor records
   * - ``u_tim.u_out_fifo``
     - 64 x 37
     - 1
     - 2,368
     - flops
     - output FIFO
   * - ``u_tim.u_job_fifo``
     - 4 x 369
     - 1
     - 1,476
     - flops
     - job queue
   * - ``u_trk.u_out_fifo``
     - 31 x 27
     - 1
     - 837
     - flops
     - output queue behind the port register ``beat_reg`` (27 bits), 32 beats in all
   * - ``u_acq.u_job_queue``, ``u_trk.u_job_fifo``
     - 2 x 238
     - 2
     - 952
     - flops
     - job queues
   * - ``g_hub.u_ldpc.u_retire_queue``
     - 32 x 18
     - 1
     - 576
     - flops
     - retirement queue
   * - ``u_tim.u_buf.u_mark_fifo``
     - 16 x 29
     - 1
     - 464
     - flops
     - marker FIFO
   * - ``u_rsmp.u_shadow_fifo``
     - 8 x 57
     - 1
     - 456
     - flops
     - output of the shadow integrators
   * - ``u_tim.u_agc.u_step_fifo``, ``u_tim.u_ted.u_step_fifo``
     - 16 x 26
     - 2
     - 832
     - flops
     - queued gain and timing steps
   * - ``g_hub.u_ldpc.u_out``
     - 3 x 131
     - 1
     - 393
     - flops
     - output queue
   * - ``u_ctl.u_regs.desc_reg``
     - 10 x 32
     - 1
     - 320
     - flops
     - descriptor staging words
   * - ``u_out.u_kres_fifo``, ``u_out.u_tres_fifo``
     - 16 x 17
     - 2
     - 544
     - flops
     - result FIFOs
   * - ``u_acq.u_est.hist_re_reg``, ``u_acq.u_est.hist_im_reg``
     - 8 x 18
     - 2
     - 288
     - flops
     - symbol history of the lag sums
   * - ``u_dil.job_slot_reg``
     - 2 x 134
     - 1
     - 268
     - flops
     - job slots
   * - ``g_hub.u_ldpc.u_job_in``
     - 2 x 129
     - 1
     - 258
     - flops
     - job input queue
   * - ``u_dil.u_event_fifo``
     - 4 x 38
     - 1
     - 152
     - flops
     - event queue
   * - ``u_tim.u_seq.u_prefetch``
     - 4 x 34
     - 1
     - 136
     - flops
     - read prefetch
   * - ``u_rsmp.u_data_fifo.slot_reg``
     - 2 x 60
     - 1
     - 120
     - flops
     - two-entry output buffer of the queue
   * - ``u_rsmp.u_cfg_fifo``
     - 4 x 23
     - 1
     - 92
     - flops
     - burst settings
   * - ``u_acq.u_sym_fifo.u_ahead``
     - 2 x 33
     - 1
     - 66
     - flops
     - symbol FIFO read-ahead

``dv/tests/check_stores.py``, which ``make test`` and ``make regress`` run,
elaborates both builds with slang and compares them with this table. It fails
if a row differs from the RTL in its words, bits, count or macros, if an array,
FIFO or RAM wrapper of more than 64 bits is missing from the table and is not
one of the pipeline registers and tap lines that the script names with their
reasons, or if the soft build holds a store that the hub build lacks. The used
depths in parentheses and the reasons are not checked. A register that is not
an array (``beat_data_reg``, ``head_reg`` and ``next_reg``) is checked for its
width only, so one missing from the table is not detected.

Layout
------

The hub build is laid out with the OpenROAD flow scripts on the ``ihp-sg13g2``
platform at 80 MHz, as hardened blocks. A flat run of the whole build (about
680,000 cells, 750,000 after buffering) cannot finish within a five-hour run,
because the flow routes about 30,000 cells an hour on 8 cores. Every unit is
therefore a block of its own, and a unit over about 100,000 cells is split at a
natural boundary, so that every run finishes in about four hours on 8 cores.

``make pnr`` lays out every block of ``blocks.txt``, children before their
parents, ``PNR_JOBS`` blocks at a time (2 by default) with ``PNR_CORES``
threads each (4 by default). Each run is in ``$(PNR_RUNS)/<block>``, by default
``build/pnr/<block>`` in the checkout, with its GDS in
``results/ihp-sg13g2/<block>/base/6_final.gds``. After the flow of a block the
target runs the KLayout DRC of its GDS, prints the figures of the run and
simulates its synthesized netlist (`Netlist simulation`_). It goes on after a
block fails, prints the figures of every block at the end, and fails if any
block fails. A parent whose child's flow stopped is not run, and fails.
``make pnr BLOCK=<block>`` lays out one block, a parent from the runs of its
children already in ``$(PNR_RUNS)``. The blocks of ``check_blocks.txt`` are laid
out only by name. A block fails, and the target names the check, if any of the
following holds:

* the flow stops before its end, or a report that the checks read is missing or
  has a line that cannot be parsed
* the worst setup or hold slack after extraction is negative at the slow or the
  fast corner
* the detailed router leaves a DRC violation
* a net is not routed
* the KLayout deck reports a violation of any rule other than the minimum global
  densities below, leaving out the macro pin markers that are waived below
* the netlist simulation of the block fails

The minimum global densities of Activ, GatPoly, Metal1 to Metal5, TopMetal1 and
TopMetal2 (rules ``AFil.g``, ``GFil.g``, ``M1.j`` to ``M5.j``, ``TM1.c`` and
``TM2.c``) are left to chip level, and ``figures.py`` holds their list. These
rules take the density over the whole die, so a block's own figure does not
decide them. The fill of the assembled chip covers the channels between the
blocks as well, and is what must reach them. Every other rule of the deck
applies to a block as it does to the chip.

One rule is waived inside the SRAM macros. Every single-port SRAM macro of the
PDK carries Metal1 pin boxes whose edges lie 1 nm off the 5 nm grid, and rule
``metal1_pin_Offgrid`` marks each of their corners. For
``RM_IHPSG13_1P_256x48_c2_bm_bist`` these are 192 boxes of its bit-line driver
cell and 768 markers. The two-port macros have none. A marker of that rule is
waived when all its corners lie inside the bounding box of a placed macro that
``blocks.txt`` lists for the block or for one of its children. A marker of that
rule elsewhere, and every marker of another rule, still fails. ``drc.py`` and
``figures.py`` print the number of waived markers in every run.
``syn/pnr/figures_test.py`` tests the waiver on made-up reports and layouts,
and ``make test`` and ``make regress`` run it.

``drc.py`` fails on the KLayout check and ``figures.py`` on every check, so
``make pnr`` runs both and prints the figures of a run that fails. The slacks
come from ``6_corners.rpt``, which ``corners.tcl`` writes after extraction with
the worst setup and hold slack at each corner, and the router's violations from
the flow's metrics of detailed routing. The flow's metrics carry no count of
unrouted nets. The flow itself stops after detailed routing if a net is not
routed, and ``figures.py`` counts the nets of the final DEF that have two or
more pins and no wiring. ``figures.py`` also fails a run whose final report
(``6_report.json``) counts a max-slew or max-capacitance violation, because a
run whose repair steps were skipped can meet its slacks on slews that lie
outside the cell and macro tables.

``make gls BLOCK=<block>`` runs the netlist simulation of one block again from
its run. Neither target is part of the per-landing CI.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``syn/pnr/config.mk``
     - flow settings of every block, reads its row of ``blocks.txt``
   * - ``syn/pnr/blocks.txt``
     - top module, die size, macros, chip-boundary ports and macro arrangement of each block
   * - ``syn/pnr/block.sdc``
     - clock and port budgets of every block
   * - ``syn/pnr/pdn.tcl``
     - power grid of the standard cells and the macros
   * - ``syn/pnr/fill.json``
     - metal fill rules of a block
   * - ``syn/pnr/macros.tcl``
     - placement of the SRAM macros in a block with two or more
   * - ``syn/pnr/io.tcl``
     - pin group of the reset inputs and the outputs they reach
   * - ``syn/pnr/corners.tcl``
     - slack per corner after extraction, run at the end of the flow
   * - ``syn/pnr/drc.py``
     - pin layer copy and KLayout DRC with the PDK's deck, fails on a violation outside the chip-level rules and the macro pin waiver
   * - ``syn/pnr/figures.py``
     - figures and checks of one or more runs, from the flow's and KLayout's reports, the list of chip-level rules and the macro pin waiver
   * - ``syn/pnr/figures_test.py``
     - unit tests of the macro pin waiver
   * - ``syn/pnr/gls.py``
     - netlist simulation of a block in an existing testbench

Partition
~~~~~~~~~

The cells below are those of ``make synth`` for the unit.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Macros
     - Boundary
   * - ``hhb_out``
     - 3,945
     - none
     - the unit
   * - ``hhb_dil``
     - 8,041
     - four 1P 256 x 48
     - the unit
   * - ``hhb_ctl``
     - 29,599
     - one 2P 256 x 32
     - the unit
   * - ``hhb_ldpc_group``, four instances
     - 21,297 each
     - eight 1P 64 x 64, three 2P 256 x 32, nine 2P 64 x 32
     - one lane group of the decoder (`Decoder`, section Lane groups and slots)
   * - ``hhb_ldpc`` without its groups
     - about 26,500
     - one 2P 64 x 32 and the four group blocks
     - the rest of the decoder, 111,735 cells of ``make synth SYNTH_TOP=hhb_ldpc`` less the four groups
   * - ``hhb_rsmp``
     - 52,890
     - two 2P 256 x 32
     - the unit
   * - ``hhb_trk``
     - 70,907
     - none
     - the unit
   * - ``hhb_tim_filter``
     - 52,639
     - none
     - the interpolator and the matched filter of ``hhb_tim`` (`Timing recovery`, section Filter block)
   * - ``hhb_tim`` without its filter
     - about 54,300
     - one 2P 1024 x 32 and the filter block
     - the rest of the unit, 107,108 cells of ``make synth SYNTH_TOP=hhb_tim`` less the filter
   * - ``hhb_acq_corr_taps``, two instances
     - 52,894 each
     - none
     - the tap chain of one component of the correlator (`Acquisition`, section
       Pass 1, correlator)
   * - ``hhb_acq`` without its tap chains
     - about 63,600
     - two 2P 256 x 32, one each of 2P 256 x 8, 2P 512 x 32 and 2P 512 x 8, and
       the two tap-chain blocks
     - the rest of the unit, 169,405 cells of ``make synth SYNTH_TOP=hhb_acq``
       less the two tap chains

``hhb_acq`` is split at its correlator, whose real and imaginary tap chains are
two instances of one block. A chain takes the differential product of its
component and the negated product, the enable of that pipeline stage, and the
tap signs and first-tap flags of the job, all from registers of ``hhb_acq``.
Its output ``out_corr`` is the register of the first tap, so every path across
the boundary starts and ends at a flop. The estimator stays in the rest of the
unit with the register that drives its word length, because ``hhb_acq_est``
alone misses its output budget by 0.61 ns on that path. ``make synth
SYNTH_TOP=hhb_acq_corr_taps`` gives a worst slack of +3.66 ns, from ``in_term``
into a tap register, with the inputs arriving at 3.75 ns, later than the
2.5 ns of a child's budget, and ``make ports`` finds no path from an input to
an output of the block.

``hhb_tim`` is split where the read engine hands its tokens to the
interpolator. The filter block takes 52,639 cells in ``make synth
SYNTH_TOP=hhb_tim_filter`` and the rest of the unit about 54,300. If the flow's
synthesis gives 1.4 cells for each cell of ``make synth``, they take about
74,000 and 76,000 cells. A boundary after the AGC would give the filter block
about 92,000 (65,799 cells of the interpolator, the matched filter and the AGC
in ``make synth`` runs of their own). Every input of ``hhb_tim_filter`` enters
a flop directly, the valid through the gate of its synchronous reset, and
every output leaves a flop. ``make ports SYNTH_TOP=hhb_tim_filter`` finds no
path from an input to an output. The hold repair pads every input of a child to
the insertion delay of its clock tree, and the input registers keep these
cells off the interpolator's pre-add and squarer (`Timing recovery`, section
Filter block). The worst path of the block in ``make synth
SYNTH_TOP=hhb_tim_filter`` runs from a pre-adder register to a branch register
of the interpolator with +4.17 ns of slack, and the input paths end at flops
with +8.55 ns at an input delay of 3.75 ns. ``hhb_tim`` drives every input of
the block from a flop.

The dies of the two parents in ``blocks.txt`` are sized from their children,
their macros and the rest of the unit. A child takes its own die and the 20 um
halo on every side, and a macro takes its outline and the same halo. The rest
of the unit is the cell area of ``make synth SYNTH_TOP=<unit>`` less that of
``make synth SYNTH_TOP=<child>``. The flow's cell area after global routing was
1.30 times that of ``make synth`` for ``hhb_tim_filter`` and 1.43 times for
``hhb_acq_corr_taps`` (the runs of ``d5845a0``, section Results below). Each die is
chosen so that the rest of the unit, at either ratio, fills about half of the
core that the children and macros leave free. That leaves more room than the
children's own runs had (utilization 0.53 and 0.59), because every route to a
child must go around it.

.. list-table::
   :header-rows: 1

   * - Parent
     - Die (um)
     - Children with halo (um)
     - Macros with halo (um)
     - Rest of the unit in ``make synth``
     - Free core (mm²)
     - Density of the free core
   * - ``hhb_tim``
     - 2200 x 2200
     - 1360 x 1360
     - 2P 1024 x 32, 725 x 425
     - 54,347 cells, 7,909 flops, 907,134 um²
     - 2.51
     - 0.47 to 0.51
   * - ``hhb_acq``
     - 3140 x 2500
     - 1500 x 1500, twice
     - * two 2P 256 x 32, 743 x 177 each
       * 2P 256 x 8, 319 x 177
       * 2P 512 x 32, 725 x 260
       * 2P 512 x 8, 301 x 260
     - 63,617 cells, 6,814 flops, 910,681 um²
     - 2.54
     - 0.47 to 0.51

The SRAM macros are placed along the die edges with their pin edge facing
inward, so each die leaves an edge beside its children for them. In
``hhb_tim`` a child in a corner leaves a band of 800 um on two sides, deeper
than the macro with its halo. The two children of ``hhb_acq`` cannot be
stacked in a core 2,460 um high, so they sit side by side, and the core is
3,100 um wide, 100 um more than the two with their halos. The five macros of
``hhb_acq`` take 2,831 um of edge with their halos. They fit along the 3,100
um edge beside the children when both children lie at one edge, and split into
1,486 um and 1,345 um beside each child when the children lie at opposite
edges. The flow's
utilization counts a child as macro area, so it will read about 0.70 for
``hhb_tim`` and 0.78 for ``hhb_acq``.

The pins of a child lie on all four of its edges (357 pins on
``hhb_tim_filter``, 198 of them on its top edge, and 337 on
``hhb_acq_corr_taps``). A child placed against the core edge is therefore
reached on that side only through its halo and the 20 um between core and die.

Port budgets
~~~~~~~~~~~~

Every block is timed on its own, so a path between two blocks is split into
budgets that add up to the clock period. The driving block may take its share
from its register to its output pin, a margin of 10 % of the period is left to
the wire between the blocks, and the sum of both is the input delay that the
receiving block's SDC assumes. The output delay of the driving block is the
rest of the period. A block that meets its budgets therefore meets the paths to
its neighbours. A ready output may depend on the data inputs of its stream
(the deinterleaver's ready follows the kind of the beat offered), so readies
have a later budget of their own. A ready input must then reach its registers
within 30 % of the period.

.. list-table::
   :header-rows: 1

   * - Port
     - Driving block, register to pin
     - Wire
     - Input delay, maximum
     - Output delay, maximum
   * - data and valid between blocks
     - 35 % (4.375 ns)
     - 10 % (1.25 ns)
     - 5.625 ns
     - 8.125 ns
   * - ready between blocks (port names ending in ``ready``)
     - 60 % (7.5 ns)
     - 10 % (1.25 ns)
     - 8.75 ns
     - 5.0 ns
   * - ``soft_rst``
     - 20 % (2.5 ns), a flop of ``hhb_ctl``
     - 10 % (1.25 ns), buffer tree across the die
     - 3.75 ns
     - 10.0 ns
   * - data and valid into a hardened child
     - 20 % (2.5 ns), a flop of the parent
     - included
     - 2.5 ns
     - not applicable
   * - chip boundary, and ``rst_n``
     - 30 % (3.75 ns)
     - included
     - 3.75 ns
     - 3.75 ns

Every data and valid input of a hardened child (`Hardened children`_) comes
straight from a flop of its parent, with no logic between, and the parent
times each such path whole, through the child's model. The split therefore
only sets how much of the period the child's own run may use, and the child
takes 80 % of it because mu enters the interpolator's squarer at the pin.

The chip-boundary ports (``s_apb_*``, ``s_axis_*``, ``sync`` and ``irq`` of
``hhb_ctl``, ``m_axis_*`` of ``hhb_out``) keep the budgets of the chip's SDC,
described under Constraints. Every minimum input delay between blocks is
0.3 ns, and every output between blocks must arrive at least 0.3 ns after the
clock edge, so hold also adds up. Input drive and output load are those of the
chip's SDC. The port delays refer to the clock at the block's clock pin, so the
top-level clock tree must reach the clock pins of all blocks with a skew inside
the wire margin.

The SDC has no false path. Both resets are buffered by the flow and timed as
above, after placement.

A path from an input port to an output port without a register between must
fit into the time from the input's arrival to the output's due time, both
taken from the table above. ``make ports SYNTH_TOP=<unit>``, run after ``make
synth SYNTH_TOP=<unit>``, lists every such path of the unit's netlist.
``syn/ports.tcl`` reads the netlist without the SDC, so no exception can hide a
path, sets zero port delays, buffers the nets as ``make synth`` does and
searches the fanin of every output for input ports. It writes each pair of
ports with its delay at the slow corner to ``ports.txt`` in the synthesis
folder and one line per pair of buses to the log. It fails when the netlist
cannot be read or when a pair that the search finds cannot be timed.

The paths left in the eight units are listed below, one row per end port and
budget, with the delay of the worst bit before placement, from ``make ports
SYNTH_TOP=<unit>``. ``hhb_rsmp`` has none, and no ready input reaches an output
of ``hhb_ctl`` or ``hhb_rsmp`` (`Control`, section Markers and job port).

.. list-table::
   :header-rows: 1

   * - Unit
     - Start port
     - End port
     - Budget
     - Delay
   * - ``hhb_ctl``
     - ``rst_n``, ``s_apb_paddr``, ``s_apb_penable``, ``s_apb_psel``, ``s_apb_pwrite``
     - ``s_apb_pready``
     - 5.000 ns
     - 1.399 ns
   * - ``hhb_ctl``
     - ``rst_n``, ``s_apb_paddr``, ``s_apb_penable``, ``s_apb_psel``, ``s_apb_pwrite``
     - ``s_apb_pslverr``
     - 5.000 ns
     - 2.346 ns
   * - ``hhb_tim``
     - ``rst_n``, ``soft_rst``
     - ``s_job_ready``
     - 3.750 ns
     - 0.530 ns
   * - ``hhb_tim``
     - ``rst_n``, ``soft_rst``
     - ``s_uw_ready``
     - 3.750 ns
     - 0.551 ns
   * - ``hhb_acq``
     - ``rst_n``, ``soft_rst``
     - ``s_job_ready``
     - 3.750 ns
     - 0.610 ns
   * - ``hhb_acq``
     - ``s_mf_tkind``
     - ``s_mf_tready``
     - 1.875 ns
     - 0.997 ns
   * - ``hhb_acq``
     - ``rst_n``, ``soft_rst``
     - ``s_mf_tready``
     - 3.750 ns
     - 0.811 ns
   * - ``hhb_trk``
     - ``rst_n``, ``soft_rst``
     - ``s_job_ready``
     - 3.750 ns
     - 0.583 ns
   * - ``hhb_trk``
     - ``s_sym_tkind``, ``s_sym_tvalid``
     - ``s_sym_tready``
     - 1.875 ns
     - 0.959 ns
   * - ``hhb_trk``
     - ``rst_n``, ``soft_rst``
     - ``s_sym_tready``
     - 3.750 ns
     - 0.552 ns
   * - ``hhb_dil``
     - ``rst_n``, ``soft_rst``
     - ``s_job_ready``
     - 3.750 ns
     - 0.496 ns
   * - ``hhb_dil``
     - ``s_llr_tkind``
     - ``s_llr_tready``
     - 1.875 ns
     - 0.752 ns
   * - ``hhb_dil``
     - ``rst_n``, ``soft_rst``
     - ``s_llr_tready``
     - 3.750 ns
     - 0.581 ns
   * - ``hhb_ldpc``
     - ``s_cw_tkind``
     - ``s_cw_tready``
     - 1.875 ns
     - 0.982 ns
   * - ``hhb_ldpc``
     - ``rst_n``, ``soft_rst``
     - ``s_cw_tready``
     - 3.750 ns
     - 0.666 ns
   * - ``hhb_ldpc``
     - ``rst_n``, ``soft_rst``
     - ``s_job_ready``
     - 3.750 ns
     - 0.542 ns
   * - ``hhb_out``
     - ``soft_rst``
     - ``s_dec_tready``
     - 3.750 ns
     - 1.237 ns
   * - ``hhb_out``
     - ``soft_rst``
     - ``s_job_ready``
     - 3.750 ns
     - 0.542 ns
   * - ``hhb_out``
     - ``soft_rst``
     - ``s_kres_ready``
     - 3.750 ns
     - 0.596 ns
   * - ``hhb_out``
     - ``soft_rst``
     - ``s_tres_ready``
     - 3.750 ns
     - 0.596 ns
   * - ``hhb_out``
     - ``m_axis_tready``
     - ``status_valid``
     - 0.625 ns
     - 0.204 ns

A path from a reset input to a valid or ``busy`` output would have only the
0.625 ns between the arrival of the resets and the due time of a valid, which
the hold cells on the reset net and its buffer tree take up in layout. The
valids between the units are therefore driven by flops with no gate from the
reset inputs. These flops clear in the first cycle of a reset, so a valid can
be high in that cycle only, and no receiver takes a transfer in it. ``busy``
follows the registered reset. At the chip boundary ``m_axis_tvalid`` of
``hhb_out`` is gated by ``rst_n``, with 5 ns between its budgets (`Output`,
section Resets). ``make ports`` of every unit finds no path from a reset
input to a valid or ``busy`` output between the units (each unit chapter,
section Resets).

Flow settings
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - the same front end as ``make synth``
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - with the generic ABC pass, adders become slow ripple chains
   * - ``REMOVE_ABC_BUFFERS``
     - 1
     - the flow's mapping buffers every net for an assumed load, which took ``hhb_tim_filter`` from about 53,000 cells to 130,756 and past the die; floorplanning removes these buffers, and the repairs after placement buffer again with real wires
   * - ``CORNERS``
     - ``slow fast``
     - setup at 1.08 V and 125 °C, hold at 1.32 V and -40 °C
   * - ``HOLD_SLACK_MARGIN``
     - 0.2 ns
     - hold is repaired with a margin for the changes of routing
   * - ``DIE_AREA``, ``CORE_AREA``
     - from ``blocks.txt``, the core 20 um inside the die
     - the power ring needs the 20 um and a core of 100 um or more
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_GDS``, ``ADDITIONAL_SLOW_LIBS``, ``ADDITIONAL_TYP_LIBS``, ``ADDITIONAL_FAST_LIBS``
     - the views of the block's SRAM macros
     - the macros come from the PDK
   * - ``MACRO_PLACE_HALO``
     - 20 um on each side
     - room for the macro pins and grid, half the platform's 40 um to keep the dies small
   * - ``ENABLE_DPO``
     - 0 for blocks with ``bands``
     - ``improve_placement`` stops with ``bad_optional_access`` on turned fixed macros
   * - ``MACRO_PLACEMENT_TCL``
     - ``syn/pnr/macros.tcl``
     - places the SRAM macros of a block with two or more of them, as described below
   * - ``IO_CONSTRAINTS``
     - ``syn/pnr/io.tcl``
     - the reset inputs and every output that they reach without a register are placed as one group of pins, because such a path has 0.625 ns between its budgets
   * - ``PDN_TCL``
     - ``syn/pnr/pdn.tcl``
     - the platform's grid and a macro grid, which joins ``VDD!`` and ``VDDARRAY!`` to VDD and ``VSS!`` to VSS with Metal5 stripes over the Metal4 pins of every macro, tied to TopMetal1
   * - ``PLACE_DENSITY``
     - 0.60
     - below the platform's 0.65, to leave room for routing around the macros
   * - ``TNS_END_PERCENT``
     - 100
     - repair works on every failing endpoint, not only the worst 5 %
   * - ``FILL_CELLS``
     - ``sg13g2_fill_1``, ``sg13g2_fill_2``
     - the decap cells break rule M1.b of the KLayout deck
   * - ``FILL_CONFIG``
     - ``syn/pnr/fill.json``, for a child ``syn/pnr/fill_child.json``
     - the platform's single fill shape leaves the cell rows and the narrow gaps below the local density minimum of Metal1 to Metal3
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/pnr/corners.tcl``
     - the flow's own metrics give the worst slack over all corners only

Every pin of an SRAM macro is on Metal2 along one long edge, and Metal1 to
Metal4 are blocked over the macro. Metal2 and Metal4 are the vertical routing
layers of the platform and Metal3 and Metal5 the horizontal ones, so only
Metal5 crosses a macro, between the stripes of the macro grid. In a block with
two or more SRAM macros, ``macros.tcl`` places them in the arrangement named
in the last column of ``blocks.txt``, ``columns``, ``bands`` or ``row``. In each, every
channel in front of a pin edge must be 200 um or more, or the step fails. A pin edge therefore always faces
standard cells, never the pins or back of another macro across a halo. No pins
of the block are placed on a die edge behind a macro and its halo
(``exclude_io_pin_region``, which the database keeps for the pin placement),
because their routes would have to cross the macro. The macros are fixed
(``FIRM``) on the manufacturing grid before ``rtl_macro_placer`` runs, which
leaves fixed macros in place and places the macro of a block with one.

With ``columns`` the macros keep their long edges horizontal and stand in
columns against the left and right core edges, two columns when the widest
macro fits twice with a 200 um channel between them and one otherwise. The
macros are sorted by instance name, and the first half goes to the left column. In a column the lowest macro
has its pin edge up, the highest has it down, and the others are paired back
to back with only their two halos between them. With one column the channels
between these groups share the free height equally. With two, the groups
between the lowest and the highest macros of the two columns take turns in
height, so that no height is walled off in both columns and at least the width
of one column and the middle channel is open to vertical routes.

With ``bands`` every macro is turned by 90 degrees, so that its long edges are
vertical, and the macros stand in two bands against the bottom and top core
edges. They are taken by RAM wrapper, with the indices of generate loops left
out of its instance name, then by column, and the first half goes to the bottom
band. In a band the leftmost macro has its pin edge to the right, the rightmost
to the left, and the others are paired back to back, with equal channels
between these groups. Two RAMs of one generate loop (the posterior stores of
the two slots in ``hhb_ldpc_group``) therefore face each other across one
channel with each of their columns, and the logic that joins their bits stays
in that channel. A turned macro walls
off the vertical layers over its short side only, and the horizontal routes
cross it on Metal5. The core between the two bands is free of macros and must
be 200 um high or more. The turned macros are placed through the database,
because ``place_macro`` checks the core bounds with the outline of the macro
before the turn. The detailed placer of the flow's OpenROAD takes that outline
too, as a fixed obstacle at the lower left corner of the turned macro, and
cannot legalize the cells that global placement puts there. Each such outline
is therefore a hard placement blockage, and blocks with ``bands`` skip
``improve_placement`` (``ENABLE_DPO`` 0), which stops with
``bad_optional_access`` on these macros. The Metal4 supply bars of a turned
macro run parallel to the Metal5 stripes of the macro grid, and only the bars
that a stripe overlaps get a via. In the floorplan of ``make pnr
BLOCK=hhb_ldpc_group`` every supply pin of every macro is joined to the grid,
through 3 to 33 of the 68 bars of each pin of a 1P 64 x 64 macro and 20 to 24
of the 32 or 40 bars of each pin of a 2P macro.

With ``row``, for a parent whose children are too large to stand between
columns of macros (``hhb_acq``), the macros keep their long edges horizontal
and stand in one row along the bottom core edge with their pin edges up and
equal gaps between them. ``macros.tcl`` then places the hardened children side
by side along the top core edge, with equal gaps, and fixes them as well. The
channel between the macros' pin edges and the children's halos must be 200 um
or more. In ``hhb_acq`` the five macros with their halos take 2,831 um of the
3,100 um core width, the two children 3,000 um, and the channel is 717 um
high in a floorplan of the parent on an abstract taken from the child's
database after global routing, outside ``make pnr``.

``drc.py`` runs the PDK's ``run_drc.py`` on the block's GDS with ``--mp`` set
to ``PNR_CORES`` and ``--disable_extra_rules``, because the extra rules run on
one core and take longer than the rest together. Some versions of the flow
write pin shapes on datatype 16 only, where the deck reads them on datatype 20,
so ``drc.py`` first copies every datatype-16 shape to datatype 20. The flow
used here writes its pins on datatype 2 with their labels on 25, and there was
nothing to copy. ``drc.py`` then prints the violations of each rule.

Metal fill
~~~~~~~~~~

The flow's fill step (``density_fill``) fills Metal1 to Metal5 with the
rectangles of ``syn/pnr/fill.json``, tried in the order of the table. Each size
fills what the larger ones have left, with its long side in the layer's
preferred direction.

.. list-table::
   :header-rows: 1

   * - Layers
     - Fill sizes (um)
     - Space to fill (um)
     - Space to other metal (um)
   * - Metal1 to Metal3
     - 5 × 2, 3 × 1.5, 2 × 1, 1 × 1
     - 0.8
     - 0.6
   * - Metal4, Metal5
     - 5 × 2, 3 × 1.5, 2 × 1, 1 × 1
     - 1.2
     - 0.6
   * - TopMetal1
     - 10 × 5
     - 3.0
     - 4.9
   * - TopMetal2
     - 5 × 10
     - 3.0
     - 4.9

The deck requires a fill width of 1 um to 5 um and 0.42 um to other fill and
to metal (rules ``MnFil.a1``, ``MnFil.a2``, ``MnFil.b`` and ``MnFil.c``), a
coverage of metal and fill between 25 % and 75 % in every 800 um by 800 um
window (``MnFil.h``, ``MnFil.k``), and at most 60 % over the whole die
(``Mn.k``). The space of 0.6 um to metal leaves a margin over 0.42 um for the
difference between the LEF views that the fill step sees and the GDS that the
deck checks. In an empty area the 5 um by 2 um fill covers 62 % on Metal1 to
Metal3 and 50 % on Metal4 and Metal5. Metal4 and Metal5 keep the platform's
space between fills, because they carry less wiring, and Metal5 is also free
over the macros. A closer space there brings the density over the die close
to 60 %.
TopMetal1 and TopMetal2 take the platform's fill rules, and
``syn/pnr/fill_child.json`` is the same file less TopMetal2. The
flow's extraction leaves the floating fill out, so the slacks after extraction
do not include its coupling.

Netlist simulation
~~~~~~~~~~~~~~~~~~

``make gls BLOCK=<block>`` takes the block's synthesized netlist from its
layout run (``1_2_yosys.v`` of the flow's synthesis step) and simulates it in
Icarus Verilog in place of the RTL of the block's top module, inside an
existing testbench. Every other module of the bench stays in RTL. The IHP cells
are read from the PDK's Verilog models with ``-gno-specify``, and the macros
from the behavioral models in ``dv/models``. Every flop and macro word starts
unknown, except the flops of ``hhb_dil``.

The flops of ``hhb_dil`` start at random values (seed 1 of Python's
``random``), which are forced on each flop's state until the first clock edge
with the reset asserted and then released. The flow folds the synchronous
reset of the drain's lane count into the XOR of its adder, so both terms of the
AOI cell that selects zero in reset read the flop's own output. The cell models
give X for such a cell where the logic gives zero, and the lane count then
stays X after any reset. With the random start, the netlist simulation of
``hhb_dil`` no longer checks that its control flops are reset. That check is
left to the RTL simulations in Icarus, where every register starts at X.

The bench is chosen by the unit that the top module belongs to, so that a part
split from a unit later runs in the bench of that unit. Each bench runs exactly
one case, in Icarus, and compares the outputs with the model bit for bit as in
the RTL runs.

.. list-table::
   :header-rows: 1

   * - Top module
     - Bench
     - Case
     - Compared with the model
   * - ``hhb_dil``, ``hhb_dil_*``
     - deinterleaver unit bench (``dv/tests/unit_dil.py``)
     - ``dil_stall``
     - codeword stream and job output
   * - ``hhb_tim``, ``hhb_tim_*``
     - timing unit bench (``dv/tests/unit_front.py --unit tim``)
     - ``front_short``
     - matched-filter stream, job and result outputs, ``ovf_sample`` pulses
   * - ``hhb_acq``, ``hhb_acq_*``
     - acquisition unit bench (``dv/tests/unit_front.py --unit acq``)
     - ``front_short``
     - unique-word answers, symbol stream and job output
   * - ``hhb_ldpc``, ``hhb_ldpc_*``
     - decoder bench, hub build
     - ``ldpc_short``
     - decoded stream and job output
   * - any other (``hhb_ctl``, ``hhb_rsmp``, ``hhb_trk``, ``hhb_out``)
     - top-level bench, hub build
     - ``short_qpsk``
     - every stream and job port between the units, the output stream and the
       register reads

Before the build, ``gls.py`` compares the names and directions of the
netlist's ports with those of the RTL module. Icarus only warns when a port
and its connection differ in width, so such a warning about the block fails
the build. A parameter of the RTL module that the bench sets to a value other
than its default is reported as an error, because the netlist was built with
the defaults.

A shell around the netlist reports every X on an output of the block after the
first clock edge with its reset (``rst_n``, or ``rst`` for the decoder group)
asserted. The data outputs of a stream (``m_cw_tdata`` beside
``m_cw_tvalid``) are checked while their valid is high, because data registers
are not reset. The shell prints the first 20 reports and their count at the
end of the run.

The timing unit reads ``m_data`` of its filter block (``hhb_tim_filter``) only
on a data beat whose side word carries the emit or loop flag, so the shell
checks it only on such a beat. The first beats after a reset carry neither
flag and leave the filter before its delay line holds known samples, so their
data is X in the RTL as well.

A run passes only if the bench reports its one case as passed and that case
ran on a build with the netlist. A missing netlist or cell model, a port that
differs, a compile error, an X report, a mismatch, a time-out and a case marked
as a known issue all fail the run.

The decoder group has data outputs without a valid. ``hd_data`` has one
slice per slot, and a slice is checked while the group's ``slot_done`` says
that the slot holds a decoded codeword. Before the first codeword of a slot,
the slice carries unwritten macro words, and the decoder reads it only for a
slot that is done. ``min_shift``,
``upd_shift``, ``post_data`` and ``upd_out`` are not checked by the shell. They
feed the rotators on every cycle, but their values are taken only inside the
windows that the group's sequencer opens for a decoding slot, and those windows
are not on the group's ports. An X that reaches a decoded bit is caught by the
decoder bench, which compares every output beat with ``!==``. Every control
output of the group (``ok``, ``degree_max``, ``min_mode``, ``upd_mode``,
``slot_idle``, ``slot_done``, ``slot_iter``, ``slot_pass``) is checked on every
cycle after reset.

A block without reset inputs has no cycle from which its outputs must be
known, so every one of its outputs needs a rule in ``gls.py``, and a run
without one fails. The only such block, ``hhb_acq_corr_taps``, has one output,
``out_corr``, which the shell does not check. Its taps are neither reset nor
cleared, and the output carries unknown or earlier sums until the tap of the
first unique-word symbol has been written, which is not visible on the block's
ports. An X that reaches a result is caught by the acquisition bench, which
compares the unique-word answers and the symbol stream with ``===``.

A netlist runs several times slower than its RTL, so ``gls.py`` gives the
simulation six times the wall-clock limit of the case.

A parent's netlist holds its children as black boxes. ``gls.py`` then adds the
synthesized netlist of each child's own run (``1_2_yosys.v`` in
``$(PNR_RUNS)/<child>``) and leaves the child's RTL out of the bench, so the
parent runs with every cell of the unit at gate level. The run fails if a
child's netlist is missing or the parent's netlist has no instance of it. The
parent's synthesis drops the parameters that its instance of a child sets,
because the black box comes from the child's model, which has none. The child
was synthesized with its defaults, and the child's own netlist run fails if the
unit sets any other value.

Hardened children
~~~~~~~~~~~~~~~~~

A block can be laid out with other blocks inside it as hardened macros. Its
line in ``syn/pnr/children.txt`` names the parent and then its children, each
of them a row of ``blocks.txt`` or of ``check_blocks.txt``. Every run of ``make
pnr`` ends with the flow's ``generate_abstract`` step, which writes the block's
abstract LEF (``write_abstract_lef -bloat_occupied_layers``) and a timing model
for each corner of ``CORNERS`` (``write_timing_model``) from the routed and
extracted block. A parent's run then takes these views and the child's GDS from
the child's own earlier run in ``$(PNR_RUNS)/<child>``.

.. list-table::
   :header-rows: 1

   * - View
     - File in ``$(PNR_RUNS)/<child>/results/ihp-sg13g2/<child>/base``
     - Read by the parent as
   * - abstract
     - ``<module>.lef``
     - ``ADDITIONAL_LEFS``
   * - slow model
     - ``<module>_slow.lib``
     - ``ADDITIONAL_SLOW_LIBS``, and ``ADDITIONAL_TYP_LIBS`` for synthesis
   * - fast model
     - ``<module>_fast.lib``
     - ``ADDITIONAL_FAST_LIBS``
   * - layout
     - ``6_final.gds``
     - ``ADDITIONAL_GDS``

``<module>`` is the child's top module. ``config.mk`` stops the parent's run
before synthesis if a child has no row, no run folder or any of the four files.
The flow's own ``BLOCKS`` mechanism is not used, because it expects every
child's run inside the parent's work folder under the name
``<parent>_<child>``, builds the children from the parent's make, and asks for
a typical-corner model that a run with ``CORNERS = slow fast`` does not write.
``config.mk`` adds the views to the same variables instead. Synthesis reads
liberty files for the pins and area of a black box only, so it is given the
slow model.

In the parent's synthesis the children's top modules are black boxes
(``SYNTH_BLACKBOXES``), and each child's source (``rtl/<module>.v``) is left
out of the file list, so that the black box comes from the slow model. A black
box read from source would carry the module's local parameters on its instance,
which the model does not have, and Yosys would stop. The macro placer places
each child with the halo of every macro (``MACRO_PLACE_HALO``, 20 um). A child
and its parent are both timed with ``block.sdc``, so a child keeps its port
budgets in its own run. In the parent, every path to or from a child is timed
through the child's model at each corner, which holds the child's own clock
tree, register and wire delays. ``corners.tcl`` writes ``6_children.rpt`` for a
parent, with the model files loaded for each child and the worst slack of the
paths that end at a child's inputs and of those that leave its outputs, setup
at the slow corner and hold at the fast corner. ``figures.py`` fails if a child
lacks its slow or fast model or has no such paths. ``drc.py`` checks that the
child's cell in the parent's GDS has the size, the instances and the shapes of
the child's own GDS and is placed in the top cell before it runs the deck.

The process has two top metals for the supply. A child's grid (``pdn.tcl``,
``PNR_IS_CHILD``) therefore stops at TopMetal1, with the Metal1 rails and the
TopMetal1 stripes of a normal block and neither ring nor TopMetal2 stripes. Its
TopMetal1 stripes are its supply pins. The abstract blocks every layer that the
child uses, so the parent's TopMetal1 stripes stop at the child and its
TopMetal2 stripes cross it. A macro grid of the parent joins the two with
TopMetal2 vias onto the child's stripes. A block can therefore be a parent or a
child but not both, and ``config.mk`` stops a run that asks for both.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``syn/pnr/children.txt``
     - the children of each parent, by block name
   * - ``syn/pnr/check_blocks.txt``
     - rows of blocks that are laid out only as a check of the flow, in the columns of ``blocks.txt``
   * - ``syn/pnr/tables.py``
     - rows and children of a block, for ``drc.py`` and ``figures.py``
   * - ``syn/pnr/fill_child.json``
     - metal fill rules of a child, those of ``fill.json`` less TopMetal2

The pair in ``check_blocks.txt`` is a check of the flow and not a block of the
hub. ``hhb_out_pack`` is the output packer ``hhb_out_pack_hub`` on its own, on
a die of 200 um by 200 um, and ``hhb_out_hier`` is ``hhb_out`` with the packer
as its child, on a die of 540 um by 540 um where the flat ``hhb_out`` has 480
um. The packer was laid out in this revision with ``make pnr
BLOCK=hhb_out_pack PNR_CORES=2`` on the shared machine of the layout results
below. The parent was laid out in the revision before with ``make pnr
BLOCK=hhb_out_hier PNR_CORES=2`` after its child. Its run wrote the slow setup
and fast hold slacks only, and its unrouted nets were not counted. The run
time is the sum of the flow's steps as ``figures.py`` gives it, and the wall
time of the flow and of ``drc.py`` is given beside it.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Cell area (um²)
     - Macro area (um²)
     - Utilization
     - Setup WNS slow, fast (ns)
     - Hold WNS slow, fast (ns)
     - Router DRC
     - Unrouted nets
     - KLayout DRC
     - Run time
     - ``make pnr``
   * - ``hhb_out_pack``
     - 1,212
     - 19,877
     - 0
     - 0.80
     - -2.199, -1.628
     - +0.210, +0.180
     - 0
     - 0
     - 9, all chip level
     - 8 min, 9 min wall, DRC 5 min
     - fails on setup at both corners
   * - ``hhb_out_hier``, revision before
     - 5,401
     - 95,771
     - 40,000 (the child)
     - 0.55
     - +0.021, not written
     - not written, +0.192
     - 0
     - not counted
     - 64, of which 58 TopMetal2 filler over the child
     - 40 min, 41 min wall, DRC 11 min
     - would fail on the 58 filler violations

The packer passes readies and valids through without a register (``s_tready``
from ``word_ready``, ``word_valid`` from ``enable`` and ``drop``), which the
budgets of a block do not allow. Its own run therefore misses setup on these
paths, by 2.20 ns from ``word_ready`` to ``s_tready`` at the slow corner, and
``make pnr`` fails on it after printing the figures::

   hhb_out_pack: gate fails, setup WNS -2.199 ns at the slow corner
   hhb_out_pack: gate fails, setup WNS -1.628 ns at the fast corner

The nine KLayout violations are the minimum global densities of Activ,
GatPoly, Metal1 to Metal5, TopMetal1 and TopMetal2. TopMetal2 is among them
because the fill of a child leaves that layer free for its parent's grid.

In the parent, the packer is timed through its models. ``6_children.rpt`` lists
both models of the packer, with 139 paths that end at its inputs and 158 that
leave its outputs at each corner. The worst setup slack is +6.078 ns into the
packer and +1.443 ns out of it at the slow corner, and the worst hold slack is
+0.399 ns into it and +0.874 ns out of it at the fast corner. A path from
``state_reg`` through the packer's ``enable`` to ``word_valid`` arc and on to
``out_entry_reg`` takes that arc from the slow model (0.91 ns), and the clock
tree treats the packer's clock pin as a macro sink. OpenSTA warns that the
library ``hhb_out_pack_hub`` already exists when it reads the fast model,
because both models carry the module's name as their library name. It loads
both, as the model lines show. The parent's worst setup path is a port path of
``hhb_out`` itself (``m_axis_tready`` to ``status_valid``). ``drc.py`` found
the packer's cell in the parent's GDS with the size, instances and shapes of
the packer's own GDS, placed once. The KLayout deck reports 64 violations on
the parent. Six are the minimum global densities of Activ and Metal1 to Metal5.
The other 58 are TopMetal2 fill of the child under the parent's TopMetal2
stripes (``TM2Fil.c``, filler to TopMetal2 space of 3.0 um, 48 times, and
``TM2Fil.a1``, filler width over 10 um, 10 times), because the flow's metal
fill of the child filled the TopMetal2 that its grid leaves free. A child's
fill now leaves out TopMetal2 (``FILL_CONFIG`` is ``syn/pnr/fill_child.json``,
the rules of ``syn/pnr/fill.json`` less TopMetal2), and the packer of this revision has no
TopMetal2 fill. The parent has not been laid out on that packer, so these 58
violations are still open.

At the floorplan, the parent's grid has three TopMetal2 stripes of VDD and two
of VSS across the packer, with four TopVia2 vias on each net onto the packer's
TopMetal1 stripes, and none of the parent's TopMetal1 stripes enters the
packer's area. ``make gls`` was not run on the parent, because ``gls.py``
simulates one netlist and the parent's netlist has the packer as a black box.

The decoder is laid out as ``hhb_ldpc`` with ``hhb_ldpc_group`` as its child.
Its row in ``blocks.txt`` names only its own macro (one 2P 64 x 32), its line
in ``children.txt`` names ``hhb_ldpc_group`` once, and the four instances in
``hhb_ldpc_core`` take the same abstract. Neither line exists yet. The group
must be laid out again once it is a child, because its grid changes, and it
must first meet its port budgets, because its model carries the misses of its
own run into the decoder (section Results below). The top assembly is a parent
as well, ``hhb_top`` with a child for every unit. Since a block cannot be both,
the decoder enters the top assembly as its four groups, which are children of
``hhb_top`` directly, and the rest of ``hhb_ldpc`` (about 26,500 cells and one
macro) is laid out among the top's own cells. Units that are split because of
their size (``hhb_tim``, ``hhb_acq``) enter the same way, as their parts. The
run of ``hhb_ldpc`` on its own then checks the decoder's timing, and its layout
is not reused.

Results
~~~~~~~

The runs below were started with ``make pnr BLOCK=<block>``, each on a clone
of the source tree outside the repository taken when the run started, six to
eight at once on an 8-core machine that also ran the simulations of this
revision at a load average of 18 to 28. Run times are therefore several times
those of an idle machine. ``hhb_out`` ran on the RTL of the revision before,
whose ``hhb_out`` is unchanged; its clone predates the netlist run in the
gate, which ``make gls BLOCK=hhb_out`` ran afterwards. ``hhb_dil`` ran on its
current RTL and die. ``hhb_tim_filter`` ran with its input registers, and
``hhb_rsmp`` and ``hhb_trk`` with their flop-driven valids. ``hhb_ctl`` and
``hhb_acq_corr_taps`` ran on RTL that is unchanged since.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Cell area (um²)
     - Macro area (um²)
     - Setup WNS slow, fast (ns)
     - Hold WNS slow, fast (ns)
     - Router DRC
     - Max slew, max cap
     - KLayout DRC, of which chip level
     - ``make gls``
     - Run time
     - ``make pnr``
   * - ``hhb_out``
     - 6,215
     - 109,543
     - 0
     - +0.155, +0.433
     - +0.271, +0.103
     - 0
     - 0, 0
     - 3, 3
     - passes
     - 84 min
     - passes
   * - ``hhb_dil``
     - 12,256
     - 190,193
     - 283,400
     - -1.116, +1.280
     - +0.290, +0.111
     - 0
     - 32, 8
     - 2, 2 (3,072 waived)
     - passes
     - 275 min
     - fails on setup at the slow corner and on max slew and capacitance

The figures of a run that had not finished when the revision closed come from
the flow's metrics of its last step that reported timing, global routing
(``logs/ihp-sg13g2/<block>/base/5_1_grt.json``), which give setup and hold as
the worst over both corners. Each of these runs was in detailed routing, with
the router's violation count of its last finished iteration.

.. list-table::
   :header-rows: 1

   * - Block
     - Setup WNS after global routing (ns)
     - Hold WNS after global routing (ns)
     - Router violations at the close
   * - ``hhb_ctl``
     - +0.129
     - +0.205
     - 12,865 (second iteration)
   * - ``hhb_acq_corr_taps``
     - +2.204
     - +0.200
     - 27,293 (second iteration)
   * - ``hhb_tim_filter``
     - +0.051
     - +0.202
     - 25,458 (first iteration)
   * - ``hhb_trk``
     - +0.109
     - +0.203
     - 36,967 (first iteration)
   * - ``hhb_rsmp``
     - -0.351
     - +0.189
     - 17,678 (first iteration)

``hhb_out`` passes every check of ``make pnr``. Its three KLayout violations are
minimum global densities.

``hhb_dil`` met setup after global routing (+0.038 ns) and misses it by
1.116 ns at the slow corner after detailed routing and extraction, on the
register path from ``long_reg`` to ``b_index_reg``, which the router's detours
lengthened. Its repair after global routing ran to the end this time, and the
final report still counts 32 max-slew and 8 max-capacitance violations. Its die
is 1,020 um high, because ``macros.tcl`` stopped at the 900 um of the earlier
row with a channel of 149.6 um in front of a macro pin edge. The router's
first pass left about 9,000 violations and the last 0.

``hhb_tim_filter`` meets setup after global routing with its input registers,
where the block missed by 1.05 ns before, and its hold cells sit on pin-to-flop
paths. ``hhb_trk`` meets both after global routing, where it missed by
0.124 ns on ``rst_n`` to ``m_job_valid`` before the flop-driven valids.
``hhb_rsmp`` misses setup by 0.351 ns after global routing from
``s_smp_tdata``, which arrives at 5.625 ns, through the hold cells of the input
and the integrator's adder into ``u_main.acc_reg``, the hold budget between
blocks of the known issues.

``hhb_ldpc_group`` failed global routing on congestion in every arrangement
(runs to global routing outside ``make pnr``, on clones of the tree of the
arrangement):

.. list-table::
   :header-rows: 1

   * - Arrangement
     - Die (um)
     - Overflows after global routing (Metal2, Metal3, Metal4, Metal5)
     - Setup, hold after the clock tree (ns)
   * - ``columns``, pairs at alternating heights (revision before)
     - 2,500
     - 1,468
     - +0.033, +0.200
   * - ``bands``, macros in name order
     - 2,500
     - 1,591 (66, 1,046, 206, 273)
     - +0.049, +0.200
   * - ``bands``, macros in name order
     - 2,200
     - 3,749 (232, 1,882, 809, 826)
     - +0.001, +0.200
   * - ``bands``, by RAM and column (current)
     - 2,500
     - 1,129 (33, 846, 94, 156)
     - +0.013, +0.200

Turning the macros removed most of the vertical overflow. What is left is
horizontal, almost all of it in the bottom band over the posterior memories,
where only Metal5 crosses the macros and the macro grid's Metal5 stripes take
much of it.

The floorplans of the three parents were run once each (the flow's
``floorplan`` step, outside ``make pnr``) on abstracts of their children taken
from the children's databases after global routing (the decoder group's after
the clock tree) with liberty files that hold the pins only. Synthesis with the
children as black boxes, macro placement and the power grid completed for
``hhb_tim``, ``hhb_acq`` (``row``) and ``hhb_ldpc``.

``make gls`` was run on the netlist of the flow's synthesis step of each run
(``1_2_yosys.v``), in the tree of the run. For the decoder group with the
message bound, the flow's synthesis step alone was run on ``d06d545``, outside
a layout run. For ``hhb_tim``, whose rest changed with the job hold and whose
layout netlist would hold ``hhb_tim_filter`` as a black box, the flow's
synthesis step was run on the whole unit, with its line in ``children.txt``
left out, and ``make gls`` ran on that flat netlist.

.. list-table::
   :header-rows: 1

   * - Block
     - Tree
     - Bench and case
     - ``make gls``
   * - ``hhb_out``
     - ``4bacd5e``
     - top level, ``short_qpsk``
     - passes
   * - ``hhb_ctl``
     - ``4bacd5e``
     - top level, ``short_qpsk``
     - passes
   * - ``hhb_dil``
     - ``8eed563``
     - deinterleaver unit, ``dil_stall``
     - passes
   * - ``hhb_trk``
     - ``e2e0ce5``
     - top level, ``short_qpsk``
     - passes
   * - ``hhb_rsmp``
     - ``68e7784``
     - top level, ``short_qpsk``
     - passes
   * - ``hhb_ldpc_group``
     - ``9f7b1b4``
     - decoder, ``ldpc_short``
     - passes
   * - ``hhb_ldpc_group``, synthesis only
     - ``d06d545``
     - decoder, ``ldpc_short``
     - passes
   * - ``hhb_tim_filter``
     - ``d5845a0``
     - timing unit, ``front_short``
     - passes
   * - ``hhb_tim``, flat, synthesis only
     - ``7a548a8``
     - timing unit, ``front_short``
     - passes

The netlist of ``hhb_dil`` at ``4bacd5e`` fails without the random start,
because ``u_drain.lane_reg[5]`` never leaves X, and passes with it. The netlist
at ``8eed563`` passes with and without it.

Not laid out
~~~~~~~~~~~~

The parents ``hhb_tim``, ``hhb_acq`` and ``hhb_ldpc`` need the finished runs of
their children (section Hardened children). None of the children had finished
when the revision closed, and ``hhb_ldpc_group`` does not route, so no parent
was laid out, and ``make pnr`` fails on them. The runs of ``hhb_ctl``,
``hhb_acq_corr_taps``, ``hhb_tim_filter``, ``hhb_trk`` and ``hhb_rsmp`` were
not finished. No block was run again after the last RTL change of its unit
except those named above, and none after the changes of the revision's
documents.
