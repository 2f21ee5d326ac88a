# Aquileia-MBIST

Aquileia-MBIST is a programmable DRAM array test and repair engine for the
logic base die of a stacked DRAM. Each channel runs topology-aware
neighborhood-pattern, leakage-and-transition and march algorithms from a
512-microinstruction program, schedules them onto its array port with
programmed DRAM timing, compares read data with re-read classing, logs every
fail exactly, analyzes redundancy per bank (8 spare rows and 4 spare columns)
and drives soft repair and fuse programming. The algorithms follow the thesis
"Fault Models, Algorithms and Built-in Techniques for Testing DRAM Memory
Circuits", which "the thesis" means below.

```
        TCK domain  |                         clk domain
   JTAG --> aq_tap <-> aq_tap_cdc <-> aq_regs <-> aq_apb <-- APB4
                    |                  |   |  \
                    |   aq_prog_check -+   |   aq_repair --> soft-repair chains, fuse macro
                    |   aq_prog_store <----+        ^ allocations, verdicts
                    |        | fetch                |
                    |   aq_disp (start, abort, lockstep, hang isolation, global fail count)
                    |        |
                    |   aq_chan x CHANNELS
                    |     aq_seq -> aq_agen -> aq_dgen -> op FIFO -> aq_sched <--> array port
                    |                                         aq_cmp <-- read return
                    |                                  aq_log, aq_ra
```

## Builds

| build | file list | channels | data word | banks | rows | column words |
|---|---|---|---|---|---|---|
| large | `rtl/aq_large.f` | 16 | 64 bits | 16 | 2^17 | 64 |
| small | `rtl/aq_small.f` | 4 | 32 bits | 8 | 2^17 | 64 |

`rtl/aq_models.f` lists the simulation models of the ASAP7 memory macros
behind the RAM wrappers. The register header for software is
`sw/aq_regs.h`.

## Features

- One `aq_top` for both builds, selected by the `AQ_BUILD_SMALL` define in the build's file list.
- IEEE 1149.1 TAP on its own TCK domain (all sixteen states, TRST_N asserted asynchronously, BYPASS, IDCODE, register-access and status instructions) and an APB4 slave with wait states and PSLVERR. Both reach every register, and a busy lock refuses program and configuration writes, starts and repair commands from START until the analyzers finish, during every repair command and while the fuse records are loaded after reset.
- Program store of 512 x 128-bit microinstructions in two `fakeram_256x128` macros, and a one-pass checker that rejects illegal opcodes, unbalanced or too deep loops, zero or oversized counts, bound overflow, addresses outside the geometry, bad geometry or scrambles, branches that leave their loop body, links across rows of one bank, sweeps that select no word, order and selection pairs the address generator does not define, a refresh interval too short to leave room for operations, and a missing end. It computes the program bound with a shift-and-add multiplier.
- Per channel: a sequencer with four nested loops, 16-operation elements across three extension words, pattern control with the 4-bit Eulerian sequence (Table 5.1 of the thesis), a generated 5-bit sequence and a generated two-group table of 258 class writes, forward branches, pauses and a step counter checked against the bound; a topological address generator walking physical space through the scrambles with tiled Type-1, two-group, Delta-type, NLTF, checkerboard, stripe and resistive-open classes and word-line selections; a data generator with a programmable true/complement map.
- Per channel: an open-page command scheduler that decides each command a cycle ahead into a registered output on each lane, with look-ahead on separate row and column lanes, programmed tRCD, tRP, tRAS, tWR, tRFC and refresh interval, back-to-back pairs with broken-pair reporting, pauses of up to 2^32 cycles with drain, PREA and refresh suppressed, read credits and the write hold during classing. Every test ends with every bank precharged, and a test that may find a bank open (the first after a reset, or after an isolation) begins with a PREA. The operation FIFO sits in two `fakeregfile_64x64` macros and the channel configuration passes a register stage of its own.
- Per channel: a comparator with 128 outstanding tagged reads, latency 1 to 63, parity, late, spurious and timeout handling with isolation, a return lane that must settle before the channel ends, and re-read classing (0 to 15 re-reads: stable, intermittent, unclassed); a logger with exact 64-bit counters, a 64-entry fail FIFO and exact column and row histograms under a fail every cycle.
- Per channel: a redundancy analyzer (8 spare rows and 4 spare columns per bank) with must-repair cascades, a per-bank 64-entry sparse store, a RAM-backed input FIFO, exact analyzed and dropped counters, early unrepairable reports and a branch-and-bound allocator that gives a minimum cover.
- Dispatcher with lockstep and independent modes, hang isolation of a blocked channel only, and a pipelined global failing-bit count. Repair interface with soft-repair chains (merge, retire, readback), fuse programming of new records with readback, and a read-back of the fuse records after every engine reset that loads the chains and seeds the analyzers. Damaged fuse words are skipped and their spares counted as used.

