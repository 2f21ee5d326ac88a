Registers and test access
-------------------------

The registers are reached through two ports. The APB4 slave runs on ``clk``,
and the IEEE 1149.1 TAP runs on TCK and passes each register access across
to ``clk`` through a request/acknowledge handshake. Both ports see the same
32-bit registers at the same byte addresses. One register engine in ``clk``
performs the accesses of both ports, one at a time. Results and status can be
read through either port at any time while ``clk`` is out of reset, through
the TAP once the crossing is ready (see `Engine reset and the TAP`_).

Register access
~~~~~~~~~~~~~~~

Addresses are byte addresses of 32-bit registers. An access whose address
has bits [1:0] other than zero, or that hits no register or window below,
is an unmapped access. It changes nothing, a read returns 0, and the access
ends with an error (PSLVERR = 1 on APB, status ERROR on the TAP). A write
to a read-only register is treated the same way. A read of a write-only
register returns 0 without an error.

The access types in the tables are:

.. list-table::
   :header-rows: 1

   * - Access
     - Meaning
   * - RO
     - Read only. Writes end with an error.
   * - RW
     - Read and write. Reads return the stored value, with unused bits 0.
   * - W1C
     - Writing 1 to a bit clears it. Writing 0 has no effect.
   * - W1P
     - Write-1 pulse. Writing 1 to a bit starts its action once. Reads return 0.
   * - WO
     - Write only. Any write starts its action once, whatever the data. Reads
       return 0.

A bit that the tables do not name reads 0 and ignores writes. A register marked
*locked* refuses writes while the engine is busy (see `Busy state and lock`_).

Read side effects
^^^^^^^^^^^^^^^^^

No register is cleared by a read. The reads in the table below change state,
and every other read, one that ends with an error included, changes
nothing. Each snapshot is shared by both ports.

.. list-table::
   :header-rows: 1

   * - Read
     - Side effect
   * - PROG_RDATA3
     - PROG_ADDR increments (see `Program window`_)
   * - BOUND_LO, GFAIL_LO
     - The upper bits are copied into the snapshot that BOUND_HI or GFAIL_HI
       returns (see `Wide counters`_)
   * - ``CH_STEPS_LO`` and every other ``_LO`` counter of a channel window
     - The upper half is copied into the snapshot of that counter, which its
       ``_HI`` register returns (see `Counters`_)
   * - ``CH_HIST_DATA``
     - Bits 47:32 of the bin are copied for ``CH_HIST_DATA_HI``, and the bin
       index in ``CH_HIST_ADDR`` advances by one
   * - ANALYZED_LO, DROPPED_LO of an analyzer window
     - The upper half is copied for ANALYZED_HI or DROPPED_HI

The start pulse of a channel, in the second cycle in which STATE reads
running, clears the counters and snapshots of its channel window, and those
of its analyzer window in a bypass test only (see `Syndrome-logging
tests`_). A ``_HI`` read after it returns 0 until the next ``_LO`` read, and a
``_LO`` read that the window takes in the cycle of the pulse returns the low
half from before the clear. The snapshots of BOUND and GFAIL are not cleared
(see `Wide counters`_).

A read that ``clk`` has already taken when a TAP reset drops its request is
still performed whole, side effect included, and one dropped before that is
not performed (see `Resets and meeting requests`_). An APB read that an engine
reset cuts off is not performed again after the reset (see `Resets and meeting
requests`_).

Indices outside the build
^^^^^^^^^^^^^^^^^^^^^^^^^

Some channel and bank fields are wider than a build needs, most of all in
the small build. An index that the build does not have is treated as
follows.

.. list-table::
   :header-rows: 1

   * - Register or field
     - Index at or above CH (channels) or the bank count (banks)
   * - CHAN_ENABLE, CHAN_ABORT, CHAN_ENDED
     - Bits CH to 31 are ignored on write and read 0
   * - GEOMETRY banks_m1
     - Only bits [BW+15:16] are stored. Higher bits are ignored and read 0
   * - Channel and analyzer windows
     - Unmapped. An access ends with an error and reads 0
   * - REP_REC_SEL
     - Bits [3:0], [11:8] and [19:16] are stored as written and read back,
       and the other bits read 0. REP_REC_DATA and REP_USED read 0 when the
       channel or bank is outside the build or the spare is above 11
   * - Analyzer ALLOC_BANK
     - Only the low BW bits are stored

Global block
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 8 54

   * - Address
     - Register
     - Access
     - Locked
     - Fields (reset value)
   * - 0x0000
     - ID
     - RO
     - no
     - [7:0] build code (0x00 large, 0x01 small), [15:8] channel count,
       [23:16] data-word width, [31:24] bank count
   * - 0x0004
     - CTRL
     - W1P
     - see `Control`_
     - [0] START, [1] ABORT, [2] ERROR_CLEAR, [3] SOFT_REPAIR,
       [4] FUSE_PROGRAM
   * - 0x0008
     - STATUS
     - RO
     - no
     - [1:0] STATE (0 idle, 1 checking, 2 running, 3 repairing), [2] BUSY,
       [3] TEST_DONE, [4] CHECK_FAIL, [5] REPAIR_DONE,
       [11:8] REP_ERR (``rep_err_e`` of the last repair command, or of
       a failed fuse load), all 0
   * - 0x000C
     - ERROR
     - RO
     - no
     - [3:0] CHK_ERR[3:0] (``chk_err_e``), [12:4] CHK_PC, [13] CHK_ERR[4],
       [16] CHECK_FAIL,
       [17] START_REFUSED, [18] WRITE_REFUSED, [19] PROG_REFUSED,
       [20] CHAN_ERROR, [21] REPAIR_ERROR, all 0
   * - 0x0010
     - IRQ_ENABLE
     - RW
     - no
     - [0] TEST_DONE, [1] CHECK_FAIL, [2] REPAIR_DONE, [3] ERROR, all 0
   * - 0x0014
     - IRQ_STATUS
     - W1C
     - no
     - Same bits as IRQ_ENABLE, all 0
   * - 0x0018
     - CHAN_ENDED
     - RO
     - no
     - [CH-1:0] 1 while CH_STATUS.STATE of the channel is done, aborted,
       error or hung (2 to 5), all 0. A bit reads 1 from the first cycle in
       which CH_STATUS.STATE reads a state other than running, before the
       analysis and the fail and syndrome logs of the channel are final
   * - 0x001C
     - CHAN_ABORT
     - W1P
     - no
     - [CH-1:0] abort this channel
   * - 0x0020
     - PROG_ADDR
     - RW
     - no
     - [8:0] instruction index (0)
   * - 0x0024 to 0x0030
     - PROG_WDATA0 to PROG_WDATA3
     - RW
     - yes
     - Instruction bits [32k+31:32k] for PROG_WDATAk (0)
   * - 0x0034 to 0x0040
     - PROG_RDATA0 to PROG_RDATA3
     - RO
     - no
     - Instruction bits [32k+31:32k] for PROG_RDATAk
   * - 0x0044
     - BOUND_LO
     - RO
     - no
     - [31:0] program bound bits [31:0] (0)
   * - 0x0048
     - BOUND_HI
     - RO
     - no
     - [15:0] program bound bits [47:32] (0)
   * - 0x004C
     - GFAIL_LO
     - RO
     - no
     - [31:0] global failing-bit count bits [31:0] (0)
   * - 0x0050
     - GFAIL_HI
     - RO
     - no
     - [31:0] global failing-bit count bits [63:32] (0)
   * - 0x0054
     - VERSION
     - RO
     - no
     - [7:0] minor release number, [15:8] major release number (release
       1.1 reads 0x0000_0101)

