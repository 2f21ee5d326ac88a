Algorithm library
=================

The engine runs the test algorithms of "Fault Models, Algorithms and
Built-in Techniques for Testing DRAM Memory Circuits" as programs of
elements, pattern instructions, loops and branches. The programs use the
instruction fields of the Program format section and the cell classes,
selections and targets of the Array topology and address generation
section.

Counts are given in word operations, with N the number of words that the
sweeps of the program cover. A word holds one cell of each mat at the same
physical position. One word write therefore writes a class in all mats, and
the counts per cell in the thesis hold per word. Where a class holds a
fraction of the words (N/5, N/8), the fraction is exact when the column
count of a row is a multiple of the class period and approximate
otherwise.

.. list-table::
   :header-rows: 1

   * - Algorithm
     - Thesis section
     - Word operations of the program
     - Thesis formula
     - Class function
   * - March C-
     - 4.3.2
     - 10N
     - 10N
     - ``CFN_NONE``
   * - March A
     - 4.3.2
     - 15N
     - 15N
     - ``CFN_NONE``
   * - March B
     - 4.3.2
     - 17N
     - 17N
     - ``CFN_NONE``
   * - March RAW1
     - 4.3.3
     - 13N
     - 13N
     - ``CFN_NONE``
   * - March RAW
     - 4.3.3
     - 26N
     - 26N
     - ``CFN_NONE``
   * - March MD2
     - 4.3.3
     - 66N
     - 70N (its listing has 66 operations)
     - ``CFN_NONE``
   * - TLAPNPSF1T, tiled Type-1
     - 4.4.2
     - 194N
     - 194N
     - ``CFN_TILE5``
   * - TLAPNPSF1G, two-group Type-1
     - 4.4.2
     - 195.5N, or 226N over the 5-bit sequence
     - 195.5N
     - ``CFN_TWO_GROUP``
   * - TLAPNPSFΔT, Delta-type
     - 5.4.3
     - 82N
     - 82N
     - ``CFN_DELTA``
   * - TLAPNPSFBLΔT, bit-line influence
     - 5.5.2
     - 82N + 33 (3C + M)
     - 82N + 132 sqrt(N)
     - ``CFN_DELTA``
   * - TLAPNPWSFΔT, word-line sensitive
     - 5.6.2
     - 82N + 8M
     - 82N + 8 sqrt(N)
     - ``CFN_DELTA``
   * - TLAPNPWSMΔT, word-line sensitive, multiple faults
     - 5.6.3
     - 90N + 8M
     - 90N + 8 sqrt(N)
     - ``CFN_DELTA``
   * - TLNLTF1G, neighborhood leakage and transition
     - 6.6 and 8.3
     - 26N
     - 26N
     - ``CFN_NLTF``
   * - Resistive-open test
     - 7.7
     - 5N, or (3 + 2R)N with R reads per word
     - 5N
     - ``CFN_RES_OPEN``

In the folded tests C is the number of column words of a row in the sweep
and M the number of rows, and the terms in C and M are counted once per bank.
For one bank with M = C they are the terms in sqrt(N) of the thesis.

Notation
--------

An element is written as its order and direction followed by its
operations, for example ``ROW up, SEL_ALL: r0, w1``. ``up`` and ``down`` set
``down`` to 0 and 1, and an element that the thesis leaves free (⇕) runs up.
In the operation list ``r`` and ``w`` are a read and a write, followed by
the data source. ``0`` and ``1`` stand for ``SRC_ZERO`` and ``SRC_ONE``,
``c`` for ``SRC_CLASS`` (the pattern value of the class of the cell) and
``~c`` for ``SRC_CLASS_N``. A ``+`` joins two operations into a
back-to-back pair (the second one has ``link`` set). ``r@dummy`` reads the
dummy word line of the token, and ``first:`` puts ``GUARD_WL_FIRST`` on an
operation. Pattern instructions are written by their ``pat_op_e`` name.
Unless an element says otherwise it covers all banks, rows and columns of
the test.

The data written or expected for a pattern value is the stored charge
state. The true/complement map of the configuration therefore decides the
logical data of each bit, and you must set that map for the array under test
before you run any of the topological tests.

