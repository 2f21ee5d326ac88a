Microcode sequencer
-------------------

Each channel has a sequencer (``aq_seq``). It fetches the program from the
shared program store into a four-entry instruction queue, executes the
control instructions one per cycle, and turns each element into a stream of
operations (``gen_op_t``) for the data background generator. An element is
loaded into a 16-entry operation buffer before its sweep (``sweep_t``) is
handed to the address generator. For each address token (``addr_tok_t``)
that comes back, the operations of the element are expanded in order, one
operation per cycle. The sequencer holds two element buffers. One is being
expanded while the next element is loaded into the other. The operation
stream is the same whatever the fetch latency, backpressure or advance
enable, and only its timing changes.

The program reaching the sequencer has passed the checker described in
`Checking`_. The sequencer has no error path for a malformed program.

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
     - Configuration (not used by the sequencer itself)
   * - ``i_start``
     - in
     - 1
     - Pulse. Clears all program state and starts at pc 0
   * - ``i_abort``
     - in
     - 1
     - Pulse or level. Stops the program at the next operation boundary
   * - ``i_bound``
     - in
     - 48
     - Step bound from the checker, stable from ``i_start`` to the end
   * - ``i_adv_en``
     - in
     - 1
     - Level. Advance enable, held high in independent mode
   * - ``o_fetch_req``
     - out
     - 1
     - Level. Instruction request, held until granted
   * - ``o_fetch_pc``
     - out
     - 9
     - pc of the request
   * - ``i_fetch_gnt``
     - in
     - 1
     - Request accepted in this cycle
   * - ``i_fetch_valid``, ``i_fetch_insn``
     - in
     - 1, 128
     - One return per grant, in grant order, one or more cycles after it
   * - ``o_sweep_valid``, ``i_sweep_ready``, ``o_sweep``
     - out, in, out
     - 1, 1, ``sweep_t``
     - Sweep of the next element to the address generator
   * - ``i_tok_valid``, ``o_tok_ready``, ``i_tok``
     - in, out, in
     - 1, 1, ``addr_tok_t``
     - Address tokens from the address generator
   * - ``o_agen_flush``
     - out
     - 1
     - One-cycle pulse when an abort or bound error takes effect
   * - ``o_op_valid``, ``i_op_ready``, ``o_op``
     - out, in, out
     - 1, 1, ``gen_op_t``
     - Operations to the data background generator (registered)
   * - ``i_reread_issued``
     - in
     - 1
     - Pulse per re-read issued by the scheduler
   * - ``o_running``
     - out
     - 1
     - Level. High from the cycle after ``i_start`` until ``OPK_END`` is
       transferred or a stop
   * - ``o_ended``
     - out
     - 1
     - Level. High from the cycle after the transfer of ``OPK_END`` until
       the next ``i_start``
   * - ``o_bound_err``
     - out
     - 1
     - Level. High from a bound error until the next ``i_start``
   * - ``o_steps``
     - out
     - 48
     - Step count

A stream transfers in a cycle in which valid and ready are both high. A
valid output, with its payload, is held until it is transferred, except that
``o_op_valid`` and ``o_sweep_valid`` are withdrawn at a stop (see `Abort`_).
All outputs depend on registers only, except ``o_tok_ready``, which also
depends on ``rst_n``, ``i_op_ready`` and ``i_adv_en`` in the same cycle.

``i_adv_en`` gates only the loading of the operation output register and
the taking of tokens. With ``i_adv_en`` low in cycle t, no token is taken and
no operation is loaded in t, so none is newly presented in t + 1. The
exception is the partner of a pair whose first operation is transferred in
t, which is loaded all the same. An operation already presented in t is
transferred in t if ``i_op_ready`` is high. Fetch, instruction execution,
element loading and the sweep hand-over go on while ``i_adv_en`` is low.

Start
~~~~~

