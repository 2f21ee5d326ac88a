Array port and command scheduler
--------------------------------

Each channel drives an array port through one command scheduler
(``aq_sched``). The scheduler takes the operations of the channel in program
order from the operation FIFO and turns them into row commands (ACT, PRE,
PREA, REF) and column commands (RD, WR). Row and column commands travel on
separate lanes, and a row command to one bank and a column command to another
bank can be accepted in the same cycle.

The scheduler keeps one open row per bank (open-page policy). It pops up to
eight operations into a look-ahead window. The head of the window is the
next operation for the column lane, and the row lane works further down the
window, precharging and activating the row of another bank while the current
bank streams column commands. Column commands always issue in program order,
except re-reads, which go ahead of queued operations.

Column commands to the open row of the bank of the head go out one a cycle.
The row lane serves the first window entry whose row is not open, provided no
earlier entry uses the same bank, and it looks no further than a pause or the
end marker. A pending re-read is served before the window on both lanes. With
the look-ahead, a precharge and activation of the next bank is hidden behind
the column stream, and the tiled Type-1 sweep keeps the column lane busy (see
`Command rate`_).

All signals are in the ``clk`` domain, and the rules below count cycles
between handshakes. The handshake cycle of command X, written t(X), is the
cycle in which its valid and ready are both high.

Ports
~~~~~

The array port has three streams. A command lane uses valid and ready, and the
read return uses valid only. While a valid is low, the other fields of its
stream carry no meaning. A presented command is held with stable fields until
it is accepted. The only exceptions are an isolation and a reset, which
withdraw it (see End of a test).

.. list-table:: Array port of one channel
   :header-rows: 1
   :widths: 22 8 70

   * - Signal
     - Dir
     - Meaning
   * - ``o_row_valid``
     - out
     - Row command presented
   * - ``i_row_ready``
     - in
     - Array accepts the row command
   * - ``o_row_cmd``
     - out
     - ``ROW_ACT``, ``ROW_PRE``, ``ROW_PREA`` or ``ROW_REF``
   * - ``o_row_bank``
     - out
     - Bank of an ACT or PRE
   * - ``o_row_addr``
     - out
     - Row of an ACT
   * - ``o_col_valid``
     - out
     - Column command presented
   * - ``i_col_ready``
     - in
     - Array accepts the column command
   * - ``o_col_write``
     - out
     - 1 for a WR, 0 for a RD
   * - ``o_col_bank``
     - out
     - Bank
   * - ``o_col_addr``
     - out
     - Column word in the open row
   * - ``o_col_wdata``
     - out
     - Write data of a WR
   * - ``o_col_tag``
     - out
     - Tag of a RD
   * - ``o_col_pair``
     - out
     - First command of a back-to-back pair
   * - ``i_rd_valid``
     - in
     - Read data returned
   * - ``i_rd_data``
     - in
     - Read data
   * - ``i_rd_par``
     - in
     - One even-parity bit per byte, ``par[k] = ^data[8k+7:8k]``
   * - ``i_rd_tag``
     - in
     - Tag of the RD that the data belongs to

The scheduler and the comparator of the channel exchange the credit loop,
the re-read requests and the classing releases described below.

.. list-table:: Scheduler and comparator
   :header-rows: 1
   :widths: 22 8 70

   * - Signal
     - Dir
     - Meaning
   * - ``o_rd_issue_valid``
     - out
     - High in the cycle of each RD handshake and in no other cycle
   * - ``o_rd_issue``
     - out
     - ``rd_issue_t`` of that RD (tag, address, expected data, compare,
       ``reread_ok``, re-read flag, pattern, pc)
   * - ``i_rd_room``
     - in
     - Result space can be reserved for new reads
   * - ``i_reread_valid``, ``o_reread_ready``, ``i_reread``
     - in, out, in
     - Re-read request stream (``reread_req_t``), accepted at the RD
       handshake of the re-read
   * - ``i_release_valid``, ``i_release_addr``
     - in
     - An original read of this word has been classed
   * - ``i_drained``
     - in
     - No read is outstanding or being classed
   * - ``i_stop``
     - in
     - Comparator error, stop issuing