March tests
-----------

The march tests use ``CFN_NONE``, ``SEL_ALL`` and ``ORDER_ROW``. The bank
loop then runs inside the row loop, and the scheduler can stream each
activated row.

.. code-block:: text

   March C-   ROW up: w0
              ROW up: r0, w1
              ROW up: r1, w0
              ROW down: r0, w1
              ROW down: r1, w0
              ROW up: r0

   March A    ROW up: w0
              ROW up: r0, w1, w0, w1
              ROW up: r1, w0, w1
              ROW down: r1, w0, w1, w0
              ROW down: r0, w1, w0

   March B    ROW up: w0
              ROW up: r0, w1, r1, w0, r0, w1
              ROW up: r1, w0, w1
              ROW down: r1, w0, w1, w0
              ROW down: r0, w1, w0

The dynamic-fault tests apply the two operations that sensitize a fault as
a back-to-back pair. In March RAW1 and March RAW each write is linked to
the read that follows it.

.. code-block:: text

   March RAW1 ROW up: w0
              ROW up: w0 + r0
              ROW up: r0
              ROW up: w1 + r1
              ROW up: r1
              ROW up: w1 + r1
              ROW up: r1
              ROW up: w0 + r0
              ROW up: r0

   March RAW  ROW up: w0
              ROW up: r0, w0 + r0, r0, w1 + r1
              ROW up: r1, w1 + r1, r1, w0 + r0
              ROW down: r0, w0 + r0, r0, w1 + r1
              ROW down: r1, w1 + r1, r1, w0 + r0
              ROW up: r0

March MD2 has four elements of 16 operations, which fill the header and
all three extension words of an element. The operations of each element are
applied as eight back-to-back pairs (the first and second operation, the
third and fourth, and so on). In the thesis the listing of the second
element ends in ``w1, w0, w0, w1``, which would leave the cells at 1 before
the third element reads 0. The program therefore takes the second and fourth
elements as the complements of the first and third, which all legible
operations match. The cost of 70N in the thesis does not agree with its
listing (see the table above). The program follows the listing, because the
thesis prints no other form of the test.

.. code-block:: text

   March MD2  ROW up: w0
              ROW up:   r0+w1, w1+r1, w1+w1, r1+w0, w0+r0, w0+w0, r0+w1, w0+w1
              ROW up:   r1+w0, w0+r0, w0+w0, r0+w1, w1+r1, w1+w1, r1+w0, w1+w0
              ROW down: r0+w1, r1+w1, r1+r1, r1+w0, r0+w0, r0+r0, r0+w1, w0+w1
              ROW down: r1+w0, r0+w0, r0+r0, r0+w1, r1+w1, r1+r1, r1+w0, w1+w0
              ROW up: r0

Tiled Type-1 test
-----------------

TLAPNPSF1T uses the Type-1 neighborhood of five cells with the tiling of
Figure 4.2(a) (``CFN_TILE5``, classes 0 to 4) and the 5-bit Eulerian
sequence of the pattern ROM (161 nodes from the all-zero node). Bit ``k`` of
the ROM vector is the pattern value of class ``k``.

The 5-bit sequence is the Eulerian circuit of the 5-bit graph that
Hierholzer's method builds from node 0 when it always leaves a node by its
lowest-numbered unused bit. You keep a stack that starts with node 0. While
the top node has an unused bit, you mark the lowest one used at that node and
push the node that differs in it. When the top node has none left, you pop
it and append it to the circuit. Entry ``i`` of the table is entry ``i`` of
the reversed circuit. Entry 0 is node 0, entry 1 is node 1 and entry 160 is
node 0 again. Each arc is used once in each direction, because leaving node
``a`` by bit ``k`` and leaving node ``a ^ (1 << k)`` by bit ``k`` are two
different arcs. A step of the sequence changes one bit. It rewrites one
class (N/5 words), and then all words are read.

