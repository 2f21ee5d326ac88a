Redundancy analyzer
-------------------

Each channel has an analyzer (``aq_ra``). It takes the fail records of
its comparator, finds the rows and columns that must be repaired while the
test runs, and after the test covers the remaining faults of each bank with
the spares that are left. The repair element is one row or one column word
of one bank. Each bank has 8 spare rows and 4 spare columns. Only the bank,
row and column of a fail record are analyzed. A word that fails in many bits
or many times is therefore one fault. These are logical addresses as at the
array port, and the analyzer reports its rows and columns in the same form.

The analyzer is built from three parts. ``aq_ra_front`` runs the must-repair
analysis and keeps the sparse faults of each bank, with the match stage and
the line RAM in its submodule ``aq_ra_store``. ``aq_ra_alloc`` is the
branch-and-bound allocator. ``aq_ra`` holds the input FIFO, steps through the
banks after the test and serves the register window.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width or type
     - Meaning
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - Engine configuration. Only ``ecc_on`` (MODE.ECC_MODE) is used, and
       it is taken with ``i_start``
   * - ``i_start``
     - in
     - 1
     - Start of a test. The start of a bypass test clears the analysis and
       takes ``i_seed``
   * - ``i_seed``
     - in
     - ``bank_used_t [BANKS]``
     - Spare rows and columns of each bank already used by earlier repairs
   * - ``i_fail_valid``, ``i_fail``
     - in
     - 1, ``fail_rec_t``
     - One fail record, pushed into the input FIFO
   * - ``o_level``
     - out
     - 8
     - Fails held in the input FIFO, its head entries included and the
       fails in stages A and B not (0 to 128). It changes in the cycle after
       a push or a take, and a push and a take in one cycle leave it as it is
   * - ``i_finalize``, ``i_complete``
     - in
     - 1, 1
     - End of the test, and whether the channel ended in ``CH_DONE``.
       ``i_complete`` is 0 after an abort, a bound or comparator error and an
       isolation
   * - ``o_final_done``
     - out
     - 1
     - The analysis has ended. After a complete test all banks are decided,
       and after an incomplete one the drain is over. It is a level and
       holds until the next start. In a syndrome-logging test it is low
       from the cycle after ``i_start`` and high from the third cycle after
       ``i_finalize``
   * - ``o_verdict``
     - out
     - ``bank_verdict_t [BANKS]``
     - Verdict and complete bit of each bank
   * - ``i_alloc_bank``, ``o_alloc``
     - in, out
     - ``BW``, ``bank_alloc_t``
     - New spares of the selected bank, registered
   * - ``i_rbus``, ``o_rbus``
     - in, out
     - ``rbus_req_t``, ``rbus_rsp_t``
     - Register window

Seeds and free spares
~~~~~~~~~~~~~~~~~~~~~

At the start of a bypass test the analyzer clears all banks and takes
``i_seed``. A bank with ``rows`` spare rows and ``cols`` spare columns in use
has 8 - ``rows`` free spare rows and 4 - ``cols`` free spare columns (a seed
past the spares counts as none free).

Must-repair front end
~~~~~~~~~~~~~~~~~~~~~

The input FIFO holds 128 fail addresses in all, in a ``fakeregfile_128x64``
macro behind ``aq_ram_1r1w`` and two head entries in flops that are read ahead
so that the front end can take one fail a cycle. The comparator reserves room in
it through ``o_level``, and an assertion checks that it does not overflow.
The front end takes one fail a cycle from the FIFO into a two-stage pipeline.

In stage A the fail is compared with the must-repair rows and columns of
its bank and with the 64 entries of the match stage, which holds the sparse
faults of one bank. The must-repair lists of all banks are kept in flops
(up to 8 rows and 4 columns a bank). The fail is matched against the lists
of its bank in the cycle before, while it waits at the head of the FIFO, and
stage A keeps only the result. In stage B the front end counts the entries
that share the row and column of the fail, and updates the state. The outcome of
each fail is one of these.