Timing rules
~~~~~~~~~~~~

A rule "A to B, T" means that t(B) - t(A) >= T must hold. The values come from
``i_cfg.timing`` and are read as unsigned cycle counts, and a programmed value
of 0 counts as 1. Each distance is checked against the values in force when
command B is accepted, including a distance from a command of an earlier
test. The timing registers can change only between tests, and within a test
one set of values applies.

The scheduler loads each bank timer and its tRFC timer at the handshake of the
command that starts it. Across a start it cannot rely on these timers, because
they were loaded with the values of the previous test. It therefore keeps the
start gap, the number of cycles since the last row or column handshake of the
channel, saturating at 1,023. The counter is cleared by reset and by each
handshake on either lane. The first command of a test is accepted no earlier
than the cycle in which the start gap reaches the largest of tRCD, tRP, tRAS,
tWR and tRFC of the new test (each 0 counted as 1). All distances from
commands of the previous test then meet the new values. Because the start gap
is cleared by reset, the first test after a reset also waits that long after
the end of reset. The old timers keep running as well, and a lowered value
does not shorten a distance below the old value within the cycles it still
runs. This only delays the first command, by at most 1,023 cycles. The start
gap reads 0 in the first cycle after reset and 1 in the cycle after a
handshake.

.. list-table:: Minimum distances between handshakes
   :header-rows: 1
   :widths: 30 50 20

   * - From
     - To
     - Distance
   * - ACT(b)
     - RD(b) or WR(b)
     - tRCD
   * - ACT(b)
     - PRE(b) or PREA
     - tRAS
   * - PRE(b)
     - ACT(b)
     - tRP
   * - PREA
     - ACT to any bank, or REF
     - tRP
   * - WR(b)
     - PRE(b) or PREA
     - tWR
   * - REF
     - any row or column command
     - tRFC

The bank state must also hold at each handshake:

* An ACT goes only to a precharged bank.
* A RD or WR goes only to an open bank, and addresses the row named by the
  last ACT to that bank.
* A REF is issued only while all banks are precharged.
* The two lanes can hand over commands in the same cycle only for different
  banks, and a PREA or REF is not handed over together with a column command.

PREA and REF address all banks, and their ``o_row_bank`` carries no meaning.

Lane registers and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~

All outputs of the array port come from lane registers. Each lane has one
register, which holds the presented command with all its fields, and for the
column lane also the ``rd_issue_t`` of a RD. The scheduler decides the next
command of each lane one cycle ahead. The decision is loaded when the lane
register is empty or its command is accepted in that cycle. A lane thus
still hands over one command a cycle. The window pop, the tag, the
write-hold count and the pair state change when a decision is loaded. The
bank state and the timers change at the handshake at the port, as the rules
above require.

A decision made in cycle t must be legal in cycle t + 1 and later. The
scheduler therefore checks each timer for the next cycle, and it keeps clear
of all commands still presented:

* A row command is not decided for a bank whose previous row command is still
  presented, and neither lane decides anything while a PREA or REF is
  presented.
* A column command is not decided for a bank with a presented row command.
* A PRE is not decided for a bank that the column lane presents or is about to
  load.

The scheduler does not go below a rule of the table, but it can add a cycle to
it. Two row commands to one bank are at least two cycles apart, and so are an
ACT and the first column command to its bank and a REF and the next command,
even where the programmed value is 0 or 1.

An operation accepted from the operation FIFO in cycle t is presented on the
column lane in cycle t + 2 at the earliest, once its row is open and its
timing allows. The operation FIFO adds one cycle (see `Operation FIFO`_), and
an operation written into an empty FIFO in cycle t can therefore be presented
in cycle t + 3.

Operation FIFO
~~~~~~~~~~~~~~

