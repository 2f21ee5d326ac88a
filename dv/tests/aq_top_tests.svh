// Top-level tests

// Small array used by most tests, two banks of 16 rows by 8 column words
function automatic region_t full_region();
  return
  '{
      bank_lo: 0,
      bank_hi: cfg.banks_m1,
      row_lo: 0,
      row_hi: (1 << cfg.row_bits) - 1,
      col_lo: 0,
      col_hi: (1 << cfg.col_bits) - 1
  }
  ;
endfunction

// A few single-cell and coupling faults, placed apart on every channel
task automatic inject_march_faults(int ch);
  fault_t f;
  int rows = 1 << cfg.row_bits;
  int cols = 1 << cfg.col_bits;

  f = empty_fault();
  f.cls = FLT_SAF;
  f.bank = ch % 2;
  f.prow = (3 + ch) % rows;
  f.pcol = (1 + ch) % cols;
  f.bit_index = (5 * ch + 3) % DATA_W;
  f.value = ch % 2;
  inject(ch, f);

  f = empty_fault();
  f.cls = FLT_TF;
  f.bank = (ch + 1) % 2;
  f.prow = (7 + ch) % rows;
  f.pcol = (4 + ch) % cols;
  f.bit_index = (7 * ch + 11) % DATA_W;
  f.victim_up = 1;
  inject(ch, f);

  f = empty_fault();
  f.cls = FLT_CFIN;
  f.bank = 0;
  f.prow = 10;
  f.pcol = 2;
  f.bit_index = (3 * ch) % DATA_W;
  f.agg_prow = 11;
  f.agg_pcol = 2;
  f.agg_bit = f.bit_index;
  f.agg_value = 1;
  inject(ch, f);
endtask

task automatic run_and_check(longint unsigned limit, bit histograms = 0);
  logic [31:0] status;
  wait_done(limit, status);
  if (!status[3]) fail($sformatf("TEST_DONE not set, STATUS %08h", status));
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    if (cfg.chan_enable[ch]) begin
      check_channel(ch);
      if (histograms) check_histograms(ch, cfg.banks_m1 + 1);
    end
  end
  check_gfail();
endtask

// Program load and readback by both ports
task automatic test_prog_load();
  insn_word_t readback[$];
  configure(default_cfg());
  code.delete();
  march_b(code, full_region());
  note("load by APB, read back by APB and by TAP");
  load_program(code);
  read_program(code.size(), readback);
  foreach (code[i]) if (readback[i] !== code[i]) fail($sformatf("APB readback of word %0d", i));
  read_program(code.size(), readback, 1);
  foreach (code[i]) if (readback[i] !== code[i]) fail($sformatf("TAP readback of word %0d", i));

  note("load by TAP, read back by APB");
  code.delete();
  march_c_minus(code, full_region());
  load_program(code, 1);
  read_program(code.size(), readback);
  foreach (code[i]) if (readback[i] !== code[i]) fail($sformatf("readback of TAP word %0d", i));

  note("run the TAP-loaded program");
  clear_arrays();
  start_test();
  run_and_check(200_000);
endtask

