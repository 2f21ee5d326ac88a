Response comparator and fail logger
-----------------------------------

Each channel checks its read returns in the response comparator
(``aq_cmp``) and keeps a fail log in the fail logger (``aq_log``). The
comparator holds each outstanding read in a queue of 128 entries in issue
order, compares each return with the expected data of the oldest read, classes
failing words by re-reading them, and sends one fail record per failing word to
the logger and to the redundancy analyzer. With ECC on it also reports a
syndrome event for each compared original read that the array returns as
corrected or uncorrectable. The logger counts fails and events in 64-bit
counters, keeps the records in a fail FIFO and the syndrome events in a
syndrome FIFO of 64 entries each, and counts failing words per column and
per row bin in two histograms. You read all of it
through the channel register window.

All signals are in the ``clk`` domain. A cycle number such as p refers to the
cycle in which a signal is seen at the comparator or logger ports.

Ports
~~~~~

.. list-table:: Comparator ports
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Direction
     - Width or type
     - Meaning
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - ``rd_latency``, ``rd_timeout``, ``reread`` and ``ecc_on`` are used
   * - ``i_start``, ``i_isolate``
     - in
     - 1, 1
     - Start of the channel's test, and its isolation (pulses)
   * - ``i_rd_issue_valid``, ``i_rd_issue``
     - in
     - 1, ``rd_issue_t``
     - A RD in its issue cycle
   * - ``o_rd_room``
     - out
     - 1
     - Read credit (level)
   * - ``i_ana_level``
     - in
     - 8
     - ``o_level`` of the analyzer
   * - ``i_rd_valid``, ``i_rd_data``, ``i_rd_par``, ``i_rd_tag``
     - in
     - 1, ``DATA_W``, ``DATA_W`` / 8, 11
     - Read return of the array port
   * - ``i_rd_check``, ``i_rd_sev``, ``i_rd_cpar``
     - in
     - ``ECC_K``, ``sev_e``, 1
     - ECC fields of the read return
   * - ``o_reread_valid``, ``i_reread_ready``, ``o_reread``
     - out, in, out
     - 1, 1, ``reread_req_t``
     - Re-read request handshake
   * - ``o_release_valid``, ``o_release_addr``
     - out
     - 1, ``word_addr_t``
     - Release of an original read (pulse)
   * - ``o_drained``, ``o_settled``
     - out
     - 1, 1
     - Levels, see `Release and drain`_
   * - ``o_fail_valid``, ``o_fail``
     - out
     - 1, ``fail_rec_t``
     - Fail record (pulse)
   * - ``o_evt``
     - out
     - ``chan_evt_t``
     - Event pulses
   * - ``o_syn_valid``, ``o_syn``
     - out
     - 1, ``syn_evt_t``
     - Syndrome event (pulse)
   * - ``o_stop``, ``o_err``
     - out
     - 1, ``ch_err_e``
     - Error stop (level until the next start) and its code
   * - ``o_discard``
     - out
     - 9
     - Reads discarded in this cycle

.. list-table:: Logger ports
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Direction
     - Width or type
     - Meaning
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - ``row_bin_shift`` is used
   * - ``i_start``
     - in
     - 1
     - Start of the channel's test (pulse)
   * - ``i_fail_valid``, ``i_fail``, ``i_evt``
     - in
     - 1, ``fail_rec_t``, ``chan_evt_t``
     - Records and events of the comparator, with ``broken_pair`` of the
       scheduler
   * - ``i_syn_valid``, ``i_syn``
     - in
     - 1, ``syn_evt_t``
     - Syndrome events of the comparator
   * - ``i_state``, ``i_err``, ``i_isolated``
     - in
     - ``ch_state_e``, ``ch_err_e``, 1
     - Channel state, error code and isolated flag for ``CH_STATUS``
   * - ``i_steps``
     - in
     - 48
     - Step count of the sequencer
   * - ``i_discard``
     - in
     - 9
     - ``o_discard`` of the comparator
   * - ``i_rbus``, ``o_rbus``
     - in, out
     - ``rbus_req_t``, ``rbus_rsp_t``
     - Channel register window

Compare
~~~~~~~