Control
^^^^^^^

Within one write, the CTRL bits act in a fixed order. ERROR_CLEAR clears the
ERROR register first, ABORT is then passed to the dispatcher, and at most one
command (START, SOFT_REPAIR or FUSE_PROGRAM) is taken last.

- ABORT and ERROR_CLEAR are always allowed. A write with ABORT set ignores
  any command bit in the same write, without an error.
- A write without ABORT and with more than one command bit set takes none
  of them, sets ERROR.WRITE_REFUSED alone and ends with an error, whether
  or not the engine is busy or the fuse load runs.
- START while busy, or while the fuse records are read back after reset, is
  refused and sets ERROR.START_REFUSED. SOFT_REPAIR or FUSE_PROGRAM in
  either case is refused and sets ERROR.WRITE_REFUSED. A refused command
  ends with an error, and ERROR_CLEAR in the same write still acts. A
  command performed in a cycle in which REP_STATUS.LOADING is 1 is refused,
  and one performed in the first cycle with LOADING at 0 is taken.
- An accepted START clears STATUS.TEST_DONE and STATUS.CHECK_FAIL, leaves
  STATUS.REPAIR_DONE as it is and starts the program checker. STATE reads
  checking, and the two bits read 0, from the cycle after the write is
  performed (see `APB4 port`_). ERROR and IRQ_STATUS are not cleared. If
  the checker passes the program, STATE changes to running and the enabled
  channels start in the next cycle. If it fails, STATE returns to idle and, in
  the same cycle, STATUS.CHECK_FAIL and ERROR.CHECK_FAIL are set and
  ERROR.CHK_ERR and ERROR.CHK_PC record the error code and the failing
  instruction index. Until the channels start, CH_STATUS and CHAN_ENDED
  show the previous test. A channel of the test reads ``CH_RUNNING`` from
  the third cycle in which STATE reads running.
- A START with CHAN_ENABLE at 0 runs the check as usual. If the program
  passes, STATE reads running for three cycles, and the test then ends with
  TEST_DONE set and no command at any array port.
- ABORT while the checker runs, up to and including the cycle in which the
  check ends, takes effect when the check ends. If the program passes, the
  channels start and are aborted in the next cycle, and they end as
  aborted. If it fails, the ABORT has no further effect, and the next test
  is not aborted by it.
- An accepted SOFT_REPAIR or FUSE_PROGRAM clears STATUS.REPAIR_DONE and
  starts the repair command (see `Soft repair`_ and `Fuse programming`_).
  STATE reads repairing, and REPAIR_DONE reads 0, from the cycle after the
  write is performed. STATUS.REP_ERR keeps the previous result until the
  command ends.
  When it ends, STATUS.REPAIR_DONE is set and STATUS.REP_ERR holds its
  result. A result other than ``REP_OK`` also sets ERROR.REPAIR_ERROR.
- A fuse load after reset that fails is reported as `Fuse records at
  reset`_ gives.

CHAN_ABORT aborts the channels whose bits are 1, and is always allowed. A
channel that has already ended keeps its state. An ABORT or CHAN_ABORT
performed in any cycle in which STATE reads running reaches the channels after
their start, and each channel that is still running then ends as aborted,
with two exceptions. A channel that raises a bound or comparator error while
it runs ends as error (see the table below). A channel whose port stays
blocked is still isolated and ends as hung (see `Hang isolation`_). With
HANG at 0 it is isolated 4096 blocked cycles after the abort reaches it, and
HANG keeps reading 0. The
outcome of an abort that meets the end of a channel is given under `Resets and
meeting requests`_.

The engine has no soft reset, and CTRL has no reset bit. Only ``rst_n``
resets the engine. An abort stops a running test and leaves the engine as
follows.

.. list-table::
   :header-rows: 1

   * - Part
     - After an aborted test
   * - Array
     - All banks of an aborted channel precharged by the closing PREA (see
       `End of a test`_). An isolated channel is not touched.
   * - Channel state
     - ``CH_ABORTED``, or ``CH_ERROR`` when a bound or comparator error is
       raised at any time while the channel runs, also after the abort has
       reached it and in the cycle in which its scheduler reports the end.
       CH_STATUS.ERR then holds the first such error, the comparator error
       when both come in one cycle, and ERROR.CHAN_ERROR is set. A channel
       whose port stays blocked ends as ``CH_HUNG`` in either case, and
       CH_STATUS.ERR keeps an error raised before its isolation
   * - Counters, fail and syndrome FIFOs and histograms
     - Kept until the channel starts again
   * - Analyzer
     - After a bypass test, verdicts not complete, except banks found
       unrepairable during the test (see `Verdicts`_). SOFT_REPAIR and
       FUSE_PROGRAM then end with ``REP_NOT_COMPLETE``. A syndrome-logging
       test leaves the analyzer as the last bypass test left it
   * - Configuration, CHAN_ENABLE and program store
     - Unchanged
   * - STATUS, ERROR and IRQ_STATUS
     - TEST_DONE and IRQ_STATUS.TEST_DONE set once every channel of the
       test has finished, as for a test that is not aborted. The abort itself
       sets no ERROR bit
   * - ABORT or CHAN_ABORT while idle, during a repair command or during the
       fuse load, and CHAN_ABORT while the checker runs
     - No effect

