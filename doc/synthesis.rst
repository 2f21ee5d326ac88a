Synthesis and layout
====================

The engine is synthesized and laid out with the stock OpenROAD flow on the
ASAP7 PDK. One configuration (``syn/config.mk``) and one set of constraints
(``syn/constraint.sdc``) serve every block and both builds, and
``syn/run.sh`` drives the flow. Neither target runs in CI.

Running synthesis
-----------------

You run synthesis from the repository root with ``FLOW_HOME`` pointing to the
flow::

   make synth

This synthesizes ``aq_top`` in the large build and then times the netlist at
the slow (WC) and fast (BC) corners. You pick another block or build with
environment variables, for example one channel engine of the small build::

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
``ADDITIONAL_LIBS`` to slang as a blackbox.

The results are found under ``reports/asap7/aquileia/base`` of the run folder:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``synth_stat.txt``
     - Cell, flop and macro counts and area per module
   * - ``aq_sta_WC.txt``
     - Setup at WC: worst slack and TNS of all paths, of the data-only view
       and of its internal paths, the worst register to register slack, the
       300 worst endpoints, the 300 worst register to register endpoints and
       the 100 worst internal endpoints
   * - ``aq_sta_BC.txt``
     - Hold at BC: worst slack, TNS and the 50 worst endpoints

``syn/run.sh sta`` repeats the timing of an existing netlist without
synthesizing again. ``syn/units.py`` sums the cells, macros and area of
``synth_stat.txt`` per unit, for example two levels below the top::

   syn/units.py syn/build/large_aq_chan/reports/asap7/aquileia/base/synth_stat.txt 2

The top without channel engines
-------------------------------

The whole large build holds 16 channel engines. You synthesize the rest of
the top with every ``aq_chan`` left as a black box, after the channel engine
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
clock, so it is no better than the channel's own figures below. The cell
counts of such a run leave out the black boxes.

Flow settings
-------------

The netlist is elaborated by the slang frontend (``SYNTH_HDL_FRONTEND =
slang``) with ``SYNTH_ARGS = -noabc``. The hierarchy is kept
(``SYNTH_HIERARCHICAL = 1``), so ABC maps one module at a time. Path names in
the timing reports are therefore instance paths such as
``u_sched/win_r[86]``.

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

The figures below were measured after synthesis, before placement, with an
ideal clock and without wire parasitics. Setup slack is given for the
data-only view, for all of its paths and for its register to register paths.
A channel engine synthesized alone carries the array port budget on every
port. The top without channel engines has the engine budgets on its own
ports and the channel models on the black boxes.

.. list-table::
   :header-rows: 1

   * - Block
     - Build
     - Command
     - Cells
     - Area (um2)
     - WC setup WNS (ps)
     - WC register to register WNS (ps)
     - BC hold WNS (ps)
   * - ``aq_chan``
     - small
     - ``AQ_BUILD=small AQ_TOP=aq_chan make synth``
     - 105,503
     - 23,733
     - 173
     - 530
     - -2
   * - ``aq_chan``
     - large
     - ``AQ_BUILD=large AQ_TOP=aq_chan make synth``
     - 132,840
     - 29,642
     - 180
     - 478
     - -2
   * - ``aq_top`` without channel engines
     - small
     - ``AQ_BUILD=small AQ_BLACKBOX=aq_chan make synth``
     - 30,237
     - 9,329
     - 537
     - 759
     - -2
   * - ``aq_top`` without channel engines
     - large
     - ``AQ_BUILD=large AQ_BLACKBOX=aq_chan make synth``
     - 56,080
     - 12,364
     - 530
     - 684
     - -2

The internal view gives the same worst slack as the register to register
column in all four runs. With the reset tree included, the large top without
channel engines has -984 ps, all of it on the unbuffered synchronized reset.
Before the registered array port, the small channel engine had 137,638 cells
and -531 ps of setup slack.

The whole large build was not synthesized. The flow elaborates every
instance of ``aq_chan`` as a module of its own, and ABC maps the modules one
after the other on one thread. One channel engine took 10 minutes and
0.5 GB, so the 16 engines would take close to three hours, which was more
than the time available for the run.

Cells per unit
~~~~~~~~~~~~~~

