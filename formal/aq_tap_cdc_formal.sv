// TAP crossing delivery proof harness

module aq_tap_cdc_formal
  import aq_pkg::*;
#(
    parameter int unsigned TCK_MIN = 4,
    parameter int unsigned TCK_MAX = 8,
    parameter int unsigned ENGINE_MAX = 48,
    parameter int unsigned RESPONSE_MAX = 128,
    parameter int unsigned TAG_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              i_trst_n,
    input logic              i_tck,
    input logic              i_update,
    input logic              i_update_write,
    input logic [REG_AW-1:0] i_update_addr,
    input logic              i_done,
    input logic              i_err,
    input logic [REG_DW-1:0] i_rdata
);

  localparam logic [1:0] ST_DONE = 2'd0;
  localparam logic [1:0] ST_ERROR = 2'd1;
  localparam logic [1:0] ST_NOT_READY = 2'd2;
  localparam int unsigned COUNT_W = 8;

  typedef enum logic [1:0] {
    ACC_IDLE   = 2'd0,
    ACC_LAUNCH = 2'd1,
    ACC_REQ    = 2'd2
  } acc_state_e;

  // Crossing outputs
  logic o_ack;
  logic [1:0] o_rsp_status;
  logic [REG_DW-1:0] o_rsp_rdata;
  logic o_clk_ready;
  logic [2:0] o_flags;
  logic o_valid;
  logic o_write;
  logic [REG_AW-1:0] o_addr;
  logic [REG_DW-1:0] o_wdata;

  // TCK side, modeled on the handshake of aq_tap with TCK as an enable of clk
  logic [1:0] tck_reset_r = 2'b00;
  logic tck_rst_n;
  logic sync_rst_n_r = 1'b0;
  logic [1:0] ack_stage_r = 2'b00;
  logic [1:0] ready_stage_r = 2'b00;
  logic ack_sync;
  logic ready_sync;
  acc_state_e acc_state_r = ACC_IDLE;
  logic req_r = 1'b0;
  logic [1:0] last_status_r = ST_DONE;
  logic [1:0] drain_r = 2'd0;
  logic req_write_r;
  logic [REG_AW-1:0] req_addr_r;
  logic [TAG_W-1:0] tag_r = '0;
  logic tck_edge;
  logic latch;
  logic launch;
  logic complete;

  // Reference state
  logic first_r = 1'b1;
  logic [COUNT_W-1:0] tck_gap_r = '0;
  logic [COUNT_W-1:0] engine_wait_r = '0;
  logic valid_before_r = 1'b0;
  logic [TAG_W-1:0] launched_r = '0;
  logic [TAG_W-1:0] delivered_r = '0;
  logic [TAG_W-1:0] result_tag_r = '0;
  logic [1:0] result_status_r = ST_DONE;
  logic [REG_DW-1:0] result_rdata_r = '0;
  logic clean_r = 1'b0;
  logic [COUNT_W-1:0] flight_r = '0;
  logic ack_seen_before_r = 1'b0;
  logic [1:0] status_before_r = ST_DONE;
  logic [REG_DW-1:0] rdata_before_r = '0;
  logic valid_rise;
  logic fresh;
  logic result_ok;
  logic result_quiet;

  aq_tap_cdc u_cdc (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_req       (req_r),
      .i_req_write (req_write_r),
      .i_req_addr  (req_addr_r),
      .i_req_wdata (REG_DW'(tag_r)),
      .o_ack       (o_ack),
      .o_rsp_status(o_rsp_status),
      .o_rsp_rdata (o_rsp_rdata),
      .o_clk_ready (o_clk_ready),
      .i_flags     (3'b000),
      .o_flags     (o_flags),
      .o_valid     (o_valid),
      .o_write     (o_write),
      .o_addr      (o_addr),
      .o_wdata     (o_wdata),
      .i_done      (i_done),
      .i_err       (i_err),
      .i_rdata     (i_rdata)
  );

  assign tck_rst_n = tck_reset_r[1];
  assign ack_sync = ack_stage_r[1];
  assign ready_sync = ready_stage_r[1];
  assign tck_edge = i_tck && i_trst_n && tck_rst_n;
  assign latch = tck_edge && i_update && (acc_state_r == ACC_IDLE) && ready_sync;
  assign launch = tck_edge && !ack_sync && ready_sync && (drain_r == '0) &&
      ((acc_state_r == ACC_LAUNCH) || latch);
  assign complete = tck_edge && (acc_state_r == ACC_REQ) && ack_sync;

  // Release the TAP reset on TCK
  always_ff @(posedge clk) begin
    if (!i_trst_n) begin
      tck_reset_r <= 2'b00;
    end else if (i_tck) begin
      tck_reset_r <= {tck_reset_r[0], 1'b1};
    end
  end

  // Synchronize the clk half
  always_ff @(posedge clk) begin
    if (i_tck) begin
      if (!sync_rst_n_r) begin
        ack_stage_r   <= 2'b00;
        ready_stage_r <= 2'b00;
      end else begin
        ack_stage_r   <= {ack_stage_r[0], o_ack};
        ready_stage_r <= {ready_stage_r[0], o_clk_ready};
      end
    end
  end

  // Run the TCK half of the handshake
  always_ff @(posedge clk) begin
    if (!i_trst_n || !tck_rst_n) begin
      sync_rst_n_r  <= 1'b0;
      acc_state_r   <= ACC_IDLE;
      req_r         <= 1'b0;
      drain_r       <= '0;
      last_status_r <= ST_DONE;
    end else if (i_tck) begin
      sync_rst_n_r <= 1'b1;
      if (drain_r != '0) begin
        drain_r <= drain_r - 1'b1;
      end
      unique case (acc_state_r)
        ACC_LAUNCH: begin
          if (!ready_sync) begin
            last_status_r <= ST_NOT_READY;
            acc_state_r   <= ACC_IDLE;
          end else if (!ack_sync && (drain_r == '0)) begin
            req_r       <= 1'b1;
            acc_state_r <= ACC_REQ;
          end
        end
        ACC_REQ: begin
          if (ack_sync) begin
            req_r         <= 1'b0;
            last_status_r <= o_rsp_status;
            acc_state_r   <= ACC_IDLE;
          end else if (!ready_sync) begin
            req_r         <= 1'b0;
            last_status_r <= ST_NOT_READY;
            drain_r       <= 2'd2;
            acc_state_r   <= ACC_IDLE;
          end
        end
        default: ;
      endcase
      if (i_update && (acc_state_r == ACC_IDLE)) begin
        if (ready_sync && !ack_sync && (drain_r == '0)) begin
          req_r       <= 1'b1;
          acc_state_r <= ACC_REQ;
        end else if (ready_sync) begin
          acc_state_r <= ACC_LAUNCH;
        end else begin
          last_status_r <= ST_NOT_READY;
        end
      end
    end
  end

  // Hold the payload without reset, each access with a new tag
  always_ff @(posedge clk) begin
    if (latch) begin
      req_write_r <= i_update_write;
      req_addr_r  <= i_update_addr;
      tag_r       <= tag_r + 1'b1;
    end
  end

  // Follow the stimulus limits
  always_ff @(posedge clk) begin
    first_r <= 1'b0;
    tck_gap_r <= i_tck ? '0 : ((tck_gap_r == '1) ? tck_gap_r : tck_gap_r + 1'b1);
    engine_wait_r <= (o_valid && !i_done) ? engine_wait_r + 1'b1 : '0;
  end

  // Record launches, deliveries and results
  assign valid_rise = o_valid && !valid_before_r;
  assign fresh = (o_wdata == REG_DW'(launched_r)) && (launched_r != delivered_r) &&
      (o_addr == req_addr_r) && (o_write == req_write_r);
  assign result_ok = (o_rsp_status == ST_NOT_READY) ||
      ((delivered_r == tag_r) && (result_tag_r == tag_r) && (o_rsp_status == result_status_r) &&
       (o_rsp_rdata == result_rdata_r));

  always_ff @(posedge clk) begin
    valid_before_r <= o_valid;
    if (launch) begin
      launched_r <= latch ? tag_r + 1'b1 : tag_r;
    end
    if (valid_rise && !first_r) begin
      delivered_r <= TAG_W'(o_wdata);
    end
    if (o_valid && i_done && !first_r) begin
      result_tag_r    <= TAG_W'(o_wdata);
      result_status_r <= i_err ? ST_ERROR : ST_DONE;
      result_rdata_r  <= (i_err || o_write) ? '0 : i_rdata;
    end
  end

  // Watch the result while the TCK side can sample it
  assign result_quiet = !ack_seen_before_r ||
      ((o_rsp_status == status_before_r) && (o_rsp_rdata == rdata_before_r));

  always_ff @(posedge clk) begin
    ack_seen_before_r <= ack_stage_r != '0;
    status_before_r   <= o_rsp_status;
    rdata_before_r    <= o_rsp_rdata;
  end

  // Time an access that meets no reset, from its request
  always_ff @(posedge clk) begin
    if (latch) begin
      clean_r <= rst_n && o_clk_ready;
    end else if (!rst_n || !i_trst_n) begin
      clean_r <= 1'b0;
    end
    if (launch) begin
      flight_r <= '0;
    end else if ((acc_state_r == ACC_REQ) && (flight_r != '1)) begin
      flight_r <= flight_r + 1'b1;
    end
  end

`ifdef FORMAL
  m_reset_first :
  assume property (@(posedge clk) !first_r || (!rst_n && !i_trst_n));
  m_tck_min :
  assume property (@(posedge clk) !i_tck || (tck_gap_r >= COUNT_W'(TCK_MIN - 1)));
  m_tck_max :
  assume property (@(posedge clk) i_tck || (tck_gap_r < COUNT_W'(TCK_MAX - 1)));
  m_done_valid :
  assume property (@(posedge clk) !i_done || (o_valid && rst_n));
  m_engine_max :
  assume property (@(posedge clk) !o_valid || !rst_n || i_done ||
                   (engine_wait_r < COUNT_W'(ENGINE_MAX)));

`ifdef TAP_CDC_FRESH
  // Every access reaches the engine at most once, and only for a launched request
  a_fresh :
  assert property (@(posedge clk) first_r || !valid_rise || fresh);
`endif
`ifdef TAP_CDC_RESULT
  // A completed access returns the result of its own single delivery
  a_result :
  assert property (@(posedge clk) first_r || !complete || result_ok);
  // The result holds while either TCK synchronizer stage shows an acknowledge
  a_result_quiet :
  assert property (@(posedge clk) first_r || result_quiet);
  // An access that meets no reset completes performed
  a_clean_done :
  assert property (@(posedge clk) first_r || !complete || !clean_r ||
                   (o_rsp_status != ST_NOT_READY));
`endif
`ifdef TAP_CDC_TIME
  // An access that meets no reset completes in time
  a_clean_time :
  assert property (@(posedge clk) first_r || !clean_r || (acc_state_r != ACC_REQ) ||
                   (flight_r < COUNT_W'(RESPONSE_MAX)));
`endif
`else
  a_fresh :
  assert property (@(posedge clk) valid_rise |-> fresh);
  a_result :
  assert property (@(posedge clk) complete |-> result_ok);
  a_result_quiet :
  assert property (@(posedge clk) !first_r |-> result_quiet);
  a_clean_done :
  assert property (@(posedge clk) (complete && clean_r) |-> (o_rsp_status != ST_NOT_READY));
  a_clean_time :
  assert property (@(posedge clk) (clean_r && (acc_state_r == ACC_REQ)) |->
                   (flight_r < COUNT_W'(RESPONSE_MAX)));
`endif

endmodule
