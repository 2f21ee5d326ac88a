Design review
=============

Before the units were built, concrete cases were worked through the design
independently of its authors. Each case below failed and was fixed in the
design. The cases marked R2 were found in a second pass.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-01
     - A channel is isolated at 10 % of a lockstep test. The allocator covers
       the few fails logged so far and reports repairable, and fuses are
       programmed over an untested word-line short. An abort, timeout or
       bound error ends the same way.
     - high
     - Each bank verdict carries a complete bit, set only when its channel
       reached done with all reads compared. Otherwise the verdict reads
       not analyzed, and soft repair and fuse programming refuse it.
     - The analyzer bench checks that an incomplete test leaves the complete
       bit clear, and the repair bench that soft repair and fuse programming
       refuse a bank that is not complete. In the top-level test
       ``repair_refused`` a channel is isolated, its verdicts read not
       analyzed, and soft repair and fuse programming are refused with
       nothing changed.
   * - DR-02
     - March C- up(r0,w1) with re-read classing R = 3. The write issues once
       the read returns, before the re-reads, and a stuck-at cell is then
       classed intermittent. With the linked r0-w1 pair of MD2, the write
       hold splits the pair or deadlocks.
     - high
     - A write is held while a read of the same word is unclassed, and
       re-reads go ahead of held writes. A read that opens an atomic pair
       with a write to the same word is not re-read and is logged
       unclassed.
     - Top-level test ``classing`` (stuck-at stable, intermittent cell
       intermittent, atomic pair unclassed), run in the small build in CI
       and not in the large build. The write-hold cases of the scheduler
       bench. The channel protocol model (``make model``, outside CI) checks
       the hold and the re-read order.
   * - DR-03
     - While the checker runs, a TAP scan overwrites a checked word with a
       backward branch, or APB changes the read latency, tRP or the row
       scramble mid-test. Compares misalign or rows alias.
     - high
     - The engine is busy from START until all channels and analyzers are
       done. While it is busy, writes to the program store and to
       configuration registers are refused, by APB and TAP alike.
     - Top-level test ``busy_lock`` (APB and TAP writes refused during the
       check and the test, result unchanged) in both builds. Access bench
       lock cases.
   * - DR-04
     - An MD2 w1-r1 pair meets array backpressure and is split by three
       cycles without any report. A pair whose second operation targets
       another row of the same bank waits forever.
     - high
     - The first command of a pair carries the pair flag, and the array must
       accept the partner in the next cycle. A broken pair is counted and
       flagged. The checker rejects a link between two rows of one bank.
     - The pair and broken-pair cases of the scheduler bench. The checker
       bench rejects a link between two rows. The array model checks the
       pair contract on each command of each top-level test.
   * - DR-05
     - One return is dropped. The next return is taken as the late return of
       the missing one, each later compare shifts by one word, and fails are
       logged at the wrong address.
     - high
     - Each RD carries an 11-bit tag that returns with its data. Bits 6 to 0
       hold the issue number of the RD in its test modulo 128, and bits 10 to
       7 the 4-bit test generation modulo 16 (DR-32). A return whose issue
       number is not that of the oldest outstanding read, or no return by the
       timeout, raises the read-timeout error at once (``CERR_TAG`` for the
       tag). The return is not compared, and the channel stops and ends in
       ``CH_ERROR``. A return of another generation is stale and is counted
       as spurious.
     - Top-level tests ``return_dropped``, ``return_late``,
       ``return_never`` and ``return_spurious``, run in the small build in
       CI and not in the large build. The tag and timeout cases of the
       comparator bench.
   * - DR-06
     - MD2 elements have 16 operations. An element of four operations
       splits them into separate sweeps, and the back-to-back pairs across
       the cuts are not applied.
     - high
     - An element holds up to 16 operations in a header and three extension
       words, loaded into a 16-entry buffer before the sweep. Links may
       cross words.
     - The sequencer bench runs elements of 16 operations across three
       extension words with links. Top-level test ``md2_classing`` runs MD2
       with classing on and checks each pair and record.
   * - DR-07
     - Each bank of a channel has five scattered single-cell fails. A shared
       64-entry sparse store overflows, and a repairable bank is scrapped.
     - high
     - Each bank has a separate 64-entry sparse-fault store, held in RAM one
       line per bank, with a match stage for the bank being updated.
     - The analyzer bench runs a bank at the full 64-entry bound beside other
       faulty banks, and multi-bank maps among the seeded maps (1,000 in CI,
       10,000 in ``make ra-figure``).
   * - DR-08
     - After soft repair a retest finds a fail on a spare row. The analyzer
       restarts with all spares free, and the repair interface loads only
       the new allocation, which drops the old repair or reuses the bad
       spare.
     - high
     - The analyzer is seeded with the spares already used, the repair
       interface writes the union of old and new records, and fuses are
       programmed only with complete, repairable verdicts.
     - The repair bench checks the merge of old and new records and the
       readback, and the analyzer bench the seeded spare counts. Top-level test
       ``repairable`` checks the allocation against a minimum cover and the
       soft-repair chain contents. Top-level tests ``repair_retest`` and
       ``faulty_spare`` re-test after soft repair, the second with a faulty
       spare row.
   * - DR-09
     - up(w1), pause, up(r1). The open-page policy leaves one row per bank
       open through the pause, and retention faults of that row escape.
     - high
     - A pause drains the channel, issues PREA once tRAS and tWR allow, and
       counts from the PREA handshake with refresh suppressed.
     - Top-level test ``retention`` (leaky cell in the last row swept before
       the pause), run in the small build in CI and not in the large build.
       The array model flags any command during a pause.
   * - DR-10
     - At read latency 63, 64 outstanding slots give 95.5 % read issue, and
       3.9 % of 194N is lost before any other cost. The analyzer input had
       no reserved depth.
     - high
     - The outstanding-read queue and the analyzer input FIFO have 128
       entries each, under one credit loop.
     - The credit cases of the comparator bench. The scheduler bench reaches
       a command rate of 100.00 % at latency 8 and 63, and top-level
       ``rate_8`` (``make rate``, outside CI) 99.75 % of column slots in both
       builds.
   * - DR-11
     - Rows 0 to 7 hold four fails each. Column X then becomes must-repair
       and leaves three free columns, but rows 0 to 7 are not re-checked,
       and the bound later calls a repairable bank unrepairable.
     - high
     - After each promotion the entries of the bank are re-checked against
       the new free-spare counts until no promotion follows. The bound is
       applied only then.
     - The analyzer bench runs the DR-11 map in three fail orders, and the
       seeded maps in random fail order (10,000 in ``make ra-figure``).
   * - DR-12
     - A pause of up to 2^32 cycles takes hours of simulation at the top
       level, and the wrap of the pause counter cannot run in CI.
     - medium
     - Pause counter and refresh timer are split into 16-bit halves with a
       registered carry. CI then reaches the wrap of the low half, and the
       carry is proved formally.
     - In CI the scheduler bench runs pauses of 65,536, 65,537 and 131,074
       cycles and a refresh timer across the wrap of the low half. Top-level
       test ``pause_wrap`` (70,000 cycles). Formal proof ``sched_pause``
       (induction, depth 4). Outside CI, ``dv/unit/sched/run_long.sh`` runs a
       pause of 2^24 cycles through the whole scheduler and a pause of 2^32
       cycles on the pause counter alone. Both passed on the release RTL.
   * - DR-13
     - Histogram read-modify-write needs one read and one write a cycle in
       a storm, which the single-port RAM models cannot do.
     - medium
     - Histograms are held in one-read one-write register files behind
       ``aq_ram_1r1w``, with models written against the Liberty pins of the
       macros.
     - Storms in the logger bench with exact counters and histograms.
       Top-level test ``storm`` (all bits of all channels fail in each
       cycle) in both builds.
   * - R2-1
     - A test completes and fuse programming starts. A TAP START arrives
       while record 5 of 40 is being programmed. It is accepted because no
       channel runs, and it reseeds the analyzer. Later fuse words then come
       from mixed state.
     - high
     - Busy lasts through the final allocation of the analyzers and through
       each repair or fuse command. START, further repair commands and
       configuration writes are refused during that time.
     - The dispatcher bench checks for one done pulse, a cycle after all
       channels and their analyses have finished. The access bench checks
       that START, repair commands and configuration writes are refused while
       a test or a repair command keeps the engine busy. Top-level
       ``busy_lock`` runs the check and test phases.
   * - R2-2
     - TCK is held low by an APB-only integrator. TRST_N is low at power-up
       but no TCK edge arrives. The request flop of the crossing can then
       power up set and perform a random register access.
     - high
     - TRST_N resets the TAP and the control flops of the crossing
       asynchronously and is released on TCK. Payload registers are not
       reset.
     - In the access bench, TRST_N asserted with TCK stopped resets the TAP
       and the crossing, and no register access follows.
   * - R2-3
     - 0 loop A x2, 1 loop B x3, 2 branch to 5, 3 element, 4 loop end,
       5 element, 6 loop end, 7 end. The branch leaves loop B on the stack.
       Element 5 runs three times, and loop A does not finish.
     - high
     - A branch target must be a first instruction word inside the same
       innermost loop body as the branch, or the end of that loop.
     - The checker bench rejects this program and nine variants with
       ``CHK_BRANCH_TARGET``.
   * - R2-4
     - Spare row 0 repairs row 100 and turns out defective. Spare row 1 is
       allocated to row 100 and the union loads both, and the defective
       spare still answers.
     - high
     - A new record for an address replaces the old one, and the record of
       the old spare is marked retired. The retired bit can be programmed
       into fuses later.
     - In the repair bench a new record for a repaired address retires the
       record of the old spare.
   * - R2-5
     - In lockstep, channel 3 holds ready low while the other channels wait
       for the shared enable. Their hang counters expire first, and the
       healthy channels are isolated.
     - high
     - The hang counter counts only while the port of its channel holds a
       command without ready, and it holds during lockstep waits and
       pauses.
     - In the dispatcher bench only the blocked channel is isolated while
       the others wait in lockstep or pause. Formal proof ``disp_hang``
       (induction). Top-level ``hung_lockstep``.
   * - R2-6
     - A bank with four working spare columns gets a new word-line fault
       that fails all 64 column words, including the repaired ones. Marking
       those spares bad leaves no spare column and scraps a bank that one
       spare row repairs.
     - high
     - Fails at repaired addresses are ordinary faults in analysis. A spare
       is replaced only when the chosen cover names its line again.
     - In the analyzer bench the directed case comes out repairable with one
       spare row and no column.

