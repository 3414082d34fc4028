Synthesis
=========

The hub build is synthesized with Yosys for the IHP SG13G2 standard cells at
the slow corner (1.08 V, 125 °C) and timed with OpenSTA at 80 MHz. The
``make synth`` target runs both and writes its reports into
``$(BUILD_DIR)/synth``. It runs outside the per-landing CI. The same SDC is
meant for the layout flow.

Flow
----

Yosys reads the sources of ``rtl/hhb_hub.f`` with its slang front end
(``read_slang``) and the SRAM macros as black boxes from their liberty views.
The eight unit modules keep their boundaries, so that the statistics can be
given per unit, and everything below a unit is flattened. Generic synthesis
runs without ABC, then every memory that is left is listed. A writable memory
over 4,096 bits stops the run, because such a store must be built from macros
by its wrapper. Tables that elaborate into read-only memories become logic.
Flip-flops are mapped from the liberty file and ABC maps the logic with its
default script and a 12.5 ns delay target. The heavier speed script of the
OpenROAD flow is not used, because the flop-built stores of the decoder and
the deinterleaver make its run time several hours. The run fails if a memory,
a latch or an unmapped cell is left in the netlist.

OpenSTA reads the netlist, the standard-cell and macro liberty files of the
slow corner and ``syn/hhb_top.sdc``. ``syn/summary.py`` then checks that every
report is there and prints the cells and flops per unit, the macro list, the
area and the worst paths. It fails on negative setup slack.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``syn/synth.tcl``
     - Yosys script, arguments build, file list and output folder
   * - ``syn/hhb_top.sdc``
     - clock, port delays and timing exceptions
   * - ``syn/sta.tcl``
     - OpenSTA script, reads ``SYNTH_DIR``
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
   * - false path from ``rst_n`` and from ``soft_rst_reg``
     - none
     - both resets reach every unit unbuffered until placement, so only data paths are timed before placement

The clock is ideal, without uncertainty, and there is no wire load, so the
slack given here is an upper bound of the slack after layout.

RAM macros
----------

Every RAM sits behind one of three wrappers, ``hhb_ram_1p`` (one read-write
port), ``hhb_ram_2p`` (one write port, one read port) and ``hhb_ram_dp`` (two
read-write ports). A wrapper of 4,096 bits or less is built from flops. A
larger one is built from SG13G2 SRAM macros, 1P macros for ``hhb_ram_1p`` and
2P macros for the other two. Every wrapper reads one cycle after the address
and writes through a bit mask, so only macro shapes with a bit mask are used.

.. list-table::
   :header-rows: 1

   * - Kind
     - Shapes (words x bits)
   * - 2P
     - 256 x 8, 16, 32; 512 x 8, 16, 32; 1024 x 16, 32
   * - 1P
     - 64 x 64; 256 x 8, 16, 32, 48, 64; 512 x 8, 16, 32, 64; 1024 x 8, 16, 32, 64; 2048 x 64; 4096 x 8, 16

The 2P shapes 64 x 32 and 64 x 22 and the 1P shape 8192 x 32 have no bit mask
and are not used. Two 1P 4096 x 16 macros also hold 8192 x 32 in less area.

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

RESULTS

Stores
------

STORES