Status, errors and interrupt
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

STATUS.TEST_DONE is set when the dispatcher reports that every channel of the
test has ended, in any state, and that each of these channels has finished.
A channel of a bypass test has finished once its analyzer has finished its
final allocation, and a channel of a syndrome-logging test once its return
lane has settled (see `Syndrome-logging tests`_). The channels of the test
are those set in CHAN_ENABLE when START is accepted, and no other channel
holds up the end. The report comes in the last cycle of the running state.
From the next cycle on, the first with ``o_busy`` at 0, STATE reads idle and
STATUS.TEST_DONE and IRQ_STATUS.TEST_DONE read 1. In the same way, the end of
a repair command sets STATUS.REPAIR_DONE, STATUS.REP_ERR and
IRQ_STATUS.REPAIR_DONE, and a failed check sets STATUS.CHECK_FAIL,
ERROR.CHECK_FAIL and IRQ_STATUS.CHECK_FAIL, so that they read 1 from the first
cycle with ``o_busy`` at 0.

The results of a test are final in the first cycle with ``o_busy`` at 0. This
holds for STATUS, ERROR, IRQ_STATUS, CHAN_ENDED, the counters, fail and
syndrome FIFOs and histograms of the channel windows, and the verdicts and
allocations of the analyzer windows. A read performed in that cycle or later
returns final values, a window read included, because the windows are final
before the cycle that the read samples. There are two exceptions. In the large
build GFAIL can take one cycle more (see `Wide counters`_), and the counters
of read returns that arrive after the test go on counting (see `Tags and read
return`_). After a repair command, the repair window is final one cycle before
``o_busy`` falls (see `Repair window`_).

Every status, error and interrupt bit is set at the end of one cycle, the
event cycle of the bit, and reads 1 from the next cycle on. A clear performed
in the event cycle loses against the event, and one performed in a later
cycle clears the bit (see `Resets and meeting requests`_).

.. list-table::
   :header-rows: 1

   * - Bits
     - Event cycle
   * - TEST_DONE, CHECK_FAIL and REPAIR_DONE of STATUS and IRQ_STATUS,
       STATUS.REP_ERR, ERROR.CHECK_FAIL, and ERROR.REPAIR_ERROR of a repair
       command
     - The last cycle with ``o_busy`` at 1
   * - ERROR.START_REFUSED, WRITE_REFUSED and PROG_REFUSED
     - The cycle in which the refused write is performed
   * - ERROR.CHAN_ERROR
     - The first cycle in which CH_STATUS.STATE of the channel reads error
       or hung. CHAN_ENDED reads 1 from that cycle and ERROR.CHAN_ERROR from
       the next
   * - ERROR.REPAIR_ERROR and STATUS.REP_ERR of the fuse load after reset
     - The first cycle in which the repair interface shows LOADING at 0
   * - IRQ_STATUS.ERROR
     - The event cycle of the ERROR bit that sets it, so that both bits read
       1 from the same cycle

ERROR holds sticky bits. A bit is set by its event and cleared only by
CTRL.ERROR_CLEAR or reset. CHK_ERR and CHK_PC are overwritten by each failed
check. A passing check leaves them as they are, and after a pass they still
show the last failure until you clear them. `Checking`_ gives the
trigger and reported pc of each code, and `Error order`_ the code reported
when several apply. CHK_ERR is 5 bits wide. Its bit 4 is placed in
ERROR[13] so that CHK_PC keeps its place, and you read the code as
``ERROR[3:0] | (ERROR[13] << 4)``. CHAN_ERROR is set when a channel of the
test leaves the running state as error or hung (CH_STATUS.STATE 4 or 5).
REPAIR_ERROR is set when a repair command or the fuse load after reset ends
with a result other than ``REP_OK``.

An IRQ_STATUS bit is set by its event whatever IRQ_ENABLE holds. TEST_DONE is
set with STATUS.TEST_DONE, CHECK_FAIL when a check fails, REPAIR_DONE when a
repair command ends, and ERROR in the cycle in which any of ERROR[21:16] goes
from 0 to 1. A bit is cleared only by writing 1 to it or by reset, and
CTRL.ERROR_CLEAR leaves IRQ_STATUS as it is. ``o_irq`` is 1 while any bit of
IRQ_STATUS AND IRQ_ENABLE is 1, one cycle after that condition.

Program window
^^^^^^^^^^^^^^

The program store has no reset and is not initialized at power-up, so a word
reads undefined data until it is written, and the checker must not reach a
word that was never written. A reset keeps the words.

You load one 128-bit instruction by writing PROG_WDATA0 to PROG_WDATA2 and
then PROG_WDATA3. Writing PROG_WDATA3 writes the instruction
{PROG_WDATA3, PROG_WDATA2, PROG_WDATA1, PROG_WDATA0} into the program store
at PROG_ADDR and then increments PROG_ADDR.

A read of PROG_RDATAk reads the instruction at PROG_ADDR from the
program store and returns its bits [32k+31:32k]. Reading PROG_RDATA3 then
increments PROG_ADDR. PROG_ADDR wraps from 511 to 0.

Because PROG_ADDR is not locked, you can read the program back during a
test. A program access taken by the register engine in cycle T asks the
program store from T + 2 on. The store serves it in the first such cycle in
which the checker does not ask for it, ahead of the channels' fetches. A
write is performed in the cycle in which it is served, and a read is
answered three cycles after it is served (PREADY on APB). Outside a check,
during a test too, a write is therefore performed in T + 2 and a read is
answered in T + 5. The fetches of all channels wait for that one cycle, and
the round-robin order of independent mode is kept. The checker goes first,
then the register engine, then the fetches. During a test only reads reach
the store, and two of them are at least five cycles apart, so the fetches
lose at most one cycle in five to them. During a check the
checker asks for the store in every cycle of its scan, except while it
computes the bound products of an element, an ``OPC_LOOP_END`` or
``OPC_END`` (see `Bound arithmetic`_), and it never asks in more than 512
consecutive cycles. A read taken during a check is therefore answered by
T + 517 at the latest.

The four PROG_WDATA registers are locked, and a refused write to any of them
sets ERROR.PROG_REFUSED and leaves PROG_ADDR unchanged. A refused write does
not wait for the program store. It is performed in the cycle after the
register engine takes it, as a register write is (PREADY in S + 4 on APB
without waits).