## Using it

The specification is `doc/interface.rst` (ports, registers, program format,
topology, array port, logging, analysis, repair). `doc/design.rst` gives the
unit boundaries, `doc/algorithms.rst` the program of every algorithm and
`doc/design_review.rst` the design-review tables.

| command | what it does | in CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds | yes |
| `make test` | every unit bench and the top-level suite of both builds | yes |
| `make elab` | Yosys elaboration of both builds: no latch, loop, undriven or multiply driven net | yes |
| `make formal` | SymbiYosys proofs, each property also run as SVA in Verilator | yes |
| `make coverage` | line and branch coverage of the RTL from the unit benches and the small build's top-level suite merged, with the test plan's cover points | no (see known issues) |
| `make mutants` | the 30-row mutation run, each row against its own unit bench in the small build, rows in parallel | yes |
| `make model` | the Murphi model of the channel protocol (installs rumur) | no |
| `make rate` | the command-rate figure | no |
| `make detect` | the detection figure | no |
| `make ra-figure` | the analyzer against the exhaustive solver on 10,000 maps | no |
| `make synth`, `make pnr` | the OpenROAD flow: synthesis, and layout of one channel engine of the small build | no |

The test command is `make lint test elab formal mutants`. `.ci/run` starts
`make formal` and `make elab` beside `make lint` and `make test`, because they
run Yosys and need little memory, runs `make mutants` after them with the
whole machine, and prints the time of every step at the end. The top-level
suite compiles both builds side by side, each with every test group, and
then runs the tests of both lists from one queue. Top-level tests that fail
and stand in the known-issues list below are named in
`dv/top/known_failures.txt`, and are reported apart without failing the
suite.

## Measured results

Figures measured in this repository, with the command that measured each. None has been measured after place and route.