``i_start`` in cycle s clears the program state: pc 0, loop stack empty,
pattern index 0, class-value vector 0, changed class 0, inert flag 0, step
count 0, bound error, ended flag, both element buffers and the operation
output. From s + 1, ``o_running`` is high, ``o_ended`` and ``o_bound_err``
are low and ``o_steps`` is 0. The first request, for pc 0, is presented in
s + 2. The cases around the start cycle come out as follows:

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - A grant in cycle s, or before it, whose return has not arrived
     - The return is discarded
   * - A request presented in s and not granted
     - It stays presented with its pc until granted, its return is
       discarded, and the request for pc 0 follows the grant
   * - ``i_abort`` in s, or an abort registered before s
     - No effect on the new test
   * - ``i_reread_issued`` in s
     - Counted in neither test

``rst_n`` is the synchronized engine reset of `Clocks and resets`_. It is low
from L1 and high again from H2, and the registers are cleared at each edge
from L2 to H2. From L2 on and in the first cycle after reset, ``o_fetch_req``,
``o_sweep_valid``, ``o_op_valid``, ``o_agen_flush``, ``o_running``,
``o_ended`` and ``o_bound_err`` are low and ``o_steps`` is 0.
``o_tok_ready`` is low from L1, because it is gated with ``rst_n``. The
sequencer is stopped after reset, and a start is accepted in the first cycle
after reset.

Instruction fetch
~~~~~~~~~~~~~~~~~

Instructions are fetched in program order, ahead of execution, while at most
four instructions are queued or requested. Requests whose returns will be
discarded do not count. A request is presented on ``o_fetch_req`` with
``o_fetch_pc`` and held with the same pc until ``i_fetch_gnt``, whatever
happens in the sequencer meanwhile.

A taken branch or a loop end that loops back empties the queue and restarts
fetching at the new pc. The returns of all requests granted up to and
including that cycle are discarded when they arrive. A request that has not
been granted yet stays presented, its return is discarded as well, and the
first request for the new pc is presented in the cycle after its grant.
Otherwise the first request for the new pc is presented two cycles after the
redirect. A stop and a start treat requests in flight the same way.

Fetch does not decode what it fetches, so it runs up to three words past
the first ``OPC_END``, and past pc 511 it goes on at pc 0. These words are
never executed. No new request is made once ``OPC_END`` has been executed or
the sequencer has stopped, and a request still waiting then is held until it
is granted. The sequencer makes no assumption about the fetch latency.

Elements
~~~~~~~~

An element is a header word followed by its extension words, in the layout
given in `Program format`_. The header and its extension words are
loaded into the free element buffer before the sweep is offered. The header
takes one cycle and each extension word one more. The sweep carries these
fields:

.. list-table::
   :header-rows: 1

   * - ``sweep_t`` field
     - Value
   * - ``order``, ``down``, ``sel``, ``sel_arg``, ``class_fn``
     - From the header
   * - ``bank_lo``, ``bank_hi``
     - Header field truncated to ``BANK_W`` bits
   * - ``row_lo``, ``row_hi``, ``col_lo``, ``col_hi``
     - From the header
   * - ``changed_class``
     - The changed class when the header is executed

The pattern index, the class-value vector and the header pc are recorded
with the element when its header is executed. Control instructions that
follow the element can change them before the element has finished without
affecting its operations.

For each address token, in token order, the operations ``k`` from 0 to
``ops_m1`` are taken in order, and an operation is expanded if its guard
holds for the token:

.. list-table::
   :header-rows: 1

   * - Guard
     - Holds when
   * - ``GUARD_NONE``
     - Always
   * - ``GUARD_WL_FIRST``
     - ``events.wl_first`` of the token
   * - ``GUARD_WL_LAST``
     - ``events.wl_last`` of the token
   * - ``GUARD_EDGE``
     - ``events.array_edge`` of the token

An operation that is expanded gives ``repeat_m1 + 1`` identical operations
in consecutive positions of the stream, except for ``pair_first`` as noted
below. Each carries these fields:

.. list-table::
   :header-rows: 1

   * - ``gen_op_t`` field
     - Value
   * - ``kind``
     - ``OPK_WRITE`` when ``write`` is set, else ``OPK_READ``
   * - ``bank``, ``col``, ``pcol``
     - From the token
   * - ``row``, ``prow``
     - ``row``/``prow`` for ``TGT_CURRENT``, ``dummy_row``/``dummy_prow``
       for ``TGT_DUMMY``, ``conj_row``/``conj_prow`` for
       ``TGT_CONJUGATE`` and ``adj_row``/``adj_prow`` for
       ``TGT_ADJOINING``
   * - ``value``
     - 0 for ``SRC_ZERO``, 1 for ``SRC_ONE``, ``vector[cell_class]`` for
       ``SRC_CLASS`` and its complement for ``SRC_CLASS_N``, using the
       vector recorded with the element
   * - ``compare``
     - 1 for a read, except a read with ``TGT_DUMMY``, which gives 0. Always
       0 for a write
   * - ``pair_first``
     - 1 on the last repetition of operation ``k`` when operation ``k + 1``
       has ``link`` set and is expanded for the same token, else 0
   * - ``reread_ok``
     - 1 for a read unless it has ``pair_first`` set and operation ``k + 1``
       is a write. Always 0 for a write
   * - ``pattern``
     - The pattern index recorded with the element
   * - ``pc``
     - The pc of the element header
   * - ``pause_m1``
     - 0

The two operations of a pair are expanded for the same token and presented
in consecutive cycles. Once the first has been transferred, the second is
presented in the next cycle even if ``i_adv_en`` is low. A pair partner whose
guard does not hold is not expanded, and the operation before it then has
``pair_first`` clear. The checker requires equal guards in a pair, and this
case only arises in a program that bypassed the checker.

The address generator must return at least one token for each sweep and
mark the last one with ``events.sweep_last``. The sequencer uses that flag
alone to find the end of the element. A token with ``empty`` set comes from
a sweep that selects no word, and no operation is expanded for it.

Loops
~~~~~

``OPC_LOOP`` with count ``c`` opens a loop level and records the pc after
it. The body runs ``c`` times. ``OPC_LOOP_END`` closes the loop and goes on
to the next instruction in the last iteration, and otherwise returns to the
first instruction after the matching ``OPC_LOOP``. The iteration index counts
from 0 to ``c - 1``. Four levels can be open at once, with counts of 1 to
2\ :sup:`24`. The checker rejects a count of 0, and the sequencer would run
such a body once.

Pattern control
~~~~~~~~~~~~~~~

The sequencer keeps an 8-bit pattern index, a 16-bit class-value vector, a
4-bit changed class and an inert flag. ``OPC_PAT`` changes them as follows.
``ROM(rom5, i)`` is the Eulerian sequence entry of ``aq_euler_rom`` (the
5-bit sequence for ``rom5 = 1``), and it reads as 0 when ``i`` is outside
the selected table. With ``rom2g = 1`` the two loading operations use the
two-group table instead, as described below.

.. list-table::
   :header-rows: 1

   * - ``op``
     - Effect
   * - ``PAT_SET_INDEX`` (0)
     - index := ``index`` field
   * - ``PAT_STEP`` (1)
     - index := index + 1 (modulo 256)
   * - ``PAT_LOAD_ROM`` (2)
     - vector[4:0] := ROM(``rom5``, index), vector[15:5] := 0
   * - ``PAT_STEP_LOAD`` (3)
     - index := index + 1, then the load of ``PAT_LOAD_ROM`` with the new
       index
   * - ``PAT_SET_CLASS`` (4)
     - vector[``class_idx``] := 1
   * - ``PAT_CLEAR_CLASS`` (5)
     - vector[``class_idx``] := 0
   * - ``PAT_TOGGLE_CLASS`` (6)
     - vector[``class_idx``] := not vector[``class_idx``]
   * - ``PAT_SET_VECTOR`` (7)
     - vector := ``vector`` field

With ``rom2g = 1``, ``PAT_LOAD_ROM`` toggles ``vector[G(index, half)]`` and
``PAT_STEP_LOAD`` first adds 1 to the index and then toggles
``vector[G(index, half)]`` with the new index. ``G`` is the two-group table
below. For an index outside 1 to 129 the vector is left as it is.