Wide counters
^^^^^^^^^^^^^

BOUND and GFAIL are read as LO then HI. Reading LO returns bits [31:0] and, in
the same cycle, copies the upper bits into a snapshot that HI returns until
the next read of LO. Each wide counter has one snapshot, which both ports
share. Both halves come from the cycle in which LO is read, so LO and HI
always form one value. Reset clears both snapshots, so HI reads 0 until the
first LO read, and neither START nor the start of the channels clears them.
BOUND holds the bound that the checker found for the program checked last. It
reads 0 from the second cycle after an accepted START is performed, counts up
while the check runs, keeps the bound when the check passes and reads 0 after
a failed check. A read during the check returns a partial sum, which you
should not rely on.

GFAIL is the global failing-bit count of the dispatcher (see `Global failing-bit
counter`_). It reads 0 from the second cycle in which STATE reads running,
the cycle in which the channels get their start pulse. A GFAIL_LO read
performed in the first cycle with STATE at running, or earlier, returns the
count of the previous test in both halves. At the end of the test GFAIL
equals the sum of CH_FAIL_BITS over the channels of the test. A GFAIL_LO read
performed in the second cycle with ``o_busy`` at 0 or later returns that final
sum, and in the small build so does one performed in the first such cycle. An
APB read whose setup cycle is in or after the first cycle with ``o_busy`` at
0 is performed later than that, and so is any read made after you have seen
STATUS.BUSY at 0.

Configuration block
~~~~~~~~~~~~~~~~~~~

The configuration registers drive the ``cfg_t`` of the engine directly. All
are RW and locked. Unused bits read as 0. The checker, not the register file,
rejects values outside the build.

.. list-table::
   :header-rows: 1
   :widths: 10 16 40 34

   * - Address
     - Register
     - Fields
     - Reset value
   * - 0x0080
     - MODE
     - [0] lockstep, [1] folded array, [2] ECC_MODE (0 bypass, 1 syndrome
       logging with the on-die ECC on), [7:4] re-read count R (0 turns
       classing off), [11:8] row-bin shift
     - 0
   * - 0x0084
     - CHAN_ENABLE
     - [CH-1:0] channel enable
     - all ones
   * - 0x0088
     - GEOMETRY
     - [4:0] row_bits (1 to 17), [10:8] col_bits (0 to 6),
       [BW+15:16] banks_m1
     - row_bits 17, col_bits 6, banks_m1 = bank count - 1
   * - 0x008C
     - ROW_PERM0
     - row_perm entries 0 to 5, entry i in [5i+4:5i]
     - identity (entry i = i)
   * - 0x0090
     - ROW_PERM1
     - row_perm entries 6 to 11, entry 6+i in [5i+4:5i]
     - identity
   * - 0x0094
     - ROW_PERM2
     - row_perm entries 12 to 16, entry 12+i in [5i+4:5i]
     - identity
   * - 0x0098
     - ROW_XOR
     - [16:0] row XOR mask
     - 0
   * - 0x009C
     - COL_SCRAMBLE
     - col_perm entries 0 to 5, entry i in [3i+2:3i], [29:24] col_xor
     - identity, col_xor 0
   * - 0x00A0
     - TC_ROW
     - [16:0] tc.row_mask
     - 0
   * - 0x00A4
     - TC_COL
     - [5:0] tc.col_mask, [16] tc.invert, and tc.bit_mask in [14:8] in the
       large build and in [13:8] in the small build, where bit 14 reads 0
       and ignores writes
     - 0
   * - 0x00A8
     - TIMING0
     - [5:0] tRCD, [13:8] tRP, [21:16] tRAS, [29:24] tWR
     - 2, 2, 4, 2
   * - 0x00AC
     - TIMING1
     - [9:0] tRFC
     - 8
   * - 0x00B0
     - REFRESH
     - [31:0] tREFI (0 turns refresh off)
     - 0
   * - 0x00B4
     - READ
     - [5:0] rd_latency (1 to 63 in use, 0 makes every return late, see Logging), [27:16] rd_timeout
     - 8, 255
   * - 0x00B8
     - HANG
     - [19:0] hang_limit
     - 4096
   * - 0x00BC
     - FUSE_TIMEOUT
     - [15:0] fuse handshake timeout in cycles
     - 1024

Row permutation entry i names the logical row bit that becomes physical row
bit i, and column permutation entry i does the same for column bits.

Windows
~~~~~~~

The windows below are forwarded over the internal register bus, one bus
per window and channel. Their registers are described with their units.

.. list-table::
   :header-rows: 1

   * - Addresses
     - Window
     - Documented in
   * - 0x0100 to 0x01FF
     - Repair window
     - `Repair window`_ below
   * - 0x1000 + ch x 0x100, ch < CH
     - Channel window of channel ch
     - Register window of `Response comparator and fail logger`_
   * - 0x2000 + ch x 0x100, ch < CH
     - Analyzer window of channel ch
     - Register window of `Redundancy analyzer`_

A window answers each access with ready, error and read data. Its error
becomes PSLVERR on APB and status ERROR on the TAP. The register engine raises
``valid`` two cycles after it takes the access in cycle T, in T + 2 (S + 3 on
APB without waits). A window reads or writes a register in the first cycle in
which it sees the access, T + 2, and answers in the next cycle, T + 3, in
which the access is performed. A read returns the value of T + 2, and a write
takes effect at the end of T + 2, one cycle before it is performed. PREADY
follows in S + 6 on APB. CH_HIST_DATA and REP_REC_DATA reads answer later, as
their sections give. If ``ready`` has not come in the 256 cycles with
``valid`` high, the access ends in the last of them with an error and read
data 0, and ``valid`` falls. Every window of this design answers within the
bound that its section gives, so no access times out. A partial APB write
(PSTRB other than 0xF) to a window is not forwarded and ends with an error.

On the internal bus, the register file raises ``valid`` with ``write``,
``addr`` (the offset inside the window) and ``wdata``, and holds them until
the cycle in which the window returns ``ready``. ``rdata`` and ``err`` are
taken in that cycle. ``ready`` may come in the same cycle as ``valid`` or
later. ``valid`` is low for at least one cycle between two accesses. Window
writes are not locked by the register file.

