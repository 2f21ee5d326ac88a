Channel dispatcher
------------------

The dispatcher (``aq_disp``) starts and aborts the channel engines under the
channel enable mask, paces them in lockstep mode, isolates a channel whose
array port hangs, tells the register file when the test is over, and keeps
the global failing-bit count. It holds no program state. Everything it does
is decided from the per-channel status lines in the table below, each of
which comes from a flop in the channel.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``i_cfg``
     - in
     - ``chan_enable``, ``lockstep`` and ``hang_limit`` are used
   * - ``i_start``
     - in
     - Pulse when the checker has accepted the program
   * - ``i_abort``
     - in
     - Pulse, abort every enabled channel
   * - ``i_chan_abort``
     - in
     - Pulse per channel, abort that channel
   * - ``o_ch_start``
     - out
     - Start pulse per channel
   * - ``o_ch_abort``
     - out
     - Abort pulse per channel
   * - ``o_ch_isolate``
     - out
     - Isolation level per channel, until the next start
   * - ``o_ch_adv_en``
     - out
     - Advance enable per channel
   * - ``i_ch_room``
     - in
     - The channel's operation FIFO has room for the enable's round trip
   * - ``i_ch_blocked``
     - in
     - The channel's array port holds a command without ready
   * - ``i_ch_pausing``
     - in
     - The channel's pause counter runs
   * - ``i_ch_ana_done``
     - in
     - The channel's analyzer has finished its final allocation
   * - ``i_ch_state``
     - in
     - Channel state (``ch_state_e``)
   * - ``i_ch_pop``
     - in
     - Failing bits of the channel in this cycle
   * - ``o_busy``
     - out
     - High from the cycle after ``i_start`` until ``o_done``
   * - ``o_done``
     - out
     - One-cycle pulse when the test is over
   * - ``o_gfail``
     - out
     - Global failing-bit count (64 bits)

Start and completion
~~~~~~~~~~~~~~~~~~~~

In the cycle after ``i_start``, ``o_ch_start`` pulses for every channel in
``chan_enable``, and ``o_busy`` rises. The mask is recorded at the start,
and the channels in it are the members of the test. A channel outside the
mask is never started, takes no part in lockstep or hang checking, and does
not hold up the end of the test. Whenever a channel is not running and its
CHAN_ENABLE bit is 0, CH_STATUS.STATE reads ``CH_DISABLED`` and its
CHAN_ENDED bit reads 0, while its window keeps the other results of its last
test. Setting the bit again shows the state of that test.

A member has finished when it has been seen in ``CH_RUNNING`` since the
start, has left ``CH_RUNNING`` (for ``CH_DONE``, ``CH_ABORTED``,
``CH_ERROR`` or ``CH_HUNG``), and its ``i_ch_ana_done`` is high. Requiring
the running state first keeps the state and the analysis flag left over from
the previous test from ending the new one. ``o_done`` pulses in the cycle
after the last member has finished, and ``o_busy`` falls with it. With an
empty mask, ``o_done`` follows two cycles after ``i_start``.

``i_abort`` gives an ``o_ch_abort`` pulse to every channel in the mask in
the next cycle, and ``i_chan_abort`` gives one to each requested channel in
the mask. A channel that is in ``CH_RUNNING`` in the cycle of its
``o_ch_abort`` pulse ends as ``CH_ABORTED`` after its closing PREA, unless its
scheduler raises ``o_ended`` in the next cycle or it has already recorded a
bound or comparator error, which ends it as ``CH_ERROR``. A channel that has left
``CH_RUNNING`` keeps its state, and an abort does nothing to an isolated
channel, whose commands are already withdrawn. The outcome of an abort that
meets the end of a channel, in terms of the port, is given in `Resets and
meeting requests`_.

Lockstep and independent operation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A channel is active while it is a member, is in ``CH_RUNNING`` and is not
isolated. In independent mode (``lockstep = 0``) every bit of
``o_ch_adv_en`` is 1, and each channel runs at its own pace.

In lockstep mode, every channel gets the same registered enable. It is 1 in
cycle ``t + 1`` exactly when every active channel had ``i_ch_room`` high in
cycle ``t``. The active channels therefore advance together, and none runs
more than its FIFO depth ahead of the others. A channel leaves the group
when it stops running or is isolated, and the enable no longer waits for it
from the next cycle on.

Because the members run one program on one configuration and advance in the
same cycles, their sequencers request the same pc in the same cycle, and the
program store answers them with one read (an assertion in the store checks
that the pcs are equal). At the array ports lockstep shows only as this
pacing. A member whose array holds back its commands stops the others once
its operation FIFO has no room. Each member runs the same operations as in
independent mode, and only their timing changes.

Hang isolation
~~~~~~~~~~~~~~

Every channel has a 20-bit hang counter. In each cycle the first matching
row of this table applies:

.. list-table::
   :header-rows: 1

   * - Condition in the cycle
     - Hang counter
   * - The channel is not active
     - Cleared
   * - ``i_ch_pausing`` is high, or lockstep mode with the enable low and the
       channel's own ``i_ch_room`` high
     - Held
   * - ``i_ch_blocked`` is high
     - Incremented
   * - Otherwise
     - Cleared

When the counter reaches ``hang_limit`` (from the HANG register),
``o_ch_isolate`` of that channel rises in the next cycle and stays high until
the next start. A channel that is blocked in every cycle from cycle ``t``,
and never waits, is isolated from cycle ``t + hang_limit``. A
``hang_limit`` of 0 turns isolation off. The channel engine reports an
isolated channel as ``CH_HUNG``, and the other channels go on.

Seen from the array port, with L = ``hang_limit``, a cycle is blocked when the
channel presents a row or column command and holds that lane's ready low. Let
cycle p be blocked and cycle p - 1 not blocked. If cycles p to p + L - 1 are
all blocked, and the channel neither pauses nor waits for the lockstep enable
in that time, the isolation follows exactly:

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
       low until the next start
   * - p + L + 3
     - The channel state is ``CH_HUNG``

If any cycle from p to p + L - 1 is not blocked, the count starts again and
no isolation follows. An isolated channel presents no PREA. Its next test
begins with one (see `End of a test`_).

A healthy channel that waits for the shared enable, or that is in a
retention pause, therefore never counts toward its limit. The channel that
holds the group back has no room, so it is not treated as waiting and keeps
counting while its port stays blocked. Without that exception a dead port
would stop the whole lockstep group for ever. For the same reason the
scheduler must raise ``i_ch_pausing`` only while its pause counter runs,
after the PREA handshake, so a port that refuses the drain or the PREA of a
pause is still counted.

Global failing-bit counter
~~~~~~~~~~~~~~~~~~~~~~~~~~

``o_gfail`` adds every channel's ``i_ch_pop`` in every cycle. The popcounts
are registered and summed in a pairwise adder tree with one register stage
per level (four levels in the large build, two in the small). The sum goes
into a 64-bit accumulator made of two 32-bit halves with the carry between
them registered. The low half is shown one cycle late so that it always
matches the high half, and ``o_gfail`` is therefore exact in every cycle.

.. list-table::
   :header-rows: 1

   * - Build
     - Latency
     - Largest sum a cycle
   * - large
     - 7 cycles
     - 16 x 64 = 1,024
   * - small
     - 5 cycles
     - 4 x 32 = 128

A popcount presented in cycle ``t`` is included in ``o_gfail`` from cycle
``t + 3 + log2(CHANNELS)`` on, which gives the latencies above. A channel
presents the popcount of each fail record in the cycle after the record, so
``o_gfail`` adds up the records of all members, which is the sum of their
CH_FAIL_BITS. A record counts whether the fail FIFO keeps or drops it, and
so do the unclassed records of an isolation. ``i_start`` clears the tree and
the accumulator, so popcounts presented up to and including the cycle of
``i_start`` are not counted.

A channel's analyzer raises ``o_final_done`` at least four cycles after the
channel's last record, and the engine's ``o_busy`` falls three cycles after
that. The count
is therefore complete before ``o_busy`` falls in the small build and at the
latest one cycle after it in the large build. No register read can see that
cycle, as `Wide counters`_ gives.

Reset
~~~~~

A reset clears the dispatcher completely. ``o_busy``, the isolation levels
and the hang counters go to 0, the enable returns to all ones, and
``o_gfail`` reads 0 from the first cycle after the reset. The register file
must not wait for an ``o_done`` of a test that a reset has ended.

Verification
~~~~~~~~~~~~

The dispatcher testbench (``dv/unit/disp``) drives the channel status lines
from small behavioral channel models in both builds. It checks the start
pulses and the single ``o_done`` against random enable masks, end times and
analysis delays, the abort pulses, the lockstep enable against the rule
above in every cycle for 300 cycles of random room, and hang isolation
against a reference counter in every cycle. The hang cases are a channel
blocked for good beside channels blocked in bursts of 49 cycles (limit 50)
and a pausing channel with its port stalled, in independent mode, and in
lockstep mode a channel whose port never accepts while the others wait for
the enable, one of them holding a command, and one pauses. Only the blocked
channel is isolated, exactly at its limit, and the group's enable comes back
within two cycles. The global counter is compared with the testbench sum in
every cycle, for 20,000 cycles of random popcounts and then a storm of
every bit failing on every channel in every cycle. The storm runs for
4,300,000 cycles in the large build, which carries the low half over its
32-bit wrap once, and 200,000 cycles in the small build, which does not
reach the wrap. A reset in the middle of a lockstep test with isolated
channels and a running count is followed by a normal start.
