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
withdraw it (see `End of a test`_).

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
     - Bank of an ACT or PRE, no meaning for a PREA or REF
   * - ``o_row_addr``
     - out
     - Row of an ACT, no meaning for a PRE, PREA or REF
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
     - Write data of a WR, codeword bits W - 1 to 0, no meaning for a RD
   * - ``o_col_wcheck``
     - out
     - Check field of a WR, codeword bits W + K - 1 to W, no meaning for a
       RD. The array ignores it with ECC on
   * - ``o_col_bypass``
     - out
     - ECC mode of a RD or WR, 1 for bypass and 0 for ECC on. It is the
       inverse of MODE.ECC_MODE (``i_cfg.ecc_on``) of the test on every RD
       and WR, re-reads included
   * - ``o_col_tag``
     - out
     - Tag of a RD, no meaning for a WR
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
   * - ``i_rd_check``
     - in
     - K bits. The stored check bits in bypass, the syndrome with ECC on
   * - ``i_rd_sev``
     - in
     - Severity (``sev_e``): 0 NONE, 1 CORRECTED, 2 UNCORRECTABLE,
       3 reserved. Always NONE in bypass
   * - ``i_rd_cpar``
     - in
     - Even parity over the check field and the severity,
       ``^{i_rd_check, i_rd_sev}`` (``aq_pkg::check_parity``)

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
     - ``rd_issue_t`` of that RD (tag, address, expected codeword of
       W + K bits, compare, ``reread_ok``, re-read flag, pattern, pc)
   * - ``i_rd_room``
     - in
     - High while at least two more results can be reserved, counting all RD
       handshakes before this cycle (see `Read credits`_). It must not fall
       for any reason other than RD handshakes
   * - ``i_reread_valid``, ``o_reread_ready``, ``i_reread``
     - in, out, in
     - Re-read request stream (``reread_req_t``), accepted at the RD
       handshake of the re-read
   * - ``i_release_valid``, ``i_release_addr``
     - in
     - An original read of this word has been classed
   * - ``i_drained``
     - in
     - No read is outstanding or being classed. It must be low no later than
       the cycle after each RD handshake
   * - ``i_stop``
     - in
     - Level. Comparator error, stop issuing

The scheduler takes ``i_drained`` into account only from the second cycle
after a RD handshake.

.. list-table:: Scheduler control
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_start``
     - in
     - 1
     - Pulse. Clears the scheduler for a new test
   * - ``i_tag_gen``
     - in
     - 4
     - Test generation, bits 10 to 7 of every tag
   * - ``i_abort``
     - in
     - 1
     - Pulse or level, registered. Ends the test at the next operation
       boundary
   * - ``i_isolate``
     - in
     - 1
     - Level. Withdraws the presented commands and stops the scheduler
   * - ``i_op_valid``, ``o_op_ready``, ``i_op``
     - in, out, in
     - 1, 1, ``chan_op_t``
     - Operations from the operation FIFO
   * - ``o_ended``
     - out
     - 1
     - Level. The test closed after its end marker, until the next
       ``i_start``
   * - ``o_aborted``
     - out
     - 1
     - Level. The test closed after an abort or ``i_stop``, until the next
       ``i_start``
   * - ``o_pausing``
     - out
     - 1
     - Level. A retention pause runs
   * - ``o_blocked``
     - out
     - 1
     - Level, registered. High in the cycle after each cycle in which a row
       or column command is presented without ready
   * - ``o_broken_pair``
     - out
     - 1
     - Pulse. The array did not accept a pair partner in the cycle after the
       first
   * - ``o_reread_issued``
     - out
     - 1
     - Pulse in the cycle of each re-read RD handshake

Timing rules
~~~~~~~~~~~~

A rule "A to B, T" means that t(B) - t(A) >= T must hold. The values come from
``i_cfg.timing`` and are read as unsigned cycle counts, and a programmed value
of 0 counts as 1. Each distance is checked against the values in force when
command B is accepted, including a distance from a command of an earlier
test. The timing registers can change only between tests, and within a test
one set of values applies.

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

