Array topology and address generation
-------------------------------------

The engine tests a DRAM array in its physical layout. The address generator
(``aq_agen``) walks the physical rows and columns of a sweep. For each word
it visits, it returns the logical address that goes to the array port, the
physical position, the cell class of the position, the target rows of the
operations and the address events. The data generator (``aq_dgen``) turns
the pattern value of each operation into the write or expected data of each
bit.

The algorithms follow "Fault Models, Algorithms and Built-in Techniques for
Testing DRAM Memory Circuits". Its figures are drawings, and the mappings
below are the reading of them that the engine implements. Section references
below are to that thesis.

Physical model
~~~~~~~~~~~~~~

Each bank of a channel is W + K mats placed side by side (72 or 39), one mat
per codeword bit. Mats 0 to W - 1 hold the data bits, and mats W to
W + K - 1 hold the K check bits of the on-die ECC code (see `On-die ECC`_),
check bit k in mat W + k. Bit ``b`` of the column word ``c`` in the logical
row ``r`` lies in mat ``b`` at the physical row ``pr`` and the physical
column ``pc``. A physical row is a word line of the mat. A physical column
selects one cell of that word line in each mat. A column word thus spans
W + K interleaved physical columns of the bank, and all bits of one word
have the same ``(pr, pc)``, each in its mat.

The check cells are ordinary cells. The check mats have the same
neighborhood classes and the same true/complement map as the data mats, and
the rules below for bit ``b`` hold for every ``b`` below W + K.

The geometry comes from ``cfg_t``. The array has ``M = 2^row_bits`` rows and
``C = 2^col_bits`` column words per bank, with ``row_bits`` of at most
``ROW_W`` (17) and ``col_bits`` of at most ``COL_W`` (6).

Scrambles
^^^^^^^^^

The logical and the physical addresses are related by a bit permutation and
an XOR mask (``cfg_t.scramble``). For each ``i`` below ``row_bits``:

.. code-block:: text

   pr[i] = r[row_perm[i]] ^ row_xor[i]

and all bits of ``pr`` at or above ``row_bits`` are 0. Columns use
``col_perm``, ``col_xor`` and ``col_bits`` the same way. The address
generator works in physical space and needs the inverse, which for each
``i`` below ``row_bits`` is

.. code-block:: text

   r[row_perm[i]] = pr[i] ^ row_xor[i]

with the bits of ``r`` at or above ``row_bits`` at 0. The permutation must be
a bijection on the bits below ``row_bits`` (the program checker enforces
this). For example, with ``row_bits = 3``, ``row_perm = {2, 0, 1}`` (entry 0
first) and ``row_xor = 3'b001``, the logical row 6 (``3'b110``) gives
``pr[0] = r[2] ^ 1 = 0``, ``pr[1] = r[0] = 0`` and ``pr[2] = r[1] = 1``,
which is ``pr = 4``.

Neighborhoods are taken inside one mat on the ``(pr, pc)`` grid, so the class
of a cell depends on ``(pr, pc)`` only, and all bits of one word have the same
class. The operation counts of the thesis, given there per cell, hold here per
word, with N the number of words tested.

True and complement storage
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The charge state stored for bit ``b`` is the logical data bit XOR the
true/complement function

.. code-block:: text

   tc(pr, pc, b) = parity(pr & tc.row_mask) ^ parity(pc & tc.col_mask)
                 ^ parity(b & tc.bit_mask) ^ tc.invert

from ``cfg_t.tc``. An operation carries one pattern value (``gen_op_t.value``)
that stands for the intended charge state. The data generator writes, and
expects on a read, the logical data

.. code-block:: text

   data[b] = value ^ tc(pr, pc, b)

for each bit ``b`` of the codeword, and the state stored in each mat is then
``value``. The field ``tc.bit_mask`` is ``TC_BIT_W`` bits wide (7 in the large
build, 6 in the small one), so that it reaches every bit of the codeword. The
map is linear, which covers complement bit lines, row twists at power-of-two
row boundaries and alternating data bits. A twist scheme that depends on the
row and the column together cannot be expressed. For the folded array below,
``tc.row_mask = 2`` describes the cells of the 2-3 word lines, which lie on
the complement bit line of their sense amplifier.

