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
- Per channel: an open-page command scheduler that decides each command a cycle ahead into a registered output on each lane, with look-ahead on separate row and column lanes, programmed tRCD, tRP, tRAS, tWR, tRFC and refresh interval, back-to-back pairs with broken-pair reporting, pauses of up to 2^32 cycles with drain, PREA and refresh suppressed, read credits and the write hold during classing. The operation FIFO sits in two `fakeregfile_64x64` macros and the channel configuration passes a register stage of its own.
- Per channel: a comparator with 128 outstanding tagged reads, latency 1 to 63, parity, late, spurious and timeout handling with isolation, and re-read classing (0 to 15 re-reads: stable, intermittent, unclassed); a logger with exact 64-bit counters, a 64-entry fail FIFO and exact column and row histograms under a fail every cycle.
- Per channel: a redundancy analyzer (8 spare rows and 4 spare columns per bank) with must-repair cascades, a per-bank 64-entry sparse store, a RAM-backed input FIFO, exact analyzed and dropped counters, early unrepairable reports and a branch-and-bound allocator that gives a minimum cover.
- Dispatcher with lockstep and independent modes, hang isolation of a blocked channel only, and a pipelined global failing-bit count. Repair interface with soft-repair chains (merge, retire, readback), fuse programming of new records with readback, and a read-back of the fuse records after every engine reset that loads the chains and seeds the analyzers.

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
| `make coverage` | line and branch coverage of unit and top-level tests merged, with the test plan's cover points | no (see known issues) |
| `make mutants` | the 30-row mutation run, each row against its own test | no (see known issues) |
| `make model` | the Murphi model of the channel protocol (installs rumur) | no |
| `make rate` | the command-rate figure | no |
| `make detect` | the detection figure | no |
| `make ra-figure` | the analyzer against the exhaustive solver on 10,000 maps | no |
| `make synth`, `make pnr` | the OpenROAD flow: synthesis, and layout of one channel engine of the small build | no |

The test command is `make lint test elab formal`, which `.ci/run` calls
target by target and times. The top-level suite compiles each build once and
runs its tests in parallel. The large build's testbench is compiled with the
core test group only (`AQ_TB_CORE_ONLY`, set by `dv/top/run.sh` unless
`TOP_LARGE_ALL=1`), because the compiler runs out of memory on a 24 GiB
machine with every group in. Top-level tests that fail and stand in the
known-issues list below are named in `dv/top/known_failures.txt`, and are
reported apart without failing the suite.

## Measured results

Figures measured in this repository, with the command that measured each. None has been measured after place and route.

| figure | target | measured | command |
|---|---|---|---|
| lint, both builds | clean | clean (Verilator `-Wall`, slang) | `make lint` |
| elaboration, both builds | no latch, loop, undriven or multiply driven net | none found | `make elab` |
| unit benches | all pass | 11 of 11 benches pass | `make test` |
| top-level tests, small build | all pass | 56 of 61 on the merged RTL. `fuse_load_timeout` expected the chains untouched after a failed load, against the specification, and was corrected after that run; the other four failures are listed below | `make test` |
| top-level tests, large build (core group) | all pass | 7 of 7 (compiled in 602 s) | `make test` |
| top-level command rate, tiled Type-1, 4,096 words per channel in two banks, all four channels of the small build, latency 8 and 63, with the registered array port | at least 97 % of slots, within 3 % of 194N | 99.76 % of column slots, 100.24 % of 194N on every channel at both latencies | `make rate` (`rate_8`, `rate_63`) |
| column-slot use in the scheduler bench, both builds, latency 8 and 63, refresh off; refresh at tREFI 1,872, tRFC 168 beside it | at least 97 % | 100.00 % at both latencies; 90.78 % with refresh | `dv/unit/sched/run.sh` |
| operation counts, every algorithm, 256 words per channel with non-identity scrambles, a true/complement map and row twists, data checked | the thesis formula | exactly the formula on every channel (table below) | `make test` (`algo_*`) |
| detection, march tests (March C-, A, B: stuck-at, transition, inversion and idempotent coupling; RAW1, RAW: write-opened dynamic read destructive, deceptive read destructive, incorrect read) and tiled Type-1 (static, passive and active NPSF on the physical Type-1 neighborhood), small build, measured before the scheduler, analyzer and address-generator changes of this release were merged | at least 99 % of at least 2,000 instances per class | 2,045 to 2,047 of as many for each of the 21 pairs, no miss | `make detect` (`CLAIMS` set to these pairs) |
| detection, the other algorithms with seeded scrambles, true/complement map, row twists and the folded layout, small build | at least 99 % of at least 2,000 instances per class | 100 % for 15 of 19 pairs (two-group Type-1 static, passive and active NPSF; Delta-type static and passive NPSF; bit-line influence; NLTF static, passive and active; MD2 read destructive, deceptive read destructive, incorrect read, dynamic transition, write destructive). Missed: Delta-type active NPSF 1,775 of 2,046 (86.75 %), word-line sensitive 1,823 of 2,044 (89.19 %) in both variants, resistive opens 1,878 of 2,042 (91.97 %) | `make detect` (`CLAIMS` set to these pairs) |
| analyzer against the exhaustive solver, 10,000 maps of five kinds (mixed, earlier repairs and faulty spares, all 12 spares needed, full sparse store, deep search) | at least 99.5 %, never repairable against it | 10,000 of 10,000 (every kind 100 %), 0 repairable against the solver | `make ra-figure` |
| fail storm, every bit of every channel every cycle | exact counts | exact (counters, FIFO drops, histograms, global count) | `make test` (`storm`) |
| channel protocol model | no error | no error in 5,786,134 states, and each of the four flipped decisions gives its counterexample | `make model` |
| formal proofs | pass | 11 of 11 proofs and the 8 matching Verilator runs pass (each bounded proof states its depth in `doc/formal.rst`) | `make formal` |
| one channel engine, small build, before placement | 480 MHz (2,083 ps) on ASAP7 | 134,033 cells, setup WNS +270 ps at WC, hold WNS -2 ps at BC before hold buffering | `AQ_BUILD=small AQ_TOP=aq_chan make synth` |
| one channel engine, large build, before placement | 480 MHz | 132,147 cells, setup WNS +232 ps at WC, hold WNS -2 ps at BC before hold buffering | `AQ_BUILD=large AQ_TOP=aq_chan make synth` |
| whole large build | 480 MHz | not run | `make synth` |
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

