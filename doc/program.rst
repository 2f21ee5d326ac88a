Program format
--------------

A program is a list of 128-bit words in the program store, executed from
pc 0. The store holds 512 words (pc 0 to 511). Each instruction is one word,
except an element, which is a header word followed by up to three extension
words. The opcode is placed in bits 127:124 of each word. ``OPC_ILLEGAL`` is
0, so a word that was never written (all zeros) is rejected.

When you write START, the program checker (``aq_prog_check``) reads the
program from pc 0 and validates it. It either rejects the program with an
error code and the pc of the failing word, or accepts it and reports its
bound, the largest number of sequencer steps the program can take. No channel
starts on a rejected program.

Opcodes
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Opcode
     - Value
     - Instruction
   * - ``OPC_ILLEGAL``
     - 0
     - Not valid
   * - ``OPC_ELEM``
     - 1
     - Element header
   * - ``OPC_EXT``
     - 2
     - Element extension word, valid only right after a header or another
       extension word of the same element
   * - ``OPC_LOOP``
     - 3
     - Loop begin
   * - ``OPC_LOOP_END``
     - 4
     - Loop end
   * - ``OPC_PAT``
     - 5
     - Pattern control
   * - ``OPC_BRANCH``
     - 6
     - Forward conditional branch
   * - ``OPC_PAUSE``
     - 7
     - Pause with refresh suppressed
   * - ``OPC_END``
     - 8
     - End of program
   * - (none)
     - 9 to 15
     - Not valid

Bits not listed in the tables below are reserved. The checker ignores them,
and you should write them as 0.

Element header
~~~~~~~~~~~~~~

The header (``insn_elem_t``) holds the sweep and the first four operations.
An element has ``ops_m1 + 1`` operations, from 1 to 16. Operation ``k`` is
entry ``k mod 4`` of word ``k / 4`` of the element, where word 0 is the
header. The header thus carries operations 0 to 3, and extension word ``j``
carries operations ``4j`` to ``4j + 3``. Entries past operation ``ops_m1``
are ignored.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``opcode``
     - 127:124
     - ``OPC_ELEM``
   * - ``ext_words``
     - 123:122
     - Number of extension words that follow (0 to 3)
   * - ``ops_m1``
     - 121:118
     - Operation count minus one
   * - ``order``
     - 117:116
     - ``ORDER_ROW`` (0), ``ORDER_COL`` (1), ``ORDER_ZIGZAG`` (2)
   * - ``down``
     - 115
     - Sweep from the high address down
   * - ``sel``
     - 114:111
     - Word selection, ``SEL_ALL`` (0) to ``SEL_CHANGED_BASES`` (11)
   * - ``sel_arg``
     - 110:107
     - Selection argument
   * - ``class_fn``
     - 106:103
     - Cell class function, ``CFN_NONE`` (0) to ``CFN_RES_OPEN`` (8)
   * - ``bank_lo``, ``bank_hi``
     - 102:99, 98:95
     - Bank range
   * - ``row_lo``, ``row_hi``
     - 94:78, 77:61
     - Physical row range
   * - ``col_lo``, ``col_hi``
     - 60:55, 54:49
     - Physical column-word range
   * - (reserved)
     - 48
     -
   * - ``ops[3:0]``
     - 47:0
     - Operations 0 to 3, entry ``i`` in bits ``12i + 11`` to ``12i``

Extension word
~~~~~~~~~~~~~~

An extension word (``insn_ext_t``) has ``OPC_EXT`` in bits 127:124, four
operations in bits 47:0 in the same layout as the header, and bits 123:48
reserved.

Operation
~~~~~~~~~