.. code-block:: text

   PAT_SET_INDEX 0
   PAT_LOAD_ROM rom5=1                     vector 0
   ROW up, SEL_ALL: wc
   ROW up, SEL_ALL: rc
   LOOP 160
     PAT_STEP_LOAD rom5=1                  changed class = the bit that flipped
     ROW up, SEL_CLASS_CHANGED: wc         N/5
     ROW up, SEL_ALL: rc                   N
   LOOP_END
   END

The count is 2N + 160 (N/5 + N) = 194N.

Two-group Type-1 test
---------------------

TLAPNPSF1G splits the cells into two checkerboard groups (Figure 4.4). The
classes 0 to 3 of ``CFN_TWO_GROUP`` are one group and the classes 4 to 7 the
other. Each cell has one cell of each class of the other group among its four
neighbors. A write of one class is a base-cell transition for the
neighborhoods of that class and a deleted-cell transition for the
neighborhoods of the four classes of the other group. The program writes
one class at a time in the order of the two-group table of the sequencer
and then reads the base cells of those five classes
(``SEL_CHANGED_BASES``).

.. code-block:: text

   ROW up, SEL_ALL: wc                          N
   ROW up, SEL_ALL: rc                          N
   LOOP 129
     PAT_STEP_LOAD rom2g=1 half=0
     ROW up, SEL_CLASS_CHANGED: wc              N/8
     ROW up, SEL_CHANGED_BASES: rc              5N/8
     PAT_LOAD_ROM rom2g=1 half=1
     ROW up, SEL_CLASS_CHANGED: wc              N/8
     ROW up, SEL_CHANGED_BASES: rc              5N/8
   LOOP_END
   END

The program has no ``PAT_SET_INDEX``, because START clears the pattern
index and the vector. The 258 writes of the table take each of the eight
five-cell neighborhoods through all 160 arcs of its 5-bit graph. The count is
2N + 258 x 3N/4 = 195.5N when each class holds N/8 words of the region. On
other regions the program covers the same arcs and only the count changes, as
the Two-group Type-1 program section of Program format gives.

The library also keeps the earlier form, which runs the 5-bit sequence of
the tiled test once per group and reads all base cells of the group after
each pattern. In group 1 the base cells are the classes 4 to 7, and the
sub-groups A to D of their deleted neighborhoods are the classes 0 to 3.
Group 2 swaps the two halves. A change of bit 4 rewrites all base cells of
the group (N/2), and a change of a sub-group bit rewrites one sub-group
(N/8). The base value is copied from bit 4 into the other base classes with
``PAT_SET_CLASS`` and ``PAT_CLEAR_CLASS`` after the branch on
``COND_CHANGED_IS`` 4, because the copies change the changed class. Group 2
chooses its fixed-value elements with ``COND_CLASS_EQ`` against class 15,
which is not set. That form costs
2N + 2 x (32 x N/2 + 128 x N/8 + 160 x N/2) = 226N.

Delta-type test
---------------

TLAPNPSFΔT uses the four-cell Delta-type neighborhood of the folded array
(``CFN_DELTA``, classes 0 to 3) and the 4-bit Eulerian sequence of
Table 5.1 (65 nodes). Each step rewrites one class (N/4 words). These words
lie on half of the word lines and fill half of each of those word lines.

.. code-block:: text

   PAT_SET_INDEX 0
   PAT_LOAD_ROM rom5=0
   ROW up, SEL_ALL: wc
   ROW up, SEL_ALL: rc
   LOOP 64
     PAT_STEP_LOAD rom5=0
     ROW up, SEL_CLASS_CHANGED: wc         N/4
     ROW up, SEL_ALL: rc                   N
   LOOP_END
   END

The count is 2N + 64 (N/4 + N) = 82N.

Bit-line influence test
-----------------------

TLAPNPSFBLΔT (Figure 5.9) extends the Delta-type test. The changed class is
the T class and its conjugate (changed class XOR 1) is the C class. The
T-C word lines are the rows of their conjugate type. A pattern in which the
T and C classes have the same value X is inert in the sense of the thesis.
The program finds it with ``COND_CHANGED_IS`` (to learn the pair) and then
``COND_CLASS_EQ`` on classes 0 and 1, or 2 and 3. Note that this is not the
inert flag of the sequencer, which reports an unchanged vector.