Repair window
^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 64

   * - Offset
     - Register
     - Access
     - Fields (reset value)
   * - 0x00
     - REP_STATUS
     - RO
     - [3:0] ERR (``rep_err_e`` of the last command, or of the fuse load
       at reset until the first command), [4] BUSY (a command or the fuse
       load runs), [5] DONE, [6] LAST_FUSE (last command was
       FUSE_PROGRAM), [7] MERGED, [15:8] ERR_CHANNEL, [23:16] ERR_BANK,
       [27:24] ERR_SPARE, [28] LOADING (fuse records are being read back),
       [29] LOAD_FAIL (the fuse load at reset timed out), all 0 but BUSY
       and LOADING, which reset to 1
   * - 0x04
     - REP_REC_SEL
     - RW
     - [3:0] spare (0 to 7 rows, 8 to 11 columns), [11:8] bank,
       [19:16] channel (0)
   * - 0x08
     - REP_REC_DATA
     - RO
     - Loaded record selected by REP_REC_SEL: [16:0] address, [17] retired,
       [18] valid, [19] damaged (see `Fuse records at reset`_)
   * - 0x0C
     - REP_USED
     - RO
     - Spares in use in the selected channel and bank, damaged spares
       included: [3:0] rows, [10:8] columns
   * - 0x10
     - REP_FUSE_WORDS
     - RO
     - [15:0] fuse words written by the last FUSE_PROGRAM (0)

Other offsets end with an error. REP_REC_DATA waits for a free cycle of the
record RAM. A REP_REC_DATA read taken by the register engine in cycle T is
answered by the window in T + 5 while the RAM is free (PREADY in S + 8 on
APB). During a repair command or the fuse load after reset it waits at most
CH cycles more, because the soft-repair chains read one record of every
channel in CH consecutive cycles. It is therefore answered by T + 5 + CH at
the latest, and PREADY is 1 by S + 8 + CH (S + 24 in the large build).

After reset, LOADING and BUSY stay 1 until the fuse records have been read
back, and then DONE is set (see `Fuse records at reset`_). From then on the
records, REP_USED and the analyzers' seeds hold what was read from the
fuses.

A repair command changes REP_STATUS as follows, with X the cycle in which
the CTRL write is performed.

.. list-table::
   :header-rows: 1

   * - Cycles
     - REP_STATUS
   * - X + 1
     - As before the command. STATUS.BUSY already reads 1
   * - X + 2 until the command ends
     - BUSY 1, DONE 0, LAST_FUSE set for FUSE_PROGRAM and cleared for
       SOFT_REPAIR. ERR keeps the result of the previous command or of the
       fuse load. ERR_CHANNEL, ERR_BANK and ERR_SPARE read 0 from X + 2 and
       then take the place of each error as it is found, so they can
       change more than once. The place of an unrepairable bank in
       SOFT_REPAIR comes with the result. MERGED reads 1 from the first cycle of the merge if the
       command merges, and keeps its value otherwise
   * - From the last cycle with the engine's ``o_busy`` (STATUS.BUSY) at 1,
       X + 1 + F with ``o_done`` of the repair interface in cycle F of
       `Soft repair`_ or `Fuse programming`_
     - BUSY 0, DONE 1, and ERR and the places hold the result of the command

REP_USED and REP_REC_DATA change while the command merges or stores lines,
and REP_FUSE_WORDS reads 0 from X + 2 for FUSE_PROGRAM and then counts the
words written. All three are final from the last cycle with the engine's
``o_busy`` at 1, one cycle before STATUS shows the end of the command.

Busy state and lock
~~~~~~~~~~~~~~~~~~~

The engine is in one of four states, shown in STATUS.STATE.

.. list-table::
   :header-rows: 1

   * - State
     - Entered
     - Left
   * - idle
     - reset, end of any other state
     -
   * - checking
     - accepted START
     - check failed (to idle) or passed (to running)
   * - running
     - check passed
     - all channels of the test have ended and finished (see `Status,
       errors and interrupt`_)
   * - repairing
     - accepted SOFT_REPAIR or FUSE_PROGRAM
     - the repair command ends

STATUS.BUSY is 1 whenever STATE is not idle, and ``o_busy`` is the same
signal with no delay. While the engine is busy, these writes are refused:

- the configuration registers (0x0080 to 0x00BC), which set
  ERROR.WRITE_REFUSED,
- PROG_WDATA0 to PROG_WDATA3, which set ERROR.PROG_REFUSED,
- START, SOFT_REPAIR and FUSE_PROGRAM, as listed under `Control`_.

A refused write leaves the register unchanged and ends with an error
(PSLVERR = 1 on APB, status ERROR on the TAP). The lock is the same for both
ports. ABORT, CHAN_ABORT, ERROR_CLEAR, the IRQ registers, PROG_ADDR, the
windows and all reads are always allowed.

After each engine reset the repair interface reads the fuse records back
(REP_STATUS.LOADING = 1). The engine stays idle and unlocked meanwhile, and
you can configure it and load a program. Only START, SOFT_REPAIR and
FUSE_PROGRAM are refused until LOADING falls. A refused START sets
ERROR.START_REFUSED, a refused SOFT_REPAIR or FUSE_PROGRAM sets
ERROR.WRITE_REFUSED, and the write ends with an error (see `Control`_). No
access waits for the load, except that a REP_REC_DATA read can wait for the
record RAM as `Repair window`_ gives.

APB4 port
~~~~~~~~~

The APB4 slave takes PSEL, PENABLE, PWRITE, PADDR, PWDATA, PSTRB and PPROT.
PPROT is ignored. The slave captures the transfer in its setup phase (cycle
S), and the register engine takes it in the first access-phase cycle S + 1
if no other access is in progress. An access is performed in the cycle in
which a global or configuration register is read or written (S + 2 at the
earliest), the program store takes the write or returns the read data, or a
window answers. PREADY is 1 two cycles after the access is performed. A
transfer therefore has at least three wait states, and its earliest PREADY
cycle is S + 4. A write takes effect at the end of the cycle in which it is
performed, two cycles before PREADY, and a window write one cycle earlier
(see `Windows`_). Further wait states come from another access in progress,
the program store and the windows. PRDATA and PSLVERR are valid in the cycle
in which PREADY is 1, and PRDATA is 0 for writes. PREADY is 1 only in that
last cycle of each transfer, and PREADY, PSLVERR and PRDATA are 0 in every
other cycle, with PSEL low included.

PSTRB selects byte lanes. A partial write to an RW register merges the
enabled lanes into the stored value. For W1C and W1P registers the bits of
disabled lanes count as 0. A partial write to PROG_WDATA3 merges first and
then writes the merged instruction. Partial writes to windows are refused
as described above.

