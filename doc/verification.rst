Verification
============

The engine is tested at the top level by a module-based SystemVerilog
testbench (``aq_tb``), which instantiates ``aq_top`` and drives it only
through its ports. The expected values come from models in the testbench that
are written from the specification, not from the RTL. When a model and the
RTL disagree, the specification decides which one is fixed.

Testbench
---------

The parts of the testbench are kept in ``dv/tb``.

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Role
   * - APB4 master
     - ``aq_apb_if.sv``, ``aq_apb_bfm_pkg.sv``
     - Read and write tasks with a PREADY timeout, PSLVERR check, byte strobes
       and optional idle cycles between transfers
   * - JTAG master
     - ``aq_jtag_if.sv``, ``aq_jtag_bfm_pkg.sv``, ``aq_rbb.c``
     - TRST and TMS resets, IR and DR scans at 60 MHz, and a remote_bitbang
       server on 127.0.0.1 through DPI-C for OpenOCD
   * - Array model
     - ``aq_array_model.sv``
     - One per channel. Sparse storage, the physical layout of the Array
       topology and address generation section, timing checks, tagged read
       returns with parity, backpressure and fault injection
   * - Fault classes
     - ``aq_fault_pkg.sv``
     - Fault descriptors at physical positions and a seeded generator
   * - Reference model
     - ``aq_ref_pkg.sv``
     - Program checker, bound and expansion of a program into the operation
       stream with expected data
   * - Program library
     - ``aq_prog_lib_pkg.sv``
     - Algorithms written as programs from the fields of ``aq_pkg``
   * - Scoreboard
     - ``aq_scoreboard.sv``
     - One per channel. Checks each column command against the reference
       stream and predicts the records and counters from what the array model
       returned
   * - Chain and fuse models
     - ``aq_chain_model.sv``, ``aq_fuse_model.sv``
     - Soft-repair chain and fuse macro of the Repair and fuse interface
       section

Array model
~~~~~~~~~~~

The model keeps the written words in an associative array keyed by bank,
logical row and column word. A cell is addressed through the scrambles of
the Array topology and address generation section, by bank, physical row,
physical column and data bit (the mat). You therefore inject a fault at a
physical position, and its neighbors are the cells around it in the same
mat. The true/complement map sets the discharged value of a cell. An ACT
rewrites its whole word line. This counts as a dummy read of the cells on
the line, restores the charge of leaky cells and senses the cells that have
a resistive open.

The model checks each handshake against these rules of the Array port and
command scheduler section:

* the tRCD, tRAS, tRP, tWR and tRFC distances,
* ACT only to a precharged bank, column commands only to an open bank and
  REF only with all banks precharged,
* the lane rules for the same cycle,
* the RD tag sequence and the refresh cadence,
* the pair contract,
* no command during a pause.

The array sees neither the tests nor the engine resets. The model therefore
keeps the bank state across both, with the cycle of the last ACT, PRE and WR
of each bank, of the last PREA and of the last REF. A distance is checked
with the values of the test in which the later command is accepted. A
distance from a command of an earlier test or from before a reset is thus
checked like any other, and an ACT to a bank that the last test left open is
caught. The first command after a reset, and the first of a test that starts
with a bank open, must be a PREA.

The first command of a test must also keep the start gap. It may be accepted no
earlier than the largest of the five distances of the new test after the last
handshake on either lane, or after the last cycle of an engine reset when that
is later. Note that after a reset the fuse load refuses START for thousands of
cycles (see Fuse records at reset in the interface specification), which is
longer than any start gap. The gap is checked
there but does not decide the first command.

The bank and tRFC timers of the scheduler keep running across a start. The
model therefore also keeps the value in force at each ACT, PRE, PREA, WR and
REF, and a later command must keep that value too. An engine reset expires
those timers and clears the kept values.

The RD tag sequence expects issue numbers from 0 modulo 128 in each test,
with the test generation in bits 10 to 7. The testbench advances the
generation by one modulo 16 at each START that reaches the channel (an
accepted program with the channel enabled), and reset clears it. The
generation is therefore 1 in the first test after a reset. It also counts a
test without RDs, although such a test shows none at the port.

Two REFs with no column command between them are a violation when a column
command follows later in the same test. An interval is excused when it held
a pause, or when the channel stalled long enough to use up the room that the
refresh interval leaves. A stall is a cycle before the refresh falls due in
which the channel waited for the lockstep enable or presented a command
without ready. Each stall delays the next column command by at most one
cycle, because the sequencer emits one operation a cycle and only while the
enable is high, and a refused command holds its lane for the cycle. The room
is tREFI - tRFC - tRCD - 8 cycles, where the 8 cycles cover the path from
the enable to a presented ACT. The model checks each interval from the first
REF of a test on, and it counts the intervals checked and those that stalls
excused.

The testbench takes the lockstep wait from ``o_ch_adv_en`` and
``i_ch_room`` of the dispatcher (instance ``u_disp``), and it does so only in
the ``g_lockstep_wait`` block of ``aq_tb``. It needs these signals because an
operation FIFO that the enable leaves empty looks at the array port like a
channel with nothing to do. A failing rule is reported with the channel and
cycle and counted, and each top-level test requires the count to be zero.

The refresh cadence is checked from the first command of a test, because the
start cycle is internal. The first REF of a test must also come at least
tREFI cycles after the testbench armed the models for the START write, which
is earlier than the start, and the lower bound is otherwise checked between
two REFs.

The scoreboard checks pauses against the reference stream. At the PREA of a
pause all reads must have returned, and all failing words must have had their
re-reads answered. The first command after the pause must come no earlier than
the pause allows. If a refresh was due before the pause ended, that command
must be a PREA and the next row command its REF, with no ACT or column command
between them. In a run of pauses, each pause needs a separate PREA and length.
A test that writes ABORT tells the scoreboard. From then on a pause may end at
once, and only the drain at its PREA is checked. The refresh timing comes from
the configuration of the reference model, and a REF in a test with a pause
while that timing is missing is reported.

You can randomize ready on either lane with a percentage. The partner of a
pair is accepted in the cycle after the first unless a broken pair is
injected. The model can also do the following:

* drop a return, delay it, flip a parity bit, stop returning from a given
  read on, or send a spurious return at a given cycle,
* give the spurious returns the generation of the previous test in place of
  that of the current one, as a late return of the previous test would carry,
* corrupt a returned tag in either field. Adding one to the issue number
  (bits 6 to 0) raises ``CERR_TAG`` at that return. Flipping bit 7 makes the
  return stale. It is counted as spurious, and the next return raises
  ``CERR_TAG``, or the head times out when no return follows,
* hold the return of a read past the end of its test and deliver it in the
  next test, in the first free return cycle once a read with the same issue
  number is outstanding there,
* make all reads fail, for the whole test or from a given cycle on,
* hold either lane not ready from a given cycle to hang the channel,
* refuse the column lane for a set number of cycles, counted from the first
  command it presents after a given cycle.

Fault classes
~~~~~~~~~~~~~

A fault is placed at a physical position, given by bank, mat (the data
bit), physical row and physical column. The model reaches it through the
scrambles, and a fault therefore follows the layout of the array under test,
not the logical address. The values of a fault are charge states, the
logical data bit XOR the true/complement map. A stuck-at 1 is thus a charged
cell whether the cell is true or complement, and row twists move with the
map. Each class applies the activation rule of the section of "Fault Models,
Algorithms and Built-in Techniques for Testing DRAM Memory Circuits" that is
named beside it in ``aq_fault_pkg.sv``.

The neighborhood faults take their pattern from one of two deleted
neighborhoods, both inside the mat of the base cell on the ``(pr, pc)``
grid.

.. list-table::
   :header-rows: 1

   * - Neighborhood
     - Cells, in pattern bit order
     - Used by
   * - Type-1
     - North, south, east and west of the base cell
     - Type-1 NPSF, NLTF
   * - Delta-type
     - The other three cells in the tile of the base cell (Array topology
       and address generation section), in the order of their numbers
     - Delta-type NPSF, bit-line influence, word-line sensitive faults

A neighbor outside the array drops out of the pattern.

Bit lines follow the folded layout when ``folded`` is set. An ACT of word
line ``r`` senses the cells on it and drives all bit lines of the mat. The
bit line of each cell ``(r, pc)`` goes to the state of the cell, and the
other bit line of the pair to its complement. A write drives the two bit
lines of its column in the same way with the new state. A victim at
``(pr, pc)`` therefore sees the state of a cell ``(r, pc)`` when
``r[1] = pr[1]`` and its complement otherwise. In an open array each cell of
a column drives the bit line of the victim with its stored state.

.. list-table::
   :header-rows: 1

   * - Class
     - Activation in the model
   * - Stuck-at
     - The cell holds its value on all writes and reads
   * - Transition
     - The named transition of a write does not happen
   * - Inversion, idempotent coupling
     - A write that moves the aggressor to its named state inverts or sets
       the victim
   * - State coupling
     - The victim reads its forced value while the aggressor holds its state
   * - Static NPSF
     - The victim reads its forced value while the deleted neighborhood
       holds the pattern
   * - Passive NPSF
     - The named transition of the victim fails while the deleted
       neighborhood holds the pattern
   * - Active NPSF
     - A write that moves the aggressor neighbor to its named state sets the
       victim while the other neighbors hold the pattern
   * - Static, passive, active NLTF
     - As the three NPSF classes on the Type-1 neighborhood, with the
       maximum-leakage patterns only. All neighbors hold the forced value
       (static), all hold the complement of the end state of the failing
       transition (passive), or all but the aggressor hold the forced value
       (active)
   * - Bit-line influence
     - An ACT of another word line or a write on another word line that
       drives the bit line of the victim to the value of the fault, while
       the victim holds the complement and the Delta-type pattern holds,
       sets the victim to that value
   * - Word-line sensitive
     - The same rule, but only for an ACT of, or a write in the column of
       the victim to, the adjoining word line ``pr ^ 1`` or the word-line
       coupled word line (``pr + 1`` for odd ``pr``, ``pr - 1`` for even
       ``pr``)
   * - Dynamic read destructive, deceptive read destructive, incorrect read
     - A read that comes in the cycle after a column operation on the same
       word, with the cell in the named state, flips the cell and returns the
       flipped value, flips the cell and returns the old value, or returns
       the wrong value and keeps the cell
   * - Dynamic transition
     - A transition write in the cycle after a column operation on the same
       word does not happen
   * - Dynamic write destructive
     - A non-transition write in the cycle after a column operation on the
       same word, with the cell in the named state, flips the cell
   * - Resistive open
     - The cell keeps a charge level and is sensed under bit-line imbalance,
       as described below
   * - Retention
     - A cell that goes longer than its retention time without an ACT, REF
       or write of its row drops to charge state 0
   * - Intermittent
     - The cell is read wrong on each n-th read

