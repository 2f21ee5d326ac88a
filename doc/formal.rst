Formal proofs
=============

The formal proofs cover the properties that random simulation misses most
easily, which are order, nothing lost or duplicated, isolation only at the
limit, and command timing. Each proof is a harness module in ``formal/``
that instantiates one unit, adds reference logic on the ports of the unit
and states the property there. The RTL is read unchanged.

Each property is written twice in its harness. Under ``FORMAL`` it is a
clocked ``assert property`` of one expression, built from helper signals in
the harness, because Yosys takes only that form through ``read_slang``.
Otherwise it is a concurrent assertion with implications, and Verilator runs
it with a short random stimulus from the harness testbench. The assertions
in the unit are left out of the proofs (``SYNTHESIS`` is defined for Yosys)
and run in the simulations.

All harnesses use the small build (``AQ_BUILD_SMALL``). The FIFO is
parameterized and is proved with 4-bit words at 4 entries and again at 3
entries, because at 4 entries the pointer wrap is the plain binary overflow
and its compare is not used. The other units take their sizes from
``aq_pkg`` and are proved at the 4 channels, 32-bit words and 8 banks of the
small build.

Running the proofs
------------------

You run the proofs and their simulations with ``make formal`` or
``bash formal/run.sh`` from the repository root. The script runs each
``.sby`` file in ``formal/`` in a folder ``build/formal/<name>``, and builds
and runs each harness testbench in ``build/formal/sim_<name>``. It runs two
steps at a time (``FORMAL_JOBS``) with the longest proofs first, prints one
line per step and ends with ``N passed, N failed``. A proof passes only when
all tasks of its file end in PASS. A failed, undecided (UNKNOWN), errored or
timed-out proof fails, and so does a missing tool. Each proof has 900 s and
each simulation 120 s.

To run only some steps, you give their names, for example
``bash formal/run.sh cmp log_count`` or ``make formal STEPS="cmp log_count"``.
A name selects the proof and the simulation of that name. ``cmp`` therefore
runs ``formal/cmp.sby`` and the ``cmp`` harness testbench, ``sched_pause``
runs only its proof, and ``tap_cdc`` runs only the TAP crossing simulation.
A name that matches no step is counted as a failed step. Without names, the
script runs every step.

A failed proof leaves its counterexample in
``build/formal/<name>/<name>_<task>/engine_0/`` as a VCD trace.

Properties
----------

A complete proof holds for all reachable states. It is found by k-induction
or, for ``access_tap_cdc_result`` and ``access_tap_cdc_time``, by
property-directed reachability (``abc pdr``), which constructs the inductive
invariant itself. A bounded proof holds for all input sequences of the
stated number of cycles from reset.

