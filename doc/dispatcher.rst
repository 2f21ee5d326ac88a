Channel dispatcher
------------------

The dispatcher (``aq_disp``) starts and aborts the channel engines under the
channel enable mask, paces them in lockstep mode, isolates a channel whose
array port hangs, tells the register file when the test is over, and keeps
the global failing-bit count. It holds no program state. It decides from the
status lines of the channels in the table below, each of which comes from a
flop in the channel.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width or type
     - Description
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - ``chan_enable``, ``lockstep`` and ``hang_limit`` are used
   * - ``i_start``
     - in
     - 1
     - Pulse when the checker has accepted the program
   * - ``i_abort``
     - in
     - 1
     - Pulse, abort all enabled channels
   * - ``i_chan_abort``
     - in
     - CH
     - Pulse per channel, abort that channel
   * - ``o_ch_start``
     - out
     - CH
     - Start pulse per channel
   * - ``o_ch_abort``
     - out
     - CH
     - Abort pulse per channel
   * - ``o_ch_isolate``
     - out
     - CH
     - Isolation level per channel, until the next start
   * - ``o_ch_adv_en``
     - out
     - CH
     - Advance enable per channel
   * - ``i_ch_room``
     - in
     - CH
     - The operation FIFO of the channel has room for the round trip of the
       enable
   * - ``i_ch_blocked``
     - in
     - CH
     - The array port of the channel holds a command without ready
   * - ``i_ch_pausing``
     - in
     - CH
     - The pause counter of the channel runs
   * - ``i_ch_ana_done``
     - in
     - CH
     - The analyzer of the channel has finished its final allocation, or in
       a syndrome-logging test the channel is at least four cycles past its
       finalization cycle (see `Syndrome-logging tests`_)
   * - ``i_ch_state``
     - in
     - ``ch_state_e`` [CH]
     - Channel state
   * - ``i_ch_pop``
     - in
     - CH x 7 (large), CH x 6 (small)
     - Failing bits of the channel in this cycle
   * - ``o_busy``
     - out
     - 1
     - High from the cycle after ``i_start`` to the cycle before ``o_done``
   * - ``o_done``
     - out
     - 1
     - One-cycle pulse when the test is over
   * - ``o_gfail``
     - out
     - 64
     - Global failing-bit count

Start and completion
~~~~~~~~~~~~~~~~~~~~

In the cycle after ``i_start``, ``o_ch_start`` pulses for each channel in
``chan_enable``, and ``o_busy`` rises. The mask is recorded at the start,
and the channels in it are the members of the test. A channel outside the
mask is not started, takes no part in lockstep or hang checking, and does
not hold up the end of the test. Whenever a channel is not running and its
CHAN_ENABLE bit is 0, CH_STATUS.STATE reads ``CH_DISABLED`` and its
CHAN_ENDED bit reads 0, while its window keeps the other results of its last
test. When you set the bit again, the channel shows the state of that test.

A member has finished when it has been seen in ``CH_RUNNING`` since the
start, has left ``CH_RUNNING`` (for ``CH_DONE``, ``CH_ABORTED``,
``CH_ERROR`` or ``CH_HUNG``), and its ``i_ch_ana_done`` is high. Requiring
the running state first keeps the state and the analysis flag left over from
the previous test from ending the new one. ``o_done`` pulses in the cycle
after the last member has finished, and ``o_busy`` falls with it, so
``o_busy`` reads 0 in the cycle of the ``o_done`` pulse. With an
empty mask, ``o_done`` follows two cycles after ``i_start``.

``i_abort`` gives an ``o_ch_abort`` pulse to each channel in the mask in the
next cycle, and ``i_chan_abort`` gives one to each requested channel in the
mask in the next cycle as well. An abort in the cycle of ``i_start`` reaches
the channels together with their start pulse, and they drop it. The register
file therefore passes an ABORT held over the check one cycle after
``i_start``. An ``i_start`` while ``o_busy`` is high starts a new test as from
idle. The register file never sends one.