.. list-table::
   :header-rows: 1

   * - Fail
     - Action
     - Cycles
   * - Bank already unrepairable
     - Dropped from the analysis and counted as dropped
     - 1
   * - On a must-repair row or column of its bank
     - Nothing, the line is already repaired
     - 1
   * - Same word as a sparse entry
     - Nothing, the fault is already known
     - 1
   * - Its row then holds more failing columns than free spare columns
     - The row becomes must-repair and its entries are freed
     - 2, then the cascade
   * - Its column then holds more failing rows than free spare rows
     - The column becomes must-repair and its entries are freed
     - 2, then the cascade
   * - Otherwise
     - Stored as a new sparse entry
     - 2

A promotion with no free spare of its kind left makes the bank unrepairable
at once. So does a new entry when all 64 entries are in use, because the
store is full only past the bound described below.

Promotion cascade and bounds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each promotion takes one free spare, and a row or column that was within the
limit before can exceed it now. After each promotion the front end re-checks
all remaining entries of the bank, one a cycle, by counting the entries in
its row and in its column. Any further promotion restarts the pass, and the
cascade ends after a pass with no promotion. A bank has at most 12
promotions. While the cascade runs, the input FIFO is stalled.

Only when the cascade has ended is the bank tested against the sparse bound.
After must-repair analysis each row holds at most as many faults as there are
free spare columns, and each column at most as many as there are free spare
rows. A bank with more than 2 x (free rows) x (free columns) sparse faults
therefore cannot be repaired. Such a bank is marked unrepairable as soon as
its cascade has ended (see `Pipeline hazards`_ for the cycle), and its later
fails are dropped. With all spares free the bound is 64, the size of the
store.

Sparse-fault store
~~~~~~~~~~~~~~~~~~

Each bank has a separate 64-entry store, and a bank at the full bound does
not crowd out the others. An entry is a valid bit, a 17-bit row and a 6-bit
column, which makes the store of one bank a 1,536-bit line. The line is kept as
four 384-bit words of a single-port RAM (``aq_ram_1rw``), entries 0 to 15 in
word 0 and so on. The match stage holds the line of one bank in flops. When a
fail of another bank needs the store, the match stage writes its four words
back if the line changed, then reads the line of the new bank one word a
cycle. This takes 9 cycles after a change and 5 cycles otherwise, and it
stalls only the input FIFO. A bank whose line has not been written since the
start loads an empty line in 1 cycle, after the write-back if there is one.
Fails that are filtered by the must-repair lines or dropped do not change the
bank of the match stage, so a word-line short in one bank causes no swaps
once its row is promoted.

The lines take three ``fakeram_256x128`` macros per channel in both builds
(64 of the 256 words are used in the large build, 32 in the small one). The
input FIFO takes one ``fakeregfile_128x64`` macro (27 of its 64 bits are used
in the large build, 26 in the small one).

Pipeline hazards
~~~~~~~~~~~~~~~~

Stage A compares against the state before stage B commits. A fail in stage A
therefore holds for one cycle whenever stage B holds a new fault. It is
compared again in the next cycle and sees the entry just written. Repeats,
filtered and dropped fails change no state and pass at one a cycle. A fail
also waits in stage A while a cascade or a bank swap is in progress, and for
one cycle after a must-repair list changes, because its match against the
lists is taken a cycle ahead.

The cascade and the probes of the allocator use the same 64-entry compare and
the same counters as stage A and stage B. They do not share a cycle, because a
probe in flight always stalls stage A. The checks that are in flight when a
promotion commits are discarded, because the next pass checks them again.
The free entry for the next new fault, the free spares of the loaded bank and
the comparison of its sparse count with the bound are kept in registers,
updated a cycle ahead. The cycle in which the front end takes a fail from the
input FIFO is not specified beyond these rules, so a testbench checks the
read credit against the ``o_level`` that it observes.

A bank whose commit takes it past the bound is marked unrepairable one cycle
later, in the cycle in which the registered comparison is acted on, or later
if stage B or a cascade is still busy then. A fail of that bank that leaves
stage A in this cycle is dropped on the registered comparison instead of the
flag. The bound therefore adds no stall cycle, and all fails after the one
that passes the bound are dropped, whatever their spacing.

