// Program store

module aq_prog_store
  import aq_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the lockstep mode bit matters here
    input  cfg_t                          i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_reg_req,
    input  logic                          i_reg_write,
    input  logic [    PC_W-1:0]           i_reg_addr,
    input  logic [  INSN_W-1:0]           i_reg_wdata,
    output logic                          o_reg_gnt,
    output logic                          o_reg_rvalid,
    output logic [  INSN_W-1:0]           o_reg_rdata,
    input  logic                          i_chk_req,
    input  logic [    PC_W-1:0]           i_chk_addr,
    output logic                          o_chk_gnt,
    output logic                          o_chk_rvalid,
    output logic [  INSN_W-1:0]           o_chk_rdata,
    input  logic [CHANNELS-1:0]           i_fetch_req,
    input  logic [CHANNELS-1:0][PC_W-1:0] i_fetch_pc,
    output logic [CHANNELS-1:0]           o_fetch_gnt,
    output logic [CHANNELS-1:0]           o_fetch_valid,
    output logic [  INSN_W-1:0]           o_fetch_insn
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_DEPTH = PROG_DEPTH / HALVES;
  localparam int unsigned HALF_AW = PC_W - 1;

  logic [CHANNELS-1:0] rr_mask_r;
  logic [CHANNELS-1:0] rr_mask_nxt;
  logic [CHANNELS-1:0] masked_req;
  logic [CHANNELS-1:0] rr_pick;
  logic [CHANNELS-1:0] first_req;
  logic [CHANNELS-1:0] fetch_sel;
  logic [CHANNELS-1:0] addr_sel;
  logic [CHANNELS-1:0] fetch_gnt;
  logic [PC_W-1:0] fetch_pc;
  logic chk_gnt;
  logic reg_gnt;
  logic access;
  logic write;
  logic [PC_W-1:0] addr;
  logic half_r;
  logic chk_rvalid_r;
  logic reg_rvalid_r;
  logic [CHANNELS-1:0] fetch_valid_r;
  logic [HALVES-1:0][INSN_W-1:0] half_rdata;
  logic [INSN_W-1:0] rdata;

  // Pick the next channel round robin
  assign masked_req = i_fetch_req & rr_mask_r;
  assign rr_pick = (masked_req != '0) ? (masked_req & (~masked_req + 1'b1)) :
      (i_fetch_req & (~i_fetch_req + 1'b1));
  assign first_req = i_fetch_req & (~i_fetch_req + 1'b1);

  // Grant by priority: checker, register window, fetch. The register window
  // goes ahead of the channels, because they can fetch in every cycle of a
  // test and would hold a program read, and the bus behind it, to the end.
  assign chk_gnt = rst_n && i_chk_req;
  assign reg_gnt = rst_n && i_reg_req && !i_chk_req;
  assign fetch_sel = i_cfg.lockstep ? i_fetch_req : rr_pick;
  assign fetch_gnt = (rst_n && !i_chk_req && !i_reg_req) ? fetch_sel : '0;

  // Use the pc of the lowest granted channel
  assign addr_sel = i_cfg.lockstep ? first_req : rr_pick;

  always_comb begin
    fetch_pc = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (addr_sel[c]) begin
        fetch_pc = fetch_pc | i_fetch_pc[c];
      end
    end
  end

  always_comb begin
    access = chk_gnt || (fetch_gnt != '0) || reg_gnt;
    write  = reg_gnt && i_reg_write;
    if (i_chk_req) begin
      addr = i_chk_addr;
    end else if (i_reg_req) begin
      addr = i_reg_addr;
    end else begin
      addr = fetch_pc;
    end
  end

  // Move the round-robin mask past the granted channel
  assign rr_mask_nxt = ~((fetch_gnt << 1) - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_mask_r     <= '1;
      chk_rvalid_r  <= 1'b0;
      reg_rvalid_r  <= 1'b0;
      fetch_valid_r <= '0;
      half_r        <= 1'b0;
    end else begin
      if (!i_cfg.lockstep && (fetch_gnt != '0)) begin
        rr_mask_r <= rr_mask_nxt;
      end
      chk_rvalid_r  <= chk_gnt;
      reg_rvalid_r  <= reg_gnt && !i_reg_write;
      fetch_valid_r <= fetch_gnt;
      if (access && !write) begin
        half_r <= addr[PC_W-1];
      end
    end
  end

  // Two macros, split on the top pc bit
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    aq_ram_1rw #(
        .DEPTH(HALF_DEPTH),
        .WIDTH(INSN_W),
        .MACRO("fakeram_256x128")
    ) u_ram (
        .clk(clk),
        .i_en(access && (addr[PC_W-1] == 1'(h))),
        .i_we(write),
        .i_addr(addr[HALF_AW-1:0]),
        .i_wdata(i_reg_wdata),
        .o_rdata(half_rdata[h])
    );
  end

  assign rdata = half_rdata[half_r];

  assign o_chk_gnt = chk_gnt;
  assign o_chk_rvalid = chk_rvalid_r;
  assign o_chk_rdata = rdata;
  assign o_fetch_gnt = fetch_gnt;
  assign o_fetch_valid = fetch_valid_r;
  assign o_fetch_insn = rdata;
  assign o_reg_gnt = reg_gnt;
  assign o_reg_rvalid = reg_rvalid_r;
  assign o_reg_rdata = rdata;

`ifndef SYNTHESIS
  logic lockstep_pcs_equal;
  always_comb begin
    lockstep_pcs_equal = 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      if (i_fetch_req[c] && (i_fetch_pc[c] != fetch_pc)) begin
        lockstep_pcs_equal = 1'b0;
      end
    end
  end

  a_lockstep_same_pc :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (i_cfg.lockstep && (fetch_gnt != '0)) |-> lockstep_pcs_equal);
  a_one_fetch_independent :
  assert property (@(posedge clk) disable iff (!rst_n) !i_cfg.lockstep |-> $onehot0(fetch_gnt));
  a_one_requester_served :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {chk_gnt, (fetch_gnt != '0), reg_gnt}
  ));
  a_fetch_waits_for_checker :
  assert property (@(posedge clk) disable iff (!rst_n) i_chk_req |-> (fetch_gnt == '0) && !reg_gnt);
  a_window_before_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (i_reg_req && !i_chk_req) |-> reg_gnt && (fetch_gnt == '0));
  a_fetch_valid_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n) o_fetch_valid == $past(fetch_gnt));
`endif

endmodule