.. list-table::
   :header-rows: 1
   :widths: 16 14 44 14 12

   * - Proof
     - Unit
     - Property
     - Kind
     - Engine
   * - ``fifo``
     - ``aq_fifo``
     - Words leave in the order they entered, none lost or repeated. The level
       equals words in minus words out and does not exceed DEPTH.
       ``o_valid`` and ``o_ready`` follow the level.
     - complete, BMC to 20
     - smtbmc yices
   * - ``disp_hang``
     - ``aq_disp``
     - ``o_ch_isolate`` of a channel rises when, and only when, its blocked
       cycles, counted by the table of the Hang isolation section of Channel
       dispatcher, reach ``hang_limit``. A pausing channel, or one with room
       that waits for the lockstep enable, does not count. With
       ``hang_limit`` at 0 the channel is isolated only after an abort pulse,
       which clears its count, and then at 4096 blocked cycles.
     - complete, BMC to 24
     - smtbmc yices
   * - ``disp_gfail``
     - ``aq_disp``
     - In each cycle ``o_gfail`` equals the sum of the ``i_ch_pop`` values
       presented since reset or ``i_start``, up to 5 cycles before.
     - complete, BMC to 12
     - smtbmc yices
   * - ``cmp``
     - ``aq_cmp``
     - Releases do not outnumber original reads, in total or for any one
       word. Fail records of a word do not outnumber the compared original
       reads of that word, and records do not outnumber read returns. A
       syndrome event is raised only in the cycle after the compare stage
       holds an original read with ``compare`` set, and never with
       ``cfg.ecc_on`` = 0. The events of a word do not outnumber the compared
       original reads of that word. Each return that is not accepted and
       raises no error gives one spurious event three cycles after its port
       cycle, also across a start, and no other spurious event is given.
     - bounded, 12
     - smtbmc bitwuzla
   * - ``sched_timing``
     - ``aq_sched``
     - No RD or WR handshake to a bank within tRCD of its ACT, and no ACT
       within tRP of a PRE to that bank or a PREA. No PRE within tRAS of
       the ACT of the bank or tWR of its last WR, and no PREA within those
       distances of any bank. A programmed 0 counts as 1. The distances run
       on across starts and resets and are checked with the values in force
       at the later handshake. The first command of a test waits for the
       start gap.
     - bounded, 16
     - smtbmc yices
   * - ``sched_pause``
     - ``aq_sched_pause``
     - ``o_pausing`` lasts N + 1 cycles for each N, also across a carry
       between the counter halves. The proof is described below the table.
     - complete, BMC to 24
     - smtbmc
   * - ``ra_input``
     - ``aq_ra``
     - Each fail presented since reset or ``i_start`` is counted once by
       the ANALYZED or DROPPED counter, or is still held in the input FIFO
       or stage A. In each cycle, presented = analyzed + dropped +
       ``o_level`` + stage A. No fail is both analyzed and dropped, and the
       level does not exceed 128.
     - complete, BMC to 20
     - smtbmc yices
   * - ``ra_ecc_window``
     - ``aq_ra``
     - From the cycle after the start of a syndrome-logging test until the
       next bypass start, each window offset reads as it did in the start
       cycle, with the same ``err``, while ALLOC_BANK holds the bank it held
       then, and a read answers with that data. ``o_verdict`` and
       ``o_level`` do not change, ``o_alloc`` does not change for the same
       ``i_alloc_bank``, and no fail enters the input FIFO or the front end.
       ``o_final_done`` is low until the third cycle after the first
       ``i_finalize`` of the test and high from then on.
     - bounded, 24
     - smtbmc bitwuzla
   * - ``access_tap_cdc``
     - ``aq_tap_cdc``
     - Across any reset of the TAP, the engine or both, each register
       access reaches the register engine at most once, only after its
       request and with the address, write flag and data of that access.
     - bounded, 96
     - smtbmc bitwuzla
   * - ``access_tap_cdc_result``
     - ``aq_tap_cdc``
     - Across any reset, an access that the TAP sees complete with DONE or
       ERROR was delivered once and returns the status and read data of that
       delivery. An access that meets no reset from its Update-DR on completes
       with DONE or ERROR. The held status and read data do not change in a
       cycle in which either TCK synchronizer stage of the acknowledge is
       high, and the TAP therefore does not sample a result while it changes.
     - complete
     - abc pdr
   * - ``access_tap_cdc_time``
     - ``aq_tap_cdc``
     - An access that meets no reset from its Update-DR on completes within
       128 cycles of its request.
     - complete
     - abc pdr
   * - ``log_count``
     - ``aq_log``
     - A read of any of the twelve counters answers with the number of
       events of its kind presented since reset or ``i_start``, up to two
       cycles before the read. The spurious counter also counts the spurious
       event in the input register at ``i_start`` and the one presented in
       the start cycle. The failing-bit counter adds the popcount of
       each fail, and the dropped counter counts each fail that met a full
       FIFO. CORRECTED counts the syndrome events of severity 1,
       UNCORRECTABLE those of severity 2 or 3, and SYN_DROPPED each event
       that met a full syndrome FIFO. A high half read returns the high half
       of the value whose low half was last read.
     - complete, BMC to 12
     - smtbmc yices

The FIFO proof follows one word chosen by a free input at its push and
counts the words ahead of it. When that count reaches zero, the word popped
must be the chosen one. Because any word can be chosen, this covers all
words.

The ``ra_input`` proof runs on the whole analyzer with its RAMs as flop
arrays, and the stalls, swaps and cascades of the front end and the
allocator all take part. It compares the counts modulo 256, which is exact
because the path holds at most 129 fails. It reads the low halves of the two
counters and the valid bit of stage A. For the induction it ties the level
of the input FIFO to its RAM count, read-ahead and head entries, and it
asserts that the test mode latched at the start is bypass.