The 16-entry operation FIFO of each channel stores its words in a register
file behind the ``aq_ram_1r1w`` wrapper, two ``fakeregfile_64x64`` macros side
by side (a ``chan_op_t`` is 80 bits in the small build and 113 bits in the
large build). Only 16 of the 64 words of each macro are used. Two flop entries
in front of the register file form the head of the FIFO. A word written while
the register file is empty goes straight into the head and is offered to the
scheduler in the next cycle. The head is refilled from the register file one
word a cycle. The window of eight operations in the scheduler, held in flops,
provides the look-ahead of the row lane.

Refresh
~~~~~~~

A refresh is due ``tREFI`` cycles after the ``i_start`` cycle or after the
previous REF handshake. Once it is due, the scheduler finishes the command in
progress (and the second command of an open pair), presents nothing new,
issues PREA once tRAS and tWR allow, then REF after tRP. The PREA is issued
even when no bank is open. New commands follow after tRFC. A programmed
``tREFI`` of 0 disables refresh.

A refresh that falls due during a pause is owed until the pause ends, and
only one REF is owed however many intervals the pause covers. The next
interval counts from the handshake of that REF.

You can check the cadence as follows. Each REF is at least ``tREFI`` cycles
after the start or the previous REF. Each REF handshake, the first included,
comes no later than max(tREFI, tRFC) + tRAS + tWR + tRP + 8 cycles after the
start or the previous REF, plus one cycle for each cycle of that interval in
which a row or column command is presented without ready.

Refresh goes on while the scheduler drains at the end of a test and after an
abort or a bound error. It stops when the scheduler starts to close the test
(see End of a test), at the first cycle of ``i_stop`` and at the first cycle of
``i_isolate``. No REF follows any of these in the same test, even when one is
owed. The bound above therefore applies only to an interval that ends with a
REF, and an interval that contains a pause is exempt from it.

The refresh timer is 32 bits wide, kept as two 16-bit halves with a registered
carry. Note that you should program ``tREFI`` well above tRFC + tRP +
max(tRAS, tWR), because a refresh that falls due again soon after the previous
one leaves only a few cycles for operations in between.

Retention pause
~~~~~~~~~~~~~~~

An ``OPK_PAUSE`` operation with ``data[31:0]`` = N pauses the channel for
N + 1 cycles (1 to 2^32). Before it starts, all earlier operations must have
been issued, ``i_drained`` must be high and no re-read may be pending. The
scheduler then issues one PREA once tRAS and tWR allow, even when no bank is
open.

``o_pausing`` is asserted from the cycle after that PREA handshake for exactly
N + 1 cycles. No command is presented while it is asserted, and refresh is
suppressed. If a refresh is due in the first cycle after the pause, its PREA is
the first command after the pause and its REF follows before any ACT. The
pause counter is kept as two 16-bit halves with a registered carry, and it must
end correctly however often either half wraps.

Back-to-back pairs
~~~~~~~~~~~~~~~~~~

An operation with ``pair_first`` set and the operation after it form an atomic
pair. The first is presented with ``o_col_pair`` = 1 only when both commands
are legal. The scheduler therefore waits for both rows to be open, both tRCD
timers, credits for both and the write hold of both. The partner is presented
in the cycle after the handshake of the first and is held until it is
accepted.

The array must accept the partner in the cycle after it accepted the first. If
it does not, ``o_broken_pair`` pulses once in that cycle and the partner is
still issued when accepted. The first is presented only while the row lane is
idle, and the row lane presents nothing until the partner is accepted. No row
command and no re-read is handed over from t(first) to t(partner). A pair of
two RDs is not started while another RD is still presented (see Read credits).

A pair does not contain a re-read, refresh or pause. If the operation after a
``pair_first`` operation is a pause or the end marker, the first is issued
alone with ``o_col_pair`` = 0.

Tags and read return
~~~~~~~~~~~~~~~~~~~~

Each RD handshake takes the next tag. A tag has 11 bits. Bits 6 to 0 hold
the issue number of the RD within the test modulo 128, starting at 0 at each
``i_start``. Bits 10 to 7 hold the test generation, the number of
``i_start`` pulses the channel has seen since reset, modulo 16. Re-reads are
RDs and take tags too. ``o_col_tag`` carries no meaning for a WR, and the array
returns the whole 11-bit tag of the RD unchanged on ``i_rd_tag``.