A channel that is in ``CH_RUNNING`` in the cycle of its ``o_ch_abort`` pulse
ends as ``CH_ABORTED`` after its closing PREA, unless its scheduler raises
``o_ended`` in the next cycle or it raises a bound or comparator error while
it runs, also after the abort, which ends it as ``CH_ERROR``. A channel that
has left ``CH_RUNNING`` keeps its state, and an abort does nothing to an
isolated channel, whose commands are already withdrawn. An abort does not
withdraw a command that the port holds back, so it does not stop the hang
count of a channel whose port stays blocked. Such a channel is isolated as
below, with the limit 4096 when ``hang_limit`` is 0, and ends as ``CH_HUNG``, with ``CERR_HANG`` unless it raised another
error first, and without a closing PREA, also when the abort reached it in
cycle p + L or p + L + 1 of the isolation table. The outcome of an abort that
meets the end of a channel, in terms of the port, is given in `Resets and
meeting requests`_.

Lockstep and independent operation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A channel is active while it is a member, is in ``CH_RUNNING`` and is not
isolated. In independent mode (``lockstep = 0``) all bits of
``o_ch_adv_en`` are 1, and the channels run independently.

In lockstep mode all channels get the same registered enable. It is 1 in
cycle ``t + 1`` if and only if all active channels had ``i_ch_room`` high in
cycle ``t``. A channel has room in a cycle in which its operation FIFO of 16
entries holds 10 or fewer, which leaves 6 entries for the operations in
flight during the round trip. The active channels therefore advance
together, and none runs more than its FIFO depth ahead of the others. A
channel leaves the group when it stops running or is isolated, and the enable
no longer waits for it from the next cycle on.

The members request the same pc in the same cycle, and the program store
answers them with one read. At the array ports lockstep shows only as this
pacing. A member whose array holds back its commands stops the others once
its operation FIFO has no room. Each member runs the same operations as in
independent mode, and only their timing changes.

Hang isolation
~~~~~~~~~~~~~~

Each channel has a 20-bit hang counter. In each cycle the first matching
row of this table applies:

.. list-table::
   :header-rows: 1

   * - Condition in the cycle
     - Hang counter
   * - The channel is not active
     - Cleared
   * - ``i_ch_pausing`` is high, or lockstep mode with the enable low and the
       ``i_ch_room`` of the channel high
     - Held
   * - ``i_ch_blocked`` is high
     - Incremented
   * - Otherwise
     - Cleared

When the counter reaches ``hang_limit`` (from the HANG register),
``o_ch_isolate`` of that channel rises in the next cycle and stays high until
the next start. ``i_start`` clears ``o_ch_isolate`` of every channel, member
or not, from the next cycle on. A hung channel that the new test does not
start keeps its hung state and its commands withdrawn, and CH_STATUS shows it
as ``CH_DISABLED`` while its CHAN_ENABLE bit is 0. A channel that is blocked
in each cycle from cycle ``t``, and does not wait, is isolated from cycle
``t + hang_limit``. The channel engine reports an isolated channel as
``CH_HUNG``, and the other channels go on.

A ``hang_limit`` of 0 turns isolation off until the channel is aborted. The
``o_ch_abort`` pulse of a member clears its hang count in that cycle, and from
then until the next start the channel is isolated at the limit 4096 (the
reset value of HANG). An abort therefore always ends a test, also when the
array never accepts a command that the channel presents. A pulse that comes
with the start pulse of the channel is dropped with it, as above, and does
not turn isolation on.

Seen from the array port, with L = ``hang_limit``, a cycle is blocked when the
channel presents a row or column command and the array holds the ready of
that lane low. Let cycle p be blocked and cycle p - 1 not blocked. If cycles
p to p + L - 1 are all blocked, and the channel neither pauses nor waits for
the lockstep enable in that time, the isolation takes place in these cycles:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - p + 1
     - ``i_ch_blocked`` rises
   * - p + L + 1
     - ``o_ch_isolate`` rises. A presented command can still be accepted in
       this cycle
   * - p + L + 2
     - ``o_row_valid`` and ``o_col_valid`` of the channel are low, and stay
       low until the next start. The channel state is ``CH_HUNG``, and its
       CHAN_ENDED bit reads 1
   * - p + L + 3
     - ERROR.CHAN_ERROR reads 1

