// Sequencer unit testbench

module tb_aq_seq;
  import aq_pkg::*;

  localparam int unsigned EDGE_ROW = 63;
  localparam int unsigned RUN_LIMIT = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // DUT ports
  cfg_t cfg;
  logic start;
  logic abort;
  logic [BOUND_W-1:0] bound;
  logic adv_en;
  logic fetch_req;
  logic [PC_W-1:0] fetch_pc;
  logic fetch_gnt;
  logic fetch_valid;
  logic [INSN_W-1:0] fetch_insn;
  logic sweep_valid;
  logic sweep_ready;
  sweep_t sweep;
  logic tok_valid;
  logic tok_ready;
  addr_tok_t tok;
  logic agen_flush;
  logic op_valid;
  logic op_ready;
  gen_op_t op;
  logic reread;
  logic running;
  logic ended;
  logic bound_err;
  logic [BOUND_W-1:0] steps;

  aq_seq dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_cfg          (cfg),
      .i_start        (start),
      .i_abort        (abort),
      .i_bound        (bound),
      .i_adv_en       (adv_en),
      .o_fetch_req    (fetch_req),
      .o_fetch_pc     (fetch_pc),
      .i_fetch_gnt    (fetch_gnt),
      .i_fetch_valid  (fetch_valid),
      .i_fetch_insn   (fetch_insn),
      .o_sweep_valid  (sweep_valid),
      .i_sweep_ready  (sweep_ready),
      .o_sweep        (sweep),
      .i_tok_valid    (tok_valid),
      .o_tok_ready    (tok_ready),
      .i_tok          (tok),
      .o_agen_flush   (agen_flush),
      .o_op_valid     (op_valid),
      .i_op_ready     (op_ready),
      .o_op           (op),
      .i_reread_issued(reread),
      .o_running      (running),
      .o_ended        (ended),
      .o_bound_err    (bound_err),
      .o_steps        (steps)
  );

  // Bench copy of the ROM, read into a table for the reference model
  logic rom_sel;
  logic [PAT_IDX_W-1:0] rom_index;
  logic [EULER_VEC_W-1:0] rom_vector;
  logic rom_valid;
  logic [EULER_VEC_W-1:0] rom_table[2][256];
  logic group_half;
  logic [2:0] group_class;
  logic group_valid;
  int group_table[256][2];

  aq_two_group_table u_group_table (
      .i_index(rom_index),
      .i_half (group_half),
      .o_class(group_class),
      .o_valid(group_valid)
  );

  aq_euler_rom u_table (
      .i_rom5  (rom_sel),
      .i_index (rom_index),
      .o_vector(rom_vector),
      .o_valid (rom_valid)
  );

  // Knobs, set per test
  int fetch_lat_min;
  int fetch_lat_max;
  int gnt_pct;
  int agen_lat_min;
  int agen_lat_max;
  int tok_pct;
  int ready_pct;
  int adv_pct;
  int reread_pct;

  int passed = 0;
  int failed = 0;
  int test_errors;
  longint unsigned cycle = 0;

  logic [INSN_W-1:0] prog[PROG_DEPTH];
  int wp;

  // Reference stream and what the bench saw
  gen_op_t exp_ops[$];
  sweep_t exp_sweeps[$];
  longint exp_instr;
  longint exp_rw;
  longint seen_ops;
  longint seen_rw;
  longint seen_rereads;
  longint op_cycles[$];
  gen_op_t last_op;
  bit prev_pair;
  bit abort_flag;
  longint after_stop;
  bit seen_end;
  bit seen_flush;

  // -------------------------------------------------------------------------
  // Address token source
  // -------------------------------------------------------------------------

  function automatic void make_tokens(input sweep_t s, ref addr_tok_t list[$]);
    addr_tok_t t;
    addr_tok_t fwd[$];
    fwd.delete();
    list.delete();
    for (int r = int'(s.row_lo); r <= int'(s.row_hi); r++) begin
      for (int b = int'(s.bank_lo); b <= int'(s.bank_hi); b++) begin
        for (int c = int'(s.col_lo); c <= int'(s.col_hi); c++) begin
          t = '0;
          t.bank = BANK_W'(b);
          t.row = ROW_W'(r);
          t.col = COL_W'(c);
          t.prow = ROW_W'(r) ^ ROW_W'(5);
          t.pcol = COL_W'(c) ^ COL_W'(3);
          t.dummy_row = s.row_hi ^ ROW_W'(1);
          t.dummy_prow = s.row_hi ^ ROW_W'(4);
          t.conj_row = ROW_W'(r) ^ ROW_W'(1);
          t.conj_prow = t.prow ^ ROW_W'(1);
          t.adj_row = ROW_W'(r + 2);
          t.adj_prow = t.prow + ROW_W'(2);
          t.cell_class = CLASS_W'(r * 5 + c * 3 + b + int'(s.class_fn));
          t.events.wl_first = (c == 0);
          t.events.wl_last = (c == 63);
          t.events.array_edge = (r == 0) || (r == EDGE_ROW);
          t.events.upper_half = (r >= 32);
          fwd.push_back(t);
        end
      end
    end
    if (s.down) begin
      for (int i = fwd.size() - 1; i >= 0; i--) list.push_back(fwd[i]);
    end else begin
      list = fwd;
    end
    if (list.size() != 0) list[list.size()-1].events.sweep_last = 1'b1;

    // This source calls a last-T-C sweep of changed class 0 empty
    if (s.sel == SEL_WL_LAST_TC && s.changed_class == '0) begin
      t = list[0];
      t.events = '0;
      t.events.sweep_last = 1'b1;
      t.empty = 1'b1;
      list.delete();
      list.push_back(t);
    end
  endfunction

  addr_tok_t agen_list[$];
  int agen_wait;
  bit agen_first;
  longint tok_cycles[$];
  longint boundary_wait;

  always @(posedge clk) begin
    if (!rst_n || start || agen_flush) begin
      agen_list.delete();
      tok_valid   <= 1'b0;
      sweep_ready <= 1'b1;
      if (agen_flush) seen_flush = 1'b1;
    end else begin
      if (sweep_valid && sweep_ready) begin
        if (exp_sweeps.size() == 0) begin
          $display("  ERROR cycle %0d: unexpected sweep %p", cycle, sweep);
          test_errors++;
        end else begin
          if (sweep !== exp_sweeps[0]) begin
            $display("  ERROR cycle %0d: sweep %p, expected %p", cycle, sweep, exp_sweeps[0]);
            test_errors++;
          end
          void'(exp_sweeps.pop_front());
        end
        make_tokens(sweep, agen_list);
        agen_first = 1'b1;
        agen_wait  = $urandom_range(agen_lat_max, agen_lat_min);
        sweep_ready <= 1'b0;
        tok_valid   <= 1'b0;
      end else begin
        bit taken;
        taken = tok_valid && tok_ready;
        // Count cycles in which the bench waits on the sequencer for a sweep
        if (sweep_ready && !sweep_valid && tok_cycles.size() > 0 && exp_sweeps.size() > 0)
          boundary_wait++;
        if (taken && agen_first) begin
          tok_cycles.push_back(cycle);
          agen_first = 1'b0;
        end
        if (taken) begin
          void'(agen_list.pop_front());
          if (agen_list.size() == 0) sweep_ready <= 1'b1;
        end
        if (tok_valid && !taken) begin
          // Hold the presented token
        end else if (agen_wait > 0) begin
          agen_wait--;
          tok_valid <= 1'b0;
        end else if (agen_list.size() > 0 && ($urandom_range(99) < tok_pct)) begin
          tok_valid <= 1'b1;
          tok <= agen_list[0];
        end else begin
          tok_valid <= 1'b0;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Program store with grant delay and in-order returns
  // -------------------------------------------------------------------------

  typedef struct {
    longint unsigned due;
    logic [PC_W-1:0] pc;
  } fetch_ret_t;

  fetch_ret_t ret_queue[$];
  longint unsigned last_due;
  logic gnt_ok;

  assign fetch_gnt = fetch_req && gnt_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      ret_queue.delete();
      last_due = 0;
      gnt_ok <= 1'b0;
      fetch_valid <= 1'b0;
    end else begin
      if (fetch_gnt) begin
        longint unsigned due;
        due = cycle + longint'($urandom_range(fetch_lat_max, fetch_lat_min));
        if (due <= last_due) due = last_due + 1;
        last_due = due;
        ret_queue.push_back('{due: due, pc: fetch_pc});
      end
      gnt_ok <= ($urandom_range(99) < gnt_pct);
      if (ret_queue.size() > 0 && ret_queue[0].due <= cycle + 1) begin
        fetch_valid <= 1'b1;
        fetch_insn  <= prog[ret_queue[0].pc];
        void'(ret_queue.pop_front());
      end else begin
        fetch_valid <= 1'b0;
        fetch_insn  <= 'x;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Operation sink, backpressure and re-read pulses
  // -------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      op_ready <= 1'b0;
      adv_en   <= 1'b0;
      reread   <= 1'b0;
    end else begin
      if (op_valid && op_ready) begin
        if ((abort_flag || bound_err) && !prev_pair) begin
          $display("  ERROR cycle %0d: operation transferred after a stop outside a pair", cycle);
          test_errors++;
        end
        if (abort_flag || bound_err) after_stop++;
        prev_pair = op.pair_first;
        seen_ops++;
        op_cycles.push_back(cycle);
        last_op = op;
        if (op.kind == OPK_READ || op.kind == OPK_WRITE) seen_rw++;
        if (op.kind == OPK_END) seen_end = 1'b1;
        if (exp_ops.size() == 0) begin
          $display("  ERROR cycle %0d: unexpected operation %p", cycle, op);
          test_errors++;
        end else begin
          if (op !== exp_ops[0]) begin
            if (test_errors < 6) begin
              $display("  ERROR cycle %0d: operation %0d is %p", cycle, seen_ops - 1, op);
              $display("        expected %p", exp_ops[0]);
            end
            test_errors++;
          end
          void'(exp_ops.pop_front());
        end
      end
      if (reread) seen_rereads++;
      if (abort) abort_flag = 1'b1;
      op_ready <= ($urandom_range(99) < ready_pct);
      adv_en   <= ($urandom_range(99) < adv_pct);
      reread   <= running && ($urandom_range(99) < reread_pct);
    end
  end

  // -------------------------------------------------------------------------
  // Program building
  // -------------------------------------------------------------------------

  function automatic uop_t mk(input bit write, input dsrc_e src,
                              input target_e target = TGT_CURRENT, input int rep = 0,
                              input bit link = 0, input guard_e guard = GUARD_NONE);
    uop_t u;
    u.write = write;
    u.src = src;
    u.target = target;
    u.repeat_m1 = REPEAT_W'(rep);
    u.link = link;
    u.guard = guard;
    return u;
  endfunction

  function automatic uop_t w0();
    return mk(1, SRC_ZERO);
  endfunction
  function automatic uop_t w1();
    return mk(1, SRC_ONE);
  endfunction
  function automatic uop_t r0();
    return mk(0, SRC_ZERO);
  endfunction
  function automatic uop_t r1();
    return mk(0, SRC_ONE);
  endfunction

  task automatic clear_prog();
    for (int i = 0; i < PROG_DEPTH; i++) prog[i] = '0;
    wp = 0;
  endtask

  task automatic put_elem(input uop_t ops[$], input bit down, input int bank_lo, input int bank_hi,
                          input int row_lo, input int row_hi, input int col_lo, input int col_hi,
                          input sel_e sel = SEL_ALL, input int sel_arg = 0,
                          input class_fn_e class_fn = CFN_NONE, input order_e order = ORDER_ROW);
    insn_elem_t h;
    insn_ext_t e;
    int n;
    int ext;
    n = ops.size();
    ext = (n - 1) / 4;
    h = '0;
    h.opcode = OPC_ELEM;
    h.ext_words = 2'(ext);
    h.ops_m1 = OP_IDX_W'(n - 1);
    h.order = order;
    h.down = down;
    h.sel = sel;
    h.sel_arg = 4'(sel_arg);
    h.class_fn = class_fn;
    h.bank_lo = BANK_FIELD_W'(bank_lo);
    h.bank_hi = BANK_FIELD_W'(bank_hi);
    h.row_lo = ROW_W'(row_lo);
    h.row_hi = ROW_W'(row_hi);
    h.col_lo = COL_W'(col_lo);
    h.col_hi = COL_W'(col_hi);
    // Fill unused slots with noise, which must be ignored
    for (int i = 0; i < 4; i++) h.ops[i] = (i < n) ? ops[i] : uop_t'($urandom);
    prog[wp++] = h;
    for (int w = 1; w <= ext; w++) begin
      e = '0;
      e.opcode = OPC_EXT;
      for (int i = 0; i < 4; i++) begin
        e.ops[i] = (w * 4 + i < n) ? ops[w*4+i] : uop_t'($urandom);
      end
      prog[wp++] = e;
    end
  endtask

  task automatic put_loop(input int count);
    insn_loop_t l;
    l = '0;
    l.opcode = OPC_LOOP;
    l.count = LOOP_CNT_W'(count);
    prog[wp++] = l;
  endtask

  task automatic put_loop_end();
    prog[wp] = '0;
    prog[wp][INSN_W-1-:4] = OPC_LOOP_END;
    wp++;
  endtask

  task automatic put_pat(input pat_op_e pop, input bit rom5 = 0, input int class_idx = 0,
                         input int index = 0, input int vector = 0, input bit rom2g = 0,
                         input bit half = 0);
    insn_pat_t p;
    p = '0;
    p.opcode = OPC_PAT;
    p.op = pop;
    p.rom5 = rom5;
    p.rom2g = rom2g;
    p.half = half;
    p.class_idx = CLASS_W'(class_idx);
    p.index = PAT_IDX_W'(index);
    p.vector = CLASSES'(vector);
    prog[wp++] = p;
  endtask

  function automatic int put_branch(input cond_e cond, input bit negate = 0, input int level = 0,
                                    input int arg = 0);
    insn_branch_t b;
    b = '0;
    b.opcode = OPC_BRANCH;
    b.cond = cond;
    b.negate = negate;
    b.level = LOOP_LEVEL_W'(level);
    b.arg = 16'(arg);
    prog[wp] = b;
    wp++;
    return wp - 1;
  endfunction

  task automatic set_target(input int at, input int target);
    insn_branch_t b;
    b = insn_branch_t'(prog[at]);
    b.target = PC_W'(target);
    prog[at] = b;
  endtask

  task automatic put_pause(input longint cycles);
    insn_pause_t p;
    p = '0;
    p.opcode = OPC_PAUSE;
    p.cycles = PAUSE_W'(cycles);
    prog[wp++] = p;
  endtask

  task automatic put_end();
    prog[wp] = '0;
    prog[wp][INSN_W-1-:4] = OPC_END;
    wp++;
  endtask

  // One-word marker element, so the path a branch took shows in the stream
  task automatic put_marker(input int row);
    uop_t ops[$];
    ops = '{w1()};
    put_elem(ops, 0, 0, 0, row, row, 5, 5);
  endtask

  // -------------------------------------------------------------------------
  // Reference model, written from the sequencer description
  // -------------------------------------------------------------------------

  function automatic bit guard_ok(input guard_e g, input addr_evt_t ev);
    case (g)
      GUARD_WL_FIRST: return ev.wl_first;
      GUARD_WL_LAST: return ev.wl_last;
      GUARD_EDGE: return ev.array_edge;
      default: return 1'b1;
    endcase
  endfunction

  function automatic int lowest(input logic [15:0] bits);
    for (int i = 0; i < 16; i++) if (bits[i]) return i;
    return -1;
  endfunction

  function automatic bit expand(input int max_steps);
    int pc;
    int sp;
    int loop_start[4];
    longint loop_count[4];
    longint loop_iter[4];
    logic [7:0] index;
    logic [15:0] vector;
    logic [15:0] old;
    logic [3:0] changed;
    bit inert;
    logic [4:0] events;
    int executed;
    logic [INSN_W-1:0] insn;
    opcode_e opc;

    pc = 0;
    sp = 0;
    index = 0;
    vector = 0;
    changed = 0;
    inert = 0;
    events = 0;
    executed = 0;
    exp_ops.delete();
    exp_sweeps.delete();
    exp_instr = 0;
    exp_rw = 0;

    forever begin
      if (++executed > max_steps) begin
        $display("  ERROR reference model ran away at pc %0d", pc);
        return 0;
      end
      insn = prog[pc];
      opc  = opcode_e'(insn[INSN_W-1-:4]);
      case (opc)
        OPC_ELEM: begin
          insn_elem_t h;
          insn_ext_t e;
          uop_t ops[16];
          sweep_t s;
          addr_tok_t toks[$];
          int n;
          h = insn_elem_t'(insn);
          n = int'(h.ops_m1) + 1;
          for (int i = 0; i < 4; i++) ops[i] = h.ops[i];
          for (int w = 1; w <= int'(h.ext_words); w++) begin
            e = insn_ext_t'(prog[pc+w]);
            for (int i = 0; i < 4; i++) ops[w*4+i] = e.ops[i];
          end
          s = '0;
          s.order = h.order;
          s.down = h.down;
          s.sel = h.sel;
          s.sel_arg = h.sel_arg;
          s.changed_class = changed;
          s.class_fn = h.class_fn;
          s.bank_lo = h.bank_lo[BANK_W-1:0];
          s.bank_hi = h.bank_hi[BANK_W-1:0];
          s.row_lo = h.row_lo;
          s.row_hi = h.row_hi;
          s.col_lo = h.col_lo;
          s.col_hi = h.col_hi;
          exp_sweeps.push_back(s);
          make_tokens(s, toks);
          events = 0;
          foreach (toks[t]) begin
            events |= toks[t].events;
            for (int k = 0; k < n; k++) begin
              if (toks[t].empty || !guard_ok(ops[k].guard, toks[t].events)) continue;
              for (int rep = 0; rep <= int'(ops[k].repeat_m1); rep++) begin
                gen_op_t g;
                bit pair;
                g = '0;
                g.kind = ops[k].write ? OPK_WRITE : OPK_READ;
                g.bank = toks[t].bank;
                g.col = toks[t].col;
                g.pcol = toks[t].pcol;
                case (ops[k].target)
                  TGT_CURRENT: begin
                    g.row  = toks[t].row;
                    g.prow = toks[t].prow;
                  end
                  TGT_DUMMY: begin
                    g.row  = toks[t].dummy_row;
                    g.prow = toks[t].dummy_prow;
                  end
                  TGT_CONJUGATE: begin
                    g.row  = toks[t].conj_row;
                    g.prow = toks[t].conj_prow;
                  end
                  default: begin
                    g.row  = toks[t].adj_row;
                    g.prow = toks[t].adj_prow;
                  end
                endcase
                case (ops[k].src)
                  SRC_ZERO:  g.value = 0;
                  SRC_ONE:   g.value = 1;
                  SRC_CLASS: g.value = vector[toks[t].cell_class];
                  default:   g.value = !vector[toks[t].cell_class];
                endcase
                g.compare = !ops[k].write && (ops[k].target != TGT_DUMMY);
                pair = (rep == int'(ops[k].repeat_m1)) && (k + 1 < n) && ops[k+1].link &&
                    guard_ok(ops[k+1].guard, toks[t].events);
                g.pair_first = pair;
                g.reread_ok = !ops[k].write && !(pair && ops[k+1].write);
                g.pattern = index;
                g.pc = PC_W'(pc);
                exp_ops.push_back(g);
                exp_rw++;
              end
            end
          end
          exp_instr++;
          pc += 1 + int'(h.ext_words);
        end
        OPC_LOOP: begin
          insn_loop_t l;
          l = insn_loop_t'(insn);
          loop_start[sp] = pc + 1;
          loop_count[sp] = (l.count == 0) ? 1 : longint'(l.count);
          loop_iter[sp] = 0;
          sp++;
          exp_instr++;
          pc++;
        end
        OPC_LOOP_END: begin
          exp_instr++;
          if (loop_iter[sp-1] + 1 >= loop_count[sp-1]) begin
            sp--;
            pc++;
          end else begin
            loop_iter[sp-1]++;
            pc = loop_start[sp-1];
          end
        end
        OPC_PAT: begin
          insn_pat_t p;
          p   = insn_pat_t'(insn);
          old = vector;
          case (p.op)
            PAT_SET_INDEX: index = p.index;
            PAT_STEP: index = index + 1;
            PAT_LOAD_ROM, PAT_STEP_LOAD: begin
              if (p.op == PAT_STEP_LOAD) index = index + 1;
              if (!p.rom2g) begin
                vector = {11'b0, rom_table[p.rom5][index]};
              end else if (group_table[index][p.half] >= 0) begin
                vector[group_table[index][p.half]] = !vector[group_table[index][p.half]];
              end
            end
            PAT_SET_CLASS: vector[p.class_idx] = 1;
            PAT_CLEAR_CLASS: vector[p.class_idx] = 0;
            PAT_TOGGLE_CLASS: vector[p.class_idx] = !vector[p.class_idx];
            default: vector = p.vector;
          endcase
          if (p.op != PAT_SET_INDEX && p.op != PAT_STEP) begin
            inert = (vector == old);
            if (vector != old) changed = 4'(lowest(vector ^ old));
          end
          exp_instr++;
          pc++;
        end
        OPC_BRANCH: begin
          insn_branch_t b;
          bit c;
          int lvl;
          b   = insn_branch_t'(insn);
          lvl = sp - 1 - int'(b.level);
          case (b.cond)
            COND_ALWAYS: c = 1;
            COND_CLASS_EQ: c = (vector[b.arg[3:0]] == vector[b.arg[7:4]]);
            COND_CLASS_NE: c = (vector[b.arg[3:0]] != vector[b.arg[7:4]]);
            COND_CHANGED_IS: c = (changed == b.arg[3:0]);
            COND_INERT: c = inert;
            COND_LOOP_ODD: c = (lvl >= 0) && loop_iter[lvl][0];
            COND_LOOP_LAST: c = (lvl >= 0) && (loop_iter[lvl] == loop_count[lvl] - 1);
            COND_AGEN_EVENT: c = (b.arg[2:0] < 5) && events[b.arg[2:0]];
            default: c = 0;
          endcase
          exp_instr++;
          pc = (c ^ b.negate) ? int'(b.target) : pc + 1;
        end
        OPC_PAUSE: begin
          insn_pause_t p;
          gen_op_t g;
          p = insn_pause_t'(insn);
          g = '0;
          g.kind = OPK_PAUSE;
          g.pc = PC_W'(pc);
          g.pause_m1 = PAUSE_CNT_W'(p.cycles - 1);
          exp_ops.push_back(g);
          exp_instr++;
          pc++;
        end
        OPC_END: begin
          gen_op_t g;
          g = '0;
          g.kind = OPK_END;
          g.pc = PC_W'(pc);
          exp_ops.push_back(g);
          exp_instr++;
          return 1;
        end
        default: begin
          $display("  ERROR reference model met opcode %0d at pc %0d", opc, pc);
          return 0;
        end
      endcase
    end
  endfunction

  // -------------------------------------------------------------------------
  // Test running
  // -------------------------------------------------------------------------

  task automatic knobs(input string mode);
    case (mode)
      "fixed": begin
        fetch_lat_min = 2;
        fetch_lat_max = 2;
        gnt_pct = 100;
        agen_lat_min = 2;
        agen_lat_max = 2;
        tok_pct = 100;
        ready_pct = 100;
        adv_pct = 100;
        reread_pct = 0;
      end
      "slow": begin
        fetch_lat_min = 1;
        fetch_lat_max = 9;
        gnt_pct = 40;
        agen_lat_min = 1;
        agen_lat_max = 6;
        tok_pct = 50;
        ready_pct = 50;
        adv_pct = 60;
        reread_pct = 5;
      end
      default: begin
        fetch_lat_min = 1;
        fetch_lat_max = 5;
        gnt_pct = 70;
        agen_lat_min = 1;
        agen_lat_max = 4;
        tok_pct = 85;
        ready_pct = 80;
        adv_pct = 85;
        reread_pct = 3;
      end
    endcase
  endtask

  task automatic pulse_start();
    seen_ops = 0;
    seen_rw = 0;
    seen_rereads = 0;
    seen_end = 0;
    seen_flush = 0;
    prev_pair = 0;
    abort_flag = 0;
    after_stop = 0;
    op_cycles.delete();
    tok_cycles.delete();
    boundary_wait = 0;
    if (!rst_n) begin
      // Start in the first cycle out of reset
      rst_n = 1'b1;
    end else begin
      @(negedge clk);
    end
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  task automatic wait_stop(output bit timed_out);
    int n;
    n = 0;
    timed_out = 0;
    while (running) begin
      @(negedge clk);
      if (++n > RUN_LIMIT) begin
        timed_out = 1;
        return;
      end
    end
    // Let the last transfer reach the checkers
    repeat (4) @(negedge clk);
  endtask

  task automatic finish_test(input string name);
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, test_errors);
    end
  endtask

  // Run the program to its end and compare everything
  task automatic run_full(input string name, input string mode);
    bit timed_out;
    test_errors = 0;
    knobs(mode);
    $display("test %s (%s): running", name, mode);
    if (!expand(2000000)) test_errors++;
    bound = BOUND_W'(exp_instr + exp_rw + 100000);
    pulse_start();
    wait_stop(timed_out);
    if (timed_out) begin
      $display("  ERROR time-out, %0d operations seen, %0d left", seen_ops, exp_ops.size());
      test_errors++;
    end
    if (!ended || !seen_end) begin
      $display("  ERROR program did not end (ended %0b)", ended);
      test_errors++;
    end
    if (exp_ops.size() != 0 || exp_sweeps.size() != 0) begin
      $display("  ERROR %0d operations and %0d sweeps never came", exp_ops.size(),
               exp_sweeps.size());
      test_errors++;
    end
    if (steps != BOUND_W'(exp_instr + exp_rw + seen_rereads)) begin
      $display("  ERROR steps %0d, expected %0d + %0d + %0d", steps, exp_instr, exp_rw,
               seen_rereads);
      test_errors++;
    end
    if (bound_err) begin
      $display("  ERROR bound error raised");
      test_errors++;
    end
    $display("  %0d operations, %0d steps", seen_ops, steps);
    finish_test(name);
  endtask

  // -------------------------------------------------------------------------
  // Programs
  // -------------------------------------------------------------------------

  task automatic prog_march_cm(input int rows, input int cols);
    clear_prog();
    put_elem('{w0()}, 0, 0, 1, 0, rows - 1, 0, cols - 1);
    put_elem('{r0(), w1()}, 0, 0, 1, 0, rows - 1, 0, cols - 1);
    put_elem('{r1(), w0()}, 0, 0, 1, 0, rows - 1, 0, cols - 1);
    put_elem('{r0(), w1()}, 1, 0, 1, 0, rows - 1, 0, cols - 1);
    put_elem('{r1(), w0()}, 1, 0, 1, 0, rows - 1, 0, cols - 1);
    put_elem('{r0()}, 0, 0, 1, 0, rows - 1, 0, cols - 1);
    put_end();
  endtask

  task automatic prog_md2();
    uop_t ops[$];
    clear_prog();
    put_pat(PAT_SET_VECTOR, 0, 0, 0, 16'hA5C3);
    put_pat(PAT_SET_INDEX, 0, 0, 7);
    // 16 operations over three extension words, pairs across word edges
    ops = '{
        mk(1, SRC_CLASS),
        mk(0, SRC_CLASS, TGT_CURRENT, 2),
        mk(1, SRC_CLASS_N, TGT_CURRENT, 0, 1),
        mk(0, SRC_CLASS_N),
        mk(1, SRC_ONE, TGT_CURRENT, 0, 1),
        mk(0, SRC_ONE, TGT_DUMMY),
        mk(0, SRC_ONE, TGT_CONJUGATE, 1),
        mk(1, SRC_ZERO, TGT_ADJOINING, 0, 1),
        mk(0, SRC_ZERO, TGT_ADJOINING, 3),
        mk(1, SRC_ONE, TGT_CONJUGATE),
        mk(0, SRC_ONE, TGT_CONJUGATE, 0, 1),
        mk(0, SRC_ONE, TGT_CURRENT, 0, 1),
        mk(1, SRC_ZERO, TGT_CURRENT, 1, 1),
        mk(0, SRC_ZERO, TGT_DUMMY, 15),
        mk(1, SRC_CLASS),
        mk(0, SRC_CLASS, TGT_CURRENT, 0, 1)
    };
    put_elem(ops, 0, 0, 1, 3, 4, 0, 2);
    put_pat(PAT_TOGGLE_CLASS, 0, 3);
    put_elem(ops, 1, 2, 2, 10, 11, 60, 63, SEL_CLASS, 3, CFN_TILE5);
    // Six operations, as in March B
    ops = '{r0(), w1(), r1(), w0(), r0(), w1()};
    ops[1].link = 1;
    put_elem(ops, 0, 0, 0, 0, 1, 0, 3);
    // Seven operations: one extension word, partly filled
    ops = '{
        w1(),
        r1(),
        mk(0, SRC_ONE, TGT_CURRENT, 4),
        w0(),
        r0(),
        mk(1, SRC_ONE, TGT_DUMMY),
        r1()
    };
    put_elem(ops, 1, 1, 1, 20, 20, 0, 5);
    // Bank fields wider than the build's bank address
    put_elem('{w1()}, 0, 9, 11, 7, 7, 1, 2);
    put_end();
  endtask

  task automatic prog_guards();
    uop_t ops[$];
    clear_prog();
    ops = '{
        mk(1, SRC_ONE, TGT_CURRENT, 0, 0, GUARD_WL_FIRST),
        mk(0, SRC_ONE),
        mk(0, SRC_ZERO, TGT_DUMMY, 1, 0, GUARD_WL_LAST),
        mk(1, SRC_ZERO, TGT_CURRENT, 0, 0, GUARD_EDGE),
        mk(0, SRC_ONE, TGT_CONJUGATE, 0, 1, GUARD_EDGE),
        mk(0, SRC_ONE, TGT_CURRENT, 0, 1, GUARD_WL_FIRST)
    };
    put_elem(ops, 0, 0, 0, 62, 63, 61, 63);
    put_elem(ops, 1, 0, 1, 0, 1, 0, 2);
    // Every operation guarded, so most tokens give nothing
    ops = '{
        mk(1, SRC_ONE, TGT_CURRENT, 0, 0, GUARD_WL_LAST),
        mk(0, SRC_ONE, TGT_CURRENT, 2, 1, GUARD_WL_LAST)
    };
    put_elem(ops, 0, 0, 0, 5, 6, 58, 63);
    put_end();
  endtask

  task automatic prog_loops();
    int b0;
    int b1;
    int b2;
    clear_prog();
    put_loop(2);
    put_pat(PAT_STEP);
    put_loop(3);
    put_pat(PAT_TOGGLE_CLASS, 0, 1);
    put_loop(2);
    put_elem('{mk(1, SRC_CLASS)}, 0, 0, 0, 1, 1, 0, 1);
    put_loop(3);
    b0 = put_branch(COND_LOOP_ODD, 0, 0);
    put_marker(100);
    set_target(b0, wp);
    b1 = put_branch(COND_LOOP_LAST, 1, 2);
    put_marker(101);
    set_target(b1, wp);
    b2 = put_branch(COND_LOOP_ODD, 0, 3);
    put_marker(102);
    set_target(b2, wp);
    put_elem('{r1(), w0()}, 0, 0, 0, 2, 2, 0, 0);
    put_loop_end();
    put_loop_end();
    put_loop_end();
    put_pat(PAT_STEP);
    put_loop_end();
    // Large count, short body
    put_loop(300);
    put_pat(PAT_STEP);
    put_loop_end();
    put_elem('{w0()}, 0, 0, 0, 3, 3, 0, 0);
    put_end();
  endtask

  task automatic prog_branches();
    int b;
    int row;
    clear_prog();
    row = 200;
    put_pat(PAT_SET_VECTOR, 0, 0, 0, 16'b0000_0000_0100_0110);
    // Class compares
    for (int neg = 0; neg < 2; neg++) begin
      b = put_branch(COND_CLASS_EQ, neg, 0, 8'h21);
      put_marker(row++);
      set_target(b, wp);
      b = put_branch(COND_CLASS_EQ, neg, 0, 8'h30);
      put_marker(row++);
      set_target(b, wp);
      b = put_branch(COND_CLASS_NE, neg, 0, 8'h21);
      put_marker(row++);
      set_target(b, wp);
      b = put_branch(COND_CLASS_NE, neg, 0, 8'h30);
      put_marker(row++);
      set_target(b, wp);
      b = put_branch(COND_ALWAYS, neg);
      put_marker(row++);
      set_target(b, wp);
    end
    // Changed class and inert flag
    put_pat(PAT_SET_CLASS, 0, 9);
    for (int c = 8; c < 11; c++) begin
      b = put_branch(COND_CHANGED_IS, 0, 0, c);
      put_marker(row++);
      set_target(b, wp);
    end
    b = put_branch(COND_INERT);
    put_marker(row++);
    set_target(b, wp);
    put_pat(PAT_SET_CLASS, 0, 9);
    b = put_branch(COND_INERT);
    put_marker(row++);
    set_target(b, wp);
    b = put_branch(COND_CHANGED_IS, 1, 0, 9);
    put_marker(row++);
    set_target(b, wp);
    // Address events of the element before, every bit index
    put_elem('{w0()}, 0, 0, 0, 30, 33, 62, 63);
    for (int e = 0; e < 8; e++) begin
      b = put_branch(COND_AGEN_EVENT, 0, 0, e);
      put_marker(row++);
      set_target(b, wp);
    end
    put_elem('{w0()}, 0, 0, 1, 1, 3, 1, 1);
    for (int e = 0; e < 8; e++) begin
      b = put_branch(COND_AGEN_EVENT, e[0], 0, e);
      put_marker(row++);
      set_target(b, wp);
    end
    // Loop conditions at every level, some with no loop open
    put_loop(2);
    put_loop(3);
    put_loop(1);
    put_loop(2);
    for (int lvl = 0; lvl < 4; lvl++) begin
      b = put_branch(COND_LOOP_ODD, 0, lvl);
      put_marker(row++);
      set_target(b, wp);
      b = put_branch(COND_LOOP_LAST, 0, lvl);
      put_marker(row++);
      set_target(b, wp);
    end
    put_loop_end();
    put_loop_end();
    put_loop_end();
    put_loop(4);
    for (int lvl = 0; lvl < 4; lvl++) begin
      b = put_branch(COND_LOOP_LAST, 1, lvl);
      put_marker(row++);
      set_target(b, wp);
    end
    put_loop_end();
    put_loop_end();
    put_end();
  endtask

  task automatic prog_pattern();
    int b;
    clear_prog();
    put_pat(PAT_LOAD_ROM, 0);
    put_elem('{mk(1, SRC_CLASS), mk(0, SRC_CLASS_N)}, 0, 0, 0, 0, 3, 0, 3);
    put_loop(70);
    put_pat(PAT_STEP_LOAD, 0);
    put_elem('{mk(1, SRC_CLASS)}, 0, 0, 0, 4, 4, 0, 3, SEL_CLASS_CHANGED);
    b = put_branch(COND_INERT, 1);
    put_marker(300);
    set_target(b, wp);
    put_loop_end();
    put_pat(PAT_SET_INDEX, 0, 0, 158);
    put_loop(5);
    put_pat(PAT_STEP_LOAD, 1);
    put_elem('{mk(0, SRC_CLASS)}, 0, 0, 0, 6, 6, 0, 7);
    put_pat(PAT_LOAD_ROM, 1);
    put_loop_end();
    put_pat(PAT_SET_INDEX, 0, 0, 254);
    put_pat(PAT_STEP);
    put_pat(PAT_STEP);
    put_pat(PAT_LOAD_ROM, 0);
    put_elem('{mk(0, SRC_CLASS)}, 0, 0, 0, 7, 7, 0, 3);
    put_pat(PAT_SET_VECTOR, 0, 0, 0, 16'hFFFF);
    put_pat(PAT_CLEAR_CLASS, 0, 15);
    put_pat(PAT_CLEAR_CLASS, 0, 15);
    put_pat(PAT_TOGGLE_CLASS, 0, 0);
    put_elem('{mk(0, SRC_CLASS_N)}, 0, 0, 0, 8, 9, 0, 7);
    put_pat(PAT_SET_VECTOR, 0, 0, 0, 16'h8000);
    put_elem('{mk(1, SRC_CLASS)}, 0, 0, 0, 8, 8, 0, 7);
    put_end();
  endtask

  // Two-group stepping over a small region, with indices past both ends of the table
  task automatic prog_two_group();
    int b;
    clear_prog();
    put_elem('{mk(1, SRC_CLASS)}, 0, 0, 0, 0, 3, 0, 3);
    put_loop(129);
    put_pat(PAT_STEP_LOAD, 0, 0, 0, 0, 1, 0);
    put_elem('{mk(1, SRC_CLASS)}, 0, 0, 0, 0, 1, 0, 1, SEL_CLASS_CHANGED);
    put_pat(PAT_LOAD_ROM, 1, 0, 0, 0, 1, 1);
    put_elem('{mk(0, SRC_CLASS), mk(0, SRC_CLASS_N)}, 0, 0, 0, 2, 3, 0, 1, SEL_CHANGED_BASES);
    b = put_branch(COND_CHANGED_IS, 0, 0, 7);
    put_marker(400);
    set_target(b, wp);
    put_loop_end();
    put_pat(PAT_STEP_LOAD, 0, 0, 0, 0, 1, 1);
    b = put_branch(COND_INERT, 1);
    put_marker(401);
    set_target(b, wp);
    put_pat(PAT_SET_INDEX, 0, 0, 0);
    put_pat(PAT_LOAD_ROM, 0, 0, 0, 0, 1, 0);
    put_elem('{mk(0, SRC_CLASS)}, 0, 0, 0, 0, 3, 0, 3);
    put_pat(PAT_SET_INDEX, 0, 0, 1);
    put_pat(PAT_LOAD_ROM, 1, 0, 0, 0, 1, 1);
    put_elem('{mk(0, SRC_CLASS)}, 0, 0, 0, 0, 3, 0, 3);
    put_end();
  endtask

  // Empty sweeps, alone and between full ones
  task automatic prog_empty();
    clear_prog();
    put_elem('{w1(), r1()}, 0, 0, 0, 0, 1, 0, 1, SEL_WL_LAST_TC);
    put_elem('{w0()}, 0, 0, 0, 0, 0, 0, 3);
    put_elem('{r0(), w1()}, 0, 0, 0, 1, 2, 0, 2, SEL_WL_LAST_TC);
    put_elem('{r0(), w1()}, 1, 0, 0, 0, 0, 0, 3);
    put_pat(PAT_SET_CLASS, 0, 1);
    put_elem('{r1()}, 0, 0, 0, 0, 1, 0, 1, SEL_WL_LAST_TC);
    put_end();
  endtask

  task automatic prog_pause();
    clear_prog();
    put_elem('{w1()}, 0, 0, 0, 0, 1, 0, 1);
    put_pause(1);
    put_pause(64'h1_0000_0000);
    put_elem('{r1(), w0()}, 0, 0, 0, 0, 1, 0, 1);
    put_pause(12345);
    put_loop(3);
    put_pause(2);
    put_elem('{r0()}, 0, 0, 0, 0, 0, 0, 0);
    put_loop_end();
    put_end();
  endtask

  // Elements of one operation over many words, for the throughput count
  task automatic prog_stream(input int rows);
    clear_prog();
    put_elem('{w0()}, 0, 0, 1, 0, rows - 1, 0, 63);
    put_pat(PAT_STEP_LOAD);
    put_elem('{r0()}, 0, 0, 1, 0, rows - 1, 0, 63);
    put_loop(2);
    put_pat(PAT_STEP);
    put_elem('{w1()}, 1, 0, 1, 0, rows - 1, 0, 63);
    put_loop_end();
    put_elem('{r1()}, 0, 0, 1, 0, rows - 1, 0, 63);
    put_end();
  endtask


  // Random legal programs: loops nest, branches stay inside their own block
  function automatic uop_t random_uop();
    uop_t u;
    u = uop_t'($urandom);
    u.repeat_m1 = ($urandom_range(3) == 0) ? REPEAT_W'($urandom_range(3)) : '0;
    if ($urandom_range(2) != 0) u.guard = GUARD_NONE;
    return u;
  endfunction

  task automatic random_block(input int depth);
    int items;
    int branches[$];
    int starts  [$];
    items = $urandom_range(5, 1);
    for (int i = 0; i < items && wp < PROG_DEPTH - 40; i++) begin
      starts.push_back(wp);
      case ($urandom_range(
          9
      ))
        0, 1, 2: begin
          uop_t ops [$];
          int   n;
          int   row;
          int   col;
          n = $urandom_range(16, 1);
          for (int k = 0; k < n; k++) ops.push_back(random_uop());
          row = $urandom_range(64);
          col = $urandom_range(61);
          put_elem(ops, $urandom_range(1), $urandom_range(2), $urandom_range(4, 2), row,
                   row + $urandom_range(1), col, col + $urandom_range(2), sel_e'($urandom_range(10
                   )), $urandom_range(15), class_fn_e'($urandom_range(8)), order_e'($urandom_range(2
                   )));
        end
        3, 4:
        put_pat(pat_op_e'($urandom_range(7)), $urandom_range(1), $urandom_range(15), $urandom_range(
                170), $urandom);
        5, 6:
        branches.push_back(
            put_branch(cond_e'($urandom_range(7)), $urandom_range(1), $urandom_range(3), $urandom));
        7: put_pause($urandom_range(3) == 0 ? 64'h1_0000_0000 : $urandom_range(100, 1));
        default: begin
          if (depth < LOOP_DEPTH) begin
            put_loop($urandom_range(3, 1));
            random_block(depth + 1);
            put_loop_end();
          end else begin
            put_pat(PAT_STEP);
          end
        end
      endcase
    end
    starts.push_back(wp);
    foreach (branches[i]) begin
      int later[$];
      later = starts.find(x) with (x > branches[i]);
      set_target(branches[i], later[$urandom_range(later.size()-1)]);
    end
  endtask

  task automatic prog_random();
    clear_prog();
    random_block(0);
    put_end();
  endtask

  // -------------------------------------------------------------------------
  // Special runs
  // -------------------------------------------------------------------------

  task automatic run_abort(input string name, input string mode, input int after_ops);
    bit timed_out;
    int n;
    int waited;
    test_errors = 0;
    knobs(mode);
    $display("test %s (%s): abort after %0d operations", name, mode, after_ops);
    if (!expand(2000000)) test_errors++;
    bound = '1;
    pulse_start();
    n = 0;
    while (seen_ops < after_ops && running && n < RUN_LIMIT) begin
      @(negedge clk);
      n++;
    end
    abort = 1'b1;
    @(negedge clk);
    abort  = 1'b0;
    waited = 0;
    while (running && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    if (running) begin
      $display("  ERROR still running after the abort");
      test_errors++;
    end
    if (seen_end || ended) begin
      $display("  ERROR OPK_END emitted after an abort");
      test_errors++;
    end
    if (!seen_flush) begin
      $display("  ERROR no address generator flush");
      test_errors++;
    end
    if (seen_ops > 0 && last_op.pair_first) begin
      $display("  ERROR the abort split a pair");
      test_errors++;
    end
    if (op_valid) begin
      $display("  ERROR operation still presented after the abort");
      test_errors++;
    end
    $display("  stopped %0d cycles after the abort, %0d operations transferred", waited, seen_ops);
    finish_test(name);
  endtask

  task automatic run_bound(input string name, input string mode, input longint delta,
                           input bit expect_end);
    bit timed_out;
    longint total;
    test_errors = 0;
    knobs(mode);
    reread_pct = 0;
    if (!expand(2000000)) test_errors++;
    total = exp_instr + exp_rw;
    bound = BOUND_W'(total + delta);
    $display("test %s (%s): %0d steps against a bound of %0d", name, mode, total, bound);
    pulse_start();
    wait_stop(timed_out);
    if (timed_out) begin
      $display("  ERROR time-out");
      test_errors++;
    end
    if (expect_end) begin
      if (!ended || bound_err || steps != BOUND_W'(total) || exp_ops.size() != 0) begin
        $display("  ERROR ended %0b, bound error %0b, steps %0d, %0d operations left", ended,
                 bound_err, steps, exp_ops.size());
        test_errors++;
      end
    end else begin
      if (ended || seen_end || !bound_err) begin
        $display("  ERROR ended %0b, end seen %0b, bound error %0b", ended, seen_end, bound_err);
        test_errors++;
      end
      // Two steps in the cycle the count passes, two more in the next, then pair partners
      if (steps > bound + 4 + after_stop) begin
        $display("  ERROR steps %0d ran past the bound %0d by more than 4 + %0d", steps, bound,
                 after_stop);
        test_errors++;
      end
      if (seen_ops > 0 && last_op.pair_first) begin
        $display("  ERROR the bound error split a pair");
        test_errors++;
      end
    end
    $display("  %0d operations, %0d steps, bound error %0b", seen_ops, steps, bound_err);
    finish_test(name);
  endtask

  // Count cycles without an operation inside and between elements
  task automatic run_throughput(input string name, input int rows);
    bit timed_out;
    int gaps_inside;
    int between;
    int own;
    int words;
    int first;
    test_errors = 0;
    knobs("fixed");
    $display("test %s: one-operation elements of %0d words", name, rows * 128);
    if (!expand(2000000)) test_errors++;
    bound = '1;
    pulse_start();
    wait_stop(timed_out);
    if (timed_out || !ended || exp_ops.size() != 0) begin
      $display("  ERROR run did not complete");
      test_errors++;
    end else begin
      words = rows * 128;
      gaps_inside = 0;
      between = 0;
      own = 0;
      for (int e = 0; e < 5; e++) begin
        first = e * words;
        gaps_inside += int'(op_cycles[first+words-1] - op_cycles[first]) - (words - 1);
        if (e > 0) between += int'(op_cycles[first] - op_cycles[first-1]) - 1;
        // A token taken in one cycle has its operation transferred two cycles later
        own += int'(op_cycles[first] - tok_cycles[e]) - 2;
        $display("  element %0d: first token taken at %0d, first operation at %0d", e,
                 tok_cycles[e], op_cycles[first]);
      end
      $display("  %0d cycles with the address generator waiting for a sweep", boundary_wait);
      own += int'(boundary_wait);
      $display("  %0d operations in %0d cycles, %0d gaps inside elements, %0d between elements",
               5 * words, op_cycles[5*words-1] - op_cycles[0] + 1, gaps_inside, between);
      $display("  %0d of the gaps are the sequencer's own, the rest the address generator's", own);
      if (gaps_inside != 0) begin
        $display("  ERROR gaps inside an element");
        test_errors++;
      end
      if (own != 0) begin
        $display("  ERROR the sequencer added gaps between elements");
        test_errors++;
      end
    end
    finish_test(name);
  endtask

  // Abort while fetches are in flight, then start a different program
  task automatic run_restart(input string name);
    bit timed_out;
    test_errors = 0;
    knobs("slow");
    fetch_lat_min = 8;
    fetch_lat_max = 12;
    gnt_pct = 100;
    $display("test %s: abort during fetch, restart with another program", name);
    prog_md2();
    if (!expand(2000000)) test_errors++;
    bound = '1;
    pulse_start();
    repeat (5) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    repeat (20) @(negedge clk);
    if (running || ended || seen_end) begin
      $display("  ERROR running %0b, ended %0b after the abort", running, ended);
      test_errors++;
    end
    prog_march_cm(2, 3);
    finish_test({name, " abort"});
    run_full({name, " rerun"}, "slow");
  endtask


  // Reset in mid-run, then start in the first cycle after reset
  task automatic run_reset(input string name);
    test_errors = 0;
    knobs("random");
    $display("test %s: reset in mid-run, start right after it", name);
    prog_md2();
    if (!expand(2000000)) test_errors++;
    bound = '1;
    pulse_start();
    repeat (60) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (tok_ready) begin
      $display("  ERROR token ready while in reset");
      test_errors++;
    end
    repeat (3) @(negedge clk);
    if (running || ended || op_valid || sweep_valid || fetch_req || bound_err || steps != 0) begin
      $display("  ERROR state left after reset");
      test_errors++;
    end
    finish_test({name, " reset"});
    prog_march_cm(3, 2);
    run_full({name, " rerun"}, "random");
  endtask

  // -------------------------------------------------------------------------
  // Sequence
  // -------------------------------------------------------------------------

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("sequencer bench, seed %0d, %0d banks", seed, BANKS);
    cfg   = '0;
    start = 0;
    abort = 0;
    bound = '1;
    knobs("fixed");

    // Read the ROM table through the bench copy
    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < 256; i++) begin
        rom_sel   = t[0];
        rom_index = 8'(i);
        #1;
        rom_table[t][i] = rom_valid ? rom_vector : '0;
      end
    end
    for (int i = 0; i < 256; i++) begin
      for (int h = 0; h < 2; h++) begin
        rom_index  = 8'(i);
        group_half = h[0];
        #1;
        group_table[i][h] = group_valid ? int'(group_class) : -1;
      end
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    prog_march_cm(4, 4);
    run_full("march_cm", "fixed");
    run_full("march_cm", "random");
    run_full("march_cm", "slow");
    prog_md2();
    run_full("md2", "fixed");
    run_full("md2", "random");
    run_full("md2", "slow");
    prog_guards();
    run_full("guards", "fixed");
    run_full("guards", "slow");
    prog_loops();
    run_full("loops", "fixed");
    run_full("loops", "random");
    prog_branches();
    run_full("branches", "fixed");
    run_full("branches", "slow");
    prog_pattern();
    run_full("pattern", "fixed");
    run_full("pattern", "random");
    prog_two_group();
    run_full("two_group", "fixed");
    run_full("two_group", "random");
    prog_empty();
    run_full("empty", "fixed");
    run_full("empty", "slow");
    prog_pause();
    run_full("pause", "fixed");
    run_full("pause", "slow");

    prog_md2();
    for (int i = 0; i < 6; i++) begin
      run_abort("abort_md2", (i % 2) ? "slow" : "random", 3 + $urandom_range(150));
    end
    prog_march_cm(8, 8);
    run_abort("abort_march", "fixed", 200);
    run_abort("abort_march", "random", 333);

    prog_march_cm(4, 4);
    run_bound("bound_exact", "random", 0, 1);
    run_bound("bound_one_short", "random", -1, 0);
    run_bound("bound_one_short", "fixed", -1, 0);
    prog_md2();
    run_bound("bound_half", "random", -300, 0);
    run_bound("bound_one_short", "slow", -1, 0);

    prog_stream(2);
    run_throughput("throughput", 2);

    for (int i = 0; i < 40; i++) begin
      string mode;
      mode = (i % 3 == 0) ? "fixed" : (i % 3 == 1) ? "random" : "slow";
      do begin
        prog_random();
      end while (!expand(
          200000
      ) || exp_ops.size() > 3000 || exp_ops.size() < 20);
      run_full($sformatf("random_%0d", i), mode);
      if (i % 8 == 7) begin
        run_abort($sformatf("random_%0d", i), "random", $urandom_range(seen_ops - 1));
      end
    end

    run_restart("restart");
    run_reset("reset");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sequencer bench failed");
    $finish;
  end

endmodule