The scheduler pushes each RD into the comparator with ``i_rd_issue_valid`` in
the cycle of its column handshake (the issue cycle). The array returns the
reads in issue order, and the comparator checks each return against the oldest
outstanding read, the head of the queue. A read is outstanding from the cycle
after its issue cycle until its return is accepted.

The queue is held in two ``fakeregfile_128x64`` macros. An entry holds the
address, the W expected data bits, the compare fields, pattern, pc and issue
cycle of a read, 124 bits in the large build and 91 in the small one. The K
expected check bits of each read are held beside it in a 128 x K flop array,
written and read at the same addresses as the queue, because they would take
the large entry past two register-file words. The queues of the words in
classing and of the re-read requests carry the mask and the expected
codeword of W + K bits and keep their register files.

The queue does not store tags. The issue number of the head is counted modulo
128 from ``i_start``, which is the numbering that the scheduler gives each RD
in bits 6 to 0 of the tag. The comparator keeps a separate test generation,
which reset clears and each ``i_start`` advances by one modulo 16, as the
scheduler of the channel does. A return in port cycle p whose tag bits 10 to 7
differ from the generation is stale. It is not compared, raises no error, is
not the return of any read (re-reads included) and is counted as spurious. Any
other return in port cycle p is accepted when the queue holds an outstanding
read, its tag bits 6 to 0 equal the issue number of the head, and its age (p
minus the issue cycle of the head) is at most ``i_cfg.rd_timeout``. An
accepted return with an age above ``i_cfg.rd_latency`` is late. A return
earlier than the latency is accepted like one on time. The checker does not
check the READ register, and its edge values act as follows. A ``rd_latency``
of 0 makes each accepted return late. The read-timeout error is raised in port
cycle i + ``rd_timeout`` + 1 for the head read issued in cycle i whose return
has not been accepted by then. A ``rd_timeout`` of 0 therefore raises it one
cycle after the first RD, and a ``rd_timeout`` below ``rd_latency`` raises it
at the first RD whose return comes at the latency.

Each accepted return is checked for parity in both modes (see `On-die
ECC`_). A return with a wrong byte-parity bit on ``i_rd_par``, a wrong
``i_rd_cpar``, or both, has one parity error, whatever the number of wrong
bits. A parity error does not suppress the compare.

An accepted return of an original read (``reread`` = 0) with ``compare`` = 1 is
compared bit by bit with the expected codeword of the read, in the mode of
the test. The miscompare mask has W + K bits, bit b for codeword bit b, and
the read fails when the mask is not zero. The popcount is the number of ones
in the mask.

.. list-table:: Compare in each mode
   :header-rows: 1
   :widths: 16 34 50

   * - Mode
     - Compared bits
     - Miscompare mask
   * - Bypass
     - All W + K bits of ``{i_rd_check, i_rd_data}``
     - ``{i_rd_check, i_rd_data} ^ expected``
   * - ECC on
     - The W data bits of ``i_rd_data``
     - ``i_rd_data ^ expected[W-1:0]`` in bits W - 1 to 0, and 0 in the
       check-bit part

The severity is not compared in either mode. ``i_cfg.ecc_on`` selects the
mode and must not change while a test runs, which the lock of MODE ensures
in the engine. A miscompare with ECC on gives a fail record and is classed by
re-reads as in bypass. An original read with ``compare`` = 0 is a dummy
read. It is not compared and produces no
record. A re-read (``reread`` = 1) is always compared, whatever its
``compare`` and ``reread_ok`` fields say, and it does not count as a new
miscompare.

The results of a return in port cycle p (record, events, syndrome event and
release) are presented in cycle p + 3, its report cycle. The compare takes two pipeline
stages after an input register, because the 72-bit compare and popcount do not
fit one cycle at 480 MHz.

Classing
~~~~~~~~

The re-read count R is ``i_cfg.reread`` (0 to 15). It must not change while a
test runs. A failing original read is handled as follows.

