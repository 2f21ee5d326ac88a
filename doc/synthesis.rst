Synthesis and layout
====================

The engine is synthesized and laid out with the stock OpenROAD flow on the
ASAP7 PDK. One configuration (``syn/config.mk``) and one set of constraints
(``syn/constraint.sdc``) serve all blocks and both builds, and
``syn/run.sh`` drives the flow. None of the targets in this document runs in
CI.

Running synthesis
-----------------

You run synthesis from the repository root with ``FLOW_HOME`` pointing to the
flow::

   make synth

This synthesizes the whole ``aq_top`` of the large build, with all 16 channel
engines, and then times the netlist at the slow (WC) and fast (BC) corners.
The small build is synthesized with ``AQ_BUILD=small make synth``. You pick
another block with ``AQ_TOP``, for example one channel engine of the small
build::

   AQ_BUILD=small AQ_TOP=aq_chan make synth

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``AQ_BUILD``
     - ``large`` (``small`` for ``make pnr``)
     - Build whose file list is read (``rtl/aq_large.f`` or ``rtl/aq_small.f``)
   * - ``AQ_TOP``
     - ``aq_top`` (none for ``make pnr``, which needs it)
     - Top module given to the flow as ``DESIGN_NAME``
   * - ``NUM_CORES``
     - 4
     - Threads the flow may use
   * - ``AQ_EXTRA_FILES``
     - empty
     - RTL files, relative to the repository root, added to the file list
   * - ``AQ_NETLIST``
     - empty
     - A synthesized netlist that the flow takes instead of synthesizing
   * - ``AQ_BLACKBOX``
     - empty
     - Modules left out of synthesis and timed through a model (see below)

Each run works in ``syn/build/<build>_<top>`` (``_pnr`` is appended for a
layout) and first copies ``rtl/`` there, which lets you keep editing the RTL
while a run is going. The file list is the list of the build without its
define line. The macro models of ``rtl/aq_models.f`` are not read, because
the macros come from their LEF and Liberty views and the flow hands each
cell of ``ADDITIONAL_LIBS`` to slang as a blackbox. ``make synth`` first
removes the synthesis results of its run folder (``clean_synth`` of the
flow). Otherwise the flow would keep an old netlist after a change to
``syn/config.mk`` or to the black boxes, because it synthesizes again only
when a source or library is newer than its netlist.

The results are found under ``reports/asap7/aquileia/base`` of the run folder:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``synth_stat.txt``
     - Cell, flop and macro counts and area per module
   * - ``aq_sta_WC.txt``
     - Setup at WC with the worst slack and TNS of all paths, the 10 worst
       paths of each clock with the reset tree, one line per last stage of
       the reset synchronizer (``reset stage``, with its net, load count,
       arrival, worst slack and the endpoint of that path), worst slack and
       TNS of the data-only view and of its internal paths, the worst
       register to register slack, the 300 worst endpoints, the 300 worst
       register to register endpoints and the 100 worst internal endpoints
   * - ``aq_sta_BC.txt``
     - Hold at BC with the worst slack, TNS, the number of endpoints with
       negative slack and how many of them are macro pins, and the 50 worst
       endpoints

You can repeat the timing of an existing netlist without synthesizing again
with ``syn/run.sh sta``. Note that it copies ``rtl/`` and the flow settings
again and writes the current commit to ``commit.txt``, although the netlist
stays that of the earlier run. ``syn/units.py`` sums the cells, macros and
area of ``synth_stat.txt`` per unit, for example two levels below the top::

   syn/units.py syn/build/large_aq_top/reports/asap7/aquileia/base/synth_stat.txt 2

A module that several instances share appears once in ``synth_stat.txt``,
under the name of its first instance. ``units.py`` counts the instances of
each module through the hierarchy, prints the count and adds each module
once per instance. The row ``aq_top.g_chan[0].u_chan`` therefore covers all
channel engines. A generate scope is counted as part of the instance below
it.

Leaving channel engines out
---------------------------

You can time a change outside the channel engines without mapping them, by
leaving ``aq_chan`` as a black box. This needs a run of the channel engine of
the same build first::

   AQ_BUILD=large AQ_TOP=aq_chan make synth
   AQ_BUILD=large AQ_BLACKBOX=aq_chan make synth

The second run works in ``syn/build/large_aq_top_bb_aq_chan``. It first
extracts a Liberty timing model of ``aq_chan`` at WC and at BC from the
netlist of the first run (``syn/model.tcl`` with ``write_timing_model`` of
OpenSTA) into ``models/`` of the run folder. It stops with an error if that
netlist is missing and warns if the RTL copy of that run differs from
``rtl/``. Synthesis then gets the module as ``SYNTH_BLACKBOXES``, and
``syn/blackbox.tcl`` marks it as a kept boundary and drops the parameters of
its instances. The timing reads the models beside the cell libraries and
times the paths between the top and the channel engines against the setup,
hold and clock-to-output figures of the synthesized channel. One model
serves all instances, because the channel engines are one module without
parameters and take their enable bit on the port ``i_enabled``. The run
stops at the netlist, because the ``synth`` target of the flow loads it into
OpenROAD, which needs a LEF view of each cell.

Note that the model comes from a netlist before placement with an ideal
clock and is therefore no better than the figures of the channel run. The
cell counts of such a run leave out the black boxes.

Flow settings
-------------

The netlist is elaborated by the slang frontend (``SYNTH_HDL_FRONTEND =
slang``) with ``SYNTH_ARGS = -noabc``. The hierarchy is kept
(``SYNTH_HIERARCHICAL = 1``), and ABC maps one module at a time on one
thread. Path names in the timing reports are instance paths such as
``g_chan[3].u_chan/u_seq/changed_r[0]``.

By default slang elaborates each instance into a separate module, even when
the instances are identical, and the flow would then map the channel engine
once per channel. ``SYNTH_SLANG_ARGS = --disable-instance-caching=false``
turns on instance caching in slang, and instances with the same parameters
then share one module. The module is named after its first instance (for
example ``aq_sched$aq_top.g_chan[0].u_chan.u_sched``), and the ABC pass of
the log lists no module of ``g_chan[1]`` or above. The slang frontend still
calls this mode experimental, which is one reason for the netlist simulation
below.

The flow keeps a module whose estimated size, less the kept modules below
it, is above ``SYNTH_MINIMUM_KEEP_SIZE`` (1,000 gate equivalents), and
merges a smaller one into its parent. The logic of ``aq_chan`` outside its
units is below that size and would be flattened into the top and mapped once
per channel. ``syn/canonicalize.tcl`` (``SYNTH_CANONICALIZE_TCL``) therefore
keeps ``aq_chan`` as well. The size pass does not look inside a module that
is already kept. The script therefore first makes the choice of the flow on
a copy of the design, keeps the same modules, and only then adds
``aq_chan``. It prints ``canonicalize: N modules kept by size, and aq_chan``
in the log of the first synthesis step, and it also marks the black boxes
through ``syn/blackbox.tcl``.

The flow refuses an inferred memory above 4,096 bits. Each larger array is
placed behind ``aq_ram_1rw`` or ``aq_ram_1r1w`` with one of these macros:

.. list-table::
   :header-rows: 1

   * - Macro
     - Ports
     - Used by
   * - ``fakeram_256x128``
     - 1RW
     - ``aq_prog_store``, ``aq_repair``, ``aq_ra_store``
   * - ``fakeregfile_128x64``
     - 1R1W
     - ``aq_cmp`` queues, ``aq_log_hist``, ``aq_ra`` input FIFO
   * - ``fakeregfile_64x64``
     - 1R1W
     - ``aq_chan`` operation FIFO, ``aq_log`` record FIFO and syndrome FIFO

``fakeram7_256x32`` and ``fakeram7_2048x39`` are listed in the configuration
for the wrappers but are not used by the RTL.

Timing is checked at ``CORNERS = WC BC``, setup at WC and hold at BC. The
floorplan keeps a 3 um halo around each macro (``MACRO_PLACE_HALO = 3 3``).
A 2 um halo left a power channel under a register file of ``aq_chan`` that
the grid generator could not repair (PDN-0179), and it left cells between
the register files of the small logger that the detailed placer could not
legalize (DPL-0036). Layouts before commit a119610 used a 5 um halo.

Constraints
-----------

``clk`` has a period of 2,083 ps (480 MHz) and ``i_tck`` one of 16,667 ps
(60 MHz). The two clocks are asynchronous to each other and meet only in
the TAP crossing. Each port other than
the clocks gets a separate maximum and minimum delay from the budgets in the
Timing budgets section of the interface specification. A port that is not a
top-level port (for example ``i_cfg`` of ``aq_chan`` synthesized alone) gets
the block port budget, which equals the array port budget. The constraints
stop with an error when a port other than ``clk`` and ``i_tck`` is left
without a budget.

There are two timing exceptions:

.. list-table::
   :header-rows: 1

   * - Paths
     - Constraint
     - Reason
   * - From ``rst_n`` and ``i_trst_n`` into a reset synchronizer
       (``u_rst_sync`` of the top and of the TAP)
     - False path
     - At the top level both raw resets feed only their synchronizers, and
       in any unit ``i_trst_n`` feeds only the TAP's own one. A unit laid
       out alone takes the synchronized engine reset on ``rst_n`` (the
       register access unit in its register file, crossing and APB slave),
       and those paths stay timed with the block port budget.
   * - Between ``clk`` and ``tck``
     - Into the first stages of the crossing synchronizers
       (``u_tap_cdc.u_req_sync`` and ``u_tap.u_sync``) a false path. Every
       other path a maximum delay of one ``clk`` period (2,083 ps) without
       clock latency, and no hold check
     - The request, the acknowledge, the ready flag and the status flags
       cross through two-flop synchronizers. The 49 payload bits
       (``req_write_r``, ``req_addr_r``, ``req_wdata_r``) are captured on
       ``clk`` after the synchronized request, and the 34 result bits
       (``status_r``, ``rdata_r``) on TCK after the synchronized
       acknowledge. Each is held under the handshake for at least two
       periods of the capturing clock, so one ``clk`` period bounds the
       skew between a payload bit and its request with room to spare.

The constraints stop with an error when a unit with ``i_tck`` lacks either
synchronizer first stage, so a renamed instance cannot turn the crossing
into an unconstrained path. The layout checks report the worst setup slack
of the ``rst_n`` paths and of each direction of the crossing (Layout checks).

Before placement the reset nets are not buffered. The timing script
therefore also reports a data-only view in which the synchronized reset is
cut. The synchronizer is far below the keep size and is flattened into the
top, and its flops (``u_rst_sync.*``) are cut. The output pins
``u_rst_sync/o_rst_n`` are cut instead when the module is kept, and
``rst_n`` is cut for a lone channel engine. Within the data-only view, the
register to register figure takes only paths between flops. The internal
view cuts all input and output ports and therefore adds the paths that start
or end at a macro or a black box.

Netlist simulation
------------------

You simulate the synthesized netlist of the small build after
``AQ_BUILD=small make synth`` with::

   make gls

The target reads
``syn/build/small_aq_top/results/asap7/aquileia/base/1_2_yosys.v``, the
ASAP7 cell models of the platform (the ``*RVT*.v`` files and ``empty.v`` of
``platforms/asap7/verilog/stdcell`` under ``FLOW_HOME``) and the macro
models of ``rtl/aq_models.f``. It runs the three tests below into
``build/gls`` and prints ``N passed, N failed``. A missing netlist, cell
model or tool is a failure, and so is a netlist that carries an initial
block or an initialized register, because the flow drops register initial
values silently. It warns when the RTL copy of the synthesis run differs
from ``rtl/``.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``GLS_STEPS``
     - ``reset march syndrome``
     - Tests to run
   * - ``GLS_TEST``
     - ``march_all``
     - Top-level test of the march step
   * - ``GLS_SYNDROME_TEST``
     - ``ecc_uncorrectable_double``
     - Top-level test of the syndrome step
   * - ``AQ_GLS_NETLIST``
     - the netlist of the small build
     - Netlist to simulate
   * - ``GLS_OPT``
     - ``-O1``
     - C++ optimization of the netlist model
   * - ``GLS_JOBS``
     - 2
     - C++ files compiled at a time

.. list-table::
   :header-rows: 1

   * - Test
     - Simulator
     - Checks
   * - Reset
     - Icarus Verilog (``dv/gls/aq_gls_reset_tb.sv``)
     - Each control output is known after reset, from X
   * - March
     - Verilator (``dv/tb/aq_tb.sv``)
     - One top-level test (``GLS_TEST``, ``march_all`` by default) against
       the scoreboard of the RTL tests
   * - Syndrome
     - Verilator (``dv/tb/aq_tb.sv``)
     - One syndrome-logging test (``GLS_SYNDROME_TEST``,
       ``ecc_uncorrectable_double`` by default) against the same scoreboard,
       with CORRECTED and UNCORRECTABLE events checked

The reset test starts the netlist from X, with no initial value in the
netlist, the cell models or the macro models. At least one of the outputs
below must be unknown before the first clock edge, or the test fails because
the netlist did not start from X. It holds ``rst_n`` and ``i_trst_n`` low
for 16 ``clk`` cycles with TCK running, releases both and samples the
outputs on each falling ``clk`` edge, from the fifth cycle of reset to
5,000 cycles after the release. Each sample of ``o_row_valid``,
``o_col_valid``, ``o_fuse_req``, ``o_rep_shift``, ``o_rep_update``,
``o_irq``, ``o_busy``, ``o_tdo_en``, ``o_pready`` and ``o_pslverr`` must be
0 or 1. The inputs are held idle with both array-port readies high and TMS
high. The fuse macro acknowledges each request with a blank word. The test
requires at least one fuse request, because the repair interface starts its
fuse load only after a quiet time of 1,024 cycles and the fuse and chain
outputs would otherwise be seen idle only.

The march and syndrome tests build the top-level testbench on the netlist
instead of the RTL. The testbench is built once and runs both tests, so a
failed build fails both. Icarus cannot build that testbench, which uses
unpacked structures, ``inside`` and DPI. Verilator 5.052 accepts the cell
models, including the UDP tables of the flops, and ignores their specify
blocks. Because Verilator has two states, X is checked by the Icarus test
alone.

Because the whole netlist needed 6.8 GB in Verilator, the build
verilates the channel engine once and shares it among its four instances.
``dv/gls/probes.py`` splits the netlist into the channel engine, renamed
``aq_chan``, and the rest of ``aq_top``. Verilator builds the channel engine
alone into a library (``--lib-create``, without ``--timing``) and then the
testbench around the top, with the wrapper of the library standing for each
channel engine. The ``--hierarchical`` mode of Verilator cannot be used,
because it verilates the block with all files of the testbench and refuses
to build a library with ``--timing`` once any of them holds a delay.

The syndrome test runs with the on-die ECC on (MODE.ECC_MODE = 1). The
default test places two stuck cells in each of five words per channel,
across data and check mats, and runs the syndrome-logging program. Some
reads of these words find one wrong cell and others find two, so the test
logs both CORRECTED and UNCORRECTABLE events, and a fail record for each
uncorrectable read with a wrong data cell. After the program, the testbench
compares ``CH_SYN_STATUS`` and the ``CH_CORRECTED``, ``CH_UNCORR`` and
``CH_SYN_DROPPED`` counters with the scoreboard and pops every entry of the
syndrome FIFO against its predicted event. The step also adds up the
CORRECTED and UNCORRECTABLE events that the scoreboard checked on the four
channels and fails when either sum is 0. Other tests of the ECC list pass
with one kind only (``ecc_correct_single`` and ``ecc_event_storm`` log
CORRECTED events alone), so a test given in ``GLS_SYNDROME_TEST`` must log
both.

The testbench reads ``u_disp.o_ch_adv_en``, ``u_disp.i_ch_room`` and
``g_chan[ch].u_chan.u_sched.o_reread_issued`` inside the engine. Because
nothing outside the library can reach into it, ``probes.py`` adds a port
(``o_probe_reread_issued``) to the channel engine that carries the re-read
pulse of the scheduler. It also adds generate blocks of the RTL names to the
top that carry the four ports. It fails when one of these instances or
ports is missing, or when the channel engines are not one module.

Running layout
--------------

The engine is laid out unit by unit, because a channel engine (about
105,000 cells in the small build) and the top are far past the 40,000 cells
that the flow routes in one or two hours. You lay out one unit with::

   AQ_BUILD=large AQ_TOP=aq_seq make pnr

``AQ_TOP`` must be given, and ``AQ_BUILD`` defaults to ``small``. The run
works in ``syn/build/<build>_<top>_pnr``. It copies ``rtl/`` and the flow
settings of ``syn/`` there, records the commit in ``commit.txt`` (with a
note when ``rtl/`` or ``syn/`` has uncommitted changes), and runs the flow to
its ``finish`` target. It then checks the layout with ``syn/pnr_check.tcl``
and prints the line of the unit in the layout report described below. You
can repeat the checks of a finished layout with::

   AQ_BUILD=large AQ_TOP=aq_seq bash syn/run.sh pnr-check

All units of both builds are listed in ``syn/pnr_units.txt``, and::

   make pnr-all

lays them out three at a time (``AQ_PNR_JOBS``) with two threads each, with
one log per unit in ``syn/build/pnr_logs``, and prints the report at the
end. ``make pnr-report`` prints the report of the runs that exist.

The detailed router takes most of the time and memory. On a shared 8-core
machine the small sequencer (11,000 cells) took 87 minutes and 3.7 GB, and
the router of the large analyzer front end (33,000 cells) passed 12 GB in
its first pass and was stopped by the kernel at 13 GB. You should therefore
lay out a unit past about 25,000 cells with ``AQ_PNR_JOBS=1`` or alone on a
24 GiB machine.

Units
~~~~~

Each unit is laid out with its module as the top and with the parameters
that its parent gives it (the module defaults). The data generator and the
operation FIFO are laid out together through the layout wrapper
``syn/aq_dgen_fifo.sv``, because each is too small to be worth a separate
layout. The wrapper connects ``aq_dgen`` to the FIFO in the same way as
``aq_chan`` and brings the push out as ``o_push``, because the room flag of
the channel is computed from it. ``run.sh`` adds ``syn/<top>.sv`` to the
file list when it exists.