Each operation (``uop_t``) is 12 bits. The bit numbers below are within the
operation. Bit ``b`` of entry ``i`` is thus word bit ``12i + b``.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``write``
     - 11
     - 1 for a write, 0 for a read
   * - ``src``
     - 10:9
     - ``SRC_ZERO`` (0), ``SRC_ONE`` (1), ``SRC_CLASS`` (2),
       ``SRC_CLASS_N`` (3)
   * - ``target``
     - 8:7
     - ``TGT_CURRENT`` (0), ``TGT_DUMMY`` (1), ``TGT_CONJUGATE`` (2),
       ``TGT_ADJOINING`` (3)
   * - ``repeat_m1``
     - 6:3
     - Repeat count minus one (1 to 16 repeats)
   * - ``link``
     - 2
     - Back-to-back pair with the previous operation
   * - ``guard``
     - 1:0
     - ``GUARD_NONE`` (0), ``GUARD_WL_FIRST`` (1), ``GUARD_WL_LAST`` (2),
       ``GUARD_EDGE`` (3)

Control instructions
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Instruction
     - Field
     - Bits
     - Meaning
   * - ``OPC_LOOP`` (``insn_loop_t``)
     - ``count``
     - 24:0
     - Iteration count itself, 1 to 2\ :sup:`24`
   * - ``OPC_LOOP_END``
     - (none)
     -
     -
   * - ``OPC_PAT`` (``insn_pat_t``)
     - ``op``
     - 123:121
     - ``PAT_SET_INDEX`` (0) to ``PAT_SET_VECTOR`` (7)
   * -
     - ``rom5``
     - 120
     - Use the 5-bit Eulerian sequence
   * -
     - ``class_idx``
     - 119:116
     - Class for the set, clear and toggle operations
   * -
     - ``index``
     - 115:108
     - Pattern index for ``PAT_SET_INDEX``, 0 to 160
   * -
     - ``vector``
     - 107:92
     - Class-value vector for ``PAT_SET_VECTOR``
   * -
     - ``rom2g``
     - 91
     - Use the two-group table (takes precedence over ``rom5``)
   * -
     - ``half``
     - 90
     - Write of the two-group entry, 0 for the first and 1 for the second
   * - ``OPC_BRANCH`` (``insn_branch_t``)
     - ``cond``
     - 123:120
     - ``COND_ALWAYS`` (0) to ``COND_AGEN_EVENT`` (7)
   * -
     - ``negate``
     - 119
     - Invert the condition
   * -
     - ``level``
     - 118:117
     - Loop level for the loop conditions
   * -
     - ``target``
     - 116:108
     - pc to go to when taken
   * -
     - ``arg``
     - 107:92
     - Condition argument
   * - ``OPC_PAUSE`` (``insn_pause_t``)
     - ``cycles``
     - 32:0
     - Pause length itself, 1 to 2\ :sup:`32` cycles
   * - ``OPC_END``
     - (none)
     -
     -

Checking
~~~~~~~~

The checker first checks the geometry, the scrambles and the refresh
interval of the configuration. It then reads the program one word a cycle
from pc 0 until it reaches the first ``OPC_END``, and words after that are
not read. It stops at the first error and reports it with its code and pc.
Geometry, scramble and refresh errors report pc 0. Of the three configuration
errors, ``CHK_GEOMETRY`` is reported first, then ``CHK_SCRAMBLE``, then
``CHK_REFRESH``.

