// Program store and checker bench

module tb_prog_check;
  import aq_pkg::*;

  localparam longint unsigned BOUND_LIMIT = 64'd1 << BOUND_W;
  localparam int unsigned TIMEOUT = 40000;

  typedef struct {
    chk_err_e        err;
    int unsigned     pc;
    longint unsigned bound;
  } result_t;

  typedef struct {
    int unsigned target;
    int          body;
  } pending_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;

  logic reg_req;
  logic reg_write;
  logic [PC_W-1:0] reg_addr;
  logic [INSN_W-1:0] reg_wdata;
  logic reg_gnt;
  logic reg_rvalid;
  logic [INSN_W-1:0] reg_rdata;
  logic chk_req;
  logic [PC_W-1:0] chk_addr;
  logic chk_gnt;
  logic chk_rvalid;
  logic [INSN_W-1:0] chk_rdata;
  logic [CHANNELS-1:0] fetch_req;
  logic [CHANNELS-1:0][PC_W-1:0] fetch_pc;
  logic [CHANNELS-1:0] fetch_gnt;
  logic [CHANNELS-1:0] fetch_valid;
  logic [INSN_W-1:0] fetch_insn;
  logic start;
  logic busy;
  logic done;
  chk_err_e err;
  logic [PC_W-1:0] err_pc;
  logic [BOUND_W-1:0] bound;
  logic mul_start;
  logic [BOUND_W-1:0] mul_init;
  logic [BOUND_W-1:0] mul_a;
  logic [LOOP_CNT_W-1:0] mul_b;
  logic mul_busy;
  logic mul_done;
  logic [BOUND_W-1:0] mul_result;
  logic mul_overflow;

  logic [INSN_W-1:0] prog[$];
  // Direction of the first resistive-open zigzag of a random program, -1 before it
  int random_zigzag_down;
  int load_fill_to;
  logic [INSN_W-1:0] load_filler;
  int codes[32];
  int passed = 0;
  int failed = 0;
  int check_cycles;
  int max_check_cycles = 0;

  always #5 clk = ~clk;

  aq_prog_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .i_cfg(cfg),
      .i_reg_req(reg_req),
      .i_reg_write(reg_write),
      .i_reg_addr(reg_addr),
      .i_reg_wdata(reg_wdata),
      .o_reg_gnt(reg_gnt),
      .o_reg_rvalid(reg_rvalid),
      .o_reg_rdata(reg_rdata),
      .i_chk_req(chk_req),
      .i_chk_addr(chk_addr),
      .o_chk_gnt(chk_gnt),
      .o_chk_rvalid(chk_rvalid),
      .o_chk_rdata(chk_rdata),
      .i_fetch_req(fetch_req),
      .i_fetch_pc(fetch_pc),
      .o_fetch_gnt(fetch_gnt),
      .o_fetch_valid(fetch_valid),
      .o_fetch_insn(fetch_insn)
  );

  aq_prog_check u_check (
      .clk(clk),
      .rst_n(rst_n),
      .i_cfg(cfg),
      .i_start(start),
      .o_chk_req(chk_req),
      .o_chk_addr(chk_addr),
      .i_chk_gnt(chk_gnt),
      .i_chk_rvalid(chk_rvalid),
      .i_chk_rdata(chk_rdata),
      .o_busy(busy),
      .o_done(done),
      .o_err(err),
      .o_err_pc(err_pc),
      .o_bound(bound)
  );

  aq_prog_mul u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .i_start(mul_start),
      .i_init(mul_init),
      .i_a(mul_a),
      .i_b(mul_b),
      .o_busy(mul_busy),
      .o_done(mul_done),
      .o_result(mul_result),
      .o_overflow(mul_overflow)
  );

  // ---------------------------------------------------------------------------
  // Instruction encoding, from the bit positions of the Program format section
  // ---------------------------------------------------------------------------

  class insn;
    static function logic [11:0] op_word(input bit write, input int src, input int target,
                                         input int repeat_m1, input bit link, input int guard);
      logic [11:0] w;
      w[11] = write;
      w[10:9] = 2'(src);
      w[8:7] = 2'(target);
      w[6:3] = 4'(repeat_m1);
      w[2] = link;
      w[1:0] = 2'(guard);
      return w;
    endfunction

    static function logic [11:0] rd(input int src = 0, input int repeat_m1 = 0);
      return op_word(0, src, 0, repeat_m1, 0, 0);
    endfunction

    static function logic [11:0] wr(input int src = 0);
      return op_word(1, src, 0, 0, 0, 0);
    endfunction

    static function logic [INSN_W-1:0] opcode_word(input int opcode);
      logic [INSN_W-1:0] w = '0;
      w[127:124] = 4'(opcode);
      return w;
    endfunction

    static function logic [INSN_W-1:0] elem_word(
        input int ext_words, input int ops_m1, input int bank_lo, input int bank_hi,
        input int row_lo, input int row_hi, input int col_lo, input int col_hi,
        input logic [3:0][11:0] ops, input int order = 0, input int sel = 0, input int class_fn = 0,
        input bit down = 0, input int sel_arg = 0);
      logic [INSN_W-1:0] w = opcode_word(1);
      w[123:122] = 2'(ext_words);
      w[121:118] = 4'(ops_m1);
      w[117:116] = 2'(order);
      w[115] = down;
      w[114:111] = 4'(sel);
      w[110:107] = 4'(sel_arg);
      w[106:103] = 4'(class_fn);
      w[102:99] = 4'(bank_lo);
      w[98:95] = 4'(bank_hi);
      w[94:78] = 17'(row_lo);
      w[77:61] = 17'(row_hi);
      w[60:55] = 6'(col_lo);
      w[54:49] = 6'(col_hi);
      for (int i = 0; i < 4; i++) w[12*i+:12] = ops[i];
      return w;
    endfunction

    static function logic [INSN_W-1:0] ext_word(input logic [3:0][11:0] ops);
      logic [INSN_W-1:0] w = opcode_word(2);
      for (int i = 0; i < 4; i++) w[12*i+:12] = ops[i];
      return w;
    endfunction

    static function logic [INSN_W-1:0] loop_word(input longint unsigned count);
      logic [INSN_W-1:0] w = opcode_word(3);
      w[24:0] = 25'(count);
      return w;
    endfunction

    static function logic [INSN_W-1:0] loop_end_word();
      return opcode_word(4);
    endfunction

    static function logic [INSN_W-1:0] pat_word(input int op, input int index = 0,
                                                input bit rom5 = 0, input int class_idx = 0,
                                                input int vector = 0);
      logic [INSN_W-1:0] w = opcode_word(5);
      w[123:121] = 3'(op);
      w[120] = rom5;
      w[119:116] = 4'(class_idx);
      w[115:108] = 8'(index);
      w[107:92] = 16'(vector);
      return w;
    endfunction

    static function logic [INSN_W-1:0] branch_word(input int target, input int cond = 0,
                                                   input bit negate = 0, input int level = 0,
                                                   input int arg = 0);
      logic [INSN_W-1:0] w = opcode_word(6);
      w[123:120] = 4'(cond);
      w[119] = negate;
      w[118:117] = 2'(level);
      w[116:108] = 9'(target);
      w[107:92] = 16'(arg);
      return w;
    endfunction

    static function logic [INSN_W-1:0] pause_word(input longint unsigned cycles);
      logic [INSN_W-1:0] w = opcode_word(7);
      w[32:0] = 33'(cycles);
      return w;
    endfunction

    static function logic [INSN_W-1:0] end_word();
      return opcode_word(8);
    endfunction

    // Simple one-word element over a small range
    static function logic [INSN_W-1:0] small_elem();
      return elem_word(0, 1, 0, 0, 0, 3, 0, 1, {12'h0, 12'h0, rd(), wr()});
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reference checker, written from the Program format section
  // ---------------------------------------------------------------------------

  class reference;
    static logic [INSN_W-1:0] image[PROG_DEPTH];

    static function bit scramble_ok(input cfg_t c);
      bit [31:0] seen = '0;
      int rows = int'(c.row_bits);
      int cols = int'(c.col_bits);
      for (int i = 0; i < ROW_W; i++) begin
        if (i < rows) begin
          int v = int'(c.scramble.row_perm[i]);
          if (v >= rows || seen[v]) return 0;
          seen[v] = 1;
        end else if (c.scramble.row_xor[i]) begin
          return 0;
        end
      end
      seen = '0;
      for (int i = 0; i < COL_W; i++) begin
        if (i < cols) begin
          int v = int'(c.scramble.col_perm[i]);
          if (v >= cols || seen[v]) return 0;
          seen[v] = 1;
        end else if (c.scramble.col_xor[i]) begin
          return 0;
        end
      end
      return 1;
    endfunction

    // Cell class of a physical position, from the topology section
    static function int class_at(input int fn, input int pr, input int pc, input bit folded);
      int tile[5] = '{3, 1, 0, 2, 4};
      int r0 = pr & 1, r1 = (pr >> 1) & 1, c0 = pc & 1, c1 = (pc >> 1) & 1;
      case (fn)
        1: return tile[(2 * pr + pc) % 5];
        2, 4: return 4 * (r0 ^ c0) + 2 * r0 + (r1 ^ c1);
        3: return 2 * r1 + (c0 ^ (1 - (r1 ^ r0)));
        5: return r0 ^ c0;
        6: return r0;
        7: return c0;
        8: return 2 * r0 + (r0 ^ c0 ^ (folded & r1));
        default: return 0;
      endcase
    endfunction

    // Whether a header asks for a column-order sweep that the address generator leaves open
    static function bit sweep_undefined(input logic [INSN_W-1:0] w);
      int order = int'(w[117:116]), sel = int'(w[114:111]), fn = int'(w[106:103]);
      if (order != 1) return 0;
      if (sel == 8) return 1;
      return fn == 1 && sel >= 4 && sel <= 10;
    endfunction

    // Whether a header is a resistive-open zigzag
    static function bit res_zigzag(input logic [INSN_W-1:0] w);
      return w[117:116] == 2'd2 && w[106:103] == 4'd8;
    endfunction

    // Conjugate row of a physical row, as the address generator forms it
    static function int conjugate_row(input int row, input int rows);
      int conjugate = (row % 2 == 1) ? row + 3 : row - 3;
      if (conjugate < 0 || conjugate >= rows) conjugate = row ^ 1;
      return conjugate;
    endfunction

    // Whether a conjugate row of the rows lies outside them. A row more than 2 rows inside both
    // ends has its conjugate within 3 rows, so only the rows near the ends are tried.
    static function bit conjugate_outside(input cfg_t c, input int row_lo, input int row_hi);
      int rows = 1 << c.row_bits;
      for (int k = 0; k < 6; k++) begin
        int row = (k < 3) ? row_lo + k : row_hi - 5 + k;
        int conjugate = conjugate_row(row, rows);
        if (row >= row_lo && row <= row_hi && (conjugate < row_lo || conjugate > row_hi)) return 1;
      end
      return 0;
    endfunction

    // Whether an element's rows do not suit its targets or its resistive-open zigzag. The
    // direction of the first resistive-open zigzag of the program is 0 or 1, or -1 before it.
    static function bit region_bad(input cfg_t c, input logic [INSN_W-1:0] w, input bit dummy,
                                   input bit conjugate, input bit adjoining, input int zigzag_down);
      int row_lo = int'(w[94:78]), row_hi = int'(w[77:61]);
      if (dummy && (row_lo != 0 || row_hi != (1 << c.row_bits) - 1)) return 1;
      if (adjoining && (row_lo % 2 != 0 || row_hi % 2 != 1)) return 1;
      if (conjugate && conjugate_outside(c, row_lo, row_hi)) return 1;
      if (!res_zigzag(w)) return 0;
      return (row_lo % 2) == (row_hi % 2) || (zigzag_down >= 0 && int'(w[115]) != zigzag_down);
    endfunction

    // Whether a sweep selects no word for every changed class
    static function bit sweep_empty(input cfg_t c, input logic [INSN_W-1:0] w);
      int sel = int'(w[114:111]), arg = int'(w[110:107]), fn = int'(w[106:103]);
      int row_lo = int'(w[94:78]), row_hi = int'(w[77:61]);
      int col_lo = int'(w[60:55]), col_hi = int'(w[54:49]);
      int rows = 1 << c.row_bits;
      int half = rows / 2;
      int row_filter = arg >> 2, cell_filter = arg & 3;
      for (int t = 0; t < 2; t++) begin
        int first_tc = (2 * t) % rows;
        int last_tc = ((t == 1) ? rows - 1 : rows - 3) % rows;
        int low = row_lo, high = row_hi;
        if (last_tc < 0) last_tc += rows;
        if (sel == 6 && low < half) low = half;
        if (sel == 7 && high > half - 1) high = half - 1;
        if (sel == 9 && low < first_tc - 1) low = first_tc - 1;
        if (sel == 10 && low < last_tc - 1) low = last_tc - 1;
        for (int pr = low; pr <= high && pr < low + 40; pr++) begin
          bit tc_row = (((pr >> 1) & 1) == t);
          bit row_ok = 1;
          case (sel)
            4, 5: begin
              row_ok = (tc_row == (sel == 4));
              if (row_filter == 1) row_ok &= (pr % 2 == 0);
              if (row_filter == 2) row_ok &= (pr % 2 == 1);
            end
            6, 7, 8: begin
              if (sel == 6) row_ok = (pr >= half);
              if (sel == 7) row_ok = (pr < half);
              if (row_filter == 1) row_ok &= tc_row;
              if (row_filter == 2) row_ok &= !tc_row;
              if (row_filter == 3) row_ok &= tc_row && (pr % 2 == 1);
            end
            9: row_ok = (pr == first_tc) || (row_filter == 1 && pr == first_tc + 1);
            10: row_ok = (pr == last_tc) || (row_filter == 1 && pr + 1 == last_tc);
            default: ;
          endcase
          if (!row_ok) continue;
          for (int pc = col_lo; pc <= col_hi; pc++) begin
            int cls = class_at(fn, pr, pc, c.folded);
            bit cell_ok;
            case (sel)
              1: cell_ok = (cls == arg);
              3: cell_ok = ((cls >> 2) == (arg & 3));
              0, 2, 11: cell_ok = 1;
              default: cell_ok = (cell_filter == 0 || cell_filter == 3 || ((cls >> 1) & 1) == t);
            endcase
            if (cell_ok) return 0;
          end
        end
      end
      return 1;
    endfunction

    static function result_t check(input cfg_t c);
      result_t r;
      bit [127:0] sum[LOOP_DEPTH+1];
      longint unsigned count[LOOP_DEPTH+1];
      int loop_start[LOOP_DEPTH+1];
      int depth = 0;
      pending_t pending[$];
      int pc = 0;
      int body;
      int zigzag_down = -1;
      r.err = CHK_OK;
      r.pc = 0;
      r.bound = 0;

      if (c.row_bits == 0 || c.row_bits > ROW_W || c.col_bits > COL_W ||
          int'(c.banks_m1) >= BANKS) begin
        r.err = CHK_GEOMETRY;
        return r;
      end
      if (!scramble_ok(c)) begin
        r.err = CHK_SCRAMBLE;
        return r;
      end
      if (c.timing.t_refi != 0 && longint'(c.timing.t_refi) < longint'(c.timing.t_rfc) +
          longint'(c.timing.t_rp) + longint'((c.timing.t_ras > c.timing.t_wr) ? c.timing.t_ras
          : c.timing.t_wr) + longint'(c.timing.t_rcd) + 16) begin
        r.err = CHK_REFRESH;
        return r;
      end

      sum[0] = 0;
      forever begin
        logic [INSN_W-1:0] w = image[pc];
        int opcode = int'(w[127:124]);
        bit land_bad = 0;
        body = (depth == 0) ? -1 : loop_start[depth];
        r.pc = pc;

        // Pending branches landing on an instruction
        for (int i = pending.size() - 1; i >= 0; i--) begin
          if (pending[i].target == pc) begin
            if (pending[i].body != body) land_bad = 1;
            pending.delete(i);
          end
        end
        if (land_bad) begin
          r.err = CHK_BRANCH_TARGET;
          return r;
        end
        if (pc == PROG_DEPTH - 1 && opcode != 8) begin
          r.err = CHK_NO_END;
          return r;
        end

        case (opcode)
          1: begin
            int ext_words = int'(w[123:122]);
            int ops = int'(w[121:118]) + 1;
            int bank_lo = int'(w[102:99]), bank_hi = int'(w[98:95]);
            int row_lo = int'(w[94:78]), row_hi = int'(w[77:61]);
            int col_lo = int'(w[60:55]), col_hi = int'(w[54:49]);
            longint unsigned words;
            longint unsigned steps = 0;
            logic [11:0] prev = '0;
            bit dummy = 0;
            bit conjugate = 0;
            bit adjoining = 0;
            if (!(4 * ext_words < ops && ops <= 4 * (ext_words + 1)) || w[117:116] == 3 ||
                w[114:111] > 11 || w[106:103] > 8) begin
              r.err = CHK_ELEM_FORMAT;
              return r;
            end
            if (sweep_undefined(w)) begin
              r.err = CHK_ELEM_FORMAT;
              return r;
            end
            if (bank_lo > bank_hi || bank_hi > int'(c.banks_m1) || row_lo > row_hi ||
                row_hi >= (1 << c.row_bits) || col_lo > col_hi || col_hi >= (1 << c.col_bits)) begin
              r.err = CHK_ADDR_RANGE;
              return r;
            end
            for (int j = 0; j <= ext_words; j++) begin
              logic [INSN_W-1:0] x = image[pc+j];
              r.pc = pc + j;
              if (j > 0) begin
                land_bad = 0;
                for (int i = pending.size() - 1; i >= 0; i--) begin
                  if (pending[i].target == pc + j) begin
                    land_bad = 1;
                    pending.delete(i);
                  end
                end
                if (land_bad) begin
                  r.err = CHK_BRANCH_TARGET;
                  return r;
                end
                if (pc + j == PROG_DEPTH - 1) begin
                  r.err = CHK_NO_END;
                  return r;
                end
                if (x[127:124] != 4'd2) begin
                  r.err = CHK_ELEM_FORMAT;
                  return r;
                end
              end
              for (int i = 0; i < 4; i++) begin
                int k = 4 * j + i;
                logic [11:0] o = x[12*i+:12];
                if (k < ops) begin
                  bit write = o[11];
                  int src = int'(o[10:9]);
                  int target = int'(o[8:7]);
                  int rep = int'(o[6:3]);
                  bit link = o[2];
                  int guard = int'(o[1:0]);
                  if (src >= 2 && target != 0) begin
                    r.err = CHK_ELEM_FORMAT;
                    return r;
                  end
                  if (link && (k == 0 || prev[2] || rep != 0 || prev[6:3] != 0 ||
                               guard != int'(prev[1:0]) || target != int'(prev[8:7]))) begin
                    r.err = CHK_PAIR_LINK;
                    return r;
                  end
                  if (target == 1) dummy = 1;
                  if (target == 2) conjugate = 1;
                  if (target == 3) adjoining = 1;
                  steps += longint'(rep + 1) * (write ? 1 : 1 + longint'(c.reread));
                end
                prev = o;
              end
            end
            if (region_bad(c, w, dummy, conjugate, adjoining, zigzag_down)) begin
              r.err = CHK_REGION;
              return r;
            end
            if (res_zigzag(w)) zigzag_down = int'(w[115]);
            if (sweep_empty(c, w)) begin
              r.err = CHK_EMPTY_SWEEP;
              return r;
            end
            words = longint'(bank_hi - bank_lo + 1) * longint'(row_hi - row_lo + 1) *
                longint'(col_hi - col_lo + 1);
            sum[depth] += 128'(1) + 128'(words) * 128'(steps);
            if (sum[depth] >= 128'(BOUND_LIMIT)) begin
              r.err = CHK_BOUND_OVERFLOW;
              return r;
            end
            pc += ext_words + 1;
          end
          3: begin
            longint unsigned n = longint'(w[24:0]);
            if (depth == LOOP_DEPTH) begin
              r.err = CHK_LOOP_DEPTH;
              return r;
            end
            if (n == 0 || n > (64'd1 << 24)) begin
              r.err = CHK_COUNT_RANGE;
              return r;
            end
            sum[depth] += 1;
            depth++;
            sum[depth] = 0;
            count[depth] = n;
            loop_start[depth] = pc;
            pc++;
          end
          4: begin
            if (depth == 0) begin
              r.err = CHK_LOOP_UNBALANCED;
              return r;
            end
            foreach (pending[i]) begin
              if (pending[i].body == body) begin
                r.err = CHK_BRANCH_TARGET;
                return r;
              end
            end
            sum[depth-1] += 128'(count[depth]) * (sum[depth] + 1);
            depth--;
            if (sum[depth] >= 128'(BOUND_LIMIT)) begin
              r.err = CHK_BOUND_OVERFLOW;
              return r;
            end
            pc++;
          end
          5: begin
            if (w[123:121] == 0 && w[115:108] >= 161) begin
              r.err = CHK_PATTERN;
              return r;
            end
            sum[depth] += 1;
            pc++;
          end
          6: begin
            int target = int'(w[116:108]);
            if (w[123:120] > 7) begin
              r.err = CHK_ILLEGAL_OPCODE;
              return r;
            end
            if (target <= pc || pending.size() >= 8) begin
              r.err = CHK_BRANCH_TARGET;
              return r;
            end
            pending.push_back('{target: target, body: body});
            sum[depth] += 1;
            pc++;
          end
          7: begin
            longint unsigned n = longint'(w[32:0]);
            if (n == 0 || n > (64'd1 << 32)) begin
              r.err = CHK_COUNT_RANGE;
              return r;
            end
            sum[depth] += 1;
            pc++;
          end
          8: begin
            if (depth != 0) begin
              r.err = CHK_LOOP_UNBALANCED;
              return r;
            end
            if (pending.size() != 0) begin
              r.err = CHK_BRANCH_TARGET;
              return r;
            end
            sum[0] += 1;
            if (sum[0] >= 128'(BOUND_LIMIT)) begin
              r.err = CHK_BOUND_OVERFLOW;
              return r;
            end
            r.pc = 0;
            r.bound = longint'(sum[0]);
            return r;
          end
          default: begin
            r.err = CHK_ILLEGAL_OPCODE;
            return r;
          end
        endcase
      end
    endfunction
  endclass

  typedef struct {
    string    name;
    chk_err_e err;
    int       row_bits;
    int       row_lo;
    int       row_hi;
  } rows_case_t;

  typedef enum {
    CASE_DIRECTED,
    CASE_COMPARE,
    CASE_LEGAL,
    CASE_MUTANT
  } case_kind_e;

  class program_case;
    string name;
    string title;
    case_kind_e kind;
    logic [INSN_W-1:0] words[$];
    int fill_to;
    logic [INSN_W-1:0] filler;
    cfg_t cfg;
    chk_err_e err;
    int pc;
    longint bound;
    int max_cycles;

    function new(input string name, input case_kind_e kind, input logic [INSN_W-1:0] words[$],
                 input int fill_to, input logic [INSN_W-1:0] filler, input cfg_t cfg);
      this.name = name;
      this.title = "";
      this.kind = kind;
      this.words = words;
      this.fill_to = fill_to;
      this.filler = filler;
      this.cfg = cfg;
      this.err = CHK_OK;
      this.pc = 0;
      this.bound = -1;
      this.max_cycles = 0;
    endfunction
  endclass

  program_case cases[$];
  string next_title;

  // Print a group title before the next queued case
  function automatic void group(input string title);
    next_title = title;
  endfunction

  // ---------------------------------------------------------------------------
  // Bench tasks
  // ---------------------------------------------------------------------------

  function automatic cfg_t default_cfg();
    cfg_t c = '0;
    c.row_bits = 5'd10;
    c.col_bits = 3'd4;
    c.banks_m1 = BANK_W'(BANKS - 1);
    for (int i = 0; i < ROW_W; i++) c.scramble.row_perm[i] = ROW_PERM_W'(i);
    for (int i = 0; i < COL_W; i++) c.scramble.col_perm[i] = COL_PERM_W'(i);
    c.reread = 4'd2;
    c.chan_enable = '1;
    return c;
  endfunction

  // Drive at the falling edge, so the rising edge samples settled inputs
  task automatic write_word(input int pc, input logic [INSN_W-1:0] w);
    @(negedge clk);
    reg_req   = 1'b1;
    reg_write = 1'b1;
    reg_addr  = PC_W'(pc);
    reg_wdata = w;
    #1;
    while (!reg_gnt) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    reg_req = 1'b0;
    reg_write = 1'b0;
    reference::image[pc] = w;
  endtask

  // Remember how the rest of the store is filled for the next case
  function automatic void load(input int fill_to = 0, input logic [INSN_W-1:0] filler = '0);
    load_fill_to = fill_to;
    load_filler  = filler;
  endfunction

  task automatic run_check(output result_t r);
    int cycles = 0;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (!done && cycles <= TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    check_cycles = cycles;
    if (cycles > max_check_cycles) max_check_cycles = cycles;
    if (cycles > TIMEOUT) begin
      r.err = chk_err_e'(5'h1F);
      r.pc = 0;
      r.bound = 0;
    end else begin
      r.err = err;
      r.pc = int'(err_pc);
      r.bound = longint'(bound);
    end
  endtask

  function automatic void report(input string name, input bit ok, input string detail);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %s", name, detail);
    end
  endfunction

  // Queue one program with a hand-written expectation
  function automatic void expect_result(input string name, input chk_err_e exp_err,
                                        input int exp_pc, input longint exp_bound = -1);
    program_case entry = new(name, CASE_DIRECTED, prog, load_fill_to, load_filler, cfg);
    entry.err = exp_err;
    entry.pc = exp_pc;
    entry.bound = exp_bound;
    entry.title = next_title;
    next_title = "";
    cases.push_back(entry);
    load_fill_to = 0;
  endfunction

  // Queue one program over an empty rest of store
  function automatic void expect_program(input string name, input chk_err_e exp_err,
                                         input int exp_pc, input logic [INSN_W-1:0] words[$],
                                         input longint exp_bound = -1);
    prog = words;
    load();
    expect_result(name, exp_err, exp_pc, exp_bound);
  endfunction

  // Queue a program of one element and OPC_END
  function automatic void expect_element(input string name, input chk_err_e exp_err,
                                         input logic [INSN_W-1:0] element);
    expect_program(name, exp_err, 0, {element, insn::end_word()});
  endfunction

  // Queue one two-operation element per table row, on an array of the row's height
  function automatic void expect_rows(input rows_case_t table_rows[], input logic [3:0][11:0] ops);
    foreach (table_rows[i]) begin
      cfg.row_bits = 5'(table_rows[i].row_bits);
      expect_element(table_rows[i].name, table_rows[i].err, insn::elem_word(
                     0, 1, 0, 0, table_rows[i].row_lo, table_rows[i].row_hi, 0, 15, ops));
    end
  endfunction

  // Queue one program to be compared with the reference only
  function automatic void compare_with_reference(input string name,
                                                 input case_kind_e kind = CASE_COMPARE);
    program_case entry = new(name, kind, prog, load_fill_to, load_filler, cfg);
    cases.push_back(entry);
    load_fill_to = 0;
  endfunction

  // Load and check every queued program
  task automatic run_cases();
    result_t got;
    result_t model;
    int random_done = 0;
    foreach (cases[n]) begin
      program_case entry = cases[n];
      if (entry.kind == CASE_DIRECTED && entry.title != "") $display("%s", entry.title);
      cfg = entry.cfg;
      for (int i = 0; i < entry.words.size(); i++) write_word(i, entry.words[i]);
      for (int i = entry.words.size(); i < entry.fill_to; i++) write_word(i, entry.filler);
      model = reference::check(cfg);
      run_check(got);

      if (entry.kind == CASE_DIRECTED) begin
        report({entry.name, " (reference)"},
               model.err == entry.err && model.pc == entry.pc &&
               (entry.bound < 0 || model.bound == longint'(entry.bound)),
               $sformatf(
               "reference gives %s pc %0d bound %0d, expected %s pc %0d",
               model.err.name(),
               model.pc,
               model.bound,
               entry.err.name(),
               entry.pc
               ));
        report(entry.name,
               got.err == entry.err && got.pc == entry.pc &&
               (entry.err != CHK_OK || got.bound == model.bound) &&
               (entry.bound < 0 || got.bound == longint'(entry.bound)),
               $sformatf(
               "design gives %s pc %0d bound %0d, expected %s pc %0d bound %0d",
               got.err.name(),
               got.pc,
               got.bound,
               entry.err.name(),
               entry.pc,
               model.bound
               ));
        $display("  %-44s %-20s pc %3d  bound %0d  (%0d cycles)", entry.name, got.err.name(),
                 got.pc, got.bound, check_cycles);
      end else begin
        if (entry.kind == CASE_LEGAL) begin
          report({entry.name, " is legal"}, model.err == CHK_OK || model.err == CHK_BOUND_OVERFLOW,
                 $sformatf("reference rejects it with %s at pc %0d", model.err.name(), model.pc));
        end
        if (entry.kind == CASE_MUTANT) codes[model.err]++;
        report(entry.name, got.err == model.err && got.pc == model.pc && got.bound == model.bound,
               $sformatf(
               "design gives %s pc %0d bound %0d, reference %s pc %0d bound %0d",
               got.err.name(),
               got.pc,
               got.bound,
               model.err.name(),
               model.pc,
               model.bound
               ));
        if (got.err != model.err && (model.err == CHK_EMPTY_SWEEP || got.err == CHK_EMPTY_SWEEP)) begin
          logic [INSN_W-1:0] w;
          for (int at = (got.pc < model.pc) ? got.pc : model.pc; at >= 0; at--) begin
            w = reference::image[at];
            if (w[127:124] == 4'd1) break;
          end
          $display("  element: sel %0d arg %0d fn %0d rows %0d-%0d cols %0d-%0d, row_bits %0d",
                   w[114:111], w[110:107], w[106:103], w[94:78], w[77:61], w[60:55], w[54:49],
                   entry.cfg.row_bits);
        end
        if (entry.max_cycles > 0) begin
          report({entry.name, " check time"}, check_cycles <= entry.max_cycles, $sformatf(
                 "%0d cycles, limit %0d", check_cycles, entry.max_cycles));
          $display("  %-44s %0d cycles, limit %0d", entry.name, check_cycles, entry.max_cycles);
        end
        if (entry.kind != CASE_COMPARE) begin
          random_done++;
          if (random_done % 100 == 0) begin
            $display("  %0d random programs checked, %0d passed, %0d failed so far", random_done,
                     passed, failed);
          end
        end
      end
    end
    cases = {};
  endtask

  // ---------------------------------------------------------------------------
  // Directed programs
  // ---------------------------------------------------------------------------

  function automatic void error_codes();
    logic [3:0][11:0] ops;
    logic [3:0][11:0] dummy;
    logic [3:0][11:0] adjoining;
    logic [INSN_W-1:0] up;
    logic [INSN_W-1:0] down;
    group("Error codes");

    // Erased store
    cfg  = default_cfg();
    prog = {};
    load(PROG_DEPTH, '0);
    expect_result("erased word", CHK_ILLEGAL_OPCODE, 0);

    expect_program("extension word outside an element", CHK_ILLEGAL_OPCODE, 2, {
                   insn::pat_word(1), insn::pat_word(1), insn::ext_word('0), insn::end_word()});

    expect_program("opcode 12", CHK_ILLEGAL_OPCODE, 1, {
                   insn::pat_word(1), {4'd12, 124'd0}, insn::end_word()});

    expect_program("branch condition 9", CHK_ILLEGAL_OPCODE, 0, {
                   insn::branch_word(2, 9), insn::pat_word(1), insn::end_word()});

    expect_program("loop open at end", CHK_LOOP_UNBALANCED, 2, {
                   insn::loop_word(2), insn::small_elem(), insn::end_word()});

    expect_program("loop end without loop", CHK_LOOP_UNBALANCED, 1, {
                   insn::small_elem(), insn::loop_end_word(), insn::end_word()});

    prog = {
      insn::loop_word(2),
      insn::loop_word(2),
      insn::loop_word(2),
      insn::loop_word(2),
      insn::loop_word(2),
      insn::small_elem()
    };
    for (int i = 0; i < 5; i++) prog.push_back(insn::loop_end_word());
    prog.push_back(insn::end_word());
    load();
    expect_result("fifth loop level", CHK_LOOP_DEPTH, 4);

    expect_program("loop count 0", CHK_COUNT_RANGE, 0, {
                   insn::loop_word(0), insn::small_elem(), insn::loop_end_word(), insn::end_word()
                   });

    expect_program("loop count 2^24 + 1", CHK_COUNT_RANGE, 0, {
                   insn::loop_word((64'd1 << 24) + 1),
                   insn::small_elem(),
                   insn::loop_end_word(),
                   insn::end_word()
                   });

    expect_program("pause of 0 cycles", CHK_COUNT_RANGE, 1, {
                   insn::pat_word(1), insn::pause_word(0), insn::end_word()});

    expect_program("pause of 2^32 + 1 cycles", CHK_COUNT_RANGE, 1, {
                   insn::pat_word(1), insn::pause_word((64'd1 << 32) + 1), insn::end_word()});

    expect_program("pause 2^32 and loop 2^24 accepted", CHK_OK, 0, {
                   insn::pause_word(64'd1 << 32),
                   insn::loop_word(64'd1 << 24),
                   insn::small_elem(),
                   insn::loop_end_word(),
                   insn::end_word()
                   });

    expect_program("row past row_bits", CHK_ADDR_RANGE, 1, {
                   insn::small_elem(),
                   insn::elem_word(0, 0, 0, 0, 0, 1 << 10, 0, 0, {36'd0, insn::wr()}),
                   insn::end_word()
                   });

    expect_element("row_lo above row_hi", CHK_ADDR_RANGE, insn::elem_word(
                   0, 0, 0, 0, 5, 4, 0, 0, {36'd0, insn::wr()}));

    expect_element("column past col_bits", CHK_ADDR_RANGE, insn::elem_word(
                   0, 0, 0, 0, 0, 0, 0, 16, {36'd0, insn::wr()}));

    cfg.banks_m1 = BANK_W'(1);
    expect_element("bank past banks_m1", CHK_ADDR_RANGE, insn::elem_word(
                   0, 0, 1, 2, 0, 0, 0, 0, {36'd0, insn::wr()}));
    expect_element("bank_lo above bank_hi", CHK_ADDR_RANGE, insn::elem_word(
                   0, 0, 1, 0, 0, 0, 0, 0, {36'd0, insn::wr()}));
    cfg  = default_cfg();

    // Configuration cases run on a legal program
    prog = {insn::small_elem(), insn::end_word()};
    load();
    cfg.row_bits = 5'd0;
    expect_result("row_bits 0", CHK_GEOMETRY, 0);
    cfg.row_bits = 5'd18;
    expect_result("row_bits 18", CHK_GEOMETRY, 0);
    cfg = default_cfg();
    cfg.col_bits = 3'd7;
    expect_result("col_bits 7", CHK_GEOMETRY, 0);
    cfg = default_cfg();

    cfg.scramble.row_perm[3] = 5'd2;
    expect_result("row permutation not a bijection", CHK_SCRAMBLE, 0);
    cfg = default_cfg();
    cfg.scramble.row_perm[2] = 5'd12;
    cfg.scramble.row_perm[12] = 5'd2;
    expect_result("row bit mapped out of range", CHK_SCRAMBLE, 0);
    cfg = default_cfg();
    cfg.scramble.col_xor[5] = 1'b1;
    expect_result("column XOR bit out of range", CHK_SCRAMBLE, 0);
    cfg = default_cfg();
    cfg.scramble.col_perm[0] = 3'd3;
    cfg.scramble.col_perm[3] = 3'd0;
    cfg.scramble.row_xor[9] = 1'b1;
    cfg.scramble.row_perm[15] = 5'd1;
    expect_result("swapped column bits accepted", CHK_OK, 0);
    cfg = default_cfg();
    cfg.row_bits = 5'd3;
    cfg.scramble.row_xor[3] = 1'b1;
    expect_result("row XOR bit at row_bits", CHK_SCRAMBLE, 0);
    cfg  = default_cfg();

    expect_program("pattern index 161", CHK_PATTERN, 1, {
                   insn::pat_word(0, 160), insn::pat_word(0, 161), insn::end_word()});

    expect_program("index ignored for PAT_STEP_LOAD", CHK_OK, 0, {
                   insn::pat_word(3, 200), insn::end_word()});

    // Empty sweeps (rows 0 to 1023, 16 columns in the default geometry)
    ops  = {12'h0, 12'h0, 12'h0, insn::rd()};
    expect_program("class 5 of the Delta-type function", CHK_EMPTY_SWEEP, 1, {
                   insn::pat_word(1),
                   insn::elem_word(0, 0, 0, 0, 0, 7, 0, 3, ops, 0, 1, 3, 0, 5),
                   insn::end_word()
                   });
    expect_element("class 3 of the Delta-type function", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 7, 0, 3, ops, 0, 1, 3, 0, 3));
    expect_element("upper half over the lower rows", CHK_EMPTY_SWEEP, insn::elem_word(
                   0, 0, 0, 0, 0, 511, 0, 15, ops, 0, 6));
    expect_element("upper half reaching row M / 2", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 512, 0, 15, ops, 0, 6));
    expect_element("last T-C word line of one type only", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 1022, 1023, 0, 15, ops, 0, 10));
    expect_element("last T-C word line outside the rows", CHK_EMPTY_SWEEP, insn::elem_word(
                   0, 0, 0, 0, 1016, 1019, 0, 15, ops, 0, 10));
    expect_element("group B over one group A word", CHK_EMPTY_SWEEP, insn::elem_word(
                   0, 0, 0, 0, 4, 4, 0, 0, ops, 0, 3, 4, 0, 1));
    expect_element("changed bases accepted", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 4, 4, 1, 1, ops, 0, 11, 2));
    expect_element("selection 12", CHK_ELEM_FORMAT, insn::elem_word(
                   0, 0, 0, 0, 0, 0, 0, 0, ops, 0, 12));
    expect_program("empty sweep reported at the extension word", CHK_EMPTY_SWEEP, 1, {
                   insn::elem_word(1, 4, 0, 0, 0, 7, 0, 3, ops, 0, 1, 3, 0, 9),
                   insn::ext_word(ops),
                   insn::end_word()
                   });
    expect_element("T cells of a tiled class, one column, rows 0 to 7", CHK_EMPTY_SWEEP,
                   insn::elem_word(0, 0, 0, 0, 0, 7, 0, 0, ops, 0, 4, 1, 0, 5));
    expect_element("T cells of a tiled class, one column, rows 0 to 8", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 8, 0, 0, ops, 0, 4, 1, 0, 5));
    expect_element("C cells of a tiled class, column 4, rows 0 to 10", CHK_EMPTY_SWEEP,
                   insn::elem_word(0, 0, 0, 0, 0, 10, 4, 4, ops, 0, 5, 1, 0, 10));
    expect_element("C cells of a tiled class, column 4, rows 0 to 11", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 11, 4, 4, ops, 0, 5, 1, 0, 10));
    expect_element("T cells of a tiled class in four columns", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 7, 0, 3, ops, 0, 5, 1, 0, 13));
    expect_element("T cells of a tiled class in five columns", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 7, 0, 4, ops, 0, 5, 1, 0, 13));
    expect_element("C cells on T-C rows of a stripe", CHK_EMPTY_SWEEP, insn::elem_word(
                   0, 0, 0, 0, 2, 3, 0, 4, ops, 0, 4, 6, 0, 2));
    prog = {insn::elem_word(0, 0, 0, 0, 2, 2, 0, 0, ops, 0, 1, 8, 0, 1), insn::end_word()};
    load();
    cfg.folded = 1'b1;
    expect_result("resistive-open class 1 at (2, 0), folded", CHK_OK, 0);
    cfg.folded = 1'b0;
    expect_result("resistive-open class 1 at (2, 0), open", CHK_EMPTY_SWEEP, 0);
    cfg = default_cfg();

    // Region shapes of the algorithms
    dummy = {12'h0, 12'h0, insn::rd(), insn::op_word(0, 0, 1, 0, 0, 1)};
    expect_element("dummy reads over every row", CHK_OK, insn::elem_word(
                   0, 1, 0, 0, 0, 1023, 0, 15, dummy, 0, 7));
    expect_element("dummy reads from row 1", CHK_REGION, insn::elem_word(
                   0, 1, 0, 0, 1, 1023, 0, 15, dummy, 0, 7));
    expect_element("dummy reads up to row M - 2", CHK_REGION, insn::elem_word(
                   0, 1, 0, 0, 0, 1022, 0, 15, dummy, 0, 7));
    expect_element("dummy reads over the lower half only", CHK_REGION, insn::elem_word(
                   0, 1, 0, 0, 0, 511, 0, 15, dummy, 0, 7));
    expect_program("dummy read in an extension word", CHK_REGION, 1, {
                   insn::elem_word(1, 4, 0, 0, 0, 1022, 0, 15, ops, 0, 7),
                   insn::ext_word({12'h0, 12'h0, 12'h0, insn::op_word(0, 1, 1, 0, 0, 0)}),
                   insn::end_word()
                   });
    expect_program("dummy entry past the last operation", CHK_OK, 0, {
                   insn::elem_word(1, 4, 0, 0, 0, 1022, 0, 15, ops, 0, 7),
                   insn::ext_word({12'h0, 12'h0, insn::op_word(0, 1, 1, 0, 0, 0), insn::rd()}),
                   insn::end_word()
                   });
    expect_element("resistive-open zigzag over rows 0 to 7", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 7, 0, 15, ops, 2, 0, 8));
    expect_element("resistive-open zigzag down over rows 2 to 5", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 2, 5, 0, 15, ops, 2, 0, 8, 1));
    expect_element("resistive-open zigzag over rows 1 to 4", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 1, 4, 0, 15, ops, 2, 0, 8));
    expect_element("resistive-open zigzag over rows 0 to 6", CHK_REGION, insn::elem_word(
                   0, 0, 0, 0, 0, 6, 0, 15, ops, 2, 0, 8));
    expect_element("resistive-open zigzag over rows 1 to 7", CHK_REGION, insn::elem_word(
                   0, 0, 0, 0, 1, 7, 0, 15, ops, 2, 0, 8));
    expect_element("resistive-open zigzag over one row", CHK_REGION, insn::elem_word(
                   0, 0, 0, 0, 5, 5, 0, 15, ops, 2, 0, 8));
    expect_element("resistive-open class in row order over rows 0 to 6", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 6, 0, 15, ops, 0, 0, 8));
    expect_element("checkerboard zigzag over rows 0 to 6", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 6, 0, 15, ops, 2, 0, 5));
    expect_element("cut zigzag pair before an empty sweep", CHK_REGION, insn::elem_word(
                   0, 0, 0, 0, 5, 5, 0, 15, ops, 2, 1, 8, 0, 7));

    // Adjoining targets over whole and cut word-line pairs
    adjoining = {12'h0, 12'h0, insn::op_word(0, 1, 3, 0, 0, 0), insn::wr()};
    expect_element("adjoining reads over rows 0 to 7", CHK_OK, insn::elem_word(
                   0, 1, 0, 0, 0, 7, 0, 15, adjoining, 0, 4, 3, 0, 5));
    expect_element("adjoining reads over rows 2 to M - 1", CHK_OK, insn::elem_word(
                   0, 1, 0, 0, 2, 1023, 0, 15, adjoining));
    expect_element("adjoining reads from row 1", CHK_REGION, insn::elem_word(
                   0, 1, 0, 0, 1, 7, 0, 15, adjoining));
    expect_element("adjoining reads up to row 6", CHK_REGION, insn::elem_word(
                   0, 1, 0, 0, 0, 6, 0, 15, adjoining));
    expect_element("adjoining reads up to row M - 2", CHK_REGION, insn::elem_word(
                   0, 1, 0, 0, 0, 1022, 0, 15, adjoining, 0, 4, 3, 0, 5));
    expect_element("adjoining reads over one row", CHK_REGION, insn::elem_word(
                   0, 1, 0, 0, 5, 5, 0, 15, adjoining));
    expect_element("adjoining write over rows 1 to 4", CHK_REGION, insn::elem_word(
                   0, 0, 0, 0, 1, 4, 0, 15, {36'd0, insn::op_word(1, 0, 3, 0, 0, 0)}));
    expect_element("conjugate reads over rows 1 to M - 2", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 1, 1022, 0, 15, {36'd0, insn::op_word(0, 0, 2, 0, 0, 0)}));
    expect_program("adjoining read in an extension word", CHK_REGION, 1, {
                   insn::elem_word(1, 4, 0, 0, 1, 8, 0, 15, ops, 0, 7),
                   insn::ext_word({12'h0, 12'h0, 12'h0, insn::op_word(0, 0, 3, 0, 0, 0)}),
                   insn::end_word()
                   });
    expect_program("adjoining entry past the last operation", CHK_OK, 0, {
                   insn::elem_word(1, 4, 0, 0, 1, 8, 0, 15, ops, 0, 7),
                   insn::ext_word({12'h0, 12'h0, insn::op_word(0, 0, 3, 0, 0, 0), insn::rd()}),
                   insn::end_word()
                   });
    expect_element("dummy and adjoining reads up to row M - 2", CHK_REGION, insn::elem_word(
                   0,
                   1,
                   0,
                   0,
                   0,
                   1022,
                   0,
                   15,
                   {
                     12'h0, 12'h0, insn::op_word(0, 0, 3, 0, 0, 0), insn::op_word(0, 0, 1, 0, 0, 0)
                   }
                   ));

    // Directions of the resistive-open zigzags of one program
    up = insn::elem_word(0, 0, 0, 0, 0, 7, 0, 15, ops, 2, 0, 8);
    down = insn::elem_word(0, 0, 0, 0, 0, 7, 0, 15, ops, 2, 0, 8, 1);
    expect_program("resistive-open zigzags all up", CHK_OK, 0, {up, up, up, insn::end_word()});
    expect_program("zigzags all down after a check of zigzags up", CHK_OK, 0, {
                   down, down, insn::end_word()});
    expect_program("resistive-open zigzag down after up", CHK_REGION, 1, {up, down, insn::end_word()
                   });
    expect_program("resistive-open zigzag up after down", CHK_REGION, 1, {down, up, insn::end_word()
                   });
    expect_program("other elements down between zigzags up", CHK_OK, 0, {
                   insn::elem_word(0, 0, 0, 0, 0, 7, 0, 15, ops, 0, 0, 8, 1),
                   up,
                   insn::elem_word(0, 0, 0, 0, 0, 7, 0, 15, ops, 2, 0, 5, 1),
                   insn::elem_word(0, 0, 0, 0, 0, 7, 0, 15, ops, 2, 0, 8, 0, 0),
                   insn::end_word()
                   });
    expect_program("zigzag down on another region after two up", CHK_REGION, 3, {
                   up,
                   insn::elem_word(0, 0, 0, 0, 2, 5, 4, 9, ops, 2, 0, 8),
                   insn::pat_word(1),
                   down,
                   insn::end_word()
                   });
    expect_program("zigzag down skipped by a branch in a loop", CHK_REGION, 4, {
                   up,
                   insn::loop_word(3),
                   up,
                   insn::branch_word(5),
                   down,
                   insn::loop_end_word(),
                   insn::end_word()
                   });
    expect_program("zigzag down after the end", CHK_OK, 0, {
                   up, insn::end_word(), down, insn::end_word()});
    expect_program("zigzag down with an extension word after up", CHK_REGION, 2, {
                   up,
                   insn::elem_word(1, 4, 0, 0, 0, 7, 0, 15, ops, 2, 0, 8, 1),
                   insn::ext_word({12'h0, 12'h0, 12'h0, insn::rd()}),
                   insn::end_word()
                   });
    expect_program(
        "turned zigzag before an empty sweep", CHK_REGION, 1, {
        up, insn::elem_word(0, 0, 0, 0, 4, 5, 0, 15, ops, 2, 1, 8, 1, 7), insn::end_word()});
    expect_element("two-group class over 4 rows and 4 columns", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 3, 0, 3, ops, 0, 2, 2));
    expect_element("two-group class over 5 rows and 3 columns", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 1, 5, 3, 5, ops, 0, 2, 2));
    expect_element("two-group bases over one word", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 7, 7, 9, 9, ops, 0, 11, 2));

    // Refresh interval against tRFC 8, tRP 2, tRAS 4, tWR 2, tRCD 2: 32 is the least
    prog = {insn::small_elem(), insn::end_word()};
    load();
    cfg = default_cfg();
    cfg.timing.t_rfc = 10'd8;
    cfg.timing.t_rp = 6'd2;
    cfg.timing.t_ras = 6'd4;
    cfg.timing.t_wr = 6'd2;
    cfg.timing.t_rcd = 6'd2;
    cfg.timing.t_refi = 32'd31;
    expect_result("refresh interval one below the least", CHK_REFRESH, 0);
    cfg.timing.t_refi = 32'd32;
    expect_result("refresh interval at the least", CHK_OK, 0);
    cfg.timing.t_refi = 32'd0;
    expect_result("refresh off", CHK_OK, 0);
    cfg.timing.t_wr = 6'd63;
    cfg.timing.t_refi = 32'd90;
    expect_result("write recovery above tRAS", CHK_REFRESH, 0);
    cfg.timing.t_refi = 32'd91;
    expect_result("write recovery above tRAS, at the least", CHK_OK, 0);
    cfg.timing.t_rfc = 10'd1023;
    cfg.timing.t_refi = 32'h8000_0000;
    expect_result("long interval", CHK_OK, 0);
    cfg.timing.t_refi = 32'd1;
    cfg.scramble.row_xor[12] = 1'b1;
    expect_result("scramble error comes before refresh", CHK_SCRAMBLE, 0);
    cfg = default_cfg();

    // Pair links
    ops = {12'h0, 12'h0, insn::op_word(1, 0, 0, 0, 1, 0), 12'h0};
    ops[0] = insn::op_word(0, 0, 0, 0, 1, 0);
    expect_element("link on operation 0", CHK_PAIR_LINK, insn::elem_word(0, 1, 0, 0, 0, 0, 0, 0, ops
                   ));

    ops  = {12'h0, insn::op_word(1, 0, 0, 0, 1, 0), insn::op_word(1, 1, 0, 0, 1, 0), insn::rd()};
    expect_element("chain of three", CHK_PAIR_LINK, insn::elem_word(0, 2, 0, 0, 0, 0, 0, 0, ops));

    ops  = {12'h0, 12'h0, insn::op_word(1, 0, 0, 0, 1, 0), insn::rd(0, 1)};
    expect_element("link after a repeated read", CHK_PAIR_LINK, insn::elem_word(
                   0, 1, 0, 0, 0, 0, 0, 0, ops));

    ops  = {12'h0, 12'h0, insn::op_word(1, 0, 0, 0, 1, 1), insn::rd()};
    expect_element("link with another guard", CHK_PAIR_LINK, insn::elem_word(
                   0, 1, 0, 0, 0, 0, 0, 0, ops));

    ops  = {12'h0, 12'h0, insn::op_word(1, 0, 2, 0, 1, 0), insn::rd()};
    expect_program("link to another row of the bank", CHK_PAIR_LINK, 1, {
                   insn::pat_word(1), insn::elem_word(0, 1, 0, 0, 0, 0, 0, 0, ops), insn::end_word()
                   });

    ops  = {12'h0, 12'h0, insn::op_word(1, 0, 2, 0, 1, 0), insn::op_word(0, 1, 2, 0, 0, 0)};
    expect_element("pair on the conjugate row accepted", CHK_OK, insn::elem_word(
                   0, 1, 0, 0, 0, 1023, 0, 0, ops));

    // Link across an extension word, then one with repeats
    expect_program("link across an extension word", CHK_OK, 0, {
                   insn::elem_word(
                       1, 4, 0, 0, 0, 0, 0, 0, {insn::rd(), insn::wr(), insn::rd(), insn::wr()}
                   ),
                   insn::ext_word({36'd0, insn::op_word(1, 0, 0, 0, 1, 0)}),
                   insn::end_word()
                   });
    prog[1] = insn::ext_word({36'd0, insn::op_word(1, 0, 0, 1, 1, 0)});
    load();
    expect_result("repeated write in a pair", CHK_PAIR_LINK, 1);

    // Element format
    expect_program("four operations with one extension", CHK_ELEM_FORMAT, 0, {
                   insn::elem_word(
                       1, 3, 0, 0, 0, 0, 0, 0, {insn::rd(), insn::wr(), insn::rd(), insn::wr()}
                   ),
                   insn::ext_word('0),
                   insn::end_word()
                   });
    expect_element("five operations without extension", CHK_ELEM_FORMAT, insn::elem_word(
                   0, 4, 0, 0, 0, 0, 0, 0, {insn::rd(), insn::wr(), insn::rd(), insn::wr()}));
    expect_program("extension word missing", CHK_ELEM_FORMAT, 1, {
                   insn::elem_word(
                       1, 5, 0, 0, 0, 0, 0, 0, {insn::rd(), insn::wr(), insn::rd(), insn::wr()}
                   ),
                   insn::pat_word(1),
                   insn::end_word()
                   });
    expect_element("order 3", CHK_ELEM_FORMAT, insn::elem_word(
                   0, 0, 0, 0, 0, 0, 0, 0, {36'd0, insn::wr()}, 3));
    expect_element("sel 13", CHK_ELEM_FORMAT, insn::elem_word(
                   0, 0, 0, 0, 0, 0, 0, 0, {36'd0, insn::wr()}, 0, 13));
    expect_element("class_fn 9", CHK_ELEM_FORMAT, insn::elem_word(
                   0, 0, 0, 0, 0, 0, 0, 0, {36'd0, insn::wr()}, 0, 0, 9));

    // Column-order sweeps that the address generator leaves open
    ops = {36'd0, insn::wr()};
    expect_program(
        "column order with one word per row", CHK_ELEM_FORMAT, 1, {
        insn::pat_word(1), insn::elem_word(0, 0, 0, 0, 0, 1023, 0, 15, ops, 1, 8), insn::end_word()
        });
    expect_element("column order down with one word per row", CHK_ELEM_FORMAT, insn::elem_word(
                   0, 0, 0, 0, 0, 1023, 0, 15, ops, 1, 8, 3, 1, 12));
    expect_element("column order, tiled class, T-C word lines", CHK_ELEM_FORMAT, insn::elem_word(
                   0, 0, 0, 0, 0, 1023, 0, 15, ops, 1, 4, 1));
    expect_element("column order, tiled class, last T-C line", CHK_ELEM_FORMAT, insn::elem_word(
                   0, 0, 0, 0, 0, 1023, 0, 15, ops, 1, 10, 1));
    expect_element("column order, tiled class, upper half", CHK_ELEM_FORMAT, insn::elem_word(
                   0, 0, 0, 0, 0, 1023, 0, 15, ops, 1, 6, 1));
    expect_element("undefined sweep before addresses", CHK_ELEM_FORMAT, insn::elem_word(
                   0, 0, 0, 0, 0, 5000, 0, 15, ops, 1, 8));
    expect_element("column order, tiled class, one class", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 1023, 0, 15, ops, 1, 1, 1, 0, 2));
    expect_element("column order, tiled class, changed bases", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 1023, 0, 15, ops, 1, 11, 1));
    expect_element("column order, Delta class, T-C word lines", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 1023, 0, 15, ops, 1, 4, 3, 0, 5));
    expect_element("column order, first T-C word line", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 1023, 0, 15, ops, 1, 9, 0));
    expect_element("row order, tiled class, one word per row", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 1023, 0, 15, ops, 0, 8, 1));
    expect_element("zigzag down with one word per row", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 1023, 0, 15, ops, 2, 8, 0, 1, 4));
    expect_element("zigzag, tiled class, non-T-C word lines", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 1023, 0, 15, ops, 2, 5, 1, 0, 6));
    expect_element("class source on the dummy row", CHK_ELEM_FORMAT, insn::elem_word(
                   0, 0, 0, 0, 0, 0, 0, 0, {36'd0, insn::op_word(1, 2, 1, 0, 0, 0)}));
    expect_element("header format before addresses", CHK_ELEM_FORMAT, insn::elem_word(
                   0, 0, 0, 0, 0, 5000, 0, 0, {36'd0, insn::wr()}, 0, 0, 9));
    expect_element("addresses before operations", CHK_ADDR_RANGE, insn::elem_word(
                   0, 0, 0, 0, 0, 5000, 0, 0, {36'd0, insn::op_word(1, 2, 1, 0, 0, 0)}));
    expect_element("unused operation entries ignored", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 0, 0, 0, 0, {insn::op_word(1, 2, 1, 0, 0, 0), 24'd0, insn::wr()}));

    // Missing end
    prog = {};
    load(PROG_DEPTH, insn::pat_word(1));
    expect_result("no OPC_END", CHK_NO_END, PROG_DEPTH - 1);
    prog = {};
    for (int i = 0; i < PROG_DEPTH - 1; i++) prog.push_back(insn::pat_word(1));
    prog.push_back(insn::end_word());
    load();
    expect_result("OPC_END at pc 511", CHK_OK, 0, PROG_DEPTH);
    prog = {};
    for (int i = 0; i < PROG_DEPTH - 2; i++) prog.push_back(insn::pat_word(1));
    prog.push_back(insn::elem_word(
                   1, 4, 0, 0, 0, 0, 0, 0, {insn::rd(), insn::wr(), insn::rd(), insn::wr()}));
    prog.push_back(insn::end_word());
    load();
    expect_result("extension slot at pc 511", CHK_NO_END, PROG_DEPTH - 1);
  endfunction

  function automatic void conjugate_rows();
    logic [11:0] read;
    logic [11:0] write;
    logic [3:0][11:0] ops;
    group("Conjugate targets");

    // Regions of 64 rows
    read = insn::op_word(0, 0, 2, 0, 0, 0);
    write = insn::op_word(1, 1, 2, 0, 0, 0);
    ops = {12'h0, 12'h0, read, insn::wr()};
    cfg = default_cfg();
    expect_rows(
        '{
            '{"conjugate reads over rows 0 to M - 1", CHK_OK, 6, 0, 63},
            '{"conjugate reads over rows 1 to M - 2", CHK_OK, 6, 1, 62},
            '{"conjugate reads over rows 0 to M - 2", CHK_OK, 6, 0, 62},
            '{"conjugate reads over rows 1 to M - 1", CHK_OK, 6, 1, 63},
            '{"conjugate reads over rows 2 to M - 1", CHK_REGION, 6, 2, 63},
            '{"conjugate reads over rows 0 to M - 3", CHK_REGION, 6, 0, 61},
            '{"conjugate reads over rows 6 and 7", CHK_REGION, 6, 6, 7},
            '{"conjugate reads over rows 2 to M - 3", CHK_REGION, 6, 2, 61}
        },
        ops);

    // Either operation alone
    expect_element("conjugate read alone from row 2", CHK_REGION, insn::elem_word(
                   0, 0, 0, 0, 2, 63, 0, 15, {36'd0, read}));
    expect_element("conjugate write alone up to row M - 3", CHK_REGION, insn::elem_word(
                   0, 0, 0, 0, 0, 61, 0, 15, {36'd0, write}));
    expect_element("conjugate write alone over rows 1 to M - 2", CHK_OK, insn::elem_word(
                   0, 0, 0, 0, 1, 62, 0, 15, {36'd0, write}));

    // Extension words and entries past the last operation
    expect_program("conjugate write in an extension word", CHK_REGION, 1, {
                   insn::elem_word(
                       1, 4, 0, 0, 0, 61, 0, 15, {insn::rd(), insn::wr(), insn::rd(), insn::wr()}
                   ),
                   insn::ext_word({36'd0, write}),
                   insn::end_word()
                   });
    expect_program("conjugate entry past the last operation", CHK_OK, 0, {
                   insn::elem_word(
                       1, 4, 0, 0, 0, 61, 0, 15, {insn::rd(), insn::wr(), insn::rd(), insn::wr()}
                   ),
                   insn::ext_word({24'd0, read, insn::rd()}),
                   insn::end_word()
                   });
    expect_element("conjugate header entry past the last operation", CHK_OK, insn::elem_word(
                   0, 1, 0, 0, 2, 5, 0, 15, {12'h0, read, insn::wr(), insn::rd()}));
    expect_program("conjugate reads in the first of two elements", CHK_REGION, 0, {
                   insn::elem_word(0, 1, 0, 0, 2, 63, 0, 15, ops),
                   insn::pat_word(1),
                   insn::elem_word(0, 1, 0, 0, 0, 63, 0, 15, ops),
                   insn::end_word()
                   });
    expect_program("conjugate reads in the second of two elements", CHK_REGION, 2, {
                   insn::elem_word(0, 1, 0, 0, 0, 63, 0, 15, ops),
                   insn::pat_word(1),
                   insn::elem_word(0, 1, 0, 0, 0, 61, 0, 15, ops),
                   insn::end_word()
                   });

    // Arrays of 4 and 2 rows, where the conjugate row is the adjoining row, then of 8 rows
    expect_rows(
        '{
            '{"conjugate reads over 4 of 4 rows", CHK_OK, 2, 0, 3},
            '{"conjugate reads over rows 2 and 3 of 4", CHK_OK, 2, 2, 3},
            '{"conjugate reads over rows 1 and 2 of 4", CHK_REGION, 2, 1, 2},
            '{"conjugate reads over rows 0 to 2 of 4", CHK_REGION, 2, 0, 2},
            '{"conjugate reads over 2 of 2 rows", CHK_OK, 1, 0, 1},
            '{"conjugate reads over row 1 of 2", CHK_REGION, 1, 1, 1},
            '{"conjugate reads over rows 1 to 6 of 8", CHK_OK, 3, 1, 6},
            '{"conjugate reads over rows 0 to 5 of 8", CHK_REGION, 3, 0, 5}
        },
        ops);
    cfg = default_cfg();
  endfunction

  function automatic void branch_rules();
    logic [INSN_W-1:0] nested[$];
    group("Branch rules");
    cfg = default_cfg();

    // Branch at pc 2 of a body nested in another
    nested = {
      insn::loop_word(2),
      insn::loop_word(3),
      insn::branch_word(5),
      insn::small_elem(),
      insn::loop_end_word(),
      insn::small_elem(),
      insn::loop_end_word(),
      insn::end_word()
    };
    expect_program("branch leaving an inner loop body", CHK_BRANCH_TARGET, 4, nested);

    expect_program("branch into a loop body", CHK_BRANCH_TARGET, 3, {
                   insn::branch_word(3),
                   insn::loop_word(2),
                   insn::small_elem(),
                   insn::small_elem(),
                   insn::loop_end_word(),
                   insn::end_word()
                   });
    prog[0] = insn::branch_word(4);
    load();
    expect_result("branch to an inner OPC_LOOP_END", CHK_BRANCH_TARGET, 4);

    expect_program("branch to an extension word", CHK_BRANCH_TARGET, 2, {
                   insn::branch_word(2),
                   insn::elem_word(
                       1, 4, 0, 0, 0, 0, 0, 0, {insn::rd(), insn::wr(), insn::rd(), insn::wr()}
                   ),
                   insn::ext_word({36'd0, insn::rd()}),
                   insn::end_word()
                   });

    nested[2] = insn::branch_word(4);
    expect_program("branch to its own OPC_LOOP_END", CHK_OK, 0, nested);

    expect_program("branch over a loop", CHK_OK, 0, {
                   insn::branch_word(4),
                   insn::loop_word(2),
                   insn::small_elem(),
                   insn::loop_end_word(),
                   insn::end_word()
                   });
    prog[0] = insn::branch_word(1);
    load();
    expect_result("branch to an OPC_LOOP", CHK_OK, 0);

    expect_program("branch to OPC_END", CHK_OK, 0, {
                   insn::pat_word(1), insn::branch_word(3), insn::small_elem(), insn::end_word()});
    prog[1] = insn::branch_word(1);
    load();
    expect_result("branch to itself", CHK_BRANCH_TARGET, 1);

    expect_program("backward branch", CHK_BRANCH_TARGET, 2, {
                   insn::pat_word(1),
                   insn::pat_word(1),
                   insn::branch_word(1),
                   insn::small_elem(),
                   insn::end_word()
                   });

    expect_program("branch past OPC_END", CHK_BRANCH_TARGET, 3, {
                   insn::pat_word(1), insn::branch_word(9), insn::small_elem(), insn::end_word()});

    expect_program("branch from a body to the top level", CHK_BRANCH_TARGET, 3, {
                   insn::loop_word(2),
                   insn::branch_word(4),
                   insn::small_elem(),
                   insn::loop_end_word(),
                   insn::small_elem(),
                   insn::end_word()
                   });

    prog = {};
    for (int i = 0; i < 8; i++) prog.push_back(insn::branch_word(12));
    for (int i = 0; i < 4; i++) prog.push_back(insn::pat_word(1));
    prog.push_back(insn::end_word());
    load();
    expect_result("eight pending branches", CHK_OK, 0);
    prog = {};
    for (int i = 0; i < 9; i++) prog.push_back(insn::branch_word(12));
    for (int i = 0; i < 3; i++) prog.push_back(insn::pat_word(1));
    prog.push_back(insn::end_word());
    load();
    expect_result("nine pending branches", CHK_BRANCH_TARGET, 8);
    prog = {};
    for (int i = 0; i < 8; i++) prog.push_back(insn::branch_word(8));
    prog.push_back(insn::branch_word(10));
    prog.push_back(insn::pat_word(1));
    prog.push_back(insn::end_word());
    load();
    expect_result("branch on a landing frees its slot", CHK_OK, 0);

    expect_program("branch over an inner loop in a body", CHK_OK, 0, {
                   insn::loop_word(2),
                   insn::branch_word(6),
                   insn::loop_word(2),
                   insn::small_elem(),
                   insn::loop_end_word(),
                   insn::small_elem(),
                   insn::loop_end_word(),
                   insn::end_word()
                   });
    prog[1] = insn::branch_word(3);
    load();
    expect_result("branch into a nested body", CHK_BRANCH_TARGET, 3);
  endfunction

  function automatic void bound_checks();
    logic [3:0][11:0] ops;
    group("Bounds");
    cfg = default_cfg();

    // W = 8 words. w0 gives 1 + 8 x 1, r0 with R = 2 gives 1 + 8 x 3, end 1
    expect_program("two elements", CHK_OK, 0, {
                   insn::elem_word(0, 0, 0, 0, 0, 3, 0, 1, {36'd0, insn::wr()}),
                   insn::elem_word(0, 0, 0, 0, 0, 3, 0, 1, {36'd0, insn::rd()}),
                   insn::end_word()
                   }, 35);

    // Loop of 3 around an element of 1 + 2 x (2 x 3 + 1) = 15: 1 + 3 x 16, plus the end
    ops = {12'h0, 12'h0, insn::wr(), insn::rd(0, 1)};
    expect_program("loop around an element", CHK_OK, 0, {
                   insn::loop_word(3),
                   insn::elem_word(0, 1, 2, 3, 5, 5, 7, 7, ops),
                   insn::loop_end_word(),
                   insn::end_word()
                   }, 50);

    // Element of 16 operations with three extension words
    cfg.reread = 4'd15;
    for (int i = 0; i < 4; i++) ops[i] = insn::rd(0, 15);
    expect_program("16 reads of 16 repeats, R = 15", CHK_OK, 0, {
                   insn::elem_word(3, 15, 0, 0, 0, 0, 0, 0, ops),
                   insn::ext_word(ops),
                   insn::ext_word(ops),
                   insn::ext_word(ops),
                   insn::end_word()
                   }, 1 + 4096 + 1);

    // Full array of the large build, four nested loops
    cfg = default_cfg();
    cfg.row_bits = 5'd17;
    cfg.col_bits = 3'd6;
    prog = {
      insn::loop_word(4),
      insn::loop_word(3),
      insn::loop_word(2),
      insn::loop_word(5),
      insn::elem_word(0, 1, 0, BANKS - 1, 0, (1 << 17) - 1, 0, 63, {24'd0, insn::wr(), insn::rd()}),
      insn::loop_end_word(),
      insn::loop_end_word(),
      insn::loop_end_word(),
      insn::loop_end_word(),
      insn::end_word()
    };
    load();
    compare_with_reference("four loops over the whole array");

    // Slowest elements and loop ends, against the documented check time
    cfg.reread = 4'd15;
    prog = {};
    for (int e = 0; e < 100; e++) begin
      logic [3:0][11:0] slow;
      for (int i = 0; i < 4; i++) slow[i] = insn::rd(0, 15);
      prog.push_back(insn::elem_word(3, 15, 0, BANKS - 1, 0, (1 << 17) - 1, 0, 63, slow));
      for (int j = 0; j < 3; j++) prog.push_back(insn::ext_word(slow));
    end
    prog.push_back(insn::end_word());
    compare_with_reference("100 slowest elements");
    cases[cases.size()-1].max_cycles = 401 + 100 * 50 + 10;
    prog = {};
    for (int e = 0; e < 100; e++) begin
      prog.push_back(insn::loop_word(64'd1 << 24));
      prog.push_back(insn::pat_word(1));
      prog.push_back(insn::loop_end_word());
    end
    prog.push_back(insn::end_word());
    compare_with_reference("100 loops of 2^24");
    cases[cases.size()-1].max_cycles = 301 + 100 * 50 + 10;
    cfg = default_cfg();
    cfg.row_bits = 5'd17;
    cfg.col_bits = 3'd6;

    // Inner sum of 3 x 2^24 + 1, times 2^24, reaches 2^48 at the outer loop end
    expect_program("overflow at a loop end", CHK_BOUND_OVERFLOW, 4, {
                   insn::loop_word(64'd1 << 24),
                   insn::loop_word(64'd1 << 24),
                   insn::elem_word(0, 0, 0, 0, 0, 0, 0, 0, {36'd0, insn::wr()}),
                   insn::loop_end_word(),
                   insn::loop_end_word(),
                   insn::end_word()
                   });

    // A body of 2^24 - 2 steps run 2^24 times, then 2^24 - 2 more, ends at 2^48 - 1
    cfg.row_bits = 5'd17;
    cfg.col_bits = 3'd6;
    expect_program("bound of 2^48 - 1", CHK_OK, 0, {
                   insn::loop_word(64'd1 << 24),
                   insn::elem_word(0, 0, 0, 0, 0, (1 << 17) - 1, 0, 63, {36'd0, insn::wr()}),
                   insn::elem_word(0, 0, 0, 3, 0, 42798, 0, 48, {36'd0, insn::wr()}),
                   insn::loop_end_word(),
                   insn::elem_word(0, 0, 0, 1, 0, 60786, 0, 45, {36'd0, insn::rd()}),
                   insn::end_word()
                   }, (64'd1 << 48) - 1);
    prog.insert(5, insn::pat_word(1));
    load();
    expect_result("bound reaching 2^48 at OPC_END", CHK_BOUND_OVERFLOW, 6);
    prog.delete(5);
    prog[4] = insn::elem_word(2, 8, 0, 0, 0, (1 << 17) - 1, 0, 15,
                              {insn::wr(), insn::wr(), insn::wr(), insn::wr()});
    prog.insert(5, insn::ext_word({insn::wr(), insn::wr(), insn::wr(), insn::wr()}));
    prog.insert(6, insn::ext_word({36'd0, insn::wr()}));
    load();
    expect_result("overflow at an element's last word", CHK_BOUND_OVERFLOW, 6);
  endfunction

  // ---------------------------------------------------------------------------
  // Random legal programs
  // ---------------------------------------------------------------------------

  function automatic int pick(input int lo, input int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  // Number the entries in order, then shuffle the first used of them
  function automatic void shuffle(ref int order[ROW_W], input int used);
    for (int i = 0; i < ROW_W; i++) order[i] = i;
    for (int i = used - 1; i > 0; i--) begin
      int j = pick(0, i);
      int t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
  endfunction

  function automatic cfg_t random_cfg();
    cfg_t c = '0;
    int   order  [ROW_W];
    c.row_bits = 5'(pick(1, ROW_W));
    c.col_bits = 3'(pick(0, COL_W));
    c.banks_m1 = BANK_W'(pick(0, BANKS - 1));
    c.reread   = 4'(pick(0, 15));
    c.folded   = 1'(pick(0, 1));
    shuffle(order, int'(c.row_bits));
    for (int i = 0; i < ROW_W; i++) begin
      c.scramble.row_perm[i] = (i < int'(c.row_bits)) ? ROW_PERM_W'(order[i]) :
          ROW_PERM_W'($urandom);
      c.scramble.row_xor[i] = (i < int'(c.row_bits)) ? 1'($urandom) : 1'b0;
    end
    shuffle(order, int'(c.col_bits));
    for (int i = 0; i < COL_W; i++) begin
      c.scramble.col_perm[i] = (i < int'(c.col_bits)) ? COL_PERM_W'(order[i]) :
          COL_PERM_W'($urandom);
      c.scramble.col_xor[i] = (i < int'(c.col_bits)) ? 1'($urandom) : 1'b0;
    end
    c.chan_enable = '1;
    return c;
  endfunction

  function automatic logic [11:0] random_op(input logic [11:0] prev, input bit may_link);
    bit write = 1'($urandom);
    int target = ($urandom_range(3) == 0) ? pick(0, 3) : 0;
    int src = (target == 0) ? pick(0, 3) : pick(0, 1);
    int rep = ($urandom_range(3) == 0) ? pick(0, 15) : 0;
    int guard = ($urandom_range(3) == 0) ? pick(0, 3) : 0;
    if (may_link && !prev[2] && prev[6:3] == 0 && $urandom_range(2) == 0) begin
      target = int'(prev[8:7]);
      src = (target == 0) ? pick(0, 3) : pick(0, 1);
      return insn::op_word(write, src, target, 0, 1, int'(prev[1:0]));
    end
    return insn::op_word(write, src, target, rep, 0, guard);
  endfunction

  // Append one random element within the geometry
  function automatic void random_elem(input cfg_t c, input int room);
    int ops = pick(1, (room >= 4) ? 16 : 4 * room);
    int ext_words = (ops - 1) / 4;
    int rows = 1 << c.row_bits;
    int cols = 1 << c.col_bits;
    int row_lo = pick(0, rows - 1);
    int row_hi = ($urandom_range(
        3
    ) == 0) ? rows - 1 : pick(
        row_lo, (row_lo + 40 < rows) ? row_lo + 40 : rows - 1
    );
    int col_lo = pick(0, cols - 1);
    int col_hi = pick(col_lo, cols - 1);
    bit dummy = 0;
    bit conjugate = 0;
    bit adjoining = 0;
    int bank_lo = pick(0, int'(c.banks_m1));
    int bank_hi = pick(bank_lo, int'(c.banks_m1));
    logic [15:0][11:0] list;
    logic [3:0][11:0] word_ops;
    logic [INSN_W-1:0] header;
    for (int k = 0; k < 16; k++) begin
      list[k] = (k < ops) ? random_op((k > 0) ? list[k-1] : 12'h0, k > 0) : 12'(k * 977);
    end
    for (int i = 0; i < 4; i++) word_ops[i] = list[i];

    // Give dummy targets every row of the array
    for (int k = 0; k < ops; k++) if (list[k][8:7] == 2'd1) dummy = 1;
    if (dummy) begin
      row_lo = 0;
      row_hi = rows - 1;
    end

    // Give conjugate targets their conjugate rows
    for (int k = 0; k < ops; k++) if (list[k][8:7] == 2'd2) conjugate = 1;
    if (conjugate && rows >= 8) begin
      row_lo = row_lo % 2;
      row_hi = rows - 2 + row_hi % 2;
    end else if (conjugate) begin
      row_lo = row_lo & ~1;
      row_hi = row_hi | 1;
    end

    // Give adjoining targets whole word-line pairs
    for (int k = 0; k < ops; k++) if (list[k][8:7] == 2'd3) adjoining = 1;
    if (adjoining) begin
      row_lo = row_lo & ~1;
      row_hi = row_hi | 1;
    end
    header = insn::elem_word(
                   ext_words,
                   ops - 1,
                   bank_lo,
                   bank_hi,
                   row_lo,
                   row_hi,
                   col_lo,
                   col_hi,
                   word_ops,
                   pick(
                       0, 2
                   ),
                   pick(
                       0, 11
                   ),
                   pick(
                       0, 8
                   ),
                   1'($urandom),
                   pick(
                       0, 15)
                   );

    // Keep a legal program free of cut zigzag pairs, turned zigzags, undefined and empty sweeps
    if (reference::res_zigzag(header) && random_zigzag_down >= 0) begin
      header[115] = 1'(random_zigzag_down);
    end
    if (reference::region_bad(c, header, dummy, conjugate, adjoining, random_zigzag_down)) begin
      header[117:116] = 2'd0;
    end
    if (reference::res_zigzag(header)) random_zigzag_down = int'(header[115]);
    if (reference::sweep_undefined(header)) header[114:111] = 4'd0;
    if (reference::sweep_empty(c, header)) header[114:111] = 4'd0;
    prog.push_back(header);
    for (int j = 1; j <= ext_words; j++) begin
      for (int i = 0; i < 4; i++) word_ops[i] = list[4*j+i];
      prog.push_back(insn::ext_word(word_ops));
    end
  endfunction

  // Build a legal program of roughly the given length
  function automatic void random_program(input cfg_t c, input int length, input int big_loops);
    int depth = 0;
    int body_id[LOOP_DEPTH+1];
    int next_body = 1;
    int branch_pc[$];
    int branch_body[$];
    int branch_skip[$];
    prog = {};
    random_zigzag_down = -1;
    body_id[0] = 0;
    while (prog.size() < length || depth > 0) begin
      int kind = pick(0, 9);
      int pc = prog.size();
      int current = body_id[depth];
      bit closing;
      if (pc > PROG_DEPTH - 12 - depth) break;
      closing = (prog.size() >= length) || (depth > 0 && kind == 9);

      // Resolve branches of this body that land here
      for (int i = branch_pc.size() - 1; i >= 0; i--) begin
        if (branch_body[i] == current) begin
          branch_skip[i]--;
          if (branch_skip[i] <= 0 || (closing && depth > 0)) begin
            prog[branch_pc[i]][116:108] = 9'(pc);
            branch_pc.delete(i);
            branch_body.delete(i);
            branch_skip.delete(i);
          end
        end
      end

      if (closing && depth > 0) begin
        prog.push_back(insn::loop_end_word());
        depth--;
      end else if (closing) begin
        break;
      end else if (kind <= 3) begin
        random_elem(c, 3);
      end else if (kind == 4 && depth < LOOP_DEPTH) begin
        longint unsigned n = (big_loops > 0 && $urandom_range(
            1
        ) == 0) ? longint'(pick(
            1, 1 << 24
        )) : longint'(pick(
            1, 6
        ));
        prog.push_back(insn::loop_word(n));
        depth++;
        body_id[depth] = next_body++;
      end else if (kind == 5 && branch_pc.size() < 8) begin
        branch_pc.push_back(pc);
        branch_body.push_back(current);
        branch_skip.push_back(pick(1, 5));
        prog.push_back(insn::branch_word(0, pick(0, 7), 1'($urandom), pick(0, 3), pick(0, 65535)));
      end else if (kind == 6) begin
        prog.push_back(insn::pause_word(
                       ($urandom_range(7) == 0) ? 64'd1 << 32 : longint'(pick(1, 1000))));
      end else begin
        prog.push_back(insn::pat_word(
                       pick(0, 7), pick(0, 160), 1'($urandom), pick(0, 15), pick(0, 65535)));
      end
    end

    // Close what is still open, then land every remaining branch on OPC_END
    while (depth > 0) begin
      for (int i = branch_pc.size() - 1; i >= 0; i--) begin
        if (branch_body[i] == body_id[depth]) begin
          prog[branch_pc[i]][116:108] = 9'(prog.size());
          branch_pc.delete(i);
          branch_body.delete(i);
          branch_skip.delete(i);
        end
      end
      prog.push_back(insn::loop_end_word());
      depth--;
    end
    foreach (branch_pc[i]) prog[branch_pc[i]][116:108] = 9'(prog.size());
    prog.push_back(insn::end_word());
  endfunction

  function automatic void random_legal(input int count);
    for (int n = 0; n < count; n++) begin
      cfg = random_cfg();
      random_program(cfg, pick(1, (n % 4 == 3) ? 480 : 60), n % 2);
      compare_with_reference($sformatf("random program %0d", n), CASE_LEGAL);
    end
  endfunction

  // Corrupt legal programs and compare every outcome with the reference
  function automatic void random_mutants(input int count);
    for (int n = 0; n < count; n++) begin
      int bits;
      cfg = random_cfg();
      random_program(cfg, pick(4, 80), n % 3);
      bits = pick(1, 3);
      for (int b = 0; b < bits; b++) begin
        int at = pick(0, prog.size() - 1);
        int how = pick(0, 3);
        int bit_index = (how == 1) ? pick(0, 127) : pick(0, 47);
        case (how)
          0: prog[at][127:124] = 4'(pick(0, 15));
          2: prog[at][116:108] = 9'(pick(0, prog.size() + 2));
          default: prog[at][bit_index] = !prog[at][bit_index];
        endcase
      end
      if (n % 10 == 0) begin
        cfg.scramble.row_perm[pick(0, ROW_W-1)] = ROW_PERM_W'($urandom);
      end
      compare_with_reference($sformatf("corrupted program %0d", n), CASE_MUTANT);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Store arbitration
  // ---------------------------------------------------------------------------

  task automatic store_checks();
    int grants[CHANNELS];
    int expected_pc[CHANNELS];
    int served_pc[CHANNELS];
    bit waiting[CHANNELS];
    logic [CHANNELS-1:0] last_gnt;
    logic last_reg;
    int reg_pc = 0;
    int bad = 0;
    int order_bad = 0;
    int last = -1;
    $display("Program store");
    cfg = default_cfg();
    for (int i = 0; i < PROG_DEPTH; i++) write_word(i, {$urandom, $urandom, $urandom, $urandom});


    // Register reads
    for (int i = 0; i < 40; i++) begin
      int a = pick(0, PROG_DEPTH - 1);
      @(negedge clk);
      reg_req   = 1'b1;
      reg_write = 1'b0;
      reg_addr  = PC_W'(a);
      #1;
      if (!reg_gnt) bad++;
      @(negedge clk);
      reg_req = 1'b0;
      if (!reg_rvalid || reg_rdata !== reference::image[a]) bad++;
    end
    report("register reads", bad == 0, $sformatf("%0d wrong reads", bad));

    // Independent mode, every channel requesting every cycle
    cfg.lockstep = 1'b0;
    foreach (grants[c]) grants[c] = 0;
    bad = 0;
    last_gnt = '0;
    @(negedge clk);
    for (int c = 0; c < CHANNELS; c++) begin
      expected_pc[c] = pick(0, PROG_DEPTH - 1);
      fetch_pc[c] = PC_W'(expected_pc[c]);
    end
    fetch_req = '1;
    for (int t = 0; t < 8 * CHANNELS; t++) begin
      #1;
      if (!$onehot(fetch_gnt)) bad++;
      for (int c = 0; c < CHANNELS; c++) begin
        if (fetch_gnt[c]) begin
          grants[c]++;
          if (last >= 0 && c != (last + 1) % CHANNELS) order_bad++;
          last = c;
        end
      end
      last_gnt = fetch_gnt;
      @(negedge clk);
      if (fetch_valid != last_gnt) bad++;
      for (int c = 0; c < CHANNELS; c++) begin
        if (fetch_valid[c] && fetch_insn !== reference::image[expected_pc[c]]) bad++;
      end
    end
    fetch_req = '0;
    foreach (grants[c]) if (grants[c] != grants[0]) order_bad++;
    report("round robin with all channels requesting", order_bad == 0, $sformatf(
           "%0d out of turn", order_bad));
    report("fetch data and valid", bad == 0, $sformatf("%0d errors", bad));

    // Random requests, each held until granted, beside register reads
    bad = 0;
    last_gnt = '0;
    last_reg = 1'b0;
    foreach (waiting[c]) waiting[c] = 0;
    for (int t = 0; t < 400; t++) begin
      @(negedge clk);
      if (fetch_valid != last_gnt) bad++;
      if (reg_rvalid != last_reg) bad++;
      if (reg_rvalid && reg_rdata !== reference::image[reg_pc]) bad++;
      for (int c = 0; c < CHANNELS; c++) begin
        if (fetch_valid[c] && fetch_insn !== reference::image[served_pc[c]]) bad++;
        if (!waiting[c] && $urandom_range(2) == 0) begin
          waiting[c] = 1;
          expected_pc[c] = pick(0, PROG_DEPTH - 1);
        end
        fetch_req[c] = waiting[c];
        fetch_pc[c]  = PC_W'(expected_pc[c]);
      end
      reg_req   = ($urandom_range(3) == 0);
      reg_write = 1'b0;
      reg_addr  = PC_W'(pick(0, PROG_DEPTH - 1));
      #1;
      last_gnt = fetch_gnt;
      last_reg = reg_gnt;
      reg_pc   = int'(reg_addr);
      if (!$onehot0(last_gnt)) bad++;

      // Check the order: register window ahead of the fetches
      if (reg_req && !reg_gnt) bad++;
      if (reg_gnt && last_gnt != '0) bad++;
      if (fetch_req != '0 && !reg_req && last_gnt == '0) bad++;
      for (int c = 0; c < CHANNELS; c++) begin
        if (last_gnt[c]) begin
          waiting[c]   = 0;
          served_pc[c] = expected_pc[c];
        end
      end
    end
    @(negedge clk);
    fetch_req = '0;
    reg_req   = 1'b0;
    report("random fetches beside register reads", bad == 0, $sformatf("%0d errors", bad));

    // Lockstep: one read for every requesting channel
    bad = 0;
    cfg.lockstep = 1'b1;
    for (int t = 0; t < 50; t++) begin
      logic [CHANNELS-1:0] req = CHANNELS'({$urandom, $urandom});
      int a = pick(0, PROG_DEPTH - 1);
      @(negedge clk);
      for (int c = 0; c < CHANNELS; c++) fetch_pc[c] = PC_W'(a);
      fetch_req = req;
      #1;
      if (fetch_gnt != req) bad++;
      @(negedge clk);
      fetch_req = '0;
      if (fetch_valid != req || (req != '0 && fetch_insn !== reference::image[a])) bad++;
    end
    cfg.lockstep = 1'b0;
    report("lockstep shared fetch", bad == 0, $sformatf("%0d errors", bad));

    // The checker goes first
    bad  = 0;
    prog = {};
    for (int i = 0; i < 100; i++) write_word(i, insn::pat_word(1));
    write_word(100, insn::end_word());
    @(negedge clk);
    fetch_req = '1;
    reg_req = 1'b1;
    reg_write = 1'b0;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (!done) begin
      if (chk_req && (fetch_gnt != '0 || reg_gnt || !chk_gnt)) bad++;
      @(negedge clk);
    end
    fetch_req = '0;
    reg_req   = 1'b0;
    report("checker before fetch and register port", bad == 0 && err == CHK_OK, $sformatf(
           "%0d conflicts, result %s", bad, err.name()));
  endtask

  // Reset in the middle of a check and of fetch traffic
  task automatic reset_checks();
    result_t got;
    int bad = 0;
    $display("Reset");
    cfg = default_cfg();
    for (int i = 0; i < 200; i++) write_word(i, insn::pat_word(1));
    write_word(200, insn::end_word());

    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (50) @(negedge clk);
    fetch_req = '1;
    reg_req = 1'b1;
    reg_write = 1'b0;
    rst_n = 1'b0;
    #1;
    if (chk_gnt || reg_gnt || fetch_gnt != '0) bad++;
    repeat (3) begin
      @(negedge clk);
      if (busy || done || chk_req || chk_gnt || reg_gnt || fetch_gnt != '0) bad++;
      if (fetch_valid != '0 || chk_rvalid || reg_rvalid) bad++;
    end
    fetch_req = '0;
    reg_addr = PC_W'(200);
    rst_n = 1'b1;
    #1;
    if (!reg_gnt) bad++;
    @(negedge clk);
    reg_req = 1'b0;
    if (!reg_rvalid || reg_rdata !== insn::end_word()) bad++;
    report("no grant in reset, access in the first cycle after", bad == 0, $sformatf(
           "%0d errors", bad));

    run_check(got);
    report("check after a reset in mid-check", got.err == CHK_OK && got.bound == 201, $sformatf(
           "%s bound %0d", got.err.name(), got.bound));
  endtask

  // Check the multiplier's idle outputs, as in the first cycles after a reset
  function automatic int mul_idle_errors();
    return int'(mul_busy !== 1'b0) + int'(mul_done !== 1'b0) + int'(mul_overflow !== 1'b0);
  endfunction

  // Run one multiply-accumulate and compare it with a wide reference sum
  task automatic mul_compare(input logic [BOUND_W-1:0] init, input logic [BOUND_W-1:0] a,
                             input logic [LOOP_CNT_W-1:0] b, inout int bad);
    logic [127:0] exact;
    logic [BOUND_W-1:0] exp_result;
    logic exp_overflow;
    int cycles = 0;
    exact = 128'(init) + 128'(a) * 128'(b);
    exp_result = exact[BOUND_W-1:0];
    exp_overflow = exact[127:BOUND_W] != '0;
    @(negedge clk);
    mul_init  = init;
    mul_a     = a;
    mul_b     = b;
    mul_start = 1'b1;
    @(negedge clk);
    mul_start = 1'b0;
    while (!mul_done && cycles < 2 * LOOP_CNT_W + 8) begin
      @(negedge clk);
      cycles++;
    end
    if (!mul_done || mul_result !== exp_result || mul_overflow !== exp_overflow) begin
      bad++;
      if (bad <= 4)
        $display("  multiply %0d + %0d * %0d: done %b result %0d overflow %b, expected %0d %b",
                 init, a, b, mul_done, mul_result, mul_overflow, exp_result, exp_overflow);
    end
  endtask

  // Multiplier outputs after reset, results against the reference, and a reset mid-multiply
  task automatic multiplier_checks(input bit from_reset);
    int bad = 0;
    $display("Bound multiplier");
    if (from_reset) begin
      report("multiplier idle with no overflow after reset", mul_idle_errors() == 0, $sformatf(
             "busy %b done %b overflow %b", mul_busy, mul_done, mul_overflow));
      return;
    end

    // Products that fit, that just fit and that overflow
    mul_compare('0, '0, '0, bad);
    mul_compare(BOUND_W'(7), BOUND_W'(3), LOOP_CNT_W'(5), bad);
    mul_compare('1, '0, LOOP_CNT_W'(1), bad);
    mul_compare('1, BOUND_W'(1), LOOP_CNT_W'(1), bad);
    mul_compare('0, BOUND_W'(1) << (BOUND_W - 1), LOOP_CNT_W'(2), bad);
    mul_compare('0, BOUND_W'(1) << (BOUND_W - LOOP_CNT_W), '1, bad);
    mul_compare('0, BOUND_W'(1) << (BOUND_W - LOOP_CNT_W + 1), '1, bad);
    for (int i = 0; i < 400; i++) begin
      logic [BOUND_W-1:0] init = {$urandom, $urandom} >> pick(0, BOUND_W);
      logic [BOUND_W-1:0] a = {$urandom, $urandom} >> pick(0, BOUND_W);
      logic [LOOP_CNT_W-1:0] b = LOOP_CNT_W'($urandom >> pick(0, 32));
      mul_compare(init, a, b, bad);
    end
    report("multiplier against the reference", bad == 0, $sformatf("%0d wrong results", bad));

    // Overflow, then a reset before the next start
    bad = 0;
    mul_compare('1, '1, '1, bad);
    @(negedge clk);
    mul_init  = '1;
    mul_a     = '1;
    mul_b     = '1;
    mul_start = 1'b1;
    @(negedge clk);
    mul_start = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    bad += mul_idle_errors();
    repeat (4) begin
      @(negedge clk);
      bad += mul_idle_errors();
    end
    report("multiplier idle with no overflow after a reset mid-multiply", bad == 0, $sformatf(
           "%0d errors", bad));
  endtask

  // Encode through the package types once, to catch a drift in the bit tables
  task automatic layout_check();
    insn_elem_t e;
    insn_branch_t b;
    insn_pat_t p;
    e = insn_elem_t'(insn::elem_word(
        2,
        9,
        3,
        7,
        100,
        70000,
        5,
        60,
        {
          insn::wr(1), insn::rd(2, 4), 12'hABC, 12'h123
        },
        2,
        10,
        8,
        1'b1,
        9
    ));
    b = insn_branch_t'(insn::branch_word(300, 7, 1'b1, 2, 16'hBEEF));
    p = insn_pat_t'(insn::pat_word(7, 160, 1'b1, 11, 16'h5A5A));
    report("element layout",
           e.opcode == OPC_ELEM && e.ext_words == 2 && e.ops_m1 == 9 &&
           e.order == ORDER_ZIGZAG && e.down && e.sel == SEL_WL_LAST_TC && e.sel_arg == 9 &&
           e.class_fn == CFN_RES_OPEN && e.bank_lo == 3 && e.bank_hi == 7 && e.row_lo == 100 &&
           e.row_hi == 70000 && e.col_lo == 5 && e.col_hi == 60 && e.ops[0] == 12'h123 &&
           e.ops[3].write && e.ops[3].src == SRC_ONE && e.ops[2].repeat_m1 == 4 &&
           e.ops[2].src == SRC_CLASS,
           "field mismatch");
    report("branch layout",
           b.opcode == OPC_BRANCH && b.cond == COND_AGEN_EVENT && b.negate &&
           b.level == 2 && b.target == 300 && b.arg == 16'hBEEF,
           "field mismatch");
    report("pattern layout",
           p.opcode == OPC_PAT && p.op == PAT_SET_VECTOR && p.rom5 &&
           p.class_idx == 11 && p.index == 160 && p.vector == 16'h5A5A,
           "field mismatch");
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("Program checker bench, %0d channels, seed %0d", CHANNELS, seed);
    cfg = default_cfg();
    reg_req = 1'b0;
    reg_write = 1'b0;
    reg_addr = '0;
    reg_wdata = '0;
    fetch_req = '0;
    fetch_pc = '0;
    start = 1'b0;
    mul_start = 1'b0;
    mul_init = '0;
    mul_a = '0;
    mul_b = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    multiplier_checks(1'b1);
    layout_check();
    error_codes();
    conjugate_rows();
    branch_rules();
    bound_checks();
    run_cases();

    $display("Random legal programs");
    random_legal(300);
    run_cases();

    $display("Random corrupted programs");
    random_mutants(1500);
    run_cases();
    for (int i = 0; i <= int'(CHK_REGION); i++) $display("  %-20s %0d", chk_err_e'(i), codes[i]);

    store_checks();
    reset_checks();
    multiplier_checks(1'b0);

    report("check time within the documented limit", max_check_cycles < 31000, $sformatf(
           "longest check took %0d cycles", max_check_cycles));
    $display("Longest check: %0d cycles", max_check_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "prog_check bench failed");
    $finish;
  end

endmodule