The small analyzer (``aq_ra``, 39,579 cells after synthesis) is listed as
one unit. The large one has 53,628 cells, and its front end
(``aq_ra_front``) and allocator (``aq_ra_alloc``) are laid out separately.
The rest of the large analyzer is not laid out. Its remaining logic (final
control, verdicts, statistics and register window, 12,873 cells) and its
input FIFO (607 cells and a register file) can only be placed around the
front end and the allocator as hard blocks, which this flat flow does not
build. For the same reason the remaining logic of the channel
(configuration register, channel state and room flag) and of the top (reset
synchronizer) is not laid out.

Layout settings
~~~~~~~~~~~~~~~

The core is sized at 40 % utilization with a placement density of 0.55.
Before the floorplan, ``syn/floorplan.tcl`` grows the core of a unit whose
macros or pins would not fit, and prints the core it chose in the floorplan
log. The core of a unit with macros is made large enough that the cells at
the placement density and the macro footprints with their halos take at
most 65 % of it, because the macro placer failed at 94 % on the data
generator and FIFO (MPL-0040) and at 75 % on the small comparator with its
five register files (MPL-0003). Layouts before commit a119610 gave them at
most half of the core. The core side is at least 1.25 times the
largest macro with its halo, and at least 0.03 um per pin, because the pin
placer keeps two M4 or M5 tracks (0.096 um) between pins. The large repair
unit has 5,751 pins and failed pin placement (PPL-0024) at 40 %.

Router memory
~~~~~~~~~~~~~

The detailed router keeps most of its memory from pass to pass. For units of
about the same size, that part grows with the number of global-routing cells
(gcells of 0.57 um by 0.57 um) and therefore with the core area. The peak of
a pass lies 0.6 to 0.8 GB above it with four threads and 1.3 GB above it
with eight. The small scheduler and the small logger have about the same
number of instances, and were measured in their ``make pnr`` runs and in a
short run of the router (``AQ_TARGET=route`` with
``DETAILED_ROUTE_END_ITERATION=1``):

.. list-table::
   :header-rows: 1

   * - Unit
     - Core (um2)
     - Gcells
     - Threads
     - Held after the first pass (MB)
     - Peak of the first pass (MB)
   * - Small scheduler (15,775 cells)
     - 4,909
     - 126 x 126
     - 4
     - 4,379
     - 5,163
   * - Small logger, 5 um halo, half of the core for macros and cells
     - 29,256
     - 303 x 303
     - 4
     - 8,975
     - 9,559
   * - Small logger, 3 um halo, 65 % of the core for macros and cells
     - 17,662
     - 236 x 236
     - 8
     - 7,409
     - 8,753

A 5 um halo tripled the footprint of the small register files of the logger
(8.4 um by 28 um), and the rule that gave the macros and cells only half of
the core doubled it again. The present halo and share shrink the cores of
the units with macros by 20 to 40 %. The small logger went from 29,256 um2
to 17,662 um2, the large logger from 44,295 um2 to 26,305 um2, the large
analyzer front end from 31,228 um2 to 21,899 um2 and the small analyzer from
35,253 um2 to 24,614 um2. The core of the large repair unit is set by its
pins and stays at 29,776 um2. A 2 um halo gave a core of 15,439 um2 for the
small logger, on which detailed placement failed (Flow settings).

Hold is repaired with 10 ps to spare (``HOLD_SLACK_MARGIN``), because the
last repair runs on global-route parasitics and the final timing uses the
extracted ones.

Layout checks
~~~~~~~~~~~~~

``syn/pnr_check.tcl`` loads the final database with the extracted
parasitics and the propagated clock, and writes ``aq_pnr.txt`` to the
reports folder. ``syn/pnr_report.py`` reads it with ``5_route_drc.rpt`` of
the router, the router log and the synthesis reports, and prints one line
per unit. A unit passes when all of the following hold:

.. list-table::
   :header-rows: 1

   * - Check
     - Requirement
   * - Setup WNS at WC
     - 0 ps or more
   * - Hold WNS at BC
     - 0 ps or more
   * - Hold WNS at BC on the macro inputs (all inputs but the clocks)
     - 0 ps or more
   * - Violations in ``5_route_drc.rpt``
     - none
   * - Signal nets with two or more pins and no wire
     - none, and ``design_is_routed`` agrees
   * - Ports without both a minimum and a maximum delay in ``6_final.sdc``
     - none
   * - Setup slack at WC and hold slack at BC of the paths from ``rst_n``
     - timed, and 0 ps or more
   * - Setup slack at WC of the paths from ``tck`` to ``clk`` and from
       ``clk`` to ``tck``, in a unit with ``i_tck``
     - timed, and 0 ps or more
   * - Problems in ``synth_check.txt`` (Yosys ``check``, which finds
       combinational loops)
     - none
   * - Latch cells (``DHLx``, ``DLLx``) in ``synth_stat.txt``
     - none

Cells and area leave out fill and tap cells and count a macro as one cell,
and the utilization is that area over the core area. The report prints
``FAILED`` with the reason for a unit whose run folder, check file, DRC
report or any figure is missing, or whose ``aq_pnr.txt`` is older than the
``commit.txt`` of the run, and exits with 1 when any unit did not pass. The
columns ``rst_WC`` and ``cdc_WC`` give the worst setup slack of the ``rst_n``
paths and of the crossing.

Measured results
----------------

The figures below were measured on the whole ``aq_top`` with all channel
engines, after synthesis and before placement, with an ideal clock and
without wire parasitics. The commit of a row is the one whose RTL and flow
settings the run copied. Setup slack is given for all paths, for the
data-only view and for its register to register paths.

.. list-table::
   :header-rows: 1

   * - Build
     - Commit
     - Command
     - Cells
     - Macros
     - Area (um2)
     - WC setup WNS, TNS, all paths (ps)
     - WC setup WNS, data-only (ps)
     - WC register to register WNS (ps)
     - BC hold WNS (ps)
   * - small
     - 496f94e
     - ``AQ_BUILD=small make synth``
     - 492,321
     - 108
     - 110,172
     - 461, 0
     - 461
     - 461
     - -2
   * - large
     - 496f94e
     - ``make synth``
     - 2,359,686
     - 564
     - 511,343
     - 360, 0
     - 360
     - 360
     - -2
   * - small
     - 4f5a395
     - ``AQ_BUILD=small make synth``
     - 492,401
     - 108
     - 110,171
     - 461, 0
     - 461
     - 461
     - -2
   * - large
     - 4f5a395
     - ``make synth``
     - 2,360,630
     - 564
     - 511,414
     - 360, 0
     - 360
     - 360
     - -2
   * - small
     - 79de08f
     - ``AQ_BUILD=small make synth``
     - 493,113
     - 108
     - 110,299
     - 375, 0
     - 375
     - 375
     - -2
   * - large
     - 79de08f
     - ``make synth``
     - 2,367,652
     - 564
     - 512,230
     - 454, 0
     - 454
     - 454
     - -2
   * - small
     - 2fe422c
     - ``AQ_BUILD=small make synth``
     - 456,207
     - 104
     - 104,169
     - 420, 0
     - 420
     - 437
     - -2
   * - large
     - 2fe422c
     - ``make synth``
     - 2,214,303
     - 548
     - 486,328
     - 439, 0
     - 439
     - 454
     - -2
   * - small
     - a36eaf5
     - ``AQ_BUILD=small make synth``
     - 456,615
     - 104
     - 104,185
     - 421, 0
     - 421
     - 456
     - -2
   * - large
     - a36eaf5
     - ``make synth``
     - 2,211,861
     - 548
     - 486,049
     - 410, 0
     - 410
     - 454
     - -2
   * - small
     - bf1cef3
     - ``AQ_BUILD=small make synth``
     - 456,650
     - 104
     - 104,109
     - 351, 0
     - 351
     - 351
     - -2
   * - large
     - bf1cef3
     - ``make synth``
     - 2,206,916
     - 548
     - 485,387
     - 377, 0
     - 377
     - 473
     - -2
   * - small
     - b97ef11
     - ``AQ_BUILD=small make synth``
     - 457,519
     - 104
     - 104,200
     - 405, 0
     - 405
     - 405
     - -2
   * - large
     - ec991dc
     - ``make synth``
     - 2,206,981
     - 548
     - 485,061
     - 377, 0
     - 377
     - 468
     - -2

Commit 011e1e1 holds the RTL of release 1.1 (on-die ECC bypass and
syndrome logging), and 496f94e has the same RTL. Against 4f5a395 it adds
one term to the settled flag of the comparator, which now also waits for
its syndrome register. Both builds of 496f94e give the setup and hold slack
of 4f5a395 below, with 492,321 cells in the small build and 2,359,686 in the
large one, 108 and 564 macros, hold TNS -2,872 ps and -13,351 ps on the same
macro pins, and the reset stages of the channel engines at +1,069 ps (small)
and +1,237 ps (large, 95 loads). The large run took 14 minutes, synthesis
and timing together, beside a layout and a netlist simulation.

