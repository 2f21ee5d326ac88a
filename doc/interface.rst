Aquileia-MBIST interface specification
======================================

Aquileia-MBIST tests and repairs the DRAM arrays of a stacked DRAM from its
logic base die. You load a microcode program through the APB4 port or the
JTAG test access port, start it, and the engine runs it on all enabled
channels in parallel, each on a separate array port. Fails are counted,
logged and analyzed per bank, and the resulting repair is loaded into the
soft-repair chains or programmed into the fuse macro on command.

Builds
------

One top, ``aq_top``, serves both builds. The build is chosen by the
``AQ_BUILD_SMALL`` define, which the file list of the build sets.

.. list-table::
   :header-rows: 1

   * - Build
     - File list
     - Channels
     - Data word
     - Check bits
     - Banks
     - Row bits
     - Column-word bits
   * - large
     - ``rtl/aq_large.f``
     - 16
     - 64
     - 8
     - 16
     - 17
     - 6
   * - small
     - ``rtl/aq_small.f``
     - 4
     - 32
     - 7
     - 8
     - 17
     - 6

In the tables below, ``CH`` is the channel count, ``W`` the data-word width,
``K`` the number of check bits of a column word (``ECC_K``), ``BW`` the
bank-address width (4 or 3) and ``FAW`` the fuse-address width (12 or 9). A
column word is a codeword of W + K bits (``CW_W``, 72 or 39). The register
header ``sw/aq_regs.h`` is part of this specification. It takes the same
define, and you compile software for the small build with ``AQ_BUILD_SMALL``
defined. `Indices outside the build`_ gives what a build does with a channel
or bank index that it does not have.

Operation
---------

A test runs as follows:

#. You program the configuration registers (geometry, scrambles,
   true/complement map, timing, read latency and timeout, re-read count,
   hang limit, channel enable and mode, ECC mode included).
#. You load the program into the program store through the program window.
#. You write START. The checker validates the program in one pass. A bad
   program is refused with an error code and an instruction index, and no
   channel starts (see `Checking`_ and `Error order`_ for the index that
   each code reports).
   A good program starts all enabled channels.
#. Each channel runs the program, logs its fails and analyzes them. When
   every enabled channel has ended and its analyzer has finished its final
   allocation (in a syndrome-logging test, once its return lane has
   settled), the engine leaves busy and sets TEST_DONE, which raises
   ``o_irq`` if IRQ_ENABLE.TEST_DONE is 1.
#. You read the results (see `Counters`_, `Fail FIFO`_, `Syndrome FIFO`_,
   `Histograms`_, `Verdicts`_ and `Wide counters`_), and you may command a
   soft repair or fuse programming. The results are final by the time you
   can see STATUS.BUSY or ``o_busy`` at 0, apart from the counts of returns
   that arrive after the test (see `Tags and read return`_).

While a test or a repair command runs, the engine is busy and refuses
program and configuration writes and further commands, as `Busy state and
lock`_ gives. ABORT and CHAN_ABORT stop a test and leave the engine as
`Control`_ gives.

Each test runs in one of two modes, which MODE.ECC_MODE selects. A bypass
test (ECC_MODE = 0, the reset value) turns the on-die ECC of the array off.
It writes and compares the whole codeword of each column word, check bits
included, and its fails are analyzed for repair. A syndrome-logging test
(ECC_MODE = 1) runs with the on-die ECC on. It compares the data bits as the
array returns them after correction, and it logs the syndrome of each
compared original read that the array reports as corrected or uncorrectable
(see `On-die ECC`_ and `Syndrome events`_). Its fails are not analyzed.
During the test and after it, every analyzer register that you read, the
busy bit of the analyzer STATUS included, reads as the last bypass test left
it, and a soft repair or fuse programming acts on the verdicts of that bypass
test (see `Syndrome-logging tests`_).

The array keeps the check bits of the mode in which each word was last
written. A syndrome-logging test must write each word that it reads before
its first read, because a word whose check bits were written in bypass, or
never written, can read back as corrected or uncorrectable. A bypass test
that reads a word last written with ECC on finds the encoded check bits,
which in general differ from the check bits that it expects, and logs them
as fails. The checker enforces neither rule. A bypass test leaves check bits
in the array that are in general not the code of the stored data, and you
must rewrite the array with ECC on before the part goes into mission use.

A test leaves the banks of its channels precharged, except on an isolated
channel. `End of a test`_ gives the commands that end a test on each channel,
`Hang isolation`_ the cycle of an isolation, and `Start, reset and the next
test`_ what one test leaves for the next.