The ``ra_ecc_window`` proof uses the same analyzer build with the mode as a
free input. In the cycle of the ECC start, the harness samples the decoded
window data (``read_data`` and ``read_ok`` of ``aq_ra``) at the offset then
on the bus. Because the address is free, the sample stands for every
offset, the undefined ones included. The harness follows ALLOC_BANK from the
bus writes rather than from the register, so a start that changed the
register would be found as well. Fails come only inside a test up to its
finalize, and a syndrome-logging test starts only after reset or once the
previous test shows final done. Bypass starts, finalizes, seeds, register
accesses and ALLOC_BANK writes are otherwise free.

The two analyzer harnesses share their analyzer instance, the start from
reset and the FIFO room assumption (``formal/aq_ra_formal_instance.svh`` and
``formal/aq_ra_formal_assume.svh``). Their testbenches share the clock, the
reset and the bypass test stimulus (``formal/aq_ra_formal_stimulus.svh``). If
you change one of these files, you must run both proofs and both simulations
again.

A cover run to 30 cycles shows what the depth of 24 reaches. A window read
in a syndrome-logging test after reset comes at step 4. After an incomplete
bypass test, the held window contains nonzero ANALYZED, DROPPED and EARLY
values and a must-repair row in ALLOC_COUNT by step 12. A complete bypass
test without fails steps through all eight banks and is held from step 22.
The proof leaves out the done timing after a complete bypass test (step 25)
and a bypass test whose allocator searches sparse faults, which gives a
nonzero NODES and was not reached in 30 cycles. It also expects each HI
half to keep its value. Within the bound the counts stay far below 2^32, so
this holds there. In a long test, however, a LO read during the
syndrome-logging test captures a new HI half when the last LO read came
before the count passed 2^32, as the specification allows. These cases are
left to the analyzer testbench.

The ``disp_gfail`` proof starts from any accumulator value with an empty
adder tree. Its bounded part therefore also crosses the carry between the two
32-bit halves, which random simulation cannot reach in a short run.

The pause counter is proved with SymbiYosys (``formal/sched_pause.sby``).
You can also run the proof alone from ``formal/`` with ``sby -f --prefix
../build/formal_sched/sched_pause sched_pause.sby``. A small harness compares
the pause against a flat 32-bit counter, with k-induction at depth 4. Besides
the pause length, it proves that the split value of each counter equals the
flat count. The split value is the high half minus a pending borrow,
followed by the low half.

Four harnesses read internal state to make the induction hold. They
assert that the state of the unit matches the reference in the harness. The
state checked is:

* the FIFO slot and pointers,
* the hang counters and member mask of the dispatcher,
* each stage of the failing-bit adder tree,
* the counter halves, carries, snapshots, input registers and the levels of
  the fail FIFO and the syndrome FIFO of the logger.

These helper assertions are proved along with the property. The ``cmp``
harness also reads the valid bit and entry of the compare stage, because its
syndrome property is stated against that stage, and the accept and tag-error
decisions of the return check, because its spurious property is stated
against them.

The ``log_count`` harness counts the events at its inputs in 64-bit
registers and mirrors the levels of the fail FIFO and the syndrome FIFO from
the bus, and it predicts the drops of both from the ports. The induction
starts from any state that meets the helper assertions. It therefore also
covers the carry between the 32-bit halves, which no simulation reaches.
The proof uses k-induction at depth 3, and its bounded task runs to 12
cycles. The severity of a syndrome event is a free input, NONE included,
although the comparator never sends it. An event of severity NONE enters
the FIFO and is counted only when it meets a full FIFO.

Assumptions
-----------