.. list-table:: Failing original read
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Result
   * - R = 0
     - Record with class ``CLS_NONE`` in its report cycle
   * - R > 0, ``reread_ok`` = 0
     - Record with class ``CLS_UNCLASSED`` in its report cycle. Such a read
       opens an atomic pair with a write and is not re-read.
   * - R > 0, ``reread_ok`` = 1
     - R re-read requests, then one record with class ``CLS_STABLE`` or
       ``CLS_INTERMITTENT``

In the last case the word enters classing. The comparator presents R requests
on ``o_reread`` (``reread_req_t``) with the address, expected data, pattern
and pc of the word, one after the other. A request is accepted in a cycle with
``o_reread_valid`` and ``i_reread_ready`` both high, which is the RD handshake
of the re-read. Words in classing are served in the order in which they
failed, and all requests of one word are made before the first request of the
next. A word's first request is presented in its report cycle if every
request of the earlier words has been accepted before that cycle and no
classing release waits (see `Release and drain`_). Otherwise it is presented
in the first later cycle for which both hold.

Re-read returns are matched to words in the same order, R returns per word.
Each re-read return is compared with the expected codeword in the mode of the
test, and its mask is compared with the mask of the original read. When the
R-th re-read of a word returns, the word is classed ``CLS_STABLE`` if all
re-read masks equal the original mask, and ``CLS_INTERMITTENT`` otherwise, and
its record is presented in the report cycle of that R-th return. The record
carries the mask, popcount and parity flag of the original read.

Records and events
~~~~~~~~~~~~~~~~~~

A record (``fail_rec_t`` on ``o_fail`` with ``o_fail_valid``) is presented once
for each failing original read, at most one per cycle.

.. list-table:: Record fields
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``bank``, ``row``, ``col``
     - Address of the read as presented at the array port (logical row and
       column word)
   * - ``mask``
     - Miscompare mask of the original read, W + K bits
   * - ``popcount``
     - Failing bits in ``mask`` (at most 72, or 39 in the small build)
   * - ``pattern``, ``pc``
     - From the ``rd_issue_t`` of the read
   * - ``fclass``
     - ``CLS_NONE`` (0), ``CLS_STABLE`` (1), ``CLS_INTERMITTENT`` (2) or
       ``CLS_UNCLASSED`` (3)
   * - ``parity_err``
     - The return of the original read had a parity error

The event pulses on ``o_evt`` are presented in the report cycle of the return
that causes them. Several kinds can be high in one cycle, and each is high for
one cycle per event.

.. list-table:: Events
   :header-rows: 1
   :widths: 25 75

   * - Event
     - Pulse
   * - ``parity_err``
     - Each accepted return with a parity error (original, dummy or re-read)
   * - ``late``
     - Each late accepted return
   * - ``spurious``
     - Each return that is not accepted and does not raise an error
   * - ``reread``
     - Each accepted re-read return
   * - ``intermittent``
     - With each record of class ``CLS_INTERMITTENT``
   * - ``broken_pair``
     - Always 0 here. The channel passes ``o_broken_pair`` of the scheduler
       to the logger in the same cycle, where it counts like an event
       presented in that cycle

Syndrome events
~~~~~~~~~~~~~~~

In a syndrome-logging test (``i_cfg.ecc_on`` = 1) the comparator reports
the corrections of the array. Each original read with ``compare`` = 1 whose
return the comparator accepts and compares, and whose severity is not NONE,
gives one syndrome event (``syn_evt_t`` on ``o_syn`` with ``o_syn_valid``).
Late returns and returns with a parity error give their events too. The
event is presented in the report cycle of the return, whether the read fails
or not, and a failing read gives both a record and an event. At most one
event is presented in a cycle.

Re-reads, dummy reads, stale and spurious returns, the return that raises
``CERR_TAG`` and reads that time out give no event. Whether the return of
an original read with ``compare`` = 1 is compared, and so gives its event, is
decided by the rules that decide its fail record (see `Resets and meeting
requests`_ for an abort or an isolation). A bypass test gives no event,
whatever ``i_rd_sev`` carries.

.. list-table:: Syndrome event fields
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - ``bank``, ``row``, ``col``
     - Address of the read as presented at the array port
   * - ``severity``
     - ``i_rd_sev`` as returned (1, 2 or 3)
   * - ``syndrome``
     - ``i_rd_check`` of the return, K bits
   * - ``parity_err``
     - The return had a parity error
   * - ``pattern``, ``pc``
     - From the ``rd_issue_t`` of the read