The table is complete. The array must accept any other spacing that the
table and the bank state allow, down to one command on each lane in every
cycle. The bank state must hold at each handshake:

* An ACT goes only to a precharged bank.
* A RD or WR goes only to an open bank, and addresses the row named by the
  last ACT to that bank.
* A REF is issued only while all banks are precharged.
* The two lanes can hand over commands in the same cycle only for different
  banks, and a PREA or REF is not handed over together with a column command.

The first command of a test keeps a start gap. It is accepted no earlier than
the largest of tRCD, tRP, tRAS, tWR and tRFC of the new test (each 0 counted
as 1) after the last row or column handshake of the channel. When there has
been no handshake since reset, the gap counts from the first cycle after
reset. All distances from commands of an earlier test then meet the new
values. A timer started by an earlier command also keeps its own value, so a
lowered value does not shorten a distance below the old one. The start gap
delays the first command by at most 1,023 cycles.

Lane registers and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~

All outputs of the array port come from lane registers. Each lane has one
register, which holds the presented command with all its fields, and for the
column lane also the ``rd_issue_t`` of a RD. The column lane drives
``o_col_wdata`` and ``o_col_wcheck`` from the data and check parts of the
codeword of the operation. The scheduler decides the next command of each
lane one cycle ahead. The decision is loaded when the lane
register is empty or its command is accepted in that cycle. A lane thus
still hands over one command a cycle. The window pop, the tag, the
write-hold count and the pair state change when a decision is loaded. The
bank state and the timers change at the handshake at the port, as the rules
above require.

A decision made in cycle t must be legal in cycle t + 1 and later. The
scheduler checks each timer for the next cycle, and it keeps clear of all
commands still presented:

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
timing allows. The operation FIFO adds one cycle (see `Operation FIFO`_), so
an operation written into an empty FIFO in cycle t can be presented in cycle
t + 3.

Operation FIFO
~~~~~~~~~~~~~~

The operation FIFO of each channel holds 16 operations, the two at its head
included. An entry (``chan_op_t``) carries the whole codeword of W + K bits
and is 121 bits wide in the large build and 87 in the small one. It still fits
the two ``fakeregfile_64x64`` macros that hold the FIFO. A word written into
an empty FIFO is offered to the scheduler in the next cycle. The channel
reports room to the dispatcher in each cycle in which the FIFO holds 10
operations or fewer, so that 6 or more entries are free. The window of eight
operations in the scheduler provides the look-ahead of the row lane.

Refresh
~~~~~~~

A refresh falls due in cycle r + tREFI, where r is the cycle of ``i_start``
or of the previous REF handshake. A programmed ``tREFI`` of 0 disables
refresh. From the cycle in which it falls due, neither lane decides a new
command except the partner of an open pair. A command decided in the cycle
before is still loaded and presented. The commands presented, and the
partner, are issued when the array accepts them. The scheduler then presents
a PREA as soon as nothing is presented, no pair is open and tRAS, tWR, tRFC
and the start gap allow, even when no bank is open. The REF follows once tRP
has passed since that PREA. New commands are decided from the cycle after
the REF handshake and are accepted tRFC or more after it. A re-read requested
while the refresh is due or in progress waits until after the REF.

A refresh that falls due during a pause is owed until the pause ends, and
only one REF is owed however many intervals the pause covers (see `Retention
pause`_). The next interval counts from the handshake of that REF.

Refresh goes on while the scheduler drains at the end of a test and after an
abort or a bound error. It stops when the scheduler begins to close the test
(see `End of a test`_), a refresh that falls due in that very cycle included,
and at the first cycle of ``i_stop`` or of ``i_isolate``. No REF follows any
of these in the same test, even when one is owed.

