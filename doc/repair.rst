Repair and fuse interface
-------------------------

The repair interface keeps the repair records that are loaded into the
soft-repair chains, merges each new allocation of the analyzers into them,
loads and verifies the chains, and programs the records into the fuse
macro. Each spare row and spare column of a bank has one record
(``rep_rec_t``).

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [18]
     - valid
     - The spare is in use
   * - [17]
     - retired
     - The spare was found bad and replaced. It no longer responds.
   * - [16:0]
     - addr
     - Row address, or column word in [5:0] with [16:6] zero, as logical
       addresses of the array port

Spare index 0 to 7 names spare rows 0 to 7 and index 8 to 11 names spare
columns 0 to 3. Records are held in a RAM, one line per channel and bank.
REP_REC_DATA and REP_USED read the current records, with every merge and
retirement.
``rst_n`` clears all records to 0, and the records are then read back from
the fuses as described below.

The analyzers are seeded from the records. For each channel and bank,
``o_used`` gives the number of row records and column records with valid
set, retired or not, plus the damaged spares of each kind (see below). An
analyzer does not allocate a spare that has been used before or
that cannot hold a record.

A verdict counts as complete when its complete bit is set and it reads
repairable or unrepairable. Banks above banks_m1 and channels that are not
enabled are not checked. After an aborted or otherwise incomplete bypass
test, every bank of the channel has its complete bit at 0, also a bank found
unrepairable during the test. Both commands then end with
``REP_NOT_COMPLETE`` while that channel is enabled.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width or type
     - Meaning
   * - ``i_soft``, ``i_fuse``
     - in
     - 1
     - Command pulses from the register file
   * - ``i_test_start``
     - in
     - 1
     - Pulse one cycle before the channels of a test start. In a bypass
       test it clears MERGED, also for a START that passes its check with
       CHAN_ENABLE at 0 and starts no channel. The pulse of a
       syndrome-logging test (``i_cfg.ecc_on`` = 1) changes nothing
   * - ``o_busy``, ``o_done``, ``o_err``
     - out
     - 1, 1, ``rep_err_e``
     - ``o_busy`` is 1 from the cycle after the command pulse to the cycle
       before ``o_done``, and ``o_err`` holds the result from the cycle of
       ``o_done``. The fuse load raises neither ``o_busy`` nor ``o_done``,
       and ``o_err`` takes its result in the first cycle with
       ``o_loading`` at 0
   * - ``o_loading``
     - out
     - 1
     - The fuse records are being read back after reset
   * - ``i_verdict``
     - in
     - ``bank_verdict_t [CH][BANKS]``
     - Analyzer verdicts
   * - ``o_alloc_bank``, ``i_alloc``
     - out, in
     - ``BW``, ``bank_alloc_t [CH]``
     - Allocation read, one cycle of latency
   * - ``o_used``
     - out
     - ``bank_used_t [CH][BANKS]``
     - Spares in use, the seed of the analyzers
   * - ``o_rep_shift``, ``o_rep_update``, ``o_rep_sdo``, ``i_rep_sdi``
     - out, out, out, in
     - 1, 1, CH, CH
     - Soft-repair chains
   * - ``o_fuse_req``, ``i_fuse_ack``, ``o_fuse_write``, ``o_fuse_addr``,
       ``o_fuse_wdata``, ``i_fuse_rdata``
     - out, in, out, out, out, in
     - 1, 1, 1, ``FUSE_AW``, 32, 32
     - Fuse macro
   * - ``i_rbus``, ``o_rbus``
     - in, out
     - ``rbus_req_t``, ``rbus_rsp_t``
     - Repair window

Soft repair
~~~~~~~~~~~

A repair command works on the channels in CHAN_ENABLE and the banks up to
banks_m1 of GEOMETRY as they are when the command is accepted, whatever the
last test ran on. A channel that did not take part in the last test therefore
brings the verdicts and allocation of the last test in which it ran. Only
bypass tests count here, because a syndrome-logging test changes no verdict or
allocation (see `Syndrome-logging tests`_). CTRL.SOFT_REPAIR runs these steps:

#. The verdicts of banks 0 to banks_m1 of all enabled channels are
   checked. If any is not complete, the command ends with
   ``REP_NOT_COMPLETE`` and nothing changes.