An event is 55 bits wide in the large build and 53 in the small one.

Errors and stop
~~~~~~~~~~~~~~~

Two conditions stop the comparator. A return in port cycle p that is not
stale and whose tag bits 6 to 0 are not the issue number of the head, while a
read is outstanding and the head has not timed out, raises ``CERR_TAG``. That
return is not compared and not counted. If the head
is outstanding and its age in port cycle p is above ``i_cfg.rd_timeout``, the
timeout raises ``CERR_READ_TIMEOUT`` in that cycle whether or not a return
arrives, and such a return is counted as spurious. ``o_stop`` and ``o_err``
are asserted from cycle p + 2 until the next ``i_start``. ``o_err`` reads
``CERR_NONE`` (0) before, and ``CERR_READ_TIMEOUT`` (2) or ``CERR_TAG`` (3)
after, the codes of CH_STATUS.ERR.

Every return from port cycle p + 1 on is spurious and discarded, nothing more
is compared, and no new re-read request is presented. A request already
presented stays presented until it is accepted. Returns accepted before the
error are completed and reported as usual, but words in classing that still
wait for re-read returns produce no record. From cycle p + 2, ``o_drained`` is
high and ``o_rd_room`` is low.

A return in a cycle when no read is outstanding, and no error is pending, is
spurious and does not stop the channel.

Discarded reads
^^^^^^^^^^^^^^^

The original reads that an error leaves without a result are counted as
discarded. After a read-timeout or tag error raised in port cycle p, these
are:

* each original read, dummy reads included, issued up to cycle p + 1 whose
  return was not accepted before the error,
* each word in classing that will produce no record, including a word that
  enters classing from a return accepted before the error,
* each original read whose RD handshake comes in cycle p + 2 or later.

Each original read of a test ends in one of three ways. It is released in
its report cycle without a record (a passing or dummy read), it produces a
record, or it is discarded. Re-reads are not counted, because their word
is counted once.

``o_discard`` (9 bits) carries the number of reads discarded in a cycle and
is 0 otherwise. The reads outstanding and the words in classing are presented
together in cycle p + 3, and an original read accepted in cycle p + 2 or
later adds one in the cycle after its handshake. An isolation without an
error discards nothing, because its words in classing are logged unclassed.

Release and drain
~~~~~~~~~~~~~~~~~

The comparator releases each original read at most once, with
``o_release_valid`` and its address on ``o_release_addr``, so that the
scheduler can stop holding writes to that word. A read whose return is not
accepted before an error is not released. A word in classing whose R-th
request is not accepted before an error or an isolation is not released
either, also when the isolation logs it unclassed.

.. list-table:: Release of an original read
   :header-rows: 1
   :widths: 40 60

   * - Read
     - Release
   * - Dummy read, passing read, or failing read with R = 0 or ``reread_ok`` = 0
     - In its report cycle
   * - Failing read in classing
     - In the cycle after its R-th request is accepted

Only one release fits in a cycle. When the release of a word in classing meets
a release from a report cycle, the report wins and the classing release waits
for the next cycle without one. While it waits, no new re-read request is
presented.

``o_drained`` is high when no read is outstanding, no return is in the compare
pipeline, no word is in classing and no release is waiting. It is low in the
cycle after each RD handshake.

``o_settled`` tells the channel engine when it can finalize the analyzer, and
``i_isolate`` makes the comparator log the words left in classing by an
isolation. Both follow the rules of `Finalization`_. The words are logged
oldest first, one a cycle, from the first cycle after ``i_isolate`` in which
no read is outstanding and no return is in the compare pipeline. Each record
is presented in the cycle after its word leaves classing.

Read credit
~~~~~~~~~~~

A read is issued only with credit (``o_rd_room``). The queue therefore does not
overflow, and each record finds room in the input FIFO of the analyzer. Each
original read holds a reservation from its issue cycle until its report cycle,
or for a word in classing until the report cycle of its record. A re-read holds
no reservation, because its word already holds one.