The table sums the ``synth_stat.txt`` of the runs above with
``syn/units.py``, and each row comes from the ``make`` command in it, run
with ``AQ_BUILD=large`` or ``AQ_BUILD=small`` as its column says. A macro
counts as one cell. The flow merges every module under 1,000 gate
equivalents into its parent, so the data generator is counted with the
channel's own logic, and in the small build the program store's logic is
counted with the top's own logic.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instance
     - Command
     - Large cells
     - Large area (um2)
     - Small cells
     - Small area (um2)
   * - Sequencer
     - ``u_seq``
     - ``AQ_TOP=aq_chan make synth``
     - 10,231
     - 1,404
     - 10,386
     - 1,419
   * - Address generator
     - ``u_agen``
     - ``AQ_TOP=aq_chan make synth``
     - 16,817
     - 1,932
     - 17,055
     - 1,956
   * - Data generator and channel control
     - ``u_dgen``, ``aq_chan``
     - ``AQ_TOP=aq_chan make synth``
     - 1,014
     - 227
     - 839
     - 196
   * - Operation FIFO
     - ``u_op_fifo``
     - ``AQ_TOP=aq_chan make synth``
     - 1,677
     - 681
     - 1,239
     - 621
   * - Scheduler
     - ``u_sched``
     - ``AQ_TOP=aq_chan make synth``
     - 21,468
     - 2,677
     - 15,223
     - 1,934
   * - Comparator
     - ``u_cmp``
     - ``AQ_TOP=aq_chan make synth``
     - 8,182
     - 2,787
     - 6,139
     - 2,220
   * - Logger
     - ``u_log``
     - ``AQ_TOP=aq_chan make synth``
     - 19,823
     - 8,592
     - 15,043
     - 5,786
   * - Analyzer front end
     - ``u_ra.u_front``
     - ``AQ_TOP=aq_chan make synth``
     - 33,133
     - 8,743
     - 24,759
     - 7,494
   * - Analyzer input FIFO
     - ``u_ra.u_fifo``
     - ``AQ_TOP=aq_chan make synth``
     - 607
     - 357
     - 600
     - 355
   * - Allocator
     - ``u_ra.u_alloc``
     - ``AQ_TOP=aq_chan make synth``
     - 7,015
     - 970
     - 7,015
     - 970
   * - Analyzer, other logic
     - ``u_ra``
     - ``AQ_TOP=aq_chan make synth``
     - 12,873
     - 1,273
     - 7,205
     - 784
   * - Channel engine
     - ``aq_chan``
     - ``AQ_TOP=aq_chan make synth``
     - 132,840
     - 29,642
     - 105,503
     - 23,733
   * - Register access (APB, registers, TAP)
     - ``u_access``
     - ``AQ_BLACKBOX=aq_chan make synth``
     - 9,707
     - 1,149
     - 6,517
     - 878
   * - Program store
     - ``u_prog_store``
     - ``AQ_BLACKBOX=aq_chan make synth``
     - 1,105
     - 2,863
     - 2
     - 2,752
   * - Program checker
     - ``u_prog_check``
     - ``AQ_BLACKBOX=aq_chan make synth``
     - 11,820
     - 1,471
     - 11,811
     - 1,465
   * - Dispatcher
     - ``u_disp``
     - ``AQ_BLACKBOX=aq_chan make synth``
     - 5,831
     - 780
     - 1,607
     - 226
   * - Repair
     - ``u_repair``
     - ``AQ_BLACKBOX=aq_chan make synth``
     - 27,614
     - 6,100
     - 9,870
     - 3,965
   * - Top's own logic
     - ``aq_top``
     - ``AQ_BLACKBOX=aq_chan make synth``
     - 3
     - 1
     - 430
     - 43
   * - Top without channel engines
     - ``aq_top``
     - ``AQ_BLACKBOX=aq_chan make synth``
     - 56,080
     - 12,364
     - 30,237
     - 9,329

A channel engine holds 34 macros in the large build and 25 in the small one,
and the top without channel engines holds 4 in either build.

Worst paths
~~~~~~~~~~~

The worst data path of a lone channel engine is the input ``i_isolate`` to
the scheduler's hold table in both builds (180 ps large, 173 ps small), which
starts at the end of the 40 % input budget. At the top the same pin is driven
by a dispatcher flop. This path moves with unrelated changes. In the small
build it had 372 ps before the address generator change of this release and
157 ps after it, although that change touched no scheduler RTL, because the
runs map the scheduler to different netlists.

The worst register to register paths of the channel engine clear the 15 % of
the period (312 ps) aimed at before placement. In the large build they run
inside the analyzer front end, from its probe compare flops to its sparse-line
flops (478 ps). In the small build they run from the sequencer's fetch queue
read pointer to its changed-class flops (530 ps).

The address generator held the worst paths before (356 ps large, 279 ps
small). They started at the order field of the sweep register, which fans out
through a deep buffer tree, and went through the walker's position mux and the
conjugate-row adder into the token register. The conjugate row is now computed
from the token register in the output stage, which has slack to spare. The
generator's worst path ends at the word-line events of the token register,
with 602 ps in the small build. In the large build no address generator path
is among the 300 worst register to register endpoints (590 ps and more).

In the top without channel engines, the worst register to register slack is
684 ps in the large build and 759 ps in the small one, and the worst data
path has 530 ps and 537 ps. These two runs were timed with the data-only
view only, and their path lists were not read after the last change. They were
run before the register file gained the failed fuse-load report, and were not
run again.

Hold before buffering
~~~~~~~~~~~~~~~~~~~~~

Every endpoint with negative hold slack at BC is an address or data pin of
a macro driven straight from a flop (clock-to-output 48 ps against a macro
hold time of 50 ps). There are 819 such endpoints in the large channel
engine, 704 in the small one, and 107 and 75 in the top without channel
engines, counted on the runs before the last RTL change (the latest runs
have a hold TNS of -739, -600, -46 and -62 ps in the same order). No flop
endpoint has negative hold slack. These paths have well
over a nanosecond of setup slack, so the hold repair of ``repair_timing``
after clock tree synthesis is expected to fix each of them with one delay
cell. That step has not been run, and the skew of the real clock tree will
change the figures.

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

- ``make synth`` with its default settings, the whole large build, has not
  produced a netlist. The top without channel engines and one channel engine
  were synthesized instead.
- The layout of ``aq_chan`` was started from the netlist of its ``make
  synth`` run, reached global placement and was stopped there.
  Clock tree synthesis, routing, the post-route timing and the router DRC
  check were not reached.
- The gate-level test of a routed netlist in Icarus and the equivalence check
  were not run.