A promotion without a free spare and a new entry in a full store mark the
bank unrepairable at the end of the cycle in which they commit. EARLY shows
the bank from the cycle after the mark is made, and ``o_verdict`` and
VERDICT_LO/HI show it one cycle after EARLY. The delay from the record to its
commit depends on the input FIFO and is not fixed. Marks made while the
analyzer drains after ``i_finalize`` count as found during the test. A bank
that the search finds unrepairable is not shown in EARLY.

Final allocation
~~~~~~~~~~~~~~~~

``i_finalize`` is a pulse in the finalization cycle of the channel (see
`Finalization`_), and ``i_complete`` comes with it. No fail may arrive after
it, and an assertion checks this. The analyzer first drains its input FIFO
and any cascade. After an incomplete test it then sets final done without
deciding any bank. After a complete test it decides the banks in order, and
each verdict changes when its bank is decided, so a read during the
allocation sees the banks decided so far.

* A bank found unrepairable during the test stays unrepairable.
* A bank without sparse faults is repairable with its must-repair lines.
* Any other bank is loaded into the match stage and searched by the
  allocator.

The allocator covers the remaining sparse faults with the free spares left
after the must-repair lines, on an explicit stack of at most 12 levels. A
node is one visit of the search to a set of chosen lines, the root being the
empty set, and NODES counts every visit. At a node of depth d (the lines
chosen so far), with b the size of the best cover found so far (13 before
the first):

#. If no sparse fault is uncovered, the node is a cover. It is kept when
   d < b, and the search goes back.
#. Otherwise, if d + 1 >= b or no free spare of either kind is left, the
   search goes back.
#. Otherwise it branches on the uncovered fault in the lowest entry. The
   first child covers its row with a spare row, if one is left. When the
   search comes back, the second child covers its column with a spare
   column, if one is left and d + 1 is still below b.

The search therefore returns a minimum cover.
The node budget is 4,096 nodes a bank. The full tree for 8 spare rows and 4
spare columns has 2,001 nodes, and the budget cannot run out in either
build. Should it run out, the bank is reported repairable only if a cover
was already found, and unrepairable otherwise.

Each node takes six or seven cycles. A bank that is searched takes
6n + s + k + d cycles from the step to this bank to the step to the next,
with these terms:

* n is the number of nodes, as summed in NODES.
* s is the number of nodes at which no spare row is left, so that only the
  column branch is tried.
* k is the number of lines of the cover, and 0 when no cover is found.
* d is 1 when the line of the bank is in the match stage already, 6 when it
  must be loaded, and 10 when a changed line must be written back first.

A searched bank takes at most 14,028 cycles. A bank without sparse
faults, and a bank found unrepairable during the test, takes 2 cycles.

After an incomplete test, ``o_final_done`` rises at the earliest in the
second cycle after the finalization cycle. After a complete test it rises at
the earliest in cycle 2 + 2 x ``BANKS`` after it. A fail still in the input
FIFO or a cascade delays final done, and so does each searched bank. The
drain time is not fixed, so only these lower bounds are specified.

The new spares of a bank are its must-repair lines followed by the lines of
the cover. ``o_alloc`` gives them for the bank selected by ``i_alloc_bank``
in the previous cycle, with ``rows`` and ``cols`` giving the number of valid
addresses. The addresses past those counts read zero. During the test they
show the must-repair lines found so far. A bank that is unrepairable or not
analyzed shows its must-repair lines only, and the repair interface does not
merge it.

The order of the new spares is fixed, because the repair interface places
them in that order. To predict it, you model the store as follows.

* A new sparse fault takes the lowest free of the 64 entries of its bank, and
  a promotion frees the entries on its line.
* A fail that takes its row and its column past their limits at once
  promotes its row.
* The cascade re-checks the remaining entries in ascending entry order.
* The must-repair rows, and the must-repair columns, are listed in the order
  of their promotions.