``o_rd_room`` is low from reset until the first ``i_start``. After that it is
high in cycle c + 1 when, counting all events of cycle c, all of the following
hold:

* the comparator has not stopped,
* Q + 2 <= 128, with Q the reads issued up to cycle c whose returns have not
  been accepted in a port cycle before c,
* N + L + F + 2 <= 128 or ``o_reread_valid`` is high in cycle c + 1, with N
  the reservations held in cycle c + 1, L the analyzer level ``i_ana_level``
  in cycle c, and F = 1 if a record is presented in cycle c.

The margin of two covers a pair, whose partner is issued without credit. The
analyzer must count a record in its level from the cycle after
``o_fail_valid``. The bypass for a waiting re-read request keeps classing from
locking up when all reservations belong to words that wait for their
re-reads. The scheduler must spend a credit seen only through the bypass on
the pending re-read and not on a new read.

A passing read holds its reservation for the latency plus four cycles, and
its queue entry for the latency plus one cycle. At the largest latency (63) a
credit is reused after 67 cycles, and 128 reservations sustain one read a
cycle while the analyzer keeps pace.

Start and reset
~~~~~~~~~~~~~~~

``i_start`` clears the queue, classing, the pipeline, the credit and the
error, and advances the generation. The issue numbers of the new test start
at 0. With s the cycle of ``i_start``, a return seen at the port in cycle p is
counted in the counters of the ending test when p + 4 < s. A return seen when
s - 4 <= p <= s is still in the compare pipeline or in the input register of
the logger at the start. Because the ending test has settled, such a return
has no read outstanding, so it is spurious. The start keeps its spurious event,
which is counted in CH_SPURIOUS of the new test and in no other counter. It
gives no record and no syndrome event. From p = s + 1 on, returns are judged
with the new generation.
``o_rd_room`` is high in the cycle after ``i_start``. Reset is synchronous,
and ``rst_n`` of the unit is the synchronized engine reset of the channel.
From the first clock edge with ``rst_n`` low, that is from the second cycle of
``rst_n`` low, ``o_fail_valid``, ``o_evt``, ``o_syn_valid``,
``o_release_valid``, ``o_reread_valid``, ``o_discard``, ``o_stop`` and
``o_rd_room`` are low, and ``o_drained`` and ``o_settled`` are high.
``o_rd_room`` stays low until the first ``i_start``. A return seen at the port
in the cycle that ends at H2 (see `Clocks and resets`_) or earlier leaves no
count after the reset. With s the cycle of the first ``i_start``, a return seen
from the cycle that begins at H2 up to s - 5 is spurious, and CH_SPURIOUS
counts it until that start clears the counters. One seen from s - 4 to s is
counted in the new test, as above.

Fail logger
~~~~~~~~~~~

The logger takes the records and events of the comparator and the state of
the channel. It registers its inputs. A record or event presented in cycle c
therefore updates the counters at the end of cycle c + 1 and enters its FIFO
in that cycle. The logger accepts one record, one syndrome event and one
event of each kind in each cycle.

Counters
^^^^^^^^

The counters are 64 bits wide and do not saturate. Each is held as two 32-bit
halves, and the carry out of the low half is registered and added to the high
half in the next cycle. The discarded-read counter is the exception. It is
32 bits wide, adds ``i_discard`` and stays at 2^32 - 1 once it gets there.
``i_start`` clears all counters in a test of either mode, and the syndrome
counters read 0 after a bypass test. It is the start of the channel itself,
which a channel outside CHAN_ENABLE does not get. The window of such a channel
keeps the results of the last test in which it ran. A spurious return around
the start is counted as `Start and reset`_ gives.

.. list-table:: Counters
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Counts
   * - Steps
     - ``i_steps`` of the sequencer (read through, not counted here)
   * - Failing words
     - Records
   * - Failing bits
     - Sum of the popcounts of the records
   * - Parity errors
     - ``parity_err`` events
   * - Late
     - ``late`` events
   * - Spurious
     - ``spurious`` events
   * - Broken pairs
     - ``broken_pair`` events
   * - Dropped records
     - Records lost because the fail FIFO was full
   * - Intermittent words
     - ``intermittent`` events
   * - Re-reads
     - ``reread`` events
   * - Discarded reads
     - Sum of ``i_discard``
   * - Corrected
     - Syndrome events with severity 1 (CORRECTED)
   * - Uncorrectable
     - Syndrome events with severity 2 (UNCORRECTABLE) or 3
   * - Dropped syndrome events
     - Syndrome events lost because the syndrome FIFO was full