While ``clk`` is in reset, PREADY is 0. A transfer set up in reset or after
it is served normally and reads reset values. A transfer that the slave took
before a reset and that the reset cut off ends with PSLVERR = 1 and is not
performed again (see `Resets and meeting requests`_).

Test access port
~~~~~~~~~~~~~~~~

The TAP has the sixteen-state controller of IEEE 1149.1 and a 4-bit instruction
register, with the instructions listed below. It has no boundary-scan
register and provides neither SAMPLE/PRELOAD nor EXTEST. ``i_trst_n`` resets
the TAP controller asynchronously, also with TCK stopped, and the TAP leaves
reset on the second rising TCK edge after ``i_trst_n`` rises. TMS is first
acted on at the third edge, which moves the controller out of
Test-Logic-Reset when TMS is 0. While
``i_trst_n`` is low, ``o_tdo`` and ``o_tdo_en`` are 0 and the overrun and
in-flight flags read 0. Test-Logic-Reset selects IDCODE. TDI and TMS are
sampled on the rising edge of TCK, and TDO changes on the falling edge.
``o_tdo_en`` is 1 in Shift-IR and Shift-DR, and ``o_tdo`` carries no
meaning while ``o_tdo_en`` is 0. Capture-IR loads 0b0001. All data
registers shift least significant bit first.

.. list-table::
   :header-rows: 1

   * - Code
     - Instruction
     - Data register
   * - 0x1
     - IDCODE
     - 32 bits, captures the IDCODE parameter of ``aq_top``
       (default 0x0A91C0DF)
   * - 0x8
     - REG_ACCESS
     - 50 bits, register access
   * - 0x9
     - STATUS
     - 32 bits, status capture
   * - 0xF and all other codes
     - BYPASS
     - 1 bit, captures 0

REG_ACCESS
^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Bits
     - Shifted in (acts at Update-DR)
     - Loaded at Capture-DR
   * - [1:0]
     - OP: 0 none, 1 read, 2 write, 3 clear overrun
     - STATUS of the last access
   * - [33:2]
     - Write data
     - Read data of the last access (0 after a write, an error or a
       NOT_READY answer)
   * - [49:34]
     - Address
     - Address of the last access

The access status codes are:

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - DONE
     - The last access completed without error
   * - 1
     - ERROR
     - The last access completed with an error (the APB port would have
       returned PSLVERR = 1 for it)
   * - 2
     - NOT_READY
     - The access was not performed because ``clk`` was in reset, or it met
       a ``clk`` reset and was performed at most once
   * - 3
     - BUSY
     - An access is in flight, or the overrun flag is set

Update-DR acts on the 50 bits that the register holds, however many bits were
shifted. With OP read or write it starts the access if no access is in flight
at that Update-DR. If one is in flight, the new access is dropped and the
overrun flag is set. While the overrun flag is set, new accesses are dropped.
OP 3 clears the overrun flag, and so does Test-Logic-Reset. OP 3 is not an
access, so it is never dropped and never sets the overrun flag. The address
field takes the address of a started access at its Update-DR, and the data
field then reads 0 until the access completes, so an access in flight
captures BUSY with its own address and data 0. An access refused with
NOT_READY shows its own address and data 0. A dropped access leaves both
fields as they were. A TAP write always
writes all four bytes. An access is served as an APB access is, whatever the
engine state, so reads are always answered and a locked write while busy ends
with status ERROR.

You poll by shifting OP 0 until the captured status is no longer BUSY. Let U
be the rising TCK edge at which the request rises, which is the edge that
leaves Update-DR unless the previous acknowledge is still high or the hold
after a NOT_READY answer runs (see `Engine reset and the TAP`_), and let X be
the ``clk`` cycle in which the access is performed. The acknowledge rises at
the edge that begins X + 2, and T1 is the first rising TCK edge after it. The
TAP takes the result at T3, so a Capture-DR at T4 or later captures it, and
one at T3 or earlier captures BUSY. Within the setup time of the synchronizer
at T1, each of these edges is one later. An access to a global or
configuration register that does not wait is performed in X = c + 4, with c
the ``clk`` cycle in which U falls, or in c + 5 within the setup time of the
request synchronizer. T4 is then the fourth or fifth rising TCK edge after U
in every case. A Capture-DR at the fifth edge after U or later therefore
captures its result, and one at the third edge or earlier captures BUSY. After
``i_trst_n`` is released the captured status is DONE with data and address 0
until the first access starts.

A full 50-bit scan takes at least 54 TCK cycles from one Update-DR to the
next, which is 216 ``clk`` cycles at the shortest TCK period. An access to a
global or configuration register that does not wait is complete within five
TCK cycles of its Update-DR, so such scans overrun only when the access in
flight waits longer. This happens for a PROG_RDATA read during a check, for a
window that answers late, and for a TAP access that waits behind an APB access
of one of these kinds. A scan that shifts fewer bits reaches Update-DR sooner
and acts on the bits it captured, so its OP can start an access as well.

STATUS instruction
^^^^^^^^^^^^^^^^^^

Capture-DR loads the following. Update-DR does nothing. Bits [7:4] come
from ``clk`` flops through separate two-stage synchronizers and are not
sampled together. Bit [4] comes from the ready flop of the crossing. Bits
[7:5] come from a flop that follows STATUS.BUSY, ``o_irq`` and
STATUS.TEST_DONE one ``clk`` cycle late. Let e be the rising ``clk`` edge at
which such a flop changes, and T1 the first rising TCK edge after e. A
Capture-DR at T3 or later captures the new value, and one at T2 or earlier the
old one. Within the setup time of the synchronizer at T1, the new value is
captured from T4.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [1:0]
     - Status of the last access, as in REG_ACCESS
   * - [2]
     - An access is in flight
   * - [3]
     - Overrun flag
   * - [4]
     - ``clk`` is out of reset and the crossing is ready
   * - [5]
     - Engine busy (STATUS.BUSY)
   * - [6]
     - Interrupt (``o_irq``)
   * - [7]
     - STATUS.TEST_DONE
   * - [15:8]
     - Build code
   * - [31:16]
     - 0

Resets and meeting requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The crossing is a four-phase request/acknowledge handshake. TCK raises the
request with the access held in registers that no reset clears. ``clk``
takes the access when it sees the request, performs it and raises the
acknowledge with the result. The request and acknowledge then fall in turn.
A request is taken only on its rising edge as seen by ``clk``, and no reset
of either side raises the request. A reset therefore cannot start an access.
The crossing assumes that the TCK period is at least four ``clk`` periods.