Registered port, fuse load and two-group changes
------------------------------------------------

The registered array port, the operation FIFO in a register file, the fuse
read-back at reset, the RAM-backed input FIFO of the analyzer, the two-group
class-write table with its selection, and the new checker errors were worked
through in the same way, from the requirements and the specification alone.
The cases below failed. A case that remains a limitation after its fix is
listed under Known issues in the README.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-14
     - A word is in re-read classing with R = 15 while the analyzer input
       FIFO is full but for the re-read margin. In the cycle a re-read is
       accepted, the lane register reloads and could take an original read
       with the credit kept for re-reads, fifteen times over.
     - high
     - While a re-read request is pending, the scheduler decides only that
       re-read or nothing, including in the cycle of a re-read handshake.
       Array port and command scheduler (Read credits) gives the rule.
     - Assertion ``a_reread_credit_kept`` of the scheduler bench in both
       builds, and the bench tests "re-read credit kept with the analyzer at
       127 entries" and "at 128 entries" (R = 15, both builds), whose checker
       flags an original read on the kept credit. In its small build the bench
       catches the deliberate test bug ``unit_sched_reread_credit``, which lets
       an original RD be decided in the cycle of a re-read handshake.
   * - DR-15
     - A test ends with rows open (open-page policy). End, abort, isolation
       and a bound error issue no PREA. The next test, such as the re-test
       after soft repair, can then start with an ACT to an open bank.
     - high
     - Each way to end a test closes it with one PREA when a bank is open,
       after tRAS and tWR and before the end is reported, and the end waits
       for tRP and for tRFC after the last REF. An isolated channel withdraws
       its commands and presents no PREA. Bank state and timers are kept
       across tests, and a test that starts with a bank open, or the first
       after a reset, begins with a PREA. Array port and command scheduler
       (End of a test, and Start, reset and the next test) gives the rule.
     - The scheduler bench runs, in both builds, the closing PREA after the end
       marker, an abort and a stop, an isolation that withdraws a held row
       command, and the start after it, which must begin with a PREA. The
       checker keeps the bank state across tests and checks each end for closed
       banks and each first test after a reset for its PREA. Assertions
       ``a_end_precharged`` and ``a_no_act_unknown``. Top-level tests
       ``end_then_start`` and ``abort_then_start``, which catch their
       deliberate test bugs, and ``isolate_in_flight``, whose next test opens
       with a PREA on the isolated channel. The array model checks the bank
       state in each top-level test.
   * - DR-16
     - The engine reset is asserted while the fuse macro is busy with an
       access. The reset load starts, and the late acknowledge of the old
       access is taken as fuse word 0.
     - high
     - After reset the load waits until the acknowledge has been low for
       1,024 cycles in a row. A macro whose request falls may finish the
       access, but must raise the acknowledge within 1,024 cycles of the
       request and lower it once it sees the request low.
     - The repair bench applies an engine reset in the middle of a slow fuse
       read, whose late acknowledge must not be taken as a fuse word, and
       keeps the acknowledge toggling after reset, which must end the load
       with ``REP_FUSE_TIMEOUT``. In its small build the bench catches the
       deliberate test bug ``unit_repair_cut_off_read``, which removes the
       wait.
   * - DR-17
     - The fuse load times out part way. The chains keep what an earlier
       soft repair, not yet fused, put there, while the analyzers are seeded
       blank. The next soft repair then drops that repair with no error.
     - medium
     - After a load timeout the records of the banks read completely are
       loaded into the chains, the other banks are blank, and LOAD_FAIL is
       set.
     - In the repair bench a macro stops answering part way through the
       load. The banks read before the timeout are kept, FUSE_PROGRAM makes
       no fuse access, and soft repair still runs. Top-level
       ``fuse_load_timeout`` uses a macro that does not answer at all.
   * - DR-18
     - A channel is isolated with reads still in flight (hang limit below
       the read latency), or stops on a bound error with operations queued,
       and the analyzer is finalized before the last fail record arrives.
     - medium
     - The analyzer is finalized only once the comparator has settled. All
       RDs are then compared and the words left in classing by an isolation
       logged unclassed, or, after a comparator error, the return lane has
       been quiet for rd_timeout + 1 cycles. A bound error drains like an
       abort. Array port and command scheduler (Finalization) gives the rule.
     - In both builds the comparator bench isolates a channel with reads in
       flight and words in classing, and checks that each word is logged
       unclassed and that ``o_settled`` stays low while anything is
       outstanding. In its small build the bench catches the deliberate test
       bug ``unit_cmp_unclassed``, which removes the unclassed logging. The
       channel engine bench checks the finalization wait and the bound-error
       drain. The top-level test ``isolate_in_flight_late`` lets the analyzer
       drain, then isolates the channel with failing reads in flight and checks
       that all of them are analyzed. The channel engine bench and this test
       catch the deliberate test bug that finalizes the analyzer without
       waiting for the comparator.
   * - DR-19
     - A read times out, the test ends in error, and a new test is started
       at once. The late return of the old test meets the issue numbers of
       the new test, which restart at 0.
     - medium
     - The channel finishes only once its return lane has settled (all RDs
       returned, or after a comparator error rd_timeout + 1 quiet cycles),
       and START is refused until then. An isolated channel withdraws its
       commands, and no RD of an old test can be accepted after its end. A
       return that comes later still carries the generation of the old test
       and is counted as spurious (DR-32).
     - In both builds the comparator bench checks ``o_settled`` in each
       cycle after a read timeout, a tag error and a dropped return, with
       late returns restarting the quiet count. In its small build the bench
       catches the deliberate test bug ``unit_cmp_quiet_count``, the patch of
       ``timeout_then_start``. The top-level test
       ``timeout_then_start`` catches its deliberate test bug, a comparator
       that reports settled at once after the error.
   * - DR-20
     - FUSE_TIMEOUT is written during the fuse load, to a value that makes
       the load time out or not end.
     - medium
     - The load uses a fixed timeout of 1,024 cycles, whatever FUSE_TIMEOUT
       holds.
     - In the repair bench, with FUSE_TIMEOUT at 64, the load after an engine
       reset goes on through fuse reads of 300 cycles. No case writes
       FUSE_TIMEOUT during a load.
   * - DR-21
     - A spare row has a bad cell, and the allocator covers the fail with a
       spare column. Which spare serves the crossing cell is not specified.
     - medium
     - The array serves a word whose row and column are both repaired from
       the crossing of the spare row and the spare column, as the array
       model does (Repair and fuse interface, Chain protocol). The analyzer
       treats the fail as an ordinary fault, and both covers are then
       correct (Redundancy analyzer, Seeds and free spares). No RTL change.
     - Top-level test ``spare_crossing`` (small build) with four cases: a
       bad cell of a spare row that only a new spare column can cover, a bad
       crossing cell that forces a new spare column and retires the old one,
       one that forces a new spare row, and a lone crossing cell. Each is
       checked through the verdict, the merged records, the retest and fuse
       programming. The test catches its deliberate test bug, an array model
       that does not serve the crossing cell.
   * - DR-22
     - A fuse word with its valid bit clear and other bits blown is read as
       blank and reused. Each later programming then ends in a mismatch, and
       after a reset the word reads as a record of the wrong row.
     - medium
     - Such a word is damaged. Its spare is counted as used. It is not
       merged into, programmed or read back, goes into the chains as 0 and
       shows bit 19 in REP_REC_DATA (Repair and fuse interface, Fuse records
       at reset).
     - The repair bench loads damaged fuse words, merges and programs a row
       and a column around them, checks the chains, counts, window and fuse
       contents, and loads a second time.
   * - DR-23
     - The checker accepts column order with one word per word line, and
       column order with the tiled class and a word-line selection, whose
       sweeps the address generator does not define.
     - medium
     - Both are rejected with ``CHK_ELEM_FORMAT`` at the element header.
       While this was tested, a walker fault on tiled sweeps with a row
       filter was found and fixed.
     - Checker bench (six rejected and seven accepted neighboring cases).
       Address-generator bench ``run_sparse``.
   * - DR-24
     - Refresh stops when a channel stops on an error or is isolated, but
       the refresh-cadence rule does not exempt those intervals.
     - low
     - Refresh goes on through the drain at the end, after an abort and
       after a bound error, and stops at the closing, a comparator error and
       isolation. The cadence bound applies only to intervals that end with
       a REF.
     - Scheduler bench refresh checks, which stop at the closing, a stop and
       an isolation.
   * - DR-25
     - Channel dispatcher and Array port and command scheduler disagree on
       what releases the held command of an isolated channel.
     - low
     - The isolation withdraws the presented commands one cycle after it
       rises. An abort does nothing to an isolated channel. Both sections
       say so.
     - The scheduler bench checks that the commands are gone in the cycle
       after ``i_isolate`` and that nothing new follows.
   * - DR-26
     - The interface specification and Registers and test access disagree on
       an ABORT in the cycle the last channel ends.
     - low
     - Registers and test access (Resets and meeting requests) was right.
       The channel ends done or aborted, depending on whether it still runs
       when the abort reaches it, and the test ends normally. Channel
       dispatcher (Start and completion) says so as well.
     - Top-level ``abort_at_end`` writes ABORT in each cycle around the ends of
       a March C- on all channels. All runs end normally, each channel ends
       aborted up to one cycle and done from the next, and the records and
       counters are exact.
   * - DR-27
     - The isolation cycle is not given from the port, and the ``CH_HUNG``
       timing cannot be checked to the cycle.
     - low
     - Channel dispatcher (Hang isolation) gives the isolation cycle, the
       withdrawal of the commands and the state change, counted from the
       first blocked cycle at the port.
     - Dispatcher bench (isolation in the cycle the limit gives) and
       scheduler bench (``o_blocked`` one cycle after the port, commands gone
       one cycle after ``i_isolate``). In the top-level test
       ``isolate_count`` L - 1 blocked cycles do not isolate, a command
       accepted in p + L + 1 is the last one presented, a command refused for
       good is withdrawn in p + L + 2, and CH_STATUS turns ``CH_HUNG`` within
       the read window around p + L + 3, which a register read cannot narrow
       to one cycle.
   * - DR-28
     - The crossing proof assumes TCK at 4 to 6 ``clk`` cycles and register
       answers within 8 cycles, while the product runs TCK at 8 and a
       REP_REC_DATA read can wait up to CH cycles (16 in the large build) for
       the record RAM during the fuse load.
     - low
     - The harness allows TCK periods of 4 to 8 ``clk`` cycles and register
       answers within 48 cycles. The result properties and the response
       bound of 128 cycles from the request are proved for all reachable
       states. The delivery property is bounded to 96 cycles, which does not
       reach an access queued behind a dropped one. TCK periods above 8
       cycles are still outside the proof.
     - ``make formal`` proves ``access_tap_cdc_result`` and
       ``access_tap_cdc_time`` with ``abc pdr`` and ``access_tap_cdc`` by
       BMC to 96 cycles, and it runs the ``tap_cdc`` simulation with TCK
       periods of 4 to 8 and answers after up to 47 cycles.
   * - DR-29
     - A fuse word has its valid bit and one of bits 31 to 19 blown. The load
       takes bits 18 to 0 as a record, and each later FUSE_PROGRAM reads the
       word back with all 32 bits and reports ``REP_FUSE_MISMATCH``.
     - medium
     - Such a word is damaged, like a word with the valid bit clear and
       another bit blown. Its spare counts as used, and the word is not
       written or read back.
     - In both builds the repair bench loads valid words with bit 31 and with
       bit 19 blown. They read back as damaged in REP_REC_DATA, a merge of
       the same addresses takes other spares, and two fuse commands end
       ``REP_OK`` without reading them.
   * - DR-30
     - The fuse load times out or miscompares, and only REP_STATUS shows it.
       A host that polls STATUS or waits for the interrupt continues with
       incomplete repair settings.
     - medium
     - A load that ends with an error places it in STATUS.REP_ERR and sets
       ERROR.REPAIR_ERROR one cycle after LOADING falls. IRQ_STATUS.ERROR
       then follows the usual rule.
     - In both builds the access bench runs a timed-out and a miscomparing
       load with the interrupt enabled and disabled, ERROR_CLEAR during the
       load, the W1C clear and a later command replacing REP_ERR.
   * - DR-31
     - After a read-timeout or tag error, the reads still outstanding and
       the words in classing are neither logged nor counted, and the fail
       counts of the test look complete.
     - low
     - Each channel counts them in CH_DISCARDED, 32 bits wide and
       saturating, cleared at the start of a test.
     - In both builds the comparator bench checks ``o_discard`` in each
       cycle, and each original read of the seven error scenarios must end
       released, recorded or discarded. The logger bench checks the counter,
       its saturation and its clear.