#. Each allocation not yet merged is merged into the records (see
   `Merge`_). The interface keeps one pending flag per channel and bank. The
   start of a bypass test sets the flags of all banks of the channels it
   starts, and the merge clears the flag of each bank it merges. The merge
   takes every bank up to banks_m1 of an enabled channel whose flag is set,
   so a channel or bank left out by CHAN_ENABLE or banks_m1 is merged by the
   first later command that covers it, unless a bypass test of that channel
   came first. A bank
   whose verdict is unrepairable is not merged, its records are kept and its
   flag is cleared. One allocation is thus never merged twice.
   REP_STATUS.MERGED is set when a command finds a pending bank in reach,
   also when each such bank is unrepairable, and cleared when the channels
   of the next bypass test start. A START whose check fails and a
   syndrome-logging test leave the flags and MERGED as they are.
#. All records of all banks are shifted into the chains, the chains are
   updated, and then all records are shifted again and compared with what
   comes back.

The command ends with the first error it found, ``REP_NO_SPARE`` or
``REP_CHAIN_MISMATCH``. Without such an error it ends with
``REP_UNREPAIRABLE`` if a checked bank of an enabled channel is
unrepairable, also when nothing was left to merge, and otherwise with
``REP_OK``. REP_STATUS records where, as `Result codes`_ gives.

Let X be the cycle in which the CTRL write is performed. Counting the cycle in
which ``i_soft`` is 1, X + 1, as cycle 0, ``o_done`` is 1 in cycle
CH + 2 x BANKS x 12 x (CH + 20) + 7 when the command merges nothing
(4,619 in the small build, 13,847 in the large build), and ``o_busy`` is 1
in the cycles in between. A merge adds 1 cycle, and for each bank up to
banks_m1 another CH + 2 cycles, plus 14 for each channel merged in that bank,
less 1 when channel CH - 1 is one of them. A merge adds at most
1 + (banks_m1 + 1) x (15 x CH + 1) cycles. A command that ends in step 1
has ``o_done`` at 1 in cycle CH + 3. For either command, with ``o_done`` in
cycle F, the engine's ``o_busy`` (STATUS.BUSY) is 1 from X + 1 to X + 1 + F
and 0 from X + 2 + F.

Merge
^^^^^

The merge takes the banks 0 to banks_m1 in ascending order and, within
each bank, the enabled channels in ascending order. The allocation of bank b
is read by driving ``o_alloc_bank`` = b. The analyzers return
``bank_alloc_t`` for that bank on ``i_alloc`` one cycle later, for all
channels at once. Row addresses are taken in the order
``row_addr[0]`` to ``row_addr[rows-1]``, then columns in the order
``col_addr[0]`` to ``col_addr[cols-1]``. For each new address:

#. Each record of the same kind (row or column) that is valid, not retired
   and has this address gets retired set. Its spare was found bad, because
   the analyzer allocated a new spare for an address that was already
   repaired. This way only one spare responds to an address.
#. The new record (valid, not retired, the address) goes into the lowest spare
   of that kind whose record is not valid and that is not damaged. If there is
   none, the command ends with ``REP_NO_SPARE``.

A retired record stays valid, and its spare is not reused.

``REP_NO_SPARE`` is a consistency check. It cannot occur when the allocation
comes from analyzers seeded by the current records, as in ``aq_top``. There
each analyzer takes ``o_used`` when its channel starts a bypass test and gives
out no more spares of a kind than are free. After that, the records of the
channel change only by the merge of its own allocation, which happens at most
once, and a reset, which reloads the records, also clears the verdicts.

A command that ends with ``REP_NO_SPARE`` leaves the channel and bank of the
error with their records unchanged. The banks before it, and the channels
before it in the same bank, keep their merged records, which are not yet in
the fuses, and their pending flags are cleared. The bank of the error and
the banks after it keep their pending flags, so every later SOFT_REPAIR or
FUSE_PROGRAM merges them again from the same records and ends with
``REP_NO_SPARE`` at the same place, without shifting the chains or
accessing the fuses. The chains are not shifted, and the active repair
settings can differ from the records until a test of the channel replaces
its allocation.

Chain protocol
^^^^^^^^^^^^^^

Each channel has one chain of ``REP_CHAIN_LEN`` = banks x 12 x 19 bits
(3,648 in the large build, 1,824 in the small build). All chains shift
together, and every pass loads and compares the chains of all channels,
also those outside CHAN_ENABLE. A chain of any channel can cause
``REP_CHAIN_MISMATCH``, in a command and in the load. A chain model must
behave as follows, with ``c`` the chain and
``L`` its length:

* ``i_rep_sdi[ch]`` is ``c[L-1]`` at all times.
* At a rising ``clk`` edge with ``o_rep_shift`` = 1, ``c`` becomes
  ``{c[L-2:0], o_rep_sdo[ch]}``.
* At a rising ``clk`` edge with ``o_rep_update`` = 1, the active repair
  settings of the channel take the value of ``c``.
* ``o_rep_shift`` and ``o_rep_update`` are not both 1 in the same cycle.

After a full pass, the record of bank b and spare s is held in
``c[(12b + s) x 19 + 18 : (12b + s) x 19]``, in the bit order of the record
table. The records are sent from bank banks-1, spare 11 down to bank 0,
spare 0, and each record is sent from bit 18 down to bit 0.
``o_rep_shift`` is 1 for ``L`` cycles in each pass, and it may drop
between records while the RAM is read.

The array must apply the active settings of a bank as follows. A word
whose row has a responding spare row (valid and not retired) and whose
column has no responding spare column is served by the spare row. A word
whose column has a responding spare column and whose row has none is
served by the spare column. A word whose row and column both have one is
served by the cell where that spare row and that spare column cross, which
belongs to the main array of neither line. Any other word is served by the
main array. A spare serves the whole codeword of each word, its K check bits
included, so the check mats have no spares of their own.

The first pass loads the records. ``o_rep_update`` is then 1 for one cycle.
The second pass sends the same bits again, and at each shift the bit on
``i_rep_sdi`` must equal the bit on ``o_rep_sdo``, because it is the bit
that the first pass sent at the same step. The first difference is
recorded, and the pass is always completed. The chains end up holding
the records.
The chains are not updated after the second pass.

Fuse programming
~~~~~~~~~~~~~~~~

CTRL.FUSE_PROGRAM runs these steps:

#. The verdicts of banks 0 to banks_m1 of all enabled channels are
   checked. The command ends with ``REP_NOT_COMPLETE`` if any is not
   complete, else with ``REP_UNREPAIRABLE`` if any is unrepairable, else
   with ``REP_FUSE_TIMEOUT`` if REP_STATUS.LOAD_FAIL is 1. A refused command
   makes no fuse access.
#. Each allocation not yet merged is merged as for soft repair. The chains
   are not shifted. If merging ends with ``REP_NO_SPARE``, the command ends
   without a fuse access.
#. Each valid record that is not yet in the fuses is written to its fuse
   word, in the order channel, bank, spare, each ascending. This covers all
   channels and banks, also channels that are not enabled now and banks above
   banks_m1, whose records an earlier command merged. A record is in
   the fuses once it was loaded at reset or written by an earlier
   FUSE_PROGRAM, and it leaves that state when it is retired. Words that
   already hold their record are not written again, and the word of a
   retired spare is written again with bit 17 added.
#. The fuse words of all valid records of all channels, banks and spares are
   read back in the same order and compared with the records. This includes
   the records that were in the fuses before the command.

The command ends with ``REP_FUSE_TIMEOUT`` at once when a handshake times
out. Otherwise all words are read back, and the command ends with
``REP_FUSE_MISMATCH`` if any word differed, else with ``REP_OK``.
REP_FUSE_WORDS counts the words written by the command, each once its
acknowledge is seen. After ``REP_FUSE_MISMATCH`` it holds all
words of step 3. Each accepted FUSE_PROGRAM clears it first, also one that
ends in step 1, and SOFT_REPAIR leaves it as it is.

Counting the cycle in which ``i_fuse`` is 1, X + 1, as cycle 0, ``o_done`` is
1 in cycle CH + 3 after a refusal in step 1. Otherwise it is 1 in cycle
CH + 3 + 28 x CH x BANKS plus the cycles of the merge, as for soft repair, and
the following:

* 3 + a + h cycles for each word written or read back, with a and r as
  defined in `Fuse records at reset`_ and h the number of cycles in which the
  interface waits for ``i_fuse_ack`` to fall before it raises the request. h is
  at most r - 2, and 0 when r is 2 or less.
* 2 cycles for each channel and bank in which words are written.

A word that was written but reads back wrong in step 4 stays marked as in
the fuses. The next FUSE_PROGRAM does not write it again, reads it back and
reports ``REP_FUSE_MISMATCH`` again.

