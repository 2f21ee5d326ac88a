// Top-level testbench

`timescale 1ps / 1ps

module aq_tb;

  import aq_pkg::*;
  import aq_fault_pkg::*;
  import aq_ref_pkg::*;
  import aq_prog_lib_pkg::*;
  import aq_apb_bfm_pkg::*;
  import aq_jtag_bfm_pkg::*;

  localparam int unsigned CLK_PERIOD = 2084;

  logic clk = 0;
  logic rst_n = 0;
  always #(CLK_PERIOD / 2) clk = !clk;

  longint cycle = 0;
  always @(posedge clk) cycle++;

  // Access ports
  aq_apb_if apb_bus (.clk(clk));
  aq_jtag_if jtag_bus ();
  aq_apb_bfm  apb;
  aq_jtag_bfm jtag;

  // Array ports
  logic [CHANNELS-1:0] row_valid, row_ready;
  row_cmd_e [CHANNELS-1:0] row_cmd;
  logic [CHANNELS-1:0][BANK_W-1:0] row_bank;
  logic [CHANNELS-1:0][ROW_W-1:0] row_addr;
  logic [CHANNELS-1:0] col_valid, col_ready, col_write, col_pair;
  logic [CHANNELS-1:0][BANK_W-1:0] col_bank;
  logic [CHANNELS-1:0][COL_W-1:0] col_addr;
  logic [CHANNELS-1:0][DATA_W-1:0] col_wdata;
  logic [CHANNELS-1:0][PORT_TAG_W-1:0] col_tag;
  logic [CHANNELS-1:0] rd_valid;
  logic [CHANNELS-1:0][DATA_W-1:0] rd_data;
  logic [CHANNELS-1:0][PAR_W-1:0] rd_par;
  logic [CHANNELS-1:0][PORT_TAG_W-1:0] rd_tag;
  logic [CHANNELS-1:0] col_bypass;
  logic [CHANNELS-1:0][ECC_K-1:0] col_wcheck;
  logic [CHANNELS-1:0][ECC_K-1:0] rd_check;
  sev_e [CHANNELS-1:0] rd_sev;
  logic [CHANNELS-1:0] rd_cpar;

  // Repair and fuse ports
  logic rep_shift, rep_update;
  logic [CHANNELS-1:0] rep_sdo, rep_sdi;
  logic fuse_req, fuse_ack, fuse_write;
  logic [FUSE_AW-1:0] fuse_addr;
  logic [FUSE_DW-1:0] fuse_wdata, fuse_rdata;
  logic irq, busy;

  aq_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_tck(jtag_bus.tck),
      .i_trst_n(jtag_bus.trst_n),
      .i_tms(jtag_bus.tms),
      .i_tdi(jtag_bus.tdi),
      .o_tdo(jtag_bus.tdo),
      .o_tdo_en(jtag_bus.tdo_en),
      .i_psel(apb_bus.psel),
      .i_penable(apb_bus.penable),
      .i_pwrite(apb_bus.pwrite),
      .i_paddr(apb_bus.paddr),
      .i_pwdata(apb_bus.pwdata),
      .i_pstrb(apb_bus.pstrb),
      .i_pprot(apb_bus.pprot),
      .o_pready(apb_bus.pready),
      .o_prdata(apb_bus.prdata),
      .o_pslverr(apb_bus.pslverr),
      .o_row_valid(row_valid),
      .i_row_ready(row_ready),
      .o_row_cmd(row_cmd),
      .o_row_bank(row_bank),
      .o_row_addr(row_addr),
      .o_col_valid(col_valid),
      .i_col_ready(col_ready),
      .o_col_write(col_write),
      .o_col_bank(col_bank),
      .o_col_addr(col_addr),
      .o_col_wdata(col_wdata),
      .o_col_tag(col_tag),
      .o_col_pair(col_pair),
      .i_rd_valid(rd_valid),
      .i_rd_data(rd_data),
      .i_rd_par(rd_par),
      .i_rd_tag(rd_tag),
      .o_col_bypass(col_bypass),
      .o_col_wcheck(col_wcheck),
      .i_rd_check(rd_check),
      .i_rd_sev(rd_sev),
      .i_rd_cpar(rd_cpar),
      .o_rep_shift(rep_shift),
      .o_rep_update(rep_update),
      .o_rep_sdo(rep_sdo),
      .i_rep_sdi(rep_sdi),
      .o_fuse_req(fuse_req),
      .i_fuse_ack(fuse_ack),
      .o_fuse_write(fuse_write),
      .o_fuse_addr(fuse_addr),
      .o_fuse_wdata(fuse_wdata),
      .i_fuse_rdata(fuse_rdata),
      .o_irq(irq),
      .o_busy(busy)
  );

  aq_fuse_model fuse (
      .clk(clk),
      .rst_n(rst_n),
      .i_req(fuse_req),
      .o_ack(fuse_ack),
      .i_write(fuse_write),
      .i_addr(fuse_addr),
      .i_wdata(fuse_wdata),
      .o_rdata(fuse_rdata)
  );

  // One array model, scoreboard and repair chain per channel
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_chan
    aq_array_model #(
        .CHANNEL(ch)
    ) array (
        .clk(clk),
        .rst_n(rst_n),
        .i_row_valid(row_valid[ch]),
        .o_row_ready(row_ready[ch]),
        .i_row_cmd(row_cmd[ch]),
        .i_row_bank(row_bank[ch]),
        .i_row_addr(row_addr[ch]),
        .i_col_valid(col_valid[ch]),
        .o_col_ready(col_ready[ch]),
        .i_col_write(col_write[ch]),
        .i_col_bank(col_bank[ch]),
        .i_col_addr(col_addr[ch]),
        .i_col_wdata(col_wdata[ch]),
        .i_col_tag(col_tag[ch]),
        .i_col_pair(col_pair[ch]),
        .i_col_bypass(col_bypass[ch]),
        .i_col_wcheck(col_wcheck[ch]),
        .o_rd_valid(rd_valid[ch]),
        .o_rd_data(rd_data[ch]),
        .o_rd_par(rd_par[ch]),
        .o_rd_tag(rd_tag[ch]),
        .o_rd_check(rd_check[ch]),
        .o_rd_sev(rd_sev[ch]),
        .o_rd_cpar(rd_cpar[ch])
    );

    aq_scoreboard #(
        .CHANNEL(ch)
    ) board (
        .clk(clk),
        .rst_n(rst_n),
        .i_row_valid(row_valid[ch]),
        .i_row_ready(row_ready[ch]),
        .i_row_cmd(row_cmd[ch]),
        .i_row_bank(row_bank[ch]),
        .i_row_addr(row_addr[ch]),
        .i_col_valid(col_valid[ch]),
        .i_col_ready(col_ready[ch]),
        .i_col_write(col_write[ch]),
        .i_col_bank(col_bank[ch]),
        .i_col_addr(col_addr[ch]),
        .i_col_wdata(col_wdata[ch]),
        .i_col_tag(col_tag[ch]),
        .i_col_pair(col_pair[ch]),
        .i_col_bypass(col_bypass[ch]),
        .i_col_wcheck(col_wcheck[ch]),
        .i_rd_valid(rd_valid[ch]),
        .i_rd_data(rd_data[ch]),
        .i_rd_par(rd_par[ch]),
        .i_rd_tag(rd_tag[ch]),
        .i_rd_check(rd_check[ch]),
        .i_rd_sev(rd_sev[ch]),
        .i_rd_cpar(rd_cpar[ch])
    );

    aq_chain_model chain (
        .clk(clk),
        .i_shift(rep_shift),
        .i_update(rep_update),
        .i_sdo(rep_sdo[ch]),
        .o_sdi(rep_sdi[ch])
    );

    // Every array output idle once the reset has passed the synchronizer
    int reset_cycles = 0;
    always @(posedge clk) begin
      reset_cycles = rst_n ? 0 : reset_cycles + 1;
      if (reset_cycles > 3 && (row_valid[ch] || col_valid[ch]))
        fail($sformatf("ch%0d: valid in reset", ch));
    end
  end

  // Bookkeeping
  int passed = 0;
  int failed = 0;
  int test_errors = 0;
  string test_name;

  // Test configuration, mirrored into the engine, the models and the reference
  typedef struct {
    bit lockstep;
    bit folded;
    bit ecc_on;
    int reread;
    int row_bin_shift;
    logic [CHANNELS-1:0] chan_enable;
    int row_bits;
    int col_bits;
    int banks_m1;
    scramble_t scramble;
    tc_map_t tc;
    int t_rcd;
    int t_rp;
    int t_ras;
    int t_wr;
    int t_rfc;
    longint t_refi;
    int rd_latency;
    int rd_timeout;
    int hang_limit;
    int fuse_timeout;
  } tb_cfg_t;

  tb_cfg_t cfg;
  aq_ref_model reference;
  insn_word_t code[$];

  // Show each array model when its channel waits for the lockstep enable
  // The enable and the room are dispatcher ports inside aq_top, probed because an operation FIFO
  // that the enable leaves empty looks at the array port like an engine with nothing to do.
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_lockstep_wait
    always @* g_chan[ch].array.lockstep_wait = cfg.lockstep && !dut.u_disp.o_ch_adv_en[ch] &&
        dut.u_disp.i_ch_room[ch];
  end

  // TAP instructions
  localparam int unsigned TAP_REG_ACCESS = 4'h8;
  localparam int unsigned TAP_STATUS = 4'h9;
  localparam int unsigned TAP_IDCODE = 4'h1;

  // Apply a statement to the generate block of a variable channel
`ifdef AQ_BUILD_SMALL
  `define AQ_ON_CHANNEL(ch, stmt) \
  case (ch) \
    0: g_chan[0].stmt; \
    1: g_chan[1].stmt; \
    2: g_chan[2].stmt; \
    3: g_chan[3].stmt; \
    default: ; \
  endcase
  `define AQ_GET(ch, lhs, expr) \
  case (ch) \
    0: lhs = g_chan[0].expr; \
    1: lhs = g_chan[1].expr; \
    2: lhs = g_chan[2].expr; \
    3: lhs = g_chan[3].expr; \
    default: ; \
  endcase