Let c be the ``clk`` cycle in which the rising TCK edge that raises the
request falls. The synchronizer first samples the request at the edge that
ends cycle c, and the access is presented to the register engine from cycle
c + 3 on. A TCK edge that falls within the setup time of the synchronizer
before the end of cycle c is presented one cycle later. The register engine
takes a presented access in the first cycle in which no other access is in
progress, as it takes an APB access, which is presented in S + 1 (see `APB4
port`_).

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - ``i_trst_n`` alone, in mid-test
     - The TAP resets. The test keeps running, and all results and
       registers are kept, ECC_MODE and the syndrome FIFOs and counters
       included.
   * - ``i_trst_n`` during a TAP access
     - The request rises at the rising TCK edge that leaves Update-DR if the
       acknowledge of the previous access has already been seen low, and at a
       later rising edge otherwise. If the request is still high at the edge
       that ends cycle c, ``clk`` has taken the access, and it is completed
       whole and its result discarded. If ``i_trst_n`` drops it before that
       edge, the access is not performed, and within the setup time of that edge
       either can happen. REG_ACCESS then captures DONE with address and data 0
       and keeps no record of the access. To tell whether a write was performed,
       read the target back through APB with a transfer whose setup cycle is
       c + 4 or later. That transfer is performed after the TAP access,
       however long the TAP access waits. A new TAP request that rises while
       such an access is still being performed is presented after that
       access has completed.
   * - Test-Logic-Reset reached through TMS during a TAP access
     - The access goes on and completes, and REG_ACCESS captures its result
       as usual once an instruction scan has selected REG_ACCESS again.
       Test-Logic-Reset only selects IDCODE and clears the overrun flag.
   * - ``rst_n`` alone, with TCK running or stopped
     - The engine and all registers reset. ECC_MODE returns to bypass, and
       the syndrome FIFOs and counters are cleared. The array, repair and fuse
       outputs are idle (valids, requests, shift, update and serial data
       outputs low), and APB holds PREADY low until the engine leaves
       reset. The TAP keeps working. A new access
       returns NOT_READY without being performed until ``clk`` is out of
       reset and STATUS bit [4] is 1.
   * - ``rst_n`` during a TAP access
     - The access is performed at most once, and never after the reset. It
       answers with its own result or with NOT_READY, as `Engine reset and the
       TAP`_ gives.
   * - ``rst_n`` during an APB transfer
     - A transfer whose PREADY cycle begins at L1 or earlier completes
       normally, with its read data. The slave takes a transfer at the edge
       that ends its setup cycle, if that edge is L1 or earlier. A transfer
       taken so and whose PREADY cycle would begin at L2 or later is cut
       off. PREADY stays 0 during the reset, and the slave ends the transfer
       with PSLVERR = 1 and PRDATA 0 in the cycle that begins at H3,
       without performing it again. An access takes effect if the edge that
       ends the cycle in which it is performed is L1 or earlier, and not
       otherwise. For a window access the edge that counts is the one before,
       which ends the cycle in which the window takes the access. A cut-off
       transfer therefore took effect if its PREADY cycle would have begun at
       L2, or at L3 for a window access, and not if it would have begun later.
       Only the program store and what the engine did at its ports keep a
       trace of it after the reset (the store keeps its words, and a reset
       does not undo the port activity of a START or a repair command that
       had begun). A transfer whose setup cycle ends at L2 or later was not
       taken, and it is served normally after the reset (next row).
   * - First access after ``rst_n``
     - APB is served normally in the first cycle, the one that begins at
       H2. A transfer that was not taken before the reset, set up in
       reset or in that cycle, is taken at H3 and served as one whose
       setup cycle S begins at H2, so its PREADY cycle begins at H6 at
       the earliest. A TAP access is served once the crossing is ready,
       as `Engine reset and the TAP`_ gives.
   * - ``rst_n`` and ``i_trst_n`` together or overlapping
     - Both sides reset, and no access is left in flight. A new access is
       answered NOT_READY without being performed until STATUS bit [4] is
       1.
   * - First access after ``i_trst_n``
     - The TAP is first moved from Test-Logic-Reset through a REG_ACCESS
       scan to Update-DR, and the access is then performed normally. The
       synchronizers of the TAP show the ``clk`` side again from the fifth
       rising TCK edge after ``i_trst_n`` rises, which is earlier than any
       Update-DR of that scan can be reached.
   * - APB and TAP accesses that meet
     - The register engine performs the accesses in the order in which they are
       presented, and an APB access presented in the same cycle as a TAP access
       goes first. The APB access therefore goes first if it is presented in
       cycle c + 3 or earlier (setup cycle S <= c + 2), and second if it is
       presented in c + 4 or later. When the TCK edge falls within the
       setup time of the synchronizer, the TAP access is presented in c + 4,
       and both bounds move one cycle later. An access that waits, from
       either port, is taken in X + 2, where X is the cycle in which the
       access ahead of it is performed. For an APB access ahead this is its
       PREADY cycle, and for a TAP access ahead it is the cycle that its
       acknowledge begins. A TAP access waits for at most one APB access,
       and an APB access that waits behind a TAP access is taken before any
       further TAP access. An access in progress always completes
       before the next one begins, however long it waits.
   * - SOFT_REPAIR or FUSE_PROGRAM performed in the first cycle with
       LOADING at 0 after a fuse load that failed
     - Both act. The load error is reported as usual, so ERROR.REPAIR_ERROR
       and STATUS.REP_ERR take it from the next cycle, and REP_STATUS.ERR
       keeps it while the command runs. At the end of the command
       STATUS.REP_ERR and REP_STATUS take the result of the command, and
       ERROR.REPAIR_ERROR stays set until ERROR_CLEAR
   * - START and a program or configuration write by the other port in the
       same cycle
     - Performed in the order above. If START goes first, the write is
       refused (ERROR.PROG_REFUSED for a program word, ERROR.WRITE_REFUSED
       for a configuration register, MODE with its ECC_MODE included). If
       the write goes first, the checker reads the new instruction and the
       test runs with the new configuration.
   * - START, SOFT_REPAIR, FUSE_PROGRAM or a locked write while busy or
       during the fuse load
     - Refused as `Control`_ and `Busy state and lock`_ give. A register
       access while a repair command runs is served with that lock. A MODE
       write while busy, ECC_MODE included, sets ERROR.WRITE_REFUSED and
       leaves MODE as it was. A test thus runs in one mode from its START
       to its end.
   * - ABORT or CHAN_ABORT as a channel ends
     - The test ends normally either way. Let P be the PREADY cycle of the
       APB write and h the handshake cycle of the closing PREA. The
       channel ends aborted (CH_STATUS.STATE = 3) if P <= h + max(0, tRP - 2)
       and done (STATE = 2) if P is later. CHAN_ENDED reads 1 in both cases.
       A channel that has already left the running state keeps its state.
   * - CTRL.ERROR_CLEAR, or a write of 1 to an IRQ_STATUS bit, in the event
       cycle of the same bit (see `Status, errors and interrupt`_, and a
       write occupies the cycle in which it is performed, see `APB4 port`_)
     - The event wins and the bit reads 1. This includes a refusal by the
       same CTRL write. A clear performed in the next cycle, which for
       TEST_DONE, CHECK_FAIL and REPAIR_DONE is the first cycle with
       ``o_busy`` at 0, clears the bit. A bit that was already 1 is not a
       new error and does not set IRQ_STATUS.ERROR again. A
       failed check in that cycle writes its CHK_ERR and CHK_PC.
   * - CH_FIFO_POP taken by the logger in the cycle in which a record
       reaches a full fail FIFO, or CH_SYN_POP taken in the cycle in which a
       syndrome event reaches a full syndrome FIFO
     - The head entry is removed and the new entry is dropped. The dropped
       counter of that FIFO (CH_DROPPED or CH_SYN_DROPPED) increments and its
       overflow flag is set.
   * - Start of a channel while you read the head registers of its fail or
       syndrome FIFO
     - The start empties both FIFOs. A head read that the logger takes in
       the cycle of the start pulse or earlier returns the old entry, and a
       later one returns 0, or an entry of the new test once one has
       arrived. The old entry is lost, as the start clears it anyway. Read
       the FIFOs of a test before you start the next one, and do not start
       one from the other port meanwhile.
   * - ABORT, CHAN_ABORT, a bound error or an isolation that meets a return
       with a severity other than NONE in a syndrome-logging test
     - The return gives its syndrome event when it is compared, under the
       rules that decide a fail record of that return. The reads outstanding
       at an abort or a bound error are still compared, and so are those
       accepted up to an isolation, and they give their events. A return that
       comes after a comparator error gives none.
   * - Several channels of a test end in error or hung
     - Each channel sets ERROR.CHAN_ERROR in its own event cycle, and
       IRQ_STATUS.ERROR with it if CHAN_ERROR was 0. A clear performed after the
       event cycle of one channel and before that of another is followed by both
       bits set again. A clear performed after the last of them leaves both at 0
       until the next error. ERROR has one bit for all channels, so it shows
       neither how many channels ended in error nor whether they ended in the
       same cycle, and channels given the same stimulus need not end in the same
       cycle. Read CH_STATUS in each channel window for the state and error
       code.
   * - Fails of several channels in one cycle
     - All are added to GFAIL, as `Global failing-bit counter`_ gives.

