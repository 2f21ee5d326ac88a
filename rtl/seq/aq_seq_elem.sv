// Sequencer element expander

module aq_seq_elem
  import aq_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        i_clear,
    input  logic                        i_halt,
    input  logic                        i_adv_en,
    // Element words from the executor
    input  logic                        i_word_valid,
    input  logic      [            1:0] i_word_idx,
    input  logic                        i_word_last,
    input  logic      [     INSN_W-1:0] i_word,
    input  logic      [       PC_W-1:0] i_word_pc,
    input  logic      [  PAT_IDX_W-1:0] i_pattern,
    input  logic      [    CLASSES-1:0] i_vector,
    input  logic      [    CLASS_W-1:0] i_changed,
    output logic                        o_pend_free,
    // Pause and end operations from the executor
    input  logic                        i_ctl_valid,
    input  gen_op_t                     i_ctl_op,
    output logic                        o_ctl_ready,
    // Sweep and tokens
    output logic                        o_sweep_valid,
    input  logic                        i_sweep_ready,
    output sweep_t                      o_sweep,
    input  logic                        i_tok_valid,
    output logic                        o_tok_ready,
    input  addr_tok_t                   i_tok,
    // Operations
    output logic                        o_op_valid,
    input  logic                        i_op_ready,
    output gen_op_t                     o_op,
    // Status
    output logic                        o_idle,
    output logic                        o_out_empty,
    output logic                        o_evt_ready,
    output logic      [AGEN_EVENTS-1:0] o_evt,
    output logic                        o_stop_ok,
    output logic                        o_rw_xfer,
    output logic                        o_end_xfer
);

  // Token fields kept while its operations are expanded
  typedef struct packed {
    logic [BANK_W-1:0]  bank;
    logic [ROW_W-1:0]   row;
    logic [COL_W-1:0]   col;
    logic [ROW_W-1:0]   prow;
    logic [COL_W-1:0]   pcol;
    logic [ROW_W-1:0]   dummy_row;
    logic [ROW_W-1:0]   dummy_prow;
    logic [ROW_W-1:0]   conj_row;
    logic [ROW_W-1:0]   conj_prow;
    logic [ROW_W-1:0]   adj_row;
    logic [ROW_W-1:0]   adj_prow;
    logic [CLASS_W-1:0] cell_class;
  } tok_addr_t;

  // Pending element, loaded by the executor
  uop_t [MAX_OPS-1:0] pend_ops_r;
  logic [OP_IDX_W-1:0] pend_ops_m1_r;
  logic [PC_W-1:0] pend_pc_r;
  logic [PAT_IDX_W-1:0] pend_pattern_r;
  logic [CLASSES-1:0] pend_vector_r;
  logic pend_busy_r;
  logic sweep_valid_r;
  sweep_t sweep_r;

  // Active element, being expanded
  uop_t [MAX_OPS-1:0] act_ops_r;
  logic [OP_IDX_W-1:0] act_ops_m1_r;
  logic [PC_W-1:0] act_pc_r;
  logic [PAT_IDX_W-1:0] act_pattern_r;
  logic [CLASSES-1:0] act_vector_r;
  logic act_open_r;
  logic [AGEN_EVENTS-1:0] evt_acc_r;
  logic [AGEN_EVENTS-1:0] evt_last_r;

  // Current token
  logic tok_valid_r;
  tok_addr_t tok_r;
  logic [MAX_OPS-1:0] mask_r;
  logic [OP_IDX_W-1:0] k_r;
  logic [REPEAT_W-1:0] rep_r;

  // Output register
  logic op_valid_r;
  gen_op_t op_r;
  logic pair_open_r;

  logic out_valid;
  logic xfer;
  logic partner_load;
  logic load_ok;
  logic exp_emit;
  logic [MAX_OPS-1:0] above_mask;
  logic [MAX_OPS-1:0] mask_after;
  logic more_after;
  logic [OP_IDX_W-1:0] next_k;
  logic tok_finish;
  logic slot_free;
  logic tok_take;
  logic new_elem;
  uop_t [MAX_OPS-1:0] src_ops;
  logic [OP_IDX_W-1:0] src_ops_m1;
  logic [MAX_OPS-1:0] mask_new;
  logic [OP_IDX_W-1:0] first_k;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields of these operations are read here.
  uop_t cur_uop;
  uop_t pair_uop;
  insn_elem_t hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pair_here;
  gen_op_t exp_op;
  logic ctl_take;
  uop_t [OPS_PER_WORD-1:0] ext_ops;

  function automatic logic guard_holds(input guard_e guard, input logic wl_first,
                                       input logic wl_last, input logic array_edge);
    case (guard)
      GUARD_WL_FIRST: return wl_first;
      GUARD_WL_LAST: return wl_last;
      GUARD_EDGE: return array_edge;
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic [OP_IDX_W-1:0] lowest_set(input logic [MAX_OPS-1:0] bits);
    logic [OP_IDX_W-1:0] index;
    index = '0;
    for (int i = MAX_OPS - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = OP_IDX_W'(i);
      end
    end
    return index;
  endfunction

  // Withdraw an operation at a stop unless it completes a pair
  assign out_valid = op_valid_r && !(i_halt && !pair_open_r);
  assign xfer = out_valid && i_op_ready;
  assign partner_load = xfer && op_r.pair_first;
  assign load_ok = (!op_valid_r || i_op_ready) && ((i_adv_en && !i_halt) || partner_load);
  assign exp_emit = load_ok && tok_valid_r;

  // Find the next operation of this token
  assign above_mask = ~((MAX_OPS'(2) << k_r) - 1'b1);
  assign mask_after = mask_r & above_mask;
  assign more_after = |mask_after;
  assign next_k = lowest_set(mask_after);
  assign tok_finish = tok_valid_r && (rep_r == '0) && !more_after;
  assign slot_free = !tok_valid_r || tok_finish;

  // Accept a token for the active or the pending element. Tokens are refused
  // in reset, before the first clock edge has cleared the state.
  assign new_elem = !act_open_r;
  assign o_tok_ready = rst_n && load_ok && !i_halt && slot_free && (act_open_r || pend_busy_r);
  assign tok_take = i_tok_valid && o_tok_ready;
  assign src_ops = new_elem ? pend_ops_r : act_ops_r;
  assign src_ops_m1 = new_elem ? pend_ops_m1_r : act_ops_m1_r;

  always_comb begin
    for (int k = 0; k < MAX_OPS; k++) begin
      mask_new[k] = (OP_IDX_W'(k) <= src_ops_m1) && !i_tok.empty && guard_holds(
          src_ops[k].guard, i_tok.events.wl_first, i_tok.events.wl_last, i_tok.events.array_edge);
    end
  end

  assign first_k = lowest_set(mask_new);

  // Build the operation for the current token
  assign cur_uop = act_ops_r[k_r];
  assign pair_uop = act_ops_r[k_r+1'b1];
  assign pair_here = (rep_r == '0) && (k_r != OP_IDX_W'(MAX_OPS - 1)) && mask_r[k_r+1'b1]
      && pair_uop.link;

  always_comb begin
    exp_op = '0;
    exp_op.kind = cur_uop.write ? OPK_WRITE : OPK_READ;
    exp_op.bank = tok_r.bank;
    exp_op.col = tok_r.col;
    exp_op.pcol = tok_r.pcol;
    case (cur_uop.target)
      TGT_DUMMY: begin
        exp_op.row  = tok_r.dummy_row;
        exp_op.prow = tok_r.dummy_prow;
      end
      TGT_CONJUGATE: begin
        exp_op.row  = tok_r.conj_row;
        exp_op.prow = tok_r.conj_prow;
      end
      TGT_ADJOINING: begin
        exp_op.row  = tok_r.adj_row;
        exp_op.prow = tok_r.adj_prow;
      end
      default: begin
        exp_op.row  = tok_r.row;
        exp_op.prow = tok_r.prow;
      end
    endcase
    case (cur_uop.src)
      SRC_ONE: exp_op.value = 1'b1;
      SRC_CLASS: exp_op.value = act_vector_r[tok_r.cell_class];
      SRC_CLASS_N: exp_op.value = !act_vector_r[tok_r.cell_class];
      default: exp_op.value = 1'b0;
    endcase
    exp_op.compare = !cur_uop.write && (cur_uop.target != TGT_DUMMY);
    exp_op.pair_first = pair_here;
    exp_op.reread_ok = !cur_uop.write && !(pair_here && pair_uop.write);
    exp_op.pattern = act_pattern_r;
    exp_op.pc = act_pc_r;
  end

  // Step through repeats, operations and tokens
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      tok_valid_r <= 1'b0;
      act_open_r  <= 1'b0;
      evt_acc_r   <= '0;
      evt_last_r  <= '0;
      k_r         <= '0;
      rep_r       <= '0;
      mask_r      <= '0;
    end else if (tok_take) begin
      tok_valid_r <= |mask_new;
      mask_r      <= mask_new;
      k_r         <= first_k;
      rep_r       <= src_ops[first_k].repeat_m1;
      act_open_r  <= !i_tok.events.sweep_last;
      evt_acc_r   <= new_elem ? i_tok.events : (evt_acc_r | i_tok.events);
      if (i_tok.events.sweep_last) begin
        evt_last_r <= new_elem ? i_tok.events : (evt_acc_r | i_tok.events);
      end
    end else if (exp_emit) begin
      if (rep_r != '0) begin
        rep_r <= rep_r - 1'b1;
      end else if (more_after) begin
        k_r   <= next_k;
        rep_r <= act_ops_r[next_k].repeat_m1;
      end else begin
        tok_valid_r <= 1'b0;
      end
    end
  end

  // Hold the token address (no reset needed)
  always_ff @(posedge clk) begin
    if (tok_take) begin
      tok_r.bank       <= i_tok.bank;
      tok_r.row        <= i_tok.row;
      tok_r.col        <= i_tok.col;
      tok_r.prow       <= i_tok.prow;
      tok_r.pcol       <= i_tok.pcol;
      tok_r.dummy_row  <= i_tok.dummy_row;
      tok_r.dummy_prow <= i_tok.dummy_prow;
      tok_r.conj_row   <= i_tok.conj_row;
      tok_r.conj_prow  <= i_tok.conj_prow;
      tok_r.adj_row    <= i_tok.adj_row;
      tok_r.adj_prow   <= i_tok.adj_prow;
      tok_r.cell_class <= i_tok.cell_class;
    end
  end

  // Promote the pending element on its first token
  always_ff @(posedge clk) begin
    if (tok_take && new_elem) begin
      act_ops_r     <= pend_ops_r;
      act_ops_m1_r  <= pend_ops_m1_r;
      act_pc_r      <= pend_pc_r;
      act_pattern_r <= pend_pattern_r;
      act_vector_r  <= pend_vector_r;
    end
  end

  // Load the pending element word by word
  assign hdr = insn_elem_t'(i_word);
  assign ext_ops = i_word[OPS_PER_WORD*UOP_W-1:0];

  always_ff @(posedge clk) begin
    if (i_word_valid) begin
      if (i_word_idx == '0) begin
        pend_ops_r[OPS_PER_WORD-1:0] <= hdr.ops;
        pend_ops_m1_r                <= hdr.ops_m1;
        pend_pc_r                    <= i_word_pc;
        pend_pattern_r               <= i_pattern;
        pend_vector_r                <= i_vector;
        sweep_r.order                <= hdr.order;
        sweep_r.down                 <= hdr.down;
        sweep_r.sel                  <= hdr.sel;
        sweep_r.sel_arg              <= hdr.sel_arg;
        sweep_r.changed_class        <= i_changed;
        sweep_r.class_fn             <= hdr.class_fn;
        sweep_r.bank_lo              <= hdr.bank_lo[BANK_W-1:0];
        sweep_r.bank_hi              <= hdr.bank_hi[BANK_W-1:0];
        sweep_r.row_lo               <= hdr.row_lo;
        sweep_r.row_hi               <= hdr.row_hi;
        sweep_r.col_lo               <= hdr.col_lo;
        sweep_r.col_hi               <= hdr.col_hi;
      end else begin
        pend_ops_r[i_word_idx*OPS_PER_WORD+:OPS_PER_WORD] <= ext_ops;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      pend_busy_r   <= 1'b0;
      sweep_valid_r <= 1'b0;
    end else begin
      if (i_word_valid && i_word_last) begin
        pend_busy_r <= 1'b1;
      end else if (tok_take && new_elem) begin
        pend_busy_r <= 1'b0;
      end
      if (i_word_valid && i_word_last) begin
        sweep_valid_r <= 1'b1;
      end else if (i_sweep_ready) begin
        sweep_valid_r <= 1'b0;
      end
    end
  end

  // Take a pause or end once every earlier operation has left the expander
  assign o_idle = !tok_valid_r && !act_open_r && !pend_busy_r;
  assign ctl_take = i_ctl_valid && load_ok && o_idle;
  assign o_ctl_ready = ctl_take;

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      op_valid_r  <= 1'b0;
      pair_open_r <= 1'b0;
    end else begin
      if (exp_emit || ctl_take) begin
        op_valid_r <= 1'b1;
      end else if (xfer) begin
        op_valid_r <= 1'b0;
      end
      if (xfer) begin
        pair_open_r <= op_r.pair_first;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (exp_emit) begin
      op_r <= exp_op;
    end else if (ctl_take) begin
      op_r <= i_ctl_op;
    end
  end

  // Status
  assign o_pend_free = !pend_busy_r;
  assign o_sweep_valid = sweep_valid_r;
  assign o_sweep = sweep_r;
  assign o_op_valid = out_valid;
  assign o_op = op_r;
  assign o_out_empty = !op_valid_r;
  assign o_evt_ready = !pend_busy_r && !act_open_r;
  assign o_evt = evt_last_r;
  assign o_stop_ok = !(pair_open_r && op_valid_r && !xfer) && !partner_load;
  assign o_rw_xfer = xfer && ((op_r.kind == OPK_READ) || (op_r.kind == OPK_WRITE));
  assign o_end_xfer = xfer && (op_r.kind == OPK_END);

`ifndef SYNTHESIS
  a_pair_partner_follows :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   partner_load |-> exp_emit && cur_uop.link);
  a_pair_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   (o_op_valid && i_op_ready && o_op.pair_first) |=> o_op_valid);
  a_token_owner :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   tok_take |-> (act_open_r || pend_busy_r));
  a_word_into_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear) i_word_valid |-> !pend_busy_r);
  a_ctl_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || i_clear)
                   ctl_take |-> !tok_valid_r && !partner_load);
`endif

endmodule