Folded array
^^^^^^^^^^^^

With ``cfg_t.folded = 1`` the mat is a folded bit-line array laid out as in
section 5.3 of the thesis. Physical row ``pr`` is word line ``pr``, and
physical column ``pc`` is sense amplifier ``pc``, which connects the true
bit line ``2pc`` and the complement bit line ``2pc + 1``. Each word line
crosses both bit lines of a pair but holds a cell on only one of them:

.. code-block:: text

   bit line of (pr, pc) = 2 * pc + pr[1]

The word lines come in adjoining pairs ``(2k, 2k + 1)``, whose cells on the
same bit line share a contact. The even word line of a pair is the upper one
and the odd word line the lower one, because the thesis draws row 0 at the
top. Word lines with ``pr[1] = 0`` are the 0-1 word lines (true bit lines)
and word lines with ``pr[1] = 1`` are the 2-3 word lines (complement bit
lines). The types thus repeat as 0-1, 0-1, 2-3, 2-3.

The Delta-type neighborhood of section 5.4 has four cells numbered 0 to 3.
The number of a cell is

.. code-block:: text

   number[1] = pr[1]
   number[0] = pc[0] ^ ~(pr[1] ^ pr[0])

and the neighborhoods tile the mat with down triangles (anchored at a cell 0
with ``pr % 4 = 1`` and even ``pc``) and up triangles (anchored at a cell 0
with ``pr % 4 = 0`` and odd ``pc``). The members of each tile are:

.. list-table::
   :header-rows: 1

   * - Tile
     - Cell 0
     - Cell 1
     - Cell 2
     - Cell 3
   * - Down
     - ``(pr, pc)``
     - ``(pr + 3, pc)``
     - ``(pr + 1, pc)``
     - ``(pr + 1, pc - 1)``
   * - Up
     - ``(pr, pc)``
     - ``(pr - 3, pc)``
     - ``(pr - 1, pc)``
     - ``(pr - 1, pc - 1)``

Any cell of a tile can be the base cell, and the other three cells are its
deleted neighborhood. Tiles cut by the array edge lose the cells outside it.
The relations of section 5.4.4 follow from these rules, and the array model
uses them for bit-line influence and word-line coupling:

.. list-table::
   :header-rows: 1

   * - Relation of the cell ``(pr, pc)``
     - Cell
     - Number
   * - Adjoining cell (shares the contact)
     - ``(pr ^ 1, pc)``
     - conjugate (0 and 1, 2 and 3)
   * - Conjugate cell across the passing word lines
     - ``(pr + 3, pc)`` for odd ``pr``, ``(pr - 3, pc)`` for even ``pr``
     - conjugate
   * - Word-line coupled cell (same sense amplifier, neighboring
       non-adjoining word line)
     - ``(pr + 1, pc)`` for odd ``pr``, ``(pr - 1, pc)`` for even ``pr``
     - 0 and 2, 1 and 3

Each word line and each bit line holds cells of one conjugate pair only. A
read of a word line moves all bit lines of the mat. The bit line of each
cell ``(pr, pc)`` goes to the stored state of the cell, and the other bit
line of the pair goes to its complement. A write moves the two bit lines of
the written column the same way with the new state.

The worked figure shows rows 0 to 7 and columns 0 to 3 of one mat. Each
cell gives its bit line, its number and its tile (D for a down triangle, U
for an up triangle, with the position of the anchor).