.. list-table::
   :header-rows: 1

   * - Code
     - Value
     - The program or configuration is rejected when
   * - ``CHK_OK``
     - 0
     - (accepted)
   * - ``CHK_ILLEGAL_OPCODE``
     - 1
     - An instruction word has opcode 0 or 9 to 15, or ``OPC_EXT`` where no
       extension word is due. A branch has ``cond`` 8 to 15.
   * - ``CHK_LOOP_UNBALANCED``
     - 2
     - ``OPC_LOOP_END`` comes with no loop open, or ``OPC_END`` with a loop
       open.
   * - ``CHK_LOOP_DEPTH``
     - 3
     - ``OPC_LOOP`` comes with four loops already open.
   * - ``CHK_COUNT_RANGE``
     - 4
     - A loop count is 0 or above 2\ :sup:`24`, or a pause length is 0 or
       above 2\ :sup:`32`.
   * - ``CHK_BOUND_OVERFLOW``
     - 5
     - The bound reaches 2\ :sup:`48`.
   * - ``CHK_ADDR_RANGE``
     - 6
     - An element breaks ``bank_lo <= bank_hi <= banks_m1``,
       ``row_lo <= row_hi < 2^row_bits`` or
       ``col_lo <= col_hi < 2^col_bits``. The full 4-bit bank fields are
       compared in both builds.
   * - ``CHK_GEOMETRY``
     - 7
     - ``row_bits`` is 0 or above 17, ``col_bits`` is above 6, or
       ``banks_m1`` is not below the bank count of the build. The last case
       cannot arise from the registers, because GEOMETRY stores only BW
       bits of ``banks_m1``.
   * - ``CHK_SCRAMBLE``
     - 8
     - The row or column scramble is not a bijection (see below).
   * - ``CHK_BRANCH_TARGET``
     - 9
     - A branch target breaks the branch rules (see below).
   * - ``CHK_PAIR_LINK``
     - 10
     - A linked operation breaks the pair rules (see below).
   * - ``CHK_NO_END``
     - 11
     - The word at pc 511 is reached and is not ``OPC_END``.
   * - ``CHK_ELEM_FORMAT``
     - 12
     - An element breaks the format rules (see below).
   * - ``CHK_PATTERN``
     - 13
     - ``PAT_SET_INDEX`` has an index of 161 or more.
   * - ``CHK_EMPTY_SWEEP``
     - 14
     - The sweep of an element selects no word whatever the pattern state
       (see below).
   * - ``CHK_REFRESH``
     - 15
     - The refresh interval is not 0 and is too short for operations to
       progress (see below).
   * - ``CHK_REGION``
     - 16
     - An element's row range does not suit its targets, or its
       resistive-open zigzag does not suit its rows or the direction of the
       first one (see below).

The scramble rules apply to the row permutation over the low ``row_bits``
entries and to the column permutation over the low ``col_bits`` entries.
Each entry ``i`` below the bit count must hold a value below the bit count,
and no two of them may be equal. All XOR mask bits at or above the bit count
must be 0. Entries at or above the bit count are ignored.

An element is rejected with ``CHK_ELEM_FORMAT`` in these cases:

- its operation count does not fit its extension words, that is
  ``4 x ext_words < ops_m1 + 1 <= 4 x (ext_words + 1)`` is false,
- a word where an extension word is due does not have ``OPC_EXT``,
- ``order`` is 3, ``sel`` is above 11 or ``class_fn`` is above 8,
- ``order`` is ``ORDER_COL`` and ``sel`` is ``SEL_ONE_PER_WL``,
- ``order`` is ``ORDER_COL``, ``class_fn`` is ``CFN_TILE5`` and ``sel`` is a
  word-line selection (``SEL_WL_TC`` to ``SEL_WL_LAST_TC``),
- an operation with ``SRC_CLASS`` or ``SRC_CLASS_N`` has a target other than
  ``TGT_CURRENT``.

The two column-order cases are the ones the address generator does not
define (see `Selections`_). All other combinations of ``order``, ``sel`` and
``class_fn`` are accepted.

An operation ``k`` with ``link`` set forms a back-to-back pair with
operation ``k - 1``. It is rejected with ``CHK_PAIR_LINK`` when ``k`` is 0,
when operation ``k - 1`` is itself linked (no chains of three), when either
of the two has ``repeat_m1`` other than 0, or when their guards or targets
differ. Two different targets are two different rows of one bank, which
would need a precharge and an activation between the two commands.

An element is rejected with ``CHK_REGION`` in the cases below, in which the
algorithm it belongs to would miss faults or report false ones. Reads and
writes count alike.

