// Algorithm library

package aq_prog_lib_pkg;

  import aq_pkg::*;
  import aq_ref_pkg::*;

  typedef struct {
    int bank_lo;
    int bank_hi;
    int row_lo;
    int row_hi;
    int col_lo;
    int col_hi;
  } region_t;

  // Operations
  function automatic uop_t op(bit write, dsrc_e src, target_e target = TGT_CURRENT, int repeats = 1,
                              bit link = 0, guard_e guard = GUARD_NONE);
    uop_t u;
    u.write = write;
    u.src = src;
    u.target = target;
    u.repeat_m1 = REPEAT_W'(repeats - 1);
    u.link = link;
    u.guard = guard;
    return u;
  endfunction

  function automatic uop_t r0();
    return op(0, SRC_ZERO);
  endfunction
  function automatic uop_t r1();
    return op(0, SRC_ONE);
  endfunction
  function automatic uop_t w0();
    return op(1, SRC_ZERO);
  endfunction
  function automatic uop_t w1();
    return op(1, SRC_ONE);
  endfunction

  // Linked copy of an operation, second of a back-to-back pair
  function automatic uop_t linked(uop_t u);
    uop_t l = u;
    l.link = 1;
    return l;
  endfunction

  // Words
  function automatic void element(ref insn_word_t code[$], input region_t region,
                                  input uop_t ops[$], input bit down = 0,
                                  input order_e order = ORDER_ROW, input sel_e sel = SEL_ALL,
                                  input int sel_arg = 0, input class_fn_e class_fn = CFN_NONE);
    insn_elem_t header;
    insn_ext_t ext;
    int ext_words = (ops.size() - 1) / 4;

    header = '0;
    header.opcode = OPC_ELEM;
    header.ext_words = 2'(ext_words);
    header.ops_m1 = OP_IDX_W'(ops.size() - 1);
    header.order = order;
    header.down = down;
    header.sel = sel;
    header.sel_arg = 4'(sel_arg);
    header.class_fn = class_fn;
    header.bank_lo = BANK_FIELD_W'(region.bank_lo);
    header.bank_hi = BANK_FIELD_W'(region.bank_hi);
    header.row_lo = ROW_W'(region.row_lo);
    header.row_hi = ROW_W'(region.row_hi);
    header.col_lo = COL_W'(region.col_lo);
    header.col_hi = COL_W'(region.col_hi);
    for (int i = 0; i < 4 && i < ops.size(); i++) header.ops[i] = ops[i];
    code.push_back(insn_word_t'(header));
    for (int w = 1; w <= ext_words; w++) begin
      ext = '0;
      ext.opcode = OPC_EXT;
      for (int i = 0; i < 4 && 4 * w + i < ops.size(); i++) ext.ops[i] = ops[4*w+i];
      code.push_back(insn_word_t'(ext));
    end
  endfunction

  function automatic void loop_begin(ref insn_word_t code[$], input int count);
    insn_loop_t word = '0;
    word.opcode = OPC_LOOP;
    word.count  = LOOP_CNT_W'(count);
    code.push_back(insn_word_t'(word));
  endfunction

  function automatic void loop_end(ref insn_word_t code[$]);
    insn_word_t word = '0;
    word[127:124] = OPC_LOOP_END;
    code.push_back(word);
  endfunction

  function automatic void pattern(ref insn_word_t code[$], input pat_op_e pat_op,
                                  input int index = 0, input bit rom5 = 0, input int class_idx = 0,
                                  input int vector = 0, input bit rom2g = 0, input bit half = 0);
    insn_pat_t word = '0;
    word.opcode = OPC_PAT;
    word.op = pat_op;
    word.rom5 = rom5;
    word.rom2g = rom2g;
    word.half = half;
    word.class_idx = CLASS_W'(class_idx);
    word.index = PAT_IDX_W'(index);
    word.vector = CLASSES'(vector);
    code.push_back(insn_word_t'(word));
  endfunction

  function automatic void branch(ref insn_word_t code[$], input cond_e cond, input int target,
                                 input int arg = 0, input bit negate = 0, input int level = 0);
    insn_branch_t word = '0;
    word.opcode = OPC_BRANCH;
    word.cond = cond;
    word.negate = negate;
    word.level = LOOP_LEVEL_W'(level);
    word.target = PC_W'(target);
    word.arg = 16'(arg);
    code.push_back(insn_word_t'(word));
  endfunction

  // Forward branch whose target is filled in later by land()
  function automatic int branch_ahead(ref insn_word_t code[$], input cond_e cond, input int arg = 0,
                                      input bit negate = 0);
    branch(code, cond, 0, arg, negate);
    return code.size() - 1;
  endfunction

  function automatic void land(ref insn_word_t code[$], input int index);
    insn_branch_t word = insn_branch_t'(code[index]);
    word.target = PC_W'(code.size());
    code[index] = insn_word_t'(word);
  endfunction

  function automatic void land_all(ref insn_word_t code[$], ref int indices[$]);
    foreach (indices[i]) land(code, indices[i]);
    indices.delete();
  endfunction

  function automatic void pause(ref insn_word_t code[$], input longint cycles);
    insn_pause_t word = '0;
    word.opcode = OPC_PAUSE;
    word.cycles = PAUSE_W'(cycles);
    code.push_back(insn_word_t'(word));
  endfunction

  function automatic void finish(ref insn_word_t code[$]);
    insn_word_t word = '0;
    word[127:124] = OPC_END;
    code.push_back(word);
  endfunction

  // March tests of section 4.3 of the thesis
  function automatic void march_c_minus(ref insn_word_t code[$], input region_t region);
    element(code, region, '{w0()});
    element(code, region, '{r0(), w1()});
    element(code, region, '{r1(), w0()});
    element(code, region, '{r0(), w1()}, 1);
    element(code, region, '{r1(), w0()}, 1);
    element(code, region, '{r0()});
    finish(code);
  endfunction

  function automatic void march_a(ref insn_word_t code[$], input region_t region);
    element(code, region, '{w0()});
    element(code, region, '{r0(), w1(), w0(), w1()});
    element(code, region, '{r1(), w0(), w1()});
    element(code, region, '{r1(), w0(), w1(), w0()}, 1);
    element(code, region, '{r0(), w1(), w0()}, 1);
    finish(code);
  endfunction

  function automatic void march_b(ref insn_word_t code[$], input region_t region);
    element(code, region, '{w0()});
    element(code, region, '{r0(), w1(), r1(), w0(), r0(), w1()});
    element(code, region, '{r1(), w0(), w1()});
    element(code, region, '{r1(), w0(), w1(), w0()}, 1);
    element(code, region, '{r0(), w1(), w0()}, 1);
    finish(code);
  endfunction

  // Write-then-read pairs are issued back to back so the dynamic faults see consecutive actions
  function automatic void march_raw1(ref insn_word_t code[$], input region_t region);
    element(code, region, '{w0()});
    element(code, region, '{w0(), linked(r0())});
    element(code, region, '{r0()});
    element(code, region, '{w1(), linked(r1())});
    element(code, region, '{r1()});
    element(code, region, '{w1(), linked(r1())}, 1);
    element(code, region, '{r1()}, 1);
    element(code, region, '{w0(), linked(r0())}, 1);
    element(code, region, '{r0()}, 1);
    finish(code);
  endfunction

  function automatic void march_raw(ref insn_word_t code[$], input region_t region);
    element(code, region, '{w0()});
    element(code, region, '{r0(), w0(), linked(r0()), r0(), w1(), linked(r1())});
    element(code, region, '{r1(), w1(), linked(r1()), r1(), w0(), linked(r0())});
    element(code, region, '{r0(), w0(), linked(r0()), r0(), w1(), linked(r1())}, 1);
    element(code, region, '{r1(), w1(), linked(r1()), r1(), w0(), linked(r0())}, 1);
    element(code, region, '{r0()});
    finish(code);
  endfunction

  // Eight back-to-back pairs per element, as listed in the algorithm library
  function automatic void md2_element(ref insn_word_t code[$], input region_t region,
                                      input string text, input bit down);
    uop_t ops[$];
    for (int i = 0; i < text.len(); i += 2) begin
      uop_t u = op(text[i] == "w", (text[i+1] == "1") ? SRC_ONE : SRC_ZERO);
      if ((i / 2) % 2 == 1) u.link = 1;
      ops.push_back(u);
    end
    element(code, region, ops, down);
  endfunction

  function automatic void march_md2(ref insn_word_t code[$], input region_t region);
    element(code, region, '{w0()});
    md2_element(code, region, "r0w1w1r1w1w1r1w0w0r0w0w0r0w1w0w1", 0);
    md2_element(code, region, "r1w0w0r0w0w0r0w1w1r1w1w1r1w0w1w0", 0);
    md2_element(code, region, "r0w1r1w1r1r1r1w0r0w0r0r0r0w1w0w1", 1);
    md2_element(code, region, "r1w0r0w0r0r0r0w1r1w1r1r1r1w0w1w0", 1);
    element(code, region, '{r0()});
    finish(code);
  endfunction

  // Tiled Type-1 neighborhood test over the 5-bit Eulerian sequence
  function automatic void tiled_type1(ref insn_word_t code[$], input region_t region);
    load_euler5();
    pattern(code, PAT_SET_INDEX, 0);
    pattern(code, PAT_LOAD_ROM, 0, 1);
    element(code, region, '{op(1, SRC_CLASS)}, 0, ORDER_ROW, SEL_ALL, 0, CFN_TILE5);
    element(code, region, '{op(0, SRC_CLASS)}, 0, ORDER_ROW, SEL_ALL, 0, CFN_TILE5);
    loop_begin(code, 160);
    pattern(code, PAT_STEP_LOAD, 0, 1);
    element(code, region, '{op(1, SRC_CLASS)}, 0, ORDER_ROW, SEL_CLASS_CHANGED, 0, CFN_TILE5);
    element(code, region, '{op(0, SRC_CLASS)}, 0, ORDER_ROW, SEL_ALL, 0, CFN_TILE5);
    loop_end(code);
    finish(code);
  endfunction

  // Class-value operations
  function automatic uop_t wc();
    return op(1, SRC_CLASS);
  endfunction
  function automatic uop_t rc();
    return op(0, SRC_CLASS);
  endfunction
  function automatic uop_t wnc();
    return op(1, SRC_CLASS_N);
  endfunction
  function automatic uop_t rnc();
    return op(0, SRC_CLASS_N);
  endfunction

  // Dummy read of the token's dummy word line before the first word of each row
  function automatic uop_t dummy_read();
    return op(0, SRC_ZERO, TGT_DUMMY, 1, 0, GUARD_WL_FIRST);
  endfunction

  function automatic int class_pair(int a, int b);
    return a | (b << 4);
  endfunction

  function automatic int word_line_arg(int rows, int words);
    return (rows << 2) | words;
  endfunction

  function automatic region_t with_rows(region_t region, int row_lo, int row_hi);
    region_t r = region;
    r.row_lo = row_lo;
    r.row_hi = row_hi;
    return r;
  endfunction

  // Delta-type neighborhood test of the folded array over Table 5.1
  function automatic void delta_type(ref insn_word_t code[$], input region_t region);
    load_euler4();
    pattern(code, PAT_SET_INDEX, 0);
    pattern(code, PAT_LOAD_ROM, 0, 0);
    element(code, region, '{wc()}, 0, ORDER_ROW, SEL_ALL, 0, CFN_DELTA);
    element(code, region, '{rc()}, 0, ORDER_ROW, SEL_ALL, 0, CFN_DELTA);
    loop_begin(code, 64);
    pattern(code, PAT_STEP_LOAD, 0, 0);
    element(code, region, '{wc()}, 0, ORDER_ROW, SEL_CLASS_CHANGED, 0, CFN_DELTA);
    element(code, region, '{rc()}, 0, ORDER_ROW, SEL_ALL, 0, CFN_DELTA);
    loop_end(code);
    finish(code);
  endfunction

  // Steps 2 to 8 of an inert pattern, the dummy reads on the last and then the first T-C word line
  function automatic void bit_line_inert_tail(ref insn_word_t code[$], input region_t region,
                                              input bit initial_pattern);
    element(code, region, '{wnc()}, 0, ORDER_ROW, SEL_WL_LAST_TC, word_line_arg(0, 2), CFN_DELTA);
    element(code, region, '{dummy_read(), rc()}, 0, ORDER_ROW, SEL_HALF_LOWER, word_line_arg(2, 0),
            CFN_DELTA);
    element(code, region, '{dummy_read(), rc()}, 0, ORDER_ROW, SEL_HALF_LOWER, word_line_arg(1, 0),
            CFN_DELTA);
    element(code, region, '{wc()}, 0, ORDER_ROW, SEL_WL_LAST_TC, word_line_arg(0, 2), CFN_DELTA);
    element(code, region, '{wc()}, 0, ORDER_ROW, SEL_WL_LAST_TC, word_line_arg(
            initial_pattern ? 0 : 1, 1), CFN_DELTA);
    element(code, region, '{wnc()}, 0, ORDER_ROW, SEL_WL_FIRST_TC, word_line_arg(0, 0), CFN_DELTA);
    element(code, region, '{dummy_read(), rc()}, 0, ORDER_ROW, SEL_HALF_UPPER, word_line_arg(2, 0),
            CFN_DELTA);
    element(code, region, '{dummy_read(), rc()}, 0, ORDER_ROW, SEL_HALF_UPPER, word_line_arg(1, 0),
            CFN_DELTA);
    element(code, region, '{wc()}, 0, ORDER_ROW, SEL_WL_FIRST_TC, word_line_arg(0, 0), CFN_DELTA);
  endfunction

  // Bit-line influence test of Figure 5.9, the region must span rows 0 to M - 1 of the array
  function automatic void bit_line(ref insn_word_t code[$], input region_t region);
    int rows = region.row_hi + 1;
    int to_inert01;
    int to_inert23;
    int to_normal;
    int to_pair23[$];
    int to_end[$];

    load_euler4();
    pattern(code, PAT_SET_INDEX, 0);
    pattern(code, PAT_LOAD_ROM, 0, 0);

    // Initial all-zero pattern as an inert pattern of the 0-1 word lines
    element(code, with_rows(region, region.row_lo, rows - 4), '{wc()}, 0, ORDER_ROW, SEL_ALL, 0,
            CFN_DELTA);
    element(code, with_rows(region, rows - 2, rows - 1), '{wc()}, 0, ORDER_ROW, SEL_ALL, 0,
            CFN_DELTA);
    element(code, region, '{wnc()}, 0, ORDER_ROW, SEL_WL_LAST_TC, word_line_arg(0, 1), CFN_DELTA);
    bit_line_inert_tail(code, region, 1);

    loop_begin(code, 64);
    pattern(code, PAT_STEP_LOAD, 0, 0);

    // Inert when the T and C classes of the changed pair hold the same value
    to_pair23.push_back(branch_ahead(code, COND_CHANGED_IS, 2));
    to_pair23.push_back(branch_ahead(code, COND_CHANGED_IS, 3));
    to_inert01 = branch_ahead(code, COND_CLASS_EQ, class_pair(0, 1));
    to_normal  = branch_ahead(code, COND_ALWAYS);
    land_all(code, to_pair23);
    to_inert23 = branch_ahead(code, COND_CLASS_EQ, class_pair(2, 3));

    // Pattern with T and C different
    land(code, to_normal);
    element(code, region, '{wc()}, 0, ORDER_ROW, SEL_CLASS_CHANGED, 0, CFN_DELTA);
    element(code, region, '{rc()}, 0, ORDER_ROW, SEL_WL_NON_TC, 0, CFN_DELTA);
    element(code, region, '{rc()}, 0, ORDER_ROW, SEL_WL_TC, 0, CFN_DELTA);
    to_end.push_back(branch_ahead(code, COND_ALWAYS));

    // Inert pattern on the 0-1 word lines, last T-C pair at rows M - 4 and M - 3
    land(code, to_inert01);
    element(code, with_rows(region, region.row_lo, rows - 5), '{wc()}, 0, ORDER_ROW,
            SEL_CLASS_CHANGED, 0, CFN_DELTA);
    bit_line_inert_tail(code, region, 0);
    to_end.push_back(branch_ahead(code, COND_ALWAYS));

    // Inert pattern on the 2-3 word lines, last T-C pair at rows M - 2 and M - 1
    land(code, to_inert23);
    element(code, with_rows(region, region.row_lo, rows - 3), '{wc()}, 0, ORDER_ROW,
            SEL_CLASS_CHANGED, 0, CFN_DELTA);
    bit_line_inert_tail(code, region, 0);

    land_all(code, to_end);
    loop_end(code);
    finish(code);
  endfunction

  // Word-line sensitive tests of section 5.6, Figure 5.10 and, with multiple set, Figure 5.11
  function automatic void nwsf(ref insn_word_t code[$], input region_t region, input bit multiple);
    int upper_t = word_line_arg(1, 1);
    int lower_t = word_line_arg(2, 1);
    int to_pair23[$];
    int to_plain[$];
    int to_complementary[$];
    int to_reads[$];
    int to_checked[$];
    int to_order13[$];
    int to_non_tc_first[$];
    int to_tc_first;
    int to_end;

    load_euler4();
    pattern(code, PAT_SET_INDEX, 0);
    pattern(code, PAT_LOAD_ROM, 0, 0);
    element(code, region, '{wc()}, 0, ORDER_ROW, SEL_ALL, 0, CFN_DELTA);
    element(code, region, '{rc()}, 0, ORDER_ROW, SEL_ALL, 0, CFN_DELTA);
    loop_begin(code, 64);
    pattern(code, PAT_STEP_LOAD, 0, 0);

    // Complementary when the T and C classes of the changed pair differ
    to_pair23.push_back(branch_ahead(code, COND_CHANGED_IS, 2));
    to_pair23.push_back(branch_ahead(code, COND_CHANGED_IS, 3));
    to_complementary.push_back(branch_ahead(code, COND_CLASS_NE, class_pair(0, 1)));
    to_plain.push_back(branch_ahead(code, COND_ALWAYS));
    land_all(code, to_pair23);
    to_complementary.push_back(branch_ahead(code, COND_CLASS_NE, class_pair(2, 3)));

    // Upper T-C word lines top down, lower ones bottom up
    land_all(code, to_plain);
    element(code, region, '{wc()}, 0, ORDER_ROW, SEL_WL_TC, upper_t, CFN_DELTA);
    element(code, region, '{wc()}, 1, ORDER_ROW, SEL_WL_TC, lower_t, CFN_DELTA);
    to_reads.push_back(branch_ahead(code, COND_ALWAYS));

    land_all(code, to_complementary);
    if (multiple) begin
      int to_class[4];
      int to_zero;
      int to_next;

      // Read the C cell on the adjoining word line after each T write, r0 or r1 by the C value
      for (int k = 1; k < 4; k++) to_class[k] = branch_ahead(code, COND_CHANGED_IS, k);
      for (int k = 0; k < 4; k++) begin
        if (k > 0) land(code, to_class[k]);
        to_zero = branch_ahead(code, COND_CLASS_EQ, class_pair(k ^ 1, 15));
        element(code, region, '{wc(), op(0, SRC_ONE, TGT_ADJOINING)}, 0, ORDER_ROW, SEL_WL_TC,
                upper_t, CFN_DELTA);
        element(code, region, '{wc(), op(0, SRC_ONE, TGT_ADJOINING)}, 1, ORDER_ROW, SEL_WL_TC,
                lower_t, CFN_DELTA);
        to_next = branch_ahead(code, COND_ALWAYS);
        land(code, to_zero);
        element(code, region, '{wc(), op(0, SRC_ZERO, TGT_ADJOINING)}, 0, ORDER_ROW, SEL_WL_TC,
                upper_t, CFN_DELTA);
        element(code, region, '{wc(), op(0, SRC_ZERO, TGT_ADJOINING)}, 1, ORDER_ROW, SEL_WL_TC,
                lower_t, CFN_DELTA);
        land(code, to_next);
        if (k < 3) to_checked.push_back(branch_ahead(code, COND_ALWAYS));
      end
      land_all(code, to_checked);
    end else begin
      element(code, region, '{wc()}, 0, ORDER_ROW, SEL_WL_TC, upper_t, CFN_DELTA);
      element(code, region, '{wc()}, 1, ORDER_ROW, SEL_WL_TC, lower_t, CFN_DELTA);
    end

    // One read on every lower T-C word line
    element(code, region, '{rc()}, 0, ORDER_ROW, SEL_ONE_PER_WL, word_line_arg(3, 0), CFN_DELTA);

    land_all(code, to_reads);
    if (multiple) begin
      // Non-T-C word lines first when the C class and its word-line coupled class agree
      to_order13.push_back(branch_ahead(code, COND_CHANGED_IS, 0));
      to_order13.push_back(branch_ahead(code, COND_CHANGED_IS, 2));
      to_non_tc_first.push_back(branch_ahead(code, COND_CLASS_EQ, class_pair(0, 2)));
      to_tc_first = branch_ahead(code, COND_ALWAYS);
      land_all(code, to_order13);
      to_non_tc_first.push_back(branch_ahead(code, COND_CLASS_EQ, class_pair(1, 3)));
      land(code, to_tc_first);
      element(code, region, '{rc()}, 0, ORDER_ROW, SEL_WL_TC, 0, CFN_DELTA);
      element(code, region, '{rc()}, 0, ORDER_ROW, SEL_WL_NON_TC, 0, CFN_DELTA);
      to_end = branch_ahead(code, COND_ALWAYS);
      land_all(code, to_non_tc_first);
      element(code, region, '{rc()}, 0, ORDER_ROW, SEL_WL_NON_TC, 0, CFN_DELTA);
      element(code, region, '{rc()}, 0, ORDER_ROW, SEL_WL_TC, 0, CFN_DELTA);
      land(code, to_end);
    end else begin
      element(code, region, '{rc()}, 0, ORDER_ROW, SEL_WL_NON_TC, 0, CFN_DELTA);
      element(code, region, '{rc()}, 0, ORDER_ROW, SEL_WL_TC, 0, CFN_DELTA);
    end
    loop_end(code);
    finish(code);
  endfunction

  // Copy the base value of ROM bit 4 into classes 5 to 7
  function automatic void copy_base(ref insn_word_t code[$]);
    int to_zero;
    int to_done;
    to_zero = branch_ahead(code, COND_CLASS_EQ, class_pair(4, 15));
    for (int k = 5; k < 8; k++) pattern(code, PAT_SET_CLASS, 0, 0, k);
    to_done = branch_ahead(code, COND_ALWAYS);
    land(code, to_zero);
    for (int k = 5; k < 8; k++) pattern(code, PAT_CLEAR_CLASS, 0, 0, k);
    land(code, to_done);
  endfunction

  // Fixed-value element chosen by the value of one class
  function automatic void by_value(ref insn_word_t code[$], input region_t region, input bit write,
                                   input int value_class, input sel_e sel, input int sel_arg);
    int to_zero;
    int to_done;
    to_zero = branch_ahead(code, COND_CLASS_EQ, class_pair(value_class, 15));
    element(code, region, '{op(write, SRC_ONE)}, 0, ORDER_ROW, sel, sel_arg, CFN_TWO_GROUP);
    to_done = branch_ahead(code, COND_ALWAYS);
    land(code, to_zero);
    element(code, region, '{op(write, SRC_ZERO)}, 0, ORDER_ROW, sel, sel_arg, CFN_TWO_GROUP);
    land(code, to_done);
  endfunction

  // Two-group Type-1 test over the two-group table, one class write and its five base classes a step
  function automatic void two_group(ref insn_word_t code[$], input region_t region);
    load_two_group();
    element(code, region, '{wc()}, 0, ORDER_ROW, SEL_ALL, 0, CFN_TWO_GROUP);
    element(code, region, '{rc()}, 0, ORDER_ROW, SEL_ALL, 0, CFN_TWO_GROUP);
    loop_begin(code, TWO_GROUP_ENTRIES);
    for (int half = 0; half < 2; half++) begin
      pattern(code, half ? PAT_LOAD_ROM : PAT_STEP_LOAD, 0, 0, 0, 0, 1, half);
      element(code, region, '{wc()}, 0, ORDER_ROW, SEL_CLASS_CHANGED, 0, CFN_TWO_GROUP);
      element(code, region, '{rc()}, 0, ORDER_ROW, SEL_CHANGED_BASES, 0, CFN_TWO_GROUP);
    end
    loop_end(code);
    finish(code);
  endfunction

  // Two-group Type-1 test of Figure 4.4, one 5-bit sequence per group
  function automatic void two_group_euler(ref insn_word_t code[$], input region_t region);
    int to_base;
    int to_read;
    int to_sub  [4];
    int to_done [$];

    load_euler5();
    pattern(code, PAT_SET_INDEX, 0);
    pattern(code, PAT_LOAD_ROM, 0, 1);
    element(code, region, '{wc()}, 0, ORDER_ROW, SEL_ALL, 0, CFN_TWO_GROUP);
    element(code, region, '{rc()}, 0, ORDER_ROW, SEL_ALL, 0, CFN_TWO_GROUP);

    // Group 1, base cells in classes 4 to 7 and sub-groups in classes 0 to 3
    loop_begin(code, 160);
    pattern(code, PAT_STEP_LOAD, 0, 1);
    to_base = branch_ahead(code, COND_CHANGED_IS, 4);
    element(code, region, '{wc()}, 0, ORDER_ROW, SEL_CLASS_CHANGED, 0, CFN_TWO_GROUP);
    to_read = branch_ahead(code, COND_ALWAYS);
    land(code, to_base);
    copy_base(code);
    element(code, region, '{wc()}, 0, ORDER_ROW, SEL_GROUP, 1, CFN_TWO_GROUP);
    land(code, to_read);
    copy_base(code);
    element(code, region, '{rc()}, 0, ORDER_ROW, SEL_GROUP, 1, CFN_TWO_GROUP);
    loop_end(code);

    // Group 2, base cells in classes 0 to 3 and the sub-group of ROM bit k in class 4 + k
    pattern(code, PAT_SET_INDEX, 0);
    pattern(code, PAT_LOAD_ROM, 0, 1);
    loop_begin(code, 160);
    pattern(code, PAT_STEP_LOAD, 0, 1);
    to_base = branch_ahead(code, COND_CHANGED_IS, 4);
    for (int k = 1; k < 4; k++) to_sub[k] = branch_ahead(code, COND_CHANGED_IS, k);
    for (int k = 0; k < 4; k++) begin
      if (k > 0) land(code, to_sub[k]);
      by_value(code, region, 1, k, SEL_CLASS, 4 + k);
      to_done.push_back(branch_ahead(code, COND_ALWAYS));
    end
    land(code, to_base);
    by_value(code, region, 1, 4, SEL_GROUP, 0);
    land_all(code, to_done);
    by_value(code, region, 0, 4, SEL_GROUP, 0);
    loop_end(code);
    finish(code);
  endfunction

  // Neighborhood leakage and transition test of Figure 6.3, groups A and B of Table 8.3
  function automatic void nltf(ref insn_word_t code[$], input region_t region);
    int phase_vector[2] = '{'h00F0, 'h000F};
    for (int phase = 0; phase < 2; phase++) begin
      pattern(code, PAT_SET_VECTOR, 0, 0, 0, phase_vector[phase]);
      element(code, region, '{wc()}, 0, ORDER_ROW, SEL_ALL, 0, CFN_NLTF);
      element(code, region, '{rc()}, 0, ORDER_ROW, SEL_ALL, 0, CFN_NLTF);

      // Each group's sub-groups in turn while the other group is read
      for (int group = 1; group >= 0; group--) begin
        for (int i = 0; i < 4; i++) begin
          for (int toggle = 0; toggle < 2; toggle++) begin
            pattern(code, PAT_TOGGLE_CLASS, 0, 0, 4 * group + i);
            element(code, region, '{wc()}, 0, ORDER_ROW, SEL_CLASS_CHANGED, 0, CFN_NLTF);
            element(code, region, '{rc()}, 0, ORDER_ROW, SEL_GROUP, 1 - group, CFN_NLTF);
          end
          element(code, region, '{rc()}, 0, ORDER_ROW, SEL_CLASS_CHANGED, 0, CFN_NLTF);
        end
      end
    end
    finish(code);
  endfunction

  // Resistive-open test of Figure 7.7, row order first and then the zigzag, R reads per word
  function automatic void resistive_open(ref insn_word_t code[$], input region_t region,
                                         input int reads = 1);
    uop_t read_c = rc();
    uop_t read_n = rnc();
    read_c.repeat_m1 = REPEAT_W'(reads - 1);
    read_n.repeat_m1 = REPEAT_W'(reads - 1);
    pattern(code, PAT_SET_VECTOR, 0, 0, 0, 'h0005);
    element(code, region, '{wc()}, 0, ORDER_ROW, SEL_ALL, 0, CFN_RES_OPEN);
    element(code, region, '{wnc()}, 0, ORDER_ZIGZAG, SEL_ALL, 0, CFN_RES_OPEN);
    element(code, region, '{read_n}, 0, ORDER_ZIGZAG, SEL_ALL, 0, CFN_RES_OPEN);
    element(code, region, '{wc()}, 0, ORDER_ZIGZAG, SEL_ALL, 0, CFN_RES_OPEN);
    element(code, region, '{read_c}, 0, ORDER_ZIGZAG, SEL_ALL, 0, CFN_RES_OPEN);
    finish(code);
  endfunction

  // Build the 5-bit sequence of the Tiled Type-1 test section
  function automatic void load_euler5();
    bit used[32][5];
    int stack[$];
    int circuit[$];
    stack.push_back(0);
    while (stack.size() != 0) begin
      int node = stack[$];
      int next_bit = -1;
      for (int k = 0; k < 5; k++) begin
        if (!used[node][k]) begin
          next_bit = k;
          break;
        end
      end
      if (next_bit >= 0) begin
        used[node][next_bit] = 1;
        stack.push_back(node ^ (1 << next_bit));
      end else begin
        circuit.push_back(stack.pop_back());
      end
    end
    euler5.delete();
    for (int i = circuit.size() - 1; i >= 0; i--) euler5.push_back(circuit[i]);
  endfunction

  // Two-group table of the sequencer section, G(1, 0), G(1, 1), G(2, 0) and so on
  function automatic void load_two_group();
    int table2g[258] = '{
        4,
        4,
        5,
        3,
        0,
        2,
        1,
        5,
        3,
        2,
        0,
        0,
        6,
        1,
        5,
        2,
        2,
        3,
        1,
        1,
        4,
        5,
        6,
        6,
        7,
        0,
        3,
        3,
        0,
        2,
        4,
        7,
        3,
        0,
        2,
        2,
        0,
        3,
        7,
        4,
        1,
        1,
        5,
        6,
        3,
        7,
        7,
        5,
        2,
        4,
        4,
        3,
        1,
        1,
        3,
        2,
        6,
        6,
        5,
        4,
        4,
        0,
        2,
        2,
        0,
        3,
        6,
        5,
        2,
        7,
        5,
        4,
        3,
        7,
        6,
        6,
        0,
        1,
        2,
        2,
        3,
        3,
        1,
        0,
        7,
        5,
        1,
        4,
        4,
        6,
        7,
        5,
        5,
        7,
        2,
        1,
        1,
        3,
        4,
        7,
        0,
        4,
        4,
        0,
        7,
        4,
        5,
        6,
        0,
        5,
        5,
        7,
        6,
        3,
        3,
        2,
        4,
        7,
        1,
        1,
        0,
        5,
        5,
        4,
        7,
        7,
        4,
        3,
        7,
        1,
        1,
        7,
        3,
        2,
        2,
        6,
        6,
        0,
        7,
        5,
        6,
        6,
        5,
        4,
        2,
        1,
        5,
        7,
        6,
        6,
        7,
        3,
        1,
        1,
        3,
        2,
        6,
        1,
        0,
        3,
        3,
        2,
        2,
        0,
        1,
        5,
        4,
        7,
        2,
        3,
        6,
        5,
        5,
        4,
        7,
        7,
        4,
        6,
        1,
        5,
        6,
        2,
        1,
        0,
        0,
        7,
        7,
        1,
        3,
        3,
        2,
        6,
        3,
        2,
        2,
        1,
        4,
        4,
        0,
        0,
        1,
        3,
        7,
        7,
        5,
        4,
        4,
        0,
        7,
        4,
        5,
        6,
        0,
        0,
        6,
        5,
        4,
        2,
        0,
        6,
        6,
        5,
        4,
        7,
        7,
        4,
        5,
        0,
        2,
        1,
        1,
        3,
        3,
        7,
        0,
        1,
        3,
        2,
        7,
        4,
        5,
        6,
        2,
        5,
        0,
        0,
        1,
        6,
        7,
        0,
        6,
        1,
        2,
        0,
        3,
        6,
        6,
        5
    };
    two_group_writes.delete();
    foreach (table2g[i]) two_group_writes.push_back(table2g[i]);
  endfunction

  // Table 5.1 of the thesis, B3 to B0 as classes 3 to 0
  function automatic void load_euler4();
    int table4[65] = '{
        'b0000,
        'b0001,
        'b0011,
        'b0010,
        'b0110,
        'b0111,
        'b0101,
        'b0100,
        'b1100,
        'b1101,
        'b1111,
        'b1110,
        'b1010,
        'b1011,
        'b1001,
        'b1000,
        'b1001,
        'b0001,
        'b0000,
        'b1000,
        'b1010,
        'b0010,
        'b0011,
        'b1011,
        'b1111,
        'b0111,
        'b0110,
        'b1110,
        'b1100,
        'b0100,
        'b0101,
        'b1101,
        'b0101,
        'b0001,
        'b1001,
        'b1101,
        'b1100,
        'b1000,
        'b0000,
        'b0100,
        'b0110,
        'b0010,
        'b1010,
        'b1110,
        'b1111,
        'b1011,
        'b0011,
        'b0111,
        'b0011,
        'b0001,
        'b0101,
        'b0111,
        'b1111,
        'b1101,
        'b1001,
        'b1011,
        'b1010,
        'b1000,
        'b1100,
        'b1110,
        'b0110,
        'b0100,
        'b0000,
        'b0010,
        'b0000
    };
    euler4.delete();
    foreach (table4[i]) euler4.push_back(table4[i]);
  endfunction

  // Checkerboard on the physical grid, used by the storm and classing tests
  function automatic void checkerboard(ref insn_word_t code[$], input region_t region);
    pattern(code, PAT_SET_VECTOR, 0, 0, 0, 'h2);
    element(code, region, '{op(1, SRC_CLASS)}, 0, ORDER_ROW, SEL_ALL, 0, CFN_CHECKER);
    element(code, region, '{op(0, SRC_CLASS)}, 0, ORDER_ROW, SEL_ALL, 0, CFN_CHECKER);
    finish(code);
  endfunction

  // One write pass and one read pass of a fixed value
  function automatic void write_read(ref insn_word_t code[$], input region_t region,
                                     input bit value, input int read_passes = 1);
    element(code, region, '{value ? w1() : w0()});
    for (int i = 0; i < read_passes; i++) element(code, region, '{value ? r1() : r0()});
    finish(code);
  endfunction

  // Retention: write, pause, read back
  function automatic void retention(ref insn_word_t code[$], input region_t region, input bit value,
                                    input longint cycles);
    element(code, region, '{value ? w1() : w0()});
    pause(code, cycles);
    element(code, region, '{value ? r1() : r0()});
    finish(code);
  endfunction

endpackage
