Synthesis and layout
====================

The engine is synthesized and laid out with the stock OpenROAD flow on the
ASAP7 PDK. One configuration (``syn/config.mk``) and one set of constraints
(``syn/constraint.sdc``) serve every block and both builds, and
``syn/run.sh`` drives the flow. None of these targets runs in CI.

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
     - ``aq_top`` (``aq_chan`` for ``make pnr``)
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

Every run works in ``syn/build/<build>_<top>`` (``_pnr`` is appended for a
layout) and first copies ``rtl/`` there, so you can keep editing the RTL while
a run is going. The file list is the build's list without its define line.
The macro models of ``rtl/aq_models.f`` are never read, because the macros
come from their LEF and Liberty views and the flow hands every cell of
``ADDITIONAL_LIBS`` to slang as a blackbox. ``make synth`` first removes the
synthesis results of its run folder (the flow's ``clean_synth``). The flow
itself synthesizes again only when a source or library is newer than its
netlist, so it would keep an old netlist after a change to ``syn/config.mk``
or to the black boxes.

The results are found under ``reports/asap7/aquileia/base`` of the run folder:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``synth_stat.txt``
     - Cell, flop and macro counts and area per module
   * - ``aq_sta_WC.txt``
     - Setup at WC: worst slack and TNS of all paths, the 10 worst paths of
       each clock with the reset tree, worst slack and TNS of the data-only
       view and of its internal paths, the worst register to register slack,
       the 300 worst endpoints, the 300 worst register to register endpoints
       and the 100 worst internal endpoints
   * - ``aq_sta_BC.txt``
     - Hold at BC: worst slack, TNS, the number of endpoints with negative
       slack and how many of them are macro pins, and the 50 worst endpoints

``syn/run.sh sta`` repeats the timing of an existing netlist without
synthesizing again. ``syn/units.py`` sums the cells, macros and area of
``synth_stat.txt`` per unit, for example two levels below the top::

   syn/units.py syn/build/large_aq_top/reports/asap7/aquileia/base/synth_stat.txt 2

A module that several instances share appears once in ``synth_stat.txt``,
under the name of its first instance. ``units.py`` counts the instances of
every module through the hierarchy, prints the count and adds each module
once per instance, so the row ``aq_top.g_chan[0].u_chan`` covers every
channel engine. A generate scope is counted as part of the instance below it.

Leaving channel engines out
---------------------------

You can time a change outside the channel engines without mapping them. Every
``aq_chan`` is then left as a black box, after a run of the channel engine
of the same build::

   AQ_BUILD=large AQ_TOP=aq_chan make synth
   AQ_BUILD=large AQ_BLACKBOX=aq_chan make synth

The second run works in ``syn/build/large_aq_top_bb_aq_chan``. It first
extracts a Liberty timing model of ``aq_chan`` at WC and at BC from the
netlist of the first run (``syn/model.tcl``, OpenSTA's
``write_timing_model``) into ``models/`` of the run folder. It stops with an
error if that netlist is missing and warns if the RTL copy of that run
differs from ``rtl/``. Synthesis then gets the module as
``SYNTH_BLACKBOXES``, and ``syn/blackbox.tcl`` marks it as a kept boundary
and drops the parameters of its instances. The timing reads the models beside
the cell libraries, so the paths between the top and the channel engines are
timed against the setup, hold and clock-to-output figures of the synthesized
channel. One model serves every instance because every channel engine is
the same module without parameters, and its enable bit comes in on the port
``i_enabled``. The run stops at the netlist, because the flow's
``synth`` target loads it into OpenROAD, which needs a LEF view of every
cell.

Note that the model comes from a netlist before placement with an ideal
clock, so it is no better than the channel's own figures. The cell counts of
such a run leave out the black boxes.

Flow settings
-------------

The netlist is elaborated by the slang frontend (``SYNTH_HDL_FRONTEND =
slang``) with ``SYNTH_ARGS = -noabc``. The hierarchy is kept
(``SYNTH_HIERARCHICAL = 1``), so ABC maps one module at a time on one thread.
Path names in the timing reports are therefore instance paths such as
``g_chan[3].u_chan/u_seq/changed_r[0]``.

By default slang elaborates every instance into a module of its own, even
when the instances are identical, so the flow would map the channel engine
once per channel. ``SYNTH_SLANG_ARGS = --disable-instance-caching=false``
turns on slang's instance caching, and instances with the same parameters
then share one module. The module is named after its first instance (for
example ``aq_sched$aq_top.g_chan[0].u_chan.u_sched``), and the ABC pass of
the log lists no module of ``g_chan[1]`` or above. The slang frontend still
calls this mode experimental, which is one reason for the netlist simulation
below.

The flow keeps a module whose estimated size, less the kept modules below
it, is above ``SYNTH_MINIMUM_KEEP_SIZE`` (1,000 gate equivalents), and
merges a smaller one into its parent. The own logic of ``aq_chan`` is below
that size, so it would be flattened into the top and mapped once per
channel. ``syn/canonicalize.tcl`` (``SYNTH_CANONICALIZE_TCL``) therefore
keeps ``aq_chan`` as well. Because the size pass never looks inside a module
that is already kept, the script first makes the flow's own choice on a copy
of the design, keeps the same modules, and only then adds ``aq_chan``. It
prints ``canonicalize: N modules kept by size, and aq_chan`` in the log of
the first synthesis step, and it also marks the black boxes through
``syn/blackbox.tcl``.

The flow refuses an inferred memory above 4,096 bits. Every larger array sits
behind ``aq_ram_1rw`` or ``aq_ram_1r1w`` with one of these macros:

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
     - ``aq_cmp`` queues, ``aq_log_hist``
   * - ``fakeregfile_64x64``
     - 1R1W
     - ``aq_log`` record FIFO

``fakeram7_256x32`` and ``fakeram7_2048x39`` are listed in the configuration
for the wrappers but are not used by the RTL.

Timing is checked at ``CORNERS = WC BC``, setup at WC and hold at BC. The
floorplan keeps a 5 um halo around every macro (``MACRO_PLACE_HALO = 5 5``)
because a 2 um halo left a power channel under a register file that the grid
generator could not repair (PDN-0179).

Constraints
-----------

``clk`` has a period of 2,083 ps (480 MHz) and ``i_tck`` one of 16,667 ps
(60 MHz). The two clocks are asynchronous to each other. Every port except the
clocks gets a separate maximum and minimum delay from the budgets in the
Timing budgets section of the interface specification. A port that is not a
top-level port (for example ``i_cfg`` of ``aq_chan`` synthesized alone) gets
the array port budget.

There is one timing exception. At the top level ``rst_n`` and ``i_trst_n``
feed only their reset synchronizers, so both are false paths. A channel
engine synthesized alone takes the synchronized reset on ``rst_n``, which
stays timed.

Before placement the reset nets are not buffered. The timing script
therefore also reports a data-only view in which the synchronized reset
(``u_rst_sync/o_rst_n``, or ``rst_n`` of a lone channel engine) is cut. When
the synchronizer is flattened into the top, its flops are cut instead.
Within the data-only view, the register to register figure takes only paths
between flops, and the internal view cuts every input and output port, so
it adds the paths that start or end at a macro or a black box.

Netlist simulation
------------------

You simulate the synthesized netlist of the small build after
``AQ_BUILD=small make synth`` with::

   make gls

The target is not part of CI. It reads
``syn/build/small_aq_top/results/asap7/aquileia/base/1_2_yosys.v``, the
ASAP7 cell models of the platform (the ``*RVT*.v`` files and ``empty.v`` of
``platforms/asap7/verilog/stdcell`` under ``FLOW_HOME``) and the macro
models of ``rtl/aq_models.f``. It runs the two tests below into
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
     - ``reset march``
     - Tests to run
   * - ``GLS_TEST``
     - ``march_all``
     - Top-level test of the march step
   * - ``AQ_GLS_NETLIST``
     - the small build's netlist
     - Netlist to simulate
   * - ``GLS_OPT``
     - ``-O0``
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
     - Every control output is known after reset, from X
   * - March
     - Verilator (``dv/tb/aq_tb.sv``)
     - One top-level test (``GLS_TEST``, ``march_all`` by default) against
       the scoreboard of the RTL tests

The reset test starts the netlist from X, with no initial value in the
netlist, the cell models or the macro models. At least one of the outputs
below must be unknown before the first clock edge, or the test fails because
the netlist did not start from X. It holds ``rst_n`` and ``i_trst_n`` low
for 16 ``clk`` cycles with TCK running, releases both and samples the
outputs on every falling ``clk`` edge, from the fifth cycle of reset to
5,000 cycles after the release. Every sample of ``o_row_valid``,
``o_col_valid``, ``o_fuse_req``, ``o_rep_shift``, ``o_rep_update``,
``o_irq``, ``o_busy``, ``o_tdo_en``, ``o_pready`` and ``o_pslverr`` must be
0 or 1. The inputs are held idle with both array-port readies high and TMS
high. The fuse macro acknowledges every request with a blank word, and the
test requires at least one fuse request, because the repair interface
starts its fuse load only after a quiet time of 1,024 cycles and the fuse
and chain outputs would otherwise be seen idle only.

The march test builds the top-level testbench on the netlist instead of the
RTL. Icarus cannot build that testbench, which uses unpacked structures,
``inside`` and DPI. Verilator 5.052 accepts the cell models, including the
UDP tables of the flops, and ignores their specify blocks. Verilator has two
states, so X is checked by the Icarus test alone. The testbench reads
``u_disp.o_ch_adv_en``, ``u_disp.i_ch_room`` and
``g_chan[ch].u_chan.u_sched.o_reread_issued`` inside the engine. The netlist
keeps the dispatcher and the schedulers as modules with these ports, but
names each channel engine with an escaped identifier
(``\g_chan[0].u_chan``). ``dv/gls/probes.py`` therefore writes a copy of the
netlist with generate blocks of the RTL names that carry the scheduler
outputs, and it fails when one of these instances or ports is missing.

Running layout
--------------

You start a layout with::

   make pnr

The small build is far past 40,000 cells, and one channel engine alone has
about 104,000. The layout therefore takes ``aq_chan`` of the small build from the
same configuration and constraints, which is still past that size. The flow
target is ``finish``, and the results are found in
``syn/build/small_aq_chan_pnr``. A layout of this size runs for hours and
needs a large share of the memory of a workstation, so you should start it in
the background and keep other builds small while it runs. You can skip
synthesis by giving the netlist of an earlier ``make synth`` run::

   AQ_NETLIST=$PWD/syn/build/small_aq_chan/results/asap7/aquileia/base/1_2_yosys.v make pnr

Measured results
----------------

The figures below were measured on the whole ``aq_top`` with every channel
engine, after synthesis and before placement, with an ideal clock and
without wire parasitics. Setup slack is given for all paths, for the
data-only view and for its register to register paths. Synthesis took 7
minutes for the small build and 9 minutes for the large one, with less than
1 GB of memory. The timing of the large build took another 11 minutes and
about 5 GB.

.. list-table::
   :header-rows: 1

   * - Build
     - Command
     - Cells
     - Macros
     - Area (um2)
     - WC setup WNS, all paths (ps)
     - WC setup WNS, data-only (ps)
     - WC register to register WNS (ps)
     - BC hold WNS (ps)
   * - small
     - ``AQ_BUILD=small make synth``
     - 452,590
     - 104
     - 103,963
     - 358
     - 484
     - 484
     - -2
   * - large
     - ``make synth``
     - 2,193,677
     - 548
     - 485,148
     - -849
     - 403
     - 450
     - -2

Every data path clears the 15 % of the period (312 ps) aimed at before
placement in both builds, and the setup TNS of the data-only view is zero.
The internal view gives the register to register figure in both builds. The
log of each run lists one ABC run per kept module and none for a second
channel engine, so the channel engine was mapped once in each build. The
check pass of both runs reports no problem, and neither netlist contains a
latch.

Cells per unit
~~~~~~~~~~~~~~

The table sums the ``synth_stat.txt`` of the two runs above with
``syn/units.py`` at depths 1 to 3. Each row of a channel unit covers all
channel engines (16 in the large build, 4 in the small one). A macro counts
as one cell. The flow merges every module under 1,000 gate equivalents into
its parent, so the data generator is counted with the channel's own logic,
and in the small build the program store's logic is counted with the top's
own logic.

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
     - 166,144
     - 22,629
     - 42,032
     - 5,720
   * - Address generator
     - ``g_chan[*].u_chan.u_agen``
     - 273,504
     - 31,502
     - 66,816
     - 7,696
   * - Data generator and channel control
     - ``g_chan[*].u_chan.u_dgen``, ``g_chan[*].u_chan``
     - 15,584
     - 3,570
     - 3,300
     - 771
   * - Operation FIFO
     - ``g_chan[*].u_chan.u_op_fifo``
     - 26,832
     - 10,890
     - 4,956
     - 2,483
   * - Scheduler
     - ``g_chan[*].u_chan.u_sched``
     - 341,056
     - 42,758
     - 60,592
     - 7,711
   * - Comparator
     - ``g_chan[*].u_chan.u_cmp``
     - 130,704
     - 44,678
     - 23,888
     - 8,821
   * - Logger
     - ``g_chan[*].u_chan.u_log``
     - 317,120
     - 137,445
     - 59,732
     - 23,114
   * - Analyzer front end
     - ``g_chan[*].u_chan.u_ra.u_front``
     - 540,480
     - 137,813
     - 101,296
     - 29,787
   * - Analyzer input FIFO
     - ``g_chan[*].u_chan.u_ra.u_fifo``
     - 9,776
     - 5,696
     - 2,468
     - 1,421
   * - Allocator
     - ``g_chan[*].u_chan.u_ra.u_alloc``
     - 110,144
     - 15,304
     - 27,476
     - 3,826
   * - Analyzer, other logic
     - ``g_chan[*].u_chan.u_ra``
     - 205,504
     - 20,372
     - 28,704
     - 3,132
   * - Channel engines
     - ``g_chan[*].u_chan``
     - 2,136,848
     - 472,657
     - 421,260
     - 94,482
   * - Register access (APB, registers, TAP)
     - ``u_access``
     - 9,809
     - 1,161
     - 6,750
     - 903
   * - Program store
     - ``u_prog_store``
     - 1,105
     - 2,863
     - 2
     - 2,752
   * - Program checker
     - ``u_prog_check``
     - 11,681
     - 1,453
     - 11,900
     - 1,477
   * - Dispatcher
     - ``u_disp``
     - 5,758
     - 769
     - 1,616
     - 227
   * - Repair
     - ``u_repair``
     - 28,473
     - 6,245
     - 10,632
     - 4,079
   * - Top's own logic
     - ``aq_top``
     - 3
     - 1
     - 430
     - 43
   * - Whole engine
     - ``aq_top``
     - 2,193,677
     - 485,148
     - 452,590
     - 103,963

A channel engine holds 133,553 cells and 34 macros in the large build and
105,315 cells and 25 macros in the small one. The rest of the top holds 4
macros in either build.

Worst paths
~~~~~~~~~~~

In the large build the 300 worst register to register endpoints all lie in
the analyzer front end of a channel, at 450 ps. The path starts at the
pending mask (``u_ra/u_front/pending_r[62]``), ripples through a chain of 17
AO21 gates of about 500 ps, passes the sparse-line store (``u_store``) and
ends at the must-repair rows (``u_ra/u_front/o_must_row``). The worst data
paths start at inputs, from ``i_fuse_ack`` to the fuse words of the repair
interface (``u_repair/fuse_words_r``, 403 ps) and from ``i_col_ready`` to the
output register of the comparator's request FIFO
(``u_cmp/u_request/o_data``, 404 ps).

In the small build the worst register to register path runs from the read
pointer of the sequencer's fetch queue (``u_seq/u_fetch.u_queue/rd_ptr_r``)
to its changed-class flops (``u_seq/changed_r``) with 484 ps, and it is also
the worst data path. The sequencer holds the eight worst endpoints (484 ps
and 510 ps), and the analyzer front end follows with 520 ps on the same path
as in the large build. The worst
input paths run from ``i_fuse_rdata`` to the error flops of the repair
interface (486 ps) and from ``i_col_ready`` to the comparator (495 ps).

The paths with the reset tree fail in the large build, because the
synchronized reset (``u_rst_sync.g_sync.stage_r[1]``) drives every flop of 16
channel engines through unbuffered nets. The worst end at ``o_rep_update``
(-849 ps), ``o_fuse_req`` (-848 ps) and ``o_rep_shift`` (-797 ps), and flops
inside the channels have -373 ps. In the small build the same paths have 358
ps. They are expected to close once the reset tree is buffered during
placement, which has not been run on the whole engine.

Hold before buffering
~~~~~~~~~~~~~~~~~~~~~

Every endpoint with negative hold slack at BC is an address or data pin of
a macro driven straight from a flop (clock-to-output 48 ps against a macro
hold time of 50 ps). There are 13,226 such endpoints in the large build and
2,856 in the small one, with a hold TNS of -11,670 ps and -2,454 ps. No flop
endpoint has negative hold slack. These paths have well over a nanosecond of
setup slack, so the hold repair of ``repair_timing`` after clock tree
synthesis is expected to fix each of them with one delay cell. That step has
not been run, and the skew of the real clock tree will change the figures.

Netlist simulation results
~~~~~~~~~~~~~~~~~~~~~~~~~~

These results come from ``make gls`` on the netlist of the small build in
the table above.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Run time
     - Notes
   * - Reset
     - passed
     - 687 s (Icarus build 83 s)
     - 9 of the 10 control outputs unknown before the first clock, 50,120
       samples without X or Z, 384 fuse requests and 1,924 chain shifts
       after reset
   * - ``march_all``
     - not run
     - 
     - The Verilator build was stopped by the kernel for lack of memory

The 384 fuse requests are one per fuse word of the small build (4
channels, 8 banks and 12 spares). The Icarus run needs about 1.5 GB. The
Verilator build of the netlist needs 6.8 GB during verilation with the
dataflow optimizer off (7.4 GB with it). Two builds were stopped by the
kernel for lack of memory while layouts ran on the same machine, so you
should start it when enough memory is free.

Layout of ``aq_chan``
~~~~~~~~~~~~~~~~~~~~~

These figures come from the floorplan stage of ``make pnr`` on the RTL from
before the registered array port, timed by the flow with wire load models
after its own setup repair. The layout has not been run again since.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Instances (standard cells, macros)
     - 139,206, 22
   * - Core area at 40 % utilization
     - 68,337 um2
   * - WC setup WNS, TNS
     - -440 ps, -7,461 ps
   * - BC hold WNS, TNS
     - -1.9 ps, -182 ps

The power grid was built with 132 PDN-0110 warnings (no via between M4 and
M5 at the edge of macro straps), which must be checked before the layout is
signed off.

What was not run
----------------

The following was not completed:

- The layout of ``aq_chan`` was started from the netlist of its ``make
  synth`` run, reached global placement and was stopped there.
  Clock tree synthesis, routing, the post-route timing and the router DRC
  check were not reached.
- The whole engine was not placed, so the buffering of its reset tree and the
  hold repair were not run on it.
- Only the synthesized netlist of the small build was simulated. The netlist
  of the large build and a routed netlist were not, and the equivalence check
  was not run.