In a test that ends without a comparator error or an isolation, every word
that enters classing receives its R re-reads and a classed record. Re-reads
then equals R times the records of class ``CLS_STABLE`` and
``CLS_INTERMITTENT``. After an error or an isolation it also counts the
re-read returns of words that end without a classed record.

You read a 64-bit counter LO then HI, in the same way as the `Wide counters`_
of the global block. The LO read captures the high half with any registered
carry added, and each counter has a separate snapshot. The two words form the
exact value at the cycle of the LO read. A LO read taken in the cycle of
``i_start`` returns the low half from before the clear, and the start clears
the snapshot. A HI read without a LO read since the start returns 0.

Fail FIFO
^^^^^^^^^

Each record is pushed into the fail FIFO of 64 entries, which two
``fakeregfile_64x64`` macros hold. A record is 126 bits wide in the large
build and 91 in the small one. When the FIFO is full the record is dropped,
the dropped counter increments, and the overflow flag is set until the next
``i_start``, which also empties the FIFO. The counters and histograms count
all records, dropped or not. You read the oldest record in ``CH_HEAD0`` to
``CH_HEAD4`` and remove it with any write to ``CH_FIFO_POP``. A pop takes
effect at the end of the cycle in which the logger takes the write, the cycle
before it answers, as every window write does (see `Windows`_). A pop of an
empty FIFO does nothing. A pop and a record that arrives in the same cycle
are both judged on the FIFO as it was at the start of that cycle. A pop taken
in the cycle in which a record reaches an empty FIFO therefore does nothing,
and the record stays. A pop that meets a record arriving at a full FIFO is
covered in `Resets and meeting requests`_.

Syndrome FIFO
^^^^^^^^^^^^^

Each syndrome event is pushed into the syndrome FIFO of 64 entries, one
``fakeregfile_64x64`` macro per channel. You read the oldest event in
``CH_SYN_HEAD0`` and ``CH_SYN_HEAD1`` and remove it with any write to
``CH_SYN_POP``. The syndrome FIFO follows the rules of the fail FIFO:

* An event that finds the FIFO full is dropped. ``CH_SYN_DROPPED``
  increments, and the overflow flag is set until the next ``i_start``. The
  CORRECTED and UNCORRECTABLE counters count all events, dropped or not.
* A pop of an empty FIFO does nothing.
* A pop and an event that arrives in the same cycle are both judged on the
  FIFO as it was at the start of that cycle. A pop that meets an event
  arriving at a full FIFO is covered in `Resets and meeting requests`_.
* ``i_start`` empties the FIFO, and a pop or a head read taken in the cycle
  of ``i_start`` acts as `Reads during a test`_ gives.
* Reset empties the FIFO.

Histograms
^^^^^^^^^^

The column histogram counts failing words per bank and column word, in
``BANKS`` x 64 bins with index bank x 64 + column. The row histogram counts
failing words per row bin, in 256 bins with index
``(row >> i_cfg.row_bin_shift) & 255``, summed over all banks. Each record
adds one to one bin of each histogram. A bin is 48 bits wide, enough for the
largest program bound, and ``i_start`` clears all bins at once. A read
leaves the bin as it is.

The bins are held in one-read one-write RAMs with a read-modify-write
pipeline. An update that meets earlier updates of the same bin still in the
pipeline adds their count to the value it reads. A record in each cycle is
counted, also when consecutive records hit one bin. Each histogram is
written into a second copy that only the register window reads, and a
register read does not compete with the updates.

Register window
~~~~~~~~~~~~~~~

The window is reached over the register bus (``rbus_req_t``, ``rbus_rsp_t``).
A request is held with ``valid`` and unchanged until the cycle in which the
logger returns ``ready``. ``rdata`` and ``err`` are valid in that cycle. The
logger takes a request in the first cycle in which it appears and answers in
the next cycle, or two cycles after it for ``CH_HIST_DATA``. All registers are
32 bits wide.