A return whose generation differs from that of the current test is a stale
return of an earlier test. It is not compared, raises no error, does not count
as the return of any outstanding read and does not stop the channel. It is
counted as spurious in the counters of the current test (or, between tests, in
the counters of the test that ran last, which hold until the next
``i_start``), except in the cycles around a start given in `Start and reset`_,
and it counts as activity on the return lane for the settle rule below. Only
the generation tells a stale return apart. A return that is a multiple of 16
tests late, or that was issued before an engine reset and arrives in the test
with the same generation after it, is therefore treated like a return of the
current test. The array contract below rules out all such returns.

The array returns the data of each RD in issue order with its tag, nominally
``rd_latency`` (1 to 63) cycles after the RD handshake, and no later than
``rd_timeout`` cycles after it, or not at all. The comparator accepts a return
up to ``rd_timeout`` cycles after the handshake and counts it as late if it
comes after the nominal latency. A return whose tag is not the tag of the
oldest outstanding read, or no return by ``rd_timeout`` cycles after the
handshake, raises the read-timeout error (``CERR_READ_TIMEOUT``, or
``CERR_TAG`` for the tag) at once. That return is not compared, the comparator
asserts ``i_stop``, and all later returns of the test are counted as spurious
and discarded. A return with no read outstanding is spurious.

A return of one test should not reach the next, and the generation catches
it when it does. The channel finishes a test only when its return lane has
settled:

* after a normal end, an abort or a bound error, all RDs of the test have
  returned, because the scheduler waits for ``i_drained``,
* after isolation, all RDs accepted up to the isolation have returned and
  been compared, or have raised the read-timeout error,
* after a read-timeout or tag error, neither a RD handshake nor a return has
  been seen for ``rd_timeout`` + 1 consecutive cycles.

The analysis of the channel is finalized only then (see Finalization), and the
engine accepts no START before the analysis of all channels is finished. A
return that is still to come is then later than ``rd_timeout`` after its RD
and later than ``rd_timeout`` + 1 cycles after the last activity of the lane,
which the array contract above rules out.

Read credits
~~~~~~~~~~~~

A read is issued only when the comparator and the analyzer have reserved room
for its result. No fail is therefore lost except in the FIFO of the fail
logger, whose overflow is counted. A reservation lasts from the RD handshake
until the compare result of that read is known. The queue of the comparator
and the input FIFO of the analyzer each hold 128 entries, which sustains one
read a cycle at a latency of 63 plus the compare pipeline.

The comparator asserts ``i_rd_room`` while at least two more results can be
reserved, counting all RD handshakes before the current cycle. The scheduler
decides a new RD (a single read, a re-read or the first of a pair) only in a
cycle with ``i_rd_room`` high, and presents it in a later cycle. The RD still
presented in the cycle of that decision takes one of the two reservations and
the new RD the other. A pair of two RDs needs both. Its first is therefore
decided only while no RD is presented. The partner RD of a pair follows
without looking at ``i_rd_room``. Because a presented RD is held until
accepted, the comparator must not lower ``i_rd_room`` for any reason other
than RD handshakes. While a re-read request is pending, the scheduler decides
no original RD. A credit that the comparator grants for a waiting re-read
alone is thus spent on that re-read. An assertion in ``aq_sched`` checks this
in all simulations.

Re-reads and the write hold
~~~~~~~~~~~~~~~~~~~~~~~~~~~

When classing is enabled (``i_cfg.reread`` != 0), the comparator requests
re-reads of a failing word on ``i_reread``. A re-read is a RD with the
address of the request. Its ``rd_issue_t`` has ``reread`` = 1, ``compare`` = 1
and ``reread_ok`` = 0, and the request is accepted (``o_reread_ready``) in the
cycle of its RD handshake, when ``o_reread_issued`` also pulses. A pending
re-read goes ahead of all queued operations. It does not come between the two
commands of a pair, and it waits for a refresh in progress. The request stays
on ``i_reread`` until its RD handshake. The scheduler therefore takes no
request while a re-read is presented, and two re-reads are at least two
cycles apart.

