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
the block port budget, which equals the array port budget. The constraints
stop with an error when a port other than ``clk`` and ``i_tck`` is left
without a budget.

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

The engine is laid out unit by unit, because a channel engine (about
105,000 cells in the small build) and the top are far past the 40,000 cells
that the flow routes in one or two hours. You lay out one unit with::

   AQ_BUILD=large AQ_TOP=aq_seq make pnr

``AQ_TOP`` must be given, and ``AQ_BUILD`` defaults to ``small``. The run
works in ``syn/build/<build>_<top>_pnr``. It copies ``rtl/`` and the flow
settings of ``syn/`` there, records the commit in ``commit.txt`` (with a
note when ``rtl/`` or ``syn/`` has uncommitted changes), and runs the flow to
its ``finish`` target. It then checks the layout with ``syn/pnr_check.tcl``
and prints the unit's line of the layout report described below. You can
repeat the checks of a finished layout with::

   AQ_BUILD=large AQ_TOP=aq_seq bash syn/run.sh pnr-check

Every unit of both builds is listed in ``syn/pnr_units.txt``, and::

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

Every unit is laid out with its own module as the top and the parameters
that its parent gives it, which are the module defaults. The data generator
and the operation FIFO are too small to be worth a layout each, so they are
laid out together through the layout wrapper ``syn/aq_dgen_fifo.sv``. It
connects ``aq_dgen`` to the FIFO exactly as ``aq_chan`` does and brings the
push out as ``o_push``, because the channel's room flag is computed from it.
``run.sh`` adds ``syn/<top>.sv`` to the file list when it exists.

The small analyzer (``aq_ra``, 39,579 cells after synthesis) is listed as
one unit. The large one has 53,628 cells, so its front end (``aq_ra_front``)
and allocator (``aq_ra_alloc``) are laid out on their own. The rest of the
large analyzer is not laid out: its own logic (final control, verdicts,
statistics and register window, 12,873 cells) and its input FIFO (607 cells
and a register file) can only be placed around the front end and the
allocator as hard blocks, which this flat flow does not build. For the same
reason the channel's own logic (configuration register, channel state and
room flag) and the top's own logic (reset synchronizer) are not laid out.

Layout settings
~~~~~~~~~~~~~~~

The core is sized at 40 % utilization with a placement density of 0.55.
Before the floorplan, ``syn/floorplan.tcl`` grows the core of a unit whose
macros or pins would not fit, and prints the core it chose in the floorplan
log. The core of a unit with macros is made large enough that the cells at
the placement density and the macro footprints with their halos take at
most half of it, because the macro placer failed at 94 % on the data
generator and FIFO (MPL-0040) and at 75 % on the small comparator with its
five register files (MPL-0003). The core side is at least 1.25 times the
largest macro with its halo, and at least 0.03 um per pin, because the pin
placer keeps two M4 or M5 tracks (0.096 um) between pins. The large repair
unit has 5,751 pins and failed pin placement (PPL-0024) at 40 %.

Hold is repaired with 10 ps to spare (``HOLD_SLACK_MARGIN``), because the
last repair runs on global-route parasitics and the final timing uses the
extracted ones.

Layout checks
~~~~~~~~~~~~~

``syn/pnr_check.tcl`` loads the final database with the extracted
parasitics and the propagated clock, and writes ``aq_pnr.txt`` to the
reports folder. ``syn/pnr_report.py`` reads it with the router's
``5_route_drc.rpt``, the router log and the synthesis reports, and prints
one line per unit. A unit passes when all of
the following hold:

.. list-table::
   :header-rows: 1

   * - Check
     - Requirement
   * - Setup WNS at WC
     - 0 ps or more
   * - Hold WNS at BC
     - 0 ps or more
   * - Hold WNS at BC on the macro inputs (every input but the clocks)
     - 0 ps or more
   * - Violations in ``5_route_drc.rpt``
     - none
   * - Signal nets with two or more pins and no wire
     - none, and ``design_is_routed`` agrees
   * - Ports without both a minimum and a maximum delay in ``6_final.sdc``
     - none
   * - Problems in ``synth_check.txt`` (Yosys ``check``, which finds
       combinational loops)
     - none
   * - Latch cells (``DHLx``, ``DLLx``) in ``synth_stat.txt``
     - none

