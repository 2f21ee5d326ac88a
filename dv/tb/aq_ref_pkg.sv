// Program reference model

package aq_ref_pkg;

  import aq_pkg::*;

  typedef logic [INSN_W-1:0] insn_word_t;

  // One operation of the expanded stream
  typedef struct {
    op_kind_e kind;
    int bank;
    int row;
    int col;
    int prow;
    int pcol;
    logic [CW_W-1:0] data;
    bit compare;
    bit reread_ok;
    bit pair_first;
    int pattern;
    int pc;
    longint pause_m1;
  } ref_op_t;

  function automatic ref_op_t empty_op(op_kind_e kind);
    ref_op_t item;
    item.kind = kind;
    item.bank = 0;
    item.row = 0;
    item.col = 0;
    item.prow = 0;
    item.pcol = 0;
    item.data = '0;
    item.compare = 0;
    item.reread_ok = 0;
    item.pair_first = 0;
    item.pattern = 0;
    item.pc = 0;
    item.pause_m1 = 0;
    return item;
  endfunction

  // Predicted fail record
  typedef struct {
    int bank;
    int row;
    int col;
    logic [CW_W-1:0] mask;
    int popcount;
    int pattern;
    int pc;
    fail_class_e fclass;
    bit parity_err;
  } fail_record_t;

  // Predicted syndrome event
  typedef struct {
    int bank;
    int row;
    int col;
    sev_e severity;
    logic [ECC_K-1:0] syndrome;
    bit parity_err;
    int pattern;
    int pc;
  } syn_event_t;

  // Expected counters of one channel
  typedef struct {
    longint unsigned fail_words;
    longint unsigned fail_bits;
    longint unsigned parity;
    longint unsigned late;
    longint unsigned spurious;
    longint unsigned intermittent;
    longint unsigned rereads;
    longint unsigned dropped;
    longint unsigned originals;
    longint unsigned reread_issues;
    longint unsigned corrected;
    longint unsigned uncorrectable;
    longint unsigned syn_events;
    longint unsigned syn_dropped;
    int error;
    int errors;
    bit complete;
  } sb_counts_t;

  // One address token
  typedef struct {
    int bank;
    int prow;
    int pcol;
    int cell_class;
    bit wl_first;
    bit wl_last;
    bit array_edge;
    bit sweep_last;
    bit upper_half;
    bit empty;
  } ref_tok_t;

  // Configuration fields the model needs
  typedef struct {
    int row_bits;
    int col_bits;
    int banks_m1;
    bit folded;
    int reread;
    bit ecc_on;
    scramble_t scramble;
    tc_map_t tc;
    longint t_refi;
    int t_rfc;
    int t_rp;
    int t_ras;
    int t_wr;
    int t_rcd;
  } ref_cfg_t;

  // Eulerian sequence tables, filled by the program library
  int euler4[$];
  int euler5[$];

  // Two-group class writes, G(i, 0) and G(i, 1) of entry i at 2 (i - 1) and 2 (i - 1) + 1
  int two_group_writes[$];

  function automatic int two_group_entry(int index, bit half);
    if (index < 1 || index > two_group_writes.size() / 2) return -1;
    return two_group_writes[2*(index-1)+half];
  endfunction

  function automatic int euler_entry(bit rom5, int index);
    if (rom5) return (index < euler5.size()) ? euler5[index] : 0;
    return (index < euler4.size()) ? euler4[index] : 0;
  endfunction

  function automatic bit parity32(longint value);
    bit result = 0;
    for (int i = 0; i < 64; i++) result ^= value[i];
    return result;
  endfunction

  class aq_ref_model;
    ref_cfg_t cfg;
    insn_word_t store[PROG_DEPTH];
    ref_op_t ops[$];
    longint instructions;
    longint rw_ops;
    longint bound;
    chk_err_e chk_err;
    int chk_pc;
    bit bound_known;
    longint op_limit = 64'd50_000_000;

    function new();
      cfg.row_bits = 6;
      cfg.col_bits = 6;
      cfg.banks_m1 = 0;
      cfg.folded   = 0;
      cfg.reread   = 0;
      cfg.ecc_on   = 0;
      cfg.scramble = '0;
      for (int i = 0; i < ROW_W; i++) cfg.scramble.row_perm[i] = ROW_PERM_W'(i);
      for (int i = 0; i < COL_W; i++) cfg.scramble.col_perm[i] = COL_PERM_W'(i);
      cfg.tc = '0;
      cfg.t_refi = 0;
      cfg.t_rfc = 0;
      cfg.t_rp = 0;
      cfg.t_ras = 0;
      cfg.t_wr = 0;
      cfg.t_rcd = 0;
      for (int i = 0; i < PROG_DEPTH; i++) store[i] = '0;
    endfunction

    // Scrambles
    function int log_row(int prow);
      int value = 0;
      for (int i = 0; i < cfg.row_bits; i++)
      value |= (((prow >> i) & 1) ^ int'(cfg.scramble.row_xor[i])) << cfg.scramble.row_perm[i];
      return value;
    endfunction

    function int log_col(int pcol);
      int value = 0;
      for (int i = 0; i < cfg.col_bits; i++)
      value |= (((pcol >> i) & 1) ^ int'(cfg.scramble.col_xor[i])) << cfg.scramble.col_perm[i];
      return value;
    endfunction

    function bit tc_bit(int prow, int pcol, int bit_index);
      return (^(ROW_W'(prow) & cfg.tc.row_mask)) ^ (^(COL_W'(pcol) & cfg.tc.col_mask)) ^
          (^(TC_BIT_W'(bit_index) & cfg.tc.bit_mask)) ^ cfg.tc.invert;
    endfunction

    // Whole codeword of the data generator, check field included
    function logic [CW_W-1:0] word_data(bit value, int prow, int pcol);
      logic [CW_W-1:0] data;
      for (int b = 0; b < CW_W; b++) data[b] = value ^ tc_bit(prow, pcol, b);
      return data;
    endfunction

    // Cell classes
    function int cell_class(class_fn_e fn, int pr, int pc);
      int tile5[5] = '{3, 1, 0, 2, 4};
      int x = pr ^ pc;
      case (fn)
        CFN_TILE5: return tile5[(2*pr+pc)%5];
        CFN_TWO_GROUP, CFN_NLTF: return ((x & 1) << 2) | ((pr & 1) << 1) | ((x >> 1) & 1);
        CFN_DELTA: return (((pr >> 1) & 1) << 1) | ((pc & 1) ^ (~((pr >> 1) ^ pr) & 1));
        CFN_CHECKER: return x & 1;
        CFN_ROW_STRIPE: return pr & 1;
        CFN_COL_STRIPE: return pc & 1;
        CFN_RES_OPEN: return ((pr & 1) << 1) | ((x & 1) ^ (int'(cfg.folded) & (pr >> 1) & 1));
        default: return 0;
      endcase
    endfunction

    // Selection filter
    function bit selected(sel_e sel, int sel_arg, int changed, int cls, int pr, bit row_sweep);
      int rows = 1 << cfg.row_bits;
      int t = (changed >> 1) & 1;
      int first_tc = 2 * t;
      int last_tc = t ? rows - 1 : rows - 3;
      bit tc_row = ((pr >> 1) & 1) == t;
      int word_filter = sel_arg & 3;
      int row_filter = (sel_arg >> 2) & 3;
      bit word_ok;
      bit row_ok;

      case (word_filter)
        1: word_ok = (cls == changed);
        2: word_ok = (cls == (changed ^ 1));
        default: word_ok = 1;
      endcase
      case (sel)
        SEL_ALL: return 1;
        SEL_CLASS: return cls == (sel_arg & 15);
        SEL_CLASS_CHANGED: return cls == changed;
        SEL_GROUP: return ((cls >> 2) & 3) == (sel_arg & 3);
        SEL_CHANGED_BASES: return cls == changed || ((cls >> 2) & 1) != ((changed >> 2) & 1);
        SEL_WL_TC, SEL_WL_NON_TC: begin
          row_ok = (sel == SEL_WL_TC) ? tc_row : !tc_row;
          if (row_filter == 1) row_ok &= (pr % 2 == 0);
          if (row_filter == 2) row_ok &= (pr % 2 == 1);
          return row_ok && word_ok;
        end
        SEL_HALF_UPPER, SEL_HALF_LOWER, SEL_ONE_PER_WL: begin
          if (sel == SEL_HALF_UPPER) row_ok = pr >= rows / 2;
          else if (sel == SEL_HALF_LOWER) row_ok = pr < rows / 2;
          else row_ok = 1;
          if (row_filter == 1) row_ok &= tc_row;
          if (row_filter == 2) row_ok &= !tc_row;
          if (row_filter == 3) row_ok &= tc_row && (pr % 2 == 1);
          return row_ok && word_ok;
        end
        SEL_WL_FIRST_TC, SEL_WL_LAST_TC: begin
          int target = (sel == SEL_WL_FIRST_TC) ? first_tc : last_tc;
          if (row_filter == 1) row_ok = (pr >> 1) == (target >> 1);
          else row_ok = (pr == target);
          return row_ok && word_ok;
        end
        default: return 0;
      endcase
    endfunction

    // Visiting sequence of a sweep, then the selection and the events
    function void sweep(insn_elem_t header, int changed, ref ref_tok_t tokens[$]);
      ref_tok_t all[$];
      ref_tok_t token;
      int rows = 1 << cfg.row_bits;
      int cols = 1 << cfg.col_bits;
      int bank_lo = header.bank_lo & ((1 << BANK_W) - 1);
      int bank_hi = header.bank_hi & ((1 << BANK_W) - 1);
      int seen_rows[longint];
      class_fn_e fn = header.class_fn;

      tokens.delete();
      token = '{default: 0};
      case (header.order)
        ORDER_COL:
        for (int pc = header.col_lo; pc <= header.col_hi; pc++)
        for (int pr = header.row_lo; pr <= header.row_hi; pr++)
        for (int b = bank_lo; b <= bank_hi; b++) begin
          token.bank = b;
          token.prow = pr;
          token.pcol = pc;
          all.push_back(token);
        end
        ORDER_ZIGZAG:
        for (int pair = header.row_lo / 2; pair <= header.row_hi / 2; pair++)
        for (int b = bank_lo; b <= bank_hi; b++)
        for (int pc = header.col_lo; pc <= header.col_hi; pc++)
        for (int half = 0; half < 2; half++) begin
          int pr = 2 * pair + half;
          if (pr < header.row_lo || pr > header.row_hi) continue;
          token.bank = b;
          token.prow = pr;
          token.pcol = pc;
          all.push_back(token);
        end
        default:
        for (int pr = header.row_lo; pr <= header.row_hi; pr++)
        for (int b = bank_lo; b <= bank_hi; b++)
        for (int pc = header.col_lo; pc <= header.col_hi; pc++) begin
          token.bank = b;
          token.prow = pr;
          token.pcol = pc;
          all.push_back(token);
        end
      endcase
      if (header.down) all.reverse();

      // Selection
      foreach (all[i]) begin
        int cls = cell_class(fn, all[i].prow, all[i].pcol);
        bit keep;
        if (header.sel == SEL_ONE_PER_WL) begin
          longint key = (longint'(all[i].bank) << 32) | all[i].prow;
          keep = selected(header.sel, header.sel_arg, changed, cls, all[i].prow, 1) &&
              !seen_rows.exists(key);
          if (keep) seen_rows[key] = 1;
        end else keep = selected(header.sel, header.sel_arg, changed, cls, all[i].prow, 1);
        if (keep) begin
          token = all[i];
          token.cell_class = cls;
          token.array_edge = (token.prow == 0) || (token.prow == rows - 1) ||
              (token.pcol == 0) || (token.pcol == cols - 1);
          token.upper_half = token.prow >= rows / 2;
          tokens.push_back(token);
        end
      end

      // Empty sweep gives the first word with only sweep_last and the empty flag
      if (tokens.size() == 0) begin
        token = all[0];
        token.cell_class = cell_class(fn, token.prow, token.pcol);
        token.sweep_last = 1;
        token.empty = 1;
        tokens.push_back(token);
        return;
      end

      // Row events
      begin
        int first_of_row[longint];
        int last_of_row [longint];
        foreach (tokens[i]) begin
          longint key = (longint'(tokens[i].bank) << 32) | tokens[i].prow;
          if (!first_of_row.exists(key)) first_of_row[key] = i;
          last_of_row[key] = i;
        end
        foreach (first_of_row[key]) tokens[first_of_row[key]].wl_first = 1;
        foreach (last_of_row[key]) tokens[last_of_row[key]].wl_last = 1;
      end
      tokens[tokens.size()-1].sweep_last = 1;
    endfunction

    function int target_prow(target_e target, int pr, int changed);
      int rows = 1 << cfg.row_bits;
      int t = (changed >> 1) & 1;
      int first_tc = 2 * t;
      int last_tc = t ? rows - 1 : rows - 3;
      int conj;
      case (target)
        TGT_DUMMY: return ((pr >= rows / 2) ? first_tc : last_tc) & (rows - 1);
        TGT_CONJUGATE: begin
          conj = (pr % 2 == 1) ? pr + 3 : pr - 3;
          if (conj < 0 || conj >= rows) conj = pr ^ 1;
          return conj & (rows - 1);
        end
        TGT_ADJOINING: return (pr ^ 1) & (rows - 1);
        default: return pr;
      endcase
    endfunction

    // Conjugate row of one of the rows lo to hi outside those rows
    // Only the three rows at either end are tried, because a row further in has its conjugate
    // within three rows of itself.
    function bit conjugate_leaves(int lo, int hi);
      int ends[6] = '{lo, lo + 1, lo + 2, hi - 2, hi - 1, hi};
      foreach (ends[i]) begin
        int conj;
        if (ends[i] < lo || ends[i] > hi) continue;
        conj = target_prow(TGT_CONJUGATE, ends[i], 0);
        if (conj < lo || conj > hi) return 1;
      end
      return 0;
    endfunction

    function uop_t element_op(int pc, int k);
      insn_elem_t header = insn_elem_t'(store[pc]);
      insn_ext_t  ext;
      if (k < 4) return header.ops[k];
      ext = insn_ext_t'(store[pc+k/4]);
      return ext.ops[k%4];
    endfunction

    // Checker: geometry, scrambles, program words and bound
    function bit scramble_ok();
      bit used[32];
      for (int i = 0; i < 32; i++) used[i] = 0;
      for (int i = 0; i < cfg.row_bits; i++) begin
        int entry = cfg.scramble.row_perm[i];
        if (entry >= cfg.row_bits || used[entry]) return 0;
        used[entry] = 1;
      end
      for (int i = cfg.row_bits; i < ROW_W; i++) if (cfg.scramble.row_xor[i]) return 0;
      for (int i = 0; i < 32; i++) used[i] = 0;
      for (int i = 0; i < cfg.col_bits; i++) begin
        int entry = cfg.scramble.col_perm[i];
        if (entry >= cfg.col_bits || used[entry]) return 0;
        used[entry] = 1;
      end
      for (int i = cfg.col_bits; i < COL_W; i++) if (cfg.scramble.col_xor[i]) return 0;
      return 1;
    endfunction

    function void fail(chk_err_e code, int pc);
      chk_err = code;
      chk_pc  = pc;
      bound   = 0;
    endfunction

    // Returns 1 when the program passes
    function bit check();
      longint limit = 64'd1 << 48;
      longint sum[LOOP_DEPTH+1];
      longint count[LOOP_DEPTH+1];
      int depth = 0;
      int pc = 0;
      int pending_target[$];
      int pending_depth[$];
      int pending_body[$];
      int body_id[LOOP_DEPTH+1];
      int next_body = 1;
      int zigzag_down = -1;

      chk_err = CHK_OK;
      chk_pc  = 0;
      bound   = 0;
      if (cfg.row_bits == 0 || cfg.row_bits > 17 || cfg.col_bits > 6 || cfg.banks_m1 >= BANKS) begin
        fail(CHK_GEOMETRY, 0);
        return 0;
      end
      if (!scramble_ok()) begin
        fail(CHK_SCRAMBLE, 0);
        return 0;
      end
      if (!refresh_ok()) begin
        fail(CHK_REFRESH, 0);
        return 0;
      end
      sum[0] = 0;
      body_id[0] = 0;

      while (1) begin
        insn_word_t word = store[pc];
        opcode_e opcode = opcode_e'(word[127:124]);
        int words = 1;

        // Pending branches that land here
        for (int i = pending_target.size() - 1; i >= 0; i--) begin
          if (pending_target[i] == pc) begin
            if (pending_body[i] != body_id[depth]) begin
              fail(CHK_BRANCH_TARGET, pc);
              return 0;
            end
            pending_target.delete(i);
            pending_depth.delete(i);
            pending_body.delete(i);
          end
        end
        if (pc == PROG_DEPTH - 1 && opcode != OPC_END) begin
          fail(CHK_NO_END, pc);
          return 0;
        end

        case (opcode)
          OPC_ELEM: begin
            insn_elem_t header = insn_elem_t'(word);
            int ext_words = header.ext_words;
            int op_count = header.ops_m1 + 1;
            longint width;
            longint per_word = 0;
            bit dummy = 0;
            bit adjoining = 0;
            bit conjugate_out = 0;
            bit res_zigzag = header.order == ORDER_ZIGZAG && header.class_fn == CFN_RES_OPEN;
            if (!(4 * ext_words < op_count && op_count <= 4 * (ext_words + 1)) ||
                header.order == 3 || header.sel > 11 || header.class_fn > 8 ||
                (header.order == ORDER_COL && header.sel == SEL_ONE_PER_WL) ||
                (header.order == ORDER_COL && header.class_fn == CFN_TILE5 &&
                 header.sel >= SEL_WL_TC && header.sel <= SEL_WL_LAST_TC)) begin
              fail(CHK_ELEM_FORMAT, pc);
              return 0;
            end
            if (!(header.bank_lo <= header.bank_hi && header.bank_hi <= cfg.banks_m1 &&
                  header.row_lo <= header.row_hi && header.row_hi < (1 << cfg.row_bits) &&
                  header.col_lo <= header.col_hi && header.col_hi < (1 << cfg.col_bits))) begin
              fail(CHK_ADDR_RANGE, pc);
              return 0;
            end
            for (int w = 0; w <= ext_words; w++) begin
              int wpc = pc + w;
              if (w > 0) begin
                if (wpc >= PROG_DEPTH) begin
                  fail(CHK_NO_END, PROG_DEPTH - 1);
                  return 0;
                end
                foreach (pending_target[i])
                if (pending_target[i] == wpc) begin
                  fail(CHK_BRANCH_TARGET, wpc);
                  return 0;
                end
                if (wpc == PROG_DEPTH - 1) begin
                  fail(CHK_NO_END, wpc);
                  return 0;
                end
                if (store[wpc][127:124] != OPC_EXT) begin
                  fail(CHK_ELEM_FORMAT, wpc);
                  return 0;
                end
              end
              for (int e = 0; e < 4; e++) begin
                int   k = 4 * w + e;
                uop_t op;
                uop_t previous;
                if (k >= op_count) break;
                op = element_op(pc, k);
                if ((op.src == SRC_CLASS || op.src == SRC_CLASS_N) && op.target != TGT_CURRENT) begin
                  fail(CHK_ELEM_FORMAT, wpc);
                  return 0;
                end
                if (op.link) begin
                  if (k == 0) begin
                    fail(CHK_PAIR_LINK, wpc);
                    return 0;
                  end
                  previous = element_op(pc, k - 1);
                  if (previous.link || previous.repeat_m1 != 0 || op.repeat_m1 != 0 ||
                      previous.guard != op.guard || previous.target != op.target) begin
                    fail(CHK_PAIR_LINK, wpc);
                    return 0;
                  end
                end
                if (op.target == TGT_DUMMY) dummy = 1;
                if (op.target == TGT_ADJOINING) adjoining = 1;
                if (op.target == TGT_CONJUGATE)
                  conjugate_out = conjugate_leaves(header.row_lo, header.row_hi);
                per_word += op.write ? (op.repeat_m1 + 1) : (op.repeat_m1 + 1) * (1 + cfg.reread);
              end
            end
            width = longint'(header.bank_hi - header.bank_lo + 1) *
                longint'(header.row_hi - header.row_lo + 1) *
                longint'(header.col_hi - header.col_lo + 1);
            if ((dummy && (header.row_lo != 0 || header.row_hi != (1 << cfg.row_bits) - 1)) ||
                (adjoining && (header.row_lo[0] != 0 || header.row_hi[0] != 1)) ||
                conjugate_out ||
                (res_zigzag && header.row_lo[0] == header.row_hi[0]) ||
                (res_zigzag && zigzag_down >= 0 && int'(header.down) != zigzag_down)) begin
              fail(CHK_REGION, pc + ext_words);
              return 0;
            end
            if (res_zigzag) zigzag_down = int'(header.down);
            if (sweep_empty(header)) begin
              fail(CHK_EMPTY_SWEEP, pc + ext_words);
              return 0;
            end
            sum[depth] += 1 + width * per_word;
            words = 1 + ext_words;
            if (sum[depth] >= limit) begin
              fail(CHK_BOUND_OVERFLOW, pc + ext_words);
              return 0;
            end
          end
          OPC_LOOP: begin
            insn_loop_t loop_word = insn_loop_t'(word);
            if (depth == LOOP_DEPTH) begin
              fail(CHK_LOOP_DEPTH, pc);
              return 0;
            end
            if (loop_word.count == 0 || loop_word.count > LOOP_CNT_MAX) begin
              fail(CHK_COUNT_RANGE, pc);
              return 0;
            end
            sum[depth] += 1;
            depth++;
            sum[depth] = 0;
            count[depth] = loop_word.count;
            body_id[depth] = next_body++;
          end
          OPC_LOOP_END: begin
            if (depth == 0) begin
              fail(CHK_LOOP_UNBALANCED, pc);
              return 0;
            end
            foreach (pending_body[i])
            if (pending_body[i] == body_id[depth]) begin
              fail(CHK_BRANCH_TARGET, pc);
              return 0;
            end
            sum[depth-1] += count[depth] * (sum[depth] + 1);
            depth--;
            if (sum[depth] >= limit) begin
              fail(CHK_BOUND_OVERFLOW, pc);
              return 0;
            end
          end
          OPC_PAT: begin
            insn_pat_t pat = insn_pat_t'(word);
            if (pat.op == PAT_SET_INDEX && pat.index > 160) begin
              fail(CHK_PATTERN, pc);
              return 0;
            end
            sum[depth] += 1;
          end
          OPC_BRANCH: begin
            insn_branch_t branch = insn_branch_t'(word);
            if (branch.cond > 7) begin
              fail(CHK_ILLEGAL_OPCODE, pc);
              return 0;
            end
            if (branch.target <= pc || pending_target.size() >= 8) begin
              fail(CHK_BRANCH_TARGET, pc);
              return 0;
            end
            pending_target.push_back(branch.target);
            pending_depth.push_back(depth);
            pending_body.push_back(body_id[depth]);
            sum[depth] += 1;
          end
          OPC_PAUSE: begin
            insn_pause_t pause = insn_pause_t'(word);
            if (pause.cycles == 0 || pause.cycles > (64'd1 << 32)) begin
              fail(CHK_COUNT_RANGE, pc);
              return 0;
            end
            sum[depth] += 1;
          end
          OPC_END: begin
            if (depth != 0) begin
              fail(CHK_LOOP_UNBALANCED, pc);
              return 0;
            end
            if (pending_target.size() != 0) begin
              fail(CHK_BRANCH_TARGET, pc);
              return 0;
            end
            sum[0] += 1;
            if (sum[0] >= limit) begin
              fail(CHK_BOUND_OVERFLOW, pc);
              return 0;
            end
            bound = sum[0];
            return 1;
          end
          default: begin
            fail(CHK_ILLEGAL_OPCODE, pc);
            return 0;
          end
        endcase
        pc += words;
        if (pc >= PROG_DEPTH) begin
          fail(CHK_NO_END, PROG_DEPTH - 1);
          return 0;
        end
      end
      return 0;
    endfunction

    // Expand the program into the operation stream
    function void expand();
      int pc = 0;
      int loop_start[LOOP_DEPTH];
      int loop_left[LOOP_DEPTH];
      int loop_index[LOOP_DEPTH];
      int loop_count[LOOP_DEPTH];
      int depth = 0;
      int pattern = 0;
      int vector = 0;
      int changed = 0;
      bit inert = 0;
      bit [4:0] last_events = '0;
      ref_tok_t tokens[$];

      ops.delete();
      instructions = 0;
      rw_ops = 0;
      while (1) begin
        insn_word_t word = store[pc];
        opcode_e opcode = opcode_e'(word[127:124]);
        instructions++;
        if (longint'(ops.size()) > op_limit) begin
          $display("ERROR reference model: operation limit reached at pc %0d", pc);
          return;
        end
        case (opcode)
          OPC_ELEM: begin
            insn_elem_t header = insn_elem_t'(word);
            int op_count = header.ops_m1 + 1;
            sweep(header, changed, tokens);
            last_events = '0;
            foreach (tokens[t]) begin
              ref_tok_t token = tokens[t];
              last_events |= {
                token.wl_first, token.wl_last, token.array_edge, token.sweep_last, token.upper_half
              };
              if (token.empty) continue;
              for (int k = 0; k < op_count; k++) begin
                uop_t op = element_op(pc, k);
                uop_t next_op;
                bit   next_expanded = 0;
                if (!guard_holds(op.guard, token)) continue;
                if (k + 1 < op_count) begin
                  next_op = element_op(pc, k + 1);
                  next_expanded = next_op.link && guard_holds(next_op.guard, token);
                end
                for (int r = 0; r <= op.repeat_m1; r++) begin
                  ref_op_t item;
                  bit value;
                  int prow = target_prow(op.target, token.prow, changed);
                  case (op.src)
                    SRC_ZERO:  value = 0;
                    SRC_ONE:   value = 1;
                    SRC_CLASS: value = vector[token.cell_class];
                    default:   value = !vector[token.cell_class];
                  endcase
                  item.kind = op.write ? OPK_WRITE : OPK_READ;
                  item.bank = token.bank;
                  item.prow = prow;
                  item.pcol = token.pcol;
                  item.row = log_row(prow);
                  item.col = log_col(token.pcol);
                  item.data = word_data(value, prow, token.pcol);
                  item.compare = !op.write && op.target != TGT_DUMMY;
                  item.pair_first = (r == op.repeat_m1) && next_expanded;
                  item.reread_ok = !op.write && !(item.pair_first && next_op.write);
                  item.pattern = pattern;
                  item.pc = pc;
                  item.pause_m1 = 0;
                  ops.push_back(item);
                  rw_ops++;
                end
              end
            end
            pc += 1 + header.ext_words;
          end
          OPC_LOOP: begin
            insn_loop_t loop_word = insn_loop_t'(word);
            loop_start[depth] = pc + 1;
            loop_count[depth] = loop_word.count;
            loop_left[depth]  = loop_word.count;
            loop_index[depth] = 0;
            depth++;
            pc++;
          end
          OPC_LOOP_END: begin
            loop_left[depth-1]--;
            if (loop_left[depth-1] > 0) begin
              loop_index[depth-1]++;
              pc = loop_start[depth-1];
            end else begin
              depth--;
              pc++;
            end
          end
          OPC_PAT: begin
            insn_pat_t pat = insn_pat_t'(word);
            int old_vector = vector;
            case (pat.op)
              PAT_SET_INDEX: pattern = pat.index;
              PAT_STEP: pattern = (pattern + 1) & 255;
              PAT_LOAD_ROM: vector = load_entry(pat, pattern, vector);
              PAT_STEP_LOAD: begin
                pattern = (pattern + 1) & 255;
                vector  = load_entry(pat, pattern, vector);
              end
              PAT_SET_CLASS: vector |= 1 << pat.class_idx;
              PAT_CLEAR_CLASS: vector &= ~(1 << pat.class_idx);
              PAT_TOGGLE_CLASS: vector ^= 1 << pat.class_idx;
              default: vector = pat.vector;
            endcase
            if (pat.op != PAT_SET_INDEX && pat.op != PAT_STEP) begin
              inert = (vector == old_vector);
              if (!inert) begin
                int diff = vector ^ old_vector;
                for (int i = 0; i < 16; i++)
                if (diff[i]) begin
                  changed = i;
                  break;
                end
              end
            end
            pc++;
          end
          OPC_BRANCH: begin
            insn_branch_t branch = insn_branch_t'(word);
            bit condition;
            int level = depth - 1 - branch.level;
            case (branch.cond)
              COND_ALWAYS: condition = 1;
              COND_CLASS_EQ: condition = vector[branch.arg[3:0]] == vector[branch.arg[7:4]];
              COND_CLASS_NE: condition = vector[branch.arg[3:0]] != vector[branch.arg[7:4]];
              COND_CHANGED_IS: condition = changed == branch.arg[3:0];
              COND_INERT: condition = inert;
              COND_LOOP_ODD: condition = (level >= 0) ? loop_index[level] % 2 == 1 : 0;
              COND_LOOP_LAST: condition = (level >= 0) ? loop_left[level] == 1 : 0;
              default: condition = (branch.arg[2:0] < 5) ? last_events[branch.arg[2:0]] : 0;
            endcase
            if (condition ^ branch.negate) pc = branch.target;
            else pc++;
          end
          OPC_PAUSE: begin
            insn_pause_t pause = insn_pause_t'(word);
            ref_op_t item = empty_op(OPK_PAUSE);
            item.pc = pc;
            item.pause_m1 = longint'(pause.cycles) - 1;
            ops.push_back(item);
            pc++;
          end
          OPC_END: begin
            ref_op_t item = empty_op(OPK_END);
            item.pc = pc;
            ops.push_back(item);
            return;
          end
          default: begin
            $display("ERROR reference model: opcode %0d at pc %0d", opcode, pc);
            return;
          end
        endcase
      end
    endfunction

    // Loaded vector, a two-group entry toggles one class
    function int load_entry(insn_pat_t pat, int index, int vector);
      int written;
      if (!pat.rom2g) return euler_entry(pat.rom5, index) & 31;
      written = two_group_entry(index, pat.half);
      return (written < 0) ? vector : vector ^ (1 << written);
    endfunction

    // A sweep that selects no word for either conjugate type of the changed class
    function bit sweep_empty(insn_elem_t header);
      int rows = 1 << cfg.row_bits;
      int candidates[$];
      int limits[] = '{header.row_lo, rows / 2, 0, rows - 4};
      foreach (limits[i])
      for (int pr = limits[i]; pr < limits[i] + 20; pr++)
      if (pr >= header.row_lo && pr <= header.row_hi) candidates.push_back(pr);
      for (int changed = 0; changed < 16; changed++)
      foreach (candidates[i])
      for (int pc = header.col_lo; pc <= header.col_hi && pc < header.col_lo + 5; pc++)
      if (selected(
              header.sel,
              header.sel_arg,
              changed,
              cell_class(
                  header.class_fn, candidates[i], pc
              ),
              candidates[i],
              1
          ))
        return 0;
      return 1;
    endfunction

    function bit refresh_ok();
      int longest = (cfg.t_ras > cfg.t_wr) ? cfg.t_ras : cfg.t_wr;
      if (cfg.t_refi == 0) return 1;
      return cfg.t_refi >= longint'(cfg.t_rfc + cfg.t_rp + longest + cfg.t_rcd + 16);
    endfunction

    function bit guard_holds(guard_e guard, ref_tok_t token);
      case (guard)
        GUARD_WL_FIRST: return token.wl_first;
        GUARD_WL_LAST: return token.wl_last;
        GUARD_EDGE: return token.array_edge;
        default: return 1;
      endcase
    endfunction

    // Steps of a full run without re-reads
    function longint steps();
      return instructions + rw_ops;
    endfunction

    function longint column_ops();
      return rw_ops;
    endfunction
  endclass

endpackage