A RD that is not a re-read is an original read. The comparator releases
each original read exactly once, in a cycle after its handshake, with
``i_release_valid`` and the address of the word, once the read is classed (its
compare passed, its last re-read was issued, or it cannot be re-read).

While classing is enabled, a WR is not presented while an original read of the
same word is between its handshake and its release. The re-reads of that word
go ahead of the held write. The scheduler tracks this in a small table of
counters indexed by a hash of bank, row and column. A write can therefore
also be held by a read of another word that shares its table entry, which
only delays the write. A read that opens a pair with a write to the same word
does not hold that write, because the pair is atomic. Note that with
classing enabled a write after a read of the same word waits for the compare
of that read, which lowers the command rate.

End of a test
~~~~~~~~~~~~~

A test ends with all banks precharged. Once the scheduler has finished the
commands of the test, it closes the test. If any bank is open, it presents
one PREA as soon as tRAS and tWR allow and no command is presented. If no
bank is open, no PREA is presented. The scheduler reports the end
(``o_ended`` or ``o_aborted``) only when no bank is open, tRP has passed
since that PREA and tRFC since the last REF. No command follows the closing
PREA in the same test. The table gives the commands that end a test, as seen
at the port.

.. list-table:: How a test ends at the port
   :header-rows: 1
   :widths: 22 18 60

   * - Cause
     - Channel state
     - Last commands of the test
   * - End marker
     - ``CH_DONE``
     - All operations before the end marker, the re-reads of all failing
       words, then the closing PREA if a bank is open
   * - Abort
     - ``CH_ABORTED``
     - The command in progress and an open pair, the re-reads of all
       failing words, then the closing PREA if a bank is open
   * - Bound error
     - ``CH_ERROR``
     - As for an abort
   * - Read-timeout or tag error (``i_stop``)
     - ``CH_ERROR``
     - The commands already presented, when they are accepted, then the
       closing PREA if a bank is open. No re-read and no pair partner follows
       the error
   * - Isolation (``i_isolate``)
     - ``CH_HUNG``
     - The presented commands are withdrawn without a handshake. No PREA
       follows, and the next test begins with one

When the end marker reaches the head of the window, the scheduler waits until
nothing is presented, no re-read is pending and ``i_drained`` is high, then
closes and asserts ``o_ended`` until the next ``i_start``.

``i_abort`` stops the scheduler at the next operation boundary. It finishes the
command in progress and an open pair, ends a pause at once, drops the window,
and accepts and discards all further operations. Re-reads are still issued so
that the comparator can class its outstanding reads. Once nothing is presented,
no re-read is pending and ``i_drained`` is high, the scheduler closes and
asserts ``o_aborted`` until the next ``i_start``. The channel engine ends a
bound error the same way, with the abort raised by the error of the
sequencer.

The scheduler takes ``i_drained`` into account only from the second cycle after
a RD handshake. The comparator must therefore lower it no later than the cycle
after each RD handshake.

``i_stop`` stops all new commands except the closing PREA, including re-reads,
the partner of an open pair and refresh. A command that is already presented
stays presented with stable fields until it is accepted. Once nothing is
presented, the scheduler closes and asserts ``o_aborted``. A port that does
not accept the presented command keeps the channel running until the
dispatcher isolates it.
A channel isolated before its closing ends reports ``CH_HUNG``, and its error
code keeps the bound or comparator error recorded first.

``i_isolate`` stops all new commands and withdraws the presented ones. If
``i_isolate`` is first high in cycle k, a command presented in cycle k can
still be accepted in cycle k, and ``o_row_valid`` and ``o_col_valid`` are low
from cycle k + 1 until the next ``i_start``. The scheduler presents no PREA
for an isolated port and asserts neither ``o_ended`` nor ``o_aborted``.
Inside the scheduler, ``i_isolate`` reaches only the lane valids, the
operation ready and the end of a test directly. The decisions see it one
cycle later. A decision made in cycle k is therefore loaded but withdrawn
together with the lane registers in cycle k + 1. It can advance the tag and the
write-hold count of the isolated test, which the next ``i_start`` clears.