.. code-block:: text

   pr  type  pair   pc=0             pc=1             pc=2             pc=3
   0   0-1   upper  BL0 1 D(-3,0)    BL2 0 U(0,1)     BL4 1 D(-3,2)    BL6 0 U(0,3)
   1   0-1   lower  BL0 0 D(1,0)     BL2 1 U(4,1)     BL4 0 D(1,2)     BL6 1 U(4,3)
   2   2-3   upper  BL1 2 D(1,0)     BL3 3 D(1,2)     BL5 2 D(1,2)     BL7 3 D(1,4)
   3   2-3   lower  BL1 3 U(4,1)     BL3 2 U(4,1)     BL5 3 U(4,3)     BL7 2 U(4,3)
   4   0-1   upper  BL0 1 D(1,0)     BL2 0 U(4,1)     BL4 1 D(1,2)     BL6 0 U(4,3)
   5   0-1   lower  BL0 0 D(5,0)     BL2 1 U(8,1)     BL4 0 D(5,2)     BL6 1 U(8,3)
   6   2-3   upper  BL1 2 D(5,0)     BL3 3 D(5,2)     BL5 2 D(5,2)     BL7 3 D(5,4)
   7   2-3   lower  BL1 3 U(8,1)     BL3 2 U(8,1)     BL5 3 U(8,3)     BL7 2 U(8,3)

In the figure, word line 1 has the adjoining word line 0, the conjugate word
line 4 and the word-line coupled neighbor 2. When the
changed class of a pattern is 0 or 1, the T-C word lines are 0, 1, 4 and 5,
and when it is 2 or 3 they are 2, 3, 6 and 7.

With ``cfg_t.folded = 0`` the mat is an open bit-line array. Cell
``(pr, pc)`` lies on bit line ``pc``, each word line holds a cell on each
bit line, and the reference bit line lies in the neighboring mat. The
address generator computes the same classes and targets in both cases,
because they depend on ``(pr, pc)`` only. The flag changes how the array
model couples cells and bit lines.

Cell classes
~~~~~~~~~~~~

The class function of the sweep (``class_fn_e``) gives each position a 4-bit
class.