Commit 79eebd4 holds the earlier release 1.1 RTL of 4f5a395. Against 79de08f it changes
only the comparator, the logger and the dispatcher: a read return in the
four cycles before a start or in the start cycle keeps its spurious event,
and an abort isolates a blocked channel when the hang limit is 0. Both
builds of 4f5a395 meet setup in every view with TNS 0, and in both the
worst path lies in the analyzer front end (``u_ra/u_front/o_probe_col_eq``
to ``over_bound_r``), with +461 ps in the small build and +360 ps in the
large one. That unit did not change since 79de08f, whose large build had
+454 ps on the same path, so the difference comes from the synthesis of the
whole netlist and was not investigated further. The reset stages pass with
+709 ps (small, 47 loads) and +700 ps (large, 55 loads) for the top, and
+1,069 ps and +1,233 ps for the channel engines, which have 95 and 101
loads. Hold slack at BC is -2 ps on macro pins only (3,250 and 14,724
endpoints, TNS -2,876 ps and -13,377 ps). The macro counts are those of
79de08f. The small run took 6 minutes for synthesis and timing, beside
layouts and simulations. The timing of the large run was stopped at WC by
the kernel for lack of memory in a shared memory group, and ``AQ_BUILD=large
bash syn/run.sh sta`` timed the same netlist again at both corners.

Commit 79de08f holds the earlier release 1.1 RTL, with the fuse acknowledge,
the fuse read data and the fuse timeout limit registered in the repair
unit. Both builds meet setup in
every view with TNS 0. The worst path of the small build lies in the
sequencer (``u_seq/u_fetch.u_queue/rd_ptr_r`` to ``u_seq/changed_r``,
+375 ps), a unit the feature did not change, and that of the large build in
the analyzer front end (+454 ps). No input port path is the worst path any
longer. The reset stages pass with +711 ps (small) and +703 ps (large) for
the top and +1,026 ps and +1,090 ps for the channel engines, which have 81
and 106 loads. Hold slack at BC is -2 ps on macro pins only (3,254 and
14,680 endpoints). The macro count is that of release 1.0 plus one
``fakeregfile_64x64`` syndrome FIFO per channel engine (108 against 104 in
the small build and 564 against 548 in the large one), so the expected check
bits add no register file to the outstanding-read queue. The small run took 7 minutes
and the large one 14 minutes, synthesis and timing together, with four
threads beside a layout. An earlier run of dee98a6, before the analyzer
window and fuse changes, gave the same slack in the small build and +434 ps
on all paths in the large build, on the path from ``i_fuse_ack`` into the
repair unit.

Commits b97ef11 and ec991dc hold the RTL of release 1.0. Commit 2fe422c
holds the release RTL, which adds four changes to it. The program store
serves program reads of the register window ahead of channel fetches
(``aq_prog_store``), and the TAP crossing stays not ready after a reset
until the request drops (``aq_tap_cdc``). An APB transfer that was taken
before an engine reset and is cut off by it ends with PSLVERR (``aq_apb``),
and the repair interface keeps one pending flag per channel and bank and
holds the channel set and bank count of a command in flops (``aq_repair``).
No other file under ``rtl/`` differs. Commit a36eaf5 holds all but the last
part of the repair change. Commit bf1cef3 holds
the first three of these changes (the earlier release RTL of afbb7a3).
Between ec991dc and a36eaf5 the flow settings changed only for the layout
steps (macro halo, hold margin and global routing capacity), which synthesis
and the timing script do not read. The older rows are kept for comparison.

Both builds meet setup on all paths, and the setup TNS is zero in all
views. In both builds the worst path of all paths and of the data-only view
runs from an input port into the repair unit, and the worst register to
register path lies in the analyzer front end (Worst paths). Both builds
clear the 15 % of the period (312 ps) aimed at register to register before
placement, the small one by 144 ps and the large one by 142 ps. The log of
each run lists no ABC run for a module of ``g_chan[1]`` or above, which
shows that the channel engine was mapped once in each build. The check pass
of both runs reports no problem, and neither netlist contains a latch.

The channel engines have the same RTL in all four commits, but the slack of
the small build moved. Its worst slack was 351 ps in each view on bf1cef3
(and on c469489, which holds the same RTL) and is 421 ps on a36eaf5, with
456 ps register to register. On b97ef11 it was 405 ps. The worst register to
register slack of the large build went from 468 ps on ec991dc and 473 ps on
bf1cef3 to 454 ps. The cause of these changes was not investigated.

The runs of 2fe422c used two threads and ran one after the other, at a
lower priority beside the CI run of the same commit, the netlist simulation
below and the detection and rate runs. In both builds the worst path runs from a
fuse input port into the repair unit, from ``i_fuse_rdata`` to
``u_repair/err_bank_r`` with 420 ps in the small build and from
``i_fuse_ack`` to ``u_repair/fuse_words_r`` with 439 ps in the large build.
The worst register to register paths have 437 ps and 454 ps. The reset stages of 2fe422c pass with
731 ps (small) and 738 ps (large) for the top and 1,150 ps and 1,072 ps for
the channel engines, which have 74 and 88 loads. Both runs report hold
slack -2 ps at BC on macro pins only (2,890 and 13,127 endpoints). The
per-unit, reset stage and worst path tables of this section and the ones
after it are of a36eaf5, which differs only in the repair interface.

The runs of a36eaf5 used two threads (``NUM_CORES=2``) and ran one after
the other, the large one starting when the small one had finished. They
were pinned to six cores of the 8-core machine, which they shared with a
layout of the large repair unit (placement and global routing), the netlist
simulation below, top-level testbench builds and lighter jobs. The small
build took 5.2 minutes to synthesize and 1.5 minutes to time, and the large
one 6.7 minutes and 7.0 minutes. Yosys stayed under 1 GB in both (0.7 GB
and 0.8 GB). The last step of the ``synth`` target of the flow loads the
netlist into OpenROAD, which took 1.3 GB for the small build and 5.2 GB for
the large one. The memory of the timing was not recorded for these runs.

Cells per unit
~~~~~~~~~~~~~~

The table sums the ``synth_stat.txt`` of both runs of a36eaf5 with
``syn/units.py`` at depths 1 to 3. Each row of a channel unit covers all
channel engines (16 in the large build, 4 in the small one). A macro counts
as one cell. Because modules below the keep size are merged into their
parents (Flow settings), the data generator is counted with the other logic
of the channel. In the small build the logic of the program store is
counted with the other logic of the top.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instance
     - Large cells
     - Large area (um2)
     - Small cells
     - Small area (um2)
   * - Sequencer
     - ``g_chan[*].u_chan.u_seq``
     - 167,632
     - 22,735
     - 40,924
     - 5,608
   * - Address generator
     - ``g_chan[*].u_chan.u_agen``
     - 268,752
     - 30,934
     - 67,440
     - 7,742
   * - Data generator and channel control
     - ``g_chan[*].u_chan.u_dgen``, ``g_chan[*].u_chan``
     - 16,768
     - 3,698
     - 3,372
     - 784
   * - Operation FIFO
     - ``g_chan[*].u_chan.u_op_fifo``
     - 26,832
     - 10,890
     - 4,956
     - 2,483
   * - Scheduler
     - ``g_chan[*].u_chan.u_sched``
     - 352,928
     - 43,675
     - 62,876
     - 7,874
   * - Comparator
     - ``g_chan[*].u_chan.u_cmp``
     - 133,904
     - 44,947
     - 24,808
     - 8,920
   * - Logger
     - ``g_chan[*].u_chan.u_log``
     - 315,376
     - 137,287
     - 59,516
     - 23,101
   * - Analyzer front end
     - ``g_chan[*].u_chan.u_ra.u_front``
     - 542,016
     - 137,049
     - 101,180
     - 29,621
   * - Analyzer input FIFO
     - ``g_chan[*].u_chan.u_ra.u_fifo``
     - 9,776
     - 5,696
     - 2,468
     - 1,421
   * - Allocator
     - ``g_chan[*].u_chan.u_ra.u_alloc``
     - 110,000
     - 15,412
     - 27,476
     - 3,838
   * - Analyzer, other logic
     - ``g_chan[*].u_chan.u_ra``
     - 203,248
     - 20,374
     - 28,556
     - 3,116
   * - Channel engines
     - ``g_chan[*].u_chan``
     - 2,147,232
     - 472,697
     - 423,572
     - 94,509
   * - Register access (APB, registers, TAP)
     - ``u_access``
     - 9,786
     - 1,156
     - 6,652
     - 893
   * - Program store
     - ``u_prog_store``
     - 1,042
     - 2,856
     - 2
     - 2,752
   * - Program checker
     - ``u_prog_check``
     - 13,121
     - 1,613
     - 13,149
     - 1,613
   * - Dispatcher
     - ``u_disp``
     - 5,576
     - 753
     - 1,642
     - 228
   * - Repair
     - ``u_repair``
     - 35,085
     - 6,967
     - 11,155
     - 4,146
   * - Top, other logic
     - ``aq_top``
     - 19
     - 7
     - 443
     - 45
   * - Whole engine
     - ``aq_top``
     - 2,211,861
     - 486,049
     - 456,615
     - 104,185

A channel engine holds 134,202 cells and 34 macros in the large build and
105,893 cells and 25 macros in the small one. The rest of the top holds 4
macros in either build. The syndrome FIFO of release 1.1 adds one
``fakeregfile_64x64`` to each channel engine, which then holds 35 macros in
the large build and 26 in the small one, so that the whole engine holds 564
and 108 macros. The runs in this section predate it. The other logic of the
top is the reset synchronizer (Paths from the reset synchronizer).