``o_blocked`` is a registered flag. It is asserted in the cycle after each
cycle in which a row or column command is presented without ready, and the
dispatcher uses it to detect a hung port.

Start, reset and the next test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``i_start`` clears the scheduler. It drops the window, clears the issue number
of the tag counter, advances the tag generation, clears the write-hold table
and restarts the refresh timer. The bank state, the start gap and the bank
and tRFC timers are kept, because they follow the handshakes at the port,
which a start does not change. Nothing is presented at a start, because all
ways of ending a test leave both lanes empty. Operations are accepted from
the cycle after ``i_start``, and with ``i_start`` in cycle s no command is
presented before cycle s + 2.

If any bank is open at ``i_start``, which only an isolation leaves behind, or
if no PREA has been accepted since reset, the first command of the test is a
PREA. It is presented once tRAS, tWR, tRFC and the start gap allow, and nothing
else is decided until its handshake. An abort that comes before it does not
drop it, so the channel presents it and then closes. The first ACT follows it
by tRP or more. After an engine reset the array may hold open rows that the
scheduler does not know of. The first test after each reset therefore begins
with this PREA. The bank and tRFC timers count from reset as expired, and the
start gap counts from the end of reset. The PREA thus keeps all distances
from commands handed over before the reset.

A test leaves little for the next one at the port. The banks are all
precharged, except after an isolation, and then the PREA that opens the next
test closes them before its first ACT. Distances from commands of the earlier
test meet the values of the new test through the start gap (see `Timing
rules`_). No read of the earlier test is still due (see `Tags and read
return`_). The scrambles, the geometry and the true/complement map apply only
to the test that runs with them, because no column command goes to a row that
an earlier test opened. You can change them freely between tests. A channel
issues no REF from the end of one test to the start of the next, and the
retention of the array must cover that time.

From the first clock edge with ``rst_n`` low, all valid and ready outputs of
the scheduler are low (``o_row_valid``, ``o_col_valid``, ``o_rd_issue_valid``,
``o_op_ready``, ``o_reread_ready``), and so are all pulse and level outputs.
After reset the scheduler is idle until ``i_start``, and it presents nothing.

Finalization
~~~~~~~~~~~~

The channel engine finalizes the analyzer of the channel once the channel has
left ``CH_RUNNING`` and the comparator reports ``o_settled``. No fail record
of the test can then reach the analyzer or the logger after the finalization.
The comparator asserts ``o_settled`` in a cycle in which its return register,
its compare stage and its fail-record register are empty, and

* all RDs accepted in the test have been compared, and no word is waiting
  for re-reads, or
* the channel is isolated, all RDs accepted up to the isolation have been
  compared, and the words still waiting for re-reads have been logged, or
* a read-timeout or tag error was raised, and for the last ``rd_timeout`` + 1
  cycles there was neither a RD handshake nor a return.

A word whose re-reads cannot all be issued, because the channel was isolated,
is logged once all RDs of the test are compared. Its record carries the
class ``CLS_UNCLASSED`` and the mask of its original read, one record a cycle.
After a read-timeout or tag error nothing more is compared. The reads still
outstanding and the words still waiting for re-reads at the error are then
not logged and not analyzed. The test is incomplete, and the analyzer reports
its banks as not analyzed.

Command rate
~~~~~~~~~~~~

The command rate is measured on the tiled Type-1 sweep of 4,096 words (32 rows
in each of two banks, 64 column words, bank loop inside the row loop). The
sweep writes and reads each word once and then runs 160 patterns that each
write one class and read all words, 794,624 operations in all. Timing is
tRCD = tRP = tWR = 2 and tRAS = 4, the array is always ready and the
operation FIFO does not run dry. The figure is the share of cycles with a
column handshake, from the first column command to the last. The target is
97 % with refresh disabled.
