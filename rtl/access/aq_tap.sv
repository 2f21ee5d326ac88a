// JTAG test access port

module aq_tap
  import aq_pkg::*;
#(
    parameter logic [31:0] IDCODE = IDCODE_DEFAULT
) (
    input  logic              i_tck,
    input  logic              i_trst_n,
    input  logic              i_tms,
    input  logic              i_tdi,
    output logic              o_tdo,
    output logic              o_tdo_en,
    output logic              o_req,
    output logic              o_req_write,
    output logic [REG_AW-1:0] o_req_addr,
    output logic [REG_DW-1:0] o_req_wdata,
    input  logic              i_ack,
    input  logic [       1:0] i_rsp_status,
    input  logic [REG_DW-1:0] i_rsp_rdata,
    input  logic              i_clk_ready,
    input  logic [       2:0] i_flags
);

  localparam int unsigned IR_W = 4;
  localparam int unsigned ACCESS_W = 2 + REG_DW + REG_AW;
  localparam int unsigned STATUS_W = 32;

  localparam logic [IR_W-1:0] IR_IDCODE = 4'h1;
  localparam logic [IR_W-1:0] IR_ACCESS = 4'h8;
  localparam logic [IR_W-1:0] IR_STATUS = 4'h9;
  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0001;

  localparam logic [1:0] OP_READ = 2'd1;
  localparam logic [1:0] OP_WRITE = 2'd2;
  localparam logic [1:0] OP_CLEAR = 2'd3;

  localparam logic [1:0] ST_DONE = 2'd0;
  localparam logic [1:0] ST_NOT_READY = 2'd2;
  localparam logic [1:0] ST_BUSY = 2'd3;

  typedef enum logic [3:0] {
    TLR        = 4'd0,
    RTI        = 4'd1,
    SELECT_DR  = 4'd2,
    CAPTURE_DR = 4'd3,
    SHIFT_DR   = 4'd4,
    EXIT1_DR   = 4'd5,
    PAUSE_DR   = 4'd6,
    EXIT2_DR   = 4'd7,
    UPDATE_DR  = 4'd8,
    SELECT_IR  = 4'd9,
    CAPTURE_IR = 4'd10,
    SHIFT_IR   = 4'd11,
    EXIT1_IR   = 4'd12,
    PAUSE_IR   = 4'd13,
    EXIT2_IR   = 4'd14,
    UPDATE_IR  = 4'd15
  } tap_state_e;

  typedef enum logic [1:0] {
    ACC_IDLE   = 2'd0,
    ACC_LAUNCH = 2'd1,
    ACC_REQ    = 2'd2
  } acc_state_e;

  logic                      tck_rst_n;
  logic                      sync_rst_n_r;
  logic                      ack_sync;
  logic                      ready_sync;
  logic       [         2:0] flags_sync;

  tap_state_e                state_r;
  tap_state_e                state_nxt;
  logic       [    IR_W-1:0] ir_r;
  logic       [    IR_W-1:0] ir_shift_r;
  logic       [ACCESS_W-1:0] dr_shift_r;
  logic                      tdo_r;
  logic                      tdo_en_r;

  acc_state_e                acc_state_r;
  logic                      req_r;
  logic                      overrun_r;
  logic       [         1:0] last_status_r;
  logic       [         1:0] drain_r;
  logic       [  REG_DW-1:0] last_rdata_r;
  logic       [  REG_AW-1:0] last_addr_r;
  logic                      in_flight;
  logic       [         1:0] status_code;

  logic                      req_write_r;
  logic       [  REG_AW-1:0] req_addr_r;
  logic       [  REG_DW-1:0] req_wdata_r;

  logic       [         1:0] update_op;
  logic                      update_access;

  // Reset on TCK with asynchronous assertion
  aq_reset_sync #(
      .ASYNC_ASSERT(1'b1)
  ) u_rst_sync (
      .clk    (i_tck),
      .i_rst_n(i_trst_n),
      .o_rst_n(tck_rst_n)
  );

  // Reset the synchronizers from a flop of their own. They reset on TCK, and
  // keeping them off the asynchronous reset net avoids a mixed reset.
  always_ff @(posedge i_tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      sync_rst_n_r <= 1'b0;
    end else begin
      sync_rst_n_r <= 1'b1;
    end
  end

  // Synchronize the clk side of the crossing
  aq_sync #(
      .WIDTH(5)
  ) u_sync (
      .clk  (i_tck),
      .rst_n(sync_rst_n_r),
      .i_d  ({i_flags, i_clk_ready, i_ack}),
      .o_q  ({flags_sync, ready_sync, ack_sync})
  );

  // Controller next state
  always_comb begin
    unique case (state_r)
      TLR:        state_nxt = i_tms ? TLR : RTI;
      RTI:        state_nxt = i_tms ? SELECT_DR : RTI;
      SELECT_DR:  state_nxt = i_tms ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR: state_nxt = i_tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:   state_nxt = i_tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:   state_nxt = i_tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:   state_nxt = i_tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:   state_nxt = i_tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:  state_nxt = i_tms ? SELECT_DR : RTI;
      SELECT_IR:  state_nxt = i_tms ? TLR : CAPTURE_IR;
      CAPTURE_IR: state_nxt = i_tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:   state_nxt = i_tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:   state_nxt = i_tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:   state_nxt = i_tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:   state_nxt = i_tms ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:  state_nxt = i_tms ? SELECT_DR : RTI;
      default:    state_nxt = TLR;
    endcase
  end

  assign in_flight = (acc_state_r != ACC_IDLE);
  assign status_code = (in_flight || overrun_r) ? ST_BUSY : last_status_r;
  assign update_op = dr_shift_r[1:0];
  assign update_access = (state_r == UPDATE_DR) && (ir_r == IR_ACCESS);

  // Controller, instruction and data registers
  always_ff @(posedge i_tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      state_r    <= TLR;
      ir_r       <= IR_IDCODE;
      ir_shift_r <= '0;
      dr_shift_r <= '0;
    end else begin
      state_r <= state_nxt;

      unique case (state_r)
        TLR: ir_r <= IR_IDCODE;
        CAPTURE_IR: ir_shift_r <= IR_CAPTURE;
        SHIFT_IR: ir_shift_r <= {i_tdi, ir_shift_r[IR_W-1:1]};
        UPDATE_IR: ir_r <= ir_shift_r;
        CAPTURE_DR: begin
          unique case (ir_r)
            IR_IDCODE: dr_shift_r <= ACCESS_W'(IDCODE);
            IR_ACCESS: dr_shift_r <= {last_addr_r, last_rdata_r, status_code};
            IR_STATUS:
            dr_shift_r <= ACCESS_W'({
              16'h0000, BUILD_CODE, flags_sync, ready_sync, overrun_r, in_flight, status_code
            });
            default: dr_shift_r <= '0;
          endcase
        end
        SHIFT_DR: begin
          unique case (ir_r)
            IR_IDCODE, IR_STATUS: begin
              dr_shift_r[STATUS_W-1:0] <= {i_tdi, dr_shift_r[STATUS_W-1:1]};
            end
            IR_ACCESS: dr_shift_r <= {i_tdi, dr_shift_r[ACCESS_W-1:1]};
            default:   dr_shift_r[0] <= i_tdi;
          endcase
        end
        default: ;
      endcase
    end
  end

  // Drive TDO on the falling edge
  always_ff @(negedge i_tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      tdo_r    <= 1'b0;
      tdo_en_r <= 1'b0;
    end else begin
      tdo_r    <= (state_r == SHIFT_IR) ? ir_shift_r[0] : dr_shift_r[0];
      tdo_en_r <= (state_r == SHIFT_IR) || (state_r == SHIFT_DR);
    end
  end

  assign o_tdo = tdo_r;
  assign o_tdo_en = tdo_en_r;

  // Run the TCK half of the handshake
  always_ff @(posedge i_tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      acc_state_r   <= ACC_IDLE;
      req_r         <= 1'b0;
      drain_r       <= '0;
      overrun_r     <= 1'b0;
      last_status_r <= ST_DONE;
      last_rdata_r  <= '0;
      last_addr_r   <= '0;
    end else begin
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
            last_status_r <= i_rsp_status;
            last_rdata_r  <= i_rsp_rdata;
            acc_state_r   <= ACC_IDLE;
          end else if (!ready_sync) begin
            // An acknowledge sent just before the clk reset can still be
            // in the synchronizer. Hold off the next launch until it has
            // passed, or it would be taken as that access's answer.
            req_r         <= 1'b0;
            last_status_r <= ST_NOT_READY;
            drain_r       <= 2'd2;
            acc_state_r   <= ACC_IDLE;
          end
        end
        default: ;
      endcase

      // Start or refuse an access at Update-DR
      if (update_access) begin
        if (update_op == OP_CLEAR) begin
          overrun_r <= 1'b0;
        end else if ((update_op == OP_READ) || (update_op == OP_WRITE)) begin
          if (in_flight || overrun_r) begin
            overrun_r <= 1'b1;
          end else begin
            last_addr_r  <= dr_shift_r[ACCESS_W-1-:REG_AW];
            last_rdata_r <= '0;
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

      // Clear the overrun flag in Test-Logic-Reset
      if (state_r == TLR) begin
        overrun_r <= 1'b0;
      end
    end
  end

  // Hold the access payload. It has no reset, so a request that the clk
  // side has taken stays whole across a TAP reset.
  always_ff @(posedge i_tck) begin
    if (update_access && !in_flight && !overrun_r && ready_sync &&
        ((update_op == OP_READ) || (update_op == OP_WRITE))) begin
      req_write_r <= (update_op == OP_WRITE);
      req_addr_r  <= dr_shift_r[ACCESS_W-1-:REG_AW];
      req_wdata_r <= dr_shift_r[2+:REG_DW];
    end
  end

  assign o_req = req_r;
  assign o_req_write = req_write_r;
  assign o_req_addr = req_addr_r;
  assign o_req_wdata = req_wdata_r;

`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge i_tck) disable iff (!tck_rst_n)
                   (req_r && !ack_sync && ready_sync) |=> req_r);
  a_payload_stable :
  assert property (@(posedge i_tck) disable iff (!tck_rst_n) (req_r && $past(
      req_r
  )) |-> $stable(
      {req_write_r, req_addr_r, req_wdata_r}
  ));
  a_launch_after_ack_low :
  assert property (@(posedge i_tck) disable iff (!tck_rst_n) $rose(req_r) |-> $past(!ack_sync));
`endif

endmodule
