// Test access unit bench

`timescale 1ps / 1ps

module tb_access;
  import aq_pkg::*;

  localparam int unsigned CLK_HALF = 1042;
  localparam int unsigned TCK_HALF = 8333;
  localparam logic [31:0] IDCODE = 32'h1234_5679;
  localparam int unsigned ACCESS_W = 50;

  // TAP status codes
  localparam logic [1:0] TS_DONE = 2'd0;
  localparam logic [1:0] TS_ERROR = 2'd1;
  localparam logic [1:0] TS_NOT_READY = 2'd2;
  localparam logic [1:0] TS_BUSY = 2'd3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic tdo;
  logic tdo_en;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  cfg_t cfg;
  logic start;
  logic test_start;
  logic abort;
  logic [CHANNELS-1:0] chan_abort;
  logic rep_soft;
  logic rep_fuse;
  logic irq;
  logic busy;
  logic prog_req;
  logic prog_write;
  logic [PC_W-1:0] prog_addr;
  logic [INSN_W-1:0] prog_wdata;
  logic prog_gnt;
  logic prog_rvalid;
  logic [INSN_W-1:0] prog_rdata;
  logic chk_req = 1'b0;
  logic chk_done = 1'b0;
  chk_err_e chk_err = CHK_OK;
  logic [PC_W-1:0] chk_err_pc = '0;
  logic [BOUND_W-1:0] bound = '0;
  logic disp_done = 1'b0;
  logic [CNT_W-1:0] gfail = '0;
  ch_state_e [CHANNELS-1:0] ch_state;
  logic rep_done = 1'b0;
  rep_err_e rep_err = REP_OK;
  logic rep_loading = 1'b0;
  rbus_req_t rep_rbus_req;
  rbus_rsp_t rep_rbus_rsp;
  rbus_req_t [CHANNELS-1:0] ch_rbus_req;
  rbus_rsp_t [CHANNELS-1:0] ch_rbus_rsp;
  rbus_req_t [CHANNELS-1:0] ana_rbus_req;
  rbus_rsp_t [CHANNELS-1:0] ana_rbus_rsp;

  int passed = 0;
  int failed = 0;
  int start_pulses = 0;
  int abort_pulses = 0;
  int soft_pulses = 0;
  int fuse_pulses = 0;
  int test_start_pulses = 0;
  logic [CHANNELS-1:0] chan_abort_seen = '0;

  // Reference state
  logic [31:0] exp_cfg[logic [7:0]];
  logic [31:0] cfg_mask[logic [7:0]];
  logic [INSN_W-1:0] exp_prog[PROG_DEPTH];
  int exp_prog_addr = 0;
  logic [31:0] win_mem[3][CHANNELS][64];

  always #(CLK_HALF) clk = !clk;

  aq_access #(
      .IDCODE(IDCODE)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_tck        (tck),
      .i_trst_n     (trst_n),
      .i_tms        (tms),
      .i_tdi        (tdi),
      .o_tdo        (tdo),
      .o_tdo_en     (tdo_en),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (3'b010),
      .o_pready     (pready),
      .o_prdata     (prdata),
      .o_pslverr    (pslverr),
      .o_cfg        (cfg),
      .o_start      (start),
      .o_test_start (test_start),
      .o_abort      (abort),
      .o_chan_abort (chan_abort),
      .o_rep_soft   (rep_soft),
      .o_rep_fuse   (rep_fuse),
      .o_irq        (irq),
      .o_busy       (busy),
      .o_prog_req   (prog_req),
      .o_prog_write (prog_write),
      .o_prog_addr  (prog_addr),
      .o_prog_wdata (prog_wdata),
      .i_prog_gnt   (prog_gnt),
      .i_prog_rvalid(prog_rvalid),
      .i_prog_rdata (prog_rdata),
      .i_chk_done   (chk_done),
      .i_chk_err    (chk_err),
      .i_chk_err_pc (chk_err_pc),
      .i_bound      (bound),
      .i_disp_done  (disp_done),
      .i_gfail      (gfail),
      .i_ch_state   (ch_state),
      .i_rep_done   (rep_done),
      .i_rep_err    (rep_err),
      .i_rep_loading(rep_loading),
      .o_rep_rbus   (rep_rbus_req),
      .i_rep_rbus   (rep_rbus_rsp),
      .o_ch_rbus    (ch_rbus_req),
      .i_ch_rbus    (ch_rbus_rsp),
      .o_ana_rbus   (ana_rbus_req),
      .i_ana_rbus   (ana_rbus_rsp)
  );

  // Program store, with checker reads stealing cycles and channel fetches
  typedef enum {
    STEAL_RANDOM,
    STEAL_ALWAYS,
    STEAL_NEVER
  } steal_e;

  localparam int unsigned FETCH_BASE = 100;
  localparam int unsigned FETCH_WORDS = 8;

  steal_e steal = STEAL_RANDOM;
  logic chk_gnt_unused;
  logic chk_rvalid_unused;
  logic [INSN_W-1:0] chk_rdata_unused;
  logic fetch_load = 1'b0;
  int unsigned fetch_step = 0;
  logic [CHANNELS-1:0] fetch_req = '0;
  logic [CHANNELS-1:0][PC_W-1:0] fetch_pc = '0;
  logic [CHANNELS-1:0] fetch_gnt;
  logic [CHANNELS-1:0] fetch_valid;
  logic [INSN_W-1:0] fetch_insn;

  aq_prog_store u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_cfg        (cfg),
      .i_reg_req    (prog_req),
      .i_reg_write  (prog_write),
      .i_reg_addr   (prog_addr),
      .i_reg_wdata  (prog_wdata),
      .o_reg_gnt    (prog_gnt),
      .o_reg_rvalid (prog_rvalid),
      .o_reg_rdata  (prog_rdata),
      .i_chk_req    (chk_req),
      .i_chk_addr   ('0),
      .o_chk_gnt    (chk_gnt_unused),
      .o_chk_rvalid (chk_rvalid_unused),
      .o_chk_rdata  (chk_rdata_unused),
      .i_fetch_req  (fetch_req),
      .i_fetch_pc   (fetch_pc),
      .o_fetch_gnt  (fetch_gnt),
      .o_fetch_valid(fetch_valid),
      .o_fetch_insn (fetch_insn)
  );

  // Steal store cycles now and then
  always @(negedge clk) begin
    logic draw;
    draw = ($urandom_range(0, 3) == 0);
    chk_req <= (steal == STEAL_RANDOM) ? draw : (steal == STEAL_ALWAYS);
  end

  // Fetch in every cycle while the load is on, with equal pcs in lockstep mode
  always @(negedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      fetch_req[c] <= fetch_load;
      fetch_pc[c]  <= PC_W'(FETCH_BASE + (fetch_step + (cfg.lockstep ? 0 : c)) % FETCH_WORDS);
    end
    fetch_step++;
  end

  // Count the fetch cycles lost, check the grants and the fetched words, and
  // time each access of the register engine from the cycle it is taken
  int unsigned cycle = 0;
  int fetch_lost = 0;
  int fetch_lost_to_window = 0;
  int fetch_faults = 0;
  int fetch_words = 0;
  logic fetch_pending = 1'b0;
  logic [PC_W-1:0] fetch_granted_pc;
  int taken_cycle = 0;
  int answer_cycle = -1;
  logic answer_pending = 1'b0;
  logic ack_before = 1'b0;

  always @(posedge clk) begin
    cycle++;

    if (rst_n && (fetch_req != '0)) begin
      if (fetch_gnt == '0) begin
        fetch_lost++;
        if (prog_gnt) fetch_lost_to_window++;
      end else if (cfg.lockstep ? (fetch_gnt != fetch_req) : !$onehot(fetch_gnt)) begin
        fetch_faults++;
        $display("FAIL %0t: fetch grant %b for requests %b, lockstep %0d", $time, fetch_gnt,
                 fetch_req, cfg.lockstep);
      end
    end
    if (rst_n && fetch_pending && (fetch_valid != '0)) begin
      fetch_words++;
      if (fetch_insn !== exp_prog[fetch_granted_pc]) begin
        fetch_faults++;
        $display("FAIL %0t: fetched word at pc %0d differs", $time, fetch_granted_pc);
      end
    end
    fetch_pending = rst_n && (fetch_gnt != '0);
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (fetch_gnt[c]) fetch_granted_pc = fetch_pc[c];
    end

    if (dut.u_regs.u_access.grant_apb || dut.u_regs.u_access.grant_tap) begin
      taken_cycle = cycle;
      answer_cycle = -1;
      answer_pending = 1'b1;
    end else if (answer_pending &&
                 ((psel && penable && pready) || (dut.u_tap_cdc.o_ack && !ack_before))) begin
      answer_cycle   = cycle;
      answer_pending = 1'b0;
    end
    ack_before = dut.u_tap_cdc.o_ack;
  end

  // Watch the crossing from each engine reset until it is ready again. It must
  // become ready at H6, or from the edge after the one at which the
  // synchronized request falls if that is later, and it must neither
  // acknowledge nor change the held result before.
  int settle_high = 0;
  logic settle_watch = 1'b0;
  logic settle_expect = 1'b0;
  logic settle_fault = 1'b0;
  logic settle_held_at_h6 = 1'b0;
  int settle_held_resets = 0;
  logic [REG_DW+1:0] settle_result;
  time reset_time = 0;

  task automatic settle_fail(input string what);
    if (!settle_fault) begin
      failed++;
      $display("FAIL %0t: after the engine reset at %0t, %s (H%0d)", $time, reset_time, what,
               settle_high + 2);
    end
    settle_fault = 1'b1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!settle_watch) begin
        reset_time = $time;
        settle_result = {dut.u_tap_cdc.o_rsp_status, dut.u_tap_cdc.o_rsp_rdata};
        settle_fault = 1'b0;
      end
      settle_watch  = 1'b1;
      settle_high   = 0;
      settle_expect = 1'b0;
    end else if (settle_watch) begin
      settle_high++;
      if (dut.u_tap_cdc.o_clk_ready != settle_expect) begin
        settle_fail($sformatf("crossing ready %0d", dut.u_tap_cdc.o_clk_ready));
      end
      if (dut.u_tap_cdc.o_ack) settle_fail("acknowledge raised before the crossing is ready");
      if ({dut.u_tap_cdc.o_rsp_status, dut.u_tap_cdc.o_rsp_rdata} !== settle_result) begin
        settle_fail("held result changed before the crossing is ready");
      end
      if (settle_high == 4) begin
        settle_held_at_h6 = dut.u_tap_cdc.req_sync;
        if (settle_held_at_h6) settle_held_resets++;
      end
      if (dut.u_tap_cdc.o_clk_ready) begin
        settle_watch = 1'b0;
        if (!settle_fault) passed++;
      end else begin
        settle_expect = (settle_high >= 4) && !dut.u_tap_cdc.req_sync;
      end
    end
  end

  // Record the times that decide the outcome of an access met by a reset
  time ack_rise_time = 0;
  time tck_rises[$];
  always @(posedge dut.u_tap_cdc.o_ack) if (ack_rise_time == 0) ack_rise_time = $time;
  always @(posedge tck) tck_rises.push_back($time);

  // Window models answer after a random delay
  int win_delay[3][CHANNELS];
  always @(posedge clk) begin
    rep_rbus_rsp <= '0;
    ch_rbus_rsp  <= '0;
    ana_rbus_rsp <= '0;
    for (int w = 0; w < 3; w++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        rbus_req_t req;
        logic answered;
        if (w == 0) begin
          req = (c == 0) ? rep_rbus_req : '0;
          answered = rep_rbus_rsp.ready;
        end else if (w == 1) begin
          req = ch_rbus_req[c];
          answered = ch_rbus_rsp[c].ready;
        end else begin
          req = ana_rbus_req[c];
          answered = ana_rbus_rsp[c].ready;
        end
        if (req.valid && !answered) begin
          if (win_delay[w][c] == 0) begin
            win_delay[w][c] = $urandom_range(1, 4);
          end
          win_delay[w][c]--;
          if (win_delay[w][c] == 0) begin
            rbus_rsp_t rsp;
            rsp.ready = 1'b1;
            rsp.err   = (req.addr == 8'hFC);
            rsp.rdata = rsp.err ? 32'hDEAD_BEEF : win_mem[w][c][req.addr[7:2]];
            if (req.write && !rsp.err) begin
              win_mem[w][c][req.addr[7:2]] = req.wdata;
            end
            if (w == 0) rep_rbus_rsp <= rsp;
            else if (w == 1) ch_rbus_rsp[c] <= rsp;
            else ana_rbus_rsp[c] <= rsp;
          end
        end
      end
    end
  end

  // Count command pulses
  always @(posedge clk) begin
    if (rst_n) begin
      if (start) start_pulses++;
      if (abort) abort_pulses++;
      if (rep_soft) soft_pulses++;
      if (rep_fuse) fuse_pulses++;
      if (test_start) test_start_pulses++;
      chan_abort_seen <= chan_abort_seen | chan_abort;
    end
  end

  task automatic check(input string what, input logic ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  task automatic check32(input string what, input logic [31:0] seen, input logic [31:0] expected);
    if (seen === expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s: expected 0x%08x, seen 0x%08x", $time, what, expected, seen);
    end
  endtask

  // APB master
  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int waited;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    while (!pready) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) begin
        $display("FAIL: APB access to 0x%04x hangs", addr);
        failed++;
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] wdata,
                           input logic exp_err = 1'b0, input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, wdata, strb, rdata, err);
    check($sformatf("APB write 0x%04x error %0d", addr, exp_err), err == exp_err);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] rdata,
                          input logic exp_err = 1'b0);
    logic err;
    apb(1'b0, addr, '0, 4'h0, rdata, err);
    check($sformatf("APB read 0x%04x error %0d", addr, exp_err), err == exp_err);
  endtask

  task automatic apb_expect(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    apb_read(addr, rdata);
    check32($sformatf("APB read 0x%04x", addr), rdata, expected);
  endtask

  // JTAG master
  task automatic jtag_clock(input logic tms_value, input logic tdi_value, output logic tdo_value);
    tms = tms_value;
    tdi = tdi_value;
    #(TCK_HALF);
    tdo_value = tdo;
    tck = 1'b1;
    #(TCK_HALF);
    tck = 1'b0;
  endtask

  task automatic jtag_tms(input logic tms_value);
    logic unused;
    jtag_clock(tms_value, 1'b0, unused);
  endtask

  task automatic jtag_reset();
    for (int i = 0; i < 5; i++) jtag_tms(1'b1);
    jtag_tms(1'b0);
  endtask

  task automatic jtag_ir(input logic [3:0] code);
    logic unused;
    jtag_tms(1'b1);
    jtag_tms(1'b1);
    jtag_tms(1'b0);
    jtag_tms(1'b0);
    for (int i = 0; i < 4; i++) jtag_clock(i == 3, code[i], unused);
    jtag_tms(1'b1);
    jtag_tms(1'b0);
  endtask

  task automatic jtag_dr(input int width, input logic [63:0] data_in, output logic [63:0] data_out);
    logic bit_out;
    data_out = '0;
    jtag_tms(1'b1);
    jtag_tms(1'b0);
    jtag_tms(1'b0);
    for (int i = 0; i < width; i++) begin
      jtag_clock(i == width - 1, data_in[i], bit_out);
      data_out[i] = bit_out;
    end
    jtag_tms(1'b1);
    jtag_tms(1'b0);
  endtask

  // Register access through the TAP, polling until the status is final
  task automatic tap_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [1:0] status, output logic [31:0] rdata);
    logic [63:0] out;
    int polls;
    jtag_ir(4'h8);
    jtag_dr(ACCESS_W, {14'h0, addr, wdata, write ? 2'd2 : 2'd1}, out);
    polls = 0;
    do begin
      jtag_dr(ACCESS_W, '0, out);
      polls++;
    end while ((out[1:0] == TS_BUSY) && (polls < 50));
    status = out[1:0];
    rdata  = out[33:2];
    check($sformatf("TAP access 0x%04x address echoed", addr), out[49:34] == addr);
  endtask

  task automatic tap_write(input logic [15:0] addr, input logic [31:0] wdata,
                           input logic [1:0] exp_status = TS_DONE);
    logic [ 1:0] status;
    logic [31:0] rdata;
    tap_access(1'b1, addr, wdata, status, rdata);
    check($sformatf("TAP write 0x%04x status %0d (seen %0d)", addr, exp_status, status),
          status == exp_status);
  endtask

  task automatic tap_read(input logic [15:0] addr, output logic [31:0] rdata,
                          input logic [1:0] exp_status = TS_DONE);
    logic [1:0] status;
    tap_access(1'b0, addr, '0, status, rdata);
    check($sformatf("TAP read 0x%04x status %0d (seen %0d)", addr, exp_status, status),
          status == exp_status);
  endtask

  // Engine events driven by the bench
  task automatic pulse_chk(input chk_err_e err, input logic [PC_W-1:0] pc);
    @(negedge clk);
    chk_err = err;
    chk_err_pc = pc;
    chk_done = 1'b1;
    @(negedge clk);
    chk_done = 1'b0;
  endtask

  task automatic pulse_disp();
    @(negedge clk);
    disp_done = 1'b1;
    @(negedge clk);
    disp_done = 1'b0;
  endtask

  task automatic pulse_rep(input rep_err_e err);
    @(negedge clk);
    rep_err  = err;
    rep_done = 1'b1;
    @(negedge clk);
    rep_done = 1'b0;
  endtask

  // Expected configuration
  task automatic cfg_reset_values();
    logic [31:0] perm0;
    logic [31:0] perm1;
    logic [31:0] perm2;
    logic [31:0] colp;
    perm0 = 0;
    perm1 = 0;
    perm2 = 0;
    colp  = 0;
    for (int i = 0; i < 6; i++) perm0 |= 32'(i) << (5 * i);
    for (int i = 0; i < 6; i++) perm1 |= 32'(6 + i) << (5 * i);
    for (int i = 0; i < 5; i++) perm2 |= 32'(12 + i) << (5 * i);
    for (int i = 0; i < 6; i++) colp |= 32'(i) << (3 * i);
    exp_cfg[8'h80] = 0;
    exp_cfg[8'h84] = (CHANNELS == 32) ? 32'hFFFF_FFFF : ((32'd1 << CHANNELS) - 1);
    exp_cfg[8'h88] = 17 | (6 << 8) | ((BANKS - 1) << 16);
    exp_cfg[8'h8C] = perm0;
    exp_cfg[8'h90] = perm1;
    exp_cfg[8'h94] = perm2;
    exp_cfg[8'h98] = 0;
    exp_cfg[8'h9C] = colp;
    exp_cfg[8'hA0] = 0;
    exp_cfg[8'hA4] = 0;
    exp_cfg[8'hA8] = 2 | (2 << 8) | (4 << 16) | (2 << 24);
    exp_cfg[8'hAC] = 8;
    exp_cfg[8'hB0] = 0;
    exp_cfg[8'hB4] = 8 | (255 << 16);
    exp_cfg[8'hB8] = 4096;
    exp_cfg[8'hBC] = 1024;
  endtask

  task automatic cfg_masks();
    cfg_mask[8'h80] = 32'h0000_0FF7;
    cfg_mask[8'h84] = (32'd1 << CHANNELS) - 1;
    cfg_mask[8'h88] = 32'h0000_071F | (((32'd1 << BANK_W) - 1) << 16);
    cfg_mask[8'h8C] = 32'h3FFF_FFFF;
    cfg_mask[8'h90] = 32'h3FFF_FFFF;
    cfg_mask[8'h94] = 32'h01FF_FFFF;
    cfg_mask[8'h98] = 32'h0001_FFFF;
    cfg_mask[8'h9C] = 32'h3F03_FFFF;
    cfg_mask[8'hA0] = 32'h0001_FFFF;
    cfg_mask[8'hA4] = (DATA_W == 64) ? 32'h0001_7F3F : 32'h0001_3F3F;
    cfg_mask[8'hA8] = 32'h3F3F_3F3F;
    cfg_mask[8'hAC] = 32'h0000_03FF;
    cfg_mask[8'hB0] = 32'hFFFF_FFFF;
    cfg_mask[8'hB4] = 32'h0FFF_003F;
    cfg_mask[8'hB8] = 32'h000F_FFFF;
    cfg_mask[8'hBC] = 32'h0000_FFFF;
  endtask

  function automatic logic [31:0] lane_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  task automatic check_cfg_all(input string when);
    foreach (exp_cfg[a]) begin
      apb_expect({8'h00, a}, exp_cfg[a]);
    end
    // Spot-check the decoded cfg_t fields against the register values
    check32({when, ": cfg t_ras"}, 32'(cfg.timing.t_ras), (exp_cfg[8'hA8] >> 16) & 32'h3F);
    check32({when, ": cfg rd_timeout"}, 32'(cfg.rd_timeout), (exp_cfg[8'hB4] >> 16) & 32'hFFF);
    check32({when, ": cfg row_perm[13]"}, 32'(cfg.scramble.row_perm[13]),
            (exp_cfg[8'h94] >> 5) & 32'h1F);
    check32({when, ": cfg col_xor"}, 32'(cfg.scramble.col_xor), (exp_cfg[8'h9C] >> 24) & 32'h3F);
    check32({when, ": cfg reread"}, 32'(cfg.reread), (exp_cfg[8'h80] >> 4) & 32'hF);
    check32({when, ": cfg banks_m1"}, 32'(cfg.banks_m1),
            (exp_cfg[8'h88] >> 16) & ((32'd1 << BANK_W) - 1));
    check32({when, ": cfg fuse_timeout"}, 32'(cfg.fuse_timeout), exp_cfg[8'hBC]);
    check32({when, ": cfg tc.invert"}, 32'(cfg.tc.invert), (exp_cfg[8'hA4] >> 16) & 1);
    check32({when, ": cfg tc.bit_mask"}, 32'(cfg.tc.bit_mask), (exp_cfg[8'hA4] >> 8) & 32'h7F);
    check32({when, ": cfg ecc_on"}, 32'(cfg.ecc_on), (exp_cfg[8'h80] >> 2) & 1);
  endtask

  task automatic apb_prog_write(input int addr, input logic [INSN_W-1:0] insn);
    apb_write(REG_PROG_ADDR, 32'(addr));
    for (int k = 0; k < 4; k++) apb_write(REG_PROG_WDATA0 + 16'(4 * k), insn[32*k+:32]);
    exp_prog[addr] = insn;
  endtask

  task automatic check_prog(input int addr);
    logic [31:0] value;
    apb_write(REG_PROG_ADDR, 32'(addr));
    for (int k = 0; k < 4; k++) begin
      apb_read(REG_PROG_RDATA0 + 16'(4 * k), value);
      check32($sformatf("program word %0d.%0d", addr, k), value, exp_prog[addr][32*k+:32]);
    end
  endtask

  task automatic tap_prog_write(input int addr, input logic [INSN_W-1:0] insn);
    tap_write(REG_PROG_ADDR, 32'(addr));
    for (int k = 0; k < 4; k++) tap_write(REG_PROG_WDATA0 + 16'(4 * k), insn[32*k+:32]);
    exp_prog[addr] = insn;
  endtask

  function automatic logic [INSN_W-1:0] random_insn();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  task automatic engine_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    cfg_reset_values();
  endtask

  // Test bodies
  task automatic test_reset_values();
    logic [31:0] value;
    $display("test: reset values");
    apb_expect(REG_ID, {8'(BANKS), 8'(DATA_W), 8'(CHANNELS), BUILD_CODE});
    apb_expect(REG_VERSION, 32'h0000_0101);
    apb_expect(REG_STATUS, 0);
    apb_expect(REG_ERROR, 0);
    apb_expect(REG_IRQ_ENABLE, 0);
    apb_expect(REG_IRQ_STATUS, 0);
    apb_expect(REG_CTRL, 0);
    apb_expect(REG_PROG_ADDR, 0);
    check_cfg_all("reset");
    apb_read(REG_CHAN_ENDED, value);
    check32("CHAN_ENDED idle", value, 0);
  endtask

  task automatic test_apb_cfg();
    $display("test: configuration writes by APB with byte strobes");
    for (int n = 0; n < 60; n++) begin
      logic [ 7:0] a;
      logic [31:0] data;
      logic [ 3:0] strb;
      a = 8'h80 + 8'(4 * $urandom_range(0, 15));
      data = $urandom;
      strb = (n < 20) ? 4'hF : 4'($urandom_range(1, 15));
      apb_write({8'h00, a}, data, 1'b0, strb);
      exp_cfg[a] = ((exp_cfg[a] & ~lane_mask(strb)) | (data & lane_mask(strb))) & cfg_mask[a];
    end
    check_cfg_all("after APB writes");
  endtask

  task automatic test_unmapped();
    logic [31:0] value;
    logic err;
    logic [15:0] addrs[11];
    $display("test: unmapped, misaligned and read-only accesses");
    addrs = '{
        16'h0058,
        16'h007C,
        16'h00C0,
        16'h00FC,
        16'h0086,
        16'h0300,
        16'h0FFC,
        (CHANNELS < 16) ? 16'h1000 + 16'(CHANNELS * 256) : 16'h30FC,
        16'h2000 + 16'(CHANNELS * 256),
        16'h3000,
        16'hFFFC
    };
    foreach (addrs[i]) begin
      logic [15:0] a;
      a = addrs[i];
      apb(1'b0, a, '0, 4'h0, value, err);
      check($sformatf("unmapped read 0x%04x errors", a), err);
      check32($sformatf("unmapped read 0x%04x data", a), value, 0);
      apb(1'b1, a, 32'hFFFF_FFFF, 4'hF, value, err);
      check($sformatf("unmapped write 0x%04x errors", a), err);
    end
    apb_write(REG_ID, 32'h1, 1'b1);
    apb_write(REG_VERSION, 32'h1, 1'b1);
    apb_write(REG_STATUS, 32'h1, 1'b1);
    apb_write(REG_BOUND_LO, 32'h1, 1'b1);
    apb_write(REG_PROG_RDATA0, 32'h1, 1'b1);
    apb_expect(REG_ERROR, 0);
  endtask

  task automatic test_tap_basic();
    logic [63:0] out;
    $display("test: TAP IDCODE, BYPASS and instruction capture");
    jtag_reset();
    jtag_dr(32, 64'h0, out);
    check32("IDCODE after reset", out[31:0], IDCODE);
    jtag_ir(4'hF);
    jtag_dr(8, 64'hA5, out);
    check32("BYPASS delays by one bit", out[7:0], 8'h4A);
    jtag_ir(4'h3);
    jtag_dr(8, 64'h5A, out);
    check32("unused code acts as BYPASS", out[7:0], 8'hB4);
    // Capture-IR loads 0001
    begin
      logic [3:0] ir_out;
      logic bit_out;
      jtag_tms(1'b1);
      jtag_tms(1'b1);
      jtag_tms(1'b0);
      jtag_tms(1'b0);
      for (int i = 0; i < 4; i++) begin
        jtag_clock(i == 3, 1'b1, bit_out);
        ir_out[i] = bit_out;
      end
      jtag_tms(1'b1);
      jtag_tms(1'b0);
      check32("Capture-IR value", 32'(ir_out), 32'h1);
    end
    jtag_dr(32, 64'h0, out);
    check32("BYPASS after IR 1111", out[0], 0);
    jtag_ir(4'h1);
    jtag_dr(32, 64'h0, out);
    check32("IDCODE selected again", out[31:0], IDCODE);
    jtag_ir(4'h9);
    jtag_dr(32, 64'h0, out);
    check32("STATUS capture, ready and build code", out[15:0] & 16'hFF1F, {BUILD_CODE, 8'h10});
    for (int i = 0; i < 5; i++) jtag_tms(1'b1);
    jtag_tms(1'b0);
    jtag_dr(32, 64'h0, out);
    check32("five-TMS reset selects IDCODE", out[31:0], IDCODE);
  endtask

  task automatic test_tap_regs();
    logic [31:0] value;
    $display("test: register access by TAP, cross-checked by APB");
    for (int n = 0; n < 8; n++) begin
      logic [ 7:0] a;
      logic [31:0] data;
      a = 8'h80 + 8'(4 * $urandom_range(0, 15));
      data = $urandom;
      tap_write({8'h00, a}, data);
      exp_cfg[a] = data & cfg_mask[a];
      apb_expect({8'h00, a}, exp_cfg[a]);
      tap_read({8'h00, a}, value);
      check32("TAP read back", value, exp_cfg[a]);
    end
    tap_read(REG_ID, value);
    check32("TAP reads ID", value, {8'(BANKS), 8'(DATA_W), 8'(CHANNELS), BUILD_CODE});
    tap_read(16'h0058, value, TS_ERROR);
    tap_write(REG_STATUS, 32'h0, TS_ERROR);
    // Windows over the internal bus
    for (int n = 0; n < 6; n++) begin
      int c;
      logic [15:0] base;
      logic [7:0] off;
      logic [31:0] data;
      c = $urandom_range(0, CHANNELS - 1);
      base = (n % 3 == 0) ? REG_REPAIR_BASE : ((n % 3 == 1) ? REG_CHAN_BASE + 16'(c * 256) :
                                                REG_ANA_BASE + 16'(c * 256));
      off = 8'(4 * $urandom_range(0, 62));
      data = $urandom;
      if (n % 2 == 0) tap_write(base + 16'(off), data);
      else apb_write(base + 16'(off), data);
      apb_expect(base + 16'(off), data);
      tap_read(base + 16'(off), value);
      check32("window read by TAP", value, data);
      check32("window model holds the write", win_mem[n%3][(n%3==0)?0 : c][off[7:2]], data);
    end
    apb_read(REG_CHAN_BASE + 16'hFC, value, 1'b1);
    check32("window error returns 0", value, 0);
    tap_read(REG_ANA_BASE + 16'hFC, value, TS_ERROR);
    apb_write(REG_CHAN_BASE + 16'h10, 32'h1234, 1'b1, 4'h3);
  endtask

  task automatic test_program_window();
    logic [31:0] value;
    $display("test: program window by APB and TAP");
    for (int a = 0; a < 6; a++) apb_prog_write(a, random_insn());
    for (int a = 6; a < 8; a++) tap_prog_write(a, random_insn());
    apb_expect(REG_PROG_ADDR, 8);
    // Burst load with auto-increment
    apb_write(REG_PROG_ADDR, 32'd508);
    for (int a = 508; a < 512 + 2; a++) begin
      logic [INSN_W-1:0] insn;
      insn = random_insn();
      for (int k = 0; k < 4; k++) apb_write(REG_PROG_WDATA0 + 16'(4 * k), insn[32*k+:32]);
      exp_prog[a%512] = insn;
    end
    apb_expect(REG_PROG_ADDR, 2);
    // Read back by both ports
    apb_write(REG_PROG_ADDR, 32'd0);
    for (int a = 0; a < 8; a++) begin
      for (int k = 0; k < 4; k++) begin
        if (a % 2 == 0) apb_read(REG_PROG_RDATA0 + 16'(4 * k), value);
        else tap_read(REG_PROG_RDATA0 + 16'(4 * k), value);
        check32($sformatf("program word %0d.%0d", a, k), value, exp_prog[a][32*k+:32]);
      end
    end
    apb_expect(REG_PROG_ADDR, 8);
    apb_write(REG_PROG_ADDR, 32'd510);
    for (int a = 510; a < 514; a++) begin
      for (int k = 0; k < 4; k++) begin
        apb_read(REG_PROG_RDATA0 + 16'(4 * k), value);
        check32($sformatf("program word %0d.%0d", a % 512, k), value, exp_prog[a%512][32*k+:32]);
      end
    end
    apb_expect(REG_PROG_ADDR, 2);
    // A partial write to WDATA3 merges previous the store is written
    apb_write(REG_PROG_ADDR, 32'd20);
    for (int k = 0; k < 4; k++) apb_write(REG_PROG_WDATA0 + 16'(4 * k), 32'h1111_1111 * (k + 1));
    apb_write(REG_PROG_WDATA3, 32'hAABB_CCDD, 1'b0, 4'b0101);
    exp_prog[20] = {32'h4444_4444, 32'h3333_3333, 32'h2222_2222, 32'h1111_1111};
    exp_prog[21] = {32'h44BB_44DD, 32'h3333_3333, 32'h2222_2222, 32'h1111_1111};
    apb_write(REG_PROG_ADDR, 32'd20);
    for (int k = 0; k < 4; k++) apb_expect(REG_PROG_RDATA0 + 16'(4 * k), exp_prog[20][32*k+:32]);
    for (int k = 0; k < 4; k++) apb_expect(REG_PROG_RDATA0 + 16'(4 * k), exp_prog[21][32*k+:32]);
  endtask

  task automatic test_lock();
    logic [31:0] value;
    logic [31:0] previous;
    logic [INSN_W-1:0] old_insn;
    int starts;
    $display("test: busy lock during check, run and repair");
    apb_write(REG_CHAN_ENABLE, 32'hFFFF_FFFF);
    exp_cfg[8'h84] = cfg_mask[8'h84];
    apb_write(REG_IRQ_ENABLE, 32'hF);
    starts = start_pulses;
    apb_write(REG_CTRL, 32'h1);
    check("START pulses the checker", start_pulses == starts + 1);
    apb_expect(REG_STATUS, 32'h5);
    check("o_busy while checking", busy);
    // Configuration and program writes are refused by both ports
    apb_read(REG_TIMING0, previous);
    apb_write(REG_TIMING0, 32'h0101_0101, 1'b1);
    apb_expect(REG_TIMING0, previous);
    tap_write(REG_READ, 32'h0, TS_ERROR);
    apb_expect(REG_READ, exp_cfg[8'hB4]);
    apb_expect(REG_ERROR, 32'(1) << 18);
    old_insn = exp_prog[3];
    apb_write(REG_PROG_ADDR, 32'd3);
    apb_write(REG_PROG_WDATA3, 32'h5555_5555, 1'b1);
    tap_write(REG_PROG_WDATA0, 32'h5555_5555, TS_ERROR);
    apb_expect(REG_ERROR, (32'(1) << 18) | (32'(1) << 19));
    apb_expect(REG_PROG_ADDR, 3);
    for (int k = 0; k < 4; k++) apb_expect(REG_PROG_RDATA0 + 16'(4 * k), old_insn[32*k+:32]);
    apb_write(REG_CTRL, 32'h1, 1'b1);
    tap_write(REG_CTRL, 32'h8, TS_ERROR);
    apb_expect(REG_ERROR, (32'(1) << 17) | (32'(1) << 18) | (32'(1) << 19));
    check("refused START gives no pulse", start_pulses == starts + 1);
    check("refused repair gives no pulse", soft_pulses == 0);
    apb_expect(REG_IRQ_STATUS, 32'h8);
    check("error interrupt raised", irq);
    apb_write(REG_IRQ_STATUS, 32'h8);
    apb_write(REG_CTRL, 32'h4);
    apb_expect(REG_ERROR, 0);
    check("interrupt cleared", !irq);
    // Reads and the unlocked registers still work
    apb_write(REG_IRQ_ENABLE, 32'h7);
    apb_write(REG_CHAN_ABORT, 32'h1);
    repeat (2) @(negedge clk);
    check("CHAN_ABORT pulses channel 0", chan_abort_seen[0]);
    // Check passes: running
    pulse_chk(CHK_OK, 0);
    repeat (2) @(negedge clk);
    check("test start after a passed check", test_start_pulses == 1);
    for (int c = 0; c < CHANNELS; c++) ch_state[c] = CH_RUNNING;
    apb_expect(REG_STATUS, 32'h6);
    apb_write(REG_MODE, 32'h1, 1'b1);
    // Channels end
    for (int c = 0; c < CHANNELS; c++) ch_state[c] = (c % 3 == 0) ? CH_ABORTED : CH_DONE;
    ch_state[1] = CH_HUNG;
    gfail = 64'h0000_0007_FFFF_FFF0;
    bound = 48'h0123_4567_89AB;
    pulse_disp();
    apb_expect(REG_STATUS, 32'h8);
    check("idle after the test", !busy);
    check("done interrupt", irq);
    apb_expect(REG_IRQ_STATUS, 32'h9);
    apb_write(REG_IRQ_STATUS, 32'h9);
    apb_read(REG_CHAN_ENDED, value);
    check32("CHAN_ENDED", value, (32'd1 << CHANNELS) - 1);
    apb_expect(REG_ERROR, (32'(1) << 20) | (32'(1) << 18));
    apb_write(REG_CTRL, 32'h4);
    // Wide counters are read LO then HI
    apb_expect(REG_GFAIL_LO, 32'hFFFF_FFF0);
    gfail = 64'h0000_0008_0000_0003;
    apb_expect(REG_GFAIL_HI, 32'h7);
    apb_expect(REG_GFAIL_LO, 32'h3);
    apb_expect(REG_GFAIL_HI, 32'h8);
    tap_read(REG_BOUND_LO, value);
    check32("BOUND_LO", value, 32'h4567_89AB);
    bound = 48'hFFFF_0000_0000;
    apb_expect(REG_BOUND_HI, 32'h0123);
    // Failed check
    apb_write(REG_CTRL, 32'h1);
    pulse_chk(CHK_BRANCH_TARGET, 9'd77);
    repeat (2) @(negedge clk);
    apb_expect(REG_STATUS, 32'h10);
    apb_expect(REG_ERROR, (32'(1) << 16) | (32'd77 << 4) | 32'(CHK_BRANCH_TARGET));
    check("no test start after a failed check", test_start_pulses == 1);
    apb_expect(REG_IRQ_STATUS, 32'hA);
    apb_write(REG_IRQ_STATUS, 32'hF);
    apb_write(REG_CTRL, 32'h4);
    // Abort during the check is applied once the check passes
    starts = abort_pulses;
    apb_write(REG_CTRL, 32'h1);
    tap_write(REG_CTRL, 32'h2);
    check("ABORT pulses at once", abort_pulses == starts + 1);
    pulse_chk(CHK_OK, 0);
    repeat (3) @(negedge clk);
    check("pending abort follows the passed check", abort_pulses == starts + 2);
    pulse_disp();
    // Repair commands
    apb_write(REG_CTRL, 32'h18, 1'b1);
    apb_expect(REG_ERROR, 32'(1) << 18);
    apb_write(REG_CTRL, 32'h4);
    tap_write(REG_CTRL, 32'h8);
    check("SOFT_REPAIR pulse", soft_pulses == 1);
    apb_expect(REG_STATUS, 32'hF);
    apb_write(REG_CTRL, 32'h10, 1'b1);
    apb_write(REG_CTRL, 32'h1, 1'b1);
    apb_write(REG_GEOMETRY, 32'h0, 1'b1);
    starts = start_pulses;
    apb_write(REG_CTRL, 32'h3);
    check("ABORT wins over a command, no error", start_pulses == starts);
    pulse_rep(REP_CHAIN_MISMATCH);
    apb_expect(REG_STATUS, 32'h28 | (32'(REP_CHAIN_MISMATCH) << 8));
    apb_read(REG_ERROR, value);
    check32("repair error recorded", value & 32'h0027_0000,
            (32'(1) << 21) | (32'(1) << 17) | (32'(1) << 18));
    apb_write(REG_CTRL, 32'h4);
    apb_write(REG_CTRL, 32'h10);
    check("FUSE_PROGRAM pulse", fuse_pulses == 1);
    pulse_rep(REP_OK);
    apb_expect(REG_STATUS, 32'h28);
    apb_expect(REG_ERROR, 0);
    apb_write(REG_IRQ_STATUS, 32'hF);
    check_cfg_all("after the lock test");
  endtask

  task automatic test_fuse_load();
    logic [31:0] value;
    int starts;
    int softs;
    int fuses;
    $display("test: commands refused while the fuse records load");
    rep_loading = 1'b1;
    starts = start_pulses;
    softs = soft_pulses;
    fuses = fuse_pulses;
    apb_expect(REG_STATUS, 32'h28);
    check("o_busy low while loading", !busy);
    apb_write(REG_TIMING1, 32'h0000_0033);
    exp_cfg[8'hAC] = 32'h33;
    apb_expect(REG_TIMING1, 32'h33);
    apb_prog_write(5, {32'h1, 32'h2, 32'h3, 32'h4});
    apb_write(REG_CTRL, 32'h1, 1'b1);
    tap_write(REG_CTRL, 32'h8, TS_ERROR);
    apb_write(REG_CTRL, 32'h10, 1'b1);
    check("no command pulse while loading",
          start_pulses == starts && soft_pulses == softs && fuse_pulses == fuses);
    apb_expect(REG_ERROR, (32'(1) << 17) | (32'(1) << 18));
    apb_expect(REG_STATUS, 32'h28);
    starts = abort_pulses;
    apb_write(REG_CTRL, 32'h2);
    check("ABORT still pulses", abort_pulses == starts + 1);
    apb_write(REG_CTRL, 32'h4);
    apb_write(REG_IRQ_STATUS, 32'hF);
    rep_loading = 1'b0;
    starts = start_pulses;
    apb_write(REG_CTRL, 32'h8);
    check("SOFT_REPAIR taken after the load", soft_pulses == softs + 1);
    pulse_rep(REP_OK);
    apb_expect(REG_STATUS, 32'h28);
    apb_expect(REG_ERROR, 0);
    apb_write(REG_IRQ_STATUS, 32'hF);

    $display("test: a failed fuse load is a repair error");
    apb_read(REG_IRQ_ENABLE, value);
    apb_write(REG_IRQ_ENABLE, 32'h8);
    rep_loading = 1'b1;
    rep_err = REP_FUSE_TIMEOUT;
    apb_write(REG_CTRL, 32'h4);
    apb_expect(REG_ERROR, 0);
    apb_expect(REG_STATUS, 32'h28);
    check("no interrupt while loading", !irq);
    repeat (2) @(negedge clk);
    rep_loading = 1'b0;
    apb_expect(REG_ERROR, 32'(1) << 21);
    apb_expect(REG_STATUS, 32'h728);
    apb_expect(REG_IRQ_STATUS, 32'h8);
    check("error interrupt after a failed load", irq);
    apb_write(REG_IRQ_STATUS, 32'h8);
    check("interrupt cleared by W1C", !irq);
    apb_expect(REG_ERROR, 32'(1) << 21);
    apb_write(REG_CTRL, 32'h4);
    apb_expect(REG_ERROR, 0);
    apb_expect(REG_STATUS, 32'h728);

    // A chain mismatch of the load, with the interrupt disabled
    apb_write(REG_IRQ_ENABLE, 32'h0);
    rep_loading = 1'b1;
    rep_err = REP_CHAIN_MISMATCH;
    repeat (2) @(negedge clk);
    rep_loading = 1'b0;
    apb_expect(REG_ERROR, 32'(1) << 21);
    apb_expect(REG_STATUS, 32'h528);
    apb_expect(REG_IRQ_STATUS, 32'h8);
    check("no interrupt output while disabled", !irq);
    apb_write(REG_CTRL, 32'h4);
    apb_write(REG_IRQ_STATUS, 32'hF);

    // A repair command replaces the load's result
    apb_write(REG_CTRL, 32'h8);
    pulse_rep(REP_OK);
    apb_expect(REG_STATUS, 32'h28);
    apb_expect(REG_ERROR, 0);
    apb_write(REG_IRQ_STATUS, 32'hF);
    apb_write(REG_IRQ_ENABLE, value);
    check_cfg_all("after the fuse load test");
  endtask

  task automatic test_same_cycle();
    logic [31:0] value;
    logic [1:0] status;
    logic [63:0] out;
    int apb_first;
    $display("test: APB and TAP in the same cycle");
    for (int round = 0; round < 3; round++) begin
      // Launch the TAP write, then start APB so both reach the register file together
      jtag_ir(4'h8);
      fork
        jtag_dr(ACCESS_W, {14'h0, REG_HANG, 32'(100 + round), 2'd2}, out);
        begin
          @(posedge dut.u_tap_cdc.req_sync);
          @(negedge clk);
          psel = 1'b1;
          penable = 1'b0;
          pwrite = 1'b1;
          paddr = REG_HANG;
          pwdata = 32'(200 + round);
          pstrb = 4'hF;
          @(posedge clk);
          #1;
          check("both ports request in one cycle",
                dut.u_regs.i_apb_valid && dut.u_regs.i_tap_valid);
          apb_first = dut.u_regs.u_access.grant_apb;
          @(negedge clk);
          penable = 1'b1;
          while (!pready) @(negedge clk);
          @(posedge clk);
          #1;
          psel = 1'b0;
          penable = 1'b0;
        end
      join
      check("APB served first", apb_first == 1);
      do begin
        jtag_dr(ACCESS_W, '0, out);
      end while (out[1:0] == TS_BUSY);
      check32("TAP write completed", 32'(out[1:0]), 32'(TS_DONE));
      apb_expect(REG_HANG, 32'(100 + round));
      exp_cfg[8'hB8] = 32'(100 + round);
    end
    // START by APB against a program write by TAP
    apb_write(REG_PROG_ADDR, 32'd40);
    apb_write(REG_PROG_WDATA0, 32'h0);
    jtag_ir(4'h8);
    fork
      jtag_dr(ACCESS_W, {14'h0, REG_PROG_WDATA3, 32'hCAFE_F00D, 2'd2}, out);
      begin
        @(posedge dut.u_tap_cdc.req_sync);
        @(negedge clk);
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b1;
        paddr = REG_CTRL;
        pwdata = 32'h1;
        pstrb = 4'hF;
        @(negedge clk);
        penable = 1'b1;
        while (!pready) @(negedge clk);
        check("START accepted", !pslverr);
        @(posedge clk);
        #1;
        psel = 1'b0;
        penable = 1'b0;
      end
    join
    do begin
      jtag_dr(ACCESS_W, '0, out);
    end while (out[1:0] == TS_BUSY);
    status = out[1:0];
    check32("program write after START refused", 32'(status), 32'(TS_ERROR));
    apb_read(REG_ERROR, value);
    check32("PROG_REFUSED recorded", value & 32'h0008_0000, 32'h0008_0000);
    pulse_chk(CHK_NO_END, 0);
    apb_write(REG_CTRL, 32'h4);
    apb_write(REG_IRQ_STATUS, 32'hF);
  endtask

  task automatic test_trst_stopped();
    logic [31:0] value;
    logic [63:0] out;
    $display("test: TRST_N with TCK stopped, in mid-test and in mid-access");
    // Start a test so the engine is running
    apb_write(REG_CTRL, 32'h1);
    pulse_chk(CHK_OK, 0);
    for (int c = 0; c < CHANNELS; c++) ch_state[c] = CH_RUNNING;
    // Leave the TAP in Shift-DR with TCK stopped, then reset it
    jtag_ir(4'h1);
    jtag_tms(1'b1);
    jtag_tms(1'b0);
    jtag_tms(1'b0);
    #1;
    check("TDO enabled in Shift-DR", tdo_en);
    #(TCK_HALF * 3);
    trst_n = 1'b0;
    #(TCK_HALF);
    check("TDO disabled by TRST_N with TCK stopped", !tdo_en);
    check("TAP state reset with TCK stopped", dut.u_tap.state_r == 0);
    check("crossing request reset with TCK stopped", dut.u_tap.req_r == 1'b0);
    repeat (20) @(negedge clk);
    trst_n = 1'b1;
    check("test still running after TRST_N", busy);
    apb_expect(REG_STATUS, 32'h26);
    jtag_tms(1'b1);
    jtag_tms(1'b1);
    jtag_tms(1'b0);
    jtag_dr(32, 64'h0, out);
    check32("IDCODE after TRST_N", out[31:0], IDCODE);
    // First access after the TAP reset
    tap_read(REG_STATUS, value);
    check32("first TAP access after TRST_N", value, 32'h26);
    // TRST_N right after the Update-DR edge: the write completes whole or not at all
    for (int round = 0; round < 8; round++) begin
      logic [31:0] old_value;
      logic [31:0] new_value;
      logic [ACCESS_W-1:0] scan;
      logic unused;
      int delay_ps;
      delay_ps = (round == 0) ? 1 : 700 * round;
      apb_read(REG_IRQ_ENABLE, old_value);
      new_value = old_value ^ 32'hF;
      scan = {REG_IRQ_ENABLE, new_value, 2'd2};
      jtag_ir(4'h8);
      jtag_tms(1'b1);
      jtag_tms(1'b0);
      jtag_tms(1'b0);
      for (int i = 0; i < ACCESS_W; i++) jtag_clock(i == ACCESS_W - 1, scan[i], unused);
      jtag_tms(1'b1);
      tms = 1'b0;
      #(TCK_HALF);
      tck = 1'b1;
      #(delay_ps);
      trst_n = 1'b0;
      #(TCK_HALF);
      tck = 1'b0;
      repeat (20) @(negedge clk);
      trst_n = 1'b1;
      apb_read(REG_IRQ_ENABLE, value);
      $display("  TRST_N %0d ps after Update-DR: write %s", delay_ps,
               (value == new_value) ? "performed" : "not performed");
      check($sformatf("in-flight write whole or absent (%0d ps)", delay_ps),
            (value == old_value) || (value == new_value));
      jtag_reset();
      tap_read(REG_STATUS, value);
      check32("TAP works after the in-flight reset", value, 32'h26);
    end
    pulse_disp();
    apb_write(REG_IRQ_STATUS, 32'hF);
  endtask

  task automatic test_rst_alone();
    logic [31:0] value;
    logic [63:0] out;
    logic [ 1:0] status;
    $display("test: rst_n alone with TCK running");
    apb_write(REG_HANG, 32'h55);
    // Hold the engine in reset and access it through the TAP
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check("PREADY low in reset", !pready);
    fork
      begin
        @(negedge clk);
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b0;
        paddr = REG_ID;
        @(negedge clk);
        penable = 1'b1;
        repeat (200) begin
          @(negedge clk);
          if (!rst_n) check("no PREADY while in reset", !pready);
        end
      end
      begin
        repeat (3) jtag_tms(1'b0);
        tap_read(REG_HANG, value, TS_NOT_READY);
        jtag_ir(4'h9);
        jtag_dr(32, 64'h0, out);
        check("STATUS shows clk not ready", out[4] == 1'b0);
      end
    join
    // Release: the transfer set up in reset is served in its access phase
    @(negedge clk);
    rst_n = 1'b1;
    cfg_reset_values();
    while (!pready) @(negedge clk);
    check("APB transfer left waiting by reset served", !pslverr);
    check32("APB transfer left waiting by reset", prdata, {
            8'(BANKS), 8'(DATA_W), 8'(CHANNELS), BUILD_CODE});
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    apb_expect(REG_HANG, 4096);
    repeat (3) jtag_tms(1'b0);
    tap_read(REG_HANG, value);
    check32("TAP access after rst_n", value, 4096);
    // An access in flight when rst_n hits returns NOT_READY or completes
    for (int round = 0; round < 4; round++) begin
      jtag_ir(4'h8);
      jtag_dr(ACCESS_W, {14'h0, REG_HANG, 32'h77, 2'd2}, out);
      fork
        repeat (6) jtag_tms(1'b0);
        begin
          #(3000 * round);
          @(negedge clk);
          rst_n = 1'b0;
          repeat (8 + 20 * round) @(negedge clk);
          rst_n = 1'b1;
        end
      join
      cfg_reset_values();
      repeat (8) jtag_tms(1'b0);
      jtag_dr(ACCESS_W, '0, out);
      status = out[1:0];
      $display("  rst_n round %0d: status %0d", round, status);
      check($sformatf("in-flight access meets rst_n (round %0d, status %0d)", round, status),
            (status == TS_NOT_READY) || (status == TS_DONE));
      apb_read(REG_HANG, value);
      check("HANG is the reset value or the write", (value == 4096) || (value == 32'h77));
      exp_cfg[8'hB8] = value;
    end
  endtask

  // ECC_MODE and the bit mask of TC_COL, with the busy lock and both resets
  task automatic test_ecc_cfg();
    logic [31:0] bit_field;
    logic [31:0] bit_14;
    $display("test: ECC_MODE and the TC_COL bit mask");
    bit_field = (DATA_W == 64) ? 32'h0000_7F00 : 32'h0000_3F00;
    bit_14 = (DATA_W == 64) ? 32'h0000_4000 : 32'h0000_0000;

    // Set and clear MODE bit 2 on its own
    apb_write(REG_MODE, 32'h4);
    apb_expect(REG_MODE, 32'h4);
    check("ECC_MODE sets cfg.ecc_on", cfg.ecc_on);
    check("ECC_MODE alone leaves lockstep and folded clear", !cfg.lockstep && !cfg.folded);
    apb_write(REG_MODE, 32'hFFFF_FFFB);
    apb_expect(REG_MODE, 32'h0000_0FF3);
    check("MODE write with bit 2 clear clears cfg.ecc_on", !cfg.ecc_on);
    apb_write(REG_MODE, 32'h0000_0FF7, 1'b0, 4'h2);
    apb_expect(REG_MODE, 32'h0000_0FF3);
    check("byte lane 1 leaves ECC_MODE", !cfg.ecc_on);
    apb_write(REG_MODE, 32'h0000_0004, 1'b0, 4'h1);
    apb_expect(REG_MODE, 32'h0000_0F04);
    check("byte lane 0 writes ECC_MODE", cfg.ecc_on);

    // Write and read back every width of the bit mask
    apb_write(REG_TC_COL, 32'hFFFF_FFFF);
    apb_expect(REG_TC_COL, 32'h0001_003F | bit_field);
    check32("cfg.tc.bit_mask of all ones", 32'(cfg.tc.bit_mask), bit_field >> 8);
    apb_write(REG_TC_COL, 32'h0000_4000);
    apb_expect(REG_TC_COL, bit_14);
    check32("cfg.tc.bit_mask from bit 14", 32'(cfg.tc.bit_mask), bit_14 >> 8);
    apb_write(REG_TC_COL, 32'h0001_2A15);
    apb_expect(REG_TC_COL, 32'h0001_2A15);
    check32("cfg.tc.bit_mask", 32'(cfg.tc.bit_mask), 32'h2A);
    check32("cfg.tc.col_mask beside the bit mask", 32'(cfg.tc.col_mask), 32'h15);
    tap_write(REG_TC_COL, 32'h0000_7F00);
    apb_expect(REG_TC_COL, bit_field);
    apb_write(REG_TC_COL, 32'h0000_0000, 1'b0, 4'h1);
    apb_expect(REG_TC_COL, bit_field);

    // Refuse both fields while a test runs
    apb_write(REG_TC_COL, 32'h0000_0100);
    apb_write(REG_CTRL, 32'h1);
    pulse_chk(CHK_OK, 0);
    for (int c = 0; c < CHANNELS; c++) ch_state[c] = CH_RUNNING;
    apb_write(REG_MODE, 32'h0, 1'b1);
    tap_write(REG_MODE, 32'h0, TS_ERROR);
    apb_write(REG_TC_COL, bit_field, 1'b1);
    tap_write(REG_TC_COL, 32'h0000_4000, TS_ERROR);
    apb_expect(REG_MODE, 32'h0000_0F04);
    apb_expect(REG_TC_COL, 32'h0000_0100);
    check("ECC_MODE held while busy", cfg.ecc_on);
    check32("cfg.tc.bit_mask held while busy", 32'(cfg.tc.bit_mask), 1);
    for (int c = 0; c < CHANNELS; c++) ch_state[c] = CH_DONE;
    pulse_disp();
    apb_write(REG_CTRL, 32'h4);
    apb_write(REG_IRQ_STATUS, 32'hF);
    apb_write(REG_MODE, 32'h0000_0004);
    apb_write(REG_TC_COL, 32'hFFFF_FFFF);
    check("ECC_MODE written once idle", cfg.ecc_on && (cfg.reread == 0));
    exp_cfg[8'h80] = 32'h0000_0004;
    exp_cfg[8'hA4] = cfg_mask[8'hA4];

    // Keep both through a TAP reset, clear them with rst_n
    trst_n = 1'b0;
    repeat (10) @(negedge clk);
    trst_n = 1'b1;
    jtag_reset();
    check_cfg_all("after TRST_N with ECC_MODE set");
    check("ECC_MODE kept through TRST_N", cfg.ecc_on);
    engine_reset();
    check_cfg_all("after rst_n with ECC_MODE set");
    check("ECC_MODE cleared by rst_n", !cfg.ecc_on);
    check32("bit mask cleared by rst_n", 32'(cfg.tc.bit_mask), 0);
  endtask

  // Cut a program window access off by rst_n after the store has taken it
  task automatic cut_prog_access(input logic write, input logic [15:0] addr,
                                 input logic [31:0] wdata);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;

    // Reset from the edge that would begin the PREADY cycle
    for (int wait_cycles = 0; !u_store.i_reg_req; wait_cycles++) begin
      if (wait_cycles == 8) break;
      @(negedge clk);
    end
    check("store asked for the cut-off access", u_store.i_reg_req);
    @(negedge clk);
    check("no PREADY before the reset", !pready);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    cfg_reset_values();
    while (!pready) @(negedge clk);
    check("cut-off access ends with PSLVERR", pslverr);
    check32("cut-off access reads 0", prdata, 32'h0);
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic test_rst_cut_off();
    logic [INSN_W-1:0] word;
    logic [INSN_W-1:0] first;
    logic [31:0] value;
    $display("test: program window access cut off by rst_n");
    first = random_insn();
    apb_prog_write(0, first);
    apb_prog_write(5, random_insn());

    // The write reaches pc 5 once, and the reset state does not repeat it at pc 0
    apb_write(REG_PROG_ADDR, 32'd5);
    word = random_insn();
    for (int k = 0; k < 3; k++) apb_write(REG_PROG_WDATA0 + 16'(4 * k), word[32*k+:32]);
    cut_prog_access(1'b1, REG_PROG_WDATA3, word[127:96]);
    exp_prog[5] = word;
    apb_expect(REG_PROG_ADDR, 32'd0);
    check_prog(0);
    check_prog(5);

    // A PROG_RDATA3 read is not repeated, so PROG_ADDR stays at its reset value
    apb_write(REG_PROG_ADDR, 32'd7);
    cut_prog_access(1'b0, REG_PROG_RDATA0 + 16'd12, 32'h0);
    apb_read(REG_PROG_ADDR, value);
    check32("PROG_ADDR after a cut-off PROG_RDATA3 read", value, 32'd0);
    check_prog(0);
    check("pc 0 holds the word written first", exp_prog[0] == first);
  endtask

  task automatic test_first_cycle();
    logic [31:0] value;
    $display("test: access in the first cycle after rst_n");
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = REG_IRQ_ENABLE;
    pwdata = 32'h5;
    pstrb = 4'hF;
    repeat (3) @(negedge clk);
    penable = 1'b0;
    rst_n   = 1'b1;
    cfg_reset_values();
    @(negedge clk);
    penable = 1'b1;
    while (!pready) @(negedge clk);
    check("first-cycle write accepted", !pslverr);
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    apb_expect(REG_IRQ_ENABLE, 32'h5);
    // START in the first cycle after reset
    engine_reset();
    apb_write(REG_CTRL, 32'h1);
    apb_expect(REG_STATUS, 32'h5);
    pulse_chk(CHK_NO_END, 0);
    apb_write(REG_CTRL, 32'h4);
    apb_write(REG_IRQ_STATUS, 32'hF);
    apb_read(REG_STATUS, value);
  endtask

  task automatic test_chan_error_enable();
    $display("test: CHAN_ERROR only when a channel of the test ends in error");
    for (int c = 0; c < CHANNELS; c++) ch_state[c] = CH_IDLE;
    repeat (2) @(negedge clk);
    apb_write(REG_CTRL, 32'h4);
    apb_write(REG_IRQ_STATUS, 32'hF);
    apb_write(REG_IRQ_ENABLE, 32'h8);

    // Hide and show a hung channel through the enable mask
    ch_state[1] = CH_HUNG;
    repeat (2) @(negedge clk);
    apb_write(REG_CHAN_ENABLE, 32'hFFFF_FFFD);
    ch_state[1] = CH_DISABLED;
    repeat (2) @(negedge clk);
    apb_write(REG_CHAN_ENABLE, 32'hFFFF_FFFF);
    ch_state[1] = CH_HUNG;
    repeat (2) @(negedge clk);
    apb_expect(REG_ERROR, 0);
    apb_expect(REG_IRQ_STATUS, 0);
    check("no error interrupt from the mask", !irq);

    // A channel that leaves running as hung still counts
    ch_state[2] = CH_RUNNING;
    repeat (2) @(negedge clk);
    ch_state[2] = CH_ERROR;
    repeat (2) @(negedge clk);
    apb_expect(REG_ERROR, 32'(1) << 20);
    apb_expect(REG_IRQ_STATUS, 32'h8);
    apb_write(REG_CTRL, 32'h4);
    apb_write(REG_IRQ_STATUS, 32'hF);
    apb_write(REG_IRQ_ENABLE, 32'h0);
    for (int c = 0; c < CHANNELS; c++) ch_state[c] = CH_IDLE;
  endtask

  task automatic test_wide_snapshot();
    logic [31:0] value;
    $display("test: LO read snapshots HI, other reads leave it");

    // Change the counter between LO and HI with other reads between them
    gfail = 64'h0000_0011_0000_0001;
    bound = 48'h0A0A_0000_0001;
    apb_expect(REG_GFAIL_LO, 32'h1);
    apb_expect(REG_BOUND_LO, 32'h1);
    gfail = 64'h0000_0022_0000_0002;
    bound = 48'h0B0B_0000_0002;
    apb_read(REG_STATUS, value);
    apb_expect(REG_BOUND_HI, 32'h0A0A);
    apb_expect(REG_GFAIL_HI, 32'h11);

    // Read HI again after the counter moves once more
    gfail = 64'h0000_0033_0000_0003;
    bound = 48'h0C0C_0000_0003;
    apb_expect(REG_GFAIL_HI, 32'h11);
    apb_expect(REG_BOUND_HI, 32'h0A0A);

    // Take a new snapshot through the TAP and read HI by APB
    tap_read(REG_GFAIL_LO, value);
    check32("GFAIL_LO by TAP", value, 32'h3);
    gfail = 64'h0000_0044_0000_0004;
    apb_expect(REG_GFAIL_HI, 32'h33);
    apb_expect(REG_GFAIL_LO, 32'h4);
    apb_expect(REG_GFAIL_HI, 32'h44);
  endtask

  // Read the program window under the fetch load, and check the answer cycle,
  // the data and the one fetch cycle taken from the channels. A read that
  // hangs fails, and the load is then dropped so that the read can end
  // without breaking the bus protocol.
  task automatic window_read_loaded(input logic by_tap, input logic [15:0] addr,
                                    input logic [31:0] expected, output logic answered);
    string port;
    string what;
    logic [31:0] value;
    logic [1:0] status;
    logic [63:0] out;
    int lost;
    int lost_to_window;
    int waited;
    port = by_tap ? "TAP" : "APB";
    lost = fetch_lost;
    lost_to_window = fetch_lost_to_window;
    answered = 1'b1;
    if (by_tap) begin
      tap_access(1'b0, addr, '0, status, value);
      if (status == TS_BUSY) begin
        answered   = 1'b0;
        fetch_load = 1'b0;
        do jtag_dr(ACCESS_W, '0, out); while (out[1:0] == TS_BUSY);
        status = out[1:0];
        value  = out[33:2];
      end
      check($sformatf("TAP read 0x%04x status DONE (seen %0d)", addr, status), status == TS_DONE);
    end else begin
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = addr;
      pstrb = 4'h0;
      @(negedge clk);
      penable = 1'b1;
      waited  = 0;
      while (!pready && (waited < 100)) begin
        @(negedge clk);
        waited++;
      end
      if (!pready) begin
        answered   = 1'b0;
        fetch_load = 1'b0;
        while (!pready) @(negedge clk);
      end
      value = prdata;
      check($sformatf("APB read 0x%04x without error", addr), !pslverr);
      @(posedge clk);
      #1;
      psel = 1'b0;
      penable = 1'b0;
    end
    repeat (2) @(negedge clk);
    check($sformatf("%s read 0x%04x answered under the fetch load", port, addr), answered);
    check32($sformatf("%s read 0x%04x under the fetch load", port, addr), value, expected);
    what = $sformatf("%s read 0x%04x answered at T + %0d", port, addr, answer_cycle - taken_cycle);
    check(what, answered && (answer_cycle == taken_cycle + 5));
    lost = fetch_lost - lost;
    lost_to_window = fetch_lost_to_window - lost_to_window;
    what = $sformatf("%s read 0x%04x took %0d fetch cycles, %0d", port, addr, lost, lost_to_window);
    check({what, " to the window, expected 1"}, (lost == 1) && (lost_to_window == 1));
  endtask

  task automatic test_window_under_fetch();
    logic [31:0] value;
    logic [31:0] mode;
    logic answered;
    int lost;
    int words;
    $display("test: program window read while the channels fetch in every cycle");
    steal = STEAL_NEVER;
    for (int a = FETCH_BASE; a < FETCH_BASE + FETCH_WORDS; a++) apb_prog_write(a, random_insn());
    mode = exp_cfg[8'h80];
    for (int lockstep = 0; lockstep < 2; lockstep++) begin
      if (lockstep) $display("  lockstep mode");
      else $display("  independent mode");
      apb_write(REG_MODE, (mode & ~32'h1) | 32'(lockstep));
      exp_cfg[8'h80] = (mode & ~32'h1) | 32'(lockstep);

      // Start a test and let the channels fetch
      apb_write(REG_CTRL, 32'h1);
      pulse_chk(CHK_OK, 0);
      for (int c = 0; c < CHANNELS; c++) ch_state[c] = CH_RUNNING;
      apb_expect(REG_STATUS, 32'h6);
      apb_write(REG_PROG_ADDR, FETCH_BASE);
      words = fetch_words;
      fetch_load = 1'b1;
      repeat (20) @(negedge clk);

      // Read two instructions by APB and one by the TAP, the TAP last in
      // independent mode and first in lockstep mode. A read that gets no answer
      // ends the reads of the mode.
      answered = 1'b1;
      for (int a = 0; a < 3 && answered; a++) begin
        for (int k = 0; k < 4 && answered; k++) begin
          window_read_loaded(a == (lockstep ? 0 : 2), REG_PROG_RDATA0 + 16'(4 * k),
                             exp_prog[FETCH_BASE+a][32*k+:32], answered);
        end
      end
      if (answered) begin
        lost = fetch_lost;
        apb_expect(REG_PROG_ADDR, FETCH_BASE + 3);
        check($sformatf("register read takes no fetch cycle (lost %0d)", fetch_lost - lost),
              fetch_lost == lost);
      end
      repeat (4) @(negedge clk);
      fetch_load = 1'b0;
      repeat (4) @(negedge clk);
      check($sformatf("fetched words checked (%0d)", fetch_words - words),
            fetch_words - words > 100);

      // End the test
      for (int c = 0; c < CHANNELS; c++) ch_state[c] = CH_DONE;
      pulse_disp();
      apb_write(REG_IRQ_STATUS, 32'hF);
      apb_write(REG_CTRL, 32'h4);
      for (int c = 0; c < CHANNELS; c++) ch_state[c] = CH_IDLE;
    end
    check32("no fetch grant or word faults", 32'(fetch_faults), 0);
    apb_write(REG_MODE, mode);
    exp_cfg[8'h80] = mode;
    apb_read(REG_STATUS, value);
    steal = STEAL_RANDOM;
  endtask

  task automatic test_rst_held_request();
    logic [31:0] value;
    logic [63:0] out;
    logic [1:0] status;
    string what;
    int held;
    int classes[3];
    $display("test: rst_n with the TAP request still high at H6");

    // Set a known held result, then hold a read of PROG_RDATA3 in flight with
    // the checker on the store and TCK stopped
    apb_write(REG_HANG, 32'h0BBB);
    tap_read(REG_HANG, value);
    check32("held result before the reset", value, 32'h0BBB);
    steal = STEAL_ALWAYS;
    jtag_ir(4'h8);
    jtag_dr(ACCESS_W, {14'h0, REG_PROG_RDATA3, 32'h0, 2'd1}, out);
    jtag_ir(4'h9);
    repeat (10) @(negedge clk);
    check("read held at the store", dut.u_tap_cdc.o_valid && !dut.u_tap_cdc.o_ack);
    held = settle_held_resets;
    engine_reset();
    steal = STEAL_RANDOM;
    repeat (40) @(negedge clk);
    check("request held past H6", settle_held_resets == held + 1);
    check("crossing not ready and no acknowledge with the request high",
          dut.u_tap.req_r && !dut.u_tap_cdc.o_clk_ready && !dut.u_tap_cdc.o_ack);
    check32("held result kept", dut.u_tap_cdc.o_rsp_rdata, 32'h0BBB);
    check32("held status kept", 32'(dut.u_tap_cdc.o_rsp_status), 32'(TS_DONE));

    // The capture at the third TCK edge sees the crossing, and the TAP drops
    // the request at the same edge
    jtag_dr(32, 64'h0, out);
    check32("STATUS with the request held: not ready, in flight", out[4:2] & 3'b101, 3'b001);
    check("TAP dropped the request", !dut.u_tap.req_r);
    check("crossing ready after the request dropped", dut.u_tap_cdc.o_clk_ready);
    jtag_dr(32, 64'h0, out);
    check32("STATUS after the request dropped: ready, idle", out[4:2] & 3'b101, 3'b100);
    jtag_ir(4'h8);
    jtag_dr(ACCESS_W, '0, out);
    check32("held request answered NOT_READY", 32'(out[1:0]), 32'(TS_NOT_READY));
    check32("held request address echoed", 32'(out[49:34]), 32'(REG_PROG_RDATA3));
    apb_expect(REG_PROG_ADDR, 0);
    tap_read(REG_HANG, value);
    check32("next TAP access served", value, 4096);

    // Sweep the reset across the acknowledge of a read with TCK running, at
    // two TCK phases
    classes = '{0, 0, 0};
    held = settle_held_resets;
    for (int round = 0; round < 32; round++) begin
      int offset;
      logic [31:0] written;
      logic acknowledged;
      logic own_result;
      logic either;
      time l2_time;
      time t1_time;
      offset  = round % 16;
      written = 32'h0A00 + 32'(round);
      apb_write(REG_HANG, written);
      jtag_ir(4'h8);
      #((round / 16) * 1542);
      ack_rise_time = 0;
      tck_rises.delete();
      fork
        begin
          jtag_dr(ACCESS_W, {14'h0, REG_HANG, 32'h0, 2'd1}, out);
          repeat (16) jtag_tms(1'b0);
        end
        begin
          @(posedge dut.u_tap_cdc.o_valid);
          repeat (offset) @(posedge clk);
          @(negedge clk);
          rst_n = 1'b0;
          @(posedge clk);
          l2_time = $time;
          repeat (4) @(negedge clk);
          rst_n = 1'b1;
        end
      join
      cfg_reset_values();

      // Own result if the acknowledge rose and T1 came before L2
      t1_time = 0;
      foreach (tck_rises[i]) begin
        if ((t1_time == 0) && (tck_rises[i] >= ack_rise_time)) t1_time = tck_rises[i];
      end
      acknowledged = (ack_rise_time != 0) && (ack_rise_time < l2_time);
      own_result = acknowledged && (t1_time < l2_time);
      either = acknowledged && ((t1_time == l2_time) || (t1_time == ack_rise_time));
      jtag_dr(ACCESS_W, '0, out);
      status = out[1:0];
      value  = out[33:2];
      if (!acknowledged) begin
        $display("  reset %0d cycles after the request is presented: no acknowledge, status %0d",
                 offset + 1, status);
      end else begin
        $display("  reset %0d cycles after the request is presented: T1 - L2 = %0d ps, status %0d",
                 offset + 1, $signed(t1_time - l2_time), status);
      end
      what = $sformatf("round %0d, reset %0d cycles in", round, offset + 1);
      if (either) begin
        $display("  %s: T1 at L2 or at the acknowledge, not judged", what);
      end else if (own_result) begin
        classes[2]++;
        check32({what, ": own result"}, value, written);
        check32({what, ": status DONE"}, 32'(status), 32'(TS_DONE));
      end else begin
        classes[acknowledged?1 : 0]++;
        check32({what, ": status NOT_READY"}, 32'(status), 32'(TS_NOT_READY));
      end
      check32("address echoed", 32'(out[49:34]), 32'(REG_HANG));
      apb_expect(REG_HANG, 4096);
    end
    what = $sformatf(
        "resets before the acknowledge (%0d), before T1 (%0d) and after T1 (%0d)",
        classes[0],
        classes[1],
        classes[2]
    );
    check(what, (classes[0] > 0) && (classes[1] > 0) && (classes[2] > 0));
    held = settle_held_resets - held;
    check($sformatf("requests held past H6 (%0d)", held), held > 8);
    tap_read(REG_HANG, value);
    check32("TAP access after the sweep", value, 4096);
  endtask

  // Watchdog
  initial begin
    #(400_000_000);
    $display("FAIL: watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

  initial begin
    void'($urandom(32'd7));
    for (int c = 0; c < CHANNELS; c++) ch_state[c] = CH_IDLE;
    for (int w = 0; w < 3; w++)
    for (int c = 0; c < CHANNELS; c++) begin
      win_delay[w][c] = 0;
      for (int a = 0; a < 64; a++) win_mem[w][c][a] = 32'(w * 1000 + c * 64 + a);
    end
    cfg_masks();
    cfg_reset_values();

    // Assert TRST_N with an edge at time 0, then clock TCK under it. Verilator applies the
    // asynchronous TAP reset only at an edge, so without both the TCK flops can keep their
    // power-up values.
    trst_n = 1'b0;
    repeat (4) jtag_tms(1'b1);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    #(TCK_HALF * 2);
    trst_n = 1'b1;
    jtag_reset();

    test_reset_values();
    test_apb_cfg();
    test_unmapped();
    test_tap_basic();
    test_tap_regs();
    test_program_window();
    test_lock();
    test_fuse_load();
    test_same_cycle();
    test_trst_stopped();
    test_rst_alone();
    test_rst_cut_off();
    test_first_cycle();
    test_wide_snapshot();
    test_chan_error_enable();
    test_window_under_fetch();
    test_rst_held_request();
    test_ecc_cfg();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