.. list-table:: Channel window
   :header-rows: 1
   :widths: 10 20 8 52 10

   * - Offset
     - Register
     - Access
     - Content
     - Reset
   * - 0x00
     - ``CH_STATUS``
     - RO
     - [2:0] ``i_state`` (0 idle, 1 running, 2 done, 3 aborted, 4 error,
       5 hung, 6 disabled), [6:4] ``i_err`` (0 none, 1 bound, 2 read timeout,
       3 tag, 4 hang), [8] ``i_isolated``, [16] fail FIFO not empty,
       [17] fail FIFO full, [18] fail FIFO overflow. The syndrome FIFO is
       shown only in ``CH_SYN_STATUS``
     - 0
   * - 0x08, 0x0C
     - ``CH_STEPS_LO``, ``_HI``
     - RO
     - Steps, ``i_steps`` zero-extended
     - 0
   * - 0x10, 0x14
     - ``CH_FAIL_WORDS_LO``, ``_HI``
     - RO
     - Failing words
     - 0
   * - 0x18, 0x1C
     - ``CH_FAIL_BITS_LO``, ``_HI``
     - RO
     - Failing bits
     - 0
   * - 0x20, 0x24
     - ``CH_PARITY_LO``, ``_HI``
     - RO
     - Parity errors
     - 0
   * - 0x28, 0x2C
     - ``CH_LATE_LO``, ``_HI``
     - RO
     - Late returns
     - 0
   * - 0x30, 0x34
     - ``CH_SPURIOUS_LO``, ``_HI``
     - RO
     - Spurious returns
     - 0
   * - 0x38, 0x3C
     - ``CH_BROKEN_LO``, ``_HI``
     - RO
     - Broken pairs
     - 0
   * - 0x40, 0x44
     - ``CH_DROPPED_LO``, ``_HI``
     - RO
     - Dropped records
     - 0
   * - 0x48, 0x4C
     - ``CH_INTERMIT_LO``, ``_HI``
     - RO
     - Intermittent words
     - 0
   * - 0x50, 0x54
     - ``CH_REREADS_LO``, ``_HI``
     - RO
     - Re-read returns
     - 0
   * - 0x60
     - ``CH_FIFO_STATUS``
     - RO
     - [6:0] level (0 to 64), [8] full, [9] overflow
     - 0
   * - 0x64
     - ``CH_FIFO_POP``
     - WO
     - Any write pops the head record. Reads return 0.
     -
   * - 0x68
     - ``CH_HEAD0``
     - RO
     - [16:0] row, [22:17] column, [26:23] bank, [31] head valid
     - 0
   * - 0x6C
     - ``CH_HEAD1``
     - RO
     - Mask [31:0]
     - 0
   * - 0x70
     - ``CH_HEAD2``
     - RO
     - [6:0] popcount, [15:8] pattern, [24:16] pc, [26:25] class, [27] parity
       error
     - 0
   * - 0x74
     - ``CH_HEAD3``
     - RO
     - Mask [63:32], the upper data bits (0 in the small build, whose
       mask bits 38 to 32 are check bits and read in ``CH_HEAD4``)
     - 0
   * - 0x78
     - ``CH_HIST_ADDR``
     - RW
     - [9:0] bin index, [16] 0 for the column histogram, 1 for the row
       histogram
     - 0
   * - 0x7C
     - ``CH_HIST_DATA``
     - RO
     - Bits 31:0 of the selected bin. The read captures bits 47:32 for
       ``CH_HIST_DATA_HI`` and then adds one to the bin index.
     - 0
   * - 0x80
     - ``CH_HIST_DATA_HI``
     - RO
     - Bits 47:32 of the bin of the last ``CH_HIST_DATA`` read
     - 0
   * - 0x84
     - ``CH_DISCARDED``
     - RO
     - Discarded reads, saturating at 0xFFFFFFFF
     - 0
   * - 0x88, 0x8C
     - ``CH_CORRECTED_LO``, ``_HI``
     - RO
     - Corrected
     - 0
   * - 0x90, 0x94
     - ``CH_UNCORR_LO``, ``_HI``
     - RO
     - Uncorrectable
     - 0
   * - 0x98, 0x9C
     - ``CH_SYN_DROPPED_LO``, ``_HI``
     - RO
     - Dropped syndrome events
     - 0
   * - 0xA0
     - ``CH_SYN_STATUS``
     - RO
     - [6:0] level (0 to 64), [8] full, [9] overflow
     - 0
   * - 0xA4
     - ``CH_SYN_POP``
     - WO
     - Any write pops the head event. Reads return 0.
     -
   * - 0xA8
     - ``CH_SYN_HEAD0``
     - RO
     - [16:0] row, [22:17] column, [26:23] bank, [31] head valid
     - 0
   * - 0xAC
     - ``CH_SYN_HEAD1``
     - RO
     - [K-1:0] syndrome, [9:8] severity as returned, [10] parity error,
       [19:12] pattern, [28:20] pc
     - 0
   * - 0xB0
     - ``CH_HEAD4``
     - RO
     - [K-1:0] mask bits W + K - 1 to W, the check-bit part of the fail
       FIFO head (0 with ECC on)
     - 0