You can check the cadence as follows. Each REF is at least ``tREFI`` cycles
after the start or the previous REF. Each REF handshake, the first included,
comes no later than max(tREFI, tRFC) + tRAS + tWR + tRP + 8 cycles after the
start or the previous REF, plus one cycle for each cycle of that interval in
which a row or column command is presented without ready. This upper bound
applies only to an interval that ends with a REF. An interval that contains
a pause is exempt from it, and so is the first interval of a test that
follows an isolation, because bank timers started in the isolated test with
its own values can still run.

Retention pause
~~~~~~~~~~~~~~~

An ``OPK_PAUSE`` operation with ``data[31:0]`` = N pauses the channel for
N + 1 cycles (1 to 2^32). The pause begins in the first cycle in which the
operation is at the head of the window, all earlier operations have been
issued, nothing is presented, no pair is open, ``i_drained`` is high, no RD
handshake took place in the cycle before, no re-read is pending and no
refresh is due or in progress. From then on no
refresh starts, and the scheduler presents one PREA as soon as tRAS, tWR,
tRFC and the start gap allow, even when no bank is open.

With that PREA accepted in cycle h, ``o_pausing`` is high from h + 1 to
h + N + 1, and nothing is presented in those cycles. The next command can be
presented in h + N + 3. A refresh owed at the end of the pause goes first. It
presents its own PREA in h + N + 4 at the earliest and its REF after tRP,
before any ACT, so one PREA never serves both the pause and a refresh.

``i_abort`` in cycle a ends a pause at once, and ``o_pausing`` is then high
no later than a + 1. A pause PREA that is presented in a + 1 is still issued,
and otherwise the pause presents none. The scheduler then closes the test
without the owed REF.

Back-to-back pairs
~~~~~~~~~~~~~~~~~~

An operation with ``pair_first`` set and the operation after it form an atomic
pair. The first is presented with ``o_col_pair`` = 1 only when both commands
are legal. The scheduler waits for both rows to be open, both tRCD
timers, credits for both and the write hold of both. The partner is presented
in the cycle after the handshake of the first and is held until it is
accepted.

The array must accept the partner in the cycle after it accepted the first. If
it does not, ``o_broken_pair`` pulses once in that cycle and the partner is
still issued when accepted. The first is presented only while the row lane is
idle, and the row lane presents nothing until the partner is accepted. No row
command and no re-read is handed over from t(first) to t(partner). A pair of
two RDs is not started while another RD is still presented (see `Read
credits`_).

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
as the return of any outstanding read and does not stop the channel, but it
counts as activity on the return lane for the settle rule below. It is
counted as spurious in the counters of the current test (or, between tests, in
the counters of the test that ran last, which hold until the next
``i_start``). A return seen in the four cycles before the ``i_start`` of the
channel or in its cycle is counted in the counters of the new test, as `Start
and reset`_ gives. Only the generation tells a stale return apart. A return
that is a multiple of 16 tests late, or that was issued before an engine reset
and arrives in the test with the same generation after it, is treated like a
return of the current test. The array contract below rules out all such returns.

The array returns the data of each RD in issue order with its tag, nominally
``rd_latency`` (1 to 63) cycles after the RD handshake, and no later than
``rd_timeout`` cycles after it, or not at all. The comparator accepts a return
up to ``rd_timeout`` cycles after the handshake and counts it as late if it
comes after the nominal latency. A return whose tag is not the tag of the
oldest outstanding read, or no return by ``rd_timeout`` cycles after the
handshake, raises the read-timeout error at once. The error code is
``CERR_READ_TIMEOUT`` (2 in CH_STATUS.ERR), or ``CERR_TAG`` (3) for the tag. That return is not compared, the comparator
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

The analysis of the channel is finalized only then (see `Finalization`_), and
the
engine accepts no START before the analysis of all channels is finished. A
return that is still to come is then later than ``rd_timeout`` after its RD
and later than ``rd_timeout`` + 1 cycles after the last activity of the lane,
which the array contract above rules out.

On-die ECC
~~~~~~~~~~