The closing PREA marks the end of a channel at the port. A channel closes
without one only when no bank is open at its end, which happens when a refresh
or a pause comes after its last column command, and its end is then not
visible at the ports. For such a test, let q be the handshake cycle of its
last command (the REF, or the PREA of the pause). The channel ends aborted if
P <= q, and done if its CHAN_ENDED bit already reads 1 in cycle P. For a P
between the two, the specification leaves the state free. With REFRESH = 0 and
a program whose last operation is a RD or WR, each test closes with a PREA.
Time an abort at this boundary through APB, because the ports do not show the
``clk`` cycle in which a TAP write is performed.

Engine reset and the TAP
^^^^^^^^^^^^^^^^^^^^^^^^

When ``rst_n`` meets a TAP access, the access is performed at most once, and
not after the reset. It takes effect if the edge that ends its perform cycle,
or the cycle before for a window access, is L1 or earlier, as on APB. Let X
be the cycle in which ``clk`` performed it.
Its acknowledge rises at the edge that begins cycle X + 2, the cycle in which
an APB access would have its PREADY, and falls at L2 together with STATUS bit
[4]. Let T1 be the first rising TCK edge after the edge that begins X + 2. The
access answers with its own result (DONE or ERROR, with its read data) if T1
comes before L2, and NOT_READY otherwise, also when it was performed. Within
the setup time of L2 either can happen. An access that was not performed, and
one during which TCK stops from the edge that begins X + 2 until L2, therefore
answer NOT_READY. The held result changes only when ``clk`` answers a new
request, never at the reset, so the TAP never captures a result that is being
changed. After a raised request is answered NOT_READY, the next access waits
two more TCK cycles (shown as BUSY) before its request is raised, to avoid
taking an acknowledge sent before the reset as its answer. All registers then
hold their reset values, and a performed write leaves a trace only outside
them. A PROG_WDATA3 write stays in the program store, which a reset does not
clear, and you read the instruction back to tell. A START can have run on the
array, a SOFT_REPAIR can have changed the active repair settings until the
fuse load replaces them, and a FUSE_PROGRAM can have written fuse words, which
the fuse load reads back into the records.

After the reset the crossing is ready again from H6, the fourth edge after H2,
if the synchronized TAP request is low then. A request still high at H6 is not
taken, because the reset may have met it. The crossing then waits until the
TAP has dropped that request, which the TAP does once it sees the acknowledge
or the crossing not ready, at the third rising TCK edge after L2 at the
latest. The crossing is ready from the edge after the one at which the
synchronized request is low. A request dropped for the crossing not ready is
answered NOT_READY and is not performed. Let R be the edge from which the
crossing is ready and T1 the first rising TCK edge after R. STATUS bit [4]
reads 1 in a Capture-DR at T3 or later, and a TAP access whose Update-DR is
left at T3 or later is served normally. One that leaves Update-DR while the
TAP still sees the crossing not ready, at T2 at the latest, is answered
NOT_READY without being performed. Within the setup time of the synchronizer
at T1, both bounds are one edge later. With the request low at H6, T3 is the
fourth rising TCK edge after H2 at the latest, and the fifth within the setup
time. With a request still high at H6, R is the third ``clk`` edge after the
TCK edge at which the TAP drops the request, and the fourth within the setup
time.
