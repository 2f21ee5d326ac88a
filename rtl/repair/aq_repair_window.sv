// Repair register window

module aq_repair_window
  import aq_pkg::*;
#(
    parameter int unsigned LINES   = CHANNELS * BANKS,
    parameter int unsigned LINE_AW = CH_W + BANK_W
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  rbus_req_t                            i_rbus,
    output rbus_rsp_t                            o_rbus,
    input  logic       [  REG_DW-1:0]            i_status,
    input  bank_used_t [CHANNELS-1:0][BANKS-1:0] i_used,
    input  logic       [        15:0]            i_fuse_words,
    input  logic       [   LINES-1:0]            i_line_valid,
    input  logic                                 i_ram_busy,
    output logic                                 o_ram_en,
    output logic       [ LINE_AW-1:0]            o_line,
    input  rep_rec_t   [  SPARES-1:0]            i_ram_line,
    input  logic       [  SPARES-1:0]            i_ram_damaged
);

  localparam int unsigned SPARE_W = 4;

  typedef enum logic [1:0] {
    WIN_IDLE = 2'd0,
    WIN_RAM  = 2'd1,
    WIN_DATA = 2'd2,
    WIN_RESP = 2'd3
  } win_state_e;

  win_state_e win_state_r;
  logic [SPARE_W-1:0] sel_spare_r;
  logic [3:0] sel_bank_r;
  logic [3:0] sel_ch_r;
  logic sel_in_range;
  logic [LINE_AW-1:0] sel_line;
  logic ram_en;
  logic rsp_ready_r;
  logic rsp_err_r;
  logic [REG_DW-1:0] rsp_rdata_r;

  assign sel_line = {sel_ch_r[CH_W-1:0], sel_bank_r[BANK_W-1:0]};
  assign sel_in_range = (32'(sel_spare_r) < SPARES) && (32'(sel_bank_r) < BANKS) &&
      (32'(sel_ch_r) < CHANNELS);

  // Read the line RAM only in a cycle the command leaves it free
  assign ram_en = (win_state_r == WIN_RAM) && !i_ram_busy;

  // Decode the window registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_state_r <= WIN_IDLE;
      sel_spare_r <= '0;
      sel_bank_r <= '0;
      sel_ch_r <= '0;
      rsp_ready_r <= 1'b0;
      rsp_err_r <= 1'b0;
      rsp_rdata_r <= '0;
    end else begin
      rsp_ready_r <= 1'b0;
      unique case (win_state_r)
        WIN_IDLE: begin
          if (i_rbus.valid) begin
            rsp_err_r   <= 1'b0;
            rsp_rdata_r <= '0;
            win_state_r <= WIN_RESP;
            rsp_ready_r <= 1'b1;
            unique case (i_rbus.addr)
              8'h00: begin
                if (i_rbus.write) begin
                  rsp_err_r <= 1'b1;
                end else begin
                  rsp_rdata_r <= i_status;
                end
              end
              8'h04: begin
                if (i_rbus.write) begin
                  sel_spare_r <= i_rbus.wdata[3:0];
                  sel_bank_r  <= i_rbus.wdata[11:8];
                  sel_ch_r    <= i_rbus.wdata[19:16];
                end else begin
                  rsp_rdata_r[3:0]   <= sel_spare_r;
                  rsp_rdata_r[11:8]  <= sel_bank_r;
                  rsp_rdata_r[19:16] <= sel_ch_r;
                end
              end
              8'h08: begin
                if (i_rbus.write) begin
                  rsp_err_r <= 1'b1;
                end else begin
                  rsp_ready_r <= 1'b0;
                  win_state_r <= WIN_RAM;
                end
              end
              8'h0C: begin
                if (i_rbus.write) begin
                  rsp_err_r <= 1'b1;
                end else if (sel_in_range) begin
                  rsp_rdata_r[3:0] <= i_used[sel_line[LINE_AW-1-:CH_W]][sel_line[BANK_W-1:0]].rows;
                  rsp_rdata_r[10:8] <= i_used[sel_line[LINE_AW-1-:CH_W]][sel_line[BANK_W-1:0]].cols;
                end
              end
              8'h10: begin
                if (i_rbus.write) begin
                  rsp_err_r <= 1'b1;
                end else begin
                  rsp_rdata_r[15:0] <= i_fuse_words;
                end
              end
              default: rsp_err_r <= 1'b1;
            endcase
          end
        end

        WIN_RAM: begin
          if (ram_en) begin
            win_state_r <= WIN_DATA;
          end
        end

        WIN_DATA: begin
          if (sel_in_range && i_line_valid[sel_line]) begin
            rsp_rdata_r <= REG_DW'({i_ram_damaged[sel_spare_r], i_ram_line[sel_spare_r]});
          end
          rsp_ready_r <= 1'b1;
          win_state_r <= WIN_RESP;
        end

        WIN_RESP: win_state_r <= WIN_IDLE;

        default: win_state_r <= WIN_IDLE;
      endcase
    end
  end

  assign o_ram_en = ram_en;
  assign o_line = sel_line;
  assign o_rbus.ready = rsp_ready_r;
  assign o_rbus.err = rsp_err_r;
  assign o_rbus.rdata = rsp_rdata_r;

`ifndef SYNTHESIS
  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_ready_r |=> !rsp_ready_r);
  a_data_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) (win_state_r == WIN_DATA) |-> $past(ram_en));
`endif

endmodule