Ports
-----

Each port is synchronous to the clock named in the table. Input and output
budgets are the share of the clock period left to the logic outside the block,
and the synthesis constraints use them as separate minimum and maximum delays.

A port of width CH x N is a packed vector that carries channel ch in bits [ch
x N + N - 1 : ch x N]. ``o_row_addr`` carries meaning only with an ACT.
`Timing rules`_ and `Tags and read return`_ give the other fields that a
command leaves without meaning.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``clk``
     - in
     - 1
     -
     - Engine clock
   * - ``rst_n``
     - in
     - 1
     - clk
     - Engine reset, active low
   * - ``i_tck``
     - in
     - 1
     -
     - Test clock
   * - ``i_trst_n``
     - in
     - 1
     - async
     - TAP reset, active low
   * - ``i_tms``, ``i_tdi``
     - in
     - 1
     - tck rise
     - Test mode select and test data in
   * - ``o_tdo``, ``o_tdo_en``
     - out
     - 1
     - tck fall
     - Test data out and its enable
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - clk
     - APB4 control
   * - ``i_paddr``
     - in
     - 16
     - clk
     - APB4 byte address
   * - ``i_pwdata``, ``o_prdata``
     - in, out
     - 32
     - clk
     - APB4 data
   * - ``i_pstrb``
     - in
     - 4
     - clk
     - APB4 write strobes
   * - ``i_pprot``
     - in
     - 3
     - clk
     - APB4 protection, accepted and ignored
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1
     - clk
     - APB4 ready and error
   * - ``o_row_valid``, ``i_row_ready``
     - out, in
     - CH
     - clk
     - Row-command lane handshake
   * - ``o_row_cmd``
     - out
     - CH x 2
     - clk
     - ACT = 0, PRE = 1, PREA = 2, REF = 3
   * - ``o_row_bank``
     - out
     - CH x BW
     - clk
     - Bank of the row command
   * - ``o_row_addr``
     - out
     - CH x 17
     - clk
     - Logical row of an ACT
   * - ``o_col_valid``, ``i_col_ready``
     - out, in
     - CH
     - clk
     - Column-command lane handshake
   * - ``o_col_write``
     - out
     - CH
     - clk
     - 1 for WR, 0 for RD
   * - ``o_col_bank``, ``o_col_addr``
     - out
     - CH x BW, CH x 6
     - clk
     - Bank and logical column word
   * - ``o_col_wdata``
     - out
     - CH x W
     - clk
     - Write data
   * - ``o_col_tag``
     - out
     - CH x 11
     - clk
     - Tag of a RD, with the issue number in bits 6 to 0 and the test
       generation in bits 10 to 7
   * - ``o_col_pair``
     - out
     - CH
     - clk
     - First command of a back-to-back pair
   * - ``i_rd_valid``
     - in
     - CH
     - clk
     - Read return valid (no ready)
   * - ``i_rd_data``
     - in
     - CH x W
     - clk
     - Read data
   * - ``i_rd_par``
     - in
     - CH x W/8
     - clk
     - Even parity per byte
   * - ``i_rd_tag``
     - in
     - CH x 11
     - clk
     - Tag of the returned read
   * - ``o_col_bypass``
     - out
     - CH
     - clk
     - ECC mode of a RD or WR, 1 for bypass and 0 for ECC on
   * - ``o_col_wcheck``
     - out
     - CH x K
     - clk
     - Check bits of a WR
   * - ``i_rd_check``
     - in
     - CH x K
     - clk
     - Stored check bits (bypass) or syndrome (ECC on) of a return
   * - ``i_rd_sev``
     - in
     - CH x 2
     - clk
     - Severity of a return (``sev_e``)
   * - ``i_rd_cpar``
     - in
     - CH
     - clk
     - Even parity over the check field and the severity
   * - ``o_rep_shift``, ``o_rep_update``
     - out
     - 1
     - clk
     - Soft-repair chain shift enable and update
   * - ``o_rep_sdo``, ``i_rep_sdi``
     - out, in
     - CH
     - clk
     - Soft-repair chain serial data
   * - ``o_fuse_req``, ``i_fuse_ack``
     - out, in
     - 1
     - clk
     - Fuse macro four-phase handshake
   * - ``o_fuse_write``
     - out
     - 1
     - clk
     - 1 to program a word, 0 to read it
   * - ``o_fuse_addr``
     - out
     - FAW
     - clk
     - Fuse word address
   * - ``o_fuse_wdata``, ``i_fuse_rdata``
     - out, in
     - 32
     - clk
     - Fuse word data
   * - ``o_irq``
     - out
     - 1
     - clk
     - Interrupt, level, from the enabled status bits
   * - ``o_busy``
     - out
     - 1
     - clk
     - The engine is busy and its configuration is locked