The region must cover rows 0 to M - 1 of the array, with M of 8 or more,
because the first and the last T-C word lines and the half boundary are
rows of the array. The checker rejects an element with a dummy target over
any other rows with ``CHK_REGION``. A pattern that is not inert is written
and then read in two parts, the non-T-C word lines first:

.. code-block:: text

   ROW up, SEL_CLASS_CHANGED: wc
   ROW up, SEL_WL_NON_TC: rc
   ROW up, SEL_WL_TC: rc

An inert pattern takes the eight steps of section 5.5.2. The thesis reads
the word lines drawn at the top first, which are the rows below M/2
(``SEL_HALF_LOWER``). The dummy target of a token in those rows is the last
T-C word line, and in the rows from M/2 up it is the first one. In the
table, ``last_tc`` and ``first_tc`` are the rows defined in the Array
topology and address generation section, and the argument of a word-line
selection is written as ``sel_arg[3:2]`` and ``sel_arg[1:0]``.

.. list-table::
   :header-rows: 1

   * - Step
     - Element
     - Words
   * - 1. New pattern, except the last T-C pair
     - ``ROW up, SEL_CLASS_CHANGED``, rows up to ``last_tc - 2``: ``wc``
     - N/4 - C
   * - 2. C cells of the last T-C word line to not X
     - ``ROW up, SEL_WL_LAST_TC`` 0, 2: ``w~c``
     - C/2
   * - 3. Read the rows below M/2
     - ``ROW up, SEL_HALF_LOWER`` 2, 0: ``first: r0@dummy, rc``, then
       ``ROW up, SEL_HALF_LOWER`` 1, 0: ``first: r0@dummy, rc``
     - N/2 + M/2
   * - 4. C cells of the last T-C word line back to X
     - ``ROW up, SEL_WL_LAST_TC`` 0, 2: ``wc``
     - C/2
   * - 5. New pattern on the last T-C pair
     - ``ROW up, SEL_WL_LAST_TC`` 1, 1: ``wc``
     - C
   * - 6. First T-C word line to not X
     - ``ROW up, SEL_WL_FIRST_TC`` 0, 0: ``w~c``
     - C
   * - 7. Read the rows from M/2 up
     - ``ROW up, SEL_HALF_UPPER`` 2, 0: ``first: r0@dummy, rc``, then
       ``ROW up, SEL_HALF_UPPER`` 1, 0: ``first: r0@dummy, rc``
     - N/2 + M/2
   * - 8. First T-C word line back to X
     - ``ROW up, SEL_WL_FIRST_TC`` 0, 0: ``wc``
     - C

Each row of the half starts with one dummy read, on the non-T-C word lines
as well as on the T-C word lines, because the thesis costs steps 3 and 7 at
M/2 operations each. The dummy before a non-T-C word line changes nothing
that the test relies on, since a read does not change the cells. In step 6
both classes of the first T-C word line hold X, and ``w~c`` writes not X to
all of them. A dummy read has no compare, and its data source does not
matter. The checker requires ``SRC_ZERO`` or ``SRC_ONE`` on it. The row
bound of step 1 depends on the T-C type. The program therefore branches on
the changed class to one of two copies of the inert block.

Each inert pattern adds 3C + M operations to the 82N of the Delta-type test.
With the sequence of Table 5.1, 32 of the 64 steps are inert, and the
initial all-zero pattern is the 33rd, as the thesis counts. The program
therefore gives the initial pattern the same steps. The changed class is 0
at the start. The initial pattern thus uses the 0-1 word lines, with its
last T-C word line at row M - 3:

.. code-block:: text

   PAT_SET_INDEX 0
   PAT_LOAD_ROM rom5=0                                vector 0
   ROW up, rows 0 to M - 4: wc                        every row but the
   ROW up, rows M - 2 to M - 1: wc                    last T-C word line
   ROW up, SEL_WL_LAST_TC 0, 1: w~c                   its T cells to 1
   steps 2 to 8, with step 5 as SEL_WL_LAST_TC 0, 1   its T cells to 0