* The allocator branches on the uncovered fault in the lowest entry, first
  on a spare row and then on a spare column. It keeps a cover only when it
  uses fewer spares than the best one found before. Of several minimum
  covers it therefore returns the first that this search reaches.
* The lines of the cover follow the must-repair lines of their kind, in the
  order of the search from the root of the tree.

Repaired addresses
~~~~~~~~~~~~~~~~~~

The analyzer does not know which addresses are repaired. A fail at a repaired
address is an ordinary fault, and the repair interface retires a spare whose
address the analyzer chooses again. For example, a bank with all four spare
columns in use and a word-line fault in row 500 fails in all 64 column words of
that row, including the four repaired ones. Row 500 becomes a must-repair row
at its first fail, because no spare column is free, and the bank comes out
repairable with one new spare row.

A bad cell on a spare needs no special treatment either, because the array
serves a word whose row and column are both repaired from the crossing of
the two spares (see `Chain protocol`_). A fail at ``(r, c)`` on the spare
row of ``r`` is covered correctly by a new spare row for ``r``, which
retires the old one, or by a spare column for ``c``, which moves the word
to the crossing of the old spare row and the new spare column. Where ``c``
was repaired before, the fail lies at the crossing itself. Either cover then
replaces one of its two spares, and the word moves to a new crossing cell.
The retest after the repair shows whether that cell is good.

Verdicts
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Time
     - Verdict of a bank
     - Complete bit
   * - After reset, before the first bypass test
     - ``VERDICT_NOT_ANALYZED``
     - 0
   * - During a bypass test
     - ``VERDICT_ANALYZING``, or ``VERDICT_UNREPAIRABLE`` as soon as it is known
     - 0
   * - After a complete bypass test
     - ``VERDICT_REPAIRABLE`` or ``VERDICT_UNREPAIRABLE``
     - 1
   * - After an incomplete bypass test
     - ``VERDICT_NOT_ANALYZED``, or ``VERDICT_UNREPAIRABLE`` if found during the test
     - 0

A bank is reported repairable only with a complete cover of a complete test.
After an abort, an isolation or an error the complete bit stays 0 and the
repair interface refuses the bank. The banks above ``banks_m1`` are
decided as well. They have no fails and read repairable after a complete test.
An analyzer whose channel does not take part in a test keeps its verdicts,
allocation and counters.

Syndrome-logging tests
~~~~~~~~~~~~~~~~~~~~~~

Analysis and repair work on bypass tests only. With ECC on, the array
corrects a single bad cell of a word before the compare, so a bank with many
faulty words can pass and its verdict would read repairable. A test started
with MODE.ECC_MODE = 1 therefore leaves the analyzers alone:

* No fail record of the test enters the input FIFO of any analyzer.
* The start of the test neither clears nor reseeds the analyzers. The
  verdicts, allocations, sparse stores, must-repair lists and used spares
  stay those of the last bypass test of each channel.
* During the test and after it, every register of the analyzer window
  reads as the last bypass test left it, or as reset left it if no bypass
  test has run since. This includes STATUS, so its bit 1 (test or
  allocation in progress) stays 0. A write to ALLOC_BANK and the capture of
  a HI half by its LO read work as at any other time.
* The repair interface does not mark any allocation as not yet merged (see
  `Soft repair`_).
* The analysis is not finalized. ``aq_ra`` still takes ``i_finalize`` and
  raises ``o_final_done`` in the third cycle after it, with its window
  unchanged. The channel therefore reports its analysis finished to the
  dispatcher from the fourth cycle after its finalization cycle (see
  `Finalization`_) until its next start.
  The test thus ends once the return lane of each channel has settled, and
  the logger is final when ``o_busy`` falls, as after a bypass test.

Soft repair and fuse programming after a syndrome-logging test act on the
verdicts and allocations of the last bypass test, and refuse an
unrepairable or incomplete bank as before. After reset and before the first
bypass test, the verdicts read not analyzed and both commands end with
``REP_NOT_COMPLETE``.

Register window
~~~~~~~~~~~~~~~