Each column word is stored as one codeword of a Hsiao SEC-DED code with W
data bits and K check bits. The large build uses the (72, 64) code and the
small build the (39, 32) code. Codeword bit b is data bit b for b < W,
and check bit k for b = W + k. `Physical model`_ gives where the check bits
are stored.

The parity-check matrix H has one column of K bits per codeword bit. Check
bit k has the unit column ``1 << k``, and data bit i has the column
``H[i]`` of the tables below, with bit k of the value in row k of the
matrix.

.. include:: ecc_code_tables.inc

With d the data bits and c the check bits, check bit k is encoded as the XOR
of the data bits i whose ``H[i]`` has bit k set. The syndrome of a stored
codeword is ``s = (XOR of H[i] for d[i] = 1) ^ c``, and it selects the data
and the severity that a read with ECC on returns.

.. list-table:: Decoding of a read with ECC on
   :header-rows: 1
   :widths: 34 36 30

   * - Syndrome s
     - Returned data
     - Severity
   * - 0
     - As stored
     - NONE (0)
   * - ``H[i]`` of data bit i
     - As stored with data bit i inverted
     - CORRECTED (1)
   * - A unit column ``1 << k`` (check bit k in error)
     - As stored
     - CORRECTED (1)
   * - Any other value
     - As stored
     - UNCORRECTABLE (2)

The engine never computes the code. In bypass it writes and expects the
check bits of the data generator like any other bit (see `True and
complement storage`_), and with ECC on it leaves encoding and decoding to
the array. Each RD and WR carries its mode on ``o_col_bypass``, and the
array acts on each command as follows.

.. list-table:: Array behaviour in each mode
   :header-rows: 1
   :widths: 10 45 45

   * - Command
     - Bypass (``o_col_bypass`` = 1)
     - ECC on (``o_col_bypass`` = 0)
   * - WR
     - Stores ``o_col_wdata`` as the data bits and ``o_col_wcheck`` as the
       check bits, unchanged
     - Stores ``o_col_wdata`` as the data bits and the check bits that the
       array encodes from them. ``o_col_wcheck`` is ignored
   * - RD
     - Returns the stored data bits on ``i_rd_data`` and the stored check
       bits on ``i_rd_check``, uncorrected, with ``i_rd_sev`` = NONE
     - Returns the decoded data on ``i_rd_data``, the syndrome of the stored
       codeword on ``i_rd_check`` and the severity on ``i_rd_sev``. An
       uncorrectable word returns its data as stored

The array never sends severity 3. The engine counts a return with severity
3 as UNCORRECTABLE and logs the raw value (see `Syndrome events`_). The
engine does not check the severity of a bypass return, which enters only
the parity below.

In both modes each return carries two kinds of parity. ``i_rd_par`` holds
one even-parity bit per byte of the W data bits on ``i_rd_data``, and
``i_rd_cpar`` the even parity of ``{i_rd_check, i_rd_sev}``. `Compare`_
gives how the comparator checks them. The ECC fields follow the lane,
handshake, tag, latency and timing rules of the other fields of their
stream.

Read credits
~~~~~~~~~~~~

A read is issued only when the comparator and the analyzer have reserved room
for its result, so no fail is lost except in the FIFO of the fail logger,
whose overflow is counted. A reservation lasts from the RD handshake until the
compare result of that read is known. The queue of the comparator and the
input FIFO of the analyzer each hold 128 entries, which sustains one read a
cycle at a latency of 63 plus the compare pipeline.

The scheduler decides a new RD (a single read, a re-read or the first of a
pair) only in a cycle with ``i_rd_room`` high, and presents it in a later
cycle. The RD still presented in the cycle of that decision takes one of the
two reservations that ``i_rd_room`` promises and the new RD the other. A pair
of two RDs needs both, so its first is decided only while no RD is
presented. The partner RD of a pair follows without looking at
``i_rd_room``. While a re-read request is pending, the scheduler decides no
original RD, so a credit that the comparator grants for a waiting re-read
alone is spent on that re-read.