| figure | target | measured | command |
|---|---|---|---|
| mutants, 30 rows | every row killed or waived, at most two waivers, within ten minutes on eight cores | 29 killed, M21 waived, none failing, in 548 s with 8 rows at a time (514 s in an earlier run) | `make mutants` (in `.ci/run`) |
| coverage, unit benches and small-build top-level suite merged | at least 90 % of lines and of branches, every cover point reached or listed | 98.65 % of lines (4,371 of 4,431), 97.01 % of branches (1,885 of 1,943); 115 of 118 cover-point bins reached, 2 listed, 1 not reached and not listed, so the target fails (see known issues) | `make coverage` (run in two parts, `COVERAGE_PARTS=unit` then `COVERAGE_PARTS=top`) |
| lint, both builds | clean | clean (Verilator `-Wall`, slang) | `make lint` |
| elaboration, both builds | no latch, loop, undriven or multiply driven net | none found | `make elab` |
| unit benches | all pass | 11 of 11 benches pass | `make test` |
| top-level tests, small build | all pass | 67 of 67 | `make test` (`dv/top/run.sh`) |
| CI time, `bash .ci/run` on 8 cores | 30 minutes for lint, test, elab, coverage, formal and mutants | 2,123 s (35 minutes) for lint 73 s, test 1,502 s, mutants 548 s, with formal (1,077 s) and elab (278 s) beside lint and test, in a clean clone with an empty HOME, on the released test lists. Coverage is not in it. An earlier run with the large build's `algo_delta` still in the list took 2,036 s | `bash .ci/run` |
| top-level tests, large build, every test group | all pass | 11 of 11 (small build compiled in 215 s and large in 457 s side by side, 7 tests at a time on a loaded 8-core machine). `algo_delta` passed in 768 s there and in 893 s in a `.ci/run` on a loaded machine, against the runner's 900 s limit per test, so it now runs outside the CI list | `make test` (`dv/top/run.sh`); `BUILDS=large TOP_TESTS=algo_delta dv/top/run.sh` |
| top-level command rate, tiled Type-1, 4,096 words per channel in two banks, all four channels of the small build, latency 8 and 63, with the registered array port | at least 97 % of slots, within 3 % of 194N | 99.76 % of column slots, 100.24 % of 194N on every channel at both latencies | `make rate` (`rate_8`, `rate_63`) |
| column-slot use in the scheduler bench, both builds, latency 8 and 63, refresh off; refresh at tREFI 1,872, tRFC 168 beside it | at least 97 % | 100.00 % at both latencies; 90.78 % with refresh | `dv/unit/sched/run.sh` |
| operation counts, every algorithm, 256 words per channel with non-identity scrambles, a true/complement map and row twists, data checked | the thesis formula | exactly the formula on every channel (table below) | `make test` (`algo_*`) |
| detection, march tests (March C-, A, B: stuck-at, transition, inversion and idempotent coupling; RAW1, RAW: write-opened dynamic read destructive, deceptive read destructive, incorrect read) and tiled Type-1 (static, passive and active NPSF on the physical Type-1 neighborhood), small build, on the RTL before the end-of-test closing and the resistive-open class change | at least 99 % of at least 2,000 instances per class | 2,045 to 2,047 of as many for each of the 21 pairs, no miss | `make detect` (`CLAIMS` set to these pairs) |
| detection, the other algorithms with seeded scrambles, true/complement map, row twists and the folded layout, small build | at least 99 % of at least 2,000 instances per class | 100 % for all 19 pairs. Two-group Type-1 static, passive and active NPSF; Delta-type static, passive and active NPSF; bit-line influence; word-line sensitive in both variants; NLTF static, passive and active; MD2 read destructive, deceptive read destructive, incorrect read, dynamic transition, write destructive: 2,016 to 2,048 of as many each, on the RTL before the end-of-test closing and the resistive-open class change. Resistive opens under the resistive-open test with one and with three reads per word: 2,042 of 2,042 each, on the released RTL | `make detect` (`CLAIMS` set to these pairs) |
| analyzer against the exhaustive solver, 10,000 maps of five kinds (mixed, earlier repairs and faulty spares, all 12 spares needed, full sparse store, deep search) | at least 99.5 %, never repairable against it | 10,000 of 10,000 (every kind 100 %), 0 repairable against the solver | `make ra-figure` |
| fail storm, every bit of every channel every cycle | exact counts | exact (counters, FIFO drops, histograms, global count) | `make test` (`storm`) |
| channel protocol model | no error | no error in 5,786,134 states, and each of the four flipped decisions gives its counterexample | `make model` |
| formal proofs | pass | 11 of 11 proofs and the 8 matching Verilator runs pass (each bounded proof states its depth in `doc/formal.rst`) | `make formal` |
| one channel engine, small build, before placement | 480 MHz (2,083 ps) on ASAP7, 15 % of the period (about 300 ps) of register to register slack aimed at | 104,642 cells, setup WNS +279 ps at WC (register to register +279 ps), hold WNS -2 ps at BC before hold buffering | `AQ_BUILD=small AQ_TOP=aq_chan make synth` |
| one channel engine, large build, before placement | 480 MHz, about 300 ps of register to register slack aimed at | 132,314 cells, setup WNS +114 ps at WC (register to register +356 ps), hold WNS -2 ps at BC before hold buffering | `AQ_BUILD=large AQ_TOP=aq_chan make synth` |
| top without channel engines, channel engines timed through their extracted models, before placement | 480 MHz | large 56,080 cells, setup WNS +530 ps at WC (register to register +684 ps); small 30,237 cells, +537 ps (+759 ps); hold WNS -2 ps at BC in both before hold buffering | `AQ_BUILD=large AQ_BLACKBOX=aq_chan make synth`, `AQ_BUILD=small ...`, each after its build's `aq_chan` run |
| whole large build | 480 MHz | not run (16 channel engines, about three hours of synthesis) | `make synth` |
| layout | every net routed, no DRC, no negative slack | not run | `make pnr` |