The records of one channel and bank are marked as in the fuses together,
once all new words of that bank have been written. After a timeout in
step 3, the bank being written keeps all its new records unmarked, even
those whose words were written, and the next FUSE_PROGRAM writes them again
with the same bits. A timeout leaves the records and REP_STATUS.MERGED as
they were after step 2, and ``o_fuse_req`` stays 0 until the next command.

A bank that the analyzer reported unrepairable early, during the test, also
refuses fuse programming in step 1, because its verdict stays unrepairable.
Either all checked banks pass the check or nothing is programmed.

After ``REP_FUSE_TIMEOUT`` or ``REP_FUSE_MISMATCH``, STATUS.REP_ERR and
REP_STATUS.ERR hold that code and ERROR.REPAIR_ERROR is set. Only a new
repair command changes them, and the part does not read as repaired after a
failed fuse command.

Each record has a fuse word, at ``o_fuse_addr`` = {channel, bank, spare}
with the spare in the low 4 bits. The word holds the record in [18:0] and
zero in [31:19]. A record only gains bits over time (valid, then retired),
and a word is programmed again when its spare is retired. Because the
records are read back at reset, a new record always goes to a spare whose
word was read blank, after the records already in the fuses. Damaged words
are left alone, because a record written over blown bits would read back
wrong and, after a reset, be loaded with a wrong address or not at all. A
word with the valid bit and any of bits [31:19] blown is damaged rather than
loaded for a similar reason. FUSE_PROGRAM compares all 32 bits of each word
it reads back and would report ``REP_FUSE_MISMATCH`` on it after each reset.

Fuse handshake
^^^^^^^^^^^^^^

The fuse macro is synchronous to ``clk`` and uses a four-phase handshake.
``i_fuse_ack`` and ``i_fuse_rdata`` go into a register with no logic in front
of it, and the interface acts on that register. It therefore responds to a
level of ``i_fuse_ack`` one cycle after the rising edge of ``clk`` at which
the port has it. An edge below is a rising edge of ``clk``, and a port has a
level at an edge when it is sampled there.

#. The interface waits until ``i_fuse_ack`` is 0.
#. It drives ``o_fuse_write``, ``o_fuse_addr`` and ``o_fuse_wdata`` and
   raises ``o_fuse_req`` in the same cycle. They are held while
   ``o_fuse_req`` is 1.
#. The macro raises ``i_fuse_ack`` when the word is written, or for a read
   when ``i_fuse_rdata`` is valid. The interface takes ``i_fuse_rdata`` as it
   is at the first edge at which ``i_fuse_ack`` is 1.
#. The interface lowers ``o_fuse_req``, and the macro then lowers
   ``i_fuse_ack``.

If F is the first edge at which ``i_fuse_ack`` is 1, ``o_fuse_req`` is still 1
in the cycle that begins at F and is 0 from the cycle that begins at F + 1. If
G is the first edge after F at which ``i_fuse_ack`` is 0, the next request is
raised at G + 1 at the earliest.

An engine reset can drop ``o_fuse_req`` before ``i_fuse_ack`` rises. The
macro may then finish the access, but it must raise ``i_fuse_ack`` within
1,024 cycles of the request and lower it once it sees ``o_fuse_req`` at 0.
A write cut off this way can leave any of its new bits programmed. Apart
from that case the macro does not raise ``i_fuse_ack`` without a request.

Each wait for ``i_fuse_ack`` to change is limited by FUSE_TIMEOUT, T below.
Let E be the edge at which the wait begins. For the acknowledge of step 3,
E is the edge at which ``o_fuse_req`` rises. For step 1, E is one edge before
the earliest edge at which the request can rise. During the load, after the
first word, that is the edge at which ``o_fuse_req`` falls, or one edge later
after the last word of a channel and bank. During a command it is two edges after the fall at the
earliest.

The wait ends in time if ``i_fuse_ack`` has the awaited level at any of the
edges E to E + T. The acknowledge of step 3 cannot be 1 at E, so the macro
has the T edges after E to answer, and an acknowledge first seen at E + T + 1
is too late. If the level is not seen at any of these edges, the wait times
out. ``o_fuse_req`` is then 0 from the cycle that begins at E + T + 1. A
command ends with ``REP_FUSE_TIMEOUT`` and ``o_done`` at 1 in the cycle that
begins at E + T + 2, and the load goes on as `Fuse records at reset`_ gives. A
request that times out is therefore 1 for T + 1 cycles, the same as a request
whose acknowledge comes at E + T. FUSE_TIMEOUT = 0 turns the timeout off.
The interface holds FUSE_TIMEOUT in a register of its own, so a write to it
reaches the timeout compare one cycle later than it reaches the rest of the
engine. A wait uses the value that stood in FUSE_TIMEOUT two edges earlier.