The two Eulerian tables are below, one hexadecimal entry per index with bit
``i`` the value of class ``i``. The 4-bit table has 65 entries (index 0 to
64) and is the sequence of Table 5.1 of the thesis. The 5-bit table has 161
entries (index 0 to 160) and is an Eulerian circuit of the 5-cube. Both start and end at 0, and each step
changes one bit.

.. code-block:: text

   4-bit table
     0- 15  00 01 03 02 06 07 05 04 0C 0D 0F 0E 0A 0B 09 08
    16- 31  09 01 00 08 0A 02 03 0B 0F 07 06 0E 0C 04 05 0D
    32- 47  05 01 09 0D 0C 08 00 04 06 02 0A 0E 0F 0B 03 07
    48- 63  03 01 05 07 0F 0D 09 0B 0A 08 0C 0E 06 04 00 02
    64      00

   5-bit table
     0- 15  00 01 00 02 03 02 00 04 05 04 06 07 06 04 00 08
    16- 31  09 08 0A 0B 0A 08 0C 0D 0C 0E 0F 0E 0C 08 00 10
    32- 47  11 10 12 13 12 10 14 15 14 16 17 16 14 10 18 19
    48- 63  18 1A 1B 1A 18 1C 1D 1C 1E 1F 1D 1F 1B 19 1B 1F
    64- 79  17 15 17 13 11 13 17 1F 0F 0D 0F 0B 09 0B 0F 07
    80- 95  05 07 03 01 05 01 09 0D 09 01 11 15 11 19 1D 15
    96-111  1D 0D 05 15 05 0D 1D 19 09 19 11 01 03 0B 03 13
   112-127  1B 0B 1B 13 03 07 17 07 0F 1F 1E 1A 1E 16 12 16
   128-143  1E 0E 0A 0E 06 02 0A 02 12 1A 0A 1A 12 02 06 16
   144-159  06 0E 1E 1C 14 1C 0C 04 14 04 0C 1C 18 08 18 10
   160      00

All operations except ``PAT_SET_INDEX`` and ``PAT_STEP`` also update the
change state. The inert flag is set when the new vector equals the old one
and cleared otherwise. When they differ, the changed class becomes the index
of the lowest set bit of (new vector XOR old vector). When they are equal,
the changed class keeps its value.

Two-group table
~~~~~~~~~~~~~~~

The two-group Type-1 test writes one class of ``CFN_TWO_GROUP`` at a time,
in the order of the table below. Entry ``i`` (1 to 129) holds two writes,
``G(i, 0)`` and ``G(i, 1)``, and the 258 writes in table order are
``G(1, 0)``, ``G(1, 1)``, ``G(2, 0)`` and so on. Each line gives eight
entries from the index at its left, each entry as its two classes
``G(i, 0)`` then ``G(i, 1)``.

.. code-block:: text

     1-  8  44 53 02 15 32 00 61 52
     9- 16  23 11 45 66 70 33 02 47
    17- 24  30 22 03 74 11 56 37 75
    25- 32  24 43 11 32 66 54 40 22
    33- 40  03 65 27 54 37 66 01 22
    41- 48  33 10 75 14 46 75 57 21
    49- 56  13 47 04 40 74 56 05 57
    57- 64  63 32 47 11 05 54 77 43
    65- 72  71 17 32 26 60 75 66 54
    73- 80  21 57 66 73 11 32 61 03
    81- 88  32 20 15 47 23 65 54 77
    89- 96  46 15 62 10 07 71 33 26
    97-104  32 21 44 00 13 77 54 40
   105-112  74 56 00 65 42 06 65 47
   113-120  74 50 21 13 37 01 32 74
   121-128  56 25 00 16 70 61 20 36
   129-129  65

