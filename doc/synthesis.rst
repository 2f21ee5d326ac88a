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
     - Setup at WC: worst slack, TNS, the 300 worst endpoints and the 300 worst
       register to register endpoints
   * - ``aq_sta_BC.txt``
     - Hold at BC: worst slack, TNS and the 50 worst endpoints

``syn/run.sh sta`` repeats the timing of an existing netlist without
synthesizing again.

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
     - ``aq_prog_store``, ``aq_repair``, ``aq_ra_front``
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
(``u_rst_sync/o_rst_n``, or ``rst_n`` of a lone channel engine) is cut.

Running layout
--------------

You start a layout with::

   make pnr

The small build is far past 40,000 cells, and one channel engine alone has
about 134,000. The layout therefore takes ``aq_chan`` of the small build from the
same configuration and constraints, which is still past that size. The flow
target is ``finish``, and the results are found in
``syn/build/small_aq_chan_pnr``. A layout of this size runs for hours and
needs a large share of the memory of a workstation, so you should start it in
the background and keep other builds small while it runs. You can skip
synthesis by giving the netlist of an earlier ``make synth`` run::

   AQ_NETLIST=$PWD/syn/build/small_aq_chan/results/asap7/aquileia/base/1_2_yosys.v make pnr

Measured results
----------------

The figures below were measured after synthesis, before placement and
without wire parasitics, on the RTL of the run. Slack is the data-only view.
Each block was synthesized alone, so its inputs and outputs carry the array
port budget. The rows marked "before" are the RTL from before the registered
array port, the shared analyzer front end and the smaller address generator.

.. list-table::
   :header-rows: 1

   * - Block
     - Build
     - Command
     - Cells
     - Area (um2)
     - WC setup WNS (ps)
     - BC hold WNS (ps)
   * - ``aq_chan``, before
     - small
     - ``AQ_BUILD=small AQ_TOP=aq_chan make synth``
     - 137,638
     - 27,166
     - -531
     - -2
   * - ``aq_chan``
     - small
     - ``AQ_BUILD=small AQ_TOP=aq_chan make synth``
     - 134,033
     - 27,083
     - 270
     - -2
   * - ``aq_chan``
     - large
     - ``AQ_BUILD=large AQ_TOP=aq_chan make synth``
     - 132,147
     - 29,447
     - 232
     - -2
   * - ``aq_ra``, before
     - small
     - ``AQ_BUILD=small AQ_TOP=aq_ra make synth``
     - 66,511
     -
     - 574
     - 33
   * - ``aq_ra``
     - small
     - ``AQ_BUILD=small AQ_TOP=aq_ra make synth``
     - 38,969
     - 9,493
     - 558
     - -2
   * - ``aq_ra``, before
     - large
     - ``AQ_BUILD=large AQ_TOP=aq_ra make synth``
     - 83,118
     -
     - 542
     - 33
   * - ``aq_ra``
     - large
     - ``AQ_BUILD=large AQ_TOP=aq_ra make synth``
     - 53,053
     - 11,160
     - 650
     - -2
   * - ``aq_agen``, before
     - small
     - ``AQ_BUILD=small AQ_TOP=aq_agen make synth``
     - 19,474
     -
     - 39
     - 47
   * - ``aq_agen``
     - small
     - ``AQ_BUILD=small AQ_TOP=aq_agen make synth``
     - 16,869
     - 1,928
     - 201
     - 50
   * - ``aq_top``, before
     - small
     - ``AQ_BUILD=small make synth``
     - 576,272
     - 117,421
     - 64
     - -2

The large-build ``aq_chan`` row was measured on the RTL of this release. The
small-build ``aq_chan`` row after the change was measured with the registered array
port and the operation FIFO in its macros, but before the shared analyzer
front end and the smaller address generator were merged into it, so the
channel engine of the merged RTL is smaller than the figure above by about
the difference of those two blocks.

Per channel, the analyzer input FIFO went from 18,298 cells of flops to 597
cells and one ``fakeregfile_128x64``, and the operation FIFO from 6,890 cells
to 1,235 cells and two ``fakeregfile_64x64``. The analyzer front end went
from 34,756 to 24,484 cells in the small build.

Worst paths of ``aq_chan``
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every array-port output now comes from a lane register, and the
configuration reaches the channel through a register stage, so ``i_cfg``
ends at that stage with 1,233 ps of slack and every output has at least
1,116 ps. The worst path of the block is the input ``i_isolate`` to the
scheduler's hold table (270 ps under the 40 % input budget). The worst
register to register path is in the address generator (365 ps), and the
scheduler's own register to register paths have at least 702 ps.

The negative hold slack at BC is on flops that drive a macro address or data
pin directly (flop clock-to-output 48 ps against a macro hold time of 50 ps),
which the flow repairs with hold buffers after clock tree synthesis.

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

- Synthesis of ``aq_top`` in the large build was started with a flat netlist
  and stopped during coarse synthesis, before the hierarchical setting was
  adopted. ``make synth`` with its default settings has not yet produced a
  netlist.
- The layout of ``aq_chan`` was started from the netlist of its ``make
  synth`` run, reached global placement and was stopped there.
  Clock tree synthesis, routing, the post-route timing and the router DRC
  check were not reached.
- The gate-level test of a routed netlist in Icarus and the equivalence check
  were not run.