Fuse records at reset
~~~~~~~~~~~~~~~~~~~~~

Each time the engine leaves reset, the interface reads all fuse words and
loads the records it finds. A part whose fuses already hold records
therefore starts repaired, and its analyzers are seeded from those records
in the first bypass test.

#. The interface waits until ``i_fuse_ack`` has been 0 for 1,024
   cycles in a row, so that an access cut off by the reset cannot answer a
   read of the load. The load ends with ``REP_FUSE_TIMEOUT`` in the cycle
   after the 1,024th cycle of this wait in which ``i_fuse_ack`` is 1. These
   cycles are counted at the port from the first cycle after reset, in a
   row or not, and a new run of 0s does not restart the count.
#. All fuse words are read with the fuse handshake (``o_fuse_write`` = 0),
   in the order channel, bank, spare, each ascending. This includes
   channels that are not enabled and banks above banks_m1, CH x BANKS x 12
   words in all (384 in the small build, 3,072 in the large build).
#. A word with bit 18 (valid) set and bits [31:19] all 0 is loaded as
   the record of its spare, with bits [18:0] as read. This includes a
   column record with any of bits [16:6] set. A word that reads 0 leaves
   its spare free.
#. Any other word is damaged. That is a word with bit 18 clear and any
   other bit set, and a word with bit 18 set and any of bits [31:19] set.
   Its record stays 0. It goes into the chains as 0, and the spare does
   not respond. The spare counts as used in ``o_used`` and REP_USED,
   receives no record in a merge, and FUSE_PROGRAM neither writes nor
   reads back its word. REP_REC_DATA shows the spare with bit 19 set.
   The mark lasts until the next reset, which reads the word again.
#. A retired record is loaded retired. Its spare counts as used in
   ``o_used`` and is not given out again. The record goes into the chains
   with retired set, and the spare does not respond.
#. Once all words are read, all records are shifted into the chains, the
   chains are updated and the records are shifted again and compared, as
   for soft repair.

The load starts in the first cycle after reset and uses a handshake timeout of
1,024 cycles, the reset value of FUSE_TIMEOUT, whatever FUSE_TIMEOUT holds.
With a quiet macro, ``o_fuse_req`` first rises at the edge H2 + 1,026. The
wait of step 1 takes 1,025 cycles of that time, one more than its count,
because the input register holds its reset value in the first cycle after
reset, and the request rises at the end of the cycle after the wait. Let a be
the number of cycles from the edge at which ``o_fuse_req`` rises to the first
edge at which ``i_fuse_ack`` is 1, and r the number from the edge at which
``o_fuse_req`` falls to the first edge at which ``i_fuse_ack`` is 0. Each
request then rises a + r + 2 cycles after the one before. If the last request
rises at edge Z, the two chain passes and the end of the load follow, and
LOADING reads 0 from the cycle that begins at the edge
Z + a + 1 + 2 x BANKS x 12 x (CH + 20) + 7. With W = CH x BANKS x 12 words and
the same a and r for every word, LOADING is 1 for
1,026 + (W - 1) x (a + r + 2) + a + 1 + 2 x BANKS x 12 x (CH + 20) + 7 cycles
from the first cycle after reset. With a = 4 and r = 2 that is 8,710 cycles in
the small build and 39,430 in the large build.

While the load runs, REP_STATUS.BUSY and REP_STATUS.LOADING are 1 and
STATUS shows the engine idle. Commands are refused meanwhile (see `Busy state
and lock`_). Wait for REP_STATUS.LOADING to read 0 before you start a test
or a repair command.

When the load ends, LOADING falls, REP_STATUS.DONE is set and
REP_STATUS.ERR holds its result, ``REP_OK``, ``REP_FUSE_TIMEOUT`` or
``REP_CHAIN_MISMATCH``, until the first command. A load that ends with
``REP_OK`` changes nothing in STATUS, ERROR or IRQ_STATUS.