`else
  `define AQ_ON_CHANNEL(ch, stmt) \
  case (ch) \
    0: g_chan[0].stmt; \
    1: g_chan[1].stmt; \
    2: g_chan[2].stmt; \
    3: g_chan[3].stmt; \
    4: g_chan[4].stmt; \
    5: g_chan[5].stmt; \
    6: g_chan[6].stmt; \
    7: g_chan[7].stmt; \
    8: g_chan[8].stmt; \
    9: g_chan[9].stmt; \
    10: g_chan[10].stmt; \
    11: g_chan[11].stmt; \
    12: g_chan[12].stmt; \
    13: g_chan[13].stmt; \
    14: g_chan[14].stmt; \
    15: g_chan[15].stmt; \
    default: ; \
  endcase
  `define AQ_GET(ch, lhs, expr) \
  case (ch) \
    0: lhs = g_chan[0].expr; \
    1: lhs = g_chan[1].expr; \
    2: lhs = g_chan[2].expr; \
    3: lhs = g_chan[3].expr; \
    4: lhs = g_chan[4].expr; \
    5: lhs = g_chan[5].expr; \
    6: lhs = g_chan[6].expr; \
    7: lhs = g_chan[7].expr; \
    8: lhs = g_chan[8].expr; \
    9: lhs = g_chan[9].expr; \
    10: lhs = g_chan[10].expr; \
    11: lhs = g_chan[11].expr; \
    12: lhs = g_chan[12].expr; \
    13: lhs = g_chan[13].expr; \
    14: lhs = g_chan[14].expr; \
    15: lhs = g_chan[15].expr; \
    default: ; \
  endcase
`endif

  // Bus access, configuration and checks
  // The bodies sit in a class so that Verilator compiles each once instead of inlining it at
  // every call site of every test.
  class aq_tb_host;

    task fail(string text);
      test_errors++;
      if (test_errors <= 40) $display("ERROR [%0d] %s", cycle, text);
    endtask

    task expect_equal(longint unsigned seen, longint unsigned expected, string what);
      if (seen != expected) fail($sformatf("%s: saw %0d, expected %0d", what, seen, expected));
    endtask

    task note(string text);
      $display("[%0d] %s: %s", cycle, test_name, text);
    endtask

    static function tb_cfg_t default_cfg();
      tb_cfg_t c;
      c.lockstep = 0;
      c.folded = 0;
      c.ecc_on = 0;
      c.reread = 0;
      c.row_bin_shift = 0;
      c.chan_enable = '1;
      c.row_bits = 4;
      c.col_bits = 3;
      c.banks_m1 = 1;
      c.scramble = '0;
      for (int i = 0; i < ROW_W; i++) c.scramble.row_perm[i] = ROW_PERM_W'(i);
      for (int i = 0; i < COL_W; i++) c.scramble.col_perm[i] = COL_PERM_W'(i);
      c.tc = '0;
      c.t_rcd = 2;
      c.t_rp = 2;
      c.t_ras = 4;
      c.t_wr = 2;
      c.t_rfc = 8;
      c.t_refi = 0;
      c.rd_latency = 8;
      c.rd_timeout = 255;
      c.hang_limit = 4096;
      c.fuse_timeout = 1024;
      return c;
    endfunction

    // Register access by APB
    task reg_write(logic [15:0] addr, logic [31:0] data, bit expect_err = 0);
      bit error;
      apb.write(addr, data, error);
      if (error != expect_err)
        fail($sformatf(
             "APB write %04h = %08h: PSLVERR %0d, expected %0d", addr, data, error, expect_err));
    endtask

    task reg_read(logic [15:0] addr, output logic [31:0] data, input bit expect_err = 0);
      bit error;
      apb.read(addr, data, error);
      if (error != expect_err)
        fail($sformatf("APB read %04h: PSLVERR %0d, expected %0d", addr, error, expect_err));
    endtask

    task reg_read64(logic [15:0] addr, output longint unsigned value);
      logic [31:0] low;
      logic [31:0] high;
      reg_read(addr, low);
      reg_read(addr + 4, high);
      value = {high, low};
    endtask

    task tap_access(input int op, input logic [15:0] addr, input logic [31:0] wdata,
                    output int status, output logic [31:0] rdata);
      logic [159:0] shifted;
      logic [31:0] captured;
      int polls;
      jtag.ir_len = 4;
      jtag.ir_scan(TAP_REG_ACCESS, captured);
      jtag.dr_scan(160'({addr, wdata, 2'(op)}), 50, shifted);
      polls = 0;
      do begin
        jtag.idle(4);
        jtag.dr_scan(160'({addr, 32'h0, 2'd0}), 50, shifted);
        status = int'(shifted[1:0]);
        polls++;
      end while (status == 3 && polls < 200);
      rdata = shifted[33:2];
    endtask

    task tap_write(logic [15:0] addr, logic [31:0] data, int expect_status = 0);
      int status;
      logic [31:0] unused;
      tap_access(2, addr, data, status, unused);
      if (status != expect_status)
        fail($sformatf("TAP write %04h: status %0d, expected %0d", addr, status, expect_status));
    endtask

    task tap_read(logic [15:0] addr, output logic [31:0] data, input int expect_status = 0);
      int status;
      tap_access(1, addr, 32'h0, status, data);
      if (status != expect_status)
        fail($sformatf("TAP read %04h: status %0d, expected %0d", addr, status, expect_status));
    endtask

    // Configuration
    static function logic [31:0] mode_word(tb_cfg_t c);
      return 32'(c.lockstep) | (32'(c.folded) << 1) | (32'(c.ecc_on) << 2) | (32'(c.reread) << 4) |
          (32'(c.row_bin_shift) << 8);
    endfunction

    static function logic [31:0] geometry_word(tb_cfg_t c);
      return 32'(c.row_bits) | (32'(c.col_bits) << 8) | (32'(c.banks_m1) << 16);
    endfunction

    task configure(tb_cfg_t c);
      logic [31:0] word;
      cfg = c;
      reg_write(REG_MODE, mode_word(c));
      reg_write(REG_CHAN_ENABLE, 32'(c.chan_enable));
      reg_write(REG_GEOMETRY, geometry_word(c));
      for (int r = 0; r < 3; r++) begin
        word = 0;
        for (int i = 0; i < 6 && 6 * r + i < ROW_W; i++)
        word |= 32'(c.scramble.row_perm[6*r+i]) << (5 * i);
        reg_write(REG_ROW_PERM0 + 4 * r, word);
      end
      reg_write(REG_ROW_XOR, 32'(c.scramble.row_xor));
      word = 32'(c.scramble.col_xor) << 24;
      for (int i = 0; i < COL_W; i++) word |= 32'(c.scramble.col_perm[i]) << (3 * i);
      reg_write(REG_COL_SCRAMBLE, word);
      reg_write(REG_TC_ROW, 32'(c.tc.row_mask));
      reg_write(REG_TC_COL,
                32'(c.tc.col_mask) | (32'(c.tc.bit_mask) << 8) | (32'(c.tc.invert) << 16));
      reg_write(REG_TIMING0,
                32'(c.t_rcd) | (32'(c.t_rp) << 8) | (32'(c.t_ras) << 16) | (32'(c.t_wr) << 24));
      reg_write(REG_TIMING1, 32'(c.t_rfc));
      reg_write(REG_REFRESH, 32'(c.t_refi));
      reg_write(REG_READ, 32'(c.rd_latency) | (32'(c.rd_timeout) << 16));
      reg_write(REG_HANG, 32'(c.hang_limit));
      reg_write(REG_FUSE_TIMEOUT, 32'(c.fuse_timeout));
      set_models(c);
    endtask

    task set_models(tb_cfg_t c);
      for (int ch = 0; ch < CHANNELS; ch++) set_model(ch, c);
      reference = new();
      reference.cfg.row_bits = c.row_bits;
      reference.cfg.col_bits = c.col_bits;
      reference.cfg.banks_m1 = c.banks_m1;
      reference.cfg.folded = c.folded;
      reference.cfg.reread = c.reread;
      reference.cfg.ecc_on = c.ecc_on;
      reference.cfg.scramble = c.scramble;
      reference.cfg.tc = c.tc;
      reference.cfg.t_refi = c.t_refi;
      reference.cfg.t_rfc = c.t_rfc;
      reference.cfg.t_rp = c.t_rp;
      reference.cfg.t_ras = c.t_ras;
      reference.cfg.t_wr = c.t_wr;
      reference.cfg.t_rcd = c.t_rcd;
    endtask

    task set_model(int ch, tb_cfg_t c);
      `AQ_ON_CHANNEL(ch, array.set_timing(c.t_rcd, c.t_rp, c.t_ras, c.t_wr, c.t_rfc, c.t_refi,
                                          c.rd_latency))
      `AQ_ON_CHANNEL(ch, array.set_layout(c.row_bits, c.col_bits, c.scramble, c.tc, c.folded))
    endtask

    // Program load and readback
    task load_program(insn_word_t words[$], bit by_tap = 0);
      for (int i = 0; i < PROG_DEPTH; i++) reference.store[i] = '0;
      foreach (words[i]) reference.store[i] = words[i];
      if (by_tap) tap_write(REG_PROG_ADDR, 0);
      else reg_write(REG_PROG_ADDR, 0);
      foreach (words[i]) begin
        for (int k = 0; k < 4; k++) begin
          if (by_tap) tap_write(REG_PROG_WDATA0 + 4 * k, words[i][32*k+:32]);
          else reg_write(REG_PROG_WDATA0 + 4 * k, words[i][32*k+:32]);
        end
      end
    endtask

    task read_program(int count, output insn_word_t words[$], input bit by_tap = 0);
      logic [31:0] value;
      words.delete();
      if (by_tap) tap_write(REG_PROG_ADDR, 0);
      else reg_write(REG_PROG_ADDR, 0);
      for (int i = 0; i < count; i++) begin
        insn_word_t word;
        for (int k = 0; k < 4; k++) begin
          if (by_tap) tap_read(REG_PROG_RDATA0 + 4 * k, value);
          else reg_read(REG_PROG_RDATA0 + 4 * k, value);
          word[32*k+:32] = value;
        end
        words.push_back(word);
      end
    endtask

    // Arm the models and the scoreboards, then write START
    task start_test(bit expect_pass = 1);
      bit passes;
      passes = reference.check();
      if (passes != expect_pass)
        fail($sformatf(
             "reference checker %s the program (code %0d pc %0d)",
             passes ? "accepts" : "rejects",
             reference.chk_err,
             reference.chk_pc
             ));
      if (passes) reference.expand();
      for (int ch = 0; ch < CHANNELS; ch++) begin
        bit launched;
        launched = passes && cfg.chan_enable[ch];
        `AQ_ON_CHANNEL(ch, array.start_test(launched))
        if (cfg.chan_enable[ch]) begin
          `AQ_ON_CHANNEL(ch, board.start(reference, cfg.reread, cfg.rd_latency, cfg.rd_timeout,
                                         launched))
        end else begin
          `AQ_ON_CHANNEL(ch, board.start(null, cfg.reread, cfg.rd_latency, cfg.rd_timeout, 0))
        end
      end
      note($sformatf(
           "start, %0d operations per channel, bound %0d", reference.rw_ops, reference.bound));
      wait_fuse_load();
      reg_write(REG_CTRL, 32'h1);
    endtask

    // Wait until the fuse records read back after reset are loaded
    task wait_fuse_load();
      logic [31:0] rep_status;
      longint started = cycle;
      reg_read(REG_REPAIR_BASE, rep_status);
      while (rep_status[28] && cycle - started < 100_000) begin
        repeat (64) @(posedge clk);
        reg_read(REG_REPAIR_BASE, rep_status);
      end
      if (rep_status[28]) fail("fuse records still loading");
    endtask

    // Poll STATUS until the test or the check has ended
    task wait_done(longint unsigned limit_cycles, output logic [31:0] status);
      longint started = cycle;
      do begin
        repeat (64) @(posedge clk);
        reg_read(REG_STATUS, status);
      end while (!status[3] && !status[4] && cycle - started < longint'(limit_cycles));
      if (!status[3] && !status[4]) fail($sformatf("no end within %0d cycles", limit_cycles));
      note($sformatf("ended after %0d cycles, STATUS %08h", cycle - started, status));
    endtask

    // Compare one channel with its scoreboard
    task check_channel(int ch, int expect_state = int'(CH_DONE), bit check_fifo = 1);
      sb_counts_t expected;
      logic [31:0] value;
      longint unsigned counter;
      int records;
      int model_errors;
      logic [15:0] base;

      base = REG_CHAN_BASE + 16'(ch * CHAN_WINDOW);
      `AQ_GET(ch, expected, board.counts())
      `AQ_GET(ch, records, board.record_count())
      `AQ_GET(ch, model_errors, array.errors)
      if (model_errors != 0)
        fail($sformatf("ch%0d: %0d array port rule violations", ch, model_errors));
      if (expected.errors != 0)
        fail($sformatf("ch%0d: %0d operation stream mismatches", ch, expected.errors));

      reg_read(base + CH_STATUS, value);
      if (int'(value[2:0]) != expect_state)
        fail($sformatf("ch%0d: state %0d, expected %0d", ch, value[2:0], expect_state));
      if (expect_state == int'(CH_DONE) && !expected.complete)
        fail($sformatf("ch%0d: ended before its reference stream", ch));
      if (expect_state == int'(CH_HUNG)) expected.error = int'(CERR_HANG);
      if (int'(value[6:4]) != expected.error)
        fail($sformatf("ch%0d: error code %0d, expected %0d", ch, value[6:4], expected.error));

      reg_read64(base + CH_FAIL_WORDS_LO, counter);
      expect_equal(counter, expected.fail_words, $sformatf("ch%0d failing words", ch));
      reg_read64(base + CH_FAIL_BITS_LO, counter);
      expect_equal(counter, expected.fail_bits, $sformatf("ch%0d failing bits", ch));
      reg_read64(base + CH_PARITY_LO, counter);
      expect_equal(counter, expected.parity, $sformatf("ch%0d parity errors", ch));
      reg_read64(base + CH_LATE_LO, counter);
      expect_equal(counter, expected.late, $sformatf("ch%0d late returns", ch));
      reg_read64(base + CH_SPURIOUS_LO, counter);
      expect_equal(counter, expected.spurious, $sformatf("ch%0d spurious returns", ch));
      reg_read64(base + CH_INTERMIT_LO, counter);
      expect_equal(counter, expected.intermittent, $sformatf("ch%0d intermittent words", ch));
      reg_read64(base + CH_REREADS_LO, counter);
      expect_equal(counter, expected.rereads, $sformatf("ch%0d re-reads", ch));
      reg_read64(base + CH_DROPPED_LO, counter);
      expect_equal(counter, expected.dropped, $sformatf("ch%0d dropped records", ch));
      reg_read64(base + CH_CORRECTED_LO, counter);
      expect_equal(counter, expected.corrected, $sformatf("ch%0d corrected events", ch));
      reg_read64(base + CH_UNCORR_LO, counter);
      expect_equal(counter, expected.uncorrectable, $sformatf("ch%0d uncorrectable events", ch));
      reg_read64(base + CH_SYN_DROPPED_LO, counter);
      expect_equal(counter, expected.syn_dropped, $sformatf("ch%0d dropped syndrome events", ch));
      if (expect_state == int'(CH_DONE)) begin
        reg_read64(base + CH_STEPS_LO, counter);
        expect_equal(counter, reference.steps() + expected.reread_issues, $sformatf(
                     "ch%0d steps", ch));
      end
      if (check_fifo) begin
        check_fifo_records(ch, records);
        check_syn_fifo(ch, int'(expected.syn_events));
      end
      note($sformatf(
           "ch%0d: state %0d, %0d records, %0d failing bits, %0d parity, %0d late, %0d spurious, %0d re-reads, %0d corrected, %0d uncorrectable checked",
           ch,
           expect_state,
           records,
           expected.fail_bits,
           expected.parity,
           expected.late,
           expected.spurious,
           expected.rereads,
           expected.corrected,
           expected.uncorrectable
           ));
    endtask

    // Syndrome FIFO head words of a predicted event
    static function logic [31:0] syn_head0(syn_event_t e);
      return (32'h1 << 31) | (32'(e.bank) << 23) | (32'(e.col) << 17) | 32'(e.row);
    endfunction

    static function logic [31:0] syn_head1(syn_event_t e);
      return 32'(e.syndrome) | (32'(e.severity) << 8) | (32'(e.parity_err) << 10) |
          (32'(e.pattern) << 12) | (32'(e.pc) << 20);
    endfunction

    // Status of the syndrome FIFO, then pop it and compare every entry in order
    task check_syn_fifo(int ch, int events);
      logic [15:0] base;
      logic [31:0] head0;
      logic [31:0] head1;
      logic [31:0] status;
      int expected_level;

      base = REG_CHAN_BASE + 16'(ch * CHAN_WINDOW);
      expected_level = (events > SYN_FIFO_DEPTH) ? SYN_FIFO_DEPTH : events;
      reg_read(base + CH_SYN_STATUS, status);
      expect_equal(status, 32'(expected_level) | (32'(events >= SYN_FIFO_DEPTH) << 8) |
                   (32'(events > SYN_FIFO_DEPTH) << 9), $sformatf("ch%0d CH_SYN_STATUS", ch));
      for (int i = 0; i < expected_level; i++) begin
        syn_event_t e;
        `AQ_GET(ch, e, board.event_at(i))
        reg_read(base + CH_SYN_HEAD0, head0);
        reg_read(base + CH_SYN_HEAD1, head1);
        if (head0 != syn_head0(e) || head1 != syn_head1(e))
          fail($sformatf(
               "ch%0d syndrome entry %0d: saw %08h %08h, expected %08h %08h (b%0d r%0d c%0d syndrome %h severity %0d parity %0d pat %0d pc %0d)",
               ch,
               i,
               head0,
               head1,
               syn_head0(e),
               syn_head1(e),
               e.bank,
               e.row,
               e.col,
               e.syndrome,
               e.severity,
               e.parity_err,
               e.pattern,
               e.pc
               ));
        reg_write(base + CH_SYN_POP, 32'h1);
      end

      // Empty once every predicted entry is out, the overflow flag kept
      reg_read(base + CH_SYN_HEAD0, head0);
      reg_read(base + CH_SYN_HEAD1, head1);
      if (head0 != 0 || head1 != 0)
        fail($sformatf("ch%0d: syndrome FIFO holds more entries than predicted (%08h %08h)", ch,
                       head0, head1));
      reg_read(base + CH_SYN_STATUS, status);
      expect_equal(status, 32'(events > SYN_FIFO_DEPTH) << 9, $sformatf(
                   "ch%0d CH_SYN_STATUS once emptied", ch));
    endtask

    // Pop the fail FIFO and compare every record in order
    task check_fifo_records(int ch, int records);
      logic [15:0] base;
      logic [31:0] head[5];
      logic [31:0] level;
      int expected_level;

      base = REG_CHAN_BASE + 16'(ch * CHAN_WINDOW);
      expected_level = (records > FAIL_FIFO_DEPTH) ? FAIL_FIFO_DEPTH : records;
      reg_read(base + CH_FIFO_STATUS, level);
      expect_equal(level[6:0], expected_level, $sformatf("ch%0d FIFO level", ch));
      for (int i = 0; i < expected_level; i++) begin
        fail_record_t r;
        logic [CW_W-1:0] mask;
        `AQ_GET(ch, r, board.record_at(i))
        for (int k = 0; k < 4; k++) reg_read(base + CH_HEAD0 + 8'(4 * k), head[k]);
        reg_read(base + CH_HEAD4, head[4]);
        mask = '0;
        mask[31:0] = head[1];
        if (DATA_W > 32) mask[DATA_W-1:DATA_W-32] = head[3];
        mask[CW_W-1:DATA_W] = head[4][ECC_K-1:0];
        if (head[4][31:ECC_K] != 0) fail($sformatf("ch%0d record %0d: CH_HEAD4 %08h", ch, i, head[4]));
        if (!head[0][31] || int'(head[0][16:0]) != r.row || int'(head[0][22:17]) != r.col ||
            int'(head[0][26:23]) != r.bank || mask != r.mask || int'(head[2][6:0]) != r.popcount ||
            int'(head[2][15:8]) != r.pattern || int'(head[2][24:16]) != r.pc ||
            head[2][26:25] != r.fclass || head[2][27] != r.parity_err)
          fail($sformatf(
               "ch%0d record %0d: saw b%0d r%0d c%0d mask %h pop %0d pat %0d pc %0d class %0d par %0d, expected b%0d r%0d c%0d mask %h pop %0d pat %0d pc %0d class %0d par %0d",
               ch,
               i,
               head[0][26:23],
               head[0][16:0],
               head[0][22:17],
               mask,
               head[2][6:0],
               head[2][15:8],
               head[2][24:16],
               head[2][26:25],
               head[2][27],
               r.bank,
               r.row,
               r.col,
               r.mask,
               r.popcount,
               r.pattern,
               r.pc,
               r.fclass,
               r.parity_err
               ));
        reg_write(base + CH_FIFO_POP, 32'h1);
      end
      reg_read(base + CH_HEAD0, head[0]);
      if (head[0][31]) fail($sformatf("ch%0d: FIFO holds more records than predicted", ch));
      reg_read(base + CH_HEAD4, head[4]);
      expect_equal(head[4], 0, $sformatf("ch%0d CH_HEAD4 of an empty FIFO", ch));
    endtask

    // Column and row histograms against the predicted records
    task check_histograms(int ch, int banks);
      logic [15:0] base;
      longint unsigned column_bins[int];
      longint unsigned row_bins[int];
      int records;
      logic [31:0] value;

      base = REG_CHAN_BASE + 16'(ch * CHAN_WINDOW);
      `AQ_GET(ch, records, board.record_count())
      for (int i = 0; i < records; i++) begin
        fail_record_t r;
        `AQ_GET(ch, r, board.record_at(i))
        column_bins[r.bank*64+r.col]++;
        row_bins[(r.row>>cfg.row_bin_shift)&255]++;
      end
      reg_write(base + CH_HIST_ADDR, 32'h0);
      for (int i = 0; i < banks * 64; i++) begin
        reg_read(base + CH_HIST_DATA, value);
        expect_equal(value, column_bins.exists(i) ? column_bins[i] : 0, $sformatf(
                     "ch%0d column bin %0d", ch, i));
      end
      reg_write(base + CH_HIST_ADDR, 32'h1_0000);
      for (int i = 0; i < 256; i++) begin
        reg_read(base + CH_HIST_DATA, value);
        expect_equal(value, row_bins.exists(i) ? row_bins[i] : 0, $sformatf(
                     "ch%0d row bin %0d", ch, i));
      end
    endtask

    // Global failing-bit count is the sum over the enabled channels
    task check_gfail();
      longint unsigned expected;
      longint unsigned seen;
      sb_counts_t counts;
      expected = 0;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        `AQ_GET(ch, counts, board.counts())
        if (cfg.chan_enable[ch]) expected += counts.fail_bits;
      end
      reg_read64(REG_GFAIL_LO, seen);
      expect_equal(seen, expected, "global failing bits");
    endtask

    task inject(int ch, fault_t f);
      `AQ_ON_CHANNEL(ch, array.add_fault(f))
    endtask

    task clear_arrays();
      for (int ch = 0; ch < CHANNELS; ch++) begin
        `AQ_ON_CHANNEL(ch, array.clear_faults())
        `AQ_ON_CHANNEL(ch, array.clear_memory())
        `AQ_ON_CHANNEL(ch, array.clear_return_faults())
      end
    endtask

    task engine_reset(int cycles = 8);
      rst_n = 0;
      repeat (cycles) @(posedge clk);
      #1;
      rst_n = 1;
    endtask

  endclass

  aq_tb_host host = new();

  // Test-facing calls
  task automatic fail(string text);
    host.fail(text);
  endtask

  task automatic expect_equal(longint unsigned seen, longint unsigned expected, string what);
    host.expect_equal(seen, expected, what);
  endtask

  task automatic note(string text);
    host.note(text);
  endtask

  function automatic tb_cfg_t default_cfg();
    return aq_tb_host::default_cfg();
  endfunction

  function automatic logic [31:0] geometry_word(tb_cfg_t c);
    return aq_tb_host::geometry_word(c);
  endfunction

  function automatic logic [31:0] mode_word(tb_cfg_t c);
    return aq_tb_host::mode_word(c);
  endfunction

  function automatic logic [31:0] syn_head0(syn_event_t e);
    return aq_tb_host::syn_head0(e);
  endfunction

  function automatic logic [31:0] syn_head1(syn_event_t e);
    return aq_tb_host::syn_head1(e);
  endfunction

  task automatic reg_write(logic [15:0] addr, logic [31:0] data, bit expect_err = 0);
    host.reg_write(addr, data, expect_err);
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data, input bit expect_err = 0);
    host.reg_read(addr, data, expect_err);
  endtask

  task automatic reg_read64(logic [15:0] addr, output longint unsigned value);
    host.reg_read64(addr, value);
  endtask

  task automatic tap_access(input int op, input logic [15:0] addr, input logic [31:0] wdata,
                            output int status, output logic [31:0] rdata);
    host.tap_access(op, addr, wdata, status, rdata);
  endtask

  task automatic tap_write(logic [15:0] addr, logic [31:0] data, int expect_status = 0);
    host.tap_write(addr, data, expect_status);
  endtask

  task automatic tap_read(logic [15:0] addr, output logic [31:0] data, input int expect_status = 0);
    host.tap_read(addr, data, expect_status);
  endtask

  task automatic configure(tb_cfg_t c);
    host.configure(c);
  endtask

  task automatic set_models(tb_cfg_t c);
    host.set_models(c);
  endtask

  task automatic set_model(int ch, tb_cfg_t c);
    host.set_model(ch, c);
  endtask

  task automatic load_program(insn_word_t words[$], bit by_tap = 0);
    host.load_program(words, by_tap);
  endtask

  task automatic read_program(int count, output insn_word_t words[$], input bit by_tap = 0);
    host.read_program(count, words, by_tap);
  endtask

  task automatic start_test(bit expect_pass = 1);
    host.start_test(expect_pass);
  endtask

  task automatic wait_fuse_load();
    host.wait_fuse_load();
  endtask

  task automatic wait_done(longint unsigned limit_cycles, output logic [31:0] status);
    host.wait_done(limit_cycles, status);
  endtask

  task automatic check_channel(int ch, int expect_state = int'(CH_DONE), bit check_fifo = 1);
    host.check_channel(ch, expect_state, check_fifo);
  endtask

  task automatic check_fifo_records(int ch, int records);
    host.check_fifo_records(ch, records);
  endtask

  task automatic check_syn_fifo(int ch, int events);
    host.check_syn_fifo(ch, events);
  endtask

  task automatic check_histograms(int ch, int banks);
    host.check_histograms(ch, banks);
  endtask

  task automatic check_gfail();
    host.check_gfail();
  endtask

  task automatic inject(int ch, fault_t f);
    host.inject(ch, f);
  endtask

  task automatic clear_arrays();
    host.clear_arrays();
  endtask

  task automatic engine_reset(int cycles = 8);
    host.engine_reset(cycles);
  endtask

  `include "aq_tb_programs.svh"

  `include "aq_algo_tests.svh"
  `include "aq_fault_tests.svh"
  `include "aq_repair_tests.svh"
  `include "aq_top_tests.svh"
  `include "aq_port_tests.svh"
  `include "aq_check_tests.svh"
  `include "aq_release_tests.svh"
  `include "aq_cfg_tests.svh"
  `include "aq_probe_tests.svh"
  `include "aq_meet_tests.svh"
  `include "aq_window_tests.svh"
  `include "aq_ecc_tests.svh"

  // Test groups
  // Each group runs from a process of its own, so Verilator builds one coroutine per group
  // instead of one that inlines every test, and the C++ compiles in parallel.
  localparam int TEST_GROUPS = 12;
  bit test_go;
  bit test_found;
  int groups_declined;

  task automatic group_result(bit found);
    if (found) test_found = 1;
    else groups_declined++;
  endtask

  initial begin : core_group
    bit found;
    wait (test_go);
    run_core_test(test_name, found);
    group_result(found);
  end

  initial begin : algo_group
    bit found;
    wait (test_go);
    run_algo_test(test_name, found);
    group_result(found);
  end

  initial begin : fault_group
    bit found;
    wait (test_go);
    run_fault_test(test_name, found);
    group_result(found);
  end

  initial begin : repair_group
    bit found;
    wait (test_go);
    run_repair_test(test_name, found);
    group_result(found);
  end

  initial begin : port_group
    bit found;
    wait (test_go);
    run_port_test(test_name, found);
    group_result(found);
  end

  initial begin : check_group
    bit found;
    wait (test_go);
    run_check_test(test_name, found);
    group_result(found);
  end

  initial begin : release_group
    bit found;
    wait (test_go);
    run_release_test(test_name, found);
    group_result(found);
  end

  initial begin : cfg_group
    bit found;
    wait (test_go);
    run_cfg_test(test_name, found);
    group_result(found);
  end

  initial begin : probe_group
    bit found;
    wait (test_go);
    run_probe_test(test_name, found);
    group_result(found);
  end

  initial begin : meet_group
    bit found;
    wait (test_go);
    run_meet_test(test_name, found);
    group_result(found);
  end

  initial begin : window_group
    bit found;
    wait (test_go);
    run_window_test(test_name, found);
    group_result(found);
  end

  initial begin : ecc_group
    bit found;
    wait (test_go);
    run_ecc_test(test_name, found);
    group_result(found);
  end

  initial begin
    int seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "march_one";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    apb  = new(apb_bus);
    jtag = new(jtag_bus);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      `AQ_ON_CHANNEL(ch, array.reseed(seed + ch))
    end
    apb.seed = 32'h1234_0000 + seed;
    $display("[0] %s: seed %0d, %0d channels of %0d bits", test_name, seed, CHANNELS, DATA_W);
    jtag.ir_len = 4;

    // Keep the engine's assertions off until both resets have acted
    // The engine powers up at random values, and the reset synchronizers and the units
    // behind them need the first clock edges under reset to clear them.
    $assertoff(0, dut);
    fork
      jtag.power_up();
    join_none
    repeat (6) @(posedge clk);
    #1;
    $asserton(0, dut);
    rst_n = 1;
    repeat (4) @(posedge clk);
    test_go = 1;
    wait (test_found || groups_declined == TEST_GROUPS);
    if (!test_found) fail($sformatf("unknown test %s", test_name));
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, test_errors);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  end

endmodule