Cells and area leave out fill and tap cells and count a macro as one cell,
and the utilization is that area over the core area. The report prints
``FAILED`` with the reason for a unit whose run folder, check file, DRC
report or any figure is missing, and exits with 1 when any unit did not pass.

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
cell. The unit layouts below confirm it, and every macro input of a finished
layout has positive hold slack at BC.

Layout results
--------------

The table gives the line of ``make pnr-report`` for every unit whose layout
reached ``finish``. Each row was produced by::

   AQ_BUILD=<build> AQ_TOP=<unit> make pnr

with the build and unit of the row. The commit is the one recorded in the
run's ``commit.txt``, so it names the RTL and the flow settings that the run
copied. Slack is given in ps as WNS and TNS, and the macro column gives the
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
     - 55f1887
     - 1,045
     - 2,899
     - 0.21
     - 138.1, 0.0
     - 25.4, 0.0
     - 25.4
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

Clock insertion delay at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The port delays are measured from the clock edge at the unit's ``clk`` pin,
while its flops see the propagated clock after the unit's own clock tree.
An input path must therefore cover the insertion delay in its hold check,
and an output path loses it from its setup budget. The hold repair fills
every short input path with delay cells (683 in the small sequencer, where
the insertion delay is about 170 ps, and 1,895 in the large analyzer front
end). When the units are put together, a block port is driven and received
by flops behind a similar tree, so these delay cells may not be needed there
and the output figures are pessimistic by the insertion delay.

Notes on single runs
~~~~~~~~~~~~~~~~~~~~

The small sequencer was started with the flow settings of a86c217, before
the floorplan script, the hold margin and ``commit.txt`` were added, and its
checks were run afterwards with ``syn/run.sh pnr-check``. Its worst path runs
from ``rst_n`` to ``o_tok_ready`` through logic alone, which leaves it
the 20 % of the period between the two block port budgets. Its worst
register to register slack is 248 ps.

Layouts that did not finish
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two large units reached detailed routing and were stopped there by the
kernel when the machine ran out of memory. Their best figures come from the
global-route stage, timed by the flow with estimated parasitics.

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
   * - ``aq_repair``
     - large
     - edb1699
     - 38,732
     - 16.2
     - 10.1
     - 25 % of the first routing pass, 13.3 GB

The detailed router of either unit grew past 12 GB in its first pass while a
second layout or a 7 GB simulation build shared the 24 GiB machine. Both
runs used RTL from before the split of the front end and the repair unit.
Each needs a rerun alone on the machine, which did not fit the time
available.

The front end misses setup at one endpoint, ``o_idle``. The path starts at
``current_bank_r``, selects that bank's sparse count, compares it with the
bound and goes through ``bound_fail`` into ``o_idle``, about 20 gates and
790 ps after the flop. It is launched about 380 ps into the clock tree and
must end before the 40 % output budget, so it misses by 41 ps. The same
logic is found in ``aq_ra_front`` after its split. A registered idle flag
or a registered bound comparison would remove the path, as the interface
rule for block outputs asks.

The large repair unit has 5,751 pins. Its first run failed at pin placement
(PPL-0024) with the 40 % core, which led to the pin rule of
``syn/floorplan.tcl``, and its second run had a core of 29,767 um2.

What was not run
----------------

The following was not completed:

- ``make synth`` with its default settings, the whole large build, has not
  produced a netlist. The top without channel engines and one channel engine
  were synthesized instead.
- ``aq_chan`` and ``aq_top`` are not laid out as a whole, and neither are
  the parts of them named under Units above.
- The gate-level test of a routed netlist in Icarus and the equivalence check
  were not run.