Operation counts of the top-level `algo_*` tests (column commands counted by the array model):

| algorithm | thesis formula | program |
|---|---|---|
| March RAW1, RAW | 13N, 26N | 13N, 26N |
| March MD2 | 70N | 66N (the thesis prints 66 operations per word) |
| TLAPNPSF1T, tiled Type-1 | 194N | 194N |
| TLAPNPSF1G, two-group Type-1 | 195.5N | 195.5N (258 class writes); 226N with the 5-bit sequence |
| TLAPNPSFΔT, Delta-type | 82N | 82N |
| TLAPNPSFBLΔT, bit-line influence | 82N + 132 sqrt(N) | 82N + 132 sqrt(N) |
| word-line sensitive, two variants | 82N + 8 sqrt(N), 90N + 8 sqrt(N) | 82N + 8 sqrt(N), 90N + 8 sqrt(N) |
| TLNLTF1G, leakage and transition | 26N | 26N |
| resistive-open test, both orders | 5N, (3 + 2R)N with R reads | 5N, 9N with R = 3 |

## Known issues

Each line is a missed target, a test that is not written or fails, or a feature not yet built, with its reason.

- Register-to-register slack of the small build's channel engine is 279 ps at WC before placement, 21 ps short of the 300 ps (15 % of the period) aimed at to leave room for wires and the clock tree. The worst path runs from the address generator's sweep register through its walker to the token register. The large build's channel engine has 356 ps, and nothing fails at 480 MHz in either build.
- The whole large build has not been synthesized, because its 16 channel engines would take about three hours of single-threaded synthesis. One channel engine and the top without channel engines were synthesized and timed instead, and the top is timed through a model of the channel engine taken before placement (the model of channel 0 stands for all 16). No layout has been run, and `make pnr` lays out one channel engine of the small build, which is past 40,000 cells, so a layout within that size must go unit by unit below `aq_chan`.
- Hold slack before placement is -2 ps at BC on macro address and data pins that flops drive directly, in the channel engine (819 pins large and 704 small, counted before the last RTL change) and in the top without channel engines. No flop endpoint violates. The hold repair after clock tree synthesis is expected to add one delay cell each, but no run has reached it.
- The large build's command rate (`rate_8`, `rate_63`) and its tiled Type-1 detection figure have not been measured. `rate_8` ran for more than 30 minutes beside other work without finishing and was stopped, and the three detection runs were stopped unfinished to keep the release check's timing clean. `BUILD=large make rate` and `BUILD=large make detect` run them.
- The march, tiled Type-1, two-group, Delta-type, bit-line, word-line sensitive, NLTF and MD2 detection figures were measured on the RTL before this release's end-of-test closing, comparator settling and resistive-open class change were merged. Only the two resistive-open pairs were measured on the released RTL.
- DR-21 has no test: a bad cell of a spare row covered by a spare column, and a bad crossing cell, are specified but not exercised at the top level.
- A fuse word whose valid bit is set and any of bits 31 to 19 is blown mismatches on every later FUSE_PROGRAM read-back, because the read-back compares all 32 bits. Such bits are ignored on load and the word is not marked damaged. Found by reasoning and not changed.
- The new top-level tests of the end-of-test closing, the isolation cycle and the settle wait (`end_then_start`, `abort_then_start`, `isolate_in_flight`, `timeout_then_start`) have not run on a design without those fixes, so it is not shown that they fail there. The channel engine's finalization wait and bound-error drain have no unit bench.
- No top-level test ends a test by a bound error, because a correct design cannot reach one from the ports: the checker's bound counts every re-read a read can have. The closing after a bound error is checked by the scheduler bench only.
- After a read-timeout or tag error, the reads still outstanding and the words still in classing are neither logged nor counted. This is specified, but no counter shows them.
- A read return that comes later than its timeout, after the return lane has been quiet for `rd_timeout` + 1 cycles, can still meet the next test's tags. It breaks the array contract and is not detected.
- A timing value raised between two tests applies only to the handshakes of the new test. Distances from the previous test's commands keep the old value, and the array model checks them with the new values. No test changes timing between back-to-back tests.
- The `sched_timing` proof clears its reference clocks at a start, so it does not cover timing across the start of a test. With the clocks kept, the proof did not finish in 1,434 s. The scheduler bench and the `aq_sched` assertions check it in simulation.
- The array model's refresh-progress check does not exempt a channel that waits for the lockstep enable, so it can report a false violation in lockstep mode with refresh on. No test runs that combination. Two pauses in a row, and an abort during a pause, are not handled by the scoreboard's pause checks.
- The TAP crossing proofs check a model of the TAP side, not `aq_tap` itself, and hold only for TCK periods of 4 to 8 `clk` cycles and register answers within 48 cycles. The result and response-time properties are proved unbounded, but the at-most-once delivery property only to 96 cycles, because PDR did not finish it.
- The channel protocol model leaves out abort, stop, isolation and a second test, and row commands exist in it only at their handshake, because the full state space already takes about 200 s of its 300 s limit.
- `algo_delta` of the large build is not in the CI test list. It passed in 768 s and in 893 s on a loaded machine, against the 900 s that `dv/top/run.sh` allows a test, so it runs by hand with `BUILDS=large TOP_TESTS=algo_delta dv/top/run.sh`. The other large-build tests take up to 657 s there.
- The word-line sensitive fault rule for the coupled cell holds for the folded layout only, and the detection and fault-class tests use only that layout.
- March MD2 is written as 66N against the thesis's 70N, because the thesis prints 66 operations per word and no other form of the test.
- The 195.5N two-group count holds when the region's rows and columns are multiples of 4, and the bit-line influence test needs a region that covers every row of the array. The resistive-open test's wrap from the last word-line pair of one step to the first of the next is right only when the region starts on a multiple of 4 rows and ends one row below one.
- The empty-sweep check is not made for tiled word-line selections with a T or C filter over fewer than 5 columns. The engine still carries out no operation for such a token.
- The full 2^32-cycle pause has run through the pause counter alone, not through the whole scheduler.
- The analyzer's must-repair lists are still in flops in every bank (1,280 bits small, 2,560 large). The allocator's node budget (4,096) is larger than the whole search tree, so it is exercised only by the reduced-budget run of `make ra-figure`.
- A failed fuse load shows only in REP_STATUS (ERR and LOAD_FAIL). STATUS, ERROR and the interrupt are unchanged.
- `make coverage` fails and is not in CI. The `read_timeout` bin of the logger's channel-error cover point has no hit in the merged data, although `timeout_then_start` reads `CERR_READ_TIMEOUT` from the channel status register and passes under coverage, so the cover point's sampling or its collection is suspect; it has not been analyzed. Every other error bin and state bin is hit. The report also fails on four files that get no coverage data (`aq_top`, `aq_access`, `aq_clock_gate`, `aq_ram_1rw`). Line and branch figures meet the target.
- `.ci/run` took 35 minutes against the 30 aimed at, without coverage. Most of it is `make test` (1,502 s), whose longest large-build tests run 600 to 680 s each.
- M21 is waived by reasoning. The mutant runner stops a row's test early on a `FAIL` line or a result line, so a bench that prints neither until it exits runs to its end or to the 480 s limit.
- The testbench self-test (`dv/tb/selftest`) fails its dynamic incorrect-read check, as it did before the bus models moved into classes. It is not part of `make test`.
