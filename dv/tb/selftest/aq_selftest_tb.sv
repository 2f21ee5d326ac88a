// Testbench model self-test

`timescale 1ps / 1ps

module aq_selftest_tb;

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

  int passed = 0;
  int failed = 0;

  // APB pair
  aq_apb_if apb_bus (.clk(clk));
  aq_apb_bfm apb;

  aq_st_apb_slave slave (
      .clk(clk),
      .rst_n(rst_n),
      .i_psel(apb_bus.psel),
      .i_penable(apb_bus.penable),
      .i_pwrite(apb_bus.pwrite),
      .i_paddr(apb_bus.paddr),
      .i_pwdata(apb_bus.pwdata),
      .i_pstrb(apb_bus.pstrb),
      .o_pready(apb_bus.pready),
      .o_prdata(apb_bus.prdata),
      .o_pslverr(apb_bus.pslverr)
  );

  // JTAG pair
  aq_jtag_if jtag_bus ();
  aq_jtag_bfm jtag;

  aq_st_tap tap (
      .i_tck(jtag_bus.tck),
      .i_trst_n(jtag_bus.trst_n),
      .i_tms(jtag_bus.tms),
      .i_tdi(jtag_bus.tdi),
      .o_tdo(jtag_bus.tdo),
      .o_tdo_en(jtag_bus.tdo_en)
  );

  // Array port driven by the direct command driver
  logic row_valid = 0, row_ready;
  row_cmd_e row_cmd = ROW_ACT;
  logic [BANK_W-1:0] row_bank = '0;
  logic [ROW_W-1:0] row_addr = '0;
  logic col_valid = 0, col_ready, col_write = 0, col_pair = 0;
  logic [BANK_W-1:0] col_bank = '0;
  logic [COL_W-1:0] col_addr = '0;
  logic [DATA_W-1:0] col_wdata = '0;
  logic [PORT_TAG_W-1:0] col_tag = '0;
  logic col_bypass = 1;
  logic [ECC_K-1:0] col_wcheck = '0;
  logic rd_valid;
  logic [DATA_W-1:0] rd_data;
  logic [PAR_W-1:0] rd_par;
  logic [PORT_TAG_W-1:0] rd_tag;
  logic [ECC_K-1:0] rd_check;
  sev_e rd_sev;
  logic rd_cpar;

  aq_array_model #(
      .CHANNEL(0)
  ) array (
      .clk(clk),
      .rst_n(rst_n),
      .i_row_valid(row_valid),
      .o_row_ready(row_ready),
      .i_row_cmd(row_cmd),
      .i_row_bank(row_bank),
      .i_row_addr(row_addr),
      .i_col_valid(col_valid),
      .o_col_ready(col_ready),
      .i_col_write(col_write),
      .i_col_bank(col_bank),
      .i_col_addr(col_addr),
      .i_col_wdata(col_wdata),
      .i_col_tag(col_tag),
      .i_col_pair(col_pair),
      .i_col_bypass(col_bypass),
      .i_col_wcheck(col_wcheck),
      .o_rd_valid(rd_valid),
      .o_rd_data(rd_data),
      .o_rd_par(rd_par),
      .o_rd_tag(rd_tag),
      .o_rd_check(rd_check),
      .o_rd_sev(rd_sev),
      .o_rd_cpar(rd_cpar)
  );

  aq_scoreboard #(
      .CHANNEL(0)
  ) board (
      .clk(clk),
      .rst_n(rst_n),
      .i_row_valid(row_valid),
      .i_row_ready(row_ready),
      .i_row_cmd(row_cmd),
      .i_row_bank(row_bank),
      .i_row_addr(row_addr),
      .i_col_valid(col_valid),
      .i_col_ready(col_ready),
      .i_col_write(col_write),
      .i_col_bank(col_bank),
      .i_col_addr(col_addr),
      .i_col_wdata(col_wdata),
      .i_col_tag(col_tag),
      .i_col_pair(col_pair),
      .i_col_bypass(col_bypass),
      .i_col_wcheck(col_wcheck),
      .i_rd_valid(rd_valid),
      .i_rd_data(rd_data),
      .i_rd_par(rd_par),
      .i_rd_tag(rd_tag),
      .i_rd_check(rd_check),
      .i_rd_sev(rd_sev),
      .i_rd_cpar(rd_cpar)
  );

  // Direct command driver
  longint now = 0;
  longint drv_act[BANKS];
  longint drv_pre[BANKS];
  longint drv_wr[BANKS];
  longint drv_prea = -1000;
  bit drv_open[BANKS];
  int drv_row[BANKS];
  int drv_tag = 0;

  // Outputs change 1 ps after the edge, so every model samples the values of the cycle before
  bit row_taken;
  bit col_taken;

  task automatic tick();
    @(posedge clk);
    row_taken = row_valid && row_ready;
    col_taken = col_valid && col_ready;
    now++;
    #1;
  endtask

  task automatic wait_for(longint target);
    while (now < target - 1) tick();
  endtask

  task automatic row_command(row_cmd_e cmd, int bank, int row);
    row_valid = 1;
    row_cmd   = cmd;
    row_bank  = BANK_W'(bank);
    row_addr  = ROW_W'(row);
    do tick(); while (!row_taken);
    row_valid = 0;
  endtask

  task automatic column_command(bit write, int bank, int col, logic [CW_W-1:0] data, bit pair);
    col_valid = 1;
    col_write = write;
    col_bank  = BANK_W'(bank);
    col_addr  = COL_W'(col);
    col_wdata = data[DATA_W-1:0];
    col_wcheck = data[CW_W-1:DATA_W];
    col_pair  = pair;
    col_tag   = {GEN_W'(array.generation), TAG_W'(drv_tag)};
    do tick(); while (!col_taken);
    col_valid = 0;
    col_pair  = 0;
    if (!write) drv_tag++;
  endtask

  function automatic longint later(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  task automatic open_row(int bank, int row);
    if (drv_open[bank] && drv_row[bank] == row) return;
    if (drv_open[bank]) begin
      wait_for(later(drv_act[bank] + array.t_ras, drv_wr[bank] + array.t_wr));
      row_command(ROW_PRE, bank, 0);
      drv_pre[bank]  = now;
      drv_open[bank] = 0;
    end
    wait_for(later(drv_pre[bank] + array.t_rp, drv_prea + array.t_rp));
    row_command(ROW_ACT, bank, row);
    drv_act[bank]  = now;
    drv_open[bank] = 1;
    drv_row[bank]  = row;
  endtask

  task automatic reset_driver();
    for (int b = 0; b < BANKS; b++) begin
      drv_act[b]  = -1000;
      drv_pre[b]  = -1000;
      drv_wr[b]   = -1000;
      drv_open[b] = 0;
    end
    drv_prea = -1000;
    drv_tag  = 0;
  endtask

  // Open a run with a PREA once tRAS, tWR, tRFC and the start gap allow
  // The array keeps its banks across runs, so a run that follows an open bank, or the reset,
  // must begin with a PREA like a test of the engine.
  task automatic open_run();
    longint gap_base = later(array.last_handshake, array.last_reset);
    longint ready_at = later(now, now + array.t_last_ref + array.t_rfc - array.cycle);
    ready_at = later(ready_at, now + gap_base + array.start_gap_need() - array.cycle);
    for (int b = 0; b < BANKS; b++) begin
      if (drv_open[b]) ready_at = later(ready_at, drv_act[b] + array.t_ras);
      ready_at = later(ready_at, drv_wr[b] + array.t_wr);
    end
    wait_for(ready_at);
    row_command(ROW_PREA, 0, 0);
    reset_driver();
    drv_prea = now;
  endtask

  // Run the reference stream through the driver like an in-order scheduler
  task automatic drive_stream(aq_ref_model model);
    int i = 0;
    while (i < model.ops.size()) begin
      ref_op_t item;
      item = model.ops[i];
      if (item.kind == OPK_PAUSE || item.kind == OPK_END) begin
        i++;
        continue;
      end
      open_row(item.bank, item.row);
      if (item.pair_first && i + 1 < model.ops.size()) begin
        ref_op_t partner;
        partner = model.ops[i+1];
        wait_for(drv_act[item.bank] + array.t_rcd);
        column_command(item.kind == OPK_WRITE, item.bank, item.col, item.data, 1);
        if (item.kind == OPK_WRITE) drv_wr[item.bank] = now;
        column_command(partner.kind == OPK_WRITE, partner.bank, partner.col, partner.data, 0);
        if (partner.kind == OPK_WRITE) drv_wr[partner.bank] = now;
        i += 2;
      end else begin
        wait_for(drv_act[item.bank] + array.t_rcd);
        column_command(item.kind == OPK_WRITE, item.bank, item.col, item.data, 0);
        if (item.kind == OPK_WRITE) drv_wr[item.bank] = now;
        i++;
      end
    end
    repeat (array.rd_latency + 20) tick();
  endtask

  task automatic check(bit condition, string name);
    if (condition) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // Common start of a model run
  task automatic begin_run(aq_ref_model model, int unsigned reread);
    array.start_test();
    array.errors = 0;
    board.errors = 0;
    board.start(model, reread, array.rd_latency, 255);
    open_run();
  endtask

  function automatic aq_ref_model small_model();
    aq_ref_model model = new();
    model.cfg.row_bits = 3;
    model.cfg.col_bits = 3;
    model.cfg.banks_m1 = 1;
    return model;
  endfunction

  function automatic void configure_array(aq_ref_model model);
    array.row_bits = model.cfg.row_bits;
    array.col_bits = model.cfg.col_bits;
    array.scramble = model.cfg.scramble;
    array.tc = model.cfg.tc;
  endfunction

  function automatic region_t small_region();
    return '{bank_lo: 0, bank_hi: 1, row_lo: 0, row_hi: 7, col_lo: 0, col_hi: 7};
  endfunction

  function automatic void load(aq_ref_model model, insn_word_t code[$]);
    foreach (code[i]) model.store[i] = code[i];
  endfunction

  // Bus models
  task automatic test_apb();
    logic [31:0] value;
    bit error;
    int errors = 0;
    apb.write_check(16'h0004, 32'hCAFE_F00D, 0, errors);
    apb.read_check(16'h0004, 32'hCAFE_F00D, '1, errors);
    apb.write_strb(16'h0004, 32'h1122_3344, 4'b0101, error);
    apb.read_check(16'h0004, 32'hCA22_F044, '1, errors);
    apb.write_check(16'h0042, 32'h0, 1, errors);
    apb.read(16'h0100, value, error);
    check(errors == 0 && error && apb.wait_states >= 10,
          "apb write, read, strobes, PSLVERR, wait states");
  endtask

  task automatic test_jtag();
    logic [ 31:0] captured;
    logic [159:0] out;
    jtag.ir_len = 4;
    jtag.reset_trst();
    jtag.ir_scan(32'h1, captured);
    check(captured[3:0] == 4'b0001, "jtag capture-IR 0001");
    jtag.dr_scan('0, 32, out);
    check(out[31:0] == 32'h0A91_C0DF, "jtag IDCODE after TRST");
    jtag.ir_scan(32'h8, captured);
    jtag.dr_scan(160'hA5_1234_5678, 40, out);
    jtag.dr_scan('0, 40, out);
    check(out[39:0] == 40'hA5_1234_5678, "jtag 40-bit DR write and readback");
    jtag.ir_scan(32'hF, captured);
    jtag.dr_scan(160'b1011, 4, out);
    check(out[3:0] == 4'b0110, "jtag bypass delays by one bit");
    jtag.reset_tms();
    jtag.dr_scan('0, 32, out);
    check(out[31:0] == 32'h0A91_C0DF && jtag.tdo_en_errors == 0, "jtag TMS reset selects IDCODE");
  endtask

  // March C- with one stuck-at, every fail predicted
  task automatic test_march_stuck();
    aq_ref_model model = small_model();
    insn_word_t code[$];
    fault_t f;
    march_c_minus(code, small_region());
    load(model, code);
    check(model.check(), "reference checker accepts March C-");
    model.expand();
    check(model.rw_ops == 10 * 128, "March C- expands to 10N operations");
    check(model.bound == 6 + 1 + 10 * 128, "March C- bound is 10N plus 7 instructions");
    configure_array(model);
    array.clear_faults();
    array.clear_memory();
    f = empty_fault();
    f.cls = FLT_SAF;
    f.bank = 1;
    f.prow = 3;
    f.pcol = 5;
    f.bit_index = 7;
    f.value = 0;
    array.add_fault(f);
    begin_run(model, 0);
    drive_stream(model);
    check(array.errors == 0, "clean driver stream raises no timing error");
    check(board.errors == 0 && board.stream_complete(), "stream matches the reference");
    check(
        board.records.size() == 2 && board.records[0].mask == (DATA_W'(1) << 7) &&
          board.records[0].bank == 1 && board.records[0].row == 3 && board.records[0].col == 5,
        "stuck-at-0 gives two r1 fails at its address");
  endtask

  // Each fault class under its detecting march
  task automatic test_fault_class(fault_class_e cls, int which, bit expect_fail);
    aq_ref_model model = small_model();
    insn_word_t code[$];
    aq_rand rng = new(100 + cls);
    fault_t f;
    case (which)
      1: march_raw1(code, small_region());
      2: march_b(code, small_region());
      default: march_c_minus(code, small_region());
    endcase
    load(model, code);
    void'(model.check());
    model.expand();
    configure_array(model);
    array.clear_faults();
    array.clear_memory();
    f = random_fault(rng, cls, 2, 8, 8, DATA_W, 1);
    f.care = 4'h0;

    // Give a dynamic fault a write as its first operation under March RAW1
    // A dynamic fault may be opened by a read or by a write, but March RAW1 reads a word back to
    // back only right after writing it, so it detects only the write-opened ones.
    if (which == 1) f.first_op = 1;
    array.add_fault(f);
    begin_run(model, 0);
    drive_stream(model);
    check(array.errors == 0 && board.errors == 0 && ((board.records.size() > 0) == expect_fail),
          $sformatf("%s %s", describe(f), expect_fail ? "detected" : "not reported"));
  endtask

  // Timing rule violations must each be flagged once
  task automatic test_violations();
    int errors_before;
    array.start_test(0);
    array.errors = 0;
    array.quiet  = 1;
    board.active = 0;
    open_run();
    repeat (array.t_rp) tick();

    row_command(ROW_ACT, 0, 1);
    drv_act[0] = now;
    errors_before = array.errors;
    column_command(1, 0, 0, '0, 0);
    check(array.errors == errors_before + 1, "tRCD violation flagged");
    errors_before = array.errors;
    row_command(ROW_PRE, 0, 0);
    check(array.errors >= errors_before + 1, "tRAS or tWR violation flagged");
    errors_before = array.errors;
    row_command(ROW_ACT, 0, 2);
    check(array.errors == errors_before + 1, "tRP violation flagged");
    repeat (8) tick();
    errors_before = array.errors;
    row_command(ROW_ACT, 0, 3);
    check(array.errors == errors_before + 1, "ACT to an open bank flagged");
    errors_before = array.errors;
    column_command(0, 1, 0, '0, 0);
    check(array.errors == errors_before + 1, "RD to a precharged bank flagged");
    errors_before = array.errors;
    col_tag = {GEN_W'(array.generation), 7'd99};
    col_valid = 1;
    col_write = 0;
    col_bank = 0;
    do tick(); while (!col_taken);
    col_valid = 0;
    check(array.errors == errors_before + 1, "wrong RD tag flagged");
    errors_before = array.errors;
    col_tag = {GEN_W'(array.generation + 1), TAG_W'(array.rd_issued)};
    col_valid = 1;
    do tick(); while (!col_taken);
    col_valid = 0;
    check(array.errors == errors_before + 1, "RD tag of another generation flagged");
    errors_before = array.errors;
    repeat (8) tick();
    row_command(ROW_REF, 0, 0);
    check(array.errors == errors_before + 1, "REF with a bank open flagged");
    repeat (20) tick();
    errors_before = array.errors;
    fork
      row_command(ROW_PRE, 0, 0);
      column_command(1, 0, 1, '0, 0);
    join
    check(array.errors >= errors_before + 1, "row and column to one bank in one cycle flagged");

    // Start a run five cycles after the last handshake, inside the start gap of tRFC alone
    array.start_test(0);
    repeat (4) tick();
    errors_before = array.errors;
    row_command(ROW_PREA, 0, 0);
    check(array.errors == errors_before + 1 && array.t_rfc > 5,
          "first command inside the start gap flagged");
    array.quiet  = 0;
    array.errors = 0;
    board.active = 1;
    repeat (20) tick();
    array.return_queue.delete();
  endtask

  // Refresh progress: two REFs without a column command between them, excused only by stalls
  // that use up the room of the interval (tREFI 40, so 22 cycles)
  task automatic refresh_interval(int stall_cycles, ref longint last_ref);
    wait_for(now + array.t_rfc);
    open_row(0, 1);
    wait_for(drv_act[0] + array.t_rcd);
    column_command(1, 0, 0, '0, 0);
    drv_wr[0] = now;
    wait_for(later(drv_act[0] + array.t_ras, drv_wr[0] + array.t_wr));
    row_command(ROW_PRE, 0, 0);
    drv_pre[0]  = now;
    drv_open[0] = 0;
    wait_for(last_ref + 42);
    row_command(ROW_REF, 0, 0);
    last_ref = now;
    array.lockstep_wait = stall_cycles > 0;
    repeat (stall_cycles) tick();
    array.lockstep_wait = 0;
    wait_for(last_ref + 42);
    row_command(ROW_REF, 0, 0);
    last_ref = now;
  endtask

  task automatic test_refresh_progress();
    int errors_before;
    longint last_ref;
    array.start_test(0);
    array.quiet = 1;
    board.active = 0;
    array.t_refi = 40;
    open_run();
    wait_for(now + array.t_rp);
    row_command(ROW_REF, 0, 0);
    last_ref = now;

    errors_before = array.errors;
    refresh_interval(0, last_ref);
    refresh_interval(30, last_ref);
    check(array.errors == errors_before + 1, "interval without a column command or a stall flagged");
    errors_before = array.errors;
    refresh_interval(10, last_ref);
    check(array.errors == errors_before && array.intervals_stalled == 1,
          "interval whose stalls use up the room excused");
    refresh_interval(0, last_ref);
    check(array.errors == errors_before + 1, "interval with stalls below the room flagged");
    check(array.intervals_checked == 8, "every interval after the first REF checked");

    wait_for(now + array.t_rfc);
    array.t_refi = 0;
    array.quiet  = 0;
    array.errors = 0;
    board.active = 1;
    repeat (20) tick();
  endtask

  // Timing changed between runs: an ACT that keeps the new tRP after the last run's PREA but not
  // the tRP in force at that PREA, and a first REF within tREFI of the start, must each be flagged
  task automatic test_held_timing();
    int errors_before;
    array.start_test(0);
    array.quiet = 1;
    board.active = 0;
    array.t_rp = 30;
    open_run();

    array.t_rp = 2;
    array.start_test(0);
    wait_for(now + array.start_gap_need() + 1);
    errors_before = array.errors;
    row_command(ROW_ACT, 0, 1);
    drv_act[0]  = now;
    drv_open[0] = 1;
    drv_row[0]  = 1;
    check(array.errors == errors_before + 1, "ACT inside the tRP in force at the last PREA flagged");

    wait_for(now + 30);
    row_command(ROW_PRE, 0, 0);
    drv_pre[0]  = now;
    drv_open[0] = 0;
    wait_for(now + 30);
    array.t_refi = 40;
    array.start_test(0);
    wait_for(now + 10);
    errors_before = array.errors;
    row_command(ROW_REF, 0, 0);
    check(array.errors == errors_before + 1, "first REF within tREFI of the start flagged");

    wait_for(now + array.t_rfc);
    array.t_refi = 0;
    array.quiet  = 0;
    array.errors = 0;
    board.active = 1;
    repeat (20) tick();
  endtask

  // Return faults against the comparator rules
  task automatic test_returns();
    aq_ref_model model = small_model();
    insn_word_t code[$];
    write_read(code, '{bank_lo: 0, bank_hi: 0, row_lo: 0, row_hi: 1, col_lo: 0, col_hi: 7},
               1);
    load(model, code);
    void'(model.check());
    model.expand();
    configure_array(model);
    array.clear_faults();

    array.parity_reads  = '{2};
    array.late_reads[5] = 4;
    begin_run(model, 0);
    drive_stream(model);
    check(board.parity_errors == 1 && board.errors == 0, "parity flip counted once");
    check(board.late == array.late_returns && board.late >= 1, "late return counted as late");
    check(board.records.size() == 0 && board.error == CERR_NONE, "late and parity give no fail");
    array.parity_reads.delete();
    array.late_reads.delete();

    array.drop_reads = '{3};
    begin_run(model, 0);
    drive_stream(model);
    check(board.error == CERR_TAG, "dropped return raises the tag error");
    check(board.spurious == array.returns - 3 - 1, "returns after the error are spurious");
    array.drop_reads.delete();

    array.hang_returns_from = 10;
    begin_run(model, 0);
    drive_stream(model);
    repeat (300) tick();
    check(board.error == CERR_READ_TIMEOUT, "return that never comes times out");
    array.hang_returns_from = -1;

    begin_run(model, 0);
    array.spurious_cycles = '{array.cycle + 5};
    repeat (20) tick();
    check(board.spurious == 1 && board.error == CERR_NONE,
          "return with no read outstanding is spurious");

    array.stale_reads = '{5};
    begin_run(model, 0);
    drive_stream(model);
    array.stale_reads.delete();
    check(array.held_returns.size() == 1, "return held past the end of its run");
    begin_run(model, 0);
    drive_stream(model);
    check(array.stale_returns == 1 && board.stale == 1 && board.spurious == 1 &&
            board.error == CERR_NONE && board.errors == 0 && board.records.size() == 0 &&
            array.stale_delivered_at - array.stale_match_issued_at <= array.rd_latency,
          "stale return under the issue bits of an outstanding read is spurious, not compared");
  endtask

  // Backpressure and a broken pair
  task automatic test_backpressure();
    aq_ref_model model = small_model();
    insn_word_t code[$];
    march_raw1(code, small_region());
    load(model, code);
    void'(model.check());
    model.expand();
    configure_array(model);
    array.clear_faults();
    array.row_ready_percent = 60;
    array.col_ready_percent = 70;
    array.break_pairs = 1;
    array.allow_pair_gap = 0;
    begin_run(model, 0);
    drive_stream(model);
    check(array.errors == 0 && board.errors == 0 && board.records.size() == 0,
          "March RAW1 under backpressure runs clean");
    check(array.broken_pairs == 1 && array.pairs == 4 * 128, $sformatf(
          "one broken pair among all pairs (%0d of %0d)", array.broken_pairs, array.pairs));
    array.row_ready_percent = 100;
    array.col_ready_percent = 100;
  endtask

  // Retention without activity
  task automatic test_retention();
    aq_ref_model model = small_model();
    insn_word_t code[$];
    fault_t f;
    write_read(code, '{bank_lo: 0, bank_hi: 0, row_lo: 0, row_hi: 1, col_lo: 0, col_hi: 7},
               1);
    load(model, code);
    void'(model.check());
    model.expand();
    configure_array(model);
    array.clear_faults();
    array.clear_memory();
    f = empty_fault();
    f.cls = FLT_RETENTION;
    f.prow = 1;
    f.pcol = 3;
    f.bit_index = 2;
    f.param = 50;
    array.add_fault(f);
    begin_run(model, 0);
    drive_stream(model);
    check(board.records.size() == 0, "leaky cell holds within its retention time");
    model.ops.delete();
    begin
      ref_op_t item = empty_op(OPK_READ);
      item.bank = 0;
      item.row = 1;
      item.col = 3;
      item.prow = 1;
      item.pcol = 3;
      item.data = '1;
      item.compare = 1;
      model.ops.push_back(item);
    end
    repeat (200) tick();
    begin_run(model, 0);
    drv_open[0] = 0;
    drive_stream(model);
    check(board.records.size() == 1 && board.records[0].mask == DATA_W'(4),
          "leaky cell fails after 200 idle cycles");
  endtask

  // Code properties of the brief's rules: columns distinct, odd and nonzero, every single error
  // corrected with the column of its bit, and double errors detected
  task automatic test_ecc_code();
    aq_rand rng = new(77);
    int bad_columns = 0;
    int bad_singles = 0;
    int bad_doubles = 0;
    for (int a = 0; a < CW_W; a++) begin
      if ($countones(code_column(a)) % 2 == 0) bad_columns++;
      for (int b = 0; b < a; b++) if (code_column(a) == code_column(b)) bad_columns++;
    end
    for (int trial = 0; trial < 40; trial++) begin
      logic [DATA_W-1:0] data;
      logic [CW_W-1:0] word;
      ecc_result_t result;
      for (int i = 0; i < DATA_W; i += 32) data[i+:32] = rng.next();
      word = ecc_codeword(data);
      result = ecc_decode(word);
      if (result.severity != SEV_NONE || result.syndrome != 0 || result.data != data) bad_singles++;
      for (int b = 0; b < CW_W; b++) begin
        logic [CW_W-1:0] flipped = word;
        flipped[b] = !flipped[b];
        result = ecc_decode(flipped);
        if (result.severity != SEV_CORRECTED || result.syndrome != code_column(b) ||
            result.data != data)
          bad_singles++;
        for (int c = 0; c < b; c += 5) begin
          logic [CW_W-1:0] twice = flipped;
          twice[c] = !twice[c];
          result = ecc_decode(twice);
          if (result.severity != SEV_UNCORRECTABLE || result.data != twice[DATA_W-1:0])
            bad_doubles++;
        end
      end
    end
    check(bad_columns == 0, "code columns distinct and of odd weight");
    check(bad_singles == 0, "codewords decode clean, single errors corrected with their column");
    check(bad_doubles == 0, "double errors uncorrectable, data returned as stored");
  endtask

  // Write-read run of one bank with ECC on or off
  task automatic ecc_run(bit ecc_on, output aq_ref_model model);
    insn_word_t code[$];
    model = small_model();
    model.cfg.ecc_on = ecc_on;
    march_c_minus(code, '{bank_lo: 0, bank_hi: 0, row_lo: 0, row_hi: 3, col_lo: 0, col_hi: 7});
    load(model, code);
    void'(model.check());
    model.expand();
    configure_array(model);
    col_bypass = !ecc_on;
    begin_run(model, 0);
    drive_stream(model);
    col_bypass = 1;
  endtask

  task automatic stuck(int prow, int pcol, int bit_index, bit value);
    fault_t f = empty_fault();
    f.cls = FLT_SAF;
    f.prow = prow;
    f.pcol = pcol;
    f.bit_index = bit_index;
    f.value = value;
    array.add_fault(f);
  endtask

  // One stuck cell in a data mat and one in a check mat, ECC on: events, no record
  // March C- reads each word twice as ones and three times as zeros, so the data cell fails twice
  // and the check cell three times, twice more when the check bit of all ones is 0.
  task automatic test_ecc_single();
    aq_ref_model model;
    logic [ECC_K-1:0] ones_check = ecc_encode('1);
    int expected_events = 2 + 3 + (ones_check[3] ? 0 : 2);
    int wrong = 0;
    array.clear_faults();
    array.clear_memory();
    stuck(1, 2, 5, 0);
    stuck(2, 6, DATA_W + 3, 1);
    ecc_run(1, model);
    foreach (board.syn_events[i]) begin
      syn_event_t e = board.syn_events[i];
      int expected_bit = (e.row == 1) ? 5 : DATA_W + 3;
      if (e.severity != SEV_CORRECTED || e.syndrome != code_column(expected_bit) ||
          !(e.row == 1 && e.col == 2 || e.row == 2 && e.col == 6))
        wrong++;
    end
    check(array.errors == 0 && board.errors == 0 && board.records.size() == 0,
          "ECC on corrects one stuck cell per word, no record");
    check(board.syn_events.size() == expected_events && wrong == 0 &&
            board.corrected == expected_events,
          $sformatf("CORRECTED events with the column of the stuck bit (%0d events)",
                    board.syn_events.size()));
  endtask

  // The same check-mat cell in bypass fails in its check bit, and a double fault is uncorrectable
  task automatic test_ecc_check_mat();
    aq_ref_model model;
    array.clear_faults();
    array.clear_memory();
    stuck(2, 6, DATA_W + 3, 1);
    ecc_run(0, model);
    check(board.errors == 0 && board.records.size() == 3 &&
            board.records[0].mask == (CW_W'(1) << (DATA_W + 3)) && board.records[0].popcount == 1 &&
            board.syn_events.size() == 0,
          "bypass compares the check mats, one record bit for the check cell");
    array.clear_faults();
    array.clear_memory();
    stuck(3, 1, 7, 0);
    stuck(3, 1, 9, 0);
    ecc_run(1, model);
    check(board.errors == 0 && board.uncorrectable == 2 && board.records.size() == 2 &&
            board.records[0].mask == CW_W'(12'h280) &&
            board.syn_events[0].severity == SEV_UNCORRECTABLE,
          $sformatf("two stuck cells of one word: %0d uncorrectable events and %0d records",
                    board.uncorrectable, board.records.size()));
  endtask

  // Byte and check parity errors, each counted once and carried by its event
  task automatic test_ecc_parity();
    aq_ref_model model;
    array.clear_faults();
    array.clear_memory();
    array.sense_flips = 1;
    array.parity_reads = '{3};
    array.check_parity_reads = '{3, 9};
    ecc_run(1, model);
    array.sense_flips = 0;
    array.parity_reads.delete();
    array.check_parity_reads.delete();
    check(board.errors == 0 && board.records.size() == 0 && board.parity_errors == 2 &&
            board.corrected == board.originals,
          $sformatf("every read corrected (%0d of %0d), two parity errors", board.corrected,
                    board.originals));
    check(board.syn_events[3].parity_err && board.syn_events[9].parity_err &&
            !board.syn_events[4].parity_err, "events carry the parity flag of their return");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    apb  = new(apb_bus);
    jtag = new(jtag_bus);
    array.reseed(seed);
    $display("selftest: seed %0d, %0d-bit words", seed, DATA_W);
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1;
    repeat (4) tick();

    $display("-- bus models");
    test_apb();
    test_jtag();

    $display("-- array model and scoreboard");
    test_march_stuck();
    test_violations();
    test_refresh_progress();
    test_held_timing();
    test_returns();
    test_backpressure();
    test_retention();

    $display("-- on-die ECC");
    test_ecc_code();
    test_ecc_single();
    test_ecc_check_mat();
    test_ecc_parity();

    $display("-- fault classes");
    test_fault_class(FLT_SAF, 0, 1);
    test_fault_class(FLT_TF, 0, 1);
    test_fault_class(FLT_CFIN, 0, 1);
    test_fault_class(FLT_CFID, 0, 1);
    test_fault_class(FLT_CFST, 0, 1);
    test_fault_class(FLT_DRDF, 1, 1);
    test_fault_class(FLT_DRDF, 0, 0);
    test_fault_class(FLT_DIRF, 1, 1);
    test_fault_class(FLT_INTERMITTENT, 0, 1);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "selftest failed");
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $display("selftest timed out");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