Timing budgets
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port group
     - Input delay (max, min)
     - Output delay (max, min)
   * - APB4
     - 50 %, 5 % of the clk period
     - 50 %, 5 %
   * - Array row and column lanes
     - 40 %, 5 % (ready)
     - 40 %, 5 %
   * - Read return
     - 40 %, 5 %
     - (no outputs)
   * - Repair chain and fuse
     - 50 %, 5 %
     - 50 %, 5 %
   * - TAP
     - 40 %, 5 % of the TCK period, from the rising edge
     - 40 %, 5 % of the TCK period, from the falling edge
   * - ``o_irq``, ``o_busy``
     -
     - 50 %, 5 %
   * - Block ports of a unit laid out alone
     - 40 %, 5 %
     - 40 %, 5 %

The outputs come straight from flops, ``o_irq`` included, with four
exceptions. ``o_busy`` is decoded from the two state flops of the register
file, and ``o_fuse_req``, ``o_rep_shift`` and ``o_rep_update`` are their flops
ANDed with the synchronized reset. All inputs reach a flop within the share of
the period left to the engine. ``i_fuse_ack`` and ``i_fuse_rdata`` go straight
into a flop with no logic in front of it (see `Fuse handshake`_). Reset inputs
are false paths into their synchronizers.

The ECC fields belong to the groups of their lanes. ``o_col_bypass`` and
``o_col_wcheck`` take the column-lane budget, and ``i_rd_check``,
``i_rd_sev`` and ``i_rd_cpar`` take the read-return budget.

A unit such as the scheduler or the repair block can be laid out alone.
Its ports that are not top-level ports then take the block port budget. The
budget assumes that a block output comes from a flop or through a few gates
from one, as an engine output does. A path that reaches a block output
through deeper logic, or runs on through a second unit, is not covered by
the layouts of the units alone and must be timed where the units are laid
out together. The port groups are found by name, and a block port named like
a top-level port (``o_busy`` of the dispatcher) takes the budget of that
group. ``rst_n`` of such a unit is timed with the block port budget.

The array-port outputs come from the lane registers of the scheduler (see
`Lane registers and latency`_). The array may therefore compute
``i_row_ready`` and ``i_col_ready`` from the valids of the same cycle.

Clocks and resets
-----------------

The engine clock ``clk`` runs all units except the TAP, and it also clocks
the APB4 port. Its target is 480 MHz (2,083 ps) on ASAP7. ``i_tck`` runs the
TAP and the TCK half of one request/acknowledge crossing. Its target is
60 MHz, asynchronous to ``clk``.

``rst_n`` is the engine reset, active low. A two-stage reset synchronizer
samples it on the rising edge of ``clk``. It may therefore also change
asynchronously to ``clk``, and the engine reset is synchronous behind the
synchronizer. Hold ``rst_n`` low for at least four ``clk`` cycles. This
specification does not cover a shorter pulse. Count the rising edges of
``clk`` at which ``rst_n`` is sampled low as L1, L2 and so on, and those at
which it is sampled high again as H1, H2 and so on. The synchronizer output
falls at L1, and the engine is held in reset at L2 and at each later edge up
to and including H2. All ``clk``-domain outputs are therefore idle from L2 on,
and ``o_fuse_req``, ``o_rep_shift`` and ``o_rep_update``, which are gated with
the synchronized reset, are 0 from L1 on. The cycle that begins at H2 is the
first cycle after reset, and the engine acts on its inputs again at H3.

``i_trst_n`` is the TAP reset. It is asserted asynchronously and released on
TCK through a synchronizer (see `Test access port`_).

A reset of one domain does not reset the other, but a TAP access that meets an
engine reset can be answered NOT_READY. The outcome of each reset, alone or
during a register access, is given in `Resets and meeting requests`_. After an
engine reset the repair interface first reads the fuse records back (see `Fuse
records at reset`_).

.. include:: registers.rst

.. include:: program.rst

.. include:: sequencer.rst

.. include:: topology.rst

.. include:: array_port.rst

.. include:: logging.rst

.. include:: analyzer.rst

.. include:: repair.rst

.. include:: dispatcher.rst