.. list-table::
   :header-rows: 1

   * - Class function
     - Class of ``(pr, pc)``
   * - ``CFN_NONE`` (0)
     - 0
   * - ``CFN_TILE5`` (1)
     - ``TILE5[(2 * pr + pc) % 5]`` with ``TILE5 = {3, 1, 0, 2, 4}``
       (entry 0 first)
   * - ``CFN_TWO_GROUP`` (2)
     - The same as ``CFN_NLTF``
   * - ``CFN_DELTA`` (3)
     - The Delta-type number of the folded array (0 to 3)
   * - ``CFN_NLTF`` (4)
     - ``{1'b0, (pr ^ pc)[0], pr[0], (pr ^ pc)[1]}``
   * - ``CFN_CHECKER`` (5)
     - ``(pr ^ pc)[0]``
   * - ``CFN_ROW_STRIPE`` (6)
     - ``pr[0]``
   * - ``CFN_COL_STRIPE`` (7)
     - ``pc[0]``
   * - ``CFN_RES_OPEN`` (8)
     - ``{2'b0, pr[0], (pr ^ pc)[0] ^ (folded & pr[1])}``

``CFN_TILE5`` is the tiling of the Type-1 neighborhood in Figure 4.2(a).
Each row holds the numbers 3, 1, 0, 2, 4 in a cycle and is shifted by two
positions against the row before, and each cell and its four neighbors
carry the five different numbers. Row 0 starts 3, 1, 0, 2, 4 and row 1
starts 0, 2, 4, 3, 1.

``CFN_NLTF`` follows Figure 8.3 and Table 8.3 of section 8.3. Class bit 2 is
the group (0 for group A, where ``C0 = R0``, and 1 for group B), and bits 1
and 0 are the number ``{R0, C1 ^ R1}``. The class is
``4 * group + number``, with A0 to A3 as classes 0 to 3 and B0 to B3 as
classes 4 to 7. Each cell of one group has exactly one cell of each number
of the other group among its four neighbors. The two-group method of
Figure 4.4 uses the same checkerboard and the same four sub-groups, so
``CFN_TWO_GROUP`` gives the same classes. Its group 1 has the base cells of
classes 4 to 7 and the sub-groups A to D in classes 0 to 3, and its group 2
swaps the two halves. A write of one class is thus a base transition
for the neighborhoods of that class and a deleted-cell transition for the
neighborhoods whose bases are the four classes of the other group.
``SEL_CHANGED_BASES`` selects exactly the base cells of those five classes
after the changed class was written, 5N/8 of the words.

``CFN_RES_OPEN`` gives the groups of Figure 7.6 in bit 0 (0 for group A,
which holds ``(0, 0)``) and the lower word line of the word-line pair in
bit 1. In the formula, ``folded`` is ``cfg_t.folded``. The groups are a
checkerboard of the level that each cell puts on its sense amplifier, not of
the stored state. In an open array the two are the same. In a folded array
the 2-3 word lines lie on the complement bit line, so their group bit is
inverted, and the stored states of the word lines ``2k - 1`` and
``2k`` are equal in each column. The class does not depend on ``cfg_t.tc``,
because the pattern value is a stored state and the data generator applies
the true/complement map to it. For example, in a folded array with
``C = 4`` the row ``pr = 2`` has the classes 1, 0, 1, 0 and the row
``pr = 3`` has 2, 3, 2, 3, while in an open array they are 0, 1, 0, 1 and
3, 2, 3, 2.

Sweeps
~~~~~~

A sweep (``sweep_t``) covers the banks ``bank_lo`` to ``bank_hi``, the
physical rows ``row_lo`` to ``row_hi`` and the physical column words
``col_lo`` to ``col_hi``. Because the ranges are physical, a full-range sweep
visits each logical address once. The checker keeps all bounds inside the
programmed geometry and each low bound at or below its high bound.

Selections
^^^^^^^^^^

The selection decides which words of the sweep are visited. Below, ``t`` is
``changed_class[1]``, the conjugate type of the changed class, and a row is
a T-C word line when ``pr[1] = t``. The first T-C word line of the array is
``first_tc = 2t`` and the last is ``last_tc = M - 1`` for ``t = 1`` and
``M - 3`` for ``t = 0``, both taken modulo ``M``. The half boundary is
``M / 2``. For ``M = 2`` the first and last T-C word lines are rows 0 and 1
for both types, although no row of such an array has ``pr[1] = 1``. There
``SEL_WL_TC`` selects no row and ``SEL_WL_NON_TC`` every row when ``t = 1``.

.. list-table::
   :header-rows: 1

   * - Selection
     - Words visited
   * - ``SEL_ALL`` (0)
     - All words
   * - ``SEL_CLASS`` (1)
     - Class equals ``sel_arg``
   * - ``SEL_CLASS_CHANGED`` (2)
     - Class equals ``changed_class``
   * - ``SEL_GROUP`` (3)
     - ``class[3:2]`` equals ``sel_arg[1:0]``
   * - ``SEL_WL_TC`` (4)
     - Rows that are T-C word lines
   * - ``SEL_WL_NON_TC`` (5)
     - Rows that are not T-C word lines
   * - ``SEL_HALF_UPPER`` (6)
     - Rows with ``pr >= M / 2``
   * - ``SEL_HALF_LOWER`` (7)
     - Rows with ``pr < M / 2``
   * - ``SEL_ONE_PER_WL`` (8)
     - The first word of each row of each bank, in visiting order, that
       passes the word filter of ``sel_arg[1:0]``
   * - ``SEL_WL_FIRST_TC`` (9)
     - Row ``first_tc``
   * - ``SEL_WL_LAST_TC`` (10)
     - Row ``last_tc``
   * - ``SEL_CHANGED_BASES`` (11)
     - Class equals ``changed_class``, or class bit 2 differs from
       ``changed_class[2]``

``SEL_ALL``, ``SEL_CLASS_CHANGED`` and ``SEL_CHANGED_BASES`` ignore
``sel_arg``. ``SEL_CLASS`` compares all four bits, and ``SEL_GROUP`` reads
``sel_arg[1:0]`` and ignores ``sel_arg[3:2]``. The word-line selections
(``SEL_WL_TC`` to ``SEL_WL_LAST_TC``) read ``sel_arg`` as two fields.
``sel_arg[1:0]`` filters the words of each row: 0 and 3 keep all words, 1
keeps the T cells (class equals ``changed_class``) and 2 keeps the C cells
(class equals ``changed_class ^ 1``). ``sel_arg[3:2]`` filters the rows:

.. list-table::
   :header-rows: 1

   * - ``sel_arg[3:2]``
     - ``SEL_WL_TC``, ``SEL_WL_NON_TC``
     - ``SEL_HALF_UPPER``, ``SEL_HALF_LOWER``, ``SEL_ONE_PER_WL``
     - ``SEL_WL_FIRST_TC``, ``SEL_WL_LAST_TC``
   * - 0
     - all such rows
     - all rows
     - the one row
   * - 1
     - upper rows (even ``pr``) only
     - T-C word lines only
     - both rows of its adjoining pair
   * - 2
     - lower rows (odd ``pr``) only
     - non-T-C word lines only
     - the one row
   * - 3
     - all such rows
     - lower T-C word lines (odd ``pr``) only
     - the one row

Rows outside the row range of the sweep are not visited, and a selected row
outside ``row_lo`` to ``row_hi`` gives no word. In the half selections, note
that the "upper half word lines" of the thesis are drawn at the top and are
the rows below ``M / 2`` here (``SEL_HALF_LOWER``).

The generator spends no cycle on a word that the selection skips. For each
class function the selected columns of one row repeat with a period of 4 (5
for ``CFN_TILE5``), so the next word of a row is found among the next 5
columns. A line is a row in ``ORDER_ROW``, a row pair in ``ORDER_ZIGZAG`` and
a column in ``ORDER_COL``. Lines are counted in visiting order from the first
line of the sweep. The row limits of the selection (the half boundary and the
first and last T-C word lines) are applied first, so in ``ORDER_ROW`` and
``ORDER_ZIGZAG`` the first line is the first row or pair within them, and a
sweep whose row limits leave no row has no line. In each cycle the generator looks
at the next 5 lines. If none of them holds a selected word and more than 5
lines remain, it moves 5 lines on, which takes one cycle. It emits a word
only once it knows where the next selected word lies, in the same line, in
the next bank of the line or within the next 5 lines, or that none is left.
Tokens leave one per cycle from the first to the last token of a sweep
whenever the next line with a selected word is at most 5 lines away. This
holds for ``SEL_ALL``, ``SEL_CLASS``, ``SEL_CLASS_CHANGED``, ``SEL_GROUP``
and ``SEL_CHANGED_BASES`` with all class functions and any ranges. A row
filter of a word-line selection combined with a column range narrower than
the period can leave longer runs of empty lines. The generator then takes
one extra cycle for each 5 empty lines it passes.

``SEL_ONE_PER_WL`` is defined for ``ORDER_ROW`` and ``ORDER_ZIGZAG``. In
``ORDER_COL`` the word-line selections other than ``SEL_ONE_PER_WL`` are
defined for all class functions except ``CFN_TILE5``. The column walk cannot
apply a row filter with ``CFN_TILE5``, because it keeps only the period-5
residue of a row, and it does not stop after the first word of a row. The
program checker rejects both combinations with ``CHK_ELEM_FORMAT``, and you
must not give them to ``aq_agen`` directly.

Orders
^^^^^^

With ``down = 0`` the words are visited in this sequence, and each word that
the selection keeps gives one token:

.. list-table::
   :header-rows: 1

   * - Order
     - Sequence (outer loop first)
   * - ``ORDER_ROW``
     - for ``pr`` ascending, for ``bank`` from ``bank_lo`` to ``bank_hi``,
       for ``pc`` ascending
   * - ``ORDER_COL``
     - for ``pc`` ascending, for ``pr`` ascending, for ``bank`` ascending
   * - ``ORDER_ZIGZAG``
     - for each row pair ``(2k, 2k + 1)`` ascending, for ``bank``
       ascending, for ``pc`` ascending, the upper row ``2k`` and then the
       lower row ``2k + 1``

In ``ORDER_ZIGZAG`` a pair that is cut by the row range keeps only its row
inside the range. The zigzag is the address order (ii) of section 7.7, in
which the accesses alternate column by column between the two word lines of
a pair, which share the bit lines.

With ``down = 1`` the whole sequence is reversed. The first token of an
``ORDER_ROW`` sweep with ``SEL_ALL`` is thus ``(bank_lo, row_lo,
col_lo)`` going up and ``(bank_hi, row_hi, col_hi)`` going down, and the last
token is the other one. The first word of a sweep with a selection is the
first selected word of this sequence.

A sweep that selects no word still returns one token, because the sequencer
finds the end of an element by ``sweep_last`` alone. That token has
``empty`` and ``sweep_last`` set and all other events clear, and its
address fields are those of the first word of the sequence as if
``SEL_ALL`` had been given. Because the program checker rejects a sweep that
is empty for every changed class, this token only comes from a selection
that depends on the changed class, such as ``SEL_WL_LAST_TC`` over rows of
the other conjugate type.

Tokens
~~~~~~

A token (``addr_tok_t``) carries these fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``bank``
     - The bank
   * - ``prow``, ``pcol``
     - The physical position ``(pr, pc)``
   * - ``row``, ``col``
     - The logical address, through the inverse scrambles
   * - ``cell_class``
     - The class of ``(pr, pc)``
   * - ``dummy_prow``
     - ``first_tc`` when ``pr >= M / 2``, else ``last_tc``
   * - ``conj_prow``
     - The row of the conjugate cell (see the relations of `Folded array`_),
       or ``pr ^ 1`` where that row would fall outside the array
   * - ``adj_prow``
     - ``pr ^ 1``
   * - ``dummy_row``, ``conj_row``, ``adj_row``
     - The logical rows of the three targets, through the inverse row
       scramble
   * - ``empty``
     - Set only on the token of a sweep that selects no word
   * - ``events``
     - See below

Each target row is taken modulo ``M``, and a target uses the bank and column
of the token. The dummy word line is the last T-C word line while the rows
below ``M / 2`` are read and the first one while the rows above are read, as
in Figure 5.9 of the thesis. Both lie at the array edge or next to it, and
the conjugate row falls back to the adjoining row there. For example, with
``M = 64`` and changed class 3, all tokens of the rows 0 to 31 have
``dummy_prow = 63``, and the last T-C word line 63 has ``conj_prow = 62``.

The dummy word line and the first and last T-C word lines are rows of the
array given by the geometry, not of the sweep. The row range of a sweep
limits the words it visits and does not move these rows. Two cases follow:

- A region that ends on the last word line of the array (``row_hi = M - 1``)
  holds the last T-C word line at the array edge. With changed class 3,
  ``last_tc = M - 1`` and its conjugate falls back to ``M - 2``. With
  changed class 1, ``last_tc = M - 3`` and its conjugate falls back to ``M - 4``.
- A region that does not hold ``first_tc`` or ``last_tc`` takes its dummy
  reads outside itself, on rows it does not write. For example, with
  ``M = 64``, a region one word-line pair high at rows 6 and 7 and changed
  class 3 (``t = 1``), the rows 6 and 7 are T-C word lines, all dummy reads
  go to row 63 because both rows lie below ``M / 2``, and a
  ``SEL_WL_LAST_TC`` element over rows 6 and 7 writes nothing. With changed
  class 1 (``t = 0``) the rows 6 and 7 are not T-C word lines, and the
  dummy reads go to row 61.

A dummy read does not write, and nothing outside the range of the sweep is
written. The bit-line influence test needs its dummy word line written to a
known value (not X) before its dummy reads. You must run it on a
row range that holds ``first_tc`` and ``last_tc`` of both types, and the
program checker accepts a dummy target only in an element over all rows of
the array.
The row scramble moves the logical row that each of these physical rows
answers to, and the token carries both (``dummy_prow`` and ``dummy_row``).

.. list-table::
   :header-rows: 1

   * - Event
     - Set when
   * - ``wl_first``
     - The word is the first selected word of its row and bank in the sweep
   * - ``wl_last``
     - The word is the last selected word of its row and bank in the sweep
   * - ``array_edge``
     - ``pr`` is 0 or ``M - 1``, or ``pc`` is 0 or ``C - 1``
   * - ``sweep_last``
     - The token is the last of the sweep
   * - ``upper_half``
     - ``pr >= M / 2``

Because columns are visited in the same direction in all orders, the first
selected word of a row is its lowest selected column going up and its
highest going down. This also holds in ``ORDER_COL``, where the words of a
row are spread over the sweep.

Interface
~~~~~~~~~

.. list-table:: Ports of ``aq_agen``
   :header-rows: 1

   * - Port
     - Direction
     - Width or type
     - Description
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - Geometry, scrambles and ``folded``
   * - ``i_flush``
     - in
     - 1
     - Drops the current sweep and its tokens
   * - ``i_sweep_valid``, ``o_sweep_ready``, ``i_sweep``
     - in, out, in
     - 1, 1, ``sweep_t``
     - Sweep of the next element
   * - ``o_tok_valid``, ``i_tok_ready``, ``o_tok``
     - out, in, out
     - 1, 1, ``addr_tok_t``
     - Address tokens, registered

``aq_agen`` takes a sweep in a cycle t in which ``i_sweep_valid`` and
``o_sweep_ready`` are both high. It prepares the sweep in four cycles and then
walks it as described in `Selections`_. The first token is valid in cycle
t + 8 + m, where m is the number of cycles the generator spends moving 5
lines on before it emits the first word. The token of a sweep that selects
no word is valid in cycle t + 7 + m, with m = max(0, ceil(n / 5) - 1) for a
sweep of n lines. For example, when the first selected word lies within the
first 5 lines and the next selected word lies in the same line, the next bank
or the next 5 lines, the first token is valid in t + 8.

``o_sweep_ready`` is high whenever the generator has produced the last token
of the previous sweep, even if that token is still waiting at the output, so
the tokens of two sweeps follow each other in order. It is low while
``rst_n`` is low and in the first cycle after. The output holds its token
while ``i_tok_ready`` is low.

``i_flush`` in cycle f drops the sweep being walked, a sweep taken in f - 1
and all tokens not yet transferred. A token presented in f is still
transferred in f if ``i_tok_ready`` is high. ``o_tok_valid`` is low in
f + 1, and ``o_sweep_ready`` is low in f. The sequencer holds
``o_tok_ready`` low in the cycle of its ``o_agen_flush``, so in a channel no
token is transferred in a flush cycle.

``i_cfg`` must not change from the cycle in which a sweep is taken until its
last token is transferred.

Data generator
~~~~~~~~~~~~~~

.. list-table:: Ports of ``aq_dgen``
   :header-rows: 1

   * - Port
     - Direction
     - Width or type
     - Description
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - True/complement map
   * - ``i_flush``
     - in
     - 1
     - Empties the stage
   * - ``i_op_valid``, ``o_op_ready``, ``i_op``
     - in, out, in
     - 1, 1, ``gen_op_t``
     - Operations from the sequencer
   * - ``o_op_valid``, ``i_op_ready``, ``o_op``
     - out, in, out
     - 1, 1, ``chan_op_t``
     - Operations to the operation FIFO, registered

``aq_dgen`` is one registered stage. For each ``gen_op_t`` it gives a
``chan_op_t`` with ``data[b] = value ^ tc(prow, pcol, b)`` for each of the
W + K bits of the codeword, and it passes the other fields through. For
``OPK_PAUSE`` the data carries the pause length (``data[31:0] = pause_m1`` and
the other bits 0), and ``OPK_END`` has data 0. ``o_op_ready`` is high in each
cycle in which the output is empty or is being taken, except while ``rst_n``
is low and in the first cycle after.

``i_flush`` in cycle f empties the stage, so ``o_op_valid`` is low in f + 1.
``o_op_ready`` does not depend on ``i_flush``. An operation taken on the input
in f is transferred for the sequencer but dropped, and an output taken in f
is transferred. In a channel, ``i_flush`` is high in the ``i_start`` cycle and
in every cycle in which the channel is not in ``CH_RUNNING``, and the
operation FIFO is flushed in the same cycles.