The head registers of a FIFO read 0 while it is empty. Unused bits read 0.
Each head register reads the current head, and the head registers of a FIFO
are not captured together. They return one entry when no pop of that FIFO
comes between the reads, so you must not pop from the other access port
meanwhile. An entry that reaches an empty FIFO between the reads shows from
that read on, so you use the entry only when bit 31 of ``CH_HEAD0`` or
``CH_SYN_HEAD0`` was set. A start of the channel between the reads is
covered in `Resets and meeting requests`_.
``CH_HIST_ADDR`` stores a 10-bit index, which ``CH_HIST_DATA`` advances modulo
1,024. A bin is selected by the low bits of the index only (10 bits for the
column histogram of the large build, 9 in the small build, 8 for the row
histogram). A read past the last bin therefore starts again at bin 0. Because
``CH_HIST_DATA`` advances the index, you can read a whole histogram after one
write to ``CH_HIST_ADDR``. A read of an offset not listed returns 0 with
``err`` set. A write to any offset other than ``CH_FIFO_POP``, ``CH_SYN_POP``
and ``CH_HIST_ADDR`` sets ``err`` and changes nothing.

``CH_STATUS.ERR`` holds the first error of the test and is set when the
channel leaves the running state. The channel takes an error in the first
cycle in which ``o_stop`` of the comparator or the bound error of the
sequencer is high while it runs. When both come in the same cycle, the error
of the comparator is recorded. An error that the comparator raises while an
abort drains is recorded too, and the channel then ends in ``CH_ERROR``. An
isolation records the hang code 4 only when no error came before it or in
the same cycle. The isolated flag (bit 8) is set while the channel is hung,
from its isolation until its next start. A channel outside
CHAN_ENABLE keeps the error code and the isolated flag of its last test.
The field is cleared when the channel starts.

Reads during a test
^^^^^^^^^^^^^^^^^^^

All registers can be read while a test runs, also during a fail storm. A
status, counter or head read returns the state of the cycle in which the logger
takes the request. A counter then includes all records, events and syndrome
events presented two or more cycles before that cycle, and each FIFO all its
entries presented two or more cycles before it.

A histogram read returns the bin as last written. It includes the records
presented four or more cycles before the request was taken, and no later ones.
Four cycles after the last record or syndrome event of a test has been
presented, the counters, the bins and the FIFOs are final. ``i_start`` and
reset clear the bits that a ``CH_HIST_DATA`` read captured for
``CH_HIST_DATA_HI``.

``i_start`` keeps ``CH_HIST_ADDR``. A ``CH_HIST_DATA`` read taken in the
cycle of ``i_start`` returns the bin from before the clear, as a counter LO
read and a head read do, and a ``CH_FIFO_POP`` or ``CH_SYN_POP`` write taken
in that cycle has no effect beyond the clear. Reset clears the counters, both
FIFOs, the bins and ``CH_HIST_ADDR``, and the window takes a request in the
first cycle after reset.
