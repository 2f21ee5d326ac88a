// Register access engine

module aq_regs_access
  import aq_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     i_apb_valid,
    input  logic                     i_apb_write,
    input  logic      [  REG_AW-1:0] i_apb_addr,
    input  logic      [  REG_DW-1:0] i_apb_wdata,
    input  logic      [         3:0] i_apb_strb,
    output logic                     o_apb_done,
    output logic                     o_apb_err,
    output logic      [  REG_DW-1:0] o_apb_rdata,
    input  logic                     i_tap_valid,
    input  logic                     i_tap_write,
    input  logic      [  REG_AW-1:0] i_tap_addr,
    input  logic      [  REG_DW-1:0] i_tap_wdata,
    output logic                     o_tap_done,
    output logic                     o_tap_err,
    output logic      [  REG_DW-1:0] o_tap_rdata,
    output logic                     o_exec,
    output logic                     o_op_write,
    output logic      [  REG_AW-1:0] o_op_addr,
    output logic      [  REG_DW-1:0] o_op_wdata,
    output logic      [  REG_DW-1:0] o_wmask,
    input  logic                     i_global,
    input  logic                     i_cfg,
    input  logic                     i_repair,
    input  logic                     i_chan,
    input  logic                     i_ana,
    input  logic      [    CH_W-1:0] i_win_ch,
    input  logic      [  REG_DW-1:0] i_local_rdata,
    input  logic                     i_local_hit,
    input  logic                     i_local_ro,
    input  logic                     i_busy,
    input  logic                     i_ctrl_refused,
    output logic                     o_prog_req,
    output logic                     o_prog_write,
    output logic      [    PC_W-1:0] o_prog_addr,
    output logic      [  INSN_W-1:0] o_prog_wdata,
    input  logic                     i_prog_gnt,
    input  logic                     i_prog_rvalid,
    input  logic      [  INSN_W-1:0] i_prog_rdata,
    // Only the upper halves are used, the lower ones are read out directly.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [ BOUND_W-1:0] i_bound,
    input  logic      [   CNT_W-1:0] i_gfail,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [        15:0] o_bound_hi,
    output logic      [  REG_DW-1:0] o_gfail_hi,
    output rbus_req_t                o_rep_rbus,
    input  rbus_rsp_t                i_rep_rbus,
    output rbus_req_t [CHANNELS-1:0] o_ch_rbus,
    input  rbus_rsp_t [CHANNELS-1:0] i_ch_rbus,
    output rbus_req_t [CHANNELS-1:0] o_ana_rbus,
    input  rbus_rsp_t [CHANNELS-1:0] i_ana_rbus
);

  typedef enum logic [2:0] {
    ACC_IDLE    = 3'd0,
    ACC_EXEC    = 3'd1,
    ACC_PROG    = 3'd2,
    ACC_PROG_RD = 3'd3,
    ACC_RBUS    = 3'd4,
    ACC_RESP    = 3'd5
  } acc_state_e;

  typedef enum logic [1:0] {
    WIN_REPAIR  = 2'd0,
    WIN_CHANNEL = 2'd1,
    WIN_ANALYZE = 2'd2
  } window_e;

  localparam int unsigned RBUS_WAIT_W = 8;
  localparam int unsigned WIN_CH_W = (CHANNELS > 1) ? CH_W : 1;

  // Access
  acc_state_e acc_state_r;
  logic from_tap_r;
  logic tap_waited_r;
  logic op_write_r;
  logic [REG_AW-1:0] op_addr_r;
  logic [REG_DW-1:0] op_wdata_r;
  logic [3:0] op_strb_r;
  logic [REG_DW-1:0] rsp_rdata_r;
  logic rsp_err_r;
  logic done;
  logic grant_tap;
  logic grant_apb;
  logic [REG_DW-1:0] wmask;
  logic [REG_DW-1:0] cfg_value;

  // Program window and wide-register snapshots
  logic [PC_W-1:0] prog_addr_r;
  logic [3:0][REG_DW-1:0] prog_wdata_r;
  logic [1:0] prog_word_r;
  logic prog_req_r;
  logic prog_write_r;
  logic [15:0] bound_hi_r;
  logic [REG_DW-1:0] gfail_hi_r;

  // Window access
  logic rbus_valid_r;
  window_e rbus_window_r;
  logic [WIN_CH_W-1:0] rbus_ch_r;
  logic [RBUS_WAIT_W-1:0] rbus_wait_r;
  rbus_rsp_t rbus_rsp;
  rbus_req_t rbus_req;

  // Decoded target
  logic is_global;
  logic is_cfg;
  logic is_repair;
  logic is_chan;
  logic is_ana;
  logic [CH_W-1:0] win_ch;
  logic [REG_DW-1:0] local_rdata;
  logic local_hit;
  logic local_ro;
  logic busy;

  // Merge a write by byte lane
  function automatic logic [REG_DW-1:0] merge(input logic [REG_DW-1:0] old_value,
                                              input logic [REG_DW-1:0] new_value,
                                              input logic [REG_DW-1:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  assign is_global = i_global;
  assign is_cfg = i_cfg;
  assign is_repair = i_repair;
  assign is_chan = i_chan;
  assign is_ana = i_ana;
  assign win_ch = i_win_ch;
  assign local_rdata = i_local_rdata;
  assign local_hit = i_local_hit;
  assign local_ro = i_local_ro;
  assign busy = i_busy;

  // Arbitrate between the ports
  assign grant_tap = (acc_state_r == ACC_IDLE) && i_tap_valid && (tap_waited_r || !i_apb_valid);
  assign grant_apb = (acc_state_r == ACC_IDLE) && i_apb_valid && !grant_tap;

  assign wmask = {{8{op_strb_r[3]}}, {8{op_strb_r[2]}}, {8{op_strb_r[1]}}, {8{op_strb_r[0]}}};
  assign cfg_value = merge(local_rdata, op_wdata_r, wmask);

  // Select the answering window
  always_comb begin
    unique case (rbus_window_r)
      WIN_CHANNEL: rbus_rsp = i_ch_rbus[rbus_ch_r];
      WIN_ANALYZE: rbus_rsp = i_ana_rbus[rbus_ch_r];
      default:     rbus_rsp = i_rep_rbus;
    endcase
  end

  // Access sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_state_r   <= ACC_IDLE;
      from_tap_r    <= 1'b0;
      tap_waited_r  <= 1'b0;
      rsp_err_r     <= 1'b0;
      rsp_rdata_r   <= '0;
      prog_addr_r   <= '0;
      prog_wdata_r  <= '0;
      prog_word_r   <= '0;
      prog_req_r    <= 1'b0;
      prog_write_r  <= 1'b0;
      bound_hi_r    <= '0;
      gfail_hi_r    <= '0;
      rbus_valid_r  <= 1'b0;
      rbus_window_r <= WIN_REPAIR;
      rbus_ch_r     <= '0;
      rbus_wait_r   <= '0;
    end else begin
      unique case (acc_state_r)
        ACC_IDLE: begin
          if (grant_tap || grant_apb) begin
            from_tap_r   <= grant_tap;
            tap_waited_r <= grant_apb && i_tap_valid;
            acc_state_r  <= ACC_EXEC;
          end
        end

        ACC_EXEC: begin
          rsp_err_r   <= 1'b0;
          rsp_rdata_r <= '0;
          acc_state_r <= ACC_RESP;

          if (is_repair || is_chan || is_ana) begin
            // Forward to a window
            if (op_write_r && (op_strb_r != 4'hF)) begin
              rsp_err_r <= 1'b1;
            end else begin
              rbus_valid_r <= 1'b1;
              rbus_window_r <= is_repair ? WIN_REPAIR : (is_chan ? WIN_CHANNEL : WIN_ANALYZE);
              rbus_ch_r <= WIN_CH_W'(win_ch);
              rbus_wait_r <= '0;
              acc_state_r <= ACC_RBUS;
            end
          end else if (!local_hit && !(is_global && (op_addr_r[7:0] >= REG_PROG_RDATA0[7:0]) &&
                                       (op_addr_r[7:0] <= REG_PROG_RDATA3[7:0]))) begin
            rsp_err_r <= 1'b1;
          end else if (!op_write_r) begin
            // Read a local register or the program store
            if (is_global && (op_addr_r[7:0] >= REG_PROG_RDATA0[7:0]) &&
                (op_addr_r[7:0] <= REG_PROG_RDATA3[7:0])) begin
              prog_word_r  <= 2'(op_addr_r[7:2] - REG_PROG_RDATA0[7:2]);
              prog_req_r   <= 1'b1;
              prog_write_r <= 1'b0;
              acc_state_r  <= ACC_PROG;
            end else begin
              rsp_rdata_r <= local_rdata;
            end
            if (is_global && (op_addr_r[7:0] == REG_BOUND_LO[7:0])) begin
              bound_hi_r <= i_bound[BOUND_W-1:32];
            end
            if (is_global && (op_addr_r[7:0] == REG_GFAIL_LO[7:0])) begin
              gfail_hi_r <= i_gfail[CNT_W-1:32];
            end
          end else if (local_ro || (is_global && (op_addr_r[7:0] >= REG_PROG_RDATA0[7:0]) &&
                                    (op_addr_r[7:0] <= REG_PROG_RDATA3[7:0]))) begin
            rsp_err_r <= 1'b1;
          end else if (is_cfg) begin
            rsp_err_r <= busy;
          end else if (op_addr_r[7:0] == REG_CTRL[7:0]) begin
            rsp_err_r <= i_ctrl_refused;
          end else if (op_addr_r[7:0] == REG_PROG_ADDR[7:0]) begin
            prog_addr_r <= PC_W'(merge(REG_DW'(prog_addr_r), op_wdata_r, wmask));
          end else if ((op_addr_r[7:0] >= REG_PROG_WDATA0[7:0]) &&
                       (op_addr_r[7:0] <= REG_PROG_WDATA3[7:0])) begin
            // Stage program words, and write the store on the last one
            if (busy) begin
              rsp_err_r <= 1'b1;
            end else begin
              prog_wdata_r[op_addr_r[3:2]-2'd1] <= cfg_value;
              if (op_addr_r[7:0] == REG_PROG_WDATA3[7:0]) begin
                prog_req_r   <= 1'b1;
                prog_write_r <= 1'b1;
                acc_state_r  <= ACC_PROG;
              end
            end
          end
        end

        ACC_PROG: begin
          if (i_prog_gnt) begin
            prog_req_r <= 1'b0;
            if (prog_write_r) begin
              prog_addr_r <= prog_addr_r + 1'b1;
              acc_state_r <= ACC_RESP;
            end else begin
              acc_state_r <= ACC_PROG_RD;
            end
          end
        end

        ACC_PROG_RD: begin
          if (i_prog_rvalid) begin
            rsp_rdata_r <= i_prog_rdata[prog_word_r*REG_DW+:REG_DW];
            if (prog_word_r == 2'd3) begin
              prog_addr_r <= prog_addr_r + 1'b1;
            end
            acc_state_r <= ACC_RESP;
          end
        end

        ACC_RBUS: begin
          rbus_wait_r <= rbus_wait_r + 1'b1;
          if (rbus_rsp.ready) begin
            rbus_valid_r <= 1'b0;
            rsp_err_r    <= rbus_rsp.err;
            rsp_rdata_r  <= rbus_rsp.err ? '0 : rbus_rsp.rdata;
            acc_state_r  <= ACC_RESP;
          end else if (rbus_wait_r == '1) begin
            rbus_valid_r <= 1'b0;
            rsp_err_r    <= 1'b1;
            rsp_rdata_r  <= '0;
            acc_state_r  <= ACC_RESP;
          end
        end

        ACC_RESP: acc_state_r <= ACC_IDLE;

        default: acc_state_r <= ACC_IDLE;
      endcase
    end
  end

  // Latch the granted access
  always_ff @(posedge clk) begin
    if (grant_tap) begin
      op_write_r <= i_tap_write;
      op_addr_r  <= i_tap_addr;
      op_wdata_r <= i_tap_wdata;
      op_strb_r  <= 4'hF;
    end else if (grant_apb) begin
      op_write_r <= i_apb_write;
      op_addr_r  <= i_apb_addr;
      op_wdata_r <= i_apb_wdata;
      op_strb_r  <= i_apb_strb;
    end
  end

  // Drive the windows
  assign rbus_req.valid = 1'b0;
  assign rbus_req.write = op_write_r;
  assign rbus_req.addr  = op_addr_r[7:0];
  assign rbus_req.wdata = op_wdata_r;

  always_comb begin
    o_rep_rbus = rbus_req;
    o_rep_rbus.valid = rbus_valid_r && (rbus_window_r == WIN_REPAIR);
    for (int c = 0; c < CHANNELS; c++) begin
      o_ch_rbus[c] = rbus_req;
      o_ch_rbus[c].valid = rbus_valid_r && (rbus_window_r == WIN_CHANNEL) &&
          (rbus_ch_r == WIN_CH_W'(c));
      o_ana_rbus[c] = rbus_req;
      o_ana_rbus[c].valid = rbus_valid_r && (rbus_window_r == WIN_ANALYZE) &&
          (rbus_ch_r == WIN_CH_W'(c));
    end
  end

  // Answer the ports
  // Answer in the response cycle, so the port drops its request before the
  // next arbitration
  assign done = (acc_state_r == ACC_RESP);
  assign o_apb_done = done && !from_tap_r;
  assign o_apb_err = rsp_err_r;
  assign o_apb_rdata = rsp_rdata_r;
  assign o_tap_done = done && from_tap_r;
  assign o_tap_err = rsp_err_r;
  assign o_tap_rdata = rsp_rdata_r;

  assign o_exec = (acc_state_r == ACC_EXEC);
  assign o_op_write = op_write_r;
  assign o_op_addr = op_addr_r;
  assign o_op_wdata = op_wdata_r;
  assign o_wmask = wmask;
  assign o_prog_req = prog_req_r;
  assign o_prog_write = prog_write_r;
  assign o_prog_addr = prog_addr_r;
  assign o_prog_wdata = prog_wdata_r;
  assign o_bound_hi = bound_hi_r;
  assign o_gfail_hi = gfail_hi_r;

`ifndef SYNTHESIS
  a_prog_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (prog_req_r && !i_prog_gnt) |=> (prog_req_r && $stable(
      {prog_write_r, prog_addr_r, prog_wdata_r}
  )));
  a_rbus_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (rbus_valid_r && !rbus_rsp.ready && (rbus_wait_r != '1)) |=> rbus_valid_r);
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_tap && grant_apb));
  a_window_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) rbus_valid_r |-> (acc_state_r == ACC_RBUS));
`endif

endmodule