All proofs except ``disp_gfail`` start from reset. Where a unit reads the
configuration, the harness holds it stable, as the register file does while
the engine runs. The other input constraints are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Proof
     - Constraints on the inputs
   * - ``fifo``
     - None
   * - ``disp_hang``
     - None. ``i_ch_pop`` is tied to 0.
   * - ``disp_gfail``
     - None. The channel status inputs are tied off.
   * - ``cmp``
     - A re-read is issued only in a cycle in which ``o_reread_valid`` is
       high, with the address of the request, ``compare`` = 1 and
       ``reread_ok`` = 0, and ``i_reread_ready`` is that handshake. Data is
       narrowed to 2 bits, the check field to 1 bit, the bank to 1 bit, the
       row to 0 and the column to 1 bit. ``i_ana_level`` is 0 and
       ``rd_timeout`` is at least 16. Severity and check parity are free.
   * - ``log_count``
     - No histogram data read, because it holds the bus for several cycles.
       The configuration, state, error and steps inputs are tied to 0. A
       syndrome event carries only its severity, and its other fields are 0.
   * - ``sched_timing``
     - tRCD, tRP, tRAS, tWR and tRFC are at most 4 and tREFI at most 24. The
       timing values and the re-read count change only in a cycle of
       ``i_start`` with nothing presented. A re-read request is held until
       taken. Rows are narrowed to 1 bit and operation data to 2 bits, which
       limits a pause to 4 cycles.
   * - ``ra_input``
     - A fail is presented only while ``o_level`` is below 128, as the
       reservation in the comparator guarantees, and not in the cycle of
       ``i_start``. Seeds, fails, finalize, the allocation bank and window
       requests are otherwise free. The configuration is 0, so every test is
       a bypass test.
   * - ``access_tap_cdc``, ``access_tap_cdc_result``, ``access_tap_cdc_time``
     - Both resets are asserted in the first cycle and can then be asserted
       in any cycle for any length. TCK is an enable of ``clk`` with a
       period of 4 to 8 ``clk`` cycles, which includes the 60 MHz TCK of the
       480 MHz operating point. The register engine answers an access within
       48 cycles and only while it is valid, which covers a window read
       during the fuse load. Access tags are 8 bits.

The three TAP crossing proofs use one harness, ``aq_tap_cdc_formal``, which
selects its properties with ``TAP_CDC_FRESH``, ``TAP_CDC_RESULT`` or
``TAP_CDC_TIME``. The harness does not contain ``aq_tap``, because a JTAG
scan is far deeper than any bound the solver reaches. Instead it models the
TCK half of the handshake in ``aq_tap`` and gives each access a new tag in
its write data. The model contains the reset synchronizer and its release on
TCK, the synchronizers and the separate flop that resets them, and the launch,
request and drain states.
If you change the TCK side of ``aq_tap``, change this model with it. The
synchronizers are modeled without metastability, and TCK edges fall on
``clk`` edges. Tags wrap, and a fresh delivery is therefore one whose tag
equals the last launched tag and differs from the last delivered one. The
check would miss only a stale access a multiple of 256 tags old, and the
single payload register of the crossing is rewritten by each access it
takes.

The response bound is well above the latency of a single access. That
latency is the request synchronizer, up to 49 engine cycles and up to three
TCK periods to take the acknowledge. After a TAP reset the engine can still
be busy with a dropped access while the TCK side launches the next one, and
that access then waits for both engine answers. The random simulation
reached 86 cycles. PDR proves the result properties in seconds and the
response time in a few minutes. It did not prove the delivery property of
``access_tap_cdc`` within 15 minutes on a loaded machine, and that property
is bounded instead. Counting synchronizer stages and TCK edges at the
shortest TCK period, the first access can be launched about 24 cycles after
reset. Depth 96 thus just fits one access answered after the full 48 cycles.
No cover run confirms that count. Shorter accesses meet resets of either
side and are followed by others within the bound, but an access that waits
behind a dropped one is not reached.

An earlier, bounded form of this proof found two faults that the simulations
had not found. A result register was cleared by the engine reset while the
TCK side was still taking its acknowledge, and a new access was launched
while an acknowledge from before the reset was still in the TCK
synchronizer.

The result-hold property was added after a reading of the crossing showed
that it rewrote its result with NOT_READY when it became ready again after
an engine reset with the request still high. An acknowledge from before the
reset could still be in the TCK synchronizer then. The property fails on
that design in 35 cycles and is proved on the current one.

The narrowing in ``cmp`` and ``sched_timing`` keeps the solver within a few
minutes. The properties compare counts and bank timers, which do not depend
on the data width or the number of rows. In ``cmp`` at depth 12, a read can
be issued, fail, be re-read once, and be recorded and released. Deeper
re-read rounds are left to simulation. In ``sched_timing`` the depth of 16
reaches a test that precharges, a start with a raised tRP and an ACT of the
new test.

Simulation runs
---------------

Each harness testbench drives the harness with ``$urandom`` on a fixed seed
and checks that the property was exercised. A run that does not reach the
check fails.