Start-gap and tag-generation rules
----------------------------------

The start gap across a change of the timing registers and the test
generation in the read tag were worked through in the same way before their
RTL was written, from the specification alone. Each case was followed cycle
by cycle through Array port and command scheduler, Response comparator and
fail logger, the Aquileia-MBIST interface specification, Channel dispatcher,
Registers and test access, Repair and fuse interface, Program format and
Verification, and the cases below failed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-32
     - Test k stops on a read timeout of its RD 3:5 (generation 3, issue
       number 5), and the return lane settles. Test k+1 has RD 4:5 at the
       head of the queue when the array, against its contract, returns tag
       3:5. Array port and command scheduler counts that return as spurious
       without an error. Response comparator and fail logger was not changed.
       It still takes the tag of the head as the issue number modulo 128 and
       raises ``CERR_TAG`` for any other tag. The return is then either
       compared as the data of RD 4:5 (7-bit compare) or ends the channel in
       ``CH_ERROR`` (11-bit compare). The comparator keeps no generation, and
       the ``aq_sched`` and ``aq_cmp`` ports in Design of the engine are still
       ``TAG_W`` wide.
     - high
     - The comparator keeps a separate generation, as the scheduler does. Reset
       clears it, and each ``i_start`` advances it modulo 16 and clears the
       issue number. A return whose tag bits 10 to 7 differ from it is stale.
       It is not compared, raises no error, is not the return of any read
       (re-reads included) and is counted as spurious. Acceptance and
       ``CERR_TAG`` look at tag bits 6 to 0 of the other returns only.
       ``o_col_tag`` and ``i_rd_tag`` are ``PORT_TAG_W`` wide, and
       ``rd_issue_t.tag`` keeps ``TAG_W`` bits (bits 6 to 0). Response
       comparator and fail logger (Compare) and Design of the engine (Channel
       units) say so.
     - The comparator bench sends a stale return with the issue number of
       the head, one between two re-read returns of a word in classing, and
       one after a read-timeout error. Top-level test ``stale_return`` delays
       a return past the settle into a test started at once, with matching
       issue numbers, and catches its deliberate test bug, a comparator that
       ignores the generation.
   * - DR-33
     - Test k ends with a REF at cycle r under tRFC = 8. tRFC is then set to
       1,000 and test k+1 starts at r + 300. A scheduler without the start
       gap issues its first ACT at r + 310, where the rule asks for
       r + 1,000. The checker of the scheduler bench keeps its timers across
       tests "as the scheduler does", loaded with 8 at r, and passes the
       ACT. The same miss follows for tRP after a closing PREA, and for tRAS
       and tWR before the PREA that opens a test after an isolation. No test
       changes timing between back-to-back tests, and the ``sched_timing``
       proof clears its reference clocks at a start.
     - medium
     - The bench checker keeps, across tests and resets, the bank state and
       the handshake cycle of the last ACT, PRE or PREA and WR of each bank
       and of the last REF. It checks each distance with the values of the
       test in which the later command is accepted. Array port and command
       scheduler (Scheduler testbench) says so. No change to the rule.
     - In the scheduler bench each of the five values is raised to its
       maximum and lowered to 0 between back-to-back tests, at a start, after
       an isolation, across a reset and after a REF, with the next start as
       early as the bench allows. Top-level tests ``timing_raised`` and
       ``timing_lowered``, which catch their deliberate test bugs.
   * - DR-34
     - A stale return arrives two cycles before ``i_start``. Array port and
       command scheduler counts it in the counters of the test that ran last,
       but its spurious event reaches the logger after the start has cleared
       the compare pipeline and the counters. Depending on the RTL, it is lost
       or lands in the new test. The generation that judges a return in the
       cycle of ``i_start`` is not given either.
     - low
     - With s the cycle of ``i_start``, a return seen at the port in cycle p
       is counted in the counters of the ending test when p + 4 < s, is
       counted nowhere when s - 4 <= p <= s, and is judged with the new
       generation from p = s + 1 on. ``i_start`` drops the events still in
       the compare pipeline and in the input register of the logger. Array
       port and command scheduler (Tags and read return) and Response
       comparator and fail logger (Start and reset) say so.
     - The comparator bench sends stale returns in each cycle from s - 6 to
       s + 1. The logger bench has no case for this window.
   * - DR-35
     - A top-level test corrupts bit 8 of a return tag to provoke
       ``CERR_TAG``. Under the new rule that return is stale and is counted
       as spurious, and ``CERR_TAG`` follows only at the next return, or
       ``CERR_READ_TIMEOUT`` if the corrupted return was the last of the
       test. Verification says only that the array model can corrupt a tag.
       Its check of the RD tag sequence does not say how the generation runs
       at the port, where it skips a test without RDs and restarts after a
       reset.
     - low
     - The tag corruption of the array model names the field it changes, and
       the RD tag sequence check gives how the generation runs at the port.
       Verification (Array model) gives the outcome of each field and the
       expected issue numbers and generations.
     - Top-level test ``tag_flip``, which catches its deliberate test bug.
   * - DR-36
     - Two known issues in the README contradict the new rules once their
       RTL is merged. One says that a return later than its timeout can meet
       the tags of the next test undetected, and the other that distances
       from the commands of the previous test keep the old timing values.
     - low
     - The first known issue now says that a return a multiple of 16 tests
       late, or issued before an engine reset and arriving in the test with
       the same generation, is treated as a return of the current test. The
       second is removed. Verification (Not yet covered) says which part of
       the timing rule no top-level test can reach. No RTL change.
     - A document change, no test.
   * - DR-37
     - HANG is 0, and the array never accepts a command that a channel
       presents. An abort does not withdraw the held command, so the channel
       never leaves ``CH_RUNNING`` and the test never ends.
     - medium
     - The abort pulse of a member clears its hang count, and until the next
       start the channel is isolated at the limit 4096, the reset value of
       HANG. Channel dispatcher (Hang isolation) gives the cycles.
     - In the dispatcher bench a channel blocked from P - 1 on is isolated
       in P + 4097, and nothing is isolated in 8,500 blocked cycles without
       an abort. Formal proof ``disp_hang`` (induction). Top-level
       ``isolate_after_abort``, ``abort_hang_off`` (both builds) and
       ``chan_abort_hang_off``.
   * - DR-38
     - A stale return arrives in one of the four cycles before ``i_start`` or
       in the start cycle. Under DR-34 the start drops its spurious event from
       the compare pipeline or from the input register of the logger, so the
       return reached the port but no counter of either test shows it.
     - low
     - The start keeps the return register and the spurious flag of the
       compare stage and of the event registers of the comparator and the
       logger, and clears the rest of the pipeline. The spurious counter loads
       the increment of the start cycle instead of 0. The event is counted in CH_SPURIOUS of
       the new test and in no other counter, and it gives no record and no
       syndrome event. Array port and command scheduler (Tags and read
       return) and Response comparator and fail logger (Start and reset) say
       so.
     - The comparator bench sends a return in each cycle from s - 6 to
       s + 2, one cycle at a time and then in all of them, both stale and
       with the generation of the test, and expects one spurious event three
       cycles after each and nothing else. The logger bench presents every
       event, a record, a syndrome event and discarded reads for the same
       port cycles, also with a carry in flight, and reads back every
       counter. The ``cmp`` and ``log_count`` proofs and their simulations
       cover starts with returns in flight. Top-level
       ``start_window_spurious``, and ``start_window_stale`` in both builds.

