// Refresh, pause and start PREA sequencing

module aq_sched_maint
  import aq_pkg::*;
  import aq_sched_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     i_start,
    input  logic                     i_start_prea,
    input  logic                     i_active,
    input  logic                     i_stopped,
    input  logic                     i_abort,
    input  logic                     i_close_begin,
    input  logic                     i_pause_head,
    input  logic   [PAUSE_CNT_W-1:0] i_pause_length_m1,
    input  logic                     i_drained_ok,
    input  logic                     i_reread_valid,
    input  logic                     i_lanes_idle,
    input  logic                     i_row_out_valid,
    input  logic                     i_prea_hs,
    input  logic                     i_ref_hs,
    input  logic   [   T_REFI_W-1:0] i_t_refi,
    output maint_e                   o_state,
    output logic                     o_quiesce,
    output logic                     o_refresh_due,
    output logic                     o_pausing,
    output logic                     o_pause_last
);

  maint_e maint_r;
  maint_e maint_nxt;
  logic   refresh_wanted;
  logic   pause_begin;

  aq_sched_refresh u_refresh (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_restart(i_start || i_ref_hs),
      .i_t_refi (i_t_refi),
      .o_due    (o_refresh_due)
  );

  aq_sched_pause u_pause (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_clear    (i_start || i_abort),
      .i_begin    (pause_begin),
      .i_length_m1(i_pause_length_m1),
      .o_pausing  (o_pausing),
      .o_last     (o_pause_last)
  );

  assign pause_begin = i_prea_hs && (maint_r == MAINT_PAUSE_PREA);

  assign refresh_wanted = o_refresh_due && i_active;
  assign o_quiesce = (maint_r != MAINT_IDLE) || refresh_wanted;
  assign o_state = maint_r;

  // Step the sequence at the PREA and REF handshakes
  always_comb begin
    maint_nxt = maint_r;
    unique case (maint_r)
      MAINT_IDLE: begin
        if (refresh_wanted && !i_stopped && !i_close_begin) begin
          maint_nxt = MAINT_REF_PREA;
        end else if (i_active && !i_stopped && !i_abort && i_pause_head && i_drained_ok &&
                     !i_reread_valid && i_lanes_idle) begin
          maint_nxt = MAINT_PAUSE_PREA;
        end
      end
      MAINT_REF_PREA: begin
        if (i_prea_hs) begin
          maint_nxt = MAINT_REF;
        end
      end
      MAINT_REF: begin
        if (i_ref_hs) begin
          maint_nxt = MAINT_IDLE;
        end
      end
      MAINT_PAUSE_PREA: begin
        if (pause_begin) begin
          maint_nxt = MAINT_PAUSE;
        end else if (i_abort && !i_row_out_valid) begin
          maint_nxt = MAINT_IDLE;
        end
      end
      MAINT_PAUSE: begin
        if (o_pause_last || i_abort) begin
          maint_nxt = MAINT_IDLE;
        end
      end
      MAINT_START_PREA: begin
        if (i_prea_hs) begin
          maint_nxt = MAINT_IDLE;
        end
      end
      default: maint_nxt = MAINT_IDLE;
    endcase
  end

  // Begin a test with a PREA while a bank may be open
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_r <= MAINT_IDLE;
    end else if (i_start) begin
      maint_r <= i_start_prea ? MAINT_START_PREA : MAINT_IDLE;
    end else begin
      maint_r <= maint_nxt;
    end
  end

`ifndef SYNTHESIS
  a_pause_in_state :
  assert property (@(posedge clk) disable iff (!rst_n) o_pausing |-> (maint_r == MAINT_PAUSE));
  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) maint_r inside {MAINT_IDLE, MAINT_REF_PREA,
                   MAINT_REF, MAINT_PAUSE_PREA, MAINT_PAUSE, MAINT_START_PREA});
`endif

endmodule