.. list-table::
   :header-rows: 1
   :widths: 18 56 26

   * - Harness
     - Stimulus
     - Exercised at least
   * - ``fifo``
     - 20,000 cycles of random push, pop, flush and reset
     - 100 chosen words popped
   * - ``disp_hang``
     - 60 tests with random enable mask, mode and limit, and channels that
       are dead, bursty, pausing or healthy. Every third test runs for 9,000
       cycles with ``hang_limit`` at 0 and aborts some channels, and the
       others run for 400 cycles
     - 10 isolations, and 10 with ``hang_limit`` at 0 after an abort
   * - ``disp_gfail``
     - 20,000 cycles of random popcounts up to 32 per channel, with rare
       starts and resets
     - 10,000 cycles with a count
   * - ``cmp``
     - 20 tests of 600 cycles, reads under ``o_rd_room``, requested
       re-reads, returns after 1 to 8 cycles with bit flips, 0 to 3 re-reads,
       ECC on in about half of the tests with random severities and
       syndromes, a wrong check parity on 2 % of the returns, stale returns
       on 5 % of the other cycles, and at each start stale returns drawn
       for each cycle from five cycles before it to one after it
     - 1,000 releases, 100 records, 100 syndrome events, 100 stale returns
       and 3 in each cycle around a start
   * - ``sched_timing``
     - 20 tests of 1,500 cycles, random operations with pairs and pauses,
       new random timing up to 6 at each start once the lanes are empty,
       refresh, 75 % to 80 % array ready
     - 1,000 ACT and 1,500 column handshakes
   * - ``ra_input``
     - 40 tests of 1,500 cycles with fails drawn from a few rows and
       columns, bursts that fill the FIFO, banks without spares, random
       window accesses, a reset in mid-traffic every seventh test, and a
       finalize that drains the path
     - 5,000 analyzed and 1,000 dropped fails, 100 cycles with the FIFO full
   * - ``ra_ecc_window``
     - 60 bypass tests of 400 cycles with fails from a few rows and columns,
       each followed by one to three syndrome-logging tests of 10 to 120
       cycles with fails on half of the cycles, a syndrome-logging test
       after each reset with a reset after every eighth bypass test, window
       accesses on 30 % of the idle cycles, a quarter of them to ALLOC_BANK
       and one in ten a write, and the offset at the start stepped through
       the defined offsets
     - 2,000 compared cycles, 200 answers, 20 cycles each with nonzero held
       counts and a nonzero held ALLOC_COUNT, 20 ALLOC_BANK writes in
       syndrome-logging tests
   * - ``tap_cdc``
     - 200,000 cycles, TCK period 4 to 8, an update at 60 % of TCK edges,
       engine resets of 1 to 8 cycles about every 500 cycles and TAP resets
       of 1 to 12 cycles about every 800, engine answers after 0 to 7
       cycles and one in four after 8 to 47, 10 % errors, 32-bit tags
     - 1,000 accesses answered, 20 NOT_READY, 50 answers after 40 cycles or
       more, 50 resets of each side
   * - ``log_count``
     - 40,000 cycles of fails on three cycles in four, random events,
       syndrome events in phases of 1,000 cycles that are dense or sparse at
       random, counter reads, pops of both FIFOs and other offsets, with rare
       starts and resets
     - 4,000 reads of a nonzero counter, 800 of them of a syndrome counter,
       one cycle with each FIFO full, and 3 starts with a spurious event in
       the input register or presented in the start cycle

Results
-------

The figures are from one run of ``formal/run.sh`` on an 8-core machine. The
whole script, with the Verilator builds, takes about four minutes.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Proof
     - Result
     - Time
     - Simulation
   * - ``fifo``
     - proved
     - 2 s
     - passed, 1,454 words checked
   * - ``disp_hang``
     - proved
     - 3 s
     - passed, 75 isolations, 25 of them with ``hang_limit`` at 0 after an
       abort
   * - ``disp_gfail``
     - proved
     - 10 s
     - passed
   * - ``cmp``
     - bounded to 12
     - 7 s
     - passed, 3,920 releases, 1,016 records, 708 syndrome events, 438 stale
       returns, at least 6 in each cycle around a start
   * - ``sched_timing``
     - bounded to 16
     - 139 s
     - passed, 1,665 ACT, 1,893 column handshakes
   * - ``sched_pause``
     - proved
     - 1 s
     - not simulated here
   * - ``ra_input``
     - proved
     - 88 s
     - passed, 5,891 analyzed, 20,649 dropped, 21,832 cycles with the FIFO full
   * - ``ra_ecc_window``
     - bounded to 24
     - 150 s
     - passed, 4,465 compared cycles, 750 answers
   * - ``log_count``
     - proved
     - 10 s
     - passed, 5,773 counter reads checked, 1,070 of them of a syndrome
       counter, 10 starts with a spurious event kept
   * - ``access_tap_cdc``
     - bounded to 96
     - 47 s
     - passed, 3,746 answered, 46 NOT_READY, 186 answers after 40 cycles or
       more, 378 engine and 239 TAP resets
   * - ``access_tap_cdc_result``
     - proved
     - 5 s
     - (same simulation)
   * - ``access_tap_cdc_time``
     - proved
     - 253 s
     - (same simulation)