- One of its operations has ``TGT_DUMMY`` and its rows are not exactly 0 to
  ``M - 1``, where ``M = 2^row_bits``.
- One of its operations has ``TGT_ADJOINING`` and its rows are not whole
  word-line pairs (``row_lo`` is odd or ``row_hi`` is even).
- One of its operations has ``TGT_CONJUGATE`` and the conjugate row (see
  `Tokens`_) of a row of the element lies outside its rows. With
  ``row_bits`` of 3 or more this is the case unless ``row_lo <= 1`` and
  ``row_hi >= M - 2``. With ``row_bits`` of 1 or 2 it is the case unless
  the rows are whole word-line pairs.
- Its ``order`` is ``ORDER_ZIGZAG``, its ``class_fn`` is ``CFN_RES_OPEN``
  and it covers an odd number of rows (``row_lo`` and ``row_hi`` have the same
  parity).
- Its ``order`` is ``ORDER_ZIGZAG``, its ``class_fn`` is ``CFN_RES_OPEN``,
  and its ``down`` differs from that of the first such element of the
  program.

Only operations up to ``ops_m1`` count, and the error is reported at the
element's last word. The direction rule compares elements in program order
(pc order), whatever their banks, rows and columns, and whether or not a
branch skips them. The first resistive-open zigzag of the program sets the
direction, and ``CHK_REGION`` is reported at the last word of the first one
that differs. Elements after ``OPC_END`` are never read, so they do not
count. Other class functions, orders and targets have no row-range rule.

An element whose sweep can select no word is rejected with
``CHK_EMPTY_SWEEP``. The checker decides this without the pattern state. It
rejects a sweep only when it selects no word for every value of the changed
class. For each conjugate type ``t`` (0 and 1) it applies the row
limits of the selection (the half boundary and the first and last T-C word
lines of type ``t``, see `Selections`_) and looks for a word in the
first 20 rows and the first 5 columns of what is left. A word counts when
its row passes the row filter of the selection for ``t`` and its class passes
the test below. Because each selection repeats with a period of 4 or 5 along
a row and of 20 rows down a column, this finds a word whenever the sweep has
one.

.. list-table::
   :header-rows: 1

   * - Selection
     - A word counts when
   * - ``SEL_ALL``, ``SEL_CLASS_CHANGED``, ``SEL_CHANGED_BASES``
     - Always
   * - ``SEL_CLASS``
     - Its class equals ``sel_arg``
   * - ``SEL_GROUP``
     - Bits 3:2 of its class equal ``sel_arg[1:0]``
   * - Word-line selections with ``sel_arg[1:0]`` of 1 or 2
     - Bit 1 of its class equals ``t``
   * - Word-line selections with ``sel_arg[1:0]`` of 0 or 3
     - Always

For example, ``SEL_CLASS`` 5 with ``CFN_DELTA`` is rejected, and so is
``SEL_HALF_UPPER`` over rows that all lie below ``M / 2``. ``SEL_WL_LAST_TC``
over the rows ``M - 2`` and ``M - 1`` is accepted, although it selects no
word when the changed class has ``t = 0``. The address generator handles
that case at run time (see `Tokens`_). The error is reported at the last
word of the element.

A refresh interval ``t_refi`` other than 0 is rejected with ``CHK_REFRESH``
when it is below ``t_rfc + t_rp + max(t_ras, t_wr) + t_rcd + 16``, taken
with the programmed values as they are (a 0 counts as 0 here). Because a
refresh interval is counted from one REF to the next, an accepted setting
leaves at least ``t_rp + max(t_ras, t_wr) + t_rcd + 16`` cycles after each
tRFC for an activation and its column commands before the next refresh falls
due.

A branch target must be above the pc of the branch, must be the first word of
an instruction (not an extension word), and must lie in the same innermost
loop body as the branch. The ``OPC_LOOP_END`` that closes that body is a
legal target, and so is an ``OPC_LOOP`` in the same body. At the top level
the body ends at ``OPC_END``, which is a legal target. A branch stays pending
from its pc until the scan reaches its target, and at most eight branches can
be pending at once. The ninth is rejected. The branches that land on a word
are released before that word is checked, so a branch at the target of
pending branches counts only against the branches that remain.