A load that ends with ``REP_FUSE_TIMEOUT`` or ``REP_CHAIN_MISMATCH`` has left
the active repair settings incomplete or unconfirmed and is therefore also
reported as a repair error. One cycle after LOADING falls, STATUS.REP_ERR
takes the result and ERROR.REPAIR_ERROR is set. IRQ_STATUS.ERROR is then set
as for any new ERROR bit, and ``o_irq`` follows IRQ_ENABLE as usual.
STATUS.REPAIR_DONE and IRQ_STATUS.REPAIR_DONE are not set, because no command
has run. STATUS.REP_ERR keeps the result until a repair command ends, and
ERROR.REPAIR_ERROR until CTRL.ERROR_CLEAR. A register access served before
LOADING falls sees neither, and an ERROR_CLEAR written during the load does
not clear an error that the load reports later. You therefore read STATUS and
ERROR, or wait for the interrupt, after LOADING has fallen.

A handshake timeout ends the reads at once, and so does the 1,024th cycle
with ``i_fuse_ack`` at 1 in step 1. The records of each channel and bank
read completely before it are kept. The other channels and banks read as
blank, without damaged marks, also the one whose words were partly read. These
records are then loaded into the chains as in the last step of the load.
The active repair settings always match the seeds of the analyzers.
REP_STATUS.ERR holds ``REP_FUSE_TIMEOUT`` and REP_STATUS.LOAD_FAIL is set
until the next reset. REP_STATUS.ERR_CHANNEL, ERR_BANK and ERR_SPARE name
the word that timed out. While LOAD_FAIL is 1, each FUSE_PROGRAM ends with
``REP_FUSE_TIMEOUT`` after the verdict check and makes no fuse access,
because a word that was not read may hold a record. It merges nothing and
leaves MERGED as it is. Soft repair is still allowed.

Result codes
~~~~~~~~~~~~

Each command and the fuse load end with one code of ``rep_err_e``, which
STATUS.REP_ERR and REP_STATUS.ERR show. REP_STATUS.ERR_CHANNEL, ERR_BANK
and ERR_SPARE show where the code arose, and they read 0 where the table
gives no place. Where several channels or banks qualify, the place is the
first in the order given.

While a command runs, REP_STATUS.ERR keeps the result of the previous
command or of the load, and DONE reads 0. From the cycle after the command
pulse LAST_FUSE shows the running command, and ERR_CHANNEL, ERR_BANK and
ERR_SPARE read 0 until the command records a place, which can be before it
ends. MERGED is 1 from cycle CH + 2 of a command that merges, with the
command pulse in cycle 0. A merge writes one line of records at a time, so
a REP_REC_DATA or REP_USED read during a merge returns the line either
before or after its merge.

.. list-table::
   :header-rows: 1
   :widths: 24 6 36 34

   * - Code
     - Value
     - Ends a command or the load when
     - Place
   * - ``REP_OK``
     - 0
     - Nothing went wrong
     -
   * - ``REP_BUSY``
     - 1
     - Not used. The register file refuses a command while the engine is
       busy (see `Control`_)
     -
   * - ``REP_NOT_COMPLETE``
     - 2
     - A checked verdict is not complete
     - Channel and bank, lowest channel first, then lowest bank
   * - ``REP_UNREPAIRABLE``
     - 3
     - A checked bank is unrepairable (FUSE_PROGRAM in step 1, SOFT_REPAIR
       when it found no other error)
     - Channel and bank, lowest channel first, then lowest bank
   * - ``REP_NO_SPARE``
     - 4
     - A merge finds no free spare for a new address (not in ``aq_top``,
       see `Merge`_)
     - Channel, bank, and the allocation entry in ERR_SPARE (k for
       ``row_addr[k]``, 8 + k for ``col_addr[k]``)
   * - ``REP_CHAIN_MISMATCH``
     - 5
     - The second chain pass reads back a bit that differs
     - The lowest channel that differs at the first differing shift of the
       second pass, and the bank and spare of the record sent at that shift.
       The records are sent from bank BANKS - 1, spare 11 downwards, so the
       highest bank and spare come first
   * - ``REP_FUSE_MISMATCH``
     - 6
     - A fuse word read back by FUSE_PROGRAM differs from its record
     - Channel, bank and spare of the first such word
   * - ``REP_FUSE_TIMEOUT``
     - 7
     - A fuse handshake times out, or FUSE_PROGRAM runs while
       REP_STATUS.LOAD_FAIL is 1
     - The word of the handshake. Channel 0, bank 0 and spare 0 for a
       timeout in the first step of the load and for a refusal after
       LOAD_FAIL