The fault generator places only faults that their definition lets fire. An
active Delta-type fault is placed only where the tile has a cell inside the
array to act as aggressor. A word-line sensitive fault on the folded layout
holds its coupled cell at the state of the victim, because the coupled
cell drives the complement bit line (section 5.6.1 of "Fault Models, Algorithms
and Built-in Techniques for Testing DRAM Memory Circuits"). The detection
and fault-class tests use the folded layout only.

A dynamic fault can name the first operation (read or write) and the state
of the cell before the second one. March RAW1 and March RAW are measured with
a write as the first operation, because their pairs are all write and read.

A resistive open keeps a charge level from -6 (robust 0) to +6 (robust 1).
A write moves the level toward the written state by 6 + w, where w is the
weak level of the fault (1 or 2). A write over a robust opposite state
therefore leaves a weak value of w. An ACT of the word line senses the cell
in three steps:

#. The level is offset by the imbalance b (2 or 3) toward the last state
   that was driven on the bit line of the cell.
#. The sign of the sum is the sensed state. A zero sum takes the state of
   the bit line.
#. The cell is restored to that state, and its level moves 3 toward it.

A column read of the cell also moves the level 3 toward the state it
returns. A weak cell that is sensed after an access with the other state on
its bit line therefore reads wrong, and a weak cell that
is first sensed with the right bias becomes robust, as in charge
accumulation.

Reference model and scoreboard
------------------------------

The reference model runs the checker of the Program format section (error
code, pc and bound). It expands an accepted program as the Microcode
sequencer and Array topology and address generation sections describe,
with its loops, pattern control, branches, element sweeps with their order,
selection, class function, guards, targets, repeats and back-to-back pairs.

The scoreboard takes the expanded stream of its channel and checks each
column handshake against the next operation, including the write data and
the pair flag. A RD to a word that is waiting for its re-reads, issued after
the report cycle of the word, is taken as a re-read. The scoreboard applies
the comparator rules of the Response comparator and fail logger section to
the actual returns (generation, tag, age, late, parity, timeout and
spurious). From them it predicts each record with its class, and each
counter, in the order in which the logger receives them. A return whose
generation differs from that of the test is stale. It is counted as spurious
and not compared. At the end of a test the testbench compares the channel
status, all counters, the steps, the records of the fail FIFO in order, the
histograms and the global failing-bit count.

The repair tests keep the records that the repair interface must hold.
After each test the testbench reads the verdicts and allocations of the
tested channels from the analyzer windows and compares them with a minimum
cover of the predicted failing words, found by brute force. It keeps one
pending flag per channel and bank, and each repair command merges the
pending allocations into its records by the rules of the Soft repair and
Merge sections. REP_STATUS, the repair window, the chains, the fuse words and
the order of the fuse accesses are then compared with these records.

Running
-------

You run the tests of both builds, or of the small build alone, from the
repository root:

.. code-block:: text

   dv/top/run.sh
   BUILDS=small dv/top/run.sh

The script builds ``build/top_large`` and ``build/top_small`` side by side
with Verilator (``--binary --timing --assert``). The tests of a build start
on seed 1 as soon as that build is ready, on the cores that the compilers
leave, and the script prints ``N passed, N failed``. The large build and its
tests are the longest path of a run. They take the cores first, and the
small build compiles and runs at a lower priority (``nice 5``). Within a
build, the tests that ran longest in the last release run start first. Each
test group (core, algorithm, fault-class, repair, array port, check,
release, configuration-change, probe, meeting and program window tests) runs
from a separate process, and its tests compile into separate files. The
script fails at once when a file list or ``aq_top`` is missing.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Setting
     - Effect
   * - ``BUILD_JOBS``
     - C++ files compiled at a time in each build (four by default)
   * - ``TOP_JOBS``
     - Tests run side by side, up to one per core
   * - ``TOP_TESTS``
     - Runs the tests you name instead of the lists
   * - ``TOP_OPT``
     - C++ optimization of the model (``-O1`` by default)
   * - ``AQ_INIT_SEED``
     - Seed of the random initial state (1 by default, never 0)

A failing test that is named in ``dv/top/known_failures.txt`` is reported
apart and does not fail the run.

The bus models, the register and check tasks of ``aq_tb`` and the program
builders are class methods. Verilator inlines a module task or a package
function at each call site, but it compiles a class method once. When you
add a testbench task with a long body, put the body in the ``aq_tb_host``
class and leave a one-line task in the module.

The model self-test runs without the RTL:

.. code-block:: text

   dv/tb/selftest/run.sh

``make gls`` runs a march test and a syndrome-logging test on the
synthesized netlist of the small build, outside CI, beside a separate reset
test from X. All three are described in the Netlist simulation section of
Synthesis and layout.

Random initial state
~~~~~~~~~~~~~~~~~~~~

Every simulation of ``make test``, in the top-level suite and in the unit
benches alike, starts from a random initial state. The models are built with
``--x-initial unique`` and run with ``+verilator+rand+reset+2
+verilator+seed+N``. Every four-state variable without a declared value then
powers up random, in the RTL and in the testbench, while two-state variables
(``bit``, ``int``) still start at 0. N is ``AQ_INIT_SEED`` (1 by default),
except in a runner that already gives each test its own fixed seed. It is
never 0, because Verilator draws a new seed on every run for 0. The line that
starts each test or bench gives N, and you repeat a failure by setting
``AQ_INIT_SEED`` to it. The stimulus seed (``+seed=``) is separate and does
not change with N.

A testbench variable or model state that a test reads must be given its value
explicitly, at its declaration or before the test uses it.

Verilator acts on an asynchronous reset at its edge only. The TAP reset
comes from a synchronizer output in the TCK domain that can power up at 0, so
the TAP flops behind it keep their random power-up values until TCK first
runs, although silicon clears them. You therefore cannot check the TAP
outputs in Verilator before TCK has run. Start such a check from a TAP that
TCK has clocked, for example with TRST_N asserted while TCK runs a few
cycles.

The top-level testbench therefore starts the TAP with ``power_up`` of the
JTAG driver. It raises TRST_N, pulls it low 1 ps later and clocks TCK twice
under it, in the time that ``reset_trst`` takes. The engine's assertions are
turned off with ``$assertoff`` at time 0 and on again one picosecond after the
sixth ``clk`` edge under ``rst_n``, just before ``rst_n`` is released. Before
that point the reset synchronizer copies and the units behind them still hold
power-up values, and two RTL assertions sample them
(``u_rst_sync.a_copies_equal`` at the first edge and
``a_outputs_idle_in_reset`` of ``aq_top`` at the second). Every check of the
testbench itself runs from time 0.

Run time
~~~~~~~~

In a profile of the ``storm`` test of the small build at ``-O0``, almost all
the run time is spent in the evaluation of the RTL and the testbench models,
and a third of it in calls to the Verilator word accessors that the compiler
inlines from ``-O1`` up. The test sequences (the initial blocks of the test
groups) take 0.2 % of the run time but about a fifth of the C++ of the large
build, in its biggest files. The build therefore compiles each C++ file
separately (``--output-groups 0``). ``dv/top/opt.mk``, which the Verilator
make reads after its generated makefile, compiles the files that
``dv/top/sequence_files.awk`` finds to hold the test sequences at ``-O0``
together with the constructors, and everything else at ``TOP_OPT``. The unit
benches run for seconds. They compile without optimization, two files at a
time, except the scheduler bench, which compiles at ``-O1``.

The figures below come from single runs on a shared 8-core machine (load
average 4 to 10), with ``BUILDS=large BUILD_JOBS=2 TOP_JOBS=1
TOP_TESTS=id_reset dv/top/run.sh`` for the large build, the same with
``BUILDS=small`` and ``TOP_TESTS=storm`` for the small build, and the two
large binaries run side by side for each large test.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Build and test
     - ``-O0``, release script
     - ``-O1``, sequences at ``-O0``
   * - Large build, Verilator
     - 136 s
     - 138 s
   * - Large build, C++ at two jobs
     - 296 s
     - 608 s
   * - Large build, CPU time
     - 667 s
     - 1,286 s
   * - Large build, biggest process
     - 4.1 GB
     - 2.8 GB
   * - Large ``id_reset``
     - 10 s
     - 1 s
   * - Large ``busy_lock``
     - 220 s
     - 30 s
   * - Large ``engine_reset``
     - 461 s
     - 66 s
   * - Small build, Verilator and C++ at two jobs
     - 166 s
     - 262 s
   * - Small build, CPU time
     - 263 s
     - 426 s
   * - Small ``storm``
     - 17 s
     - 3 s

One file of the large build (1.9 MB of C++) compiled in 12 s at ``-O0``,
17 s at ``-O1`` and 27 s at ``-O2``. Of these times, 8 s is the header that
the precompiled header saves. ``-O2`` therefore doubles the compile of
``-O1``, for a run time that was not measured.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - What it checks
     - Rule or case
   * - ``prog_load``
     - A program loaded by APB reads back by APB and by the TAP, and one
       loaded by the TAP reads back by APB and runs
     - Program store and register window
   * - ``id_reset``
     - An APB access in the first cycle after reset, ID and reset values,
       IDCODE after TRST and after the TMS reset, register access by the TAP
     - Reset rules of the Clocks and resets section of the interface
       specification
   * - ``march_one``
     - March C- on channel 0 with a stuck-at, a transition and an inversion
       coupling fault. All records, counters and histogram bins are checked,
       and the disabled channels stay silent
     - Programmed timing kept, each miscompare counted once
   * - ``march_all``
     - March C- on all channels with faults that differ per channel and
       random backpressure
     - Programmed timing kept, each miscompare counted once
   * - ``classing``
     - At re-read count 3, a stuck-at is classed stable and an intermittent
       cell intermittent. A failing read that opens a pair with a write is
       logged unclassed while the pair stays intact
     - DR-02
   * - ``return_dropped``
     - A dropped return raises the tag error, later returns are spurious,
       the channel ends in error and the other channels finish
     - DR-05
   * - ``return_late``
     - Late returns within the timeout and parity flips are counted and
       compared
     - DR-05
   * - ``return_never``
     - Returns stop for good and the read timeout fires
     - DR-05, read without a return
   * - ``return_spurious``
     - A return with no read outstanding is counted as spurious
     - DR-05
   * - ``retention``
     - A leaky cell in the last row swept before a pause fails after it, and
       no command comes during the pause
     - DR-09
   * - ``pause_wrap``
     - A pause of 70,000 cycles, past the wrap of the low counter half
     - DR-12, pause counter wrap
   * - ``refresh_min``
     - A refresh interval one below the least accepted value is refused with
       ``CHK_REFRESH`` at pc 0, as the reference model predicts. March C- at
       the least accepted value ends with exact results and a column command
       between each two REFs
     - Refresh-interval check, progress under refresh
   * - ``region_dummy_rows``, ``region_zigzag_pairs``
     - The bit-line influence test over rows 2 to M - 1 and the
       resistive-open test over rows 0 to M - 2 are refused with
       ``CHK_REGION``, as the reference model predicts, at the last word of
       the first element with a dummy target and at pc 2. No command reaches
       the array
     - Region rules of the checker
   * - ``region_adjoining_pairs``, ``region_zigzag_turn``
     - The word-line sensitive test with multiple faults over rows 1 to
       M - 1 and the resistive-open test with steps 4 and 5 running down are
       refused with ``CHK_REGION``, as the reference model predicts, at the
       last word of the first element with an adjoining target and at pc 4.
       No command reaches the array
     - Region rules of the checker
   * - ``region_tiled_filter_empty``
     - A sweep of the T cells of tiled class 5 in column 0 over rows 0 to 7,
       which selects no word, is refused with ``CHK_EMPTY_SWEEP`` at pc 0, as
       the reference model predicts. No command reaches the array
     - Empty-sweep check of tiled word-line selections
   * - ``region_zigzag_odd_start``
     - The resistive-open test over rows 1 to M - 2 of the folded array,
       with one weak cell per channel in the last or the second-last column
       of the first or the third row of the region, ends with 5N operations
       and all weak cells failing
     - Region rules of the checker
   * - ``pause_refresh``
     - Pauses of 700 and 1 cycles at tREFI 200 with re-read count 3, each
       right after a failing read. The re-reads must finish before the pause,
       and a refresh is owed at its end
     - Pause drain, owed refresh
   * - ``pause_twice``
     - Two pauses in a row (300 and 250 cycles, then 1 and 1) at tREFI 200
       with re-read count 2 and backpressure on half the channels. Each of
       the four pauses is checked for its PREA and length, the refresh owed
       after each goes first, and the failing words and re-reads are exact
     - Pause drain, owed refresh, pauses in a row
   * - ``abort_in_pause``
     - ABORT 500 cycles into a pause of 200,000 cycles on all channels. The
       test must end within 2,000 cycles of the ABORT with all channels
       aborted, no command after the pause PREA and exact records. A March C-
       started at once then runs clean
     - Abort during a pause
   * - ``lockstep_refresh``
     - March C- on all channels in lockstep at the least accepted refresh
       interval, first with random backpressure on all channels, then with
       channel 0 ready a quarter of the time. The records and counters are
       exact, each channel issues at least 10 REFs, and each refresh interval
       after the first REF is checked for progress. The test prints how many
       intervals had no column command because stalls used up their room
     - Lockstep mode with refresh
   * - ``end_then_start``, ``abort_then_start``
     - March C- on all channels ends normally or by ABORT, all banks are
       precharged at the end, and a second test starts as soon as the engine
       is idle
     - DR-15
   * - ``isolate_in_flight``
     - The last channel fails on all reads, and its column lane hangs with a
       hang limit of 8 at read latency 40. Each read accepted before the
       isolation is compared, logged and analyzed (analyzed plus dropped
       fails equal the records). The next test opens with a PREA on the
       isolated channel
     - DR-18, DR-15
   * - ``isolate_in_flight_late``
     - The last channel runs alone at read latency 63 with a hang limit of
       8. Five stuck-at-1 cells in each of rows 8 to 15 of bank 1 take all
       of its spare rows, and a read of rows 0 to 7 then passes until the
       analyzer is idle. All reads from the next row of bank 1 on fail. The
       column lane is refused 24 cycles later, which makes these reads return
       after the isolation. When the engine is idle no return may be owed,
       and there must be at least one such failing return. The records and
       counters must be exact. ANALYZED, DROPPED, EARLY and the verdicts must
       match a must-repair model run over the records in order, which finds
       bank 1 unrepairable
     - DR-18, finalization
   * - ``timeout_then_start``
     - A read on channel 0 returns 100 cycles late at a timeout of 64, the
       channel ends in error, no return of the test is still owed when the
       engine is idle, and a test started at once runs clean
     - DR-19
   * - ``timing_raised``
     - Short tests on all channels at the least accepted refresh interval,
       each followed at once by a test with one of tRCD, tRP, tRAS and tWR
       raised to 63 or tRFC raised to 900. The first command of the new test
       must keep the start gap of the new values. It must come no more than
       3 cycles after the later of the end of the gap and the START latency
       that was measured with no gap in force. Only tRFC is long enough to
       hold that command (see `Not yet covered`_), and the test requires
       that it does
     - Start gap, DR-33
   * - ``timing_lowered``
     - As ``timing_raised``, with each value lowered from that setting back
       to the default. After tRFC 900 the first command must come with the
       START latency, long before the old start gap would end
     - Start gap
   * - ``cfg_timing_lowered``
     - March C- over two banks of 16 rows on each channel with tRCD 40, tRP
       50, tRAS 63, tWR 60, tRFC 900 and tREFI 3,000, then TIMING0, TIMING1
       and REFRESH rewritten with 2, 2, 4, 2, 8 and 80 and the same test
       started as soon as the engine is idle. All distances of the second
       test must keep the new value and the value in force at its first
       command. Its first command must come within 3 cycles of the START
       latency, long before the old start gap would end, and its first REF
       at least tREFI after START and within the cadence bound after its
       first command, with at least two REFs. All records and counters are
       exact
     - Timing rules across a start, refresh timer restart
   * - ``cfg_timing_raised``
     - As ``cfg_timing_lowered``, from the short values to the long ones.
       The new tRFC of 900 must hold the first command of the second test
       until the start gap ends, and it must end after the START latency
     - Start gap, refresh timer restart
   * - ``cfg_after_isolation``
     - March C- over two banks of 16 rows at the long values with tREFI
       1,500 and a hang limit of 200. At the refresh due after the last REF
       but one, the row lane of channel 2 is refused from 10 cycles before
       it is due and the column lane of channel 3 from 150 cycles before.
       Both channels are isolated with the refresh owed, and channel 3 with
       banks open. The reads of channel 1 stop returning at the same point,
       and it ends in a read timeout. The short values are written and a
       test starts at once. The isolated channels must open it with a PREA,
       all distances and the start gap must hold, and the first REF of each
       channel must come at least tREFI after START, which shows that no
       refresh owed by the isolated test is carried over. All records and
       counters are exact
     - Refresh and timers across an isolation and a read timeout
   * - ``cfg_read_scramble``
     - Three runs of March C- over two banks of 16 rows, each with a different
       seeded row and column scramble and the faults at the same physical
       cells. READ goes from latency 40 and timeout 255 to 8 and 60 and back.
       In the second run a return of channel 1 is 20 cycles late, which is late
       only at latency 8, and one of channel 2 is 70 cycles late, which times
       out only at timeout 60. The records, the counters and the error code
       must follow the new values, and the first failing words of channel 0
       must move with the scramble
     - Read latency, read timeout and scrambles between tests
   * - ``cfg_after_abort``
     - W0, R0 W1, R1 over four rows at the long values without refresh and
       latency 40, started at once after a test at the short values, with
       ABORT written in 27 runs, its PREADY every 6 cycles from 6 cycles
       before the closing PREA of channel 0 to 42 cycles after it, then every
       cycle up to 61 cycles after it. With P the PREADY cycle of the ABORT
       write and h the closing PREA, each channel must end aborted when
       P <= h + tRP - 2 and done otherwise, and both must occur with P after
       h. The short values and latency 8 are then written and a test starts
       at once, with one return of channel 1 late by 20 cycles. Its start
       gap, refresh and results are checked as in ``cfg_timing_lowered``
     - Abort at the end of a test, reconfiguration after an abort
   * - ``stale_return``
     - Channel 0 holds back the return of the last read of a test, which
       ends in ``CERR_READ_TIMEOUT``. A March C- started at once gets that
       return while its read with the same issue number is outstanding. The
       return counts in CH_SPURIOUS, the channel ends done without an error,
       and the records and counters are exact
     - Tag generation, DR-32
   * - ``tag_flip``
     - One corrupted return tag per channel, a wrong issue number on
       channel 0 and a wrong generation on the others. Each channel must end
       as the Array model section gives for the field, channel 2 with a read
       timeout because its corrupted return is the last of the test
     - DR-35
   * - ``abort_at_end``
     - March C- on all channels at full ready, with ABORT written in each
       cycle from 12 before the last handshake of the first channel to 8
       after that of the last channel. The channels end one cycle apart,
       which gives 24 runs in the small build. Each run must end with
       TEST_DONE, without CHECK_FAIL or CHAN_ERROR, and with all channels in
       CHAN_ENDED. Each channel ends aborted up to some cycle and done from
       the next on, both outcomes occur, and the records and counters are
       exact
     - DR-26
   * - ``abort_in_check``
     - A program of 499 words, one element a row over both banks, is
       started, and ABORT is answered while STATUS still shows checking. This
       is done at once after START in the first test after reset, and
       halfway through the check after a full run of the program has
       precharged all banks. All channels must end aborted and be shown in
       CHAN_ENDED, with TEST_DONE and IRQ_STATUS.TEST_DONE set, ERROR at 0
       and BOUND holding the bound of the reference model. A channel may
       issue one PREA in the first case and no command in the second
     - Abort during the check
   * - ``chan_abort_in_check``
     - The same program. Its check is first measured on a copy that fails at
       its last word. CHAN_ABORT of all channels is then answered at once
       after START, halfway through the check and 100 cycles before its end,
       each while STATUS still shows checking. The test must end normally,
       with the records, counters and histograms exact and ERROR at 0
     - CHAN_ABORT during the check
   * - ``error_clear_at_check``
     - March C- over four rows, in a failing form (a LOOP_END in place of
       its END at pc 6) and in its passing form. Before each run a check
       leaves ``CHK_ILLEGAL_OPCODE`` at pc 1 and a refused write leaves
       WRITE_REFUSED in ERROR. The end of the check is bracketed by polling
       STATUS, and ERROR_CLEAR is answered in each cycle from 8 before the
       bracket to 8 after it. After the failing check ERROR must hold only
       the new error (CHECK_FAIL and ``CHK_LOOP_UNBALANCED`` at pc 6) up to
       some cycle and read 0 from the next one on, and both outcomes must
       occur. After the passing check ERROR must read 0 in all runs
     - ERROR_CLEAR at the end of a check
   * - ``bound_after_check_fail``
     - A branch skips a loop of 2\ :sup:`24` elements over the array. The
       bound then passes 2\ :sup:`32`, while the test runs only March C- over
       four rows. BOUND_LO and BOUND_HI must hold the bound of the reference
       model after the check passes at re-read counts 0 and 2. They must read 0
       after the same program fails with ``CHK_LOOP_UNBALANCED`` at its last
       word, and after two nested loops of 2\ :sup:`24` fail with
       ``CHK_BOUND_OVERFLOW`` at pc 5
     - BOUND after a passing and a failing check
   * - ``region_conjugate_rows``
     - Three programs with conjugate targets whose conjugate rows leave the
       rows of the element must be refused with ``CHK_REGION``, as the
       reference model predicts: a conjugate write in the extension word of an
       element over rows 2 to M - 1 (at pc 2), conjugate reads over rows 0 to
       M - 3 (at pc 1), and conjugate reads over rows 0 to 2 of a four-row
       array (at pc 0), where the rule of larger arrays would accept them. No
       command may reach the array
     - Region rules of the checker
   * - ``region_conjugate_whole``
     - Conjugate writes, linked write-read pairs and reads over rows 0 to
       M - 1 of bank 0 and rows 1 to M - 2 of bank 1 in one program on a
       fault-free array. The test must end with exact records and counters,
       no failing word, and no word of rows 0 and M - 1 of bank 1 read or
       written in the array model
     - Region rules of the checker, conjugate rows at the array edge
   * - ``abort_at_check_fail``
     - The 499-word program of ``abort_in_check`` with a LOOP_END in place
       of its END fails its check at the last word. The end of the check is
       bracketed by polling STATUS, and ABORT is answered in each cycle from
       8 before the bracket to 8 after it. Each run must end with CHECK_FAIL
       and the error of the reference model, and no channel may issue a
       command. A March C- over four rows started next must end with
       TEST_DONE and all channels done, with exact records and counters. At
       least one ABORT must be followed by a STATUS read that still shows
       checking, and at least one must come after the bracket
     - ABORT at the end of a failing check
   * - ``isolate_count``
     - Hang limit 40. The column lane of the last channel is refused from
       its first blocked cycle p for 39 cycles, for 41 cycles and for good. 39
       cycles do not isolate. After 41 the command is accepted in p + 41 and
       nothing is presented later. Refused for good, it is last presented in
       p + 41. CH_STATUS, read back to back, must show ``CH_RUNNING`` in each
       read that returns by p + 43 and ``CH_HUNG`` in each read called from
       p + 42 on
     - DR-27
   * - ``isolate_after_abort``
     - Hang limit 0. The column lane of the last channel is refused for good
       from its first blocked cycle p. After 9,000 blocked cycles the channel
       still runs, and the others have ended done. ABORT is then written, and
       the abort pulse of the channel must come in its PREADY cycle P. The
       command is last presented in P + 4097. CH_STATUS, read back to back,
       must show ``CH_RUNNING`` in each read that returns by P + 4099 and
       ``CH_HUNG`` in each read called from P + 4098 on, and the channel ends
       hung with ``CERR_HANG``
     - DR-37
   * - ``start_window_spurious``
     - March C- over the whole array on all channels, in bypass and then
       with ECC on. The start cycle s of the channels is found from STATUS
       reads placed one cycle apart. In nine back-to-back tests of each mode
       each channel gets one spurious return in each cycle from s - 6 to
       s + 2. A return up to s - 5 must count in CH_SPURIOUS of the ending
       test, which a LO read taken in cycle s shows on one channel. A return
       from s - 4 on must count in CH_SPURIOUS of the new test alone, with
       every other counter, the fail FIFO and the syndrome FIFO exact
     - DR-38
   * - ``start_window_stale``
     - As ``start_window_spurious``, with each spurious return carrying the
       generation of the ending test and issue number 64. Up to s - 1 that
       generation is still the current one, and from s + 1 on the return is
       stale. The counts must follow the same rule as in
       ``start_window_spurious``, ERROR must read 0 and every channel must
       end done. The test also runs in the large build
     - DR-38
   * - ``abort_hang_off``
     - Hang limit 0. The last channel has its column lane refused for good
       600 cycles into March C-, channel CH - 3 has both lanes refused from
       before START, and channel CH - 2 runs at 5 % ready. After 20,000
       cycles the hung channels must still run. ABORT is written, and with P
       its PREADY cycle both hung channels must present their last command in
       P + 4097, read 1 in CHAN_ENDED in P + 4098 and end hung with
       ``CERR_HANG`` and the isolated flag. ERROR must hold CHAN_ERROR alone,
       and ``o_irq`` must rise in P + 4100. Channel CH - 2 ends aborted. A
       test started next with the hang limit still 0 must not isolate a
       channel refused for 20,000 cycles
     - DR-37
   * - ``chan_abort_hang_off``
     - As ``abort_hang_off``, with CHAN_ABORT of the two hung channels, which
       must read 0 in CHAN_ENDED in P + 4097. Channel CH - 2 has its column
       lane refused 900 cycles into the test instead. It must still run
       6,096 cycles after P, and once released it must end done with exact
       records and counters. Two APB reads cannot be one cycle apart, so a
       third test hangs the two channels again and writes CHAN_ABORT after
       3,000 cycles. The hung channels must then read 1 in CHAN_ENDED in
       P + 4098 and end hung, with ERROR holding CHAN_ERROR alone
     - DR-37
   * - ``storm``
     - All bits of all channels fail on each read, with exact counters, FIFO
       overflow and histograms
     - DR-13, fail storm
   * - ``busy_lock``
     - Configuration, program and START writes during the check and the
       test are refused by APB and the TAP, the ERROR bits are set and the
       result is unchanged
     - DR-03
   * - ``tap_reset``
     - TRST in mid-test, the test goes on and its results are intact
     - TAP reset in mid-test
   * - ``engine_reset``
     - ``rst_n`` in mid-traffic. The outputs go idle, a TAP read made while
       ``clk`` is in reset answers NOT_READY with data 0, the registers hold
       reset values, and a clean test follows
     - Reset rules
   * - ``abort``
     - ABORT in mid-element. All channels end aborted with matching
       records
     - Abort
   * - ``hung_independent``, ``hung_lockstep``
     - The column lane of the last channel hangs, it is isolated while the
       others finish, then soft repair and fuse programming are refused with
       ``REP_NOT_COMPLETE`` and no fuse is written
     - DR-01
   * - ``chan_error_on_enable``
     - The last channel hangs in one test, and channel 0 loses a return in
       two later tests and ends in error. Each of these tests must set
       ERROR.CHAN_ERROR, IRQ_STATUS.ERROR and ``o_irq`` with IRQ_ENABLE.ERROR.
       After ERROR and IRQ_STATUS are cleared, the failed channel is disabled
       and enabled again while the engine is idle. Its CH_STATUS.STATE must
       read ``CH_DISABLED`` and then the state of its last test, and ERROR,
       IRQ_STATUS and ``o_irq`` must stay 0. A clean test in between must
       leave ERROR at 0
     - CHAN_ERROR
   * - ``openocd``
     - OpenOCD reads the IDCODE, writes and reads a register and loads and
       reads back two instructions through remote_bitbang, within 240 s
     - TAP
   * - ``march_lockstep``
     - March C- on all channels in lockstep mode with the faults of
       ``march_all`` and random backpressure. The records and counters are
       compared with the prediction of independent mode
     - Lockstep mode, programmed timing kept, each miscompare counted once
   * - ``md2_classing``
     - MD2 at re-read count 3 with a stuck-at and a dynamic read-destructive
       cell on each channel and random backpressure. No pair is broken. A
       failing read that opens a pair is logged unclassed, and the others are
       classed stable or intermittent
     - DR-02, back-to-back pairs
   * - ``repair_refused``
     - Channel 1 hangs and is isolated while the others finish. Its banks read
       not analyzed with the complete bit clear, the other banks read complete
       and repairable, and soft repair and fuse programming are refused with
       ``REP_NOT_COMPLETE`` without a chain shift or a fuse access
     - DR-01, verdicts of an incomplete test
   * - ``repairable``
     - Four stuck-at cells and a word-line short (a stuck-at cell in each
       column word of one row) in bank 1 of channel 0. All banks read
       complete and repairable. The allocation covers exactly the predicted
       failing words with the minimum number of spares, which the testbench
       finds by brute force. Soft repair then loads the new records into the
       chains, and each chain and the repair window must hold them
     - Analyzer allocation, soft repair
   * - ``spare_crossing``
     - Bank 1 of each channel gets a word-line and a bit-line fault, which
       must be repaired with spare row 0 (row 5) and spare column 0 (column
       3). Then channel 0 gets a bad cell on the spare row and a main-array
       cell in the same column, which only a new spare column covers
       minimally. Channels 1 and 2 get a bad crossing cell of the two spares
       with a second bad cell that forces a new spare column or a new spare
       row, and the last channel the crossing cell alone. The failing words,
       the allocation, the complete repairable verdicts and the merged
       records (retired spares included) are checked against values worked
       out in the test. The retest has no fail, the spares that must serve
       the retest do and the retired ones do not, and the fuses are
       programmed
     - DR-21, spare faults and crossing cells
   * - ``merge_once``
     - Test 1 runs March C- on channels 0 and 1 with repairable faults on
       both, and SOFT_REPAIR merges it. Test 2 runs on channel 1 alone with
       new faults, which clears MERGED. With channel 0 enabled again,
       SOFT_REPAIR must end with ``REP_OK`` and set MERGED. Channel 0 must
       keep the records of the first merge, with no retired record and the
       same REP_USED, and the new allocation of channel 1 must be merged. The
       repair window and the chains are compared with the records worked out
       by the testbench, and a retest of both channels has no fail
     - Merge, one allocation merged once
   * - ``merge_enable_split``
     - March C- runs on channels 0 and 1 with repairable faults in both
       banks of each. SOFT_REPAIR with channel 0 alone enabled must end with
       ``REP_OK``, merge channel 0 and leave REP_USED of channel 1 at 0.
       SOFT_REPAIR with channel 1 alone enabled must then merge channel 1,
       with REP_USED nonzero in each of its banks, and leave channel 0 as it
       was. FUSE_PROGRAM with both channels enabled must program the records
       of both, and a retest of both channels has no fail
     - Merge, pending flag per channel
   * - ``merge_banks_split``
     - March C- over banks 0 to 3 with repairable faults in bank 0 and bank
       3. With banks_m1 lowered to 1 while the engine is idle, SOFT_REPAIR
       must merge bank 0 alone and leave REP_USED of bank 3 at 0. With
       banks_m1 back at 3, SOFT_REPAIR must merge bank 3 and leave bank 0 as
       it was. The fuses are then programmed, and a retest has no fail
     - Merge, pending flag per bank
   * - ``soft_repeat_unrepairable``, ``soft_unrepairable_order``
     - Nine word lines make bank 2 of channel 1 unrepairable, beside
       repairable faults on channels 0 to 2, and in
       ``soft_unrepairable_order`` bank 0 of channel 2 as well. Two
       SOFT_REPAIR commands must each end with ``REP_UNREPAIRABLE`` at
       channel 1, bank 2. The first merges the repairable banks and nothing
       of the unrepairable ones, and the second must leave REP_USED and every
       REP_REC_DATA unchanged. FUSE_PROGRAM is refused at the same place
       without a fuse access. With the channels that hold an unrepairable bank
       disabled, FUSE_PROGRAM must program every record, those of channel 1
       included, and a retest of the enabled channels has no fail
     - Merge of an unrepairable bank, place of ``REP_UNREPAIRABLE``
   * - ``fuse_damaged_upper``
     - Fuse words with the valid bit and bit 19 or bit 31 blown, and a word
       with the valid bit clear and another bit blown, are loaded at reset as
       damaged (no record, REP_REC_DATA bit 19, counted in REP_USED, 0 in the
       chains). New rows and a column are merged past them, a preloaded
       record is retired, the retest has no fail, and FUSE_PROGRAM ends with
       ``REP_OK`` without touching a damaged word. A second reset loads the
       same records
     - Fuse records at reset, damaged words
   * - ``fuse_load_timeout``, ``fuse_load_mismatch``
     - A fuse macro that does not answer at all, or a chain that returns all
       bits inverted, during the load after reset. While the load runs, STATUS
       and ERROR show no error. Once LOADING has fallen, REP_STATUS.ERR,
       STATUS.REP_ERR and ERROR.REPAIR_ERROR hold the result, IRQ_STATUS.ERROR
       and ``o_irq`` are set and REPAIR_DONE is not
     - Failed fuse load
   * - ``discarded_reads``
     - Re-read count 2 and read-only sweeps, which leave no write hold to stop
       the reads after a lost return. Channels 0 and 1 fail all reads, channel
       0 stops returning at read 120 and channel 1 loses return 150. At each
       error at least two reads must be outstanding and a word in classing.
       CH_DISCARDED of each channel equals the original reads that neither
       passed nor produced a record, as the scoreboard counts them, and a
       second test reads 0 on all channels
     - Discarded reads
   * - ``fault_delta_static``, ``fault_delta_passive``,
       ``fault_delta_active``, ``fault_bit_line``, ``fault_nwsf``,
       ``fault_nltf_static``, ``fault_nltf_passive``, ``fault_nltf_active``,
       ``fault_ddrdf``, ``fault_dtf``, ``fault_dwdf``,
       ``fault_resistive_open``
     - Six faults of one class per channel in one bank, under the seeded
       layout that the detection figure uses, run by an algorithm that claims
       the class (``delta``, ``bit_line``, ``nwsf``, ``nltf``, ``march_md2``
       or ``resistive_open``). Each fault must be covered by a fail record,
       and the counters must match the scoreboard
     - Fault model, detection

The large build runs a shorter list (the ``large`` lines of
``dv/top/lists``), the tests that depend on the channel count, because it
simulates about ten times slower than the small build.

On-die ECC tests
~~~~~~~~~~~~~~~~

The tests in ``dv/tests/aq_ecc_tests.svh`` and ``dv/top/lists/ecc.lst`` run
in both builds. They were written from the specification and the port list
alone. The array model stores whole codewords. It encodes on a WR with ECC
on, stores the check field of a bypass WR as it is, and decodes a RD with
ECC on, all from the code tables of the specification
(``dv/tb/aq_ecc_code_pkg.sv``). Check cells take every fault class that data
cells take. The scoreboard predicts each syndrome event from the array
model's decode of each compared original read. Every other top-level test
runs in bypass, the reset value, with the check mats compared.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``ecc_correct_single``
     - One stuck cell per word with ECC on gives CORRECTED events with the
       syndrome of that cell, and no fail record
   * - ``ecc_uncorrectable_double``
     - Two stuck cells in one word give UNCORRECTABLE events, and fail
       records when a data cell reads wrong
   * - ``ecc_check_mat_fault``
     - Fault classes placed in the check mats alone, found in bypass by the
       algorithm that detects each class, and stuck check cells corrected
       with ECC on
   * - ``ecc_late_parity``
     - EC-01. Late returns at latency 8 and timeout 20, byte-parity and
       check-parity errors and the reserved severity 3, each an event with
       its parity flag, against the scoreboard. A bypass pass repeats the
       injections with the check bits compared
   * - ``ecc_repair_bypass_verdict``
     - EC-02. A bypass test finds a bank unrepairable, a syndrome-logging
       test of the same channels leaves every analyzer register alone, and
       SOFT_REPAIR and FUSE_PROGRAM then act on the bypass verdicts
   * - ``ecc_check_polarity``
     - EC-03. A TC_COL bit mask that inverts the check mats alone, checked
       against the charge the array model stores, and the width of the field
   * - ``ecc_event_storm``
     - An event on every read of every channel. The syndrome FIFO overflows
       and the three counters stay exact
   * - ``ecc_mode_busy``
     - ECC_MODE writes refused while busy and taken when idle
   * - ``ecc_bypass_then_syndrome``
     - A syndrome-logging test decodes the codewords that a bypass test left
   * - ``ecc_reset_mid_test``
     - A TRST_N reset in mid-test changes no ECC state. An engine reset in
       mid-test clears it, with a configuration read and a window read in the
       first cycle after the reset
   * - ``ecc_fifo_meet``
     - Pops meeting events at a full syndrome FIFO, and a START from the TAP
       meeting APB head reads and pops
   * - ``ecc_version``
     - VERSION reads 0x0000_0101
   * - ``ecc_ra_window_steady``
     - A bypass test leaves fails, allocations and an unrepairable bank. A
       syndrome-logging test with fails then runs while every analyzer
       register, STATUS and the allocation registers of each tested bank
       included, is read over and over, and every read during and after
       the test must equal the read after the bypass test

For EC-04, the ``storm`` test runs with the widened outstanding-read queue
in both builds, and the rate tests of both builds keep their targets (see
the measured results of the project overview). ``make synth`` of 4f5a395
counts 108 macros in the small build and 564 in the large one, the macros
of release 1.0 plus one syndrome FIFO per channel engine, so the expected
check bits add no register file.

Probe tests
~~~~~~~~~~~

The probe tests in ``dv/tests/aq_probe_tests.svh`` and
``dv/top/lists/probe.lst`` aim at corners where fails are most likely to be
lost, counted twice or left hanging. They run in the small build. The
analyzer probes compare the verdicts, EARLY, ANALYZED, DROPPED and the new
spares of each bank, in their order, with a model of the must-repair front
end and the allocator that follows the rules for predicting the order in the
Redundancy analyzer section. The model runs over the records of the
scoreboard in the order in which the logger receives them.

.. list-table::
   :header-rows: 1
   :widths: 22 53 25

   * - Test
     - What it checks
     - Rule or case
   * - ``probe_pop_storm``
     - All bits of all channels fail on each read. Channel 0 takes records out
       by APB and channel 1 by the TAP while the storm runs. Most APB pops
       therefore meet a record that reaches a full FIFO. The records taken out
       must be the predicted records in order, with the first 64 complete, and
       CH_DROPPED must equal the records that were not taken out. The other
       counters, the overflow flag, the histograms and GFAIL are exact
     - Pop of a full FIFO, fail storm
   * - ``probe_storm_reread``
     - March C- at re-read count 2 with a storm on channel 0, intermittent
       cells on channel 1, a storm from the middle of the test on channel 2
       and single faults with backpressure on channel 3. Records, classes,
       counters, histograms and GFAIL are exact
     - Classing under a storm, channels of different fail rates
   * - ``probe_lockstep_storm``
     - As ``probe_storm_reread`` in lockstep mode at re-read count 1
     - Lockstep with one channel in a storm
   * - ``probe_storm_then_start``
     - A storm test, then a March C- started as soon as the engine is idle
       with channel 1 left out of CHAN_ENABLE. The other channels start with
       clear counters, FIFO and overflow flag. Channel 1 must keep its
       counters, its 64 FIFO records, its flags, its histograms and its
       analysis, which the model checks
     - Start after an end, results of a channel left out
   * - ``probe_chan_abort_storm``
     - CHAN_ABORT of the storm channel at re-read count 2 while the others run.
       The records of the aborted channel are exact, and its analysis reads
       incomplete apart from the banks found unrepairable during the test.
       SOFT_REPAIR and FUSE_PROGRAM end with ``REP_NOT_COMPLETE`` without a
       fuse write, and a test started at once runs clean
     - CHAN_ABORT, verdicts of an incomplete test
   * - ``probe_abort_classing``
     - ABORT in five runs, 600 to 2,400 cycles after START, at re-read count
       15 and the least refresh interval, with storms and intermittent
       cells. All channels must end aborted with their banks closed and exact
       records, and a clean test follows
     - Abort with words in classing
   * - ``probe_pause_storm``
     - Pauses of 500, 1 and 300 cycles at tREFI 200 and re-read count 15,
       with a storm on channel 0, a storm from the middle of the test on
       channel 1 and intermittent cells on channel 2. The re-reads must drain
       before each pause and the results are exact
     - Pause drain, refresh owed after a pause
   * - ``probe_alloc_order``
     - Six rounds of seeded fail maps of 32 rows by 16 words in two banks on
       each channel, made of partial word lines (in a quarter of the banks
       more than the spare rows), partial bit lines and single cells. The
       analyzer of each channel is compared with the model
     - Must-repair cascade, sparse bound, allocation order
   * - ``probe_alloc_cascade``
     - Directed maps compared with the model. A column promotion takes rows at
       their limit past it, one fail takes its row and its column past their
       limits at once, the full bound of 64 sparse faults is met and passed
       by one, eight word lines and four bit lines need all spares, and
       four column promotions leave no spare column for a later row
     - Must-repair cascade, store full, allocation order
   * - ``probe_bound_passed``
     - Seven word lines and three short bit lines leave one spare row and
       one spare column in both banks of each channel, and the third sparse
       cell after them passes the bound of two. On channel 0 it is the last
       new fault of the bank. On channels 1 to 3 one to three new faults of
       the same row follow it at once and must be dropped. EARLY, ANALYZED,
       DROPPED and the verdicts must match the model
     - Sparse bound, dropped fails
   * - ``probe_one_bank``
     - GEOMETRY is written with bank bits past the build, which leaves one
       bank. A seeded map in bank 0 is analyzed as the model predicts, the
       banks above it read repairable and complete, and all histogram bins
       of the other banks read 0. CHAN_ENABLE and ALLOC_BANK keep only the
       bits of the build
     - Lowered bank count, indices outside the build
   * - ``probe_window_edges``
     - Partial writes to CH_FIFO_POP and CH_HIST_ADDR are refused and not
       forwarded, writes to read-only offsets and reads of unlisted offsets
       end with an error, a histogram bin is selected by the low index bits,
       the index wraps at 1,024, two pops by APB and two by the TAP at once
       remove four records, pops past the last record do nothing, and
       repair-window selections outside the build read 0
     - Window rules, requests of both ports on one window
   * - ``probe_prog_read_b2b``
     - A loop of one-word elements followed by March C- on all channels,
       run three times: without reads, with every word of the program store
       read by back-to-back APB transfers from the running state on, and
       with the same reads from START on. Every read must return its word,
       with PREADY in S + 6 outside the check and by S + 518 during it, and
       PROG_ADDR must wrap. The counters, records and GFAIL of each run must
       match the scoreboard and the run without reads
     - Program reads ahead of the fetches, program reads during a check
   * - ``probe_prog_read_lockstep``
     - As ``probe_prog_read_b2b`` in lockstep mode
     - Program reads ahead of lockstep fetches
   * - ``probe_tap_rst_busy``
     - ``rst_n`` during a TAP read with TCK running, 1 and 40 cycles after
       the request, must give the answer that the TCK edges around the
       acknowledge and L2 call for. ``rst_n`` during a TAP program write
       with TCK stopped from the request until long after the reset must
       answer NOT_READY once TCK runs, or leave a clean capture when TRST
       ends the wait instead. The write is performed only when ``clk`` took
       it before the reset, never after it, and the next access is served
     - Crossing not ready until the request drops, by TCK or by TRST
   * - ``probe_tap_rst_idle``
     - ``rst_n`` for 120 to 194 cycles with the TAP idle. Allowing for the
       lag of its synchronizers, STATUS bit [4] must read 0 from L2 to H6
       and 1 after it. The capture must keep the last write, and IRQ_ENABLE
       must read its reset value through both ports
     - Crossing readiness after a reset with no access in flight
   * - ``probe_tap_rst_first``
     - A TAP write of IRQ_ENABLE or read of PROG_RDATA3, scanned during
       ``rst_n``, whose request edge is the first TCK edge after ``rst_n``
       rises, 0.7 to 15.3 ns later. Each must answer NOT_READY without being
       performed, and the next access must be served
     - First TAP access after an engine reset
   * - ``probe_tap_trst``
     - TRST alone across a TAP write of IRQ_ENABLE, from one cycle before
       its request edge to 30 cycles after it. The capture after TRST is 0,
       the write is performed exactly when the request was raised, and the
       next access is served
     - TRST during an access
   * - ``probe_apb_rst_write``
     - APB writes of IRQ_ENABLE, PROG_ADDR and CH_HIST_ADDR with ``rst_n``
       falling in every cycle of their access phase, and set up in reset, in
       its last cycle and in the first two cycles after it. A cut-off write
       ends with PSLVERR in the cycle that begins at H3 and leaves the reset
       value, a write set up in reset is performed after it, and PREADY is 0
       from L2 to H2
     - APB transfers cut off by a reset, transfers set up in reset
   * - ``probe_apb_rst_read``
     - As ``probe_apb_rst_write`` for reads of GEOMETRY, PROG_RDATA3 and
       CH_HIST_ADDR. A cut-off read returns PRDATA 0 and a read served after
       the reset returns the reset value. A PROG_RDATA3 read that was cut off
       must not advance PROG_ADDR after the reset
     - APB reads cut off by a reset

Meeting and single-domain reset tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/aq_meet_tests.svh`` and ``dv/top/lists/meet.lst``
check the outcomes that the Resets and meeting requests section of the
register document gives for requests that meet, and for a reset of one clock
domain while the other runs. They were written from the specification and
the port list alone. Most of them sweep one request across the other a
cycle at a time and check the outcome at each step. A sweep fails unless it
reaches both outcomes. Cases with a TCK edge within 50 ps of a
``clk`` edge are not judged, and the tests print how many cases were
judged. They run in the small build, because none of them depends on the
channel count.

.. list-table::
   :header-rows: 1
   :widths: 22 53 25

   * - Test
     - What it checks
     - Rule or case
   * - ``meet_prog_ports``
     - APB and TAP reads of PROG_RDATA3 and writes of PROG_WDATA3, moved
       across each other. PROG_ADDR rises by 2, both words are
       exact, APB goes first up to three cycles after the TCK edge and
       second from four. A TAP read inside a stream of APB reads waits for
       the stated number of them
     - Order of APB and TAP accesses, program window
   * - ``meet_window_ports``
     - FIFO pops from both ports (the level drops by 2 and the head
       is the predicted record), a TAP head read against an APB pop, and
       CH_HIST_DATA read from both ports (index +2, exact bins)
     - Read side effects of the channel window
   * - ``meet_start_write``
     - APB START against a TAP write of PROG_WDATA3 or HANG. Either START
       goes first and the write is refused, or the write goes first and the
       check or the test uses it. PROG_ADDR, the store and the array
       commands are checked in each case
     - Busy lock at the start
   * - ``meet_start_abort``
     - START and ABORT in one write while idle and while running, and a TAP
       ABORT against an APB START with exact results in both orders
     - START against ABORT
   * - ``meet_abort_at_end``
     - CHAN_ABORT and ABORT in each cycle around the closing PREA at tRP 6
       and 2, and around the end of a test that ends in a pause. Each
       channel ends aborted or done as the cycle of the abort decides
     - ABORT boundary at the end of a test
   * - ``meet_lock_at_end``
     - HANG, PROG_WDATA0 and PROG_WDATA3 writes in each cycle around the
       end of a test. A write must be refused when ``o_busy`` was 1 in its
       cycle and performed otherwise, with PSLVERR, ERROR, the read-back and
       the store checked
     - Busy lock at the end
   * - ``meet_irq_clear``
     - Write-one-to-clear of CHECK_FAIL, TEST_DONE, REPAIR_DONE and ERROR
       swept across the cycle the event sets the bit, with ``o_irq``
       checked. A clear in the event cycle loses and one in the next cycle
       wins. ERROR_CLEAR in a refused CTRL write
     - Clear against event
   * - ``meet_repair_at_end``
     - SOFT_REPAIR in each cycle around the end of a test. It is refused
       while busy, and once taken it ends REP_OK with exact analysis,
       merged records and chain contents
     - Repair command at the end of a test
   * - ``meet_chan_errors``
     - All channels time out within a few cycles, then two channels time
       out apart with a clear of the flags between them. CHAN_ERROR and
       IRQ_STATUS.ERROR are set again after the clear
     - Channel errors close together
   * - ``meet_trst_access``
     - TRST at -3 to +9 ``clk`` cycles from the TCK edge that leaves
       Update-DR. An access must be performed whole if TRST falls after the
       first ``clk`` edge past that TCK edge, and only then. TDO stays low
       during TRST, and the next access answers with its result
     - TCK-domain reset during an access
   * - ``meet_trst_test``
     - 26 TRST pulses on TAP accesses while three tests run. Test results
       and registers are exact
     - TCK-domain reset while a test runs
   * - ``meet_rst_tap``
     - ``rst_n`` from -3 to +120 ``clk`` cycles around a TAP write or read. The
       access answers with its result if T1 comes before L2, and with NOT_READY
       otherwise. The read data are those of the register with DONE and 0 with
       NOT_READY, and the captured address is that of the access. A write is
       performed in the stated cases and in no other, registers read their
       reset values, and the first access after the reset answers DONE. Resets
       of 8 and 200 cycles are then swept across a read while STATUS is
       captured every nine TCK cycles. Bit [4] must read 0 from three TCK
       cycles after L2 until H6, and 1 from three TCK cycles after the crossing
       must be ready again
     - ``clk``-domain reset during a TAP access
   * - ``meet_rst_apb``
     - ``rst_n`` at each cycle of an APB PROG_WDATA3 write or START. The
       transfer is cut off (PSLVERR = 1) when the stated rule says so and only
       then, and it is not performed again, pc 0 and PROG_ADDR keep their reset
       state, no START error is raised, and a normal test runs after it
     - ``clk``-domain reset during an APB transfer

The crossing must be ready again by H6, or by the third ``clk`` edge after the
TAP has dropped a request that was still high at H6. The register document says
that the TAP drops it once it sees the acknowledge or the crossing not ready,
but not on which TCK edge. ``meet_rst_tap`` takes the third rising TCK edge
after L2 as the latest, which allows two synchronizer stages and one edge to
act. A TAP answer of NOT_READY is expected with read data 0, which the
REG_ACCESS table states only for a write or an error.

Program window tests
~~~~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/aq_window_tests.svh`` and ``dv/top/lists/window.lst``
check that a PROG_RDATA read during a test is answered as the Program window
section of the register document gives, while the channels run a loop of
one-word elements. They were written from the specification and the port list
alone. Each test runs a program of one loop of 2\ :sup:`24` iterations around
two one-word elements (a write and a read of one word), which would run for
more than 30 million cycles. The reference model expands the same program with
200,000 iterations, a prefix of the stream that no run gets past before its
ABORT. The test reads the five program words and eight other words, among them
pc 510, 511 and 0 across the wrap of PROG_ADDR, and then writes ABORT. All
channels must end aborted, with exact counters and records and their banks
closed, and the engine must be idle within 2,000 cycles of the PREADY of the
ABORT. The specification gives no bound, and the tests take the one of
``abort_in_pause``. A watchdog fails a test that has not ended within a million
cycles.

.. list-table::
   :header-rows: 1
   :widths: 22 53 25

   * - Test
     - What it checks
     - Rule or case
   * - ``window_read_in_test``
     - 56 APB reads of PROG_RDATA0 to PROG_RDATA3 in independent mode, each
       answered in T + 5 (PREADY in S + 6) with the written word, while
       STATUS shows running and all channels keep issuing commands. An
       APB ABORT right behind a read has its PREADY in S + 4
     - Program reads ahead of the fetches, ABORT behind a read
   * - ``window_read_lockstep``
     - As ``window_read_in_test``, in lockstep mode
     - As above, lockstep fetches
   * - ``window_tap_read``
     - 56 TAP reads of the same words in independent mode. Each must answer
       DONE with the written word at the first capture, seven TCK cycles
       after its Update-DR. An APB read of PROG_ADDR set up in c + 3 behind
       each must have its PREADY in c + 11 and see PROG_ADDR as the TAP read
       left it. A last TAP read is followed in the same way by an APB ABORT
     - TAP program reads during a test, APB accesses and ABORT queued
       behind them
   * - ``window_tap_lockstep``
     - As ``window_tap_read``, in lockstep mode
     - As above, lockstep fetches

The TAP read is taken in c + 3 and answered in c + 8, where c is the
``clk`` cycle of its TCK edge. The APB access behind it is expected to be
taken in c + 8, performed in c + 9 and ready in c + 11. The register
document states the take cycle only for a TAP access that waits behind an
APB access (the PREADY cycle of the one ahead), and the tests assume the
same for the reverse order.

On the design of commit ``cb45a7d``, which served the fetches first, the
independent-mode reads were not answered within the 2,000 cycles that the
APB bus model waits, and TAP reads stayed BUSY. In lockstep mode the
channels leave the store free in some cycles, and the reads were late by
one to four cycles, which only the exact cycles above catch. The small build
runs all four tests. The large build runs ``window_read_in_test``, because
its round robin serves 16 channels.

Algorithm tests
~~~~~~~~~~~~~~~

Each algorithm of the Algorithm library has a top-level test in
``dv/top/lists/algo.lst`` that runs it on all channels of the small build.
The test draws a row and a column scramble and a true/complement map with a
row twist and alternating mats from the seed, and for the folded tests the
folded layout (``tc.row_mask`` bit 1 and the MODE bit). It programs that
layout and sets the array model to the same layout. A few stuck-at,
transition and coupling faults on each channel and random ready on both
lanes make the scoreboard predict fail records, counters and histograms. The
test then checks the column commands that the array model counted, less the
re-reads, against the thesis formula, which is typed into the test, and
against the expansion of the reference model. ``algo_two_group`` checks the
arcs on a copy of the two-group table that is typed into the testbench from
the Microcode sequencer section.

.. list-table::
   :header-rows: 1

   * - Test
     - Program and region
     - Formula
   * - ``algo_march_raw1``, ``algo_march_raw``, ``algo_march_md2``
     - Two banks of 16 rows by 16 words, MD2 with two re-reads, each pair
       issued whole
     - 13N, 26N, 66N
   * - ``algo_tiled``, ``algo_two_group``, ``algo_two_group_euler``
     - One bank of 16 rows by 16 words, and for ``algo_two_group`` the 160
       arcs of each neighborhood checked on the table
     - 194N, 195.5N, 226N
   * - ``algo_delta``
     - Two banks, folded
     - 82N
   * - ``algo_bit_line``, ``algo_nwsf``, ``algo_nwsf_multiple``
     - One bank of 16 rows by 16 words, folded
     - 82N + 132 sqrt(N), 82N + 8 sqrt(N), 90N + 8 sqrt(N)
   * - ``algo_nltf``
     - Two banks
     - 26N
   * - ``algo_resistive_open``, ``algo_resistive_open_reads``
     - One bank, folded, a resistive open on each channel, the second with
       three reads per word and two re-reads
     - 5N, 9N
   * - ``algo_checkerboard``
     - Checkerboard of ``CFN_CHECKER`` on both banks
     - The charge state of each cell in the array model alternates along
       the physical rows and columns, and the logical view is not a
       checkerboard
   * - ``algo_dummy_edge``, ``algo_dummy_scrambled``
     - Bit-line influence test on bank 1, columns 2 to 13, rows up to the
       last word line of the bank, with no row scramble and with one that
       moves the last word line into the middle of the logical rows
     - 82N + 33 (3C + M), dummy reads only on the first and last T-C word
       lines and at least one on the word line at the array edge, and no
       word outside the region written or read

The large build runs ``algo_delta``, ``algo_nltf`` and
``algo_resistive_open``.

Figures
-------

Two scripts outside the test list measure the targets. Both run the
testbench binary that ``dv/top/run.sh`` built. They use the small build
unless you set ``BUILD=large``.

``dv/top/run_rate.sh`` runs the tiled Type-1 test on 4,096 words per channel
(two banks of 32 rows by 64 column words, tRCD = tRP = tWR = 2, tRAS = 4) at
read latency 8 and 63 with refresh off, and at latency 8 with a refresh
interval of 3,900 cycles. For each channel it prints the column commands,
the cycles from the first to the last command, the share of column slots
used and the cycles as a share of 194N. Because the specification does not
list the 5-bit Eulerian sequence of the pattern ROM, this run checks the
address, kind and count of each column command but not its data. The script
fails in these cases:

* a test fails its checks,
* a channel prints no figure,
* in a run without refresh, a channel issues other than 194N column
  commands, uses less than 97 % of the column slots or takes more than
  103 % of 194N cycles.

The refresh run is printed only, because refresh takes slots.
``RATE_TESTS`` names the tests to run and ``JOBS`` how many run side by side
(one by default, one core each).

``dv/top/run_detect.sh`` (``make detect``) measures detection. For each
algorithm and each fault class that the algorithm claims, it runs the
``detect`` test on ``SEEDS`` seeds (2 by default), two simulations at a time
(``JOBS``). Each run injects ``COUNT`` faults (256 by default) into each
channel of an array of two banks of 16 rows by 8 column words. A small-build
run thus holds 1,024 faults, and two seeds hold 2,048. The faults are spread
over the banks and mats. Two faults of one mat are at least 8 rows or 3 columns
apart, and two bit-line faults of one mat do not share a column. This spacing
keeps any fault from masking another. A fault counts as detected when a fail
record of its channel covers its cell at the logical address that the scrambles
give. The script prints each miss with its fault, logical address and seed,
then a table of the detected share per algorithm and class. It fails below
2,000 instances or 99 % for any pair, or when a run fails its checks (the
counters of each channel are compared with the scoreboard).

The algorithms other than the march tests run with a seeded layout that the
test draws. It has a row and a column permutation that are not the identity,
non-zero XOR masks, a true/complement map with the complement bit lines of
the folded array (``row_mask`` bit 1), one row twist at a higher row bit,
random column, data-bit and invert terms, and ``folded`` set. The march tests
run with the identity layout.

.. list-table::
   :header-rows: 1

   * - Algorithm (``ALG``)
     - Claimed classes (``CLASS``)
   * - ``march_c``, ``march_a``, ``march_b``
     - ``saf``, ``tf``, ``cfin``, ``cfid``
   * - ``tiled``, ``two_group``
     - ``snpsf``, ``pnpsf``, ``anpsf`` (Type-1 neighborhood)
   * - ``delta``
     - ``dsnpsf``, ``dpnpsf``, ``danpsf`` (Delta-type neighborhood)
   * - ``bit_line``
     - ``bli``
   * - ``nwsf``, ``nwsf_multiple``
     - ``nwsf``
   * - ``nltf``
     - ``nltfs``, ``nltfp``, ``nltfa``
   * - ``resistive_open``, ``resistive_open_reads`` (three reads per word)
     - ``ropen``
   * - ``march_raw1``, ``march_raw``
     - ``drdf``, ``ddrdf``, ``dirf``, each opened by a write
   * - ``march_md2``
     - ``drdf``, ``ddrdf``, ``dirf``, ``dtf``, ``dwdf``

With ``BUILD=large`` the script runs the three tiled Type-1 classes only, on
the large build, with one seed of 128 faults per channel, which holds 2,048
faults (16 channels). You can narrow a run with ``CLAIMS`` (for example
``CLAIMS="delta:dsnpsf"``).

``MATS`` selects the mats that take the faults, ``data`` by default or
``check``. With ``MATS=check`` every fault and its aggressors are placed in
the check mats (codeword bits W to W + K - 1), and the run stays in bypass,
where the check bits are written and compared like the data bits. The test
fails when a placed fault lies outside the check mats or a fail record
marks a data bit. A bank has only K check mats, so the faults go to the
banks in turns of K, which places four faults in each check mat of each
bank, as the data-mat run of the small build does in its data mats. The
small build then runs 10 seeds of 56 faults per channel (2,240 instances
per pair), and the large build 3 seeds of 64 faults per channel (3,072 per
class). The logs are named after the mats (``detect_check_...`` or
``detect_data_...``), so both runs can share a build folder.

.. code-block:: text

   MATS=check JOBS=2 make detect
   BUILD=large MATS=check JOBS=2 make detect

Measured figures
~~~~~~~~~~~~~~~~

The figures below were measured on commit ``315098d``, with the testbench
that ``dv/top/run.sh`` builds at its default C++ optimization (``-O1``, test
sequences at ``-O0``). Each script ran its simulations two at a time
(``JOBS=2``), and at most two of the scripts ran at once, without pinning to
cores. Unit layouts, a synthesis timing run and other builds shared the
8-core machine at a load average of 7 to 19, and the wall times include that
load. All cycle counts and instance counts are the same as in the earlier
runs on commits ``b97ef11``, ``eb9f4f5`` and ``929bae5``.

.. list-table::
   :header-rows: 1
   :widths: 30 20 30 20

   * - Figure
     - Target
     - Result
     - Command
   * - Command rate, large build, tiled Type-1 on 4,096 words per channel,
       latency 8
     - 97 % of column slots and within 3 % of 194N on each channel
     - 794,624 column commands (194N) in 796,616 to 796,631 cycles per
       channel, 99.75 % of column slots and 100.25 % of 194N on each channel
     - ``BUILD=large JOBS=2 make rate``
   * - Command rate, large build, as above at latency 63
     - 97 % of column slots and within 3 % of 194N on each channel
     - 794,624 column commands in 796,671 to 796,686 cycles per channel,
       99.74 % of column slots and 100.26 % of 194N on each channel
     - As above
   * - Command rate, large build, as above at latency 8 with a refresh
       interval of 3,900 cycles
     - Printed only, because refresh takes slots
     - 794,624 column commands in 797,362 to 797,397 cycles per channel,
       99.65 to 99.66 % of column slots
     - As above
   * - Detection, large build, tiled Type-1, static, passive and active
       NPSF
     - 99 % of at least 2,000 instances per class
     - 2,048 of 2,048 in each class, no miss
     - ``BUILD=large JOBS=2 make detect``

On commit ``b97ef11`` the testbench of the large build compiled in 700 s at two
C++ jobs (145 s in Verilator, 537 s in the C++ compiler, 2.8 GB at most)
with ``BUILDS=large TOP_TESTS=id_reset BUILD_JOBS=2 dv/top/run.sh``, and it
simulated about 1,200 cycles a second on a dedicated core. On commit
``315098d`` the same Verilator command at two C++ jobs, run without the test,
took 477 s (102 s in Verilator, 363 s in the C++ compiler, 2.8 GB at most).
``make rate`` took 951 s, in which ``rate_8`` and ``rate_63`` ran side by
side for 551 and 554 s, and ``rate_refresh``, started when ``rate_8`` ended,
took 399 s. ``make detect`` took 122 s. The static and passive NPSF runs took
73 and 70 s side by side, and the active NPSF run 51 s.

On commit ``b97ef11`` the testbench of the small build compiled in 316 s (46 s
in Verilator, 265 s in the C++ compiler) with ``BUILDS=small
TOP_TESTS=id_reset BUILD_JOBS=2 dv/top/run.sh``. Its compile on commit
``315098d`` was not timed, because the kernel stopped the first attempt at a
memory limit and the second reused its object files.

.. list-table::
   :header-rows: 1
   :widths: 30 20 30 20

   * - Figure
     - Target
     - Result
     - Command
   * - Detection, small build, March C-, A and B, stuck-at, transition,
       inversion and idempotent coupling
     - 99 % of at least 2,000 instances per class
     - 2,047 of 2,047 for each of the 12 pairs, no miss
     - ``JOBS=2 make detect`` (the default ``CLAIMS``)
   * - Detection, small build, March RAW1 and RAW (read destructive,
       deceptive read destructive, incorrect read) and MD2 (the same three,
       dynamic transition, write destructive)
     - 99 % of at least 2,000 instances per class
     - 2,048 of 2,048 for MD2 dynamic transition and 2,045 of 2,045 for
       each of the other 10 pairs, no miss
     - As above
   * - Detection, small build, tiled Type-1 and two-group (static, passive,
       active NPSF), Delta-type NPSF, bit-line influence, word-line sensitive
       in both variants, NLTF
     - 99 % of at least 2,000 instances per class
     - All instances detected for each of the 15 pairs, no miss, with 2,016
       (active Delta-type NPSF) to 2,046 instances per pair
     - As above
   * - Detection, small build, resistive opens under the resistive-open
       test with one and with three reads per word
     - 99 % of at least 2,000 instances per class
     - 2,042 of 2,042 for each of the 2 pairs, no miss
     - As above
   * - Command rate, small build, tiled Type-1 on 4,096 words per channel,
       latency 8
     - 97 % of column slots and within 3 % of 194N on each channel
     - 794,624 column commands (194N) in 796,592 to 796,595 cycles per
       channel, 99.75 % of column slots and 100.25 % of 194N on each channel
     - ``BUILD=small RATE_TESTS="rate_8 rate_63 rate_refresh" JOBS=2
       make rate``
   * - Command rate, small build, as above at latency 63
     - 97 % of column slots and within 3 % of 194N on each channel
     - 794,624 column commands in 796,647 to 796,650 cycles per channel,
       99.75 % of column slots and 100.25 % of 194N on each channel
     - As above
   * - Command rate, small build, as above at latency 8 with refresh at a
       tREFI of 3,900 cycles
     - None (printed only)
     - 794,624 column commands in 797,340 to 797,349 cycles per channel,
       99.66 % of column slots and 100.34 % of 194N
     - As above

In the small build ``make detect`` took 171 s for the 40 pairs at two seeds
each, 80 simulations two at a time. A simulation of a march test took 1 to
4 s, and one of the Type-1, bit-line influence or word-line sensitive tests
6 to 20 s. ``make rate`` took 304 s. ``rate_8`` took 184 s and ``rate_63``
191 s side by side, and ``rate_refresh``, started when ``rate_8`` ended,
took 120 s.

``make ra-figure`` (see Analyzer testbench) gave these figures on commit
``315098d`` in 250 s, the reduced-budget run included. All
repairable banks of the product run got a minimum cover (149,474 banks).

.. list-table::
   :header-rows: 1

   * - Kind
     - Maps matching the solver
     - Repairable against the solver
     - Faulty banks
     - Of them
   * - ``mixed``
     - 5,526 of 5,526
     - 0
     - 26,467
     - 10,283 with spares in use, 3,205 filling the store
   * - ``repaired``
     - 1,497 of 1,497
     - 0
     - 4,555
     - 3,017 with spares in use
   * - ``allspares``
     - 939 of 939
     - 0
     - 2,367
     - 1,102 needing all 8 rows and 4 columns
   * - ``storefull``
     - 1,052 of 1,052
     - 0
     - 2,626
     - 1,391 filling the store
   * - ``deepsearch``
     - 986 of 986
     - 0
     - 1,962
     - 948 needing all spares, searches of up to 2,001 nodes
   * - All seeded maps
     - 10,000 of 10,000 (100.00 %)
     - 0
     - 37,977
     -
   * - ``deepsearch`` with a budget of 256
     - 281 of 1,000
     - 0
     - 2,011
     - 1,962 reaching the budget, 496 of them repairable with a valid cover,
       989 unrepairable where the solver covers

Unit testbenches
----------------

The unit testbenches are kept under ``dv/unit``, one folder each, and
``make test`` runs the ``run.sh`` of each folder.

Program checker testbench
~~~~~~~~~~~~~~~~~~~~~~~~~

The program checker testbench (``dv/unit/prog_check``) runs the store and the
checker together in both builds. Its expected results come from a reference
checker in the testbench, written from the Program format section on
128-bit integer arithmetic. The reference scans up to 40 rows and all
columns of a sweep for the empty-sweep test, instead of the 20 by 5 window
of the checker. Each directed case also has a hand-written expected code, pc
and, where given, bound.

The directed cases use these inputs:

- all error codes,
- the branch example of the Checking section of Program format and its
  variants (a branch into a loop body, to an inner ``OPC_LOOP_END``, to an
  extension word, past ``OPC_END``, and nine pending branches),
- bounds up to and including 2\ :sup:`48` - 1 and the three overflow points of
  the Bound section,
- empty sweeps of each kind of selection, including tiled word-line
  selections over one column whose first selected word lies beyond the fifth
  row, and an error at an extension word,
- dummy targets over all rows and over one row fewer at either end,
- adjoining targets over whole word-line pairs and over pairs cut at either
  end,
- resistive-open zigzags over even and odd row counts and in both directions
  after a first one up or down, including a turned zigzag skipped by a
  branch, on another region and after ``OPC_END``,
- two-group elements over regions that are and are not multiples of 4,
- refresh intervals one below and at the least accepted value.

Then 300 random legal programs and 1,500 corrupted ones are compared with the
reference on fixed seeds. The store is checked for register reads,
round-robin and lockstep fetch with their read data, the priority of the
checker, and a reset in the middle of a check with fetch and register
requests pending.

Sequencer testbench
~~~~~~~~~~~~~~~~~~~

The unit testbench (``dv/unit/seq/run.sh``) runs the sequencer in both
builds against a program-store model with random grant delays and return
latencies of 1 to 12 cycles, a simple row-major token source with random
start latency and gaps, random ``i_op_ready``, ``i_adv_en`` and
``i_reread_issued``, and a reference expansion of the program written from
the Microcode sequencer section. All operations and sweeps and the final step
count are compared. It uses the Eulerian ROM of ``rtl/dgen`` when present. A
second, short testbench runs the sequencer with the address generator RTL.
Both gave the results below in both builds, the first with seeds 1, 2 and 3.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Result
   * - March C-
     - Six elements over 32 words, three backpressure settings
     - Stream, sweeps and steps match
   * - MD2-like elements
     - 16 operations over three extension words, linked pairs, repeats,
       all targets and data sources, bank fields wider than ``BANK_W``
     - Stream, sweeps and steps match
   * - Guards
     - All guards, tokens on which no guard holds
     - Stream, sweeps and steps match
   * - Loops
     - Four nested levels, loop conditions at each level, a count of 300
     - Stream, sweeps and steps match
   * - Branches
     - All conditions, negated and not, all event bit indices
     - Stream, sweeps and steps match
   * - Pattern
     - All ``OPC_PAT`` operations, both ROM tables, indices past the
       tables and past 255
     - Stream, sweeps and steps match
   * - Two-group table
     - 129 entries stepped with ``rom2g`` and both halves, a
       ``SEL_CHANGED_BASES`` element, indices 0 and 130 (vector unchanged)
     - Stream, sweeps and steps match
   * - Empty sweeps
     - Elements whose token is marked ``empty``, alone and between full
       elements, with the slow backpressure setting
     - Stream, sweeps and steps match
   * - Pause and end
     - Pause lengths 1, 2, 12,345 and 2\ :sup:`32`
     - Stream, sweeps and steps match
   * - Random programs
     - 40 legal programs of up to 3,000 operations, five of them aborted
     - Stream, sweeps and steps match
   * - Abort
     - Thirteen aborts at random points, some with a pair in progress
     - Prefix of the stream, no pair split, no ``OPK_END``, flush seen
   * - Bound
     - Bound equal to the step count, one short, and 300 short
     - Ends normally only with the exact bound, overshoot within the rule
   * - Restart and reset
     - Abort with fetches in flight, reset in mid-run, then a new program
     - Stale returns discarded, the new program matches
   * - Throughput
     - Five one-operation elements of 256 words, no backpressure
     - 1,280 operations in 1,296 cycles, no gap inside an element, and 16
       gaps between elements, all from the token source (4 per boundary)
   * - With ``aq_agen``
     - March C- over 32 words through the address generator RTL, with
       ``i_op_ready`` high in all cycles and in 60% of them
     - All 320 operations match their tokens, and the program ends

Scheduler testbench
~~~~~~~~~~~~~~~~~~~

The unit testbench (``dv/unit/sched/run.sh``) builds both builds with
Verilator and runs each test on a fixed seed. It has an array responder
(random ready on both lanes, returns after the latency with their tags) and a
comparator stand-in (result entries, the entries of the analyzer with the
bypass for a waiting re-read, releases, re-reads with a fail injected on the
returned data, ``i_drained``), both written from the Array port and command
scheduler section. An independent checker keeps the bank state and timers
across tests and through a reset. It tests each handshake against the rules
of that section with the values in force at that handshake, and also with
the values programmed at the earlier handshake where the timers of the
scheduler still run. It checks the first command of each
test against the start gap, the column commands against the program order,
pairs, tags, refresh cadence, pause length and drain, the write hold, the
closing of each test and the PREA that begins a test after an isolation or a
reset. It checks that ``o_blocked`` follows the port one cycle later and that
each newly presented RD had ``i_rd_room`` high in the cycle before.

A soak mode, not part of ``make test``, ends random programs early. You run
the bench binary with ``+only=soak +seeds=N``. Each seed draws a configuration
and a program with pairs, pauses, re-reads, refresh and backpressure, ends the
test at a random cycle by an abort, a stop or an isolation, and then runs a
new random program with new timing to its end under the same checker. It
passed 80 seeds in the small build and 40 in the large build on the release
RTL, with each kind of end drawn at least 25 times.

The full-length pause is run by ``dv/unit/sched/run_long.sh``, outside
``make test``. The longer of its two pauses runs on the pause counter alone,
because the whole scheduler simulates at only a few hundred thousand cycles a
second. The runs and their results are listed after the command rate below.

.. list-table:: Testbench tests
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Stimulus
   * - Counterexamples
     - The four directed tests of the protocol model (Protocol model section
       of Formal proofs)
   * - Re-read credit
     - Words in classing with R = 15 while the analyzer holds 127, then 128,
       of its 128 entries. Only a waiting re-read then raises
       ``i_rd_room``. No original RD may be decided on that credit
   * - Broken pairs
     - Pairs with 50 % column ready, broken pairs must be reported
   * - Latency
     - An operation to an open row, fed into an idle scheduler, must be
       presented exactly two cycles after it is accepted
   * - Random seeds 1 to 10
     - 1,500 operations with pairs and pauses, random timing, latency,
       re-read count, backpressure, stalls and result entries
   * - Refresh cadence
     - 4,000 operations with tREFI 120 and tRFC 20
   * - Pauses
     - 1, 2, 65,536, 65,537 and 131,074 cycles, with and without a refresh
       owed
   * - Refresh timer wrap
     - tREFI of 65,539 cycles, across the low-half wrap
   * - Abort, isolation, reset
     - Abort with re-reads in flight, isolation with a held row command and
       rows open (the commands must be gone in the next cycle), reset in
       mid-traffic followed by a new program
   * - Closing PREA
     - End, abort and stop with rows open, each followed by a start, checked
       against the closing rules and the timing of the next ACT
   * - Start after isolation and reset
     - An isolation with rows open and a held ACT, then a start, and the first
       start after a reset, each of which must begin with a PREA
   * - Timing change
     - Each of tRCD, tRP, tRAS, tWR and tRFC raised from 0 to its largest
       value (63, or 1,023 for tRFC) and lowered back, between two tests
       that follow at once, after a test whose last command is a REF, after
       an isolation with a held row command and the bank of the last WR
       open, and across a reset. The first command of each test is checked
       against the start gap
   * - Command rate
     - Tiled Type-1 sweep (results below)

The testbench gave these figures on the sweep of the Command rate section of
Array port and command scheduler.

.. list-table:: Column slot use, both builds (``dv/unit/sched/run.sh``)
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Column commands / cycles
     - Use
   * - Latency 8, refresh off
     - 794,624 / 794,626
     - 100.00 %
   * - Latency 63, refresh off
     - 794,624 / 794,626
     - 100.00 %
   * - Latency 63, tREFI 1,872, tRFC 168
     - 794,624 / 875,307
     - 90.78 %

Both runs were made on commit 3822217, whose RTL is the release RTL, with
the drivers built as ``run_long.sh`` builds them.

.. list-table:: Long pause runs (``run_long.sh``, outside CI)
   :header-rows: 1
   :widths: 50 25 25

   * - Run
     - Result
     - Wall time
   * - Pause of 2^24 cycles through the whole scheduler
     - Passed
     - 20 s
   * - Pause of 2^32 cycles on the pause counter
     - Passed
     - 9 min

Comparator and logger testbenches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The comparator and the logger each have a self-checking Verilator testbench
that runs in both builds (``dv/unit/cmp/run.sh`` and ``dv/unit/log/run.sh``,
run from the repository root). The comparator testbench drives a scheduler
stand-in and an array stand-in with fixed seeds and checks all outputs in
each cycle against a model written from the Response comparator and fail
logger section. The logger testbench checks each register read against a
separate model.

.. list-table:: Unit testbenches
   :header-rows: 1
   :widths: 20 60 20

   * - Testbench
     - Stimulus
     - Result
   * - Comparator
     - R = 0, 1, 3 and 15, latencies 1 to 63, late, extra and mis-tagged
       returns, stale returns on the tag bits of the head and on a re-read of
       a word in classing, after a read timeout and between tests, stale
       returns and returns of the current test in each cycle from six cycles
       before a start to two after it, alone and in all of these cycles at
       once, dropped returns, a read without a return, parity flips,
       stable and intermittent faults, unclassed pairs, a slow analyzer and a
       slow array that exhaust both credit terms, reset in mid-traffic,
       settling after a read timeout with late returns, isolation with reads
       in flight and words in classing, discarded reads after tag errors and
       timeouts (with pairs, words in classing and reads handed over after
       the stop)
     - 40 of 40 scenarios pass in each build
   * - Logger
     - Full-mask storms to one bin and to many bins, counter and histogram
       reads during storms, pops during traffic, carries across both counter
       halves and both bin halves, the register map and its errors, reset in
       mid-storm with a read in the first cycle after it, histogram bins read
       in a row, the discarded-read counter at its top and after a start,
       every event, a record, a syndrome event and discarded reads for a
       return in each cycle from six cycles before a start to two after it,
       one cycle at a time and in all of these cycles, also with a carry in
       flight
     - 16 of 16 tests pass in each build

Analyzer testbench
~~~~~~~~~~~~~~~~~~

The analyzer testbench (``dv/unit/ra``) feeds seeded fail maps into
``aq_ra``, finalizes each map and records the verdict and allocation of each
bank. A map is a channel with its seeds and its fails in the order in which
they are fed. An exhaustive solver (``dv/ra/solver.py``) decides each bank
separately, by trying each column both as a spare column and as a set of
spare rows, and gives a minimum cover. Each run first checks the solver
against a brute-force search over all sets of rows and columns on 2,000
small random banks. The maps come from ``dv/ra/gen_maps.py`` with seed 1.
Each seeded map is of one of the kinds below, drawn with the given weight.
Each kind repeats some fails of the same word, and one map in ten is fed as
a storm with a fail every cycle, the rest with random gaps.

.. list-table::
   :header-rows: 1

   * - Kind
     - Weight
     - Faulty banks
   * - ``mixed``
     - 55 %
     - Single cells, sparse banks of up to 70 faults on a few rows and
       columns, banks filled to 2 x (free rows) x (free columns) faults with
       one fault more in half of them, must-repair cascades in random order,
       word-line and bit-line shorts up to one line past the free spares, and
       random seeds
   * - ``repaired``
     - 15 %
     - Up to three banks with spares already in use. Some of the spares are
       faulty, which shows as a few cells or a whole line failing at the
       address the spare repairs. New faults avoid the other repaired lines,
       because a good spare hides them.
   * - ``allspares``
     - 10 %
     - One or two banks whose minimum cover is 8 spare rows and 4
       spare columns (checked with the solver when the map is drawn), some
       lines shorted past the limit. A fifth of them have one fault more off
       all lines.
   * - ``storefull``
     - 10 %
     - One or two banks that fill all 64 entries: at the bound, at the bound
       with one entry more, at the bound with a fifth fault on a spare row
       that starts a cascade, or 64 scattered faults that no line takes alone
   * - ``deepsearch``
     - 10 %
     - One to three banks of 24 to 56 sparse faults on a small grid, or part
       of a bound pattern, where the allocator searches most of its tree

Directed maps come first. The cascade case has four fails in each of rows 0
to 7 and six in each of columns 41 to 43, with column 40 promoted last, first
or in between. Without the re-check, its 50 sparse faults would exceed the
bound of 2 x 8 x 3 once column 40 is promoted. The other directed maps are a
word-line short that floods the analyzer while another bank runs its
cascade, two storms, the word-line fault through four repaired columns, a
bank at the full 64-entry bound beside other faulty banks, an incomplete
test, and a channel with no spare left. One map is reset halfway through its
fails, and another is restarted while the allocator searches. Both are then
run again from the start.

The ``mixed``, ``repaired``, ``storefull`` and ``deepsearch`` kinds also add
ordinary faults to up to two more banks, and the store then swaps lines while
it is full. The testbench records the fullest store and the allocator nodes of
each bank, and the comparison prints them for each kind.

A map matches when the verdicts of all its banks agree with the solver. A
bank reported repairable must also have an allocation that covers all faults
within its free spares, and a repairable verdict where the solver finds no
cover fails the run by itself. Directed maps must also get a minimum
cover. The testbench also checks the rules of the Verdicts section of
Redundancy analyzer, the window against the ports, and that analyzed plus
dropped fails equal the fails fed.

The testbench also carries the ANALYZED and DROPPED counters across their
low halves before the first map. It sets both low halves a few counts below
the wrap, feeds fails at one a cycle while it reads the counters, and checks
each value read and the final 64-bit counts.

A directed case then takes a bank past its sparse bound in two ways. Either a
third sparse cell passes a bound of 2, or a promotion lowers the bound from 4
to 2 under three remaining faults and the bank is condemned when the cascade
ends. The fail that passes the bound is followed by a new fault of its
row, a new fault elsewhere in the bank, a repeat, a fail on a
must-repair row and a fail of another bank, back to back and with one and two
idle cycles between them. Each of the five comes first in one run. ANALYZED
and DROPPED must match, with all later fails of the bank dropped.

Before the maps, three tests with ECC on are run. The first follows reset and
gets seeds and fails that a bypass test would analyze. The others follow a
directed bypass test, once complete and once incomplete, and get a word-line
fault and fails in the analyzed banks. While the fails arrive, the testbench
reads the whole window, with the allocation registers of every bank. It then
reads STATUS from the finalize to final done and reads the whole window once
more. Every read must return what reset or the bypass test left, STATUS
included, and final done must come 3 cycles after the finalize. A bypass
test run after them must clear the analysis and analyze again.

``dv/unit/ra/run.sh`` runs the first 1,000 of the 10,000 seeded maps in the
large build and 200 maps with 8 banks in the small build, because all 10,000
take longer than three minutes. ``dv/unit/ra/run_figure.sh`` (or
``make ra-figure``) runs all 10,000 in the large build and prints the figure
of each kind. The requirement is a match on at least 99.5 % of the maps and
no repairable verdict that the solver rejects.

Because the full search tree has 2,001 nodes, the budget of 4,096 is not
reached in the product. To exercise the budget, ``run_figure.sh`` then
builds the testbench with ``NODE_BUDGET`` = 256 (a parameter of ``aq_ra``)
and runs 1,000 ``deepsearch`` maps. There a bank may come out unrepairable
where the solver covers it, but only when the budget ran out, and each
repairable verdict must still have a cover that the solver accepts.

Dispatcher testbench
~~~~~~~~~~~~~~~~~~~~

The dispatcher testbench (``dv/unit/disp``) drives the channel status lines
from small behavioral channel models in both builds. It checks the start
pulses and the single ``o_done`` against random enable masks, end times and
analysis delays, the abort pulses, the lockstep enable against the rule of
the Lockstep and independent operation section of Channel dispatcher in each
cycle for 300 cycles of random room, and hang isolation against a reference
counter in each cycle. The hang cases are a channel
blocked for good beside channels blocked in bursts of 49 cycles (limit 50)
and a pausing channel with its port stalled, in independent mode, and in
lockstep mode a channel whose port accepts nothing while the others wait for
the enable, one of them holding a command, and one pauses. Only the blocked
channel is isolated, in the cycle that its limit gives, and the enable of the
group comes back within two cycles. The global counter is compared with the
testbench sum in each cycle, for 20,000 cycles of random popcounts and then a
storm in which all bits of all channels fail in each cycle. The storm runs for
4,300,000 cycles in the large build, which carries the low half over its
32-bit wrap once, and 200,000 cycles in the small build, which does not
reach the wrap. A reset in the middle of a lockstep test with isolated
channels and a running count is followed by a normal start.

With ``hang_limit`` at 0, no channel may be isolated in 8,500 blocked cycles
before an abort. The same holds in a test that follows an aborted test, a
reset after an abort, an abort pulse in the cycle of ``i_start``, or an abort
pulse that comes with the start pulse. With P the cycle of the abort pulse, a
channel whose ``i_ch_blocked`` is high from P, P + 1 or P + 2 on must be
isolated in P + 4097, P + 4097 or P + 4098, and the valids of its channel
model, which drops them in the cycle after ``o_ch_isolate``, must be low from
the next cycle. Further cases block the port 50 cycles after P, free it for
one cycle, abort a channel a second time, abort while the channel waits in
lockstep or pauses, abort a channel outside the mask, and abort with the
limit 5000, which keeps its count.

Channel engine bench
~~~~~~~~~~~~~~~~~~~~

You run the channel engine bench with ``dv/unit/chan/run.sh``. It builds
``aq_chan`` with all its units in both builds and runs a March C- program
over two banks of 8 rows and 4 column words from a program store in the
bench. The program has 320 operations and 647 steps without re-reads. The
array model of the bench keeps the written words and places a stuck-at bit in
a share of them. It returns each RD in issue order after the latency with its
whole tag, and it can drop a read and all reads after it. The bench watches
the port and the record inputs of the analyzer and the logger. At the end of
each test it reads the status, steps, failing-word and spurious counters of
the logger.

In each test the analyzer must be finalized exactly once, in a cycle in
which the channel is not running, no read is left at the array and the last
return is more than two cycles old. No record may reach the analyzer or the
logger from the cycle of the finalization on.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - Normal end, R = 3, and R = 0 with backpressure
     - ``CH_DONE``. All RDs have returned when the channel leaves
       ``CH_RUNNING``. There are R + 1 failing returns per record, and each
       stuck-at word is classed stable. The last row command is a PREA, and
       the logger shows 647 + R x records steps.
   * - Bound error with reads outstanding (bound 300 with R = 3, bound 450
       with R = 0 and backpressure)
     - ``CH_ERROR`` with ``CERR_BOUND``. Reads are at the array when the
       sequencer raises the bound error. All RDs have returned and all
       failing words have had their re-reads before the channel leaves
       ``CH_RUNNING``. The closing PREA follows, and no command comes after
       it. The step count lies above the bound and at most 4 plus the
       re-reads above it.
   * - Read timeout with late returns
     - ``CH_ERROR`` with ``CERR_READ_TIMEOUT`` after a dropped read. The
       finalization comes only after ``rd_timeout`` + 1 cycles without a RD
       or a return.
   * - Return of the previous test
     - The read dropped in the test before comes back in the middle of a
       normal test. The test ends in ``CH_DONE`` with one spurious return.
   * - Isolation with words in classing, R = 15
     - ``CH_HUNG``. All RDs of the test have returned before the
       finalization, and the word that waits for its re-reads is logged
       unclassed after the isolation.
   * - Normal end after an isolation
     - The test starts with banks left open and must end as a normal end.
   * - Isolation with ECC on, swept
     - Every word has one correctable stuck bit. The channel is isolated 1
       to L - 2 cycles after RD 1 or RD 257 at latencies L of 4, 12 and 31
       (82 points), so that the last return with a severity reaches the
       compare stage just before the comparator settles. No syndrome event
       may leave the comparator in or after the finalization cycle
       (``a_no_syn_after_finalize``), and at least one point must have a
       last return with a severity. Before ``o_settled`` waited for the
       syndrome register, the assertion fired at 44 points in the large
       build and 37 in the small one.

The ECC cases and the sweep bring the bench to 94 tests, and all pass in
each build.

Test access testbench
~~~~~~~~~~~~~~~~~~~~~

You run the test access testbench with ``dv/unit/access/run.sh``. It builds
``aq_access`` with ``aq_prog_store`` in both builds and drives APB, the TAP,
the engine events and the windows, while checker reads take store cycles at
random.

Two cases check the program window and the TAP crossing under load. In the
first, each channel requests a fetch in each cycle of a running test, in
independent and in lockstep mode, and the checker stays off the store. Each
PROG_RDATA read, eight by APB and four by the TAP in each mode, must return
its word, be answered in T + 5 (PREADY, or the rise of the acknowledge for
the TAP) and take exactly one grant cycle from the fetches. All fetched
words are compared with the program. In the second, a TAP read of PROG_RDATA3
is held at the store by the checker with TCK stopped, and an engine reset is
applied. The crossing must stay not ready, without an acknowledge and with
its held result, until the TAP has dropped the request. STATUS bit [4] must
read 0 at the first capture after TCK restarts, and the read must answer
NOT_READY without having been performed. A TAP read of HANG is then met by a
reset placed 1 to 16 cycles after the request is presented, at two TCK
phases. It must answer with its result when the acknowledge rose and T1
came before L2, and NOT_READY otherwise. At each engine reset of the
testbench a monitor requires the crossing to become ready at H6, or from the
edge after the synchronized request falls if that is later, with no
acknowledge and an unchanged held result before then. Both cases fail on the
previous RTL of their unit (see `Deliberate test bugs`_).

Coverage
--------

Coverage is measured on the small build only, from the unit benches and
the top-level suite. Each binary of the small build is compiled with
``--coverage-line --coverage-user`` and writes a data file.
``make coverage`` merges those files with ``verilator_coverage`` and prints
the figures of the RTL under ``rtl/``.

``make test`` collects the data. It puts a wrapper in front of Verilator
(``scripts/coverage_wrap.py``), which instruments the builds that define
``AQ_BUILD_SMALL`` and leaves the large build untouched. It stamps the data
in ``build/coverage/data`` with a hash of ``rtl/`` and ``dv/`` (``dv/cov/``
left out) and with the result of each test. ``make coverage`` then reports
from that data when the stamp matches the tree, and otherwise it runs the
missing or stale part. You can therefore also run ``make coverage`` alone.
``TEST_COVERAGE=0 make test`` runs the suite without the wrapper.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Effect on ``make coverage``
   * - ``COVERAGE_REUSE=auto`` (default)
     - Reuses a part whose stamp matches the tree and runs the others
   * - ``COVERAGE_REUSE=require``
     - Fails unless ``make test`` left usable data for both parts.
       ``.ci/run`` sets it to keep the CI from running the suite twice
   * - ``COVERAGE_REUSE=never``
     - Runs both parts again
   * - ``COVERAGE_PARTS="unit"``, ``"top"``
     - Runs the named parts and reuses the other, which must be current
   * - ``COVERAGE_BENCHES="cmp log"``
     - With ``COVERAGE_PARTS=unit``, reruns only the named benches and
       keeps the stamp of the run it completes

Data is not used when it is stale, when it comes from part of the suite
(``TOP_TESTS`` set, or a ``BUILDS`` variable without ``small``), or when a
test failed that is not listed in ``dv/known_failures.txt``. Top-level tests
listed in ``dv/top/known_failures.txt`` do not fail the top-level part. A run
that has no stamp, because it stopped early, counts as missing. The report
also fails in these cases:

* the line or the branch figure is below its target,
* the new-RTL line or branch figure is below its target, or cannot be
  measured,
* a cover-point bin is not reached and not listed,
* a module file of ``rtl/aq_small.f`` has no data and is not listed as
  holding no coverage point.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Figure
     - Target
     - Counted as
   * - Lines
     - 90 %
     - Source lines of the RTL inside a line or branch point that ran at
       least once, over all instances
   * - Branches
     - 90 %
     - Arms of ``if``, ``else``, ``else if``, ``case`` items and conditional
       operators that ran at least once
   * - New-RTL lines
     - 90 %
     - Lines as counted above, taken only from the lines that
       ``dv/cov/new_rtl_lines.tsv`` lists as added or changed since the
       release 1.0 RTL
   * - New-RTL branches
     - 90 %
     - Branch arms as counted above that begin on such a line
   * - Cover points
     - All bins
     - Bins of the cover modules below, summed over instances

The new RTL lines are committed in ``dv/cov/new_rtl_lines.tsv``, so the
report does not depend on the depth of the clone. The list is generated from
``git diff -U0 2fe422c -- rtl/`` and holds, for each file that the diff
names, the SHA-256 of its content and the new-side line ranges of its hunks.
Its ``rtl/`` row holds one hash over the path and content hash of every
tracked file under ``rtl/``. Every change under ``rtl/`` makes the list
stale, so you must regenerate it and commit it with the RTL change:

.. code-block:: text

   make new-rtl-lines

The command runs ``python3 scripts/coverage_report.py --write-new-lines``,
which needs commit 2fe422c in the history, as an ancestor of ``HEAD``. The
report checks the list before it uses it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Clone
     - Check of the list
   * - Holds commit 2fe422c
     - Every listed hash and the ``rtl/`` hash match the tree, and the list
       names the same files and lines as ``git diff`` gives now
   * - Shallow, without 2fe422c
     - Every listed hash and the ``rtl/`` hash match the tree. The report
       says that it checked the list by content hash only

A failed check is reported as a stale list, and both new-RTL figures then
fail. The report also fails if commit 2fe422c is present but not an ancestor
of ``HEAD``. A changed file without a measured line, such as a package or
``aq_top``, is named in the report and left out of the figures. Lines that
were only deleted leave nothing to count.

The wrapper adds the cover module of each RTL unit in the build, and the
benches need no change. It turns line coverage off for the files under
``dv/``, because counters in the test code of the top-level testbench make
its C++ files and their compile much larger. The data and the report are
written to ``build/coverage``.

The data is collected in the test step, because the instrumentation costs far
less than a second run of the small suite. The figures below were
measured with ``scripts/coverage.sh`` and ``dv/top/run.sh`` on the shared
8-core machine while other builds ran, and they carry its noise.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Run, small build only
     - Without coverage
     - With coverage
   * - Unit benches, two at a time, wall time (sum of bench times)
     - 858 s (1,389 s)
     - 936 s (1,560 s), and 790 s (1,280 s) in a later run
   * - Top-level testbench compile, two C++ jobs
     - 150 s (Verilator 32 s, C++ 114 s)
     - 224 s (Verilator 46 s, C++ 170 s)
   * - Eight ``algo_*`` top-level tests, simulation CPU time
     - 278 s
     - 308 s (10.5 % more)

The 67 small-build top-level tests took 1,951 s of simulation CPU time
with coverage. The instrumentation therefore adds roughly 190 CPU seconds to
``make test``, about 25 s of wall time on eight busy cores. The longer
compile is hidden while the small build compiles beside the large build,
which takes longer. A separate coverage run would instead repeat the whole
right-hand column, which is about 15 minutes of unit benches at two jobs, the
compile and the whole small top-level suite. No ``make test`` was timed with
and without the wrapper.

Exclusions are listed in ``dv/cov/exclusions.tsv`` with their reason, as a
file pattern and the text of the excluded lines. The simulation models of
the memory macros are excluded. Three files are listed with ``no points``,
because Verilator places no line or branch point in them. ``aq_top`` and
``aq_access`` hold only instances, concurrent assertions and one continuous
assignment, and ``aq_ram_1rw`` only the instance of the tiling it selects.
The report fails if such a file gets a point. Remove the row when you add
code to the file.

The cover points are covergroups in separate modules. Each module is bound
into one unit and observes only its ports and named signals.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Module
     - Bound into
     - Bins
   * - ``aq_cov_seq``
     - ``aq_seq``
     - Each executed opcode and extension word, each pattern operation and
       both pattern ROMs
   * - ``aq_cov_agen``
     - ``aq_agen``
     - Each selection, class function and sweep order taken
   * - ``aq_cov_check``
     - ``aq_prog_check``
     - Each checker result code, ``CHK_OK`` included
   * - ``aq_cov_sched``
     - ``aq_sched``
     - Each row command and column command kind, a pair, a pair broken by
       backpressure, and refresh owed, pause and re-read requests in the
       same cycle, pairwise
   * - ``aq_cov_log``
     - ``aq_log``
     - Each channel state and error code, the fail FIFO full and
       overflowing, each return event and each record class. A syndrome
       event dropped at a full FIFO, one dropped by ``i_start`` in the input
       register or on its way into the FIFO, and the FIFO level (empty,
       partly filled, full) when a pop meets an arriving event
   * - ``aq_cov_chan``
     - ``aq_chan``
     - Each syndrome event severity (CORRECTED, UNCORRECTABLE and the
       reserved 3), and an event of a late return, of a return with a byte
       parity error and of a return with a parity error over the check field
       and severity
   * - ``aq_cov_disp``
     - ``aq_disp``
     - Each channel started in bypass and in syndrome logging
   * - ``aq_cov_regs``
     - ``aq_regs``
     - A test whose mode differs from that of the test before it, and a
       MODE write refused while busy that would have changed ECC_MODE, in
       both directions
   * - ``aq_cov_ra``
     - ``aq_ra``
     - Each bank with spares allocated, and each count of spare rows and
       spare columns

``aq_cov_chan`` finds the kind of parity error from the return at the array
port and carries it to the report cycle three cycles later, where the event
shows only one parity flag for both kinds.

Each covergroup takes its values as arguments of ``sample()``, which an
``always`` block of the cover module calls on the clock edge. Verilator
5.052 resolves the signals that a covergroup names directly to one instance
of the module, and all instances would then count the signals of that one
instance. With the four channels of the small build, a read timeout raised
on channel 0 alone was not counted in that form.

A bin that no test reaches is listed in ``dv/cov/unreached.tsv`` with its
reason. The figures are read from the merged data file, because Verilator
returns 0 from ``get_coverage()``.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/table.tsv`` to a separate
copy of ``rtl``, ``dv`` and ``scripts`` under ``build/mutants`` and runs the
one test that the row names there. A unit bench (``unit_<bench>``) runs in
the small build only, and a top-level row (``top:<test>``) builds the small
build for that single test. Each test also runs once on the unmutated tree.
A kill is only counted when the same test passes without the mutant.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Result
     - Meaning
   * - killed
     - The test failed after a clean build. A test is stopped as soon as
       its output holds a ``FAIL`` line, a result line with failures or a
       ``%Fatal``. A mutant that slows the bench down then does not run into
       the time limit
   * - survived
     - The test passed. The run fails unless the row is waived or listed
       as a known survivor
   * - build-error, time-out, line-gone
     - The run fails. A test has 480 s (``MUTANT_TIMEOUT``)

A row is found by its old text, at the recorded line or the nearest line
within 80 lines of it, which keeps RTL edits above the line from breaking
the row. The runner prints where each row was found and says when it moved.
``python3 scripts/mutants_run.py --check`` only locates the rows, and
``make mutants ROWS="M23 M27"`` runs the rows you name, which is how you
revalidate rows after an RTL change.

At most two rows are waived, in ``dv/mutants/waivers.tsv``. M21 is the one
waiver, and its reason is given in the file. M14 sets the overflow flag of
the multiplier in reset. The checker cannot see it, because each start
clears the flag and the checker reads it only with done. The program checker
bench therefore instantiates ``aq_prog_mul`` alone and requires busy, done
and overflow low after reset, from a random initial state
(``+verilator+rand+reset+2``) and after a reset in the middle of an
overflowing multiply. The same bench compares 400 random multiplies and the
corner cases with a 128-bit reference sum.

The table is committed before any row runs, a draw only adds rows, and a
row leaves only if it does not build or its line is gone. Rows M23 to M30
broke this rule, because they were run before the commit that added them.

Rows M35 to M40 were drawn with ``python3 scripts/mutants_draw.py 6 --since
2753629``, which draws only from the RTL lines that changed after that
commit, the lines of the on-die ECC feature. The table was committed before
they ran. M36 and M40 survive and are equivalent to the design. M36 turns
the size guard of the syndrome FIFO entry from ``>`` into ``>=``, and the
entry (55 or 53 bits) is below the 64-bit macro word in both builds. M40
runs the verdict clear of a bypass start one bank past the last, and
SystemVerilog ignores the out-of-range write. With M21 they would be three
waivers, one more than allowed, so they are listed in
``dv/mutants/known_survivors.tsv`` instead. The runner reports such a row as
a known survivor, counts it neither as killed nor as waived, and does not
fail on it. No equivalence proof (eqy or mcy) has been run for them.

Deliberate test bugs
--------------------

A deliberate test bug is a small patch to a copy of the RTL or of the array
model that removes the one behavior a test checks. It shows that the test
can fail. The patches are kept in ``dv/testbugs``, one per test and named
after it. You run them with ``dv/testbugs/run.sh`` and give it test names,
or none to run all patches. For each test the script copies the repository
without ``build`` into ``build/testbugs/<test>``, applies the patch there
with no fuzz, builds the small build at ``-O0`` with two C++ jobs and runs
that test alone. A unit bench is named ``unit_<bench>``, or ``unit_<bench>_<bug>`` when
the bench has more than one patch, and runs through its script in the small
build. A patch for a top-level test of another name gives that name on a
line ``Test: <test>`` above the diff. A patch can also name a formal proof
on a line ``Proof: <proof>``, and the script then runs that proof on the
patched copy as well. The product files are not patched, and the script is
not part of ``make test`` or CI. A patch whose context lines no longer
match the tree is not applied, and its run has no verdict until the patch is
moved onto the current lines.

A bug is caught only when the test ends with its ``FAIL`` line, or the bench
with a result line that counts failed tests. An RTL assertion, a build error
or the time-out of ``dv/top/run.sh`` ends the run without such a line, and
the run then has no verdict. A proof catches the bug only when it ends
FAIL. A proof that ends in an error or UNKNOWN, or that reaches the time-out
of 900 s (``PROOF_TIMEOUT``), has no verdict. Where an RTL assertion guards
the removed behavior, the patch deletes that assertion too, and the check of
the test is then what fails. Each test in the table passed on the unpatched
tree before its bug was run, and the outcome column gives the first check
that failed.

.. list-table:: Deliberate test bugs, each applied to a copy of the repository, and their outcomes
   :header-rows: 1
   :widths: 16 40 18 26

   * - Test
     - Bug
     - File
     - Outcome
   * - ``end_then_start``
     - A test that reaches its end marker closes without the PREA, while an
       abort or a stop still closes with one. The bank term of
       ``a_end_precharged`` is dropped
     - ``rtl/sched/aq_sched_run.sv``, ``rtl/sched/aq_sched.sv``
     - Caught with ``ch0 banks open at the end of the test: saw 2, expected 0``
   * - ``abort_then_start``
     - A test ended by ABORT closes without the PREA. The bank term of
       ``a_end_precharged`` is dropped
     - ``rtl/sched/aq_sched_run.sv``, ``rtl/sched/aq_sched.sv``
     - Caught with ``ch0 banks open at the end of the test: saw 1, expected 0``
   * - ``isolate_in_flight``
     - The analyzer is finalized as soon as the channel leaves
       ``CH_RUNNING``, without waiting for ``o_settled``. The assertions
       ``a_no_record_after_finalize``, ``a_no_syn_after_finalize`` and
       ``a_no_fail_after_finalize`` are deleted
     - ``rtl/chan/aq_chan.sv``, ``rtl/ra/aq_ra.sv``
     - Not caught
   * - ``isolate_in_flight_late``
     - The patch of ``isolate_in_flight``
     - ``rtl/chan/aq_chan.sv``, ``rtl/ra/aq_ra.sv``
     - Caught with ``ch3 returns still owed when the engine is idle: saw 39,
       expected 0``
   * - ``timeout_then_start``
     - After a read-timeout or tag error the comparator reports settled at
       once, without the ``rd_timeout`` + 1 quiet cycles
     - ``rtl/cmp/aq_cmp.sv``
     - Caught with ``returns of the first test still owed at the new start: saw
       34, expected 0``
   * - ``spare_crossing``
     - The array model serves a word of a repaired row from the spare row
       even when its column is repaired too, and the crossing cell is not
       used
     - ``dv/tb/aq_array_model.sv``
     - Caught with ``ch1 bank 1 failing words: saw 1, expected 2``, then
       ``ch1 bank 1: word at row 5 column 3 does not fail``
   * - ``lockstep_refresh``
     - Refresh is requested only while the scheduler window holds an
       operation. A channel that waits for the lockstep enable with an
       empty window then misses its refresh
     - ``rtl/sched/aq_sched.sv``
     - Caught with ``ch1: 149 array port rule violations`` (refresh late)
   * - ``pause_twice``
     - A pause at the head of the window goes ahead of a refresh that is
       due. The refresh owed after a pause then waits until after the next
       pause
     - ``rtl/sched/aq_sched_maint.sv``
     - Caught with ``ch0: 1 operation stream mismatches`` (PREA before the owed
       REF)
   * - ``abort_in_pause``
     - An ABORT no longer ends a pause, which runs its full length
     - ``rtl/sched/aq_sched_maint.sv``
     - Caught with ``no idle end within 20000 cycles, STATUS 00000006``
   * - ``fuse_damaged_upper``
     - A fuse word with the valid bit set loads as a record whatever is
       blown above the record. Bits 19 and 31 then no longer mark it
       damaged.
       The assertion ``a_loaded_word_blank_above`` is deleted
     - ``rtl/repair/aq_repair_fuse.sv``
     - Caught with ``ch0 bank 1 spare 0 REP_REC_DATA: saw 262150, expected
       524288``
   * - ``fuse_load_mismatch``
     - The chain read-back is not compared during the fuse load after
       reset. Soft repair still compares it
     - ``rtl/repair/aq_repair.sv``
     - Caught with ``REP_STATUS.ERR of the fuse load: saw 0, expected 5``
   * - ``discarded_reads``
     - CH_DISCARDED leaves out the words in classing at the error
     - ``rtl/cmp/aq_cmp_credit.sv``
     - Caught with ``ch0 CH_DISCARDED: saw 16, expected 28``
   * - ``unit_chan`` (channel engine bench)
     - The patch of ``isolate_in_flight``
     - ``rtl/chan/aq_chan.sv``, ``rtl/ra/aq_ra.sv``
     - Caught with ``finalized with reads at the array``, then ``2 records
       after the finalization``, in the test "isolation with words in
       classing R=15". The read-timeout tests of the bench pass with this
       patch
   * - ``stale_return``
     - The comparator ignores the generation of a return. A return of the
       previous test is then taken for the current read with the same issue
       bits
     - ``rtl/cmp/aq_cmp_head.sv``
     - Caught with ``ch0: state 4, expected 2``, then ``ch0: error code 3,
       expected 0``
   * - ``tag_flip``
     - The comparator no longer checks the issue number of a return and
       takes any return of the current generation for that of the head
     - ``rtl/cmp/aq_cmp_head.sv``
     - Caught with ``ch0: state 2, expected 4``, then ``ch0: error code 0,
       expected 3``
   * - ``abort_at_end``
     - A channel that has ended done turns aborted when an ABORT reaches it
       afterwards
     - ``rtl/chan/aq_chan.sv``
     - Caught with ``ch0: aborted at offset -6 after ending done at offset -8``
   * - ``isolate_count``
     - The dispatcher isolates a channel one blocked cycle after the hang
       limit
     - ``rtl/disp/aq_disp.sv``
     - Caught with ``ch3 last presented cycle: saw 14585, expected 14584``
   * - ``timing_lowered``
     - The channel engine keeps a tRFC that was lowered between two tests
       at its old value until the next reset
     - ``rtl/chan/aq_chan.sv``
     - Caught with ``still busy after 200000 cycles``, then 220 array port
       rule violations
   * - ``timing_raised``
     - The scheduler no longer holds the first command of a test for the
       start gap. The assertion ``a_start_gap`` is deleted
     - ``rtl/sched/aq_sched.sv``
     - Caught with ``ch0 array port rule violations tRFC  raised to 900 at
       once: saw 304, expected 0``
   * - ``region_dummy_rows``
     - The checker no longer refuses dummy reads over rows other than 0 to
       M - 1
     - ``rtl/prog/aq_prog_check.sv``
     - Caught with ``no end within 20000 cycles``
   * - ``region_zigzag_pairs``
     - The checker no longer refuses a resistive-open zigzag over an odd
       number of rows
     - ``rtl/prog/aq_prog_check.sv``
     - Caught with ``STATUS 00000008, expected CHECK_FAIL alone``
   * - ``region_zigzag_odd_start``
     - The checker refuses a resistive-open zigzag whose first row is odd,
       because it takes the parity of ``row_lo`` instead of the row count
     - ``rtl/prog/aq_prog_check.sv``
     - Caught with ``TEST_DONE not set, STATUS 00000010``
   * - ``abort_in_check``
     - An ABORT held over the check is passed to the channels in the cycle of
       the test start, where the start clears it, instead of the cycle after
       it.
       The assertion ``a_held_abort_after_start`` is deleted
     - ``rtl/access/aq_regs.sv``
     - Caught with ``ch0: state 2, expected 3``
   * - ``region_tiled_filter_empty``
     - The checker skips the empty-sweep check for a tiled class under a T
       or C word-line filter over fewer than 5 columns
     - ``rtl/prog/aq_prog_sweep.sv``
     - Caught with ``STATUS 00000008, expected CHECK_FAIL alone``
   * - ``region_adjoining_pairs``
     - The checker no longer refuses adjoining targets over rows that cut a
       word-line pair
     - ``rtl/prog/aq_prog_check.sv``
     - Caught with ``no end within 20000 cycles``
   * - ``region_zigzag_turn``
     - The checker no longer refuses a resistive-open zigzag that runs the
       other way from the first one of the program
     - ``rtl/prog/aq_prog_check.sv``
     - Caught with ``STATUS 00000008, expected CHECK_FAIL alone``
   * - ``chan_error_on_enable``
     - CHAN_ERROR is set when an enabled channel shows error or hung and did
       not in the cycle before. A change of CHAN_ENABLE alone then sets it
     - ``rtl/access/aq_regs.sv``
     - Caught with ``ERROR 00100000 after CHAN_ENABLE f, expected 00000000``
   * - ``abort_at_check_fail``
     - An ABORT in the cycle a failing check ends is held for the next test.
       The assertion ``a_no_abort_held_when_idle`` is deleted
     - ``rtl/access/aq_regs.sv``
     - Caught with ``ch0: state 3, expected 2``
   * - ``merge_once``
     - A command that merges takes every bank up to banks_m1 of every
       enabled channel with a repairable verdict, including a bank merged
       before that has not run a test since
     - ``rtl/repair/aq_repair.sv``
     - Caught with ``ch0 retired records after the second soft repair:
       saw 3, expected 0``. The assertion ``a_merge_once`` is deleted
   * - ``region_conjugate_rows``
     - The checker no longer refuses conjugate targets whose conjugate rows
       leave the rows of the element
     - ``rtl/prog/aq_prog_check.sv``
     - Caught with ``STATUS 00000008, expected CHECK_FAIL alone``, then
       ``ERROR.CHK_ERR: saw 0, expected 16``
   * - ``probe_bound_passed``
     - A fail that leaves stage A in the cycle in which its bank passes the
       sparse bound is analyzed, because the bank is taken as dead only once
       its flag is set. The assertion ``a_drop_past_bound`` is deleted
     - ``rtl/ra/aq_ra_front.sv``
     - Caught with ``ch1 ANALYZED: saw 131, expected 130``, then ``ch1 DROPPED:
       saw 486, expected 487``
   * - ``unit_sched_reread_credit`` (scheduler bench)
     - While the RD of a pending re-read is presented, the column lane decides
       from the head. In the cycle of the re-read handshake an original RD is
       then loaded on the credit kept for re-reads. The assertion
       ``a_reread_credit_kept`` is deleted
     - ``rtl/sched/aq_sched_col.sv``, ``rtl/sched/aq_sched.sv``
     - Caught with ``original read took the credit kept for re-reads`` in the
       tests "re-read credit kept with the analyzer at 127 entries" and "at
       128 entries"
   * - ``unit_repair_cut_off_read`` (repair bench)
     - After reset the fuse load waits only for the acknowledge to be low,
       not for 1,024 cycles in a row with it low
     - ``rtl/repair/aq_repair_fuse.sv``
     - Caught with ``blank load: LOADING for 8710 cycles (seen 7686)``, then
       ``the cut-off read was answered late`` and ``load after a cut-off read:
       active chain settings``, then ``load with a toggling acknowledge: load
       result REP_FUSE_TIMEOUT (seen REP_OK)``
   * - ``unit_cmp_unclassed`` (comparator bench)
     - After an isolation the words left in classing leave it without a
       record, and none is logged unclassed
     - ``rtl/cmp/aq_cmp.sv``
     - Caught with ``settled with reads outstanding or words in classing`` in
       the scenarios "isolation with reads in flight and words in classing
       R=15" and "syndromes and isolation R=15"
   * - ``unit_cmp_quiet_count`` (comparator bench)
     - The patch of ``timeout_then_start``
     - ``rtl/cmp/aq_cmp.sv``
     - Caught with ``settled 1, 2 cycles after the last handshake or return``
       in the scenario "dropped return R=3", and the same check in the other
       nine scenarios with a read timeout or tag error
   * - ``unit_access_fetch_first`` (test access bench)
     - The program store grants the channel fetches ahead of the register
       window, as at commit cb45a7d. A PROG_RDATA read then waits until no
       channel fetches. The assertion ``a_window_before_fetch`` is deleted
     - ``rtl/prog/aq_prog_store.sv``
     - Caught with ``APB read 0x0034 answered under the fetch load`` in
       independent mode and ``TAP read 0x0034 answered under the fetch
       load`` in lockstep mode
   * - ``unit_access_result_rewrite`` (test access bench and proof
       ``access_tap_cdc_result``)
     - After an engine reset the crossing answers a request still high at H6
       with an acknowledge and NOT_READY, and rewrites the held result to
       NOT_READY with read data 0, as at commit cb45a7d. The assertions
       ``a_result_with_ack`` and ``a_not_ready_after_settle`` are deleted
     - ``rtl/access/aq_tap_cdc.sv``
     - Caught by the bench with ``crossing ready 1 (H7)`` after a reset in
       the test "rst_n alone with TCK running", then ``crossing not ready and
       no acknowledge with the request high`` and, for resets after T1,
       ``own result: expected 0x00000a05, seen 0x00000000``. Caught by the
       proof, where ``a_result_quiet`` fails
   * - ``unit_access_apb_repeat`` (test access bench)
     - The APB slave takes up each access phase it sees in its idle state,
       as before commit a3be745. A transfer taken before an engine reset is
       then performed again on the reset state after it
     - ``rtl/access/aq_apb.sv``
     - Caught with ``cut-off access ends with PSLVERR``, then PROG_ADDR reads 1
       and pc 0 holds the repeated PROG_WDATA3 word
   * - ``window_read_in_test``
     - The patch of ``unit_access_fetch_first``, kept as ``fetch_first``
     - ``rtl/prog/aq_prog_store.sv``
     - Caught with ``PROG_RDATA0 at pc 0 during the test: PSLVERR or no
       PREADY``, then ``no PREADY within 2000 cycles``
   * - ``unit_log_hist_index_reset`` (fail logger bench)
     - The histogram window index (``hist_index_r``) is not reset and keeps
       its value through a reset
     - ``rtl/log/aq_log.sv``
     - Caught with ``read 0x78: 0x00000006, expected 0x00000000``
       (CH_HIST_ADDR) in test 8, "reset in mid-storm and a read in the first
       cycle after it". Caught in the same way from a zero initial state.
       The power-up value is never seen, because the bench writes
       CH_HIST_ADDR before its first histogram read
   * - ``unit_repair_quiet_reset`` (repair bench)
     - The count of the quiet time before the fuse load (``quiet_r``) is not
       reset to all ones and keeps its value through a reset
     - ``rtl/repair/aq_repair_fuse.sv``
     - Caught with ``blank load: LOADING for 8710 cycles (seen 7686)``, then
       ``the cut-off read was answered late``, ``load after a cut-off read:
       active chain settings`` and two checks of the load with a toggling
       acknowledge. Caught from a zero initial state as well, first with
       ``blank load: LOADING for 8710 cycles (seen 8709)``. A count that
       powers up at 0 ends the first quiet time one cycle early, and every
       later load starts from the count left by the one before and skips
       its quiet time
   * - ``unit_seq_outstanding_reset`` (sequencer bench)
     - The count of fetches in flight (``outstanding_r``) is not reset. A
       nonzero power-up value is taken for returns still owed, and that many
       returns after every start are dropped as stale
     - ``rtl/seq/aq_seq_fetch.sv``
     - Caught with a wrong operation 0 at cycle 530 of the first test,
       "march_cm (fixed)", and by both smoke tests with ``aq_agen``. Each of
       the three bench runs (stimulus seeds 1 to 3) fails eight tests and then stops at the
       assertion ``a_no_underflow`` of ``aq_seq_loops`` in the test "loops",
       without a result line. Not caught from a zero initial state, where
       all 251 tests pass. The count then starts at 0, and no fetch is in
       flight at the reset of the test "reset"

The configuration-change tests (``cfg_*``) have no patch. Each was made to
fail once with a wrong expected value in a copy that was not kept.

``isolate_in_flight`` is a weak test for the finalization rule. All reads of
the hung channel fail, and the analyzer FIFO still holds records when the
early finalization comes. In a run of the patched tree with a probe in the
analyzer, the 17 records from the cycle of the finalization on arrived one a
cycle while the analyzer drained its FIFO. The drain ended about 60 cycles
after the last of them, and all records were still analyzed.
``isolate_in_flight_late`` catches the bug, because its failing reads return
after a period without fails in which the analyzer has emptied its FIFO. On
the patched tree STATUS showed the engine idle 13 cycles after the isolation
with 39 returns still owed, and none of the 24 failing reads in flight at the
isolation was analyzed. ANALYZED read 40 instead of 53, DROPPED 0 instead of
11, and bank 1 read not analyzed instead of unrepairable.

Where the patches ran
~~~~~~~~~~~~~~~~~~~~~

The patches were run on several states of the repository. The table below
gives the runs in order. Where the first failing message of a later run
differs from that of an earlier one, the table of bugs gives the new
message.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - State of the repository
     - Patches run
   * - Before the split of the repair unit and the merge of the region rules
     - First run of the rows from ``end_then_start`` to ``discarded_reads``
   * - After the split of the repair unit
     - The two fuse patches, moved to the split files, with the same outcome
       as before, and the first three region rows
   * - After the merge of the tag generation, while the top-level testbench
       did not yet carry the 11-bit port tags
     - The channel engine bench (``unit_chan``)
   * - The state that added the array port tests
     - The tests of the array port (``stale_return`` to
       ``timing_lowered``), ``discarded_reads`` with its patch moved to
       ``rtl/cmp/aq_cmp_credit.sv``, and ``lockstep_refresh`` and
       ``timeout_then_start`` again, with the same outcome
   * - Commit 8a511af, after the scheduler was split and given its start
       gap and the checker was given its word-line pair and zigzag direction
       rules
     - The rows of the scheduler, the array port and the region rules, which
       are ``end_then_start``, ``abort_then_start``, ``lockstep_refresh``,
       ``pause_twice``, ``abort_in_pause``, ``stale_return``, ``tag_flip``,
       ``abort_at_end``, ``isolate_count``, ``timing_lowered``,
       ``timing_raised`` and the six ``region_`` rows. All of these bugs
       were caught
   * - A later state
     - ``isolate_in_flight_late``
   * - The state that added the test
     - ``abort_in_check``
   * - Commit c41bd6f, whose RTL differs from the release RTL only in the
       program checker and the analyzer front end
     - ``chan_error_on_enable``, ``abort_at_check_fail`` and ``merge_once``,
       whose tests pass unpatched there
   * - Commit 3687fad, whose RTL is the release RTL of 0ebda45
     - ``unit_sched_reread_credit``, ``unit_repair_cut_off_read``,
       ``unit_cmp_unclassed`` and ``unit_cmp_quiet_count``. All four bugs
       were caught
   * - Commit b347c46, which adds the two access bench cases on top of
       the RTL of 315098d
     - ``unit_access_fetch_first`` and ``unit_access_result_rewrite``, the
       second with its proof too. Both bugs were caught by the bench and the
       second also by the proof
   * - Commit afbb7a3, whose APB slave cuts off a transfer taken before an
       engine reset
     - ``unit_access_apb_repeat``, caught by the bench
   * - Commit c469489
     - ``window_read_in_test`` with the patch ``fetch_first``, caught by the
       test
   * - Commit b197449, with the ``abort_in_check`` and
       ``fuse_load_mismatch`` patches moved onto its lines
     - ``abort_in_check`` and ``fuse_load_mismatch``, both caught with the
       message of the table. Both tests passed unpatched there
   * - Commit 4f5a395, after the comparator and logger were made to keep
       the spurious event of a return around a start and the dispatcher to
       isolate after an abort with the hang limit at 0
     - Every patch. All were caught except ``isolate_in_flight``, which
       was not caught, and ``merge_once``, which had no verdict because its
       patch kept the assertion ``a_merge_once``
   * - Commit a49ed3f, with the ``merge_once`` patch deleting the
       assertion ``a_merge_once`` as well
     - ``merge_once``, caught with the message of the table

For commit 8a511af the scheduler patches were moved to the split files, and
the ``lockstep_refresh`` patch was written anew there. It gates the active
input of ``aq_sched_maint`` with the head of the window. The three older
region patches were moved onto the new region expression of
``aq_prog_check``.

When the conjugate-row rule was added, the five region patches of
``aq_prog_check`` were moved onto the region expression with its conjugate
term. Each still removes or changes one term only. All six region
patches were run on commit 07e540e with ``bash dv/testbugs/run.sh`` and each
was caught by its test, whose first message is the one in the table. The
``probe_bound_passed`` patch ran on commit b97ef11 in the same way and was
caught.

All 38 patches were run on commit 4f5a395 with ``bash dv/testbugs/run.sh`` and
no test names, and the outcome column of the table of bugs gives each of them
from that run. The whole run took 5,960 s. A top-level patch took 155 s to
381 s, most of it in the small build of its copy, and a unit patch 16 s to
51 s. Every patch applied without fuzz. Sixteen of them applied at a line
offset, and the context of each of their hunks matches exactly one place in
its file. On the same commit the 31 top-level tests of the patches passed
unpatched in the small build, and so did the five unit benches and the proof
``access_tap_cdc_result``.

.. list-table:: Run of every deliberate test bug on commit 4f5a395
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Patches
   * - Caught
     - 36 patches, every one except the two below. The proof
       ``access_tap_cdc_result`` also failed under
       ``unit_access_result_rewrite``, in 1 s with a counterexample of 37
       steps
   * - Not caught
     - ``isolate_in_flight``, whose test passes with the bug because the
       analyzer still drains its FIFO at the early finalization
   * - No verdict
     - ``merge_once``, whose patch keeps the assertion ``a_merge_once``.
       The assertion stops the simulation before the checks of the test

The unit benches ran in their small build. Their counts with and without
the patches are the following.

.. list-table:: Unit bench counts on commit 4f5a395
   :header-rows: 1
   :widths: 22 18 36 24

   * - Bench
     - Unpatched
     - Patch
     - Patched
   * - Channel engine
     - 12 passed
     - ``unit_chan``
     - 11 passed, 1 failed
   * - Comparator
     - 40 passed
     - ``unit_cmp_unclassed``
     - 38 passed, 2 failed
   * - Comparator
     - 40 passed
     - ``unit_cmp_quiet_count``
     - 30 passed, 10 failed
   * - Repair
     - 102,954 passed
     - ``unit_repair_cut_off_read``
     - 90,709 passed, 5 failed
   * - Scheduler
     - 121 passed
     - ``unit_sched_reread_credit``
     - 119 passed, 2 failed
   * - Test access
     - 1,818 passed
     - ``unit_access_apb_repeat``
     - 1,805 passed, 13 failed
   * - Test access
     - 1,818 passed
     - ``unit_access_fetch_first``
     - 1,588 passed, 7 failed, the last being the bench watchdog
   * - Test access
     - 1,818 passed
     - ``unit_access_result_rewrite``
     - 1,744 passed, 74 failed

The three patches that drop a reset (``unit_log_hist_index_reset``,
``unit_repair_quiet_reset`` and ``unit_seq_outstanding_reset``) were run by
name on commit 33d7424, where the fail logger, repair and sequencer benches
pass unpatched in the small build (16, 102,954 and 251 passed). All three
were caught, in 16 s to 51 s. Each patched binary was then run once more by
hand with ``+verilator+rand+reset+0``, which starts every variable at 0, and
the outcome column of the table of bugs gives both results.

Not yet covered
---------------

The resistive-open model senses a cell at the ACT of its word line and not
at a refresh.

The rule that a distance from a command of an earlier test keeps the value in
force at that command is checked by the array model, but no top-level test can
make it decide a command. A test ends only after tRP has passed since its
closing PREA and tRFC since its last REF, and the first command of the next
test comes about 180 cycles or more after the last handshake of a test that
ended normally or by ABORT, above the largest tRCD, tRP, tRAS and tWR of 63. An
isolated channel has no closing PREA, but the START latency alone (107 cycles
for a program of four words) keeps its next command further away. The scheduler
bench checks the rule where the timers of the scheduler still run.