For example, in the program below the branch at pc 2 leaves the body of
loop B, so the program is rejected with ``CHK_BRANCH_TARGET`` at pc 4.

.. code-block:: text

   0  OPC_LOOP      count 2        loop A
   1  OPC_LOOP      count 3        loop B
   2  OPC_BRANCH    target 5
   3  OPC_ELEM
   4  OPC_LOOP_END                 closes B
   5  OPC_ELEM
   6  OPC_LOOP_END                 closes A
   7  OPC_END

Error order
~~~~~~~~~~~

The checker reports the first error in program order. A branch-target error
is reported where the scan finds it, which can be after the branch:

.. list-table::
   :header-rows: 1

   * - Branch-target case
     - Reported at
   * - Target not above the branch, or eight branches already pending
     - The branch
   * - Target is an extension word or lies in another loop body
     - The target word
   * - Target lies after the ``OPC_LOOP_END`` that closes the body of the
       branch
     - That ``OPC_LOOP_END``
   * - Target lies after ``OPC_END``
     - ``OPC_END``

When one word has several errors, the first one in this list is reported:

#. ``CHK_BRANCH_TARGET`` for a pending branch whose target is this word.
#. ``CHK_NO_END`` at pc 511 for any word but an ``OPC_END`` instruction. A
   word at pc 511 where an extension word is due is not one.
#. The checks of the word itself, in the order below.
#. ``CHK_REGION``, for the last word of an element.
#. ``CHK_EMPTY_SWEEP``, for the last word of an element.
#. ``CHK_BOUND_OVERFLOW``, for the last word of an element, an
   ``OPC_LOOP_END`` or ``OPC_END``.

.. list-table::
   :header-rows: 1

   * - Word
     - Checks, in order
   * - Element header
     - ``CHK_ELEM_FORMAT`` for the operation count, ``order``, ``sel``,
       ``class_fn`` or their combination, then ``CHK_ADDR_RANGE``, then the
       operations
   * - Extension word
     - ``CHK_ELEM_FORMAT`` for the opcode, then the operations
   * - Operations of one word
     - The lowest-numbered operation with an error. For one operation,
       ``CHK_ELEM_FORMAT`` comes before ``CHK_PAIR_LINK``.
   * - ``OPC_LOOP``
     - ``CHK_LOOP_DEPTH``, then ``CHK_COUNT_RANGE``
   * - ``OPC_LOOP_END``
     - ``CHK_LOOP_UNBALANCED``, then ``CHK_BRANCH_TARGET``
   * - ``OPC_PAT``
     - ``CHK_PATTERN``
   * - ``OPC_BRANCH``
     - ``CHK_ILLEGAL_OPCODE`` for ``cond``, then ``CHK_BRANCH_TARGET``
   * - ``OPC_PAUSE``
     - ``CHK_COUNT_RANGE``
   * - ``OPC_END``
     - ``CHK_LOOP_UNBALANCED``, then ``CHK_BRANCH_TARGET``
   * - Any other opcode
     - ``CHK_ILLEGAL_OPCODE``

Bound
~~~~~

The bound is the largest number of sequencer steps the program can take,
counted as in `Steps and the bound`_. The checker assumes that no branch is
taken, that the whole range of an element is swept whatever its selection,
and that each read is re-read R times, where R is the re-read count of the
MODE register at the time of the check. For an element it counts

``1 + W x S``, with ``W = (bank_hi - bank_lo + 1) x (row_hi - row_lo + 1) x
(col_hi - col_lo + 1)``

