// APB4 slave

module aq_apb
  import aq_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    input  logic [REG_AW-1:0] i_paddr,
    input  logic [REG_DW-1:0] i_pwdata,
    input  logic [       3:0] i_pstrb,
    input  logic [       2:0] i_pprot,
    output logic              o_pready,
    output logic [REG_DW-1:0] o_prdata,
    output logic              o_pslverr,
    output logic              o_valid,
    output logic              o_write,
    output logic [REG_AW-1:0] o_addr,
    output logic [REG_DW-1:0] o_wdata,
    output logic [       3:0] o_strb,
    input  logic              i_done,
    input  logic              i_err,
    input  logic [REG_DW-1:0] i_rdata
);

  typedef enum logic [1:0] {
    APB_IDLE = 2'd0,
    APB_WAIT = 2'd1,
    APB_RESP = 2'd2
  } apb_state_e;

  apb_state_e              state_r;
  logic                    pready_r;
  logic       [REG_DW-1:0] prdata_r;
  logic                    pslverr_r;
  logic                    valid_r;
  logic                    write_r;
  logic       [REG_AW-1:0] addr_r;
  logic       [REG_DW-1:0] wdata_r;
  logic       [       3:0] strb_r;
  logic                    taken_r;

  // Remember a taken transfer across a reset. The flag has no reset, and it
  // follows the bus in reset too, so a transfer first set up in reset is
  // not mistaken for one that was taken before it.
  always_ff @(posedge clk) begin
    if (!i_psel || !i_penable) begin
      taken_r <= rst_n && (state_r == APB_IDLE) && i_psel;
    end else if (pready_r) begin
      taken_r <= 1'b0;
    end
  end

  // Transfer control. The access is started in the setup phase, and a
  // transfer first set up in reset is taken up in its access phase. A
  // transfer taken before a reset is ended with an error and not performed
  // again, because a repeat would act on the reset state.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r   <= APB_IDLE;
      pready_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
      valid_r   <= 1'b0;
    end else begin
      unique case (state_r)
        APB_IDLE: begin
          if (i_psel && i_penable && taken_r) begin
            pready_r  <= 1'b1;
            pslverr_r <= 1'b1;
            state_r   <= APB_RESP;
          end else if (i_psel) begin
            valid_r <= 1'b1;
            state_r <= APB_WAIT;
          end
        end
        APB_WAIT: begin
          if (i_done) begin
            valid_r   <= 1'b0;
            pready_r  <= 1'b1;
            prdata_r  <= write_r ? '0 : i_rdata;
            pslverr_r <= i_err;
            state_r   <= APB_RESP;
          end
        end
        APB_RESP: begin
          pready_r  <= 1'b0;
          prdata_r  <= '0;
          pslverr_r <= 1'b0;
          state_r   <= APB_IDLE;
        end
        default: state_r <= APB_IDLE;
      endcase
    end
  end

  // Capture the request
  always_ff @(posedge clk) begin
    if ((state_r == APB_IDLE) && i_psel && !(i_penable && taken_r)) begin
      write_r <= i_pwrite;
      addr_r  <= i_paddr;
      wdata_r <= i_pwdata;
      strb_r  <= i_pwrite ? i_pstrb : 4'h0;
    end
  end

  assign o_pready = pready_r;
  assign o_prdata = prdata_r;
  assign o_pslverr = pslverr_r;
  assign o_valid = valid_r;
  assign o_write = write_r;
  assign o_addr = addr_r;
  assign o_wdata = wdata_r;
  assign o_strb = strb_r;

  /* verilator lint_off UNUSEDSIGNAL */
  // PPROT is accepted and ignored.
  logic unused_pprot;
  assign unused_pprot = ^i_pprot;
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) o_pready |=> !o_pready);
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) o_pready |-> (i_psel && i_penable));
  a_no_repeat :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(valid_r) |-> $past(
      !i_penable || !taken_r
  ));
`endif

endmodule