Against the runs of b97ef11 (small) and ec991dc (large), several channel
units whose RTL is the same differ by up to 320 cells per instance, for
example the small analyzer front end (320 fewer) and the large sequencer
(160 more). The cause was not investigated.

Worst paths
~~~~~~~~~~~

In both builds of a36eaf5 the worst path of all paths and of the data-only
view starts at a fuse input port. In the small build it runs from
``i_fuse_rdata`` to the error flops of the repair unit
(``u_repair/err_bank_r`` and ``err_ch_r``, 421 ps). In the large build it
runs from ``i_fuse_ack`` to the count of programmed fuse words
(``u_repair/fuse_words_r``, 410 ps). The worst register to register path of
the small build runs from the registered row match of the analyzer front
end (``u_ra/u_front/o_probe_row_eq``) to its registered bound check
(``u_ra/u_front/over_bound_r``, 456 ps). In the large build it runs from the
registered column match (``u_ra/u_front/o_probe_col_eq``) to the sparse
counts (``u_ra/u_front/o_sparse``, 454 ps). The gates of these paths were
not read.

The rest of this section describes the timing reports of the runs of
315098d, which had the RTL of bf1cef3 without the APB change and the slacks
of the bf1cef3 rows. In the small build the worst path of each view (351 ps)
ends at the registered bound check of the analyzer front end
(``u_ra/u_front/over_bound_r``) in each channel. The flop takes the
comparison of the next sparse count with the bound of the bank, and the path
runs through about 35 gates from the registered row match of the sparse
store (``row_eq_r``, which leaves the module as
``u_ra/u_front/o_probe_row_eq``). The sparse counts
(``u_ra/u_front/o_sparse``, 468 to 478 ps) follow from the same start.

The 300 worst endpoints of the data-only view also hold the program bound,
the error flops of the repair unit and the must-repair lists of the front
end. The program bound (``u_prog_check/o_bound``) has 496 ps from the column
register ``u_prog_check/u_sweep/col5_r``. Five input paths run from
``i_fuse_rdata`` to the error flops (``u_repair/err_bank_r`` and
``err_ch_r``) with 474 ps. The must-repair lists (``u_ra/u_front/o_must_row``
and ``o_must_col``) have 501 to 503 ps from the pending mask of the cascade
check (``u_ra/u_front/pending_r``). The register to register view holds the
same endpoints without the input paths.

In the large build the worst path runs from ``i_fuse_ack`` to the count of
programmed fuse words (``u_repair/fuse_words_r``). It starts at half the
period, the input budget of the port, and goes through the fuse handshake
and the carry chain of the 16-bit counter. Four endpoints of this counter
lie between 377 and 449 ps, and ``i_fuse_rdata`` reaches
``u_repair/err_bank_r`` with 458 ps. All other endpoints of the 300 worst,
and all of the 300 worst register to register endpoints, are must-repair row
lists of the analyzer front end (``u_ra/u_front/o_must_row``, 473 ps from
``u_ra/u_front/pending_r``) in the channels. The program checker path,
which was the worst register to register path of ec991dc with 468 ps, is
not among them, and its slack is therefore 473 ps or more.

Paths from the reset synchronizer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine reset synchronizer (``u_rst_sync``) has one last stage per
channel engine and one for the rest of the top, set by the ``COPIES``
parameter of ``aq_reset_sync``. Each stage carries the ``keep`` attribute,
because synthesis would otherwise merge the equal flops back into one. Both
netlists hold each stage as a separate ``DFFHQx4``, named
``u_rst_sync.o_rst_n[0]`` for the top and ``u_rst_sync.o_rst_n[1]`` to
``[4]`` (small) or ``[16]`` (large) for the channel engines. Synthesis
buffers the reset inside each kept module, but the net that a stage drives
across the hierarchy is left to placement.

The table gives the ``reset stage`` lines of ``aq_sta_WC.txt`` of the runs
of a36eaf5. The loads are the cell input pins that the stage reaches
through the hierarchy, and the worst endpoint is that of the worst path
from the stage. All channel stages of a build have the same figures.

.. list-table::
   :header-rows: 1

   * - Build
     - Commit
     - Stage
     - Reset of
     - Loads
     - Clock to output (ps)
     - WC setup WNS (ps)
     - Worst endpoint
   * - small
     - a36eaf5
     - ``o_rst_n[0]``
     - rest of the top
     - 33
     - 129
     - 731
     - ``o_fuse_req``
   * - small
     - a36eaf5
     - ``o_rst_n[1]`` to ``[4]``
     - one channel engine each
     - 79
     - 172
     - 1,135
     - ``u_agen/u_walk/inner_r``
   * - large
     - a36eaf5
     - ``o_rst_n[0]``
     - rest of the top
     - 59
     - 154
     - 739
     - ``o_rep_update``
   * - large
     - a36eaf5
     - ``o_rst_n[1]`` to ``[16]``
     - one channel engine each
     - 92
     - 183
     - 1,115
     - ``u_agen/u_walk/mask_lower_r``

All reset paths pass in both builds, and the worst path of the whole engine
is therefore a data path. The worst path from the stage of the top ends at
``o_fuse_req`` in the small build and at ``o_rep_update`` in the large one,
two outputs of the repair interface. In a channel engine the worst path from
the stage ends in the walker of the address generator. On b97ef11 and
ec991dc the same stage reached the walker with 1,078 and 1,090 ps, through
the sequencer, which gates its token ready (``o_tok_ready``) with ``rst_n``,
and about 800 ps of logic. Because the report gives only the endpoints of
the paths of a36eaf5, their gates were not read. On b97ef11 and ec991dc the
stage of the top had 44 and 43 loads and the channel stages 72 and 97.

Before the stages were split, one flop drove the reset of the whole engine
(1,643 pins in the large build) with a clock-to-output delay of 1,525 ps,
and the large build missed setup by 1,081 ps at ``o_fuse_req``. A
report-only timing run through a modelled reset tree showed then that the
failure was the missing buffering. The reset paths now pass in the
synthesized netlist itself, but the nets still carry no wire delay here, so
these paths must be timed again after placement.

Hold before buffering
~~~~~~~~~~~~~~~~~~~~~

All endpoints with negative hold slack at BC are address or data pins of
macros driven straight from a flop (clock-to-output 48 ps against a macro
hold time of 50 ps). There are 13,125 such endpoints in the large build and
2,882 in the small one, with a hold TNS of -11,710 ps and -2,499 ps
(a36eaf5). No flop endpoint has negative hold slack. Because these paths
have well over a nanosecond of setup slack, the hold repair of
``repair_timing`` after clock tree synthesis is expected to fix each of them
with one delay cell. The whole engine was not laid out, but in all finished
unit layouts below the macro inputs have positive hold slack at BC.

Netlist simulation results
~~~~~~~~~~~~~~~~~~~~~~~~~~

The netlist of the small build of dee98a6, the release 1.1 RTL before the
analyzer window and fuse input changes, passed all three tests in one run of
``make gls`` (29 minutes in all, beside a layout and the large synthesis, at
most 6.0 GB):

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Run time
     - Notes
   * - Reset
     - passed
     - 574 s in Icarus, of which 72 s to build
     - 50,120 samples without X or Z, 9 of the 10 control outputs unknown
       before the first clock, 384 fuse requests and 1,924 chain shifts
   * - ``march_all``
     - passed
     - 269 s of simulation
     - channel engine library built in 434 s and the testbench in 231 s,
       3,312 cycles, 6 or 7 fail records per channel
   * - ``ecc_uncorrectable_double``
     - passed
     - 256 s of simulation
     - ECC on, 1,725 cycles, 14 CORRECTED and 32 UNCORRECTABLE events,
       the counters, CH_SYN_STATUS and every syndrome FIFO entry checked by
       the scoreboard

The netlist of 496f94e, whose RTL is that of release 1.1, passed the same
three tests in one run of ``make gls`` beside a layout and the start of a CI
run: the reset test with 50,120 samples without X or Z, 384 fuse requests
and 1,317 chain shifts (504 s in Icarus), ``march_all`` with 6 or 7 fail
records per channel (239 s of simulation) and ``ecc_uncorrectable_double``
with 14 CORRECTED and 32 UNCORRECTABLE events (235 s). The channel engine
library took 339 s to build and the testbench 197 s.

The netlist of 4f5a395, whose RTL differs from it in one term of the
settled flag of the comparator, passed the same
three tests in one run of ``make gls`` beside layouts and simulations: the
reset test with 50,120 samples without X or Z, 384 fuse requests and 1,317
chain shifts (525 s in Icarus), ``march_all`` with 6 or 7 fail records per
channel (239 s of simulation) and ``ecc_uncorrectable_double`` with 14
CORRECTED and 32 UNCORRECTABLE events (235 s). The channel engine library
took 360 s to build and the testbench 211 s.

The netlist of 79de08f, the earlier release 1.1 RTL, passed the same three tests:
the reset test with 50,120 samples without X or Z (542 s), ``march_all``
(251 s of simulation) and ``ecc_uncorrectable_double`` with the same 14
CORRECTED and 32 UNCORRECTABLE events (245 s). Its reset test saw 1,317
chain shifts in its window instead of 1,924, because the registered fuse
inputs make the fuse load longer, so fewer shifts fall in the same window. The run was
stopped for 24 minutes while a CI run used the machine.