The window answers a request with ``ready`` in the next cycle and takes no
new request in the cycle in which it answers. It takes a request from the
first cycle after reset. After reset all registers read 0, except STATUS
bit 3, which reads 1. STATUS follows bypass tests only. Bit 0 is the final
done of the last bypass test, which differs from ``o_final_done`` during a
syndrome-logging test. Bit 1 is 1 from the cycle after the start of a bypass
test until its final done, and bit 2 holds ``i_complete`` from the cycle
after the ``i_finalize`` of a bypass test until the next bypass start. A
read of an undefined offset, or a write to any register except
``ALLOC_BANK``, answers with ``err`` set and changes nothing. Unused bits
read 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - 0x00
     - STATUS
     - R
     - Bit 0 final done, bit 1 test or allocation in progress, bit 2 the test
       was complete, bit 3 input FIFO and front end idle, bits 15:8 ``o_level``
   * - 0x04
     - VERDICT_LO
     - R
     - Banks 0 to 7, four bits each (bits 1:0 verdict, bit 2 complete).
       The verdict reads 0 for ``VERDICT_NOT_ANALYZED``, 1 for
       ``VERDICT_ANALYZING``, 2 for ``VERDICT_REPAIRABLE`` and 3 for
       ``VERDICT_UNREPAIRABLE``
   * - 0x08
     - VERDICT_HI
     - R
     - Banks 8 to 15 in the same format (0 in the small build)
   * - 0x0C
     - EARLY
     - R
     - One bit a bank, set when it was found unrepairable during the test
   * - 0x10
     - ALLOC_BANK
     - R/W
     - [BW-1:0] bank shown by the allocation registers (0). A start keeps
       it. It is separate from ``i_alloc_bank``, and a write does not
       change what the repair interface merges
   * - 0x14
     - ALLOC_COUNT
     - R
     - Bits 3:0 new spare rows, bits 10:8 new spare columns
   * - 0x20 to 0x3C
     - ALLOC_ROW0 to ALLOC_ROW7
     - R
     - [16:0] row addresses of the new spare rows
   * - 0x40 to 0x4C
     - ALLOC_COL0 to ALLOC_COL3
     - R
     - [5:0] column words of the new spare columns
   * - 0x50
     - ANALYZED_LO
     - R
     - Fails taken into the analysis, repeats included, bits 31:0
   * - 0x54
     - DROPPED_LO
     - R
     - Fails dropped because their bank was already unrepairable, bits 31:0
   * - 0x58
     - NODES
     - R
     - Allocator nodes used in this test, summed over the banks (32 bits)
   * - 0x5C
     - ANALYZED_HI
     - R
     - Bits 63:32 of the analyzed count, as captured by the last ANALYZED_LO read
   * - 0x60
     - DROPPED_HI
     - R
     - Bits 63:32 of the dropped count, as captured by the last DROPPED_LO read

The analyzed and dropped counters are 64 bits wide and do not saturate. You
read them LO then HI, in the same way as the counters of the logger (see
`Counters`_). A HI read without a LO read since the start of the last bypass
test returns 0. At one fail a cycle, a 64-bit counter does not wrap within
the life of a part. NODES is at most 4,096 per bank and cannot wrap either.
All three are cleared by the start of a bypass test.

In a bypass test, each record that the comparator presents enters the input
FIFO, and the front end counts it as analyzed or as dropped. A fail on a
must-repair line, a repeat and the fail that makes its bank unrepairable
count as analyzed. A fail counts as dropped only when its bank is marked
unrepairable, or is being marked in the cycle in which the fail leaves
stage A. Once STATUS shows final done after a bypass test, ANALYZED plus
DROPPED therefore equals ``CH_FAIL_WORDS`` of the same channel. This holds
after an abort, an error or an isolation as well, because the analyzer
drains its FIFO before it ends in every case. During the test the sum lags
by the records still in the FIFO and the front end. ``CH_DROPPED`` of the
logger counts the records that the full fail FIFO lost. Those records are
still analyzed, so ``CH_DROPPED`` has no part in this identity. After a
syndrome-logging test ``CH_FAIL_WORDS`` counts the records of that test,
which the analyzer does not see, and the identity does not hold.