Re-reads and the write hold
~~~~~~~~~~~~~~~~~~~~~~~~~~~

When classing is enabled (``i_cfg.reread`` != 0), the comparator requests
re-reads of a failing word on ``i_reread``. A re-read is a RD with the
address of the request. Its ``rd_issue_t`` has ``reread`` = 1, ``compare`` = 1
and ``reread_ok`` = 0, and the request is accepted (``o_reread_ready``) in the
cycle of its RD handshake, when ``o_reread_issued`` also pulses. A pending
re-read goes ahead of all queued operations. It does not come between the two
commands of a pair, and it waits for a refresh that is due or in progress.
The request stays on ``i_reread`` until its RD handshake, so the scheduler
takes no request while a re-read is presented, and two re-reads are at least
two cycles apart.

A RD that is not a re-read is an original read. The comparator releases
each original read exactly once, in a cycle after its handshake, with
``i_release_valid`` and the address of the word, once the read is classed (its
compare passed, its last re-read was issued, or it cannot be re-read).

While classing is enabled, a WR is held while an original read of the same
word waits for its release. The scheduler counts these reads in a table of 64
entries. The entry of a word is

.. code-block:: text

   entry = col ^ row[5:0] ^ row[11:6] ^ row[16:12] ^ bank

with each term zero-extended to 6 bits. An original RD taken from the window
adds one to its entry when it is loaded into the column lane, one cycle
before it is presented, and each ``i_release_valid`` subtracts one from the
entry of its address. A WR, alone or in a pair, is not decided while the
entry of its word is above 0. A write can thus also be held by a read of
another word with the same entry, which only delays it. The re-reads of the
word go ahead of the held write. A read that opens a pair with a write to the
same word does not hold that write, because the pair is atomic. An entry
counts up to 511, well above the 128 reads that can hold result space. Note
that with classing enabled a write after a read of the same word waits for
the compare of that read, which lowers the command rate.

End of a test
~~~~~~~~~~~~~

A test ends with all banks precharged. Once the scheduler has finished the
commands of the test, it begins to close it, in cycle b below. If a bank is
open, it presents one closing PREA as soon as tRAS, tWR, tRFC and the start
gap allow, and no earlier than b + 2. If no bank is open, no PREA is
presented. No command follows the closing PREA in the same test. ``o_ended``
or ``o_aborted`` rises in the first cycle that is at least 2 cycles after b,
at least max(tRP, 2) after the last PRE or PREA handshake and at least
max(tRFC, 2) after the last REF handshake. With a closing PREA accepted in
cycle h, that is h + max(tRP, 2).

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
       follows. The next test begins with one if a bank is open (see
       `Start, reset and the next test`_)

The channel ends in ``CH_ERROR`` whenever a bound or comparator error is
raised while it is in ``CH_RUNNING``, whether before an abort, in the same
cycle or while the abort drains. When both errors are raised in one cycle,
the comparator error is recorded. A channel isolated before its closing ends
reports ``CH_HUNG``, and its error code keeps the bound or comparator error
recorded before.

When the end marker reaches the head of the window, the scheduler waits for
cycle b, the first cycle in which nothing is presented, no pair is open, no
re-read is pending, no refresh or pause is in progress, ``i_drained`` is
high and no RD handshake took place in b or b - 1. It then closes and asserts
``o_ended`` until the next ``i_start``. An ``i_abort`` that comes before
``o_ended`` rises, up to the cycle before, turns the end into an abort. If
the marker is still waiting, the window is dropped and the test closes as
below. If closing has begun, it goes on unchanged. In both cases
``o_aborted`` rises instead of ``o_ended``.

``i_abort`` stops the scheduler at the next operation boundary. It finishes
the command in progress and an open pair, ends a pause at once, drops the
window, and accepts and discards all further operations. Re-reads are still
issued so that the comparator can class its outstanding reads. Cycle b is
then the first cycle with an empty window that meets the other conditions
above, and the scheduler closes and asserts ``o_aborted`` until the next
``i_start``. The channel engine ends a bound error the same way, with the
abort raised by the error of the sequencer.