These results come from one run of ``make gls`` on the netlist of the small
build of 2fe422c, the release RTL, with the defaults ``GLS_OPT=-O1`` and
``GLS_JOBS=2``. It ran at a lower priority beside the CI run of the same
commit and the detection and rate runs. The netlist of a36eaf5 passed the
reset test in the same way (489 s).

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Run time
     - Notes
   * - Reset
     - passed
     - 617 s in Icarus, of which 95 s to build
     - 9 of the 10 control outputs unknown before the first clock, 50,120
       samples without X or Z, 384 fuse requests and 1,924 chain shifts
       after reset
   * - ``march_all``
     - passed
     - 218 s of simulation
     - Verilator, channel engine library built in 438 s and the testbench
       in 209 s, checked by the same scoreboard as the RTL test

The 384 fuse requests are one per fuse word of the small build (4
channels, 8 banks and 12 spares). The march test runs March C- with
injected faults and array backpressure on all channels. It ended after
3,312 cycles with 6 or 7 fail records per channel, which the scoreboard
checked.

The netlist of b97ef11 passed both tests in the same way, with the same
counts. Its reset test took 920 s and its march test 565 s of simulation
and 29 minutes in all, on a machine shared with two layouts and other
simulations.

Layout results
--------------

The table gives the line of ``make pnr-report`` for each unit whose layout
reached ``finish``. Each row was produced by::

   AQ_BUILD=<build> AQ_TOP=<unit> make pnr

with the build and unit of the row. The commit is the one recorded in
``commit.txt`` of the run and names the RTL and the flow settings that the
run copied. Slack is given in ps as WNS and TNS, and the macro column gives the
worst hold slack at BC on the macro inputs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Commit
     - Cells
     - Area (um2)
     - Utilization
     - WC setup WNS, TNS
     - BC hold WNS, TNS
     - Macro hold
     - DRC
     - Unrouted nets
     - Result
   * - ``aq_seq``
     - small
     - a86c217
     - 11,082
     - 1,500
     - 0.43
     - 90.6, 0.0
     - 48.9, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_dgen_fifo``
     - small
     - edb1699
     - 1,978
     - 723
     - 0.30
     - 618.1, 0.0
     - 14.2, 0.0
     - 14.2
     - 0
     - 0
     - pass
   * - ``aq_disp``
     - small
     - 55f1887
     - 1,752
     - 243
     - 0.43
     - 280.7, 0.0
     - 45.9, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_prog_store``
     - small
     - 315098d
     - 1,043
     - 2,899
     - 0.23
     - 134.7, 0.0
     - 39.4, 0.0
     - 39.4
     - 0
     - 0
     - pass
   * - ``aq_ra_alloc``
     - large
     - 4a82978
     - 6,860
     - 986
     - 0.41
     - 574.0, 0.0
     - 48.2, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_sched``
     - small
     - 3822217
     - 15,775
     - 2,018
     - 0.41
     - 112.8, 0.0
     - 49.0, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_cmp``
     - small
     - 93d9fb0
     - 7,503
     - 2,362
     - 0.21
     - 338.4, 0.0
     - 5.4, 0.0
     - 5.4
     - 0
     - 0
     - pass
   * - ``aq_prog_check``
     - small
     - eb9f4f5
     - 13,114
     - 1,639
     - 0.42
     - 60.9, 0.0
     - 44.9, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_prog_store``
     - large
     - 315098d
     - 1,543
     - 2,954
     - 0.23
     - 26.8, 0.0
     - 28.2, 0.0
     - 28.2
     - 0
     - 0
     - pass
   * - ``aq_seq``
     - large
     - 68761e8
     - 11,322
     - 1,520
     - 0.43
     - 112.7, 0.0
     - 50.9, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_dgen_fifo``
     - large
     - 68761e8
     - 2,543
     - 809
     - 0.21
     - 702.5, 0.0
     - 6.8, 0.0
     - 6.8
     - 0
     - 0
     - pass
   * - ``aq_cmp``
     - large
     - 68761e8
     - 10,777
     - 3,045
     - 0.22
     - 327.6, 0.0
     - 24.4, 0.0
     - 24.4
     - 0
     - 0
     - pass
   * - ``aq_disp``
     - large
     - 68761e8
     - 6,006
     - 806
     - 0.43
     - 195.6, 0.0
     - 45.1, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_repair``
     - small
     - eb9f4f5
     - 12,601
     - 4,302
     - 0.29
     - 37.0, 0.0
     - 5.1, 0.0
     - 5.1
     - 0
     - 0
     - pass
   * - ``aq_repair``
     - small
     - 2753629
     - 14,574
     - 4,492
     - 0.35
     - 21.7, 0.0
     - 34.5, 0.0
     - 34.5
     - 0
     - 0
     - pass
   * - ``aq_prog_check``
     - large
     - eb9f4f5
     - 12,789
     - 1,609
     - 0.41
     - 105.5, 0.0
     - 47.6, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_agen``
     - large
     - e7e59ed
     - 16,469
     - 1,956
     - 0.40
     - 96.6, 0.0
     - 51.6, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_sched``
     - large
     - c41bd6f
     - 21,669
     - 2,785
     - 0.41
     - 115.4, 0.0
     - 50.5, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_agen``
     - small
     - 4c207a5
     - 16,262
     - 1,927
     - 0.40
     - 112.1, 0.0
     - 50.3, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_access``
     - large
     - afbb7a3
     - 11,689
     - 1,322
     - 0.13
     - 507.4, 0.0
     - 30.9, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_access``
     - small
     - afbb7a3
     - 7,491
     - 982
     - 0.44
     - 658.8, 0.0
     - 31.2, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_ra_front``
     - large
     - a119610
     - 38,013
     - 9,130
     - 0.42
     - 22.2, 0.0
     - 0.7, 0.0
     - 0.7
     - 0
     - 0
     - pass
   * - ``aq_repair``
     - large
     - 0036c94
     - 39,176
     - 7,202
     - 0.24
     - 14.4, 0.0
     - 12.1, 0.0
     - 12.1
     - 0
     - 0
     - pass
   * - ``aq_repair``
     - large
     - a36eaf5
     - 46,277
     - 7,956
     - 0.27
     - -29.0, -78.0
     - 2.1, 0.0
     - 2.1
     - 0
     - 0
     - fail (WC setup)
   * - ``aq_repair``
     - large
     - 2753629
     - 46,184
     - 7,958
     - 0.27
     - -42.0, -229.7
     - 19.4, 0.0
     - 19.4
     - 0
     - 0
     - fail (WC setup)
   * - ``aq_repair``
     - small
     - 79de08f
     - 15,447
     - 4,555
     - 0.36
     - 34.0, 0.0
     - 18.5, 0.0
     - 18.5
     - 0
     - 0
     - pass
   * - ``aq_repair``
     - large
     - 79de08f
     - 45,690
     - 7,972
     - 0.27
     - 13.1, 0.0
     - 18.8, 0.0
     - 18.8
     - 0
     - 0
     - pass
   * - ``aq_ra``
     - small
     - a119610
     - 40,852
     - 9,823
     - 0.40
     - 16.2, 0.0
     - 4.3, 0.0
     - 4.3
     - 0
     - 0
     - pass
   * - ``aq_log``
     - large
     - a119610
     - 24,486
     - 9,120
     - 0.35
     - 241.2, 0.0
     - 29.3, 0.0
     - 29.3
     - 0
     - 0
     - pass
   * - ``aq_log``
     - small
     - a119610
     - 17,244
     - 6,056
     - 0.34
     - 345.2, 0.0
     - 17.1, 0.0
     - 17.1
     - 0
     - 0
     - pass
   * - ``aq_log``
     - small
     - dee98a6
     - 21,551
     - 6,858
     - 0.35
     - 364.5, 0.0
     - 8.2, 0.0
     - 8.2
     - 0
     - 0
     - pass
   * - ``aq_ra``
     - small
     - 292b41e
     - 41,166
     - 9,846
     - 0.40
     - 98.7, 0.0
     - 6.5, 0.0
     - 6.5
     - 0
     - 0
     - pass
   * - ``aq_dgen_fifo``
     - small
     - 292b41e
     - 2,080
     - 741
     - 0.34
     - 791.8, 0.0
     - 10.1, 0.0
     - 10.1
     - 0
     - 0
     - pass
   * - ``aq_disp``
     - small
     - 4f5a395
     - 1,797
     - 245
     - 0.43
     - 274.3, 0.0
     - 42.4, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_dgen_fifo``
     - large
     - 4f5a395
     - 2,709
     - 836
     - 0.34
     - 715.7, 0.0
     - 8.3, 0.0
     - 8.3
     - 0
     - 0
     - pass
   * - ``aq_cmp``
     - small
     - 4f5a395
     - 12,917
     - 3,165
     - 0.36
     - 328.8, 0.0
     - 7.6, 0.0
     - 7.6
     - 0
     - 0
     - pass
   * - ``aq_disp``
     - large
     - 4f5a395
     - 6,182
     - 823
     - 0.43
     - 158.0, 0.0
     - 43.0, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_access``
     - small
     - 4f5a395
     - 7,516
     - 988
     - 0.44
     - 664.1, 0.0
     - 28.5, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_ra_alloc``
     - large
     - 4f5a395
     - 6,860
     - 986
     - 0.41
     - 574.0, 0.0
     - 48.2, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_cmp``
     - large
     - 4f5a395
     - 16,711
     - 3,932
     - 0.36
     - 306.7, 0.0
     - 14.6, 0.0
     - 14.6
     - 0
     - 0
     - pass
   * - ``aq_log``
     - small
     - 4f5a395
     - 21,132
     - 6,819
     - 0.35
     - 240.1, 0.0
     - 30.1, 0.0
     - 30.1
     - 0
     - 0
     - pass
   * - ``aq_access``
     - large
     - 4f5a395
     - 11,849
     - 1,340
     - 0.13
     - 583.8, 0.0
     - 30.7, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_cmp``
     - small
     - 496f94e
     - 13,586
     - 3,216
     - 0.36
     - 308.5, 0.0
     - 7.0, 0.0
     - 7.0
     - 0
     - 0
     - pass
   * - ``aq_access``
     - small
     - ce9d40b
     - 7,538
     - 988
     - 0.44
     - 659.3, 0.0
     - 30.4, 0.0
     - -
     - 0
     - 0
     - pass
   * - ``aq_access``
     - large
     - ce9d40b
     - 11,675
     - 1,325
     - 0.13
     - 626.3, 0.0
     - 27.8, 0.0
     - -
     - 0
     - 0
     - pass