This costs N - C + C/2 for the write and N + M + 7C/2 for steps 2 to 8, in all
2N + 3C + M. The whole test has 2N + 64 (N/4 + N) + 33 (3C + M) operations,
which is 82N + 132 sqrt(N) for one bank with M = C.

Word-line sensitive tests
-------------------------

TLAPNPWSFΔT (Figure 5.10) writes each new pattern in two parts, the T cells
of the upper T-C word lines (even rows) from the top and then those of the
lower T-C word lines (odd rows) from the bottom. When the T and C classes of
the new pattern differ, it then reads one word of each lower T-C word
line. Each pattern ends with the non-T-C word lines read before the T-C word
lines:

.. code-block:: text

   LOOP 64
     PAT_STEP_LOAD rom5=0
     ROW up, SEL_WL_TC 1, 1: wc                 N/8
     ROW down, SEL_WL_TC 2, 1: wc               N/8
     (T and C differ)
       ROW up, SEL_ONE_PER_WL 3, 0: rc          M/4
     ROW up, SEL_WL_NON_TC: rc                  N/2
     ROW up, SEL_WL_TC: rc                      N/2
   LOOP_END

The initial write and read take 2N, and 32 of the 64 patterns have
different T and C values. The count is 82N + 8M.

TLAPNPWSMΔT (Figure 5.11) adds two things to it. When T and C differ, the
write of each T cell is followed by a read of the C cell that shares its
contact (``TGT_ADJOINING``), which lies on the neighboring T-C word line
that the thesis reads. That read cannot use a class data source. The program
therefore branches on the changed class and on the C value
(``COND_CLASS_EQ`` with class 15) to one of eight pairs of elements with
``r0@adj`` or ``r1@adj``:

.. code-block:: text

   ROW up, SEL_WL_TC 1, 1: wc, r1@adj           N/8 + N/8
   ROW down, SEL_WL_TC 2, 1: wc, r1@adj         N/8 + N/8

The C cell is read right after the T cell in its column is written, which
is after its adjoining word line was activated and before the word line of
the next top cell is written. The read order at the end depends on the C
class (changed class XOR 1) and its word-line coupled class (C XOR 2). When
their values are equal, the non-T-C word lines are read first, otherwise
the T-C word lines. With the N/4 reads of the C cells in 32 patterns the
count is 90N + 8M.

The region must hold whole word-line pairs (an even ``row_lo`` and an odd
``row_hi``). A pair cut by the region would send a read of the adjoining
word line outside it, to a C cell that the test did not write. The checker
rejects an element with ``TGT_ADJOINING`` over any other rows with
``CHK_REGION``.

Neighborhood leakage and transition test
----------------------------------------

TLNLTF1G (Figure 6.3) uses the two groups A and B and the numbers 0 to 3
of the address equations in Table 8.3 (``CFN_NLTF``, A0 to A3 as classes 0
to 3 and B0 to B3 as classes 4 to 7). Phase 1 starts with group A at 0 and
group B at 1 (vector ``0x00F0``) and phase 2 with the opposite (vector
``0x000F``). ``PAT_TOGGLE_CLASS`` makes the toggled class the changed
class, and one element with ``SEL_CLASS_CHANGED`` then writes that sub-group
alone. A class index is a field of the instruction, and the four iterations
over ``i`` are therefore written out. Phase 1 is:

.. code-block:: text

   PAT_SET_VECTOR 0x00F0
   ROW up, SEL_ALL: wc                          N
   ROW up, SEL_ALL: rc                          N
   for i in 0 to 3 (written out):
     PAT_TOGGLE_CLASS 4+i                       Bi to 0
     ROW up, SEL_CLASS_CHANGED: wc              N/8
     ROW up, SEL_GROUP arg 0: rc                N/2
     PAT_TOGGLE_CLASS 4+i                       Bi to 1
     ROW up, SEL_CLASS_CHANGED: wc              N/8
     ROW up, SEL_GROUP arg 0: rc                N/2
     ROW up, SEL_CLASS_CHANGED: rc              N/8
   for i in 0 to 3 (written out):
     PAT_TOGGLE_CLASS i                         Ai to 1
     ROW up, SEL_CLASS_CHANGED: wc
     ROW up, SEL_GROUP arg 1: rc
     PAT_TOGGLE_CLASS i                         Ai to 0
     ROW up, SEL_CLASS_CHANGED: wc
     ROW up, SEL_GROUP arg 1: rc
     ROW up, SEL_CLASS_CHANGED: rc

