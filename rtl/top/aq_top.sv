// Aquileia-MBIST top

module aq_top
  import aq_pkg::*;
#(
    parameter logic [31:0] IDCODE = IDCODE_DEFAULT
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Test access port
    input  logic                                 i_tck,
    input  logic                                 i_trst_n,
    input  logic                                 i_tms,
    input  logic                                 i_tdi,
    output logic                                 o_tdo,
    output logic                                 o_tdo_en,
    // APB4
    input  logic                                 i_psel,
    input  logic                                 i_penable,
    input  logic                                 i_pwrite,
    input  logic          [        REG_AW-1:0]   i_paddr,
    input  logic          [        REG_DW-1:0]   i_pwdata,
    input  logic          [               3:0]   i_pstrb,
    input  logic          [               2:0]   i_pprot,
    output logic                                 o_pready,
    output logic          [        REG_DW-1:0]   o_prdata,
    output logic                                 o_pslverr,
    // Array ports
    output logic          [      CHANNELS-1:0]   o_row_valid,
    input  logic          [      CHANNELS-1:0]   i_row_ready,
    output row_cmd_e      [      CHANNELS-1:0]   o_row_cmd,
    output logic          [CHANNELS-1:0][BANK_W-1:0] o_row_bank,
    output logic          [CHANNELS-1:0][ ROW_W-1:0] o_row_addr,
    output logic          [      CHANNELS-1:0]   o_col_valid,
    input  logic          [      CHANNELS-1:0]   i_col_ready,
    output logic          [      CHANNELS-1:0]   o_col_write,
    output logic          [CHANNELS-1:0][BANK_W-1:0] o_col_bank,
    output logic          [CHANNELS-1:0][ COL_W-1:0] o_col_addr,
    output logic          [CHANNELS-1:0][DATA_W-1:0] o_col_wdata,
    output logic          [CHANNELS-1:0][PORT_TAG_W-1:0] o_col_tag,
    output logic          [      CHANNELS-1:0]   o_col_pair,
    input  logic          [      CHANNELS-1:0]   i_rd_valid,
    input  logic          [CHANNELS-1:0][DATA_W-1:0] i_rd_data,
    input  logic          [CHANNELS-1:0][ PAR_W-1:0] i_rd_par,
    input  logic          [CHANNELS-1:0][PORT_TAG_W-1:0] i_rd_tag,
    // On-die ECC fields of the array ports
    output logic          [      CHANNELS-1:0]   o_col_bypass,
    output logic          [CHANNELS-1:0][ ECC_K-1:0] o_col_wcheck,
    input  logic          [CHANNELS-1:0][ ECC_K-1:0] i_rd_check,
    input  sev_e          [      CHANNELS-1:0]   i_rd_sev,
    input  logic          [      CHANNELS-1:0]   i_rd_cpar,
    // Soft-repair chains
    output logic                                 o_rep_shift,
    output logic                                 o_rep_update,
    output logic          [      CHANNELS-1:0]   o_rep_sdo,
    input  logic          [      CHANNELS-1:0]   i_rep_sdi,
    // Fuse macro
    output logic                                 o_fuse_req,
    input  logic                                 i_fuse_ack,
    output logic                                 o_fuse_write,
    output logic          [       FUSE_AW-1:0]   o_fuse_addr,
    output logic          [       FUSE_DW-1:0]   o_fuse_wdata,
    input  logic          [       FUSE_DW-1:0]   i_fuse_rdata,
    // Status
    output logic                                 o_irq,
    output logic                                 o_busy
);

  logic core_rst_n;
  logic [CHANNELS-1:0] chan_rst_n;

  // Register file and control
  cfg_t cfg;
  logic chk_start;
  logic test_start;
  logic abort;
  logic [CHANNELS-1:0] chan_abort;
  logic rep_soft;
  logic rep_fuse;

  // Program store ports
  logic prog_req;
  logic prog_write;
  logic [PC_W-1:0] prog_addr;
  logic [INSN_W-1:0] prog_wdata;
  logic prog_gnt;
  logic prog_rvalid;
  logic [INSN_W-1:0] prog_rdata;
  logic chk_req;
  logic [PC_W-1:0] chk_addr;
  logic chk_gnt;
  logic chk_rvalid;
  logic [INSN_W-1:0] chk_rdata;
  logic [CHANNELS-1:0] fetch_req;
  logic [CHANNELS-1:0][PC_W-1:0] fetch_pc;
  logic [CHANNELS-1:0] fetch_gnt;
  logic [CHANNELS-1:0] fetch_valid;
  logic [INSN_W-1:0] fetch_insn;

  // Checker results
  logic chk_busy;
  logic chk_done;
  chk_err_e chk_err;
  logic [PC_W-1:0] chk_err_pc;
  logic [BOUND_W-1:0] bound;

  // Dispatcher and channels
  logic [CHANNELS-1:0] ch_start;
  logic [CHANNELS-1:0] ch_abort;
  logic [CHANNELS-1:0] ch_isolate;
  logic [CHANNELS-1:0] ch_adv_en;
  logic [CHANNELS-1:0] ch_room;
  logic [CHANNELS-1:0] ch_blocked;
  logic [CHANNELS-1:0] ch_pausing;
  logic [CHANNELS-1:0] ch_ana_done;
  ch_state_e [CHANNELS-1:0] ch_state;
  logic [CHANNELS-1:0][POP_W-1:0] ch_pop;
  logic disp_busy;
  logic disp_done;
  logic [CNT_W-1:0] gfail;

  // Analysis and repair
  bank_verdict_t [CHANNELS-1:0][BANKS-1:0] verdict;
  bank_alloc_t [CHANNELS-1:0] alloc;
  bank_used_t [CHANNELS-1:0][BANKS-1:0] used;
  logic [BANK_W-1:0] alloc_bank;
  logic rep_busy;
  logic rep_done;
  rep_err_e rep_err;
  logic rep_loading;

  // Register windows
  rbus_req_t rep_rbus_req;
  rbus_rsp_t rep_rbus_rsp;
  rbus_req_t [CHANNELS-1:0] ch_rbus_req;
  rbus_rsp_t [CHANNELS-1:0] ch_rbus_rsp;
  rbus_req_t [CHANNELS-1:0] ana_rbus_req;
  rbus_rsp_t [CHANNELS-1:0] ana_rbus_rsp;

  // Synchronize the engine reset
  aq_reset_sync #(
      .ASYNC_ASSERT(1'b0),
      .COPIES      (CHANNELS + 1)
  ) u_rst_sync (
      .clk(clk),
      .i_rst_n(rst_n),
      .o_rst_n({chan_rst_n, core_rst_n})
  );

  aq_access #(
      .IDCODE(IDCODE)
  ) u_access (
      .clk(clk),
      .rst_n(core_rst_n),
      .i_tck(i_tck),
      .i_trst_n(i_trst_n),
      .i_tms(i_tms),
      .i_tdi(i_tdi),
      .o_tdo(o_tdo),
      .o_tdo_en(o_tdo_en),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .i_pstrb(i_pstrb),
      .i_pprot(i_pprot),
      .o_pready(o_pready),
      .o_prdata(o_prdata),
      .o_pslverr(o_pslverr),
      .o_cfg(cfg),
      .o_start(chk_start),
      .o_test_start(test_start),
      .o_abort(abort),
      .o_chan_abort(chan_abort),
      .o_rep_soft(rep_soft),
      .o_rep_fuse(rep_fuse),
      .o_irq(o_irq),
      .o_busy(o_busy),
      .o_prog_req(prog_req),
      .o_prog_write(prog_write),
      .o_prog_addr(prog_addr),
      .o_prog_wdata(prog_wdata),
      .i_prog_gnt(prog_gnt),
      .i_prog_rvalid(prog_rvalid),
      .i_prog_rdata(prog_rdata),
      .i_chk_done(chk_done),
      .i_chk_err(chk_err),
      .i_chk_err_pc(chk_err_pc),
      .i_bound(bound),
      .i_disp_done(disp_done),
      .i_gfail(gfail),
      .i_ch_state(ch_state),
      .i_rep_done(rep_done),
      .i_rep_err(rep_err),
      .i_rep_loading(rep_loading),
      .o_rep_rbus(rep_rbus_req),
      .i_rep_rbus(rep_rbus_rsp),
      .o_ch_rbus(ch_rbus_req),
      .i_ch_rbus(ch_rbus_rsp),
      .o_ana_rbus(ana_rbus_req),
      .i_ana_rbus(ana_rbus_rsp)
  );

  aq_prog_store u_prog_store (
      .clk(clk),
      .rst_n(core_rst_n),
      .i_cfg(cfg),
      .i_reg_req(prog_req),
      .i_reg_write(prog_write),
      .i_reg_addr(prog_addr),
      .i_reg_wdata(prog_wdata),
      .o_reg_gnt(prog_gnt),
      .o_reg_rvalid(prog_rvalid),
      .o_reg_rdata(prog_rdata),
      .i_chk_req(chk_req),
      .i_chk_addr(chk_addr),
      .o_chk_gnt(chk_gnt),
      .o_chk_rvalid(chk_rvalid),
      .o_chk_rdata(chk_rdata),
      .i_fetch_req(fetch_req),
      .i_fetch_pc(fetch_pc),
      .o_fetch_gnt(fetch_gnt),
      .o_fetch_valid(fetch_valid),
      .o_fetch_insn(fetch_insn)
  );

  aq_prog_check u_prog_check (
      .clk(clk),
      .rst_n(core_rst_n),
      .i_cfg(cfg),
      .i_start(chk_start),
      .o_chk_req(chk_req),
      .o_chk_addr(chk_addr),
      .i_chk_gnt(chk_gnt),
      .i_chk_rvalid(chk_rvalid),
      .i_chk_rdata(chk_rdata),
      .o_busy(chk_busy),
      .o_done(chk_done),
      .o_err(chk_err),
      .o_err_pc(chk_err_pc),
      .o_bound(bound)
  );

  aq_disp u_disp (
      .clk(clk),
      .rst_n(core_rst_n),
      .i_cfg(cfg),
      .i_start(test_start),
      .i_abort(abort),
      .i_chan_abort(chan_abort),
      .o_ch_start(ch_start),
      .o_ch_abort(ch_abort),
      .o_ch_isolate(ch_isolate),
      .o_ch_adv_en(ch_adv_en),
      .i_ch_room(ch_room),
      .i_ch_blocked(ch_blocked),
      .i_ch_pausing(ch_pausing),
      .i_ch_ana_done(ch_ana_done),
      .i_ch_state(ch_state),
      .i_ch_pop(ch_pop),
      .o_busy(disp_busy),
      .o_done(disp_done),
      .o_gfail(gfail)
  );

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_chan
    aq_chan u_chan (
        .clk(clk),
        .rst_n(chan_rst_n[ch]),
        .i_cfg(cfg),
        .i_enabled(cfg.chan_enable[ch]),
        .i_bound(bound),
        .i_start(ch_start[ch]),
        .i_abort(ch_abort[ch]),
        .i_isolate(ch_isolate[ch]),
        .i_adv_en(ch_adv_en[ch]),
        .o_fetch_req(fetch_req[ch]),
        .o_fetch_pc(fetch_pc[ch]),
        .i_fetch_gnt(fetch_gnt[ch]),
        .i_fetch_valid(fetch_valid[ch]),
        .i_fetch_insn(fetch_insn),
        .o_row_valid(o_row_valid[ch]),
        .i_row_ready(i_row_ready[ch]),
        .o_row_cmd(o_row_cmd[ch]),
        .o_row_bank(o_row_bank[ch]),
        .o_row_addr(o_row_addr[ch]),
        .o_col_valid(o_col_valid[ch]),
        .i_col_ready(i_col_ready[ch]),
        .o_col_write(o_col_write[ch]),
        .o_col_bank(o_col_bank[ch]),
        .o_col_addr(o_col_addr[ch]),
        .o_col_wdata(o_col_wdata[ch]),
        .o_col_wcheck(o_col_wcheck[ch]),
        .o_col_bypass(o_col_bypass[ch]),
        .o_col_tag(o_col_tag[ch]),
        .o_col_pair(o_col_pair[ch]),
        .i_rd_valid(i_rd_valid[ch]),
        .i_rd_data(i_rd_data[ch]),
        .i_rd_par(i_rd_par[ch]),
        .i_rd_tag(i_rd_tag[ch]),
        .i_rd_check(i_rd_check[ch]),
        .i_rd_sev(i_rd_sev[ch]),
        .i_rd_cpar(i_rd_cpar[ch]),
        .o_state(ch_state[ch]),
        .o_room(ch_room[ch]),
        .o_blocked(ch_blocked[ch]),
        .o_pausing(ch_pausing[ch]),
        .o_pop(ch_pop[ch]),
        .i_seed(used[ch]),
        .i_alloc_bank(alloc_bank),
        .o_alloc(alloc[ch]),
        .o_verdict(verdict[ch]),
        .o_ana_done(ch_ana_done[ch]),
        .i_ch_rbus(ch_rbus_req[ch]),
        .o_ch_rbus(ch_rbus_rsp[ch]),
        .i_ana_rbus(ana_rbus_req[ch]),
        .o_ana_rbus(ana_rbus_rsp[ch])
    );
  end

  aq_repair u_repair (
      .clk(clk),
      .rst_n(core_rst_n),
      .i_cfg(cfg),
      .i_soft(rep_soft),
      .i_fuse(rep_fuse),
      .i_test_start(test_start),
      .o_busy(rep_busy),
      .o_done(rep_done),
      .o_err(rep_err),
      .o_loading(rep_loading),
      .i_verdict(verdict),
      .o_alloc_bank(alloc_bank),
      .i_alloc(alloc),
      .o_used(used),
      .o_rep_shift(o_rep_shift),
      .o_rep_update(o_rep_update),
      .o_rep_sdo(o_rep_sdo),
      .i_rep_sdi(i_rep_sdi),
      .o_fuse_req(o_fuse_req),
      .i_fuse_ack(i_fuse_ack),
      .o_fuse_write(o_fuse_write),
      .o_fuse_addr(o_fuse_addr),
      .o_fuse_wdata(o_fuse_wdata),
      .i_fuse_rdata(i_fuse_rdata),
      .i_rbus(rep_rbus_req),
      .o_rbus(rep_rbus_rsp)
  );

`ifndef SYNTHESIS
  // The array-port lanes are registered, so they clear one cycle into the reset
  a_outputs_idle_in_reset :
  assert property (@(posedge clk) !core_rst_n && $past(!core_rst_n) |-> (o_row_valid == '0
                                                     && o_col_valid == '0 && !o_fuse_req));
  a_busy_during_checker :
  assert property (@(posedge clk) disable iff (!core_rst_n) chk_busy |-> o_busy);
  a_busy_during_test :
  assert property (@(posedge clk) disable iff (!core_rst_n) disp_busy |-> o_busy);
  a_busy_during_repair :
  assert property (@(posedge clk) disable iff (!core_rst_n) rep_busy |-> o_busy);
`endif

endmodule