The runs of 68761e8 and 44a4e56 shared the machine two or three at a time,
with two threads each, beside simulation and synthesis builds. The large
sequencer took 57 minutes of wall-clock time and 4.1 GB of peak memory, the
large data generator and FIFO 25 minutes and 2.7 GB, the large comparator
73 minutes and 6.2 GB, the large dispatcher 33 minutes and 2.6 GB, and the
large program checker 80 minutes and 4.4 GB (44a4e56). The large address
generator of e7e59ed took 92 minutes and 5.3 GB, and the large scheduler of
c41bd6f took 109 minutes and 7.0 GB.

The runs of 4c207a5 and eb9f4f5 ran two or three at a time on four cores,
beside the synthesis, figure and CI runs of the release. The small address
generator took 94 minutes and 5.4 GB, the small register access unit 44
minutes and 3.0 GB, the large register access unit 74 minutes and 6.8 GB,
the small repair unit 124 minutes and 6.6 GB, the small program checker
81 minutes and 4.5 GB, and the large program checker 79 minutes and 4.5 GB.

The runs of 3822217 and a119610 had the machine to themselves while their
detailed routers ran, with eight router threads, except the small
scheduler, whose router (four threads) shared the machine with the short
router run of the small logger. The units of a119610 were first taken to
global routing side by side, two threads each, and then routed and finished
one at a time. The wall-clock times and the peak memory of the router were:

.. list-table::
   :header-rows: 1

   * - Unit
     - To global route (min)
     - Route and finish (min)
     - Detailed route (min)
     - Router peak (GB)
   * - Small scheduler (3822217)
     - 22 for the whole run
     -
     - 12.1
     - 5.6
   * - Small logger
     - 7.9
     - 12.1
     - 8.9
     - 9.6
   * - Large analyzer front end
     - 20.4
     - 29.3
     - 23.5
     - 16.3
   * - Large logger
     - 10.8
     - 18.5
     - 14.4
     - 13.7
   * - Small analyzer
     - 18.0
     - 29.9
     - 23.6
     - 16.5
   * - Large repair unit (0036c94)
     - 40.9 for global routing to the checks
     -
     - 27.2
     - 21.1

The program store and register access unit were laid out again after the
arbiter of the program store (fa50a85), the TAP crossing (315098d) and the APB
slave (afbb7a3) changed. The four runs started from copies of main, two
threads each, two or four at a time beside top-level simulations, the
whole-engine syntheses and a two-core CI run. The small program store took
22 minutes and 3.4 GB, the large one 27 minutes and 3.6 GB, the small
register access unit 21 minutes and 3.4 GB and the large one 28 minutes and
6.9 GB (wall clock and peak memory of the whole run).

A row is on the release RTL for its unit when no file of the unit, of the
package or of the modules it instantiates differs from commit afbb7a3.
Between the commit of a row and 0ebda45, ``aq_pkg`` gained only the version
constants and ``aq_reset_sync`` only its copies, which none of these units
use apart from the register access unit. From 0ebda45 to afbb7a3 only
``aq_prog_store``, ``aq_tap_cdc`` and ``aq_apb`` changed under ``rtl/``. The
program store rows name 315098d, whose program store is that of afbb7a3,
and the register access rows name afbb7a3. On this reading every row except
those of ``aq_repair`` is on the release RTL.

The repair unit changed twice after afbb7a3. Commit a36eaf5 keeps a pending
merge flag for each channel and bank, and 2fe422c, the release RTL, holds the
channel set and bank count of a command in flops. The large repair unit of
a36eaf5 was laid out with six threads, alone on the machine while its router
ran (37 minutes, 21.3 GB at the peak, 62 minutes for the whole run). It
routed with no DRC violation and met hold, but missed setup at WC by 29.0 ps
(TNS -78.0 ps) on paths from the ``i_cfg`` inputs through the verdict check
to ``ur_bank_r``. These paths carry the 40 % input budget and, in a36eaf5,
the larger fanout of the channel enables and bank count, which also drive
the pending-flag scope. Commit 2fe422c takes those inputs off the check and
merge paths. The large repair unit of 2fe422c was laid out from commit
2753629, whose ``rtl/`` is that of 2fe422c, with eight threads. Its router
ran beside unit-testbench builds that were held to 3 GiB of memory and a
lower priority, and took 75 minutes and 21.9 GB at the peak (131 minutes for
the whole run). It routed with no DRC violation and met hold at BC with
19.4 ps to spare, but missed setup at WC by 42.0 ps (TNS -229.7 ps). The
failing paths now run from the ``i_fuse_ack`` input through the fuse
timeout of ``u_fuse`` to ``err_bank_r``. The hold repair with its 40 ps
margin placed a chain of buffers worth about 400 ps on that input, inside
the 50 % budget of the fuse port group. The two layouts of the changed large
repair unit (a36eaf5 and 2753629) both missed setup, so its passing row
(0036c94) still predates the release RTL of that unit. The small repair
unit of 2fe422c, laid out from 2753629, passes every check (WC setup
+21.7 ps, BC hold +34.5 ps). It was taken to clock tree synthesis with two
threads beside the large run's placement, and was routed with four threads
once the large router had ended, beside top-level simulations (router
37 minutes, 7.2 GB at the peak). Release 1.1 registers ``i_fuse_ack``, ``i_fuse_rdata`` and the fuse
timeout limit before the timeout and error logic, which adds a cycle to the
fuse handshake. The large repair unit of that RTL (79de08f) passes every
check, with WC setup +13.1 ps on the path from ``rst_n`` through logic to
``o_rep_shift``, which gets only the 20 % of the period between the two port
budgets, and +172.9 ps register to register. Hold at BC has 18.8 ps to spare.
It ran with eight threads. Its router shared the machine only with formal
proofs and simulations of the repair unit held to a lower priority, and took
32 minutes and 22.4 GB at the peak (57 minutes for the whole run). It was
the first layout of that RTL, and it passed. The small repair unit of 79de08f
passes too, with WC setup +34.0 ps on the same port path, +844.0 ps register
to register and BC hold +18.5 ps. Its router peaked at 8.3 GB. The run was
stopped for 24 minutes in its detailed router while a CI run used the
machine, and took about 19 minutes apart from that stop.

The small analyzer of 292b41e, whose analyzer RTL is that of release 1.1,
passes every check on its first run, with WC setup +98.7 ps and BC hold
+6.5 ps on a macro input. Its detailed router ran with eight threads for
90 minutes and peaked at 16.3 GB, beside unit and top-level simulation
builds held in a 6 GiB memory group, and the whole run took 124 minutes.
The small data generator with the operation FIFO of the same commit passes
on its first run in 10 minutes, with WC setup +791.8 ps and BC hold
+10.1 ps on a macro input (router 5 minutes, 3.3 GB).

Commit 4f5a395 has the RTL of release 1.1 in every unit but the
comparator, which differs in one term of its settled flag. Its layouts ran one at a time
with eight threads, beside simulations and the whole-engine syntheses held
in a 12 GiB memory group, and each passed on its first run:

.. list-table::
   :header-rows: 1

   * - Unit
     - Whole run (min)
     - Detailed route (min)
     - Router peak (GB)
   * - Small dispatcher
     - 3
     - 0.8
     - 2.7
   * - Large data generator and FIFO
     - 7
     - 2.7
     - 3.5
   * - Small comparator
     - 22
     - 12.5
     - 7.0
   * - Large dispatcher
     - 10
     - 3.6
     - 5.0
   * - Small register access
     - 9
     - 4.7
     - 4.5
   * - Large allocator
     - 8
     - 3.9
     - 4.7
   * - Large comparator
     - 17
     - 9.8
     - 8.4
   * - Small logger
     - 22
     - 12.6
     - 11.0
   * - Large register access
     - 12
     - 6.1
     - 8.7