Phase 2 repeats the same steps from vector ``0x000F``. Each phase has
2N + 8 (N/8 + N/2 + N/8 + N/2 + N/8) = 13N operations, 26N in all.

Resistive-open test
-------------------

The test of section 7.7 (Figure 7.7) writes the checkerboard ``Cp`` and its
complement. It uses ``CFN_RES_OPEN``, whose class bit 0 is the group (A is
0) and bit 1 the lower word line of a pair. ``Cp`` (A at 1, B at 0) is thus
the vector ``0x0005``. Step 1 writes in row order. The other steps use the
zigzag order over word-line pairs, so that each access to a column is
followed by an access with the other value on the same bit line.

Requirement (ii) of section 7.7 asks that each dummy read between the write
and the read of a cell senses with a bias toward the wrong value. In steps 3
and 5 the first activation of the word line ``2k`` comes right after the
previous pair, and the sense amplifiers were last moved by the word line
``2k - 1``. The groups of ``CFN_RES_OPEN`` are therefore a checkerboard of
sense-amplifier levels. This access then leaves the bit line of each cell at
the complement of its stored state in both the open and the folded layout.
It matters most for the last column of an upper word line, whose first dummy
read comes only in the next step. A checkerboard of stored states would bias
that read toward the correct value on a folded array and strengthen a weak
cell instead of flipping it. Because the class gives stored states, the rule
holds for any true/complement map.

Within a pattern the level of a column alternates from one row to the next
in both layouts. The rule therefore also holds from the last word line of
one step to the first word line of the next when the two differ in parity,
and the region must hold an even number of rows. It can start on any row,
and a pair cut at either end keeps its one row. The checker rejects a zigzag
element of ``CFN_RES_OPEN`` over an odd number of rows with ``CHK_REGION``.
All zigzag steps must also run in the same direction, because a step that
runs down after one that ran up starts on the row where the previous step
ended. The checker rejects a zigzag element of ``CFN_RES_OPEN`` whose
``down`` differs from that of the first one in the program with
``CHK_REGION``.

.. code-block:: text

   PAT_SET_VECTOR 0x0005
   ROW up, SEL_ALL: wc                          1. write Cp
   ZIGZAG up, SEL_ALL: w~c                      2. write not Cp
   ZIGZAG up, SEL_ALL: r~c                      3. read
   ZIGZAG up, SEL_ALL: wc                       4. write Cp
   ZIGZAG up, SEL_ALL: rc                       5. read
   END

The count is 5N. To expose charge accumulation with repeated reads, set
``repeat_m1`` to R - 1 on the reads of steps 3 and 5, which gives (3 + 2R)N
operations. With re-read classing on, the re-reads come on top of these.

Region limits
-------------

All algorithms run on any bank and column range. The row range and the
count depend on the algorithm.

.. list-table::
   :header-rows: 1

   * - Algorithm
     - Rows
     - Count on other regions
   * - March tests, TLNLTF1G
     - Any
     - As in the table above
   * - TLAPNPSF1T, TLAPNPSFΔT
     - Any
     - Each class write covers the words of that class. The N/5 and N/4
       terms are approximate unless all rows hold each class equally
   * - TLAPNPSF1G
     - Any
     - 194N + 2A + 4 N(7), with A the words of classes 0 to 3 and N(7) those
       of class 7
   * - TLAPNPSFBLΔT
     - 0 to M - 1 only, checked (``CHK_REGION``)
     - As in the table above
   * - TLAPNPWSFΔT
     - Any
     - As in the table above
   * - TLAPNPWSMΔT
     - Whole word-line pairs, checked (``CHK_REGION``)
     - As in the table above
   * - Resistive-open test
     - An even number of rows, with all zigzag steps in one direction,
       checked (``CHK_REGION``)
     - As in the table above