Starting from the all-zero vector, the 258 writes return to it. Treat the
classes as bits of an 8-bit vector, with group A in classes 0 to 3 and
group B in classes 4 to 7. The neighborhood of a base cell of class ``x``
holds ``x`` and the four classes of the other group, so its state is 5 bits
of the vector. Each write changes the state of five neighborhoods, namely the
one whose base class was written and the four of the other group. Over the
258 writes the state of each of the eight neighborhoods walks all 160 arcs of
its 5-bit graph (5 x 32), as the count in `Two-group Type-1 program`_
assumes. At least 256 writes are needed (1,280 arcs, 5 a write). The table
has two more, and 10 of its 1,290 arc steps walk an arc a second time.

Branches
~~~~~~~~

``OPC_BRANCH`` is taken when (condition XOR ``negate``) is 1. A taken branch
goes to ``target``, and otherwise execution goes on at pc + 1. The loop
conditions refer to the loop ``level`` levels out from the innermost open
loop (``level = 0`` is the innermost). They are false when that level has no
open loop.

.. list-table::
   :header-rows: 1

   * - ``cond``
     - Condition
   * - ``COND_ALWAYS`` (0)
     - 1
   * - ``COND_CLASS_EQ`` (1)
     - vector[``arg[3:0]``] equals vector[``arg[7:4]``]
   * - ``COND_CLASS_NE`` (2)
     - vector[``arg[3:0]``] differs from vector[``arg[7:4]``]
   * - ``COND_CHANGED_IS`` (3)
     - The changed class equals ``arg[3:0]``
   * - ``COND_INERT`` (4)
     - The inert flag
   * - ``COND_LOOP_ODD`` (5)
     - The iteration index of the selected loop is odd
   * - ``COND_LOOP_LAST`` (6)
     - The selected loop is in its last iteration
   * - ``COND_AGEN_EVENT`` (7)
     - Bit ``arg[2:0]`` of ``addr_evt_t`` was set on any token of the
       element whose header was executed last

For ``COND_AGEN_EVENT`` the bit index is the packed bit order of
``addr_evt_t``: 0 ``upper_half``, 1 ``sweep_last``, 2 ``array_edge``,
3 ``wl_last`` and 4 ``wl_first``. Indices 5 to 7 give 0. The events of all
tokens of that element are ORed, and the token of an empty sweep contributes
``sweep_last`` only. A branch on this condition is executed only once that
element has taken its last token (the one with ``sweep_last``), and it reads
the events of that element alone. Before the first element of a program all
events read as 0.

Pause and end
~~~~~~~~~~~~~

``OPC_PAUSE`` emits one ``OPK_PAUSE`` operation with
``pause_m1 = cycles - 1``. The scheduler drains the channel and pauses.
``OPC_END`` emits one ``OPK_END`` operation and stops fetching. In both
operations, all fields other than ``kind``, ``pause_m1`` and ``pc`` (the pc
of the instruction) are 0.

``OPC_END`` is executed once all earlier operations have been transferred
and no element is loaded or being expanded. When it is executed in cycle e,
its step shows on ``o_steps`` in e + 1 and ``OPK_END`` is presented from
e + 2. With ``OPC_END`` already at the head of the queue, e follows the
transfer of the last earlier operation directly, so exactly two cycles
without an operation lie between that transfer and ``OPK_END``.
``OPK_END`` is the last operation of a program. ``o_ended`` rises and
``o_running`` falls in the cycle after it is transferred, and an
``i_abort`` in the cycle of that transfer or later has no effect.

Steps and the bound
~~~~~~~~~~~~~~~~~~~

``o_steps`` counts the following, and nothing else:

.. list-table::
   :header-rows: 1

   * - Event
     - Steps
   * - An element executed (header and extension words together)
     - 1
   * - ``OPC_LOOP`` entered
     - 1
   * - ``OPC_LOOP_END`` executed, once per iteration
     - 1
   * - ``OPC_PAT``, ``OPC_BRANCH``, ``OPC_PAUSE``, ``OPC_END`` executed
     - 1
   * - An ``OPK_READ`` or ``OPK_WRITE`` operation transferred
     - 1
   * - An ``i_reread_issued`` pulse
     - 1