The TAP crossing rows come from a later ``make formal`` run than the other
rows, on a machine shared with other builds. The ``disp_hang``, ``cmp`` and
``log_count`` rows come from a still later run of
``FORMAL_JOBS=1 make formal STEPS="cmp log_count disp_hang"`` on commit
``943f61f``, whose RTL and harnesses are those of ``4f5a395``. It ran one
step at a time on a machine shared with a layout job and took 56 s with the
Verilator builds. The other proofs were not run again on that commit. The
``ra_ecc_window`` row comes from a run of that proof beside ``ra_input``,
with their simulations, on a shared machine. The same proof took 51 s at
depth 20 and 251 s at depth 26 there, and 161 s at depth 20 with yices. The ``sched_timing`` row comes from a run of that proof and
its simulation alone, on a shared machine, after the reference clocks were
kept across starts. The PDR time varies from run to run, and
``access_tap_cdc_time`` took 68 s in an earlier run. ``access_tap_cdc`` also
passed BMC to 128 cycles in 255 s, run alone outside ``make formal``. A
planted fault that returns DONE for an engine error was caught by
``access_tap_cdc_result``, and a response bound of 60 cycles fails
``access_tap_cdc_time`` with a counterexample of 133 cycles.

Each harness was also run against a unit with one line changed, to show that
the proof can fail. The proof or the simulation caught each of these
changes:

* a FIFO pointer that skips the wrap (at 3 entries),
* a high half without the carry,
* a hang limit compared one cycle late,
* a tRCD timer loaded one short,
* a tRAS timer read one cycle early,
* a release at each re-read,
* a STATUS bit 1 that reads 1 from the start of a syndrome-logging test
  until its final done,
* a syndrome-logging test that ends one cycle early,
* fails pushed into the input FIFO during a syndrome-logging test,
* a STATUS bit 0 that follows ``o_final_done``,
* counters cleared by the start of a syndrome-logging test,
* verdicts set to analyzing by the start of a syndrome-logging test,
* a front end cleared by the start of a syndrome-logging test,
* read answers of 0 during a syndrome-logging test.

A start gap that does not hold the first command fails ``sched_timing`` at
step 7, with a PREA at tRP 2, a start with tRP 4 and an ACT three cycles
after the PREA. A dropped pulse withheld from fails that are also placed on a
must-repair line was caught by the ``ra_input`` induction, although BMC to 20
cycles does not reach it. The STATUS bit 1 change fails ``ra_ecc_window`` at
step 3 in a syndrome-logging test after reset. With an added assumption that
a bypass test comes first, it fails at step 6, where an incomplete bypass
test ends, a syndrome-logging test starts, and STATUS reads 0xB instead of
0x9 in the next cycle. The ``ra_ecc_window`` simulation catches the same
change. The last three changes were run against ``ra_ecc_window`` with only
the assertion on ``o_verdict``, ``o_alloc`` or the read answer kept, so that
each of those assertions is shown to fail on its own. A late-return counter
fed from the spurious flag was caught by both the ``log_count`` proof and its
simulation.

The ``cmp`` and ``log_count`` harnesses were also run against the comparator
and the logger in which the start drops the spurious events still in flight.
The ``cmp`` proof fails the spurious property at step 5 and the
``log_count`` proof fails the helper assertion on the input register at
step 3. Both simulations fail, ``cmp`` on the spurious property and
``log_count`` on a counter read.

Limits
------

The large build is not proved. ``cmp``, ``sched_timing``, ``ra_ecc_window``
and ``access_tap_cdc`` are bounded, and their depths are given above. The TAP
crossing proofs cover the TCK handshake of a model, not of ``aq_tap`` itself,
and the response time is bounded only from the request, not from Update-DR.
They hold for TCK periods of 4 to 8 ``clk`` cycles and register answers
within 48 cycles. A slower answer or a TCK period above 8 ``clk`` cycles is
covered neither by the proofs nor by the simulation. The remaining rules of
the scheduler (PREA to REF, tRFC, bank state and the lane rules) are checked
by assertions in the scheduler during simulation, not here. The pause counter
harness has no random simulation in this script, because the same carry
properties run inside ``aq_sched_split_cnt`` in each scheduler simulation.