- Rows are left open across tests (design review DR-15). End, abort, isolation and a bound error issue no PREA, so a test started right after another can begin with an ACT to an open bank.
- The design-review cases DR-18 (analyzer finalized with reads still in flight), DR-19 (late returns of one test reaching the next), DR-21 (which spare serves the crossing of a spare row and a spare column), DR-22 (a damaged fuse word is reused) and the document conflicts DR-24 to DR-27 have no fix yet.
- `fault_delta_active`, `fault_nwsf` and `fault_resistive_open` fail: 3, 3 and 2 of 24 injected instances are missed, the same misses as in the detection figure.
- `wordline_flood` fails its own check that the analyzer input FIFO backs up: the level peaks at 6 of 128, so backpressure is not exercised there. Its other checks (exact counts past the FIFO overflow, must-repair at once, a later column fault still repaired, verdict against the solver) pass.
- Detection misses its 99 % target for three claims: Delta-type active NPSF (86.75 %), word-line sensitive faults under both word-line tests (89.19 %) and resistive opens under the resistive-open test (91.97 %). The Delta-type and word-line misses are instances that cannot fire: the generator draws Delta-type aggressors outside the array, and word-line coupled cells at the value that keeps the fault from firing (section 5.6.1 of the thesis). The resistive-open misses are opens on the upper word line of a pair in the last column: with Cp specified as a checkerboard of stored charge, the first dummy read of steps 3 and 5 on the folded array pushes the weak cell toward its correct value, against requirement (ii) of section 7.7, so the specification of the `CFN_RES_OPEN` group must change (a checkerboard of logic data removes the misses in a replay of the model's rules). The large-build detection run of the tiled Type-1 classes has not been run, and the march and tiled figures were measured before this release's scheduler and address-generator changes were merged.
- The command rate has been measured in the small build only. The large build has not run the rate test, and `make rate` or `make detect` with `BUILD=large` needs the testbench built with `TOP_LARGE_ALL=1`, which has not been done.
- The large build runs the seven core tests only. Its testbench with every test group (algorithm, fault-class and repair tests) did not fit the compiler in 24 GiB with four files compiled at once, so `algo_delta`, `algo_nltf`, `algo_resistive_open` and `repair_retest` have not run in the large build.
- March MD2 is written as 66N against the thesis's 70N, because the thesis prints 66 operations per word and no other form of the test.
- The 195.5N two-group count holds when the region's rows and columns are multiples of 4, and the bit-line influence test needs a region that covers every row of the array.
- The empty-sweep check is not made for tiled word-line selections with a T or C filter over fewer than 5 columns. The engine still carries out no operation for such a token. The progress that the refresh-interval check is meant to guarantee has not been tested at the top level.
- The reference model does not predict the refresh-interval error in the core tests, because the testbench does not copy the timing into it.
- The array model does not check the drain before a pause or that an owed refresh comes first after it.
- The full 2^32-cycle pause has run through the pause counter alone, not through the whole scheduler.
- The analyzer's must-repair lists are still in flops in every bank (1,280 bits small, 2,560 large). The allocator's node budget (4,096) is larger than the whole search tree, so it is exercised only by the reduced-budget run of `make ra-figure`.
- `make coverage` and `make mutants` are built but are not in CI, because neither has run end to end and within its time limit yet. Unit benches alone gave 97.9 % of lines and 96.0 % of branches under the coverage wrapper, which is not the `make coverage` figure. M21 is waived by reasoning; M14 is proved equivalent by `dv/mutants/equiv/m14.sby`. Rows M31 to M33 replace M07, M27 and M29, whose lines are gone, and have not run.
- The bus tasks are inlined at every call site of the top-level testbench. Each test group runs from its own process, so the compiler builds four large functions in parallel instead of one.
- The TAP crossing proofs check a model of the TAP side, not `aq_tap` itself, and hold only for TCK periods of 4 to 8 `clk` cycles and register answers within 48 cycles. The result and response-time properties are proved unbounded, but the at-most-once delivery property only to 96 cycles, because PDR did not finish it.
- A failed fuse load shows only in REP_STATUS (ERR and LOAD_FAIL). STATUS, ERROR and the interrupt are unchanged.
- The hold slack before placement is -2 ps at BC on flops that drive macro pins directly. The flow inserts hold buffers after clock tree synthesis, which no run has reached.
- The whole large build has not been synthesized, and no layout has been run. `make pnr` lays out one channel engine of the small build, which is past 40,000 cells, so a layout within that size must go unit by unit below `aq_chan`.
