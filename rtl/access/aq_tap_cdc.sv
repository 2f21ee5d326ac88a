// TAP crossing, clk side

module aq_tap_cdc
  import aq_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              i_req,
    input  logic              i_req_write,
    input  logic [REG_AW-1:0] i_req_addr,
    input  logic [REG_DW-1:0] i_req_wdata,
    output logic              o_ack,
    output logic [       1:0] o_rsp_status,
    output logic [REG_DW-1:0] o_rsp_rdata,
    output logic              o_clk_ready,
    input  logic [       2:0] i_flags,
    output logic [       2:0] o_flags,
    output logic              o_valid,
    output logic              o_write,
    output logic [REG_AW-1:0] o_addr,
    output logic [REG_DW-1:0] o_wdata,
    input  logic              i_done,
    input  logic              i_err,
    input  logic [REG_DW-1:0] i_rdata
);

  localparam logic [1:0] ST_DONE = 2'd0;
  localparam logic [1:0] ST_ERROR = 2'd1;
  localparam int unsigned SETTLE_CYCLES = 3;

  typedef enum logic [1:0] {
    CDC_SETTLE = 2'd0,
    CDC_IDLE   = 2'd1,
    CDC_BUSY   = 2'd2,
    CDC_ACK    = 2'd3
  } cdc_state_e;

  cdc_state_e              state_r;
  logic       [       1:0] settle_r;
  logic                    req_sync;
  logic                    dropped_r;
  logic                    ack_r;
  logic                    ready_r;
  logic       [       1:0] status_r;
  logic       [REG_DW-1:0] rdata_r;
  logic                    valid_r;
  logic                    write_r;
  logic       [REG_AW-1:0] addr_r;
  logic       [REG_DW-1:0] wdata_r;
  logic       [       2:0] flags_r;

  // Synchronize the request
  aq_sync #(
      .WIDTH(1)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .i_d  (i_req),
      .o_q  (req_sync)
  );

  // Handshake, clk side. After reset the synchronizer is given time to
  // settle, and the crossing stays not ready while a request is still high.
  // That request may have been taken before the reset, and the TCK side can
  // still be taking its acknowledge. The TCK side drops it once it sees the
  // acknowledge or the crossing not ready, so the held result is never
  // rewritten under a stale acknowledge.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r   <= CDC_SETTLE;
      settle_r  <= '0;
      dropped_r <= 1'b0;
      ack_r     <= 1'b0;
      ready_r   <= 1'b0;
      valid_r   <= 1'b0;
    end else begin
      unique case (state_r)
        CDC_SETTLE: begin
          if (settle_r != 2'(SETTLE_CYCLES)) begin
            settle_r <= settle_r + 1'b1;
          end else if (!req_sync) begin
            ready_r <= 1'b1;
            state_r <= CDC_IDLE;
          end
        end
        CDC_IDLE: begin
          if (req_sync) begin
            valid_r   <= 1'b1;
            dropped_r <= 1'b0;
            state_r   <= CDC_BUSY;
          end
        end
        CDC_BUSY: begin
          if (!req_sync) begin
            dropped_r <= 1'b1;
          end
          if (i_done) begin
            valid_r <= 1'b0;
            if (dropped_r || !req_sync) begin
              state_r <= CDC_IDLE;
            end else begin
              ack_r   <= 1'b1;
              state_r <= CDC_ACK;
            end
          end
        end
        CDC_ACK: begin
          if (!req_sync) begin
            ack_r   <= 1'b0;
            state_r <= CDC_IDLE;
          end
        end
        default: state_r <= CDC_SETTLE;
      endcase
    end
  end

  // Hold the result across a reset. The TCK side can still be taking an
  // acknowledge that left before the reset, and it must read that result.
  always_ff @(posedge clk) begin
    if (rst_n && (state_r == CDC_BUSY) && i_done && !dropped_r && req_sync) begin
      status_r <= i_err ? ST_ERROR : ST_DONE;
      rdata_r  <= (i_err || write_r) ? '0 : i_rdata;
    end
  end

  // Take the payload with the request
  always_ff @(posedge clk) begin
    if ((state_r == CDC_IDLE) && req_sync) begin
      write_r <= i_req_write;
      addr_r  <= i_req_addr;
      wdata_r <= i_req_wdata;
    end
  end

  // Register the status flags for the TCK synchronizers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flags_r <= '0;
    end else begin
      flags_r <= i_flags;
    end
  end

  assign o_ack = ack_r;
  assign o_rsp_status = status_r;
  assign o_rsp_rdata = rdata_r;
  assign o_clk_ready = ready_r;
  assign o_flags = flags_r;
  assign o_valid = valid_r;
  assign o_write = write_r;
  assign o_addr = addr_r;
  assign o_wdata = wdata_r;

`ifndef SYNTHESIS
  a_result_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (ack_r && $past(
      ack_r
  )) |-> $stable(
      {status_r, rdata_r}
  ));
  a_valid_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_r && !i_done) |=> valid_r);
  a_no_ack_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) valid_r |-> !ack_r);
  a_result_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      {status_r, rdata_r}
  ) |-> $rose(
      ack_r
  ));
  a_not_ready_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n) (state_r == CDC_SETTLE) |-> !ready_r && !ack_r);
`endif

endmodule