and ``S`` the sum over its operations of ``(repeat_m1 + 1) x (1 + R)`` for a
read and ``repeat_m1 + 1`` for a write. A loop counts
``1 + count x (body + 1)``, where ``body`` is the bound of the instructions
between ``OPC_LOOP`` and its ``OPC_LOOP_END``, counted by these same rules.
Any other instruction, including ``OPC_END``, counts 1.

The checker keeps one partial sum per open loop level and one for the top
level, and compares them with 2\ :sup:`48` only at the points below. You
need this to predict the pc of ``CHK_BOUND_OVERFLOW``:

.. code-block:: text

   d = 0, sum[0] = 0
   element, at its last word:  sum[d] += 1 + W x S;        check sum[d]
   OPC_LOOP:                   sum[d] += 1; d += 1; sum[d] = 0; cnt[d] = count
   OPC_LOOP_END:               sum[d-1] += cnt[d] x (sum[d] + 1); d -= 1;
                               check sum[d]
   OPC_PAT, OPC_BRANCH,
   OPC_PAUSE:                  sum[d] += 1
   OPC_END:                    sum[0] += 1;                check sum[0]

A check fails when the exact value reaches 2\ :sup:`48`, and the bound is
``sum[0]`` after ``OPC_END``. It is 48 bits wide and is given to the
sequencer of each channel with the start.

Two-group Type-1 program
~~~~~~~~~~~~~~~~~~~~~~~~

The two-group Type-1 test (TLAPNPSF1G) steps through the two-group table of
the sequencer with ``rom2g`` set. Each class write is followed by a read of
the base cells whose neighborhoods it changed. Its program is the list of
words below. Every element has ``ext_words`` 0, ``ops_m1`` 0, ``order``
``ORDER_ROW``, ``down`` 0, ``class_fn`` ``CFN_TWO_GROUP`` and the bank, row
and column ranges of the region. Its one operation has ``src``
``SRC_CLASS``, ``target`` ``TGT_CURRENT`` and ``repeat_m1``, ``link`` and
``guard`` 0. Fields not listed are 0.

.. list-table::
   :header-rows: 1

   * - pc
     - Word
     - Fields
     - Words visited
   * - 0
     - ``OPC_ELEM``
     - ``sel`` ``SEL_ALL``, ``write`` 1
     - N
   * - 1
     - ``OPC_ELEM``
     - ``sel`` ``SEL_ALL``, ``write`` 0
     - N
   * - 2
     - ``OPC_LOOP``
     - ``count`` 129
     -
   * - 3
     - ``OPC_PAT``
     - ``op`` ``PAT_STEP_LOAD``, ``rom2g`` 1, ``half`` 0
     -
   * - 4
     - ``OPC_ELEM``
     - ``sel`` ``SEL_CLASS_CHANGED``, ``write`` 1
     - N(c)
   * - 5
     - ``OPC_ELEM``
     - ``sel`` ``SEL_CHANGED_BASES``, ``write`` 0
     - N(c) and the words of the other group
   * - 6
     - ``OPC_PAT``
     - ``op`` ``PAT_LOAD_ROM``, ``rom2g`` 1, ``half`` 1
     -
   * - 7
     - ``OPC_ELEM``
     - ``sel`` ``SEL_CLASS_CHANGED``, ``write`` 1
     - N(c)
   * - 8
     - ``OPC_ELEM``
     - ``sel`` ``SEL_CHANGED_BASES``, ``write`` 0
     - N(c) and the words of the other group
   * - 9
     - ``OPC_LOOP_END``
     -
     -
   * - 10
     - ``OPC_END``
     -
     -