The small comparator of 496f94e, with the settled flag that waits for the
syndrome register, passes on its first run with WC setup +308.5 ps and BC
hold +7.0 ps on a macro input, in 13 minutes (detailed route 6.3 minutes,
7.1 GB), beside the whole-engine syntheses. The large comparator of
496f94e ran first in the folder of the earlier run and then in a clean
folder. Both runs routed and then failed the power-grid connectivity check
of the final report (PSM-0069, 719 edge-row cells at the right core edge not
connected to VDD), so it has no layout check. The cause was not found.
The comparators grew with the feature (12,917 cells small and 16,711
large, against 7,503 and 10,777 in release 1.0), because they compare the
check bits and hold the expected check bits of every outstanding read in
flops.

The register access units of ce9d40b, whose ``rtl/`` is that of release 1.1
(011e1e1), are the first layouts under the constraints that time ``rst_n``
of a unit laid out alone and bound the TAP crossing (Constraints). Both pass
on their first run. The paths from ``rst_n`` through the buffered reset
tree of the register file, the crossing and the APB slave have WC setup
slack of +881.7 ps (small) and +740.7 ps (large) and BC hold slack of
+70.4 ps and +62.4 ps. The crossing paths have +1,872.9 ps (small) and
+1,877.3 ps (large) against their one-period bound, the worst of the two
directions. The two runs shared the machine with three threads each, beside
unit and top-level simulations. The small unit took 20 minutes (detailed
route 14.3 minutes, 3.2 GB at the peak) and the large one 26 minutes
(19.1 minutes, 7.2 GB).

The earlier ``aq_access`` rows (afbb7a3 and 4f5a395) ran under constraints
that cut every path from ``rst_n`` of any unit with ``i_tck`` and put the two
clocks in asynchronous groups, so their layouts timed neither the reset tree
of the register file nor the crossing. When the checks of the small layout
of ce9d40b load those constraints instead, they find no timed path from
``rst_n`` and none across the crossing, and the unit fails. The constraints of
every other unit laid out alone are those of the earlier rows, because none
has ``i_tck`` and each already timed its ``rst_n``.

Clock insertion delay at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The port delays are measured from the clock edge at the ``clk`` pin of the
unit, while its flops see the propagated clock after the clock tree of the
unit. An input path must therefore cover the insertion delay in its hold
check, and an output path loses it from its setup budget. The hold repair
fills each short input path with delay cells (683 in the small sequencer, where
the insertion delay is about 170 ps, and 1,895 in the large analyzer front
end). When the units are put together, a block port is driven and received
by flops behind a similar tree. These delay cells may then not be needed,
and the output figures are pessimistic by the insertion delay.

Notes on single runs
~~~~~~~~~~~~~~~~~~~~

The small sequencer was started with the flow settings of a86c217, before
the floorplan script, the hold margin and ``commit.txt`` were added, and its
checks were run afterwards with ``syn/run.sh pnr-check``. Its worst path runs
from ``rst_n`` to ``o_tok_ready`` through logic alone, which leaves it
the 20 % of the period between the two block port budgets. Its worst
register to register slack is 248 ps.

The large program store has only 27 ps of setup slack. Its worst path runs
from ``i_fetch_req[0]`` through the fetch arbiter to ``o_fetch_gnt[8]``
without a flop and likewise gets only the 20 % of the period between the two
block port budgets. At the top level the path runs from the request outputs
of the channel engines to their grant inputs and must be timed where the
program store and the channel engines are put together.

Earlier layouts that did not finish
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs in this section shared the machine with other layouts, syntheses or
simulations and were stopped in their detailed routers, by the kernel or to
free memory. The large analyzer front end and repair unit, both loggers and
the small analyzer have passed since, each router alone on the machine and
with the smaller cores of commit a119610 (Layout results). Two large units
reached detailed routing and were stopped there by the kernel when the
machine ran out of memory. Their best figures come from the global-route
stage, timed by the flow with estimated parasitics.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Commit
     - Instances after global route
     - WC setup WNS (ps)
     - Hold WNS (ps)
     - Stopped at
   * - ``aq_ra_front``
     - large
     - a86c217
     - 40,798
     - -41.5
     - 18.6
     - 80 % of the first routing pass, 13.0 GB
   * - ``aq_ra_front``
     - large
     - e7e59ed
     - 43,331
     - 2.5
     - 10.7
     - 90 % of the first routing pass, 16.7 GB
   * - ``aq_repair``
     - large
     - edb1699
     - 38,732
     - 16.2
     - 10.1
     - 25 % of the first routing pass, 13.3 GB
   * - ``aq_log``
     - large
     - 4c207a5
     - 19,738
     - -
     - -
     - 20 % of the first routing pass, 10.5 GB, stopped
   * - ``aq_log``
     - small
     - 4c207a5
     - 15,061
     - -
     - -
     - 70 % of the first routing pass, 9.0 GB

The detailed router of either unit grew past 12 GB in its first pass while a
second layout or a 7 GB simulation build shared the 24 GiB machine. The
first two runs used RTL from before the split of the front end and the
repair unit. The second run of the front end, on the RTL with the registered
bound check, had the layout of the address generator (5.3 GB) and simulation
builds beside it, and the kernel stopped its router at 16.7 GB. Its global
route meets setup (+2.5 ps) where the first run missed by 41.5 ps. Because
the router of this unit needed more memory than the machine had left beside
any other job, the unit was listed as a miss after two attempts. The second
run of the large repair unit was started on the release RTL and stopped in
global placement to free the machine for the release runs, and it has
therefore had only one attempt that reached routing.

The layout of the front end misses setup at one endpoint, ``o_idle``. The
path starts at ``current_bank_r``, selects the sparse count of that bank,
compares it with the bound and goes through ``bound_fail`` into ``o_idle``,
about 20 gates and 790 ps after the flop. It is launched about 380 ps into
the clock tree and must end before the 40 % output budget, which it misses
by 41 ps. The front
end now compares the sparse count of the bank it will hold in the next cycle
with the bound of that bank a cycle ahead, and keeps the result in a flop
(``over_bound_r``). ``o_idle`` is then a few gates after the stage valid
bits, the pending cascade mask, the swap state and that flag, and it changes
in the same cycles as before. The match of a fail against the must-repair
lists, which lay on the paths to ``o_fail_ready``, ``o_analyzed`` and
``o_dropped``, is taken a cycle ahead into a flop in the same way. The
second run above is on this RTL.

The logger runs of 4c207a5 reached detailed routing after about an hour. The
router of the large logger, on a core of 44,295 um2 around its register
files, grew from 6.6 GB at 10 % of the first pass to 10.5 GB at 20 %, and it
was stopped there so that it would not take the memory of the release runs.
The kernel stopped the router of the small logger (core 29,256 um2) at 9.0
GB, at 70 % of its first pass, while the router of the large logger held 12
GB beside it. Their global-route timing was not extracted. The detailed
route of the small logger was then run once more from its global route with
jemalloc in place of the allocator of the C library, to see whether the
growth was heap fragmentation. The router returned memory between its
batches (2.5 GB at 30 %), but its peaks were about the same (6.0 GB at 20 %
and 7.4 GB at 50 %, against 6.4 GB and 7.9 GB before). The flow therefore
keeps the allocator of the C library. That run was stopped at 50 % to free
the machine for the CI run. Router memory under Layout settings gives what
was measured afterwards.

The first run of the large repair unit failed pin placement as given under
Layout settings, which led to the pin rule of ``syn/floorplan.tcl``. Its
second run had a core of 29,767 um2.

Its run of a119610 ended in global routing with 169 overflows (GRT-0116).
All congested gcells lay over or beside the two ``fakeram_256x128`` record
RAMs, which the macro placer had put against the left and bottom edges.
Because the pins fill the whole edge, the inputs beside the RAMs must cross
them on M5 to M7, and the platform reserves 25 % of each layer for the
detailed router. ``syn/global_route.tcl`` (commit 209ba73) lowers that
reserve to 10 % for the repair unit alone, and its global route then ended
with no overflow.

The run of 209ba73 then routed with no DRC violation and met setup (WC
+16.0 ps), but it missed hold at BC by 13.3 ps (TNS -632.5 ps) at 76 of the
276 inputs of the record RAMs. The hold repair after global routing had left
those inputs with 10 ps to spare, and the routes crossing the RAMs at the
crowded edge took 23 ps off them. Its detailed router ran alone on the
machine with eight threads for 28.7 minutes and peaked at 21.4 GB, the
route and finish took 35.0 minutes and the global route 11.9 minutes.
The run of 0036c94 repaired hold in this unit with 40 ps to spare and
passed (Layout results). Its router peaked at 21.1 GB, alone on the machine,
and the run took 40.9 minutes from global routing to the checks.

Limitations
-----------

The following was not run:

- ``aq_chan`` and ``aq_top`` are not laid out as a whole, and neither are
  the parts of them named under Units above.
- Because the whole engine was not placed, the buffering of its reset tree
  and the hold repair were not run on it.
- Only the synthesized netlist of the small build was simulated. The netlist
  of the large build and a routed netlist were not, and the equivalence check
  was not run.