// Identification, reset values and the IDCODE
task automatic test_id_reset();
  logic [ 31:0] value;
  logic [ 31:0] captured;
  logic [159:0] shifted;
  note("access in the first cycle after the engine reset");
  rst_n = 0;
  repeat (4) @(posedge clk);
  fork
    begin
      @(posedge clk);
      #1;
      rst_n = 1;
    end
    reg_read(REG_ID, value);
  join
  expect_equal(value, {8'(BANKS), 8'(DATA_W), 8'(CHANNELS), BUILD_CODE}, "ID register");
  reg_read(REG_VERSION, value);
  expect_equal(value, 32'h0000_0101, "VERSION register");
  reg_read(REG_TIMING0, value);
  expect_equal(value, 32'h0204_0202, "TIMING0 reset value");
  reg_read(REG_READ, value);
  expect_equal(value, 32'h00FF_0008, "READ reset value");
  reg_read(REG_GEOMETRY, value);
  expect_equal(value, 32'(17) | (32'(6) << 8) | (32'(BANKS - 1) << 16), "GEOMETRY reset value");
  reg_read(REG_CHAN_ENABLE, value);
  expect_equal(value, 32'(CHANNELS == 32 ? '1 : (64'd1 << CHANNELS) - 1),
               "CHAN_ENABLE reset value");
  reg_read(16'h0002, value, 1);
  reg_write(REG_ID, 32'h0, 1);
  reg_write(REG_VERSION, 32'h0, 1);

  note("IDCODE after TRST and after the TMS reset");
  jtag.reset_trst();
  jtag.dr_scan('0, 32, shifted);
  expect_equal(shifted[31:0], IDCODE_DEFAULT, "IDCODE after TRST");
  jtag.ir_scan(TAP_STATUS, captured);
  expect_equal(captured[3:0], 4'b0001, "capture-IR");
  jtag.reset_tms();
  jtag.dr_scan('0, 32, shifted);
  expect_equal(shifted[31:0], IDCODE_DEFAULT, "IDCODE after TMS reset");
  tap_read(REG_ID, value);
  expect_equal(value, {8'(BANKS), 8'(DATA_W), 8'(CHANNELS), BUILD_CODE}, "ID by the TAP");
endtask

// March C- on one channel with injected faults
task automatic test_march_one();
  tb_cfg_t c = default_cfg();
  c.chan_enable = 1;
  configure(c);
  clear_arrays();
  inject_march_faults(0);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  run_and_check(200_000, 1);
  for (int ch = 1; ch < CHANNELS; ch++) begin
    longint unsigned commands;
    `AQ_GET(ch, commands, array.commands())
    if (commands != 0) fail($sformatf("disabled ch%0d issued %0d commands", ch, commands));
  end
endtask

// March C- on every channel, faults differ per channel, light backpressure
task automatic test_march_all();
  tb_cfg_t c = default_cfg();
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    inject_march_faults(ch);
    `AQ_ON_CHANNEL(ch, array.set_backpressure(90, 85))
  end
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  run_and_check(400_000, 1);
endtask

// Re-read classing
task automatic test_classing();
  tb_cfg_t c = default_cfg();
  fault_t  f;
  c.reread = 3;
  c.chan_enable = (CHANNELS > 2) ? 'b111 : '1;
  configure(c);
  clear_arrays();

  note("stuck-at on ch0, intermittent cell on ch1, paired read-write on ch2");
  f = empty_fault();
  f.cls = FLT_SAF;
  f.prow = 5;
  f.pcol = 3;
  f.bit_index = 9;
  f.value = 1;
  inject(0, f);
  f.cls   = FLT_INTERMITTENT;
  f.param = 2;
  inject(1, f);
  f.cls = FLT_SAF;
  inject(2, f);

  code.delete();
  element(code, full_region(), '{w0()});
  element(code, full_region(), '{r0(), w1()});
  element(code, full_region(), '{r1(), w0()});
  element(code, full_region(), '{r0(), linked(w1())});
  element(code, full_region(), '{r1()});
  finish(code);
  load_program(code);
  start_test();
  run_and_check(300_000);
endtask

// Dropped, late, never-returning and spurious returns on channel 0 while the others run
task automatic test_returns(int kind);
  tb_cfg_t c = default_cfg();
  c.rd_timeout = 64;
  configure(c);
  clear_arrays();
  case (kind)
    0: begin
      note("one dropped return");
      g_chan[0].array.drop_reads = '{100};
    end
    1: begin
      note("late returns inside the timeout, parity flips");
      g_chan[0].array.late_reads[50] = 10;
      g_chan[0].array.late_reads[300] = 40;
      g_chan[0].array.parity_reads = '{7, 8, 400};
    end
    2: begin
      note("returns stop for good");
      g_chan[0].array.hang_returns_from = 200;
    end
    default: begin
      note("spurious return before the first read");
      g_chan[0].array.spurious_cycles = '{cycle + 20};
    end
  endcase
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  begin
    logic [31:0] status;
    wait_done(300_000, status);
  end
  repeat (20) @(posedge clk);
  check_channel(0, (kind == 0 || kind == 2) ? int'(CH_ERROR) : int'(CH_DONE));
  for (int ch = 1; ch < CHANNELS; ch++) check_channel(ch);
endtask

// Retention pause with a leaky cell in the last row swept before it
task automatic test_retention(longint pause_cycles, int leak_cycles);
  tb_cfg_t c = default_cfg();
  fault_t  f;
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.pauses_expected = 1)
  f = empty_fault();
  f.cls = FLT_RETENTION;
  f.bank = cfg.banks_m1;
  f.prow = (1 << cfg.row_bits) - 1;
  f.pcol = (1 << cfg.col_bits) - 2;
  f.bit_index = 1;
  f.param = leak_cycles;
  inject(0, f);
  code.delete();
  retention(code, full_region(), 1, pause_cycles);
  load_program(code);
  start_test();
  run_and_check(pause_cycles + 200_000);
  begin
    sb_counts_t counts;
    counts = g_chan[0].board.counts();
    if ((pause_cycles > leak_cycles) != (counts.fail_words == 1))
      fail($sformatf("leaky cell: %0d fails after a pause of %0d", counts.fail_words, pause_cycles
           ));
  end
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.pauses_expected = 0)
endtask

// Every bit of every channel fails on every read
task automatic test_storm();
  tb_cfg_t c = default_cfg();
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.storm = 1)
  code.delete();
  write_read(code, full_region(), 0, 3);
  load_program(code);
  start_test();
  run_and_check(400_000, 1);
endtask

// Writes during the check and the test are refused by both ports
task automatic test_busy_lock();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  logic [31:0] error_bits;
  configure(c);
  clear_arrays();
  inject_march_faults(0);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();

  note("configuration and program writes while busy");
  reg_write(REG_TIMING0, 32'h0101_0101, 1);
  reg_write(REG_PROG_WDATA0, 32'hFFFF_FFFF, 1);
  reg_write(REG_CTRL, 32'h1, 1);
  tap_write(REG_READ, 32'h0000_0001, 1);
  tap_write(REG_PROG_WDATA3, 32'h0, 1);
  reg_read(REG_ERROR, error_bits);
  if (!error_bits[17] || !error_bits[18] || !error_bits[19])
    fail($sformatf("ERROR register %08h lacks the refusal bits", error_bits));
  reg_read(REG_TIMING0, value);
  expect_equal(value, 32'h0204_0202, "TIMING0 unchanged");
  run_and_check(300_000);
  reg_write(REG_CTRL, 32'h4);
  reg_read(REG_ERROR, error_bits);
  expect_equal(error_bits, 0, "ERROR after ERROR_CLEAR");
endtask

// TAP reset in mid-test leaves the test and its results intact
task automatic test_tap_reset();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  configure(c);
  clear_arrays();
  inject_march_faults(1 % CHANNELS);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  repeat (300) @(posedge clk);
  note("TRST with TCK stopped in mid-test");
  jtag.pulse_trst(3);
  jtag.reset_tms();
  tap_read(REG_STATUS, value);
  if (!value[2]) fail("engine not busy after the TAP reset");
  run_and_check(300_000);
endtask

// Engine reset alone in mid-traffic, then a clean test
task automatic test_engine_reset();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  int status;
  configure(c);
  clear_arrays();
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  repeat (400) @(posedge clk);
  note("rst_n in mid-traffic");
  #1;
  rst_n = 0;
  repeat (4) @(posedge clk);
  if (row_valid != 0 || col_valid != 0 || fuse_req || rep_shift) fail("outputs not idle in reset");
  fork
    begin
      int tap_status;
      logic [31:0] data;
      tap_access(1, REG_ID, 0, tap_status, data);
      expect_equal(tap_status, 2, "TAP status of an access made while clk is in reset");
      expect_equal(data, 0, "TAP data of an access made while clk is in reset");
    end
  join
  #1;
  rst_n = 1;
  reg_read(REG_STATUS, value);
  expect_equal(value, 0, "STATUS after reset");
  reg_read(REG_TIMING0, value);
  expect_equal(value, 32'h0204_0202, "TIMING0 after reset");
  repeat (20) @(posedge clk);
  note("a clean test after the reset");
  configure(c);
  clear_arrays();
  inject_march_faults(0);
  load_program(code);
  start_test();
  run_and_check(300_000);
endtask

// Abort in mid-element
task automatic test_abort();
  tb_cfg_t c = default_cfg();
  logic [31:0] status;
  configure(c);
  clear_arrays();
  code.delete();
  march_b(code, full_region());
  load_program(code);
  start_test();
  repeat (1500) @(posedge clk);
  note("ABORT");
  reg_write(REG_CTRL, 32'h2);
  wait_done(100_000, status);
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++) check_channel(ch, int'(CH_ABORTED));
endtask

// A hung channel is isolated while the others finish, then repair and fuse are refused
task automatic test_hung(bit lockstep);
  tb_cfg_t c = default_cfg();
  logic [31:0] status;
  c.lockstep   = lockstep;
  c.hang_limit = 300;
  configure(c);
  clear_arrays();
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  g_chan[CHANNELS-1].array.hang_col_from = g_chan[CHANNELS-1].array.cycle + 1000;
  wait_done(300_000, status);
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS - 1; ch++) check_channel(ch);
  check_channel(CHANNELS - 1, int'(CH_HUNG), 0);

  note("soft repair and fuse programming after the isolation");
  reg_write(REG_CTRL, 32'h8);
  wait_repair(status);
  expect_equal(status[11:8], REP_NOT_COMPLETE, "soft repair result");
  reg_write(REG_CTRL, 32'h10);
  wait_repair(status);
  expect_equal(status[11:8], REP_NOT_COMPLETE, "fuse programming result");
  expect_equal(fuse.writes, 0, "fuse words written");
  g_chan[CHANNELS-1].array.hang_col_from = -1;
endtask

task automatic wait_repair(output logic [31:0] status);
  longint started = cycle;
  do begin
    repeat (32) @(posedge clk);
    reg_read(REG_STATUS, status);
  end while (!status[5] && cycle - started < 200_000);
  if (!status[5]) fail("repair command did not end");
endtask

// OpenOCD drives the TAP over remote_bitbang
task automatic test_openocd();
  int status;
  int port;
  if (!$value$plusargs("port=%d", port)) port = 44853;
  configure(default_cfg());
  note($sformatf("remote_bitbang server on port %0d", port));
  jtag.serve_remote_bitbang(port, 240, status);
  if (status != 0) fail($sformatf("remote_bitbang server ended with %0d", status));
  note($sformatf("%0d remote commands served", jtag.remote_commands));
  if (jtag.remote_commands < 100) fail("OpenOCD sent almost nothing");

  // Read back by APB what OpenOCD loaded
  begin
    insn_word_t readback[$];
    read_program(2, readback);
    expect_equal(readback[0][127:96], 32'h8000_0000, "word 0 bits 127:96");
    expect_equal(readback[0][31:0], 32'h1111_1111, "word 0 bits 31:0");
    expect_equal(readback[1][127:96], 32'h8000_0001, "word 1 bits 127:96");
    expect_equal(readback[1][63:32], 32'h5555_5555, "word 1 bits 63:32");
  end
endtask

// Tiled Type-1 end to end on two banks of 16 rows by 8 column words
task automatic test_tiled();
  tb_cfg_t c = default_cfg();
  longint unsigned words;
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    inject_march_faults(ch);
    `AQ_ON_CHANNEL(ch, array.set_backpressure(95, 90))
  end
  code.delete();
  tiled_type1(code, full_region());
  load_program(code);
  start_test();
  run_and_check(4_000_000, 1);

  // Check the operation count against 194N
  words = longint'(cfg.banks_m1 + 1) * (64'd1 << cfg.row_bits) * (64'd1 << cfg.col_bits);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint unsigned columns;
    `AQ_GET(ch, columns, array.column_commands())
    note($sformatf("ch%0d: %0d column commands for N = %0d words", ch, columns, words));
    if (columns != 194 * words) fail($sformatf("ch%0d: %0d column commands, 194N is %0d", ch, columns, 194 * words));
  end
endtask

// Command rate of the tiled Type-1 test, 4,096 words per channel in two banks
task automatic test_rate(int latency, longint refresh);
  tb_cfg_t c = default_cfg();
  logic [31:0] status;
  longint unsigned words;
  longint started;
  longint report;
  c.row_bits = 5;
  c.col_bits = 6;
  c.banks_m1 = 1;
  c.rd_latency = latency;
  c.t_refi = refresh;
  configure(c);
  clear_arrays();

  code.delete();
  tiled_type1(code, full_region());
  load_program(code);
  start_test();

  // Wait for the end, noting channel 0's progress every 100,000 cycles
  started = cycle;
  report = 100_000;
  do begin
    repeat (64) @(posedge clk);
    reg_read(REG_STATUS, status);
    if (cycle - started >= report) begin
      longint unsigned columns;
      `AQ_GET(0, columns, array.column_commands())
      note($sformatf("%0d cycles, ch0 %0d of %0d column commands", cycle - started, columns,
                     194 * 4096));
      $fflush();
      report += 100_000;
    end
  end while (!status[3] && !status[4] && cycle - started < 20_000_000);
  if (!status[3] && !status[4]) fail("no end within 20,000,000 cycles");
  note($sformatf("ended after %0d cycles, STATUS %08h", cycle - started, status));
  words = 4096;
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint unsigned columns;
    longint first;
    longint last;
    sb_counts_t counts;
    `AQ_GET(ch, columns, array.column_commands())
    `AQ_GET(ch, first, array.first_command)
    `AQ_GET(ch, last, array.last_command)
    `AQ_GET(ch, counts, board.counts())
    if (counts.errors != 0) fail($sformatf("ch%0d: %0d stream mismatches", ch, counts.errors));
    $display(
        "RATE ch%0d latency %0d refresh %0d: %0d column commands in %0d cycles, %0.2f%% of slots, %0.2f%% of 194N",
        ch, latency, refresh, columns, last - first + 1,
        100.0 * real'(columns) / real'(last - first + 1),
        100.0 * real'(last - first + 1) / (194.0 * real'(words)));
    if (refresh == 0 && real'(last - first + 1) > 1.03 * 194.0 * real'(words))
      fail($sformatf("ch%0d: cycles beyond 3%% of 194N", ch));
  end
endtask

// March C- on every channel in lockstep, faults differ per channel, random backpressure
task automatic test_march_lockstep();
  tb_cfg_t c = default_cfg();
  c.lockstep = 1;
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    inject_march_faults(ch);
    `AQ_ON_CHANNEL(ch, array.set_backpressure(85, 80))
  end
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  run_and_check(400_000, 1);
endtask

// MD2 with re-read classing, a stuck-at and a dynamic read-destructive cell on every channel
task automatic test_md2_classing();
  tb_cfg_t c = default_cfg();
  fault_t f;
  int unclassed = 0;
  int classed = 0;
  c.reread = 3;
  configure(c);
  clear_arrays();

  note("stuck-at and dynamic read-destructive cells, random backpressure");
  for (int ch = 0; ch < CHANNELS; ch++) begin
    f = empty_fault();
    f.cls = FLT_SAF;
    f.bank = ch % 2;
    f.prow = 4 + ch;
    f.pcol = 2;
    f.bit_index = (9 + 5 * ch) % DATA_W;
    f.value = ch % 2;
    inject(ch, f);

    f = empty_fault();
    f.cls = FLT_DRDF;
    f.bank = (ch + 1) % 2;
    f.prow = 11 - ch;
    f.pcol = 5;
    f.bit_index = (20 + 3 * ch) % DATA_W;
    inject(ch, f);
    `AQ_ON_CHANNEL(ch, array.set_backpressure(85, 80))
  end

  code.delete();
  march_md2(code, full_region());
  load_program(code);
  start_test();
  run_and_check(600_000);

  // Check pairs and both classing paths
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint unsigned broken;
    int records;
    reg_read64(REG_CHAN_BASE + 16'(ch * CHAN_WINDOW) + CH_BROKEN_LO, broken);
    expect_equal(broken, 0, $sformatf("ch%0d broken pairs", ch));
    `AQ_GET(ch, broken, array.broken_pairs)
    expect_equal(broken, 0, $sformatf("ch%0d broken pairs seen by the array", ch));
    `AQ_GET(ch, records, board.record_count())
    for (int i = 0; i < records; i++) begin
      fail_record_t r;
      `AQ_GET(ch, r, board.record_at(i))
      if (r.fclass == CLS_UNCLASSED) unclassed++;
      else if (r.fclass == CLS_STABLE || r.fclass == CLS_INTERMITTENT) classed++;
      else fail($sformatf("ch%0d record %0d: class none with re-reads on", ch, i));
    end
  end
  note($sformatf("%0d unclassed and %0d classed records", unclassed, classed));
  if (unclassed == 0) fail("no failing read opened a pair");
  if (classed == 0) fail("no failing read was re-read");
endtask

// Analyzer window access
task automatic analyzer_read(int ch, logic [7:0] offset, output logic [31:0] value);
  reg_read(REG_ANA_BASE + 16'(ch * CHAN_WINDOW) + 16'(offset), value);
endtask

// Repair window access
task automatic repair_record(int ch, int bank, int spare, output logic [31:0] value);
  reg_write(REG_REPAIR_BASE + 16'h04, 32'(spare) | (32'(bank) << 8) | (32'(ch) << 16));
  reg_read(REG_REPAIR_BASE + 16'h08, value);
endtask

// A hung channel leaves its banks unanalyzed, so repair and fuse are refused
task automatic test_repair_refused();
  tb_cfg_t c = default_cfg();
  logic [31:0] status;
  logic [31:0] value;
  int unsigned fuse_reads_before;
  int unsigned fuse_writes_before;
  int unsigned shifts_before[CHANNELS];
  int unsigned updates_before[CHANNELS];
  int hung = 1 % CHANNELS;
  c.hang_limit = 300;
  configure(c);
  clear_arrays();
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  g_chan[1%CHANNELS].array.hang_col_from = g_chan[1%CHANNELS].array.cycle + 1500;
  wait_done(300_000, status);
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    if (ch == hung) check_channel(ch, int'(CH_HUNG), 0);
    else check_channel(ch);
  end

  note("analyzer verdicts after the isolation");
  for (int ch = 0; ch < CHANNELS; ch++) begin
    analyzer_read(ch, 8'h04, value);
    for (int bank = 0; bank <= cfg.banks_m1; bank++) begin
      logic [3:0] verdict = value[4*bank+:4];
      logic [3:0] expected = (ch == hung) ? {2'b00, VERDICT_NOT_ANALYZED} :
          {2'b01, VERDICT_REPAIRABLE};
      if (verdict[2:0] !== expected[2:0])
        fail($sformatf(
             "ch%0d bank %0d verdict %03b, expected %03b", ch, bank, verdict[2:0], expected[2:0]));
    end
    analyzer_read(ch, 8'h00, value);
    if (value[2] != (ch != hung))
      fail($sformatf("ch%0d analyzer STATUS %08h, complete bit wrong", ch, value));
  end

  // Count the accesses of the repair commands alone, after the fuse load at reset
  fuse_reads_before = fuse.reads;
  fuse_writes_before = fuse.writes;
  for (int ch = 0; ch < CHANNELS; ch++) begin
    `AQ_GET(ch, shifts_before[ch], chain.shifts)
    `AQ_GET(ch, updates_before[ch], chain.updates)
  end

  note("soft repair");
  reg_write(REG_CTRL, 32'h8);
  wait_repair(status);
  expect_equal(status[11:8], REP_NOT_COMPLETE, "soft repair result");
  reg_read(REG_REPAIR_BASE, value);
  expect_equal(value[3:0], REP_NOT_COMPLETE, "REP_STATUS error after soft repair");
  expect_equal(value[6], 0, "REP_STATUS LAST_FUSE after soft repair");
  reg_read(REG_ERROR, value);
  if (!value[21]) fail($sformatf("ERROR %08h lacks REPAIR_ERROR", value));

  note("fuse programming");
  reg_write(REG_CTRL, 32'h10);
  wait_repair(status);
  expect_equal(status[11:8], REP_NOT_COMPLETE, "fuse programming result");
  reg_read(REG_REPAIR_BASE, value);
  expect_equal(value[3:0], REP_NOT_COMPLETE, "REP_STATUS error after fuse programming");
  expect_equal(value[6], 1, "REP_STATUS LAST_FUSE after fuse programming");
  reg_read(REG_REPAIR_BASE + 16'h10, value);
  expect_equal(value[15:0], 0, "REP_FUSE_WORDS");
  expect_equal(fuse.writes - fuse_writes_before, 0, "fuse words written");
  expect_equal(fuse.reads - fuse_reads_before, 0, "fuse words read");

  // Check that nothing reached the chains or the records
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int unsigned shifts;
    int unsigned updates;
    `AQ_GET(ch, shifts, chain.shifts)
    `AQ_GET(ch, updates, chain.updates)
    expect_equal(shifts - shifts_before[ch], 0, $sformatf("ch%0d chain shifts", ch));
    expect_equal(updates - updates_before[ch], 0, $sformatf("ch%0d chain updates", ch));
    for (int bank = 0; bank <= cfg.banks_m1; bank++) begin
      for (int spare = 0; spare < SPARES; spare++) begin
        repair_record(ch, bank, spare, value);
        expect_equal(value, 0, $sformatf("ch%0d bank %0d spare %0d record", ch, bank, spare));
      end
    end
  end
  g_chan[1%CHANNELS].array.hang_col_from = -1;
endtask

// Whether a list holds a value
function automatic bit holds(int values[$], int value);
  foreach (values[i]) if (values[i] == value) return 1;
  return 0;
endfunction

// Smallest number of spare rows and columns that covers every failing word
function automatic int minimum_cover(int fail_rows[$], int fail_cols[$]);
  int rows[$];
  int cols[$];
  int best = -1;
  foreach (fail_rows[i]) if (!holds(rows, fail_rows[i])) rows.push_back(fail_rows[i]);
  foreach (fail_cols[i]) if (!holds(cols, fail_cols[i])) cols.push_back(fail_cols[i]);
  for (int row_set = 0; row_set < (1 << rows.size()); row_set++) begin
    for (int col_set = 0; col_set < (1 << cols.size()); col_set++) begin
      int row_count = $countones(row_set);
      int col_count = $countones(col_set);
      bit covered = 1;
      if (row_count > SPARE_ROWS || col_count > SPARE_COLS) continue;
      if (best >= 0 && row_count + col_count >= best) continue;
      foreach (fail_rows[i]) begin
        int r_index = -1;
        int c_index = -1;
        foreach (rows[k]) if (rows[k] == fail_rows[i]) r_index = k;
        foreach (cols[k]) if (cols[k] == fail_cols[i]) c_index = k;
        if (!row_set[r_index] && !col_set[c_index]) covered = 0;
      end
      if (covered) best = row_count + col_count;
    end
  end
  return best;
endfunction

// Repairable faults in one bank, analyzer allocation and soft repair into the chains
task automatic test_repairable();
  tb_cfg_t c = default_cfg();
  fault_t f;
  logic [31:0] status;
  logic [31:0] value;
  int faulty_bank = 1;
  int word_line = 7;
  int cells[4][2] = '{'{2, 1}, '{9, 1}, '{12, 1}, '{5, 6}};
  int fail_rows[$];
  int fail_cols[$];
  int records;
  int minimum;
  int alloc_rows[$];
  int alloc_cols[$];
  int unsigned shifts_before[CHANNELS];
  int unsigned updates_before[CHANNELS];
  configure(c);
  clear_arrays();

  note("four single cells and a word-line short in bank 1 of ch0");
  foreach (cells[i]) begin
    f = empty_fault();
    f.cls = FLT_SAF;
    f.bank = faulty_bank;
    f.prow = cells[i][0];
    f.pcol = cells[i][1];
    f.bit_index = (7 * i + 3) % DATA_W;
    f.value = i % 2;
    inject(0, f);
  end
  for (int col = 0; col < (1 << cfg.col_bits); col++) begin
    f = empty_fault();
    f.cls = FLT_SAF;
    f.bank = faulty_bank;
    f.prow = word_line;
    f.pcol = col;
    f.bit_index = (5 * col + 1) % DATA_W;
    f.value = col % 2;
    inject(0, f);
  end

  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  run_and_check(300_000);

  // Collect the predicted failing words
  records = g_chan[0].board.record_count();
  for (int i = 0; i < records; i++) begin
    fail_record_t r = g_chan[0].board.record_at(i);
    if (r.bank != faulty_bank) fail($sformatf("predicted fail in bank %0d", r.bank));
    fail_rows.push_back(r.row);
    fail_cols.push_back(r.col);
  end
  minimum = minimum_cover(fail_rows, fail_cols);
  note($sformatf("%0d predicted records, minimum cover %0d spares", records, minimum));
  if (minimum < 0) fail("the predicted fails have no cover");

  note("analyzer window");
  for (int ch = 0; ch < CHANNELS; ch++) begin
    analyzer_read(ch, 8'h00, value);
    if (!value[0] || !value[2]) fail($sformatf("ch%0d analyzer STATUS %08h", ch, value));
    analyzer_read(ch, 8'h04, value);
    for (int bank = 0; bank <= cfg.banks_m1; bank++)
    if (value[4*bank+:3] !== {1'b1, VERDICT_REPAIRABLE})
      fail($sformatf("ch%0d bank %0d verdict %03b", ch, bank, value[4*bank+:3]));
    analyzer_read(ch, 8'h0C, value);
    expect_equal(value, 0, $sformatf("ch%0d EARLY", ch));
    analyzer_read(ch, 8'h54, value);
    expect_equal(value, 0, $sformatf("ch%0d analyzer DROPPED", ch));
    analyzer_read(ch, 8'h50, value);
    expect_equal(value, (ch == 0) ? records : 0, $sformatf("ch%0d analyzer ANALYZED", ch));
    for (int bank = 0; bank <= cfg.banks_m1; bank++) begin
      if (ch == 0 && bank == faulty_bank) continue;
      reg_write(REG_ANA_BASE + 16'(ch * CHAN_WINDOW) + 16'h10, 32'(bank));
      analyzer_read(ch, 8'h14, value);
      expect_equal(value, 0, $sformatf("ch%0d bank %0d ALLOC_COUNT", ch, bank));
    end
  end

  // Check the allocation of the faulty bank as a cover
  reg_write(REG_ANA_BASE + 16'h10, 32'(faulty_bank));
  analyzer_read(0, 8'h14, value);
  for (int i = 0; i < int'(value[3:0]); i++) begin
    logic [31:0] address;
    analyzer_read(0, 8'h20 + 8'(4 * i), address);
    if (holds(alloc_rows, int'(address))) fail($sformatf("row %0d allocated twice", address));
    alloc_rows.push_back(int'(address));
  end
  for (int i = 0; i < int'(value[10:8]); i++) begin
    logic [31:0] address;
    analyzer_read(0, 8'h40 + 8'(4 * i), address);
    if (holds(alloc_cols, int'(address))) fail($sformatf("column %0d allocated twice", address));
    alloc_cols.push_back(int'(address));
  end
  note($sformatf("allocation: rows %p, columns %p", alloc_rows, alloc_cols));
  if (alloc_rows.size() > SPARE_ROWS || alloc_cols.size() > SPARE_COLS)
    fail("allocation exceeds the spares");
  foreach (fail_rows[i])
    if (!holds(alloc_rows, fail_rows[i]) && !holds(alloc_cols, fail_cols[i]))
      fail($sformatf("fail at row %0d column %0d not covered", fail_rows[i], fail_cols[i]));
  expect_equal(alloc_rows.size() + alloc_cols.size(), minimum, "spares allocated");

  // Count the chain traffic of the soft repair alone, after the fuse load at reset
  for (int ch = 0; ch < CHANNELS; ch++) begin
    `AQ_GET(ch, shifts_before[ch], chain.shifts)
    `AQ_GET(ch, updates_before[ch], chain.updates)
  end

  note("soft repair");
  reg_write(REG_CTRL, 32'h8);
  wait_repair(status);
  expect_equal(status[11:8], REP_OK, "soft repair result");
  reg_read(REG_REPAIR_BASE, value);
  expect_equal(value[3:0], REP_OK, "REP_STATUS error");
  if (!value[7]) fail($sformatf("REP_STATUS %08h lacks MERGED", value));

  // Compare every chain with the merged records
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int unsigned shifts;
    int unsigned updates;
    int unsigned errors;
    logic [REP_CHAIN_LEN-1:0] held;
    logic [REP_CHAIN_LEN-1:0] active;
    `AQ_GET(ch, shifts, chain.shifts)
    `AQ_GET(ch, updates, chain.updates)
    `AQ_GET(ch, errors, chain.errors)
    `AQ_GET(ch, held, chain.chain)
    `AQ_GET(ch, active, chain.active)
    expect_equal(shifts - shifts_before[ch], 2 * REP_CHAIN_LEN, $sformatf("ch%0d chain shifts", ch));
    expect_equal(updates - updates_before[ch], 1, $sformatf("ch%0d chain updates", ch));
    expect_equal(errors, 0, $sformatf("ch%0d chain protocol errors", ch));
    if (held !== active) fail($sformatf("ch%0d chain differs from its repair settings", ch));
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int spare = 0; spare < SPARES; spare++) begin
        rep_rec_t seen;
        rep_rec_t expected = '0;
        if (ch == 0 && bank == faulty_bank) begin
          if (spare < SPARE_ROWS && spare < alloc_rows.size())
            expected = '{valid: 1, retired: 0, addr: ROW_W'(alloc_rows[spare])};
          if (spare >= SPARE_ROWS && spare - SPARE_ROWS < alloc_cols.size())
            expected = '{valid: 1, retired: 0, addr: ROW_W'(alloc_cols[spare-SPARE_ROWS])};
        end
        `AQ_GET(ch, seen, chain.record(bank, spare))
        if (seen !== expected)
          fail($sformatf(
               "ch%0d bank %0d spare %0d chain record %h, expected %h",
               ch,
               bank,
               spare,
               seen,
               expected
               ));
        if (bank <= cfg.banks_m1) begin
          repair_record(ch, bank, spare, value);
          expect_equal(value, 32'(expected), $sformatf(
                       "ch%0d bank %0d spare %0d REP_REC_DATA", ch, bank, spare));
        end
      end
    end
  end
endtask

// Copy the DRAM timing into the reference model, which checks the refresh interval
function automatic void reference_timing(tb_cfg_t c);
  reference.cfg.t_refi = c.t_refi;
  reference.cfg.t_rfc = c.t_rfc;
  reference.cfg.t_rp = c.t_rp;
  reference.cfg.t_ras = c.t_ras;
  reference.cfg.t_wr = c.t_wr;
  reference.cfg.t_rcd = c.t_rcd;
endfunction

// Least refresh interval the checker accepts
function automatic longint least_refresh(tb_cfg_t c);
  int longest = (c.t_ras > c.t_wr) ? c.t_ras : c.t_wr;
  return longint'(c.t_rfc + c.t_rp + longest + c.t_rcd + 16);
endfunction

// Refresh interval one below the least accepted value is refused, the least one still makes
// progress: the array model requires a column command between every two REFs while work remains
task automatic test_refresh_min();
  tb_cfg_t c = default_cfg();
  logic [31:0] status;
  logic [31:0] value;
  c.t_rcd = 3;
  c.t_rp = 3;
  c.t_ras = 7;
  c.t_wr = 5;
  c.t_rfc = 12;
  c.t_refi = least_refresh(c) - 1;
  configure(c);
  reference_timing(c);
  clear_arrays();
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);

  note($sformatf("tREFI %0d, one below the least accepted value", c.t_refi));
  start_test(0);
  wait_done(10_000, status);
  if (!status[4] || status[3]) fail($sformatf("STATUS %08h, expected CHECK_FAIL alone", status));
  reg_read(REG_ERROR, value);
  expect_equal(value[3:0], CHK_REFRESH, "ERROR.CHK_ERR");
  expect_equal(value[3:0], reference.chk_err, "ERROR.CHK_ERR against the reference");
  expect_equal(value[12:4], 0, "ERROR.CHK_PC");
  expect_equal(value[16], 1, "ERROR.CHECK_FAIL");
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint unsigned commands;
    `AQ_GET(ch, commands, array.commands())
    expect_equal(commands, 0, $sformatf("ch%0d commands of a refused test", ch));
  end
  reg_write(REG_CTRL, 32'h4);

  note($sformatf("tREFI %0d, the least accepted value", least_refresh(c)));
  c.t_refi = least_refresh(c);
  configure(c);
  reference_timing(c);
  clear_arrays();
  inject_march_faults(0);
  load_program(code);
  start_test();
  run_and_check(600_000);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint unsigned refs;
    longint unsigned columns;
    longint first;
    longint last;
    `AQ_GET(ch, refs, array.refs)
    `AQ_GET(ch, columns, array.column_commands())
    `AQ_GET(ch, first, array.first_command)
    `AQ_GET(ch, last, array.last_command)
    note($sformatf("ch%0d: %0d REFs, %0d column commands in %0d cycles", ch, refs, columns,
                   last - first));
    if (refs == 0) fail($sformatf("ch%0d issued no REF", ch));
  end
endtask

// Pauses with re-reads owed just before them and a refresh owed at their end
task automatic test_pause_refresh();
  tb_cfg_t c = default_cfg();
  fault_t f;
  region_t region;
  c.reread = 3;
  c.t_refi = 200;
  configure(c);
  reference_timing(c);
  clear_arrays();
  region = full_region();

  note("stuck-at-1 cell in the last word read before the first pause, on every channel");
  for (int ch = 0; ch < CHANNELS; ch++) begin
    f = empty_fault();
    f.cls = FLT_SAF;
    f.bank = cfg.banks_m1;
    f.prow = (1 << cfg.row_bits) - 1;
    f.pcol = (1 << cfg.col_bits) - 1;
    f.bit_index = (3 * ch + 2) % DATA_W;
    f.value = 1;
    inject(ch, f);
    `AQ_ON_CHANNEL(ch, array.pauses_expected = 1)
    if (ch % 2 == 1) `AQ_ON_CHANNEL(ch, array.set_backpressure(90, 85))
  end

  note("pauses of 700 and 1 cycles, tREFI 200");
  code.delete();
  element(code, region, '{w0()});
  element(code, region, '{r0()});
  pause(code, 700);
  element(code, region, '{r0(), w1()});
  pause(code, 1);
  element(code, region, '{r1()});
  finish(code);
  load_program(code);
  start_test();
  run_and_check(400_000);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    sb_counts_t counts;
    `AQ_GET(ch, counts, board.counts())
    expect_equal(counts.fail_words, 2, $sformatf("ch%0d failing words", ch));
    expect_equal(counts.reread_issues, 2 * c.reread, $sformatf("ch%0d re-reads issued", ch));
    `AQ_ON_CHANNEL(ch, array.pauses_expected = 0)
  end
endtask

// Poll STATUS until the test has ended and the engine is idle, as fast as the bus allows
task automatic wait_idle(longint unsigned limit_cycles);
  logic [31:0] status;
  longint started = cycle;
  do
    reg_read(REG_STATUS, status);
  while ((status[2] || !(status[3] || status[4])) && cycle - started < longint'(limit_cycles));
  if (status[2] || !(status[3] || status[4]))
    fail($sformatf("no idle end within %0d cycles, STATUS %08h", limit_cycles, status));
  note($sformatf("idle after %0d cycles, STATUS %08h", cycle - started, status));
endtask

// Every channel that ended by itself has closed its banks
task automatic expect_closed(int hung = -1);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int open;
    if (!cfg.chan_enable[ch] || ch == hung) continue;
    `AQ_GET(ch, open, array.open_banks())
    expect_equal(open, 0, $sformatf("ch%0d banks open at the end of the test", ch));
  end
endtask

// Port rules and the operation stream of the test that just ended, read from the models alone
task automatic expect_models_clean(string when);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int model_errors;
    sb_counts_t counts;
    `AQ_GET(ch, model_errors, array.errors)
    `AQ_GET(ch, counts, board.counts())
    expect_equal(model_errors, 0, $sformatf("ch%0d array port rule violations %s", ch, when));
    expect_equal(counts.errors, 0, $sformatf("ch%0d operation stream mismatches %s", ch, when));
  end
endtask

// A test started at once after the last one ended normally or by ABORT
task automatic test_back_to_back(bit abort_first);
  tb_cfg_t c = default_cfg();
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  if (abort_first) begin
    repeat (1500) @(posedge clk);
    note("ABORT");
    reg_write(REG_CTRL, 32'h2);
  end
  wait_idle(300_000);
  expect_closed();
  expect_models_clean("in the first test");

  note("second test at once");
  start_test();
  run_and_check(300_000, 1);
endtask

// Isolation with reads in flight: every RD accepted before it is compared, logged and analyzed
// before the analyzer is finalized, and the next test opens with a PREA on the isolated channel
task automatic test_isolate_in_flight();
  tb_cfg_t c = default_cfg();
  logic [31:0] status;
  logic [31:0] analyzed;
  logic [31:0] dropped;
  int hung = CHANNELS - 1;
  int records;
  int after_isolation = 0;
  longint last_column;
  c.rd_latency = 40;
  c.hang_limit = 8;
  configure(c);
  clear_arrays();
  `AQ_ON_CHANNEL(hung, array.storm = 1)
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();

  note($sformatf("ch%0d: every read fails, column lane refused from 700 cycles on, hang limit %0d, latency %0d",
                 hung, c.hang_limit, c.rd_latency));
  `AQ_ON_CHANNEL(hung, array.hang_col_from = cycle + 700)
  wait_done(300_000, status);
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++) if (ch != hung) check_channel(ch);
  check_channel(hung, int'(CH_HUNG));
  check_gfail();

  // Isolation cycle from the port: valid is last high L + 1 cycles after the blocked run began
  begin
    longint run_start;
    longint last_valid;
    `AQ_GET(hung, run_start, array.last_blocked_run_start)
    `AQ_GET(hung, last_valid, array.last_valid)
    note($sformatf("ch%0d: blocked from cycle %0d, last valid in cycle %0d", hung, run_start,
                   last_valid));
    expect_equal(last_valid - run_start, c.hang_limit + 1, $sformatf(
                 "ch%0d cycles from the first blocked cycle to the last valid one", hung));
  end

  // Returns after the isolation, counted from the last column handshake
  `AQ_GET(hung, last_column, array.last_command)
  `AQ_GET(hung, records, board.record_count())
  for (int i = 0; 1; i++) begin
    longint at;
    int size;
    `AQ_GET(hung, size, array.return_log.size())
    if (i >= size) break;
    `AQ_GET(hung, at, array.return_log[i].cycle)
    if (at > last_column + c.hang_limit + 1) after_isolation++;
  end
  note($sformatf("ch%0d: %0d returns after the isolation, %0d records", hung, after_isolation,
                 records));
  if (after_isolation == 0) fail("no read was in flight at the isolation");
  analyzer_read(hung, 8'h50, analyzed);
  analyzer_read(hung, 8'h54, dropped);
  expect_equal(analyzed + dropped, records, $sformatf("ch%0d analyzed plus dropped fails", hung));

  note("hang released, a new test at once");
  `AQ_ON_CHANNEL(hung, array.hang_col_from = -1)
  `AQ_ON_CHANNEL(hung, array.storm = 0)
  clear_arrays();
  start_test();
  run_and_check(300_000);
endtask

// Whether the must-repair analysis finds a bank unrepairable while the test runs
// Every entry is a distinct failing word. A row or column that needs a spare keeps needing one as
// other lines take spares, so the promotions do not depend on the order of the words.
function automatic bit found_unrepairable(int rows[$], int cols[$], int free_rows, int free_cols);
  int promoted_rows[$];
  int promoted_cols[$];
  int sparse = 0;
  bit changed;

  // Promote lines until none exceeds the spares left
  do begin
    changed = 0;
    foreach (rows[i]) begin
      int in_row = 0;
      int in_col = 0;
      if (holds(promoted_rows, rows[i]) || holds(promoted_cols, cols[i])) continue;
      foreach (rows[k]) begin
        if (holds(promoted_rows, rows[k]) || holds(promoted_cols, cols[k])) continue;
        if (rows[k] == rows[i]) in_row++;
        if (cols[k] == cols[i]) in_col++;
      end
      if (in_row > free_cols - promoted_cols.size()) begin
        if (promoted_rows.size() >= free_rows) return 1;
        promoted_rows.push_back(rows[i]);
        changed = 1;
      end else if (in_col > free_rows - promoted_rows.size()) begin
        if (promoted_cols.size() >= free_cols) return 1;
        promoted_cols.push_back(cols[i]);
        changed = 1;
      end
    end
  end while (changed);

  // Test the sparse faults against the bound
  foreach (rows[i]) if (!holds(promoted_rows, rows[i]) && !holds(promoted_cols, cols[i])) sparse++;
  return sparse > 2 * (free_rows - promoted_rows.size()) * (free_cols - promoted_cols.size());
endfunction

// Analyzed and dropped fails and early verdicts of an incomplete test, from the records in order
task automatic predict_analysis(int ch, output longint unsigned analyzed,
                                output longint unsigned dropped, output logic [BANKS-1:0] early);
  int rows[int][$];
  int cols[int][$];
  int records;
  analyzed = 0;
  dropped = 0;
  early = '0;
  `AQ_GET(ch, records, board.record_count())
  for (int i = 0; i < records; i++) begin
    fail_record_t r;
    bit known = 0;
    `AQ_GET(ch, r, board.record_at(i))
    if (early[r.bank]) begin
      dropped++;
      continue;
    end
    analyzed++;
    if (rows.exists(r.bank))
      foreach (rows[r.bank][k]) if (rows[r.bank][k] == r.row && cols[r.bank][k] == r.col) known = 1;
    if (known) continue;
    rows[r.bank].push_back(r.row);
    cols[r.bank].push_back(r.col);
    early[r.bank] = found_unrepairable(rows[r.bank], cols[r.bank],
                                       SPARE_ROWS - used_rows(ch, r.bank),
                                       SPARE_COLS - used_cols(ch, r.bank));
  end
endtask

// Failing reads in flight at an isolation return after the analyzer has emptied its FIFO, and
// every one of them must still be logged and analyzed before the engine is idle
task automatic test_isolate_in_flight_late();
  tb_cfg_t c = default_cfg();
  region_t region;
  logic [31:0] value;
  logic [BANKS-1:0] early;
  longint unsigned analyzed;
  longint unsigned dropped;
  longint unsigned count;
  longint started;
  longint drained;
  longint storm_from = -1;
  longint isolated;
  int hung = CHANNELS - 1;
  int words = (c.banks_m1 + 1) << (c.row_bits + c.col_bits);
  int early_records;
  int records;
  int late = 0;
  int owed;
  c.rd_latency = 63;
  c.hang_limit = 8;
  c.chan_enable = '0;
  c.chan_enable[hung] = 1;
  configure(c);
  clear_arrays();

  note($sformatf("ch%0d alone, latency %0d, hang limit %0d", hung, c.rd_latency, c.hang_limit));
  note("bank 1: five stuck-at-1 cells in each of rows 8 to 15, which take every spare row");
  for (int row = 8; row < 16; row++)
    for (int col = 0; col < 5; col++) stuck_cell(hung, 1, row, col, (row + 3 * col) % DATA_W, 1);

  // Write, read everything, then read rows 0 to 7 without a fault
  region = full_region();
  code.delete();
  element(code, region, '{w0()});
  element(code, region, '{r0()});
  region.row_hi = 7;
  element(code, region, '{r0()});
  finish(code);
  load_program(code);
  start_test();
  started = cycle;

  // Wait for the first return of the last element, then for the analyzer to empty
  do begin
    @(posedge clk);
    `AQ_GET(hung, count, array.returns)
  end while (count <= words && cycle - started < 100_000);
  if (count <= words) fail("the last element did not begin");
  do
    analyzer_read(hung, 8'h00, value);
  while (!(value[3] && value[15:8] == 0) && cycle - started < 100_000);
  if (!value[3] || value[15:8] != 0) fail($sformatf("analyzer not idle, STATUS %08h", value));
  drained = cycle;
  `AQ_GET(hung, early_records, board.record_count())
  expect_equal(early_records, 40, "records before the spell without fails");
  note($sformatf("analyzer empty in cycle %0d with %0d records", drained, early_records));

  // Fail every read from the next bank 1 row on, and refuse the column lane 24 cycles later
  do begin
    int size;
    int bank;
    int row;
    int col;
    longint issued;
    longint now;
    @(posedge clk);
    #1;
    `AQ_GET(hung, size, array.rd_log.size())
    `AQ_GET(hung, now, array.cycle)
    if (size > 0) begin
      `AQ_GET(hung, bank, array.rd_log[size-1].bank)
      `AQ_GET(hung, row, array.rd_log[size-1].row)
      `AQ_GET(hung, col, array.rd_log[size-1].col)
      `AQ_GET(hung, issued, array.rd_log[size-1].cycle)
      if (issued == now && bank == 0 && col == 7) begin
        if (row > 5) fail($sformatf("spell ended in row %0d, too late for the hang", row));
        storm_from = now + 1;
      end
    end
  end while (storm_from < 0 && cycle - started < 100_000);
  if (storm_from < 0) fail("no read of bank 0 column 7 after the spell");
  note($sformatf("ch%0d: every read fails from cycle %0d, column lane refused from cycle %0d",
                 hung, storm_from, storm_from + 24));
  `AQ_ON_CHANNEL(hung, array.storm_from = storm_from)
  `AQ_ON_CHANNEL(hung, array.hang_col_from = storm_from + 24)

  // Check that nothing is owed to the channel once the engine is idle
  wait_idle(100_000);
  `AQ_GET(hung, owed, array.return_queue.size())
  expect_equal(owed, 0, $sformatf("ch%0d returns still owed when the engine is idle", hung));

  // Find the isolation cycle at the port and count the failing returns after it
  begin
    longint run_start;
    `AQ_GET(hung, run_start, array.last_blocked_run_start)
    `AQ_GET(hung, isolated, array.last_valid)
    expect_equal(isolated - run_start, c.hang_limit + 1, $sformatf(
                 "ch%0d cycles from the first blocked cycle to the last valid one", hung));
  end
  `AQ_GET(hung, count, array.return_log.size())
  for (int i = 0; i < int'(count); i++) begin
    longint issued;
    longint returned;
    `AQ_GET(hung, issued, array.rd_log[i].cycle)
    `AQ_GET(hung, returned, array.return_log[i].cycle)
    if (issued >= storm_from && returned > isolated) late++;
  end
  `AQ_GET(hung, records, board.record_count())
  note($sformatf("ch%0d: isolated in cycle %0d, %0d failing returns after it, %0d records", hung,
                 isolated, late, records));
  if (late == 0) fail("no failing read returned after the isolation");
  expect_equal(records - early_records, late, "records of the failing returns after the isolation");

  // Compare the records and the logger counters
  repeat (20) @(posedge clk);
  check_channel(hung, int'(CH_HUNG));
  check_gfail();

  // Compare the analyzer with the must-repair model
  predict_analysis(hung, analyzed, dropped, early);
  note($sformatf("ch%0d: %0d fails analyzed, %0d dropped, early unrepairable banks %b expected",
                 hung, analyzed, dropped, early));
  if (!early[1]) fail("the failing returns after the isolation leave bank 1 repairable");
  analyzer_read(hung, 8'h00, value);
  expect_equal(value[0], 1, $sformatf("ch%0d analyzer final done", hung));
  expect_equal(value[2], 0, $sformatf("ch%0d analyzer complete bit", hung));
  analyzer_read(hung, 8'h50, value);
  expect_equal(value, analyzed, $sformatf("ch%0d analyzer ANALYZED", hung));
  analyzer_read(hung, 8'h54, value);
  expect_equal(value, dropped, $sformatf("ch%0d analyzer DROPPED", hung));
  analyzer_read(hung, 8'h0C, value);
  expect_equal(value, early, $sformatf("ch%0d analyzer EARLY", hung));
  for (int bank = 0; bank <= cfg.banks_m1; bank++) begin
    logic [2:0] verdict;
    read_verdict(hung, bank, verdict);
    expect_equal(verdict, early[bank] ? VERDICT_UNREPAIRABLE : VERDICT_NOT_ANALYZED, $sformatf(
                 "ch%0d bank %0d verdict", hung, bank));
  end

  note("hang released, a new test");
  clear_arrays();
  start_test();
  run_and_check(300_000);
endtask

// A read returns after its timeout, and a new test is started as soon as the engine is idle: no
// return of the first test may reach the second
task automatic test_timeout_then_start();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  int owed;
  c.rd_timeout = 64;
  c.chan_enable = 1;
  configure(c);
  clear_arrays();
  note("ch0 alone, read 20 returns 100 cycles late, rd_timeout 64");
  g_chan[0].array.late_reads[20] = 100;
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  wait_idle(300_000);
  reg_read(REG_CHAN_BASE + CH_STATUS, value);
  expect_equal(value[2:0], CH_ERROR, "ch0 state after the timeout");
  expect_equal(value[6:4], CERR_READ_TIMEOUT, "ch0 error after the timeout");
  `AQ_GET(0, owed, array.return_queue.size())
  expect_equal(owed, 0, "returns of the first test still owed at the new start");
  g_chan[0].array.late_reads.delete();

  note("second test at once");
  start_test();
  run_and_check(300_000);
endtask

task automatic run_core_test(string name, output bit found);
  found = 1;
  case (name)
    "prog_load": test_prog_load();
    "id_reset": test_id_reset();
    "march_one": test_march_one();
    "march_all": test_march_all();
    "classing": test_classing();
    "return_dropped": test_returns(0);
    "return_late": test_returns(1);
    "return_never": test_returns(2);
    "return_spurious": test_returns(3);
    "retention": test_retention(3000, 1500);
    "pause_wrap": test_retention(70_000, 60_000);
    "storm": test_storm();
    "busy_lock": test_busy_lock();
    "tap_reset": test_tap_reset();
    "engine_reset": test_engine_reset();
    "abort": test_abort();
    "hung_independent": test_hung(0);
    "hung_lockstep": test_hung(1);
    "openocd": test_openocd();
    "march_lockstep": test_march_lockstep();
    "tiled": test_tiled();
    "md2_classing": test_md2_classing();
    "repair_refused": test_repair_refused();
    "repairable": test_repairable();
    "rate_8": test_rate(8, 0);
    "rate_63": test_rate(63, 0);
    "rate_refresh": test_rate(8, 3900);
    "refresh_min": test_refresh_min();
    "pause_refresh": test_pause_refresh();
    "end_then_start": test_back_to_back(0);
    "abort_then_start": test_back_to_back(1);
    "isolate_in_flight": test_isolate_in_flight();
    "isolate_in_flight_late": test_isolate_in_flight_late();
    "timeout_then_start": test_timeout_then_start();
    "spare_crossing": test_spare_crossing();
    "lockstep_refresh": test_lockstep_refresh();
    "pause_twice": test_pause_twice();
    "abort_in_pause": test_abort_in_pause();
    "fuse_damaged_upper": test_fuse_damaged_upper();
    "fuse_load_mismatch": test_fuse_load_mismatch();
    "discarded_reads": test_discarded_reads();
    "region_dummy_rows": test_region_dummy_rows();
    "region_zigzag_pairs": test_region_zigzag_pairs();
    "region_zigzag_odd_start": test_region_zigzag_odd_start();
    "region_adjoining_pairs": test_region_adjoining_pairs();
    "region_zigzag_turn": test_region_zigzag_turn();
    "region_tiled_filter_empty": test_region_tiled_filter_empty();
    default: found = 0;
  endcase
endtask

// Failing words of a bank against the words the injected faults must fail
task automatic expect_cells(int ch, int bank, int want_rows[$], int want_cols[$]);
  int rows[$];
  int cols[$];
  bank_cells(ch, bank, rows, cols);
  expect_equal(rows.size(), want_rows.size(), $sformatf("ch%0d bank %0d failing words", ch, bank));
  foreach (want_rows[i]) begin
    bit found = 0;
    foreach (rows[k]) if (rows[k] == want_rows[i] && cols[k] == want_cols[i]) found = 1;
    if (!found)
      fail($sformatf("ch%0d bank %0d: word at row %0d column %0d does not fail", ch, bank,
                     want_rows[i], want_cols[i]));
  end
endtask

function automatic bit same_list(int a[$], int b[$]);
  if (a.size() != b.size()) return 0;
  foreach (a[i]) if (a[i] != b[i]) return 0;
  return 1;
endfunction

// Allocation of a bank against the one cover the fails allow
task automatic expect_allocation(int ch, int bank, int want_rows[$], int want_cols[$]);
  int key = bank_key(ch, bank);
  logic [2:0] verdict;
  read_verdict(ch, bank, verdict);
  expect_equal(verdict, {1'b1, VERDICT_REPAIRABLE}, $sformatf("ch%0d bank %0d verdict", ch, bank));
  if (!same_list(alloc_rows[key], want_rows) || !same_list(alloc_cols[key], want_cols))
    fail($sformatf("ch%0d bank %0d allocated rows %p columns %p, expected rows %p columns %p", ch,
                   bank, alloc_rows[key], alloc_cols[key], want_rows, want_cols));
endtask

// Records of a bank after a merge against the records worked out by the test
task automatic expect_bank_records(int ch, int bank, rep_rec_t want[SPARES]);
  for (int s = 0; s < SPARES; s++)
    if (expected_rec[ch][bank][s] !== want[s])
      fail($sformatf("ch%0d bank %0d spare %0d record %h, expected %h", ch, bank, s,
                     expected_rec[ch][bank][s], want[s]));
endtask

// Spare rows and columns that a retest must or must not reach
task automatic expect_spare_use(int ch, int bank, int serving[$], int silent[$]);
  longint unsigned hits;
  foreach (serving[i]) begin
    `AQ_GET(ch, hits, array.spare_hits[bank][serving[i]])
    if (hits == 0) fail($sformatf("ch%0d bank %0d spare %0d served no access", ch, bank, serving[i]));
  end
  foreach (silent[i]) begin
    `AQ_GET(ch, hits, array.spare_hits[bank][silent[i]])
    if (hits != 0)
      fail($sformatf("ch%0d bank %0d spare %0d served %0d accesses", ch, bank, silent[i], hits));
  end
endtask

// A bad cell on a spare row covered by a spare column, and bad crossing cells of a spare row and
// a spare column, covered by a new spare column and by a new spare row
task automatic test_spare_crossing();
  tb_cfg_t c = default_cfg();
  int bank = 1;
  int last = CHANNELS - 1;
  int col_spare0 = SPARE_ROWS;
  int col_spare1 = SPARE_ROWS + 1;
  rep_rec_t want[CHANNELS][SPARES];
  rep_rec_t retired_row5 = '{valid: 1, retired: 1, addr: 5};
  rep_rec_t retired_col3 = '{valid: 1, retired: 1, addr: 3};
  int none[$];
  prepare(c);

  note("every channel: word line at row 5 and bit line at column 3 of bank 1");
  for (int ch = 0; ch < CHANNELS; ch++) begin
    word_line(ch, bank, 5);
    column_line_fail(ch, bank, 3, 0, 15);
  end
  load_march(c.banks_m1);
  run_program();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int rows[$];
    int cols[$];
    for (int r = 0; r < 16; r++) begin
      rows.push_back(r);
      cols.push_back(3);
    end
    for (int col = 0; col < 8; col++) begin
      if (col == 3) continue;
      rows.push_back(5);
      cols.push_back(col);
    end
    expect_cells(ch, bank, rows, cols);
    expect_allocation(ch, bank, {5}, {3});
  end
  soft_repair();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    want[ch] = '{default: '0};
    want[ch][0] = record_of(5);
    want[ch][col_spare0] = record_of(3);
    expect_bank_records(ch, bank, want[ch]);
  end

  note("retest through spare row 0 and spare column 0");
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.clear_spare_hits())
  run_program();
  expect_no_fails("through the first spares");
  for (int ch = 0; ch < CHANNELS; ch++) expect_spare_use(ch, bank, {0, col_spare0}, {1, col_spare1});

  // Cell faults on the spares, placed so that exactly one cover is minimal on channels 0 to 2
  note("ch0: spare row 0 bad at column 6, main cell at row 9 column 6 bad");
  spare_stuck(0, bank, 0, -1, 5, 6, 4, 1);
  stuck_cell(0, bank, 9, 6, 7, 0);
  note("ch1: crossing of spare row 0 and spare column 0 bad, spare column 0 bad at row 10");
  spare_stuck(1, bank, 0, 0, 5, 3, 9, 1);
  spare_stuck(1, bank, -1, 0, 10, 3, 11, 0);
  note("ch2: crossing bad, spare row 0 bad at column 7");
  spare_stuck(2, bank, 0, 0, 5, 3, 2, 0);
  spare_stuck(2, bank, 0, -1, 5, 7, 5, 1);
  note($sformatf("ch%0d: crossing bad alone", last));
  spare_stuck(last, bank, 0, 0, 5, 3, 1, 1);
  run_program();

  expect_cells(0, bank, {5, 9}, {6, 6});
  expect_allocation(0, bank, none, {6});
  expect_cells(1, bank, {5, 10}, {3, 3});
  expect_allocation(1, bank, none, {3});
  expect_cells(2, bank, {5, 5}, {3, 7});
  expect_allocation(2, bank, {5}, none);
  expect_cells(last, bank, {5}, {3});
  for (int ch = 0; ch < CHANNELS; ch++) expect_cells(ch, 0, none, none);
  for (int ch = 3; ch < last; ch++) expect_cells(ch, bank, none, none);
  begin
    int key = bank_key(last, bank);
    if (!(same_list(alloc_rows[key], {5}) && alloc_cols[key].size() == 0) &&
        !(same_list(alloc_cols[key], {3}) && alloc_rows[key].size() == 0))
      fail($sformatf("ch%0d allocated rows %p columns %p, expected row 5 or column 3", last,
                     alloc_rows[key], alloc_cols[key]));
  end
  soft_repair();

  // A new column goes to the lowest free spare column, an address repaired again retires its spare
  want[0][col_spare1] = record_of(6);
  want[1][col_spare0] = retired_col3;
  want[1][col_spare1] = record_of(3);
  want[2][0] = retired_row5;
  want[2][1] = record_of(5);
  if (alloc_rows[bank_key(last, bank)].size() == 1) begin
    want[last][0] = retired_row5;
    want[last][1] = record_of(5);
  end else begin
    want[last][col_spare0] = retired_col3;
    want[last][col_spare1] = record_of(3);
  end
  for (int ch = 0; ch < CHANNELS; ch++) expect_bank_records(ch, bank, want[ch]);

  note("retest, the faulty words now sit on new crossings or spares");
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.clear_spare_hits())
  run_program();
  expect_no_fails("after the second repair");
  expect_spare_use(0, bank, {0, col_spare0, col_spare1}, {1});
  expect_spare_use(1, bank, {0, col_spare1}, {col_spare0, 1});
  expect_spare_use(2, bank, {1, col_spare0}, {0, col_spare1});
  for (int ch = 0; ch < CHANNELS; ch++) begin
    logic [2:0] verdict;
    read_verdict(ch, bank, verdict);
    expect_equal(verdict, {1'b1, VERDICT_REPAIRABLE}, $sformatf("ch%0d bank %0d retest verdict", ch,
                 bank));
  end
  fuse_program();
endtask

// March C- on every channel in lockstep with refresh at the least accepted interval, under
// random backpressure and then with one channel far slower than the others
task automatic test_lockstep_refresh();
  tb_cfg_t c = default_cfg();
  c.lockstep = 1;
  c.t_refi = least_refresh(c);

  for (int round = 0; round < 2; round++) begin
    configure(c);
    clear_arrays();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      inject_march_faults(ch);
      if (round == 0) `AQ_ON_CHANNEL(ch, array.set_backpressure(70 + 5 * (ch % 4), 60 + 10 * (ch % 4)))
      else if (ch == 0) `AQ_ON_CHANNEL(ch, array.set_backpressure(30, 25))
      else `AQ_ON_CHANNEL(ch, array.set_backpressure(100, 100))
    end
    note($sformatf("tREFI %0d, %s", c.t_refi, (round == 0) ?
                   "random backpressure on every channel" : "ch0 ready a quarter of the time"));
    code.delete();
    march_c_minus(code, full_region());
    load_program(code);
    start_test();
    run_and_check(1_000_000, 1);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      longint unsigned refs;
      longint unsigned columns;
      longint unsigned checked;
      longint unsigned stalled;
      longint first;
      longint last;
      `AQ_GET(ch, refs, array.refs)
      `AQ_GET(ch, columns, array.column_commands())
      `AQ_GET(ch, checked, array.intervals_checked)
      `AQ_GET(ch, stalled, array.intervals_stalled)
      `AQ_GET(ch, first, array.first_command)
      `AQ_GET(ch, last, array.last_command)
      note($sformatf(
           "ch%0d: %0d REFs, %0d column commands in %0d cycles, %0d refresh intervals checked for progress, %0d of them without a column command after stalls that used up the room",
           ch, refs, columns, last - first, checked, stalled));
      if (refs < 10) fail($sformatf("ch%0d issued %0d REFs, fewer than 10", ch, refs));
      expect_equal(checked, refs - 1, $sformatf("ch%0d refresh intervals checked", ch));
      `AQ_ON_CHANNEL(ch, array.set_backpressure(100, 100))
    end
  end
endtask

// Two pauses in a row twice, with re-reads owed before the first and a refresh owed after each
task automatic test_pause_twice();
  tb_cfg_t c = default_cfg();
  fault_t f;
  region_t region;
  c.reread = 2;
  c.t_refi = 200;
  configure(c);
  clear_arrays();
  region = full_region();

  note("stuck-at-0 cell in the last word read before the first pause, on every channel");
  for (int ch = 0; ch < CHANNELS; ch++) begin
    f = empty_fault();
    f.cls = FLT_SAF;
    f.bank = cfg.banks_m1;
    f.prow = (1 << cfg.row_bits) - 1;
    f.pcol = (1 << cfg.col_bits) - 1;
    f.bit_index = (5 * ch + 1) % DATA_W;
    f.value = 0;
    inject(ch, f);
    `AQ_ON_CHANNEL(ch, array.pauses_expected = 1)
    if (ch % 2 == 0) `AQ_ON_CHANNEL(ch, array.set_backpressure(85, 90))
  end

  note("pauses of 300 and 250 cycles, then of 1 and 1 cycle, tREFI 200");
  code.delete();
  element(code, region, '{w1()});
  element(code, region, '{r1()});
  pause(code, 300);
  pause(code, 250);
  element(code, region, '{r1(), w0()});
  pause(code, 1);
  pause(code, 1);
  element(code, region, '{r0()});
  finish(code);
  load_program(code);
  start_test();
  run_and_check(400_000);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    sb_counts_t counts;
    longint unsigned checked;
    longint unsigned refs;
    `AQ_GET(ch, counts, board.counts())
    `AQ_GET(ch, checked, board.pauses_checked)
    `AQ_GET(ch, refs, array.refs)
    expect_equal(counts.fail_words, 2, $sformatf("ch%0d failing words", ch));
    expect_equal(counts.reread_issues, 2 * c.reread, $sformatf("ch%0d re-reads issued", ch));
    expect_equal(checked, 4, $sformatf("ch%0d pauses with their own PREA and length", ch));
    if (refs < 2) fail($sformatf("ch%0d issued %0d REFs", ch, refs));
    `AQ_ON_CHANNEL(ch, array.pauses_expected = 0)
    `AQ_ON_CHANNEL(ch, array.set_backpressure(100, 100))
  end
endtask

// ABORT in the middle of a long pause ends the pause at once, then a new test runs
task automatic test_abort_in_pause();
  tb_cfg_t c = default_cfg();
  region_t region;
  longint pause_cycles = 200_000;
  longint aborted_at;
  longint ended_at;
  c.reread = 1;
  configure(c);
  clear_arrays();
  region = full_region();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    inject_march_faults(ch);
    `AQ_ON_CHANNEL(ch, array.pauses_expected = 1)
  end

  code.delete();
  element(code, region, '{w0()});
  element(code, region, '{r0(), w1()});
  pause(code, pause_cycles);
  element(code, region, '{r1()});
  finish(code);
  load_program(code);
  start_test();

  // Wait until every channel has issued its pause PREA
  for (int polls = 0; 1; polls++) begin
    int waiting = 0;
    repeat (32) @(posedge clk);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      longint prea;
      `AQ_GET(ch, prea, board.pause_prea)
      if (prea < 0) waiting++;
    end
    if (waiting == 0) break;
    if (polls > 2000) begin
      fail($sformatf("%0d channels never began the pause", waiting));
      break;
    end
  end
  repeat (500) @(posedge clk);
  note($sformatf("every channel in its pause of %0d cycles, ABORT", pause_cycles));
  reg_write(REG_CTRL, 32'h2);
  aborted_at = cycle;
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, board.abort_requested())
  wait_idle(20_000);
  ended_at = cycle;
  note($sformatf("idle %0d cycles after the ABORT", ended_at - aborted_at));
  if (ended_at - aborted_at > 2_000)
    fail($sformatf("the test ended %0d cycles after the ABORT, the pause was not cut short",
                   ended_at - aborted_at));
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint prea;
    longint last;
    check_channel(ch, int'(CH_ABORTED));
    `AQ_GET(ch, prea, board.pause_prea)
    `AQ_GET(ch, last, array.last_command)
    expect_equal(last, prea, $sformatf("ch%0d last command against its pause PREA", ch));
  end
  expect_closed();

  note("new test at once, March C-");
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.pauses_expected = 0)
  code.delete();
  march_c_minus(code, region);
  load_program(code);
  start_test();
  run_and_check(300_000);
endtask

// Fuse words with the valid bit and upper bits blown are damaged: no record, the spare counts as
// used, a merge passes it over and fuse programming neither writes nor reads it back
task automatic test_fuse_damaged_upper();
  tb_cfg_t c = default_cfg();
  int other = 1 % CHANNELS;
  logic [FUSE_DW-1:0] upper_row = 32'h0008_0000 | 32'h4_0000 | 32'd6;
  logic [FUSE_DW-1:0] upper_col = 32'h8000_0000 | 32'h4_0000 | 32'd4;
  logic [FUSE_DW-1:0] blank_valid = 32'h0000_0040;
  prepare(c);

  note("ch0 bank 1: spare row 0 and spare column 0 with bits 19 and 31 blown beside valid");
  preload_damaged(0, 1, 0, upper_row);
  preload_damaged(0, 1, SPARE_ROWS, upper_col);
  preload(0, 1, 1, record_of(12));
  note($sformatf("ch%0d bank 0: spare row 0 with valid clear and bit 6 blown", other));
  preload_damaged(other, 0, 0, blank_valid);
  reset_and_load(c);

  note("word line at row 6 and bit line at column 4 of ch0 bank 1, a cell under row 12");
  word_line(0, 1, 6);
  column_line_fail(0, 1, 4, 0, 15);
  for (int col = 0; col < 3; col++) spare_stuck(0, 1, 1, -1, 12, col, col + 3, col % 2);
  word_line(other, 0, 9);
  load_march(c.banks_m1);
  run_program();
  // Rows 6 and 12 and column 4 are must-repair lines, in an order the specification leaves open
  begin
    int key = bank_key(0, 1);
    int rows[$] = alloc_rows[key];
    rows.sort();
    if (!same_list(rows, {6, 12}) || !same_list(alloc_cols[key], {4}))
      fail($sformatf("ch0 bank 1 allocated rows %p columns %p, expected rows 6 and 12, column 4",
                     alloc_rows[key], alloc_cols[key]));
  end
  soft_repair();

  // The rows take spare rows 2 and 3 in allocation order, row 12 retires spare row 1, column 4
  // takes spare column 1, and row 9 of the other channel takes spare row 1
  begin
    rep_rec_t want[SPARES] = '{default: '0};
    int key = bank_key(0, 1);
    want[1] = '{valid: 1, retired: 1, addr: 12};
    foreach (alloc_rows[key][i]) if (i < 2) want[2+i] = record_of(alloc_rows[key][i]);
    want[SPARE_ROWS+1] = record_of(4);
    expect_bank_records(0, 1, want);
    want = '{default: '0};
    want[1] = record_of(9);
    expect_bank_records(other, 0, want);
  end

  note("retest, then fuse programming around the damaged words");
  `AQ_ON_CHANNEL(0, array.clear_spare_hits())
  run_program();
  expect_no_fails("after soft repair");
  expect_spare_use(0, 1, {2, 3, SPARE_ROWS + 1}, {0, 1, SPARE_ROWS});
  fuse_program();
  expect_equal(fuse.word(fuse_address(0, 1, 0)), upper_row, "damaged row word after programming");
  expect_equal(fuse.word(fuse_address(0, 1, SPARE_ROWS)), upper_col,
               "damaged column word after programming");
  expect_equal(fuse.word(fuse_address(other, 0, 0)), blank_valid,
               "damaged blank word after programming");

  note("engine reset, the records come back and the words stay damaged");
  reset_and_load(c);
  load_march(c.banks_m1);
  run_program();
  expect_no_fails("after the reset");
endtask

// A chain that miscompares during the fuse load is a repair error
task automatic test_fuse_load_mismatch();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  prepare(c);

  note("ch0 chain returns every bit inverted through an engine reset");
  g_chan[0].chain.corrupt = 1;
  engine_reset();
  expect_no_load_error("while the fuse load runs");
  reg_write(REG_IRQ_ENABLE, 32'h8);
  configure(c);
  load_result(value);
  g_chan[0].chain.corrupt = 0;
  expect_equal(value[3:0], REP_CHAIN_MISMATCH, "REP_STATUS.ERR of the fuse load");
  expect_equal(value[29], 0, "REP_STATUS.LOAD_FAIL after a miscompare");
  expect_load_error(REP_CHAIN_MISMATCH);

  note("a clean reset loads without error");
  reset_and_load(c);
  load_march(c.banks_m1);
  run_program();
endtask

// Reads left without a result by a read-timeout and by a tag error are counted in CH_DISCARDED
// The reads sweep without writes between them, so no write hold stops the reads that follow a
// lost return, and several reads and words in classing are left when the error comes.
task automatic test_discarded_reads();
  tb_cfg_t c = default_cfg();
  logic [31:0] status;
  region_t region;
  c.reread = 2;
  c.rd_timeout = 64;
  configure(c);
  clear_arrays();
  region = full_region();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  note("ch0 and ch1 fail every read, ch0 stops returning at read 120, ch1 drops return 150");
  `AQ_ON_CHANNEL(0, array.storm = 1)
  `AQ_ON_CHANNEL(0, array.hang_returns_from = 120)
  if (CHANNELS > 1) begin
    `AQ_ON_CHANNEL(1, array.storm = 1)
    `AQ_ON_CHANNEL(1, array.drop_reads = '{150})
  end
  code.delete();
  element(code, region, '{w0()});
  element(code, region, '{r0()});
  element(code, region, '{r0()}, 1);
  finish(code);
  load_program(code);

  for (int round = 0; round < 2; round++) begin
    start_test();
    wait_done(300_000, status);
    repeat (20) @(posedge clk);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      logic [31:0] value;
      longint unsigned expected;
      int in_flight;
      int in_classing;
      bit stopped = round == 0 && ch < 2;
      `AQ_GET(ch, expected, board.discarded())
      `AQ_GET(ch, in_flight, board.outstanding_at_error)
      `AQ_GET(ch, in_classing, board.classing_at_error)
      check_channel(ch, stopped ? int'(CH_ERROR) : int'(CH_DONE));
      reg_read(REG_CHAN_BASE + 16'(ch * CHAN_WINDOW) + 16'(CH_DISCARDED), value);
      expect_equal(value, expected, $sformatf("ch%0d CH_DISCARDED", ch));
      if (stopped) begin
        note($sformatf("ch%0d: %0d reads discarded, %0d reads outstanding and %0d words in classing at the error",
                       ch, expected, in_flight, in_classing));
        if (in_flight < 2 || in_classing == 0)
          fail($sformatf("ch%0d: the error left too little to discard", ch));
      end
    end
    note("second test, every return on time");
    for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.clear_return_faults())
  end
endtask

// Region shapes that the checker refuses

// Start a program that the checker must refuse with CHK_REGION at the given pc
task automatic expect_region_refused(int pc);
  expect_refused(CHK_REGION, pc);
endtask

// Start a program that the checker must refuse with the given code at the given pc
task automatic expect_refused(chk_err_e expected, int pc);
  logic [31:0] status;
  logic [31:0] value;
  chk_err_e error_code;
  load_program(code);
  start_test(0);
  wait_done(20_000, status);
  if (!status[4] || status[3]) fail($sformatf("STATUS %08h, expected CHECK_FAIL alone", status));
  reg_read(REG_ERROR, value);
  error_code = chk_err_e'({value[13], value[3:0]});
  note($sformatf("ERROR %08h: %s at pc %0d", value, error_code.name(), value[12:4]));
  expect_equal(error_code, expected, "ERROR.CHK_ERR");
  expect_equal(error_code, reference.chk_err, "ERROR.CHK_ERR against the reference");
  expect_equal(value[12:4], pc, "ERROR.CHK_PC");
  expect_equal(value[12:4], reference.chk_pc, "ERROR.CHK_PC against the reference");
  expect_equal(value[16], 1, "ERROR.CHECK_FAIL");
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint unsigned commands;
    `AQ_GET(ch, commands, array.commands())
    expect_equal(commands, 0, $sformatf("ch%0d commands of a refused test", ch));
  end
endtask

// Last word of the first element with an operation on the given target, or -1
function automatic int first_element_with(target_e target);
  int pc = 0;
  while (pc < code.size()) begin
    insn_elem_t header = insn_elem_t'(code[pc]);
    int words = 1;
    if (header.opcode == OPC_ELEM) begin
      words = 1 + int'(header.ext_words);
      for (int k = 0; k <= int'(header.ops_m1); k++) begin
        insn_ext_t ext = insn_ext_t'(code[pc+k/4]);
        uop_t op = (k < 4) ? header.ops[k] : ext.ops[k%4];
        if (op.target == target) return pc + words - 1;
      end
    end
    pc += words;
  end
  return -1;
endfunction

// Bit-line influence test over rows 2 to M - 1, refused at its first element with dummy reads
task automatic test_region_dummy_rows();
  region_t r;
  int refused;
  configure(default_cfg());
  clear_arrays();
  r = full_region();
  r.row_lo = 2;
  code.delete();
  bit_line(code, r);
  refused = first_element_with(TGT_DUMMY);
  note($sformatf("bit-line influence test from row 2, %0d words, dummy reads first at pc %0d",
                 code.size(), refused));
  if (refused < 0) fail("the program has no dummy read");
  expect_region_refused(refused);
endtask

// Resistive-open test over rows 0 to M - 2, refused at its first zigzag element
task automatic test_region_zigzag_pairs();
  region_t r;
  configure(default_cfg());
  clear_arrays();
  r = full_region();
  r.row_hi = r.row_hi - 1;
  code.delete();
  resistive_open(code, r);
  note($sformatf("resistive-open test over rows 0 to %0d", r.row_hi));
  expect_region_refused(2);
endtask

// Resistive-open test over rows 1 to M - 2, which the checker accepts, with a weak cell on the
// first row of the region: the first activation of each pass must still sense it wrongly
task automatic test_region_zigzag_odd_start();
  tb_cfg_t c;
  region_t r;
  int seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  c = topology_cfg(seed, 1);
  configure(c);
  note(describe_topology(c));
  r = bank_region(0, 0, 0, (1 << c.col_bits) - 1);
  r.row_lo = 1;
  r.row_hi = r.row_hi - 1;
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    fault_t f = empty_fault();
    f.cls = FLT_ROPEN;
    f.bank = 0;
    f.prow = r.row_lo + 2 * (ch / 2);
    f.pcol = r.col_hi - ch % 2;
    f.bit_index = (11 * ch + 2) % DATA_W;
    f.param = 1;
    f.bias = 3;
    inject(ch, f);
    `AQ_ON_CHANNEL(ch, array.set_backpressure(92, 88))
  end
  code.delete();
  resistive_open(code, r);
  note($sformatf("resistive-open test over rows %0d to %0d, %0d words", r.row_lo, r.row_hi,
                 code.size()));
  load_program(code);
  start_test();
  run_and_check(20_000_000, 1);
  check_count("resistive_open", r);

  // Check that every weak cell failed
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int rows[$];
    int cols[$];
    int row = reference.log_row(r.row_lo + 2 * (ch / 2));
    int col = reference.log_col(r.col_hi - ch % 2);
    bit found = 0;
    bank_cells(ch, 0, rows, cols);
    foreach (rows[i]) if (rows[i] == row && cols[i] == col) found = 1;
    note($sformatf("ch%0d: %0d failing words, weak cell at row %0d column %0d %s", ch, rows.size(),
                   row, col, found ? "failed" : "passed"));
    if (!found) fail($sformatf("ch%0d: the weak cell was not detected", ch));
  end
endtask

// Word-line sensitive test with multiple faults over rows 1 to M - 1, refused at its first
// element with adjoining reads
task automatic test_region_adjoining_pairs();
  region_t r;
  int refused;
  configure(default_cfg());
  clear_arrays();
  r = full_region();
  r.row_lo = 1;
  code.delete();
  nwsf(code, r, 1);
  refused = first_element_with(TGT_ADJOINING);
  note($sformatf("TLAPNPWSMdT from row 1, %0d words, adjoining reads first at pc %0d",
                 code.size(), refused));
  if (refused < 0) fail("the program has no adjoining read");
  expect_region_refused(refused);
endtask

// Resistive-open test over every row with steps 4 and 5 running down, refused at step 4
task automatic test_region_zigzag_turn();
  region_t r;
  configure(default_cfg());
  clear_arrays();
  r = full_region();
  code.delete();
  resistive_open(code, r);

  // Turn the last two zigzag steps around
  for (int pc = 4; pc <= 5; pc++) begin
    insn_elem_t header = insn_elem_t'(code[pc]);
    if (header.opcode != OPC_ELEM || header.order != ORDER_ZIGZAG) begin
      fail($sformatf("pc %0d is not a zigzag element", pc));
    end
    header.down = 1'b1;
    code[pc] = header;
  end
  note($sformatf("resistive-open test over rows 0 to %0d, zigzag up then down", r.row_hi));
  expect_region_refused(4);
endtask

// T cells of a tiled class in one column over rows 0 to 7 select no word, refused at pc 0
task automatic test_region_tiled_filter_empty();
  region_t r;
  configure(default_cfg());
  clear_arrays();
  r = full_region();
  r.bank_hi = r.bank_lo;
  r.row_lo = 0;
  r.row_hi = 7;
  r.col_lo = 0;
  r.col_hi = 0;
  code.delete();
  element(code, r, '{r0()}, 0, ORDER_ROW, SEL_WL_TC, 5, CFN_TILE5);
  finish(code);
  note("T cells of tiled class 5 in column 0 over rows 0 to 7");
  expect_refused(CHK_EMPTY_SWEEP, 0);
endtask