``OPK_PAUSE`` and ``OPK_END`` are covered by the step of their instruction
and do not count again. A full run of a program ends with
``o_steps`` equal to the instructions executed plus the read and write
operations plus the re-reads. The count keeps running after the end, because
re-reads of the last reads can still arrive.

An event shows on ``o_steps`` in the cycle after it. When the count shown in
cycle c is greater than ``i_bound``, ``o_bound_err`` is high from c + 1 until
the next start. If the step of ``OPC_END`` executed in cycle e makes the
count exceed the bound, ``o_bound_err`` rises in e + 2, the cycle in which
``OPK_END`` would first be presented, and ``OPK_END`` is not presented. A
program whose bound is exactly its step count ends normally, and one with a
bound one lower ends with a bound error and no ``OPK_END``.
In the cycle in which ``o_steps`` first exceeds the bound, one more
operation can be transferred and one more instruction executed. From the
next cycle on, only the rest of an open pair is transferred (see
`Abort`_). With no re-reads, the final count is at most the bound plus 4 plus
the number of such pair partners.

Abort
~~~~~

The sequencer registers ``i_abort``, so a one-cycle pulse is enough. An
abort has an effect only while ``o_running`` is high. The stop cycle s is the
first cycle from a + 1 on in which no pair is open, where a is the cycle with
``i_abort`` high. It is a + 1 unless the first operation of a pair has been
transferred and its partner has not. The partner is then transferred first,
and a partner that itself opens a pair is followed by its partner in the same
way.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Sequencer
   * - a
     - Runs normally. An operation, a sweep and a token can be transferred
       and an instruction executed.
   * - a + 1 to s
     - No instruction is executed, no new request is made and no token is
       taken. ``o_op_valid`` is low except for a pair partner.
       ``o_sweep_valid`` can still be high, and a presented sweep can still
       be transferred.
   * - s + 1
     - ``o_running`` and ``o_sweep_valid`` are low, and ``o_agen_flush`` is
       high for this cycle only.

An operation presented but not transferred, ``OPK_END`` included, is
withdrawn in a + 1. A sweep transferred up to cycle s is dropped by
the flush and gives no token. No ``OPK_END`` is emitted and ``o_ended`` stays
low. Instruction returns still in flight are discarded when they arrive. The
operations transferred before the stop are a prefix of the stream of the
program.

A bound error stops the sequencer in the same way, with the cycle in which
``o_bound_err`` rises in place of a + 1.

Throughput
~~~~~~~~~~

The sequencer emits one operation per cycle while tokens arrive and while
``i_op_ready`` and ``i_adv_en`` are high. An element of one operation thus
sweeps one word per cycle. The first operation of a token is presented two
cycles after the token is taken (one cycle in the token register, one in the
output register). The gaps the sequencer adds are listed below. Gaps caused
by the address generator, such as the latency from a sweep to its first
token, come on top.

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles without an operation
   * - Inside an element
     - 0, except 1 for each token on which no guard holds and for the token
       of an empty sweep
   * - Between two elements, with the next element loaded in time
     - 0
   * - Executing an element header and its extension words
     - 1 + ``ext_words`` cycles, spent while the previous element sweeps
   * - ``OPC_LOOP``, ``OPC_PAT``, not-taken ``OPC_BRANCH``
     - 1 cycle each, spent while the previous element sweeps
   * - Taken ``OPC_BRANCH``, ``OPC_LOOP_END`` looping back
     - 4 cycles when each request is granted as it is presented, spent while
       the previous element sweeps
   * - ``COND_AGEN_EVENT`` branch
     - Waits for the last token of the previous element. The next sweep
       starts only after it
   * - ``OPC_PAUSE``
     - Waits until all earlier operations have left the expander
   * - ``OPC_END``
     - 2 cycles after the last earlier operation is transferred (see `Pause
       and end`_)

The control instructions between two elements are executed while the first
element sweeps. They cost cycles at the operation port only when that
element has fewer operations than they need cycles. The elements of the
tiled Type-1 neighborhood test are a fifth of the words tested long. The
sequencer adds no cycles between them, and only the start latency of the
address generator remains at each element boundary.