On-die ECC
----------

The bypass and syndrome-logging modes of the on-die ECC of release 1.1 were
worked through before their RTL was written. Each case below failed and was
fixed in the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - EC-01
     - ECC on, read latency 8, read timeout 20. A word with one stuck cell
       returns late with CORRECTED. Late returns and returns with a
       data-parity error gave no syndrome event, so CORRECTED missed the
       correction, and a word with two stuck cells gave a fail record with
       no UNCORRECTABLE event.
     - high
     - Every compared original read whose severity is not NONE gives its
       event, late and parity-error returns included, and the event carries
       the parity flag. Response comparator and fail logger (Syndrome
       events) gives the rule.
     - Top-level test ``ecc_late_parity``.
   * - EC-02
     - A bank with five bad column words is unrepairable in bypass. With ECC
       on, every word reads CORRECTED, no fail reaches the analyzer, the
       verdict reads repairable and FUSE_PROGRAM burns it. The start of the
       syndrome-logging test also reseeded the analyzer and lost the
       allocation of the bypass test.
     - high
     - Analysis and repair work on bypass tests only. A syndrome-logging
       test sends no fail to the analyzers, and its start neither clears nor
       reseeds them nor marks an allocation as not yet merged. Redundancy
       analyzer (Syndrome-logging tests) gives the rule.
     - Top-level test ``ecc_repair_bypass_verdict``.
   * - EC-03
     - The 6-bit bit field of the true/complement map gives check mat k of
       the large build the polarity of data mat k.
     - medium
     - The field covers every codeword bit b below W + K. TC_COL holds it in
       [14:8] in the large build and in [13:8] in the small build.
     - Top-level test ``ecc_check_polarity``.
   * - EC-04
     - The outstanding-read entry of the large build, with its issue stamp,
       is 124 bits. The 8 expected check bits make it 132 bits, past two
       register-file words, and a third register file per channel adds 16
       macros.
     - medium
     - The K expected check bits of each read are held in a 128 x K flop
       array beside the register file, written and read at the same
       addresses. The register-file entry keeps its width.
     - The macro count of ``make synth``, and the top-level test ``storm``
       and ``make rate`` with the widened queue.