``i_stop`` is seen by the decisions in the cycle in which it rises. With
``i_stop`` first high in cycle k, no command is decided from k on except the
closing PREA. A command decided in k - 1 or earlier is presented and stays
presented with stable fields until it is accepted, whatever it is, so a REF,
a re-read or a pair partner already decided is still issued. No other
re-read, pair partner or refresh command follows. Cycle b is the first cycle
from k on in which nothing is presented, without waiting for ``i_drained`` or
pending re-reads, and the scheduler then closes and asserts ``o_aborted``. A
port that does not accept a presented command keeps the channel running until
the dispatcher isolates it, because neither an abort nor ``i_stop`` withdraws
a presented command. With a ``hang_limit`` of 0 the channel is isolated only
after an abort reaches it (see `Hang isolation`_), and the channel and the
engine stay busy until then.

``i_isolate`` stops all new commands and withdraws the presented ones. If
``i_isolate`` is first high in cycle k, a command presented in cycle k can
still be accepted in cycle k, and ``o_row_valid`` and ``o_col_valid`` are low
from cycle k + 1 until the next ``i_start``. ``o_op_ready`` is low from cycle
k. The decisions see ``i_isolate`` one cycle later, so a decision made in
cycle k is loaded but withdrawn together with the lane registers in cycle
k + 1. It can advance the tag and the write-hold count of the isolated test,
which the next ``i_start`` clears. The scheduler presents no PREA for an
isolated port and asserts neither ``o_ended`` nor ``o_aborted``.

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

If a bank is open at ``i_start``, which only an isolation leaves behind, or
if no PREA has been accepted since reset, the first command of the test is a
PREA. It is presented once tRAS, tWR, tRFC and the start gap allow, and
nothing else is decided until its handshake. An abort that comes before it
does not drop it, so the channel presents it and then closes. The first ACT
follows it by tRP or more. This PREA also closes the rows that the array may
hold open through an engine reset, which the scheduler does not know of. The
bank and tRFC timers count from reset as expired, and the start gap counts
from the end of reset, so the PREA keeps all distances from commands handed
over before the reset.

Distances from commands of an earlier test meet the values of the new test
through the start gap (see `Timing rules`_). No read of the earlier test is
still due (see `Tags and read return`_). The scrambles, the geometry and the
true/complement map apply only to the test that runs with them, because no
column command goes to a row that an earlier test opened. You can change them
freely between tests. A channel issues no REF from the end of one test to the
start of the next, and the retention of the array must cover that time.

From the first clock edge with ``rst_n`` low, all valid and ready outputs of
the scheduler are low (``o_row_valid``, ``o_col_valid``, ``o_rd_issue_valid``,
``o_op_ready``, ``o_reread_ready``), and so are all pulse and level outputs.
After reset the scheduler is idle until ``i_start``, and it presents nothing.

Finalization
~~~~~~~~~~~~

The channel engine finalizes the analyzer of the channel with an
``i_finalize`` pulse in the first cycle in which both of these hold:

* the channel state is no longer ``CH_RUNNING``, and
* the comparator asserts ``o_settled``.

This cycle is the finalization cycle of the channel. The pulse is not
registered, so it comes in that cycle and not in the next. The finalization
cycle is at the earliest the first cycle after the last cycle in
``CH_RUNNING``, and each channel has exactly one in a test. In a
syndrome-logging test the same cycle times the end of the test, while the
analyzer keeps the results of the last bypass test (see `Syndrome-logging
tests`_). No fail record of the test reaches the analyzer or the logger from
the finalization cycle on. No syndrome event of the test leaves the
comparator from the finalization cycle on either.

The comparator asserts ``o_settled`` in a cycle in which its return register,
its compare stage, its fail-record register and its syndrome register are
empty, and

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