Protocol model
--------------

The command and return protocol of one channel is checked with a Murphi model
(``model/chan_protocol.m``). You run it with ``make model`` or
``model/run.sh``, which installs the ``rumur`` package when it is missing,
compiles the generated checker with ``-O2 -mcx16`` and fails on any error or
after five minutes. The model has two banks of two rows, a two-entry window,
three result entries (two reads and a pair partner), tags modulo 4, five
operations including the end marker, and one word classed by one re-read. Its
timing values are tRCD 2, tRP 1, tRAS 2, tWR 2, tRFC 2, tREFI 7, a read latency
of 2 and a pause of 2 cycles. The operation stream may stall in any cycle,
which also covers the lockstep stall, and the array may refuse any command in
any cycle. The column lane is a register. A column decision pops the window,
takes the tag and counts the write hold, and the command is accepted in a
later cycle. The model starts with any bank open, which requires the start
PREA as the first command, and it ends the test through the closing PREA. On
commit ``eb9f4f5`` the full check explored 5,786,134 states in 189 s on two
threads, and the whole ``make model`` run, with the four flipped decisions
below, took 265 s. Because the model does not use the RTL and has not
changed since, it was not run again on the release RTL.

The model checks the following:

* each handshake against the timing and bank state rules of the Array port
  and command scheduler section of the interface specification, including
  the lane rules, and no command during a pause or inside a pair,
* returns arrive in issue order with the expected tag, and no return
  arrives with no read outstanding,
* each issued read has been compared once, and not twice, by the time the
  end is reached,
* the test ends with all banks precharged, tRP after the closing PREA and
  tRFC after the last REF, nothing presented and no read outstanding, and no
  command follows the closing PREA or comes before the start PREA,
* no PRE goes to a bank whose column command is still presented,
* the result entries are not exceeded,
* a re-read sees the same data in the word as its failing read,
* the scheduler does not delay the partner of a pair by itself,
* no row stays open through a pause,
* the end can be reached from all states, which rules out deadlock and
  livelock.

The model leaves out the cycle-level presentation of row commands (a row
command exists only at its handshake), the hash collisions of the hold table
(it keeps exact counts per word), abort, stop and isolation, a second test
(tags restarting at a start are covered only by the empty return lane at the
end), read timeouts and late, spurious or parity-failing returns, more than
one word in classing at a time, the compare pipeline (a result is known in
its return cycle) and the ``i_drained`` delay. The split counters are
covered by the ``sched_pause`` proof instead.

These decisions were made while writing the model:

* ``i_rd_room`` reserves room for two reads, which keeps an entry free for
  the partner RD of a pair.
* The write hold of the partner of a pair is checked before the first
  command issues. Afterwards the partner is not held, even by the first read
  of its pair.
* A read that opens a pair with a write to the same word is not re-read. The
  sequencer clears its ``reread_ok`` and the comparator logs it unclassed.
* Each original read is counted in the hold table and released once,
  whether or not classing is enabled.
* A re-read is served ahead of the window on both lanes but waits for an open
  pair and for a refresh in progress.
* When a refresh and a pause are due together, the refresh goes first, and a
  refresh owed at the end of a pause goes first after it.
* A pause needs, besides the drain, that no re-read is pending.

``model/run.sh`` also flips each protective decision in turn and requires the
model to fail. Each counterexample is a directed test in the scheduler
testbench (Scheduler testbench section of Verification).

.. list-table:: Counterexamples found by the model
   :header-rows: 1
   :widths: 28 44 28

   * - Decision flipped
     - Counterexample
     - Directed test
   * - No write hold
     - A read fails, and a write to the same word is issued before the
       re-read, which then sees the new data.
     - write hold with re-reads first
   * - Pair write held by its read
     - The partner write waits for the release of the read of the pair, and
       the scheduler splits the pair.
     - pair write not held by its read
   * - Pair read allowed a re-read
     - The read of the pair fails, its write follows at once, and the
       re-read sees the written data.
     - pair read not re-read
   * - ``i_rd_room`` for one read
     - RDs back to back with three entries. The RD taken in the cycle of the
       next decision is not yet counted, and the next RD finds no entry.
     - pair of reads with little room