N is the number of words of the region and N(c) the number of words of the
class c written by the ``OPC_PAT`` before the element. Because START clears
the pattern index and the vector, the first ``PAT_STEP_LOAD`` reads entry 1.
The table writes class 7 34 times and each other class 32 times, so the
program takes 194N + 2A + 4 N(7) operations on any region, where A is the
number of words of classes 0 to 3. When the region holds all classes
equally, as it does when its rows are a multiple of 2 and its columns a
multiple of 4, this is 195.5N. On any other region the program covers the
same arcs, and only the count differs. For example, a region of 5 rows by 3
columns starting at row 1 and column 3 holds A = 8 and N(7) = 1 and takes
2,930 operations.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width or type
     - Meaning
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - Configuration (geometry, scrambles, refresh interval, re-read count)
   * - ``i_start``
     - in
     - 1
     - Pulse. Starts a check, taken only while ``o_busy`` is low
   * - ``o_chk_req``, ``o_chk_addr``
     - out
     - 1, 9
     - Program store read request and its pc
   * - ``i_chk_gnt``
     - in
     - 1
     - Request granted in this cycle
   * - ``i_chk_rvalid``, ``i_chk_rdata``
     - in
     - 1, 128
     - Read data, in the cycle after the grant
   * - ``o_busy``
     - out
     - 1
     - Level. High from the cycle after ``i_start`` up to and including the
       cycle of ``o_done``
   * - ``o_done``
     - out
     - 1
     - One-cycle pulse at the end of the check
   * - ``o_err``
     - out
     - ``chk_err_e`` (5)
     - Error code, valid with ``o_done`` and held until the next start
   * - ``o_err_pc``
     - out
     - 9
     - pc of the failing word, 0 with ``CHK_OK``, held until the next start
   * - ``o_bound``
     - out
     - 48
     - The bound with ``CHK_OK``, 0 after an error, held until the next
       start

With ``i_start`` in cycle s, the checker receives pc 0 in s + 3 and one word
a cycle after that, except after the words that start a bound product (see
`Bound arithmetic`_). A configuration error gives ``o_done`` in s + 2. Any
other check gives ``o_done`` no later than cycle s + W + 7 + 46 E + 37 L,
where W is the number of words read, E the number of elements read and L the
number of ``OPC_LOOP_END`` words read. The longest check, of 511 one-word
elements followed by ``OPC_END``, gives ``o_done`` by cycle s + 23,003. A check
of the same program and configuration always takes the same number of cycles,
whatever register accesses come during it and whatever earlier checks and
tests left behind.

Program store
~~~~~~~~~~~~~

The store (``aq_prog_store``) holds 512 words. It serves one read or write a
cycle, with read data one cycle after the grant. The requesters are served in
this priority:

#. The checker. It asks for the store only while it scans the program. No
   channel fetches during a check.
#. The register window (whole 128-bit instructions). The register file
   refuses program writes while the engine is busy, so during a test it only
   reads, and a read takes one cycle from the fetches.
#. The fetches of the channel sequencers.

In independent mode one requesting channel is granted a cycle, round robin.
After reset the lowest-numbered requesting channel goes first. After each
fetch grant, the next grant goes to the lowest-numbered requesting channel
above the one just granted, or, if none of those requests, to the
lowest-numbered requesting channel. Only fetch grants move this order. A
cycle given to the checker or the register window and a START leave it as it
is.

In lockstep mode all requesting channels are granted in the same cycle with
one read of the pc of the lowest-numbered requesting channel, and each of them
receives that word. The members of a lockstep group run the same program from
the same start under one advance enable, so their requests carry the same pc
in the same cycle.

Each grant gives exactly one read-data cycle (``o_fetch_valid`` for the
granted channels, ``o_reg_rvalid`` or ``o_chk_rvalid``) in the next cycle.
Read data come back in grant order. A write gives none.

No request is granted while ``rst_n`` is low, and a request in the first
cycle after reset is served normally. A reset does not clear the program.
It ends a check in progress without ``o_done``, and the register file must
then treat the check as not done.

Bound arithmetic
~~~~~~~~~~~~~~~~

The checker computes the bound with one multiply-accumulate unit, one product
after another. An element takes five products after its last word, an
``OPC_LOOP_END`` three and ``OPC_END`` one. While they run, the checker does
not ask for the store, and it then reads on from the next word.