If any cycle from p to p + L - 1 is not blocked, the count starts again and
no isolation follows.

With ``hang_limit`` at 0, let P be the cycle of the ``o_ch_abort`` pulse of the
channel. For an ABORT or CHAN_ABORT performed while STATE reads running, P is
two cycles after the write is performed, which is its PREADY cycle on APB. For
an ABORT held over a check that passes, P is the cycle after the start pulse
of the channel, the third cycle in which STATE reads running. The table
applies with L = 4096, where p is the first blocked cycle from P on, whether
or not cycle p - 1 is blocked, because the pulse clears the count. A channel
that is blocked in every cycle from P - 1 on therefore has ``o_ch_isolate``
high in cycle P + 4097, and its valids low from cycle P + 4098. Each later
abort pulse of the channel in the same test, such as a CHAN_ABORT after an
ABORT, clears the count again and gives a new P. With ``hang_limit`` above 0
an abort pulse leaves the count as it is. An isolated
channel presents no PREA. Its next test begins with one if a bank is open
(see `End of a test`_).

A healthy channel that waits for the shared enable, or that is in a
retention pause, therefore does not count toward its limit. The channel that
holds the group back has no room. It is not treated as waiting and keeps
counting while its port stays blocked, because otherwise a dead port would
stop the whole lockstep group indefinitely. For the same reason the
scheduler must raise ``i_ch_pausing`` only while its pause counter runs,
after the PREA handshake. A port that refuses the drain or the PREA of a
pause is then still counted.

Global failing-bit counter
~~~~~~~~~~~~~~~~~~~~~~~~~~

``o_gfail`` adds the ``i_ch_pop`` of all channels in each cycle. Each
popcount covers the W + K bits of the codeword of a record, and in a bypass
test the count includes the failing check bits. The popcounts are
registered and summed in a pairwise adder tree with one register stage
per level (four levels in the large build, two in the small). The sum goes
into a 64-bit accumulator made of two 32-bit halves with the carry between
them registered. The low half is shown one cycle late to match the high
half, and ``o_gfail`` is therefore exact in each cycle.

.. list-table::
   :header-rows: 1

   * - Build
     - Latency
     - Largest sum a cycle
   * - large
     - 7 cycles
     - 16 x 72 = 1,152
   * - small
     - 5 cycles
     - 4 x 39 = 156

A popcount presented in cycle ``t`` is included in ``o_gfail`` from cycle
``t + 3 + log2(CHANNELS)`` on, which gives the latencies above. A channel
presents the popcount of each fail record in the cycle after the record. The
count in ``o_gfail`` thus covers the records of all members and equals the
sum of their CH_FAIL_BITS. A record counts whether the fail FIFO keeps or
drops it, and so do the unclassed records of an isolation. ``i_start``
clears the tree and the accumulator. Popcounts presented up to and including
the cycle of ``i_start`` are therefore not counted.

The analyzer of a channel raises ``o_final_done`` at least four cycles after
the last record of the channel, and ``o_busy`` of the engine falls three
cycles after that. In a syndrome-logging test the analyzer raises
``o_final_done`` without analyzing, and ``i_ch_ana_done`` rises in the fourth
cycle after the finalization cycle of the channel (see `Finalization`_ and
`Syndrome-logging tests`_). ``o_busy`` falls two cycles after it, so such a
test has ``o_busy`` at 0 from the sixth cycle after the latest finalization
cycle of its members. The finalization cycle needs ``o_settled``, which the
comparator asserts only with its fail-record register empty, so
``i_ch_ana_done`` rises at least five cycles after the last record. In both
modes the count is therefore
complete before ``o_busy`` falls in the small build and at the latest one
cycle after it in the large build. In the large build a GFAIL_LO read
performed in the first cycle with ``o_busy`` at 0 can miss the last
popcounts, and `Wide counters`_ gives the reads that return the final
count.

Reset
~~~~~

A reset clears the dispatcher completely. ``o_busy``, the isolation levels
and the hang counters go to 0, the enable returns to all ones, and
``o_gfail`` reads 0 from the first cycle after the reset. The register file
must not wait for an ``o_done`` of a test that a reset has ended.
