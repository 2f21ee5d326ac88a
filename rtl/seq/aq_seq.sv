// Microcode sequencer

module aq_seq
  import aq_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The configuration is part of the channel port list but not needed here.
    input  cfg_t                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_start,
    input  logic                    i_abort,
    input  logic      [BOUND_W-1:0] i_bound,
    input  logic                    i_adv_en,
    output logic                    o_fetch_req,
    output logic      [   PC_W-1:0] o_fetch_pc,
    input  logic                    i_fetch_gnt,
    input  logic                    i_fetch_valid,
    input  logic      [ INSN_W-1:0] i_fetch_insn,
    output logic                    o_sweep_valid,
    input  logic                    i_sweep_ready,
    output sweep_t                  o_sweep,
    input  logic                    i_tok_valid,
    output logic                    o_tok_ready,
    input  addr_tok_t               i_tok,
    output logic                    o_agen_flush,
    output logic                    o_op_valid,
    input  logic                    i_op_ready,
    output gen_op_t                 o_op,
    input  logic                    i_reread_issued,
    output logic                    o_running,
    output logic                    o_ended,
    output logic                    o_bound_err,
    output logic      [BOUND_W-1:0] o_steps
);

  typedef enum logic [2:0] {
    EX_IDLE     = 3'd0,
    EX_RUN      = 3'd1,
    EX_EXT      = 3'd2,
    EX_END_EMIT = 3'd3,
    EX_DONE     = 3'd4
  } ex_state_e;

  ex_state_e state_r;
  ex_state_e state_nxt;
  logic running_r;
  logic ended_r;
  logic abort_r;
  logic flush_r;
  logic [1:0] ext_idx_r;
  logic [1:0] ext_words_r;
  logic [PC_W-1:0] end_pc_r;

  // Pattern state
  logic [PAT_IDX_W-1:0] pat_index_r;
  logic [CLASSES-1:0] vector_r;
  logic [CLASS_W-1:0] changed_r;
  logic inert_r;

  // Instruction queue head
  logic head_valid;
  logic [INSN_W-1:0] head;
  logic [PC_W-1:0] head_pc;
  opcode_e opcode;
  /* verilator lint_off UNUSEDSIGNAL */
  // Each view of the head word reads only its own fields.
  insn_elem_t head_elem;
  insn_loop_t head_loop;
  insn_pat_t head_pat;
  insn_branch_t head_branch;
  insn_pause_t head_pause;
  /* verilator lint_on UNUSEDSIGNAL */

  // Executor controls
  logic halt;
  logic stop_take;
  logic exec_ok;
  logic pop;
  logic redirect;
  logic [PC_W-1:0] redirect_pc;
  logic instr_step;
  logic word_valid;
  logic [1:0] word_idx;
  logic word_last;
  logic loop_enter;
  logic loop_end;
  logic pat_apply;
  logic ctl_valid;
  gen_op_t ctl_op;

  // Unit outputs
  logic pend_free;
  logic ctl_ready;
  logic elem_idle;
  logic out_empty;
  logic evt_ready;
  logic [AGEN_EVENTS-1:0] evt;
  logic stop_ok;
  logic rw_xfer;
  logic end_xfer;
  logic loop_last;
  logic [PC_W-1:0] loop_body_pc;
  logic sel_odd;
  logic sel_last;
  logic bound_err;

  // Pattern and branch evaluation
  logic [PAT_IDX_W-1:0] rom_index;
  logic [EULER_VEC_W-1:0] rom_vector;
  logic rom_valid;
  logic [2:0] group_class;
  logic group_valid;
  logic [PAT_IDX_W-1:0] pat_index_nxt;
  logic [CLASSES-1:0] vector_nxt;
  logic [CLASSES-1:0] vector_diff;
  logic vector_changes;
  logic condition;
  logic taken;

  function automatic logic [CLASS_W-1:0] lowest_class(input logic [CLASSES-1:0] bits);
    logic [CLASS_W-1:0] index;
    index = '0;
    for (int i = CLASSES - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = CLASS_W'(i);
      end
    end
    return index;
  endfunction

  // Decode the queue head
  assign opcode = opcode_e'(head[INSN_W-1-:4]);
  assign head_elem = insn_elem_t'(head);
  assign head_loop = insn_loop_t'(head);
  assign head_pat = insn_pat_t'(head);
  assign head_branch = insn_branch_t'(head);
  assign head_pause = insn_pause_t'(head);

  // Stop on abort or bound error, between pairs only
  assign halt = abort_r || bound_err;
  assign stop_take = running_r && halt && stop_ok;
  assign exec_ok = running_r && !halt && head_valid;

  // Pattern unit
  assign rom_index = (head_pat.op == PAT_STEP_LOAD) ? pat_index_r + 1'b1 : pat_index_r;

  aq_euler_rom u_rom (
      .i_rom5  (head_pat.rom5),
      .i_index (rom_index),
      .o_vector(rom_vector),
      .o_valid (rom_valid)
  );

  aq_two_group_table u_two_group (
      .i_index(rom_index),
      .i_half (head_pat.half),
      .o_class(group_class),
      .o_valid(group_valid)
  );

  always_comb begin
    pat_index_nxt = pat_index_r;
    vector_nxt = vector_r;
    vector_changes = 1'b1;
    case (head_pat.op)
      PAT_SET_INDEX: begin
        pat_index_nxt  = head_pat.index;
        vector_changes = 1'b0;
      end
      PAT_STEP: begin
        pat_index_nxt  = pat_index_r + 1'b1;
        vector_changes = 1'b0;
      end
      PAT_LOAD_ROM, PAT_STEP_LOAD: begin
        pat_index_nxt = rom_index;
        if (!head_pat.rom2g) begin
          vector_nxt = CLASSES'(rom_valid ? rom_vector : '0);
        end else if (group_valid) begin
          vector_nxt[CLASS_W'(group_class)] = !vector_r[CLASS_W'(group_class)];
        end
      end
      PAT_SET_CLASS: vector_nxt[head_pat.class_idx] = 1'b1;
      PAT_CLEAR_CLASS: vector_nxt[head_pat.class_idx] = 1'b0;
      PAT_TOGGLE_CLASS: vector_nxt[head_pat.class_idx] = !vector_r[head_pat.class_idx];
      default: vector_nxt = head_pat.vector;
    endcase
  end

  assign vector_diff = vector_nxt ^ vector_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_start) begin
      pat_index_r <= '0;
      vector_r    <= '0;
      changed_r   <= '0;
      inert_r     <= 1'b0;
    end else if (pat_apply) begin
      pat_index_r <= pat_index_nxt;
      if (vector_changes) begin
        vector_r <= vector_nxt;
        inert_r  <= (vector_diff == '0);
        if (vector_diff != '0) begin
          changed_r <= lowest_class(vector_diff);
        end
      end
    end
  end

  // Branch condition
  always_comb begin
    case (head_branch.cond)
      COND_ALWAYS: condition = 1'b1;
      COND_CLASS_EQ: condition = (vector_r[head_branch.arg[3:0]] == vector_r[head_branch.arg[7:4]]);
      COND_CLASS_NE: condition = (vector_r[head_branch.arg[3:0]] != vector_r[head_branch.arg[7:4]]);
      COND_CHANGED_IS: condition = (changed_r == head_branch.arg[3:0]);
      COND_INERT: condition = inert_r;
      COND_LOOP_ODD: condition = sel_odd;
      COND_LOOP_LAST: condition = sel_last;
      COND_AGEN_EVENT:
      condition = (head_branch.arg[2:0] < 3'(AGEN_EVENTS)) && evt[head_branch.arg[2:0]];
      default: condition = 1'b0;
    endcase
  end

  assign taken = condition ^ head_branch.negate;

  // Execute the queue head
  always_comb begin
    state_nxt   = state_r;
    pop         = 1'b0;
    redirect    = 1'b0;
    redirect_pc = head_branch.target;
    instr_step  = 1'b0;
    word_valid  = 1'b0;
    word_idx    = '0;
    word_last   = 1'b0;
    loop_enter  = 1'b0;
    loop_end    = 1'b0;
    pat_apply   = 1'b0;
    ctl_valid   = 1'b0;
    ctl_op      = '0;

    case (state_r)
      EX_RUN: begin
        if (exec_ok) begin
          case (opcode)
            OPC_ELEM: begin
              if (pend_free) begin
                word_valid = 1'b1;
                word_last  = (head_elem.ext_words == '0);
                pop        = 1'b1;
                instr_step = word_last;
                if (!word_last) begin
                  state_nxt = EX_EXT;
                end
              end
            end
            OPC_LOOP: begin
              loop_enter = 1'b1;
              instr_step = 1'b1;
              pop        = 1'b1;
            end
            OPC_LOOP_END: begin
              loop_end    = 1'b1;
              instr_step  = 1'b1;
              pop         = loop_last;
              redirect    = !loop_last;
              redirect_pc = loop_body_pc;
            end
            OPC_PAT: begin
              pat_apply  = 1'b1;
              instr_step = 1'b1;
              pop        = 1'b1;
            end
            OPC_BRANCH: begin
              if ((head_branch.cond != COND_AGEN_EVENT) || evt_ready) begin
                instr_step = 1'b1;
                pop        = !taken;
                redirect   = taken;
              end
            end
            OPC_PAUSE: begin
              ctl_valid       = 1'b1;
              ctl_op.kind     = OPK_PAUSE;
              ctl_op.pc       = head_pc;
              ctl_op.pause_m1 = PAUSE_CNT_W'(head_pause.cycles - 1'b1);
              instr_step      = ctl_ready;
              pop             = ctl_ready;
            end
            OPC_END: begin
              if (elem_idle && out_empty) begin
                instr_step = 1'b1;
                pop        = 1'b1;
                state_nxt  = EX_END_EMIT;
              end
            end
            default: begin
              pop = 1'b1;
            end
          endcase
        end
      end

      EX_EXT: begin
        if (exec_ok) begin
          word_valid = 1'b1;
          word_idx   = ext_idx_r;
          word_last  = (ext_idx_r == ext_words_r);
          pop        = 1'b1;
          instr_step = word_last;
          if (word_last) begin
            state_nxt = EX_RUN;
          end
        end
      end

      // Emit the end a cycle after its step, so a bound error from that step
      // withdraws it before it can be transferred.
      EX_END_EMIT: begin
        if (running_r && !halt) begin
          ctl_valid   = 1'b1;
          ctl_op.kind = OPK_END;
          ctl_op.pc   = end_pc_r;
          if (ctl_ready) begin
            state_nxt = EX_DONE;
          end
        end
      end

      default: ;
    endcase

    if (i_start) begin
      state_nxt = EX_RUN;
    end else if (stop_take) begin
      state_nxt = EX_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r     <= EX_IDLE;
      ext_idx_r   <= '0;
      ext_words_r <= '0;
      end_pc_r    <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_r == EX_RUN && word_valid) begin
        ext_idx_r   <= 2'd1;
        ext_words_r <= head_elem.ext_words;
      end else if (word_valid) begin
        ext_idx_r <= ext_idx_r + 1'b1;
      end
      if (state_r == EX_RUN && opcode == OPC_END) begin
        end_pc_r <= head_pc;
      end
    end
  end

  // Run state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_r <= 1'b0;
      ended_r   <= 1'b0;
      abort_r   <= 1'b0;
      flush_r   <= 1'b0;
    end else if (i_start) begin
      running_r <= 1'b1;
      ended_r   <= 1'b0;
      abort_r   <= 1'b0;
      flush_r   <= 1'b0;
    end else begin
      flush_r <= stop_take;
      if (stop_take || end_xfer) begin
        running_r <= 1'b0;
      end
      if (end_xfer) begin
        ended_r <= 1'b1;
      end
      if (i_abort && running_r) begin
        abort_r <= 1'b1;
      end
    end
  end

  assign o_running = running_r;
  assign o_ended = ended_r;
  assign o_agen_flush = flush_r;

  aq_seq_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_enable     (running_r && !halt && ((state_r == EX_RUN) || (state_r == EX_EXT))),
      .i_restart    (i_start || redirect || stop_take),
      .i_restart_pc (i_start ? '0 : redirect_pc),
      .o_fetch_req  (o_fetch_req),
      .o_fetch_pc   (o_fetch_pc),
      .i_fetch_gnt  (i_fetch_gnt),
      .i_fetch_valid(i_fetch_valid),
      .i_fetch_insn (i_fetch_insn),
      .o_insn_valid (head_valid),
      .o_insn       (head),
      .o_insn_pc    (head_pc),
      .i_insn_pop   (pop)
  );

  aq_seq_loops u_loops (
      .clk       (clk),
      .rst_n     (rst_n),
      .i_clear   (i_start),
      .i_enter   (loop_enter),
      .i_count   (head_loop.count),
      .i_body_pc (head_pc + 1'b1),
      .i_end     (loop_end),
      .o_last    (loop_last),
      .o_body_pc (loop_body_pc),
      .i_level   (head_branch.level),
      .o_sel_odd (sel_odd),
      .o_sel_last(sel_last)
  );

  aq_seq_elem u_elem (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_clear      (i_start || stop_take),
      .i_halt       (halt || !running_r),
      .i_adv_en     (i_adv_en),
      .i_word_valid (word_valid),
      .i_word_idx   (word_idx),
      .i_word_last  (word_last),
      .i_word       (head),
      .i_word_pc    (head_pc),
      .i_pattern    (pat_index_r),
      .i_vector     (vector_r),
      .i_changed    (changed_r),
      .o_pend_free  (pend_free),
      .i_ctl_valid  (ctl_valid),
      .i_ctl_op     (ctl_op),
      .o_ctl_ready  (ctl_ready),
      .o_sweep_valid(o_sweep_valid),
      .i_sweep_ready(i_sweep_ready),
      .o_sweep      (o_sweep),
      .i_tok_valid  (i_tok_valid),
      .o_tok_ready  (o_tok_ready),
      .i_tok        (i_tok),
      .o_op_valid   (o_op_valid),
      .i_op_ready   (i_op_ready),
      .o_op         (o_op),
      .o_idle       (elem_idle),
      .o_out_empty  (out_empty),
      .o_evt_ready  (evt_ready),
      .o_evt        (evt),
      .o_stop_ok    (stop_ok),
      .o_rw_xfer    (rw_xfer),
      .o_end_xfer   (end_xfer)
  );

  aq_seq_steps u_steps (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_clear    (i_start),
      .i_instr    (instr_step),
      .i_op       (rw_xfer),
      .i_reread   (i_reread_issued),
      .i_bound    (i_bound),
      .o_steps    (o_steps),
      .o_bound_err(bound_err)
  );

  assign o_bound_err = bound_err;

`ifndef SYNTHESIS
  a_fetch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (o_fetch_req && !i_fetch_gnt) |=> (o_fetch_req && $stable(
      o_fetch_pc
  )));
  a_sweep_stable :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (o_sweep_valid && !i_sweep_ready) |=> (o_sweep_valid && $stable(
      o_sweep
  )) || halt);
  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (o_op_valid && !i_op_ready) |=> (o_op_valid && $stable(
      o_op
  )) || halt);
  a_stop_between_pairs :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (o_op_valid && i_op_ready && o_op.pair_first) |=> !stop_take || o_op_valid);
  a_bound_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((o_steps > i_bound) && !i_start) |=> o_bound_err);
  a_pair_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n || i_start)
                   (o_op_valid && i_op_ready && o_op.pair_first) |=> o_op_valid);
  a_no_ops_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) !o_running |-> !o_op_valid);
  a_ended_not_running :
  assert property (@(posedge clk) disable iff (!rst_n) o_ended |-> !o_running);
`endif

endmodule
