// Array-port tests across test boundaries

// Two banks of four rows, so that a test takes a few hundred cycles
function automatic region_t short_region();
  region_t region = full_region();
  region.row_hi = 3;
  return region;
endfunction

// Wait for o_busy to rise and fall, then read STATUS
task automatic wait_not_busy(longint unsigned limit_cycles, output logic [31:0] status);
  longint started = cycle;
  while (!busy && cycle - started < 64) @(posedge clk);
  while (busy && cycle - started < longint'(limit_cycles)) @(posedge clk);
  if (busy) fail($sformatf("still busy after %0d cycles", limit_cycles));
  reg_read(REG_STATUS, status);
  if (!status[3]) fail($sformatf("TEST_DONE not set, STATUS %08h", status));
endtask

// Program new DRAM timing between two tests and touch nothing else
task automatic retime(tb_cfg_t c);
  reg_write(REG_TIMING0,
            32'(c.t_rcd) | (32'(c.t_rp) << 8) | (32'(c.t_ras) << 16) | (32'(c.t_wr) << 24));
  reg_write(REG_TIMING1, 32'(c.t_rfc));
  reg_write(REG_REFRESH, 32'(c.t_refi));
  cfg = c;
  for (int ch = 0; ch < CHANNELS; ch++) set_model(ch, c);
  reference_timing(c);
endtask

function automatic string timing_name(int field);
  case (field)
    0: return "tRCD";
    1: return "tRP";
    2: return "tRAS";
    3: return "tWR";
    default: return "tRFC";
  endcase
endfunction

// Set one of the five distances, with refresh at the least interval the checker accepts
function automatic tb_cfg_t with_timing(tb_cfg_t c, int field, int value);
  case (field)
    0: c.t_rcd = value;
    1: c.t_rp = value;
    2: c.t_ras = value;
    3: c.t_wr = value;
    default: c.t_rfc = value;
  endcase
  c.t_refi = least_refresh(c);
  return c;
endfunction

function automatic int timing_value(tb_cfg_t c, int field);
  case (field)
    0: return c.t_rcd;
    1: return c.t_rp;
    2: return c.t_ras;
    3: return c.t_wr;
    default: return c.t_rfc;
  endcase
endfunction

// Largest of the five distances, each 0 counted as 1
function automatic int start_gap(tb_cfg_t c);
  int need = 1;
  if (c.t_rcd > need) need = c.t_rcd;
  if (c.t_rp > need) need = c.t_rp;
  if (c.t_ras > need) need = c.t_ras;
  if (c.t_wr > need) need = c.t_wr;
  if (c.t_rfc > need) need = c.t_rfc;
  return need;
endfunction

// One test of a timing sequence, started at once after the last one or after an idle spell
// The first command of every channel is returned with the cycle in which START was written.
task automatic timing_round(tb_cfg_t c, bit at_once, string label, output longint start_done,
                           output longint first[CHANNELS]);
  logic [31:0] status;
  if (!at_once) repeat (300) @(posedge clk);
  retime(c);
  note($sformatf("%s: tRCD %0d tRP %0d tRAS %0d tWR %0d tRFC %0d tREFI %0d", label, c.t_rcd,
                 c.t_rp, c.t_ras, c.t_wr, c.t_rfc, c.t_refi));
  start_test();
  start_done = cycle;
  wait_not_busy(200_000, status);
  expect_models_clean(label);
  expect_closed();
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_GET(ch, first[ch], array.first_command)
endtask

// Back-to-back tests across a change of each of the five distances
// The start gap must hold the first command of the new test until the largest new value has
// passed since the last handshake, and the command must follow within SLACK cycles of the later
// of that cycle and the START latency measured with no gap in force.
task automatic test_timing_change(bit raise);
  localparam int SLACK = 3;
  tb_cfg_t base = default_cfg();
  longint start_done;
  longint first[CHANNELS];
  longint latency = -1;

  base.t_refi = least_refresh(base);
  configure(base);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  code.delete();
  element(code, short_region(), '{w0()});
  element(code, short_region(), '{r0(), w1()});
  element(code, short_region(), '{r1()});
  finish(code);
  load_program(code);

  // Measure the START latency with nothing in force
  timing_round(base, 0, "first test after reset", start_done, first);
  timing_round(base, 0, "latency measurement", start_done, first);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    if (first[ch] < 0) fail($sformatf("ch%0d issued nothing", ch));
    else if (latency < 0 || first[ch] - start_done > latency) latency = first[ch] - start_done;
  end
  note($sformatf("first command %0d cycles after the START write", latency));

  for (int field = 0; field < 5; field++) begin
    tb_cfg_t high = with_timing(base, field, (field == 4) ? 900 : 63);
    tb_cfg_t old_cfg = raise ? base : high;
    tb_cfg_t new_cfg = raise ? high : base;
    longint last_handshake[CHANNELS];
    longint last_ref[CHANNELS];

    timing_round(old_cfg, 0, $sformatf("%s %0d", timing_name(field), start_gap(old_cfg)), start_done,
                 first);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      `AQ_GET(ch, last_handshake[ch], array.last_handshake)
      `AQ_GET(ch, last_ref[ch], array.t_last_ref)
    end
    timing_round(new_cfg, 1, $sformatf("%s %s to %0d at once", timing_name(field),
                                     raise ? "raised" : "lowered", start_gap(new_cfg)), start_done,
                 first);

    // Compare the first command of each channel with the start gap of both settings
    for (int ch = 0; ch < CHANNELS; ch++) begin
      longint earliest = last_handshake[ch] + start_gap(new_cfg);
      longint old_earliest = last_handshake[ch] + start_gap(old_cfg);
      longint natural = start_done + latency;
      longint expected = (earliest > natural) ? earliest : natural;
      note($sformatf(
           "ch%0d: last handshake %0d, last REF %0d, START written %0d, first command %0d, start gap %0d before and %0d after",
           ch, last_handshake[ch], last_ref[ch], start_done, first[ch],
           old_earliest, earliest));
      if (first[ch] < earliest)
        fail($sformatf("ch%0d: first command in cycle %0d, before the start gap ends in %0d", ch,
                       first[ch], earliest));
      if (first[ch] > expected + SLACK)
        fail($sformatf("ch%0d: first command in cycle %0d, more than %0d cycles after %0d", ch,
                       first[ch], SLACK, expected));

      // Require tRFC to decide the cycle, so that old and new values give different results
      // The other four are at most 63 cycles, less than the engine takes from the end of one
      // test to the first command of the next, so they cannot decide it at the top level.
      if (field == 4 && (raise ? earliest : old_earliest) <= natural)
        fail($sformatf("ch%0d: tRFC %0d does not decide the first command", ch,
                       timing_value(raise ? new_cfg : old_cfg, field)));
    end
    if (field != 4)
      note($sformatf("%s of %0d cannot hold the first command, which comes %0d cycles after the last handshake",
                     timing_name(field), timing_value(high, field), first[0] - last_handshake[0]));
    check_results();
  end
endtask

// Compare every enabled channel and the global count with the scoreboards
task automatic check_results();
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++) if (cfg.chan_enable[ch]) check_channel(ch);
  check_gfail();
endtask

// ABORT written in each cycle around the end of a test
// Every channel runs the same program at full ready, so the channels end within a few cycles of
// each other. A first run finds the last handshake of each, and the sweep then moves the ABORT
// write across all of them one cycle at a time. Each channel must end aborted up to some offset
// and done from the next one on, and the test must end normally every time.
task automatic test_abort_at_end();
  localparam int BEFORE = 12;
  localparam int AFTER = 8;
  tb_cfg_t c = default_cfg();
  logic [31:0] status;
  logic [31:0] value;
  longint start_done;
  longint end_offset = 0;
  longint first_end = -1;
  int flip[CHANNELS];
  int seen_aborted[CHANNELS];
  int seen_done[CHANNELS];

  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    inject_march_faults(ch);
    flip[ch] = 0;
    seen_aborted[ch] = 0;
    seen_done[ch] = 0;
  end
  code.delete();
  march_c_minus(code, short_region());
  load_program(code);

  // Find the last handshake of the test
  start_test();
  start_done = cycle;
  wait_not_busy(100_000, status);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint last;
    `AQ_GET(ch, last, array.last_command)
    if (last - start_done > end_offset) end_offset = last - start_done;
    if (first_end < 0 || last - start_done < first_end) first_end = last - start_done;
  end
  check_results();
  note($sformatf("last handshakes %0d to %0d cycles after the START write", first_end,
                 end_offset));

  for (int offset = first_end - end_offset - BEFORE; offset <= AFTER; offset++) begin
    repeat (300) @(posedge clk);
    start_test();
    start_done = cycle;
    while (cycle < start_done + end_offset + offset) @(negedge clk);
    reg_write(REG_CTRL, 32'h2);
    wait_not_busy(100_000, status);
    if (status[4]) fail($sformatf("offset %0d: CHECK_FAIL set, STATUS %08h", offset, status));
    reg_read(REG_ERROR, value);
    expect_equal(value[20], 0, $sformatf("offset %0d: ERROR.CHAN_ERROR", offset));
    reg_read(REG_CHAN_ENDED, value);
    expect_equal(value[CHANNELS-1:0], cfg.chan_enable, $sformatf("offset %0d: CHAN_ENDED", offset));
    repeat (20) @(posedge clk);

    // Accept either end, but once a channel ends done, require done for every later ABORT
    for (int ch = 0; ch < CHANNELS; ch++) begin
      logic [15:0] base = REG_CHAN_BASE + 16'(ch * CHAN_WINDOW);
      reg_read(base + CH_STATUS, value);
      if (value[2:0] == CH_DONE) begin
        if (seen_done[ch] == 0) flip[ch] = offset;
        seen_done[ch]++;
        check_channel(ch, int'(CH_DONE));
      end else if (value[2:0] == CH_ABORTED) begin
        seen_aborted[ch]++;
        if (seen_done[ch] != 0)
          fail($sformatf("ch%0d: aborted at offset %0d after ending done at offset %0d", ch,
                         offset, flip[ch]));
        check_channel(ch, int'(CH_ABORTED));
      end else fail($sformatf("ch%0d: state %0d at offset %0d", ch, value[2:0], offset));
    end
    check_gfail();
  end

  for (int ch = 0; ch < CHANNELS; ch++) begin
    note($sformatf("ch%0d: aborted %0d times, done %0d times, done from offset %0d on", ch,
                   seen_aborted[ch], seen_done[ch], flip[ch]));
    if (seen_aborted[ch] == 0 || seen_done[ch] == 0)
      fail($sformatf("ch%0d: the sweep did not cross the end of the test", ch));
  end
endtask

// Poll the state of a channel by APB and bound the cycle in which it turns CH_HUNG
// A read captures the state in a cycle after its call and before its return, so a read called
// from cycle hung - 1 on must see CH_HUNG, and one that returns by cycle hung must not.
task automatic poll_hung(int ch, longint hung);
  logic [15:0] base = REG_CHAN_BASE + 16'(ch * CHAN_WINDOW);
  logic [31:0] value;
  longint called;
  longint running_until = -1;
  longint hung_from = -1;
  for (int i = 0; i < 400 && hung_from < 0; i++) begin
    @(negedge clk);
    called = cycle;
    reg_read(base + CH_STATUS, value);
    if (value[2:0] == CH_HUNG) hung_from = called;
    else if (value[2:0] == CH_RUNNING) running_until = cycle;
    else fail($sformatf("ch%0d: state %0d while the port hangs", ch, value[2:0]));
    if (called >= hung - 1 && value[2:0] != CH_HUNG)
      fail($sformatf("ch%0d: read called in cycle %0d shows state %0d, CH_HUNG due in %0d", ch,
                     called, value[2:0], hung));
    if (cycle <= hung && value[2:0] == CH_HUNG)
      fail($sformatf("ch%0d: read returned in cycle %0d already shows CH_HUNG, due in %0d", ch,
                     cycle, hung));
  end
  if (hung_from < 0) fail($sformatf("ch%0d never showed CH_HUNG", ch));
  note($sformatf(
       "ch%0d: CH_RUNNING read back until cycle %0d, CH_HUNG from a read called in cycle %0d, due in %0d",
       ch, running_until, hung_from, hung));
endtask

// Isolation counted from the first blocked cycle at the port
// The column lane of the last channel is refused from its first presented command p for
// hang_limit - 1 cycles, for hang_limit + 1 cycles and for good. The first must not isolate. The
// second isolates with the command accepted in p + L + 1, the last presented cycle, and the third
// withdraws it then. CH_HUNG must read back from p + L + 3.
task automatic test_isolate_count();
  localparam int LIMIT = 40;
  tb_cfg_t c = default_cfg();
  int hung = CHANNELS - 1;
  int runs[3] = '{LIMIT - 1, LIMIT + 1, -1};
  logic [31:0] status;

  c.hang_limit = LIMIT;
  configure(c);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);

  foreach (runs[r]) begin
    longint p;
    longint last_valid;
    longint last_command;
    longint last_column;
    longint started;
    clear_arrays();
    for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
    start_test();
    note($sformatf("ch%0d: column lane refused for %0d cycles from the first command after 600 cycles, hang limit %0d",
                   hung, runs[r], LIMIT));
    `AQ_ON_CHANNEL(hung, array.block_run_first = -1)
    `AQ_ON_CHANNEL(hung, array.block_col_cycles = runs[r])
    `AQ_ON_CHANNEL(hung, array.block_col_from = cycle + 600)

    // Wait for the first blocked cycle
    started = cycle;
    do begin
      @(negedge clk);
      `AQ_GET(hung, p, array.block_run_first)
    end while (p < 0 && cycle - started < 10_000);
    if (p < 0) begin
      fail($sformatf("ch%0d presented no column command to refuse", hung));
      return;
    end
    if (runs[r] != LIMIT - 1) poll_hung(hung, p + LIMIT + 3);

    wait_done(300_000, status);
    repeat (20) @(posedge clk);
    for (int ch = 0; ch < CHANNELS; ch++) if (ch != hung) check_channel(ch);
    `AQ_GET(hung, last_valid, array.last_valid)
    `AQ_GET(hung, last_command, array.last_command)
    `AQ_GET(hung, last_column, array.last_column)
    note($sformatf("ch%0d: first blocked cycle %0d, last valid %0d, last handshake %0d, last column handshake %0d",
                   hung, p, last_valid, last_command, last_column));
    if (runs[r] == LIMIT - 1) check_channel(hung);
    else begin
      check_channel(hung, int'(CH_HUNG));
      expect_equal(last_valid, p + LIMIT + 1, $sformatf("ch%0d last presented cycle", hung));
      if (last_command > p + LIMIT + 1)
        fail($sformatf("ch%0d: handshake in cycle %0d, after the isolation", hung, last_command));
      if (runs[r] > 0)
        expect_equal(last_column, p + LIMIT + 1, $sformatf("ch%0d last column handshake", hung));
      else if (last_column >= p)
        fail($sformatf("ch%0d: column handshake in cycle %0d, after the lane hung in %0d", hung,
                       last_column, p));
    end
    check_gfail();
    `AQ_ON_CHANNEL(hung, array.block_col_from = -1)
  end
endtask

// Cycles of the PREADY of the last APB write of ABORT and of the last abort pulse of the last
// channel, counted like the array models' cycles
longint hang_off_pready = -1;
longint hang_off_pulse = -1;
longint hang_off_cycle = 0;
always @(posedge clk) begin
  hang_off_cycle++;
  if (apb_bus.psel && apb_bus.penable && apb_bus.pready && apb_bus.pwrite &&
      apb_bus.paddr == REG_CTRL && apb_bus.pwdata[1])
    hang_off_pready = hang_off_cycle;
  if (dut.u_disp.o_ch_abort[CHANNELS-1]) hang_off_pulse = hang_off_cycle;
end

// Isolation after an abort with the hang limit 0
// The column lane of the last channel is refused for good from its first presented command p.
// Nothing is isolated in 9,000 blocked cycles. ABORT, with its PREADY and the abort pulse in cycle
// P, then isolates the channel at the limit 4096. The command is last presented in P + 4097, and
// CH_HUNG must read back from P + 4099. The other channels have ended done by then and keep their
// state.
task automatic test_isolate_after_abort();
  localparam int LIMIT = 4096;
  tb_cfg_t c = default_cfg();
  int hung = CHANNELS - 1;
  logic [15:0] base = REG_CHAN_BASE + 16'(hung * CHAN_WINDOW);
  logic [31:0] value;
  logic [31:0] status;
  longint p;
  longint pulse;
  longint run_start;
  longint last_valid;
  longint last_column;
  longint started;

  c.hang_limit = 0;
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  note($sformatf("ch%0d: column lane refused for good from the first command after 600 cycles, hang limit 0",
                 hung));
  `AQ_ON_CHANNEL(hung, array.block_run_first = -1)
  `AQ_ON_CHANNEL(hung, array.block_col_cycles = -1)
  `AQ_ON_CHANNEL(hung, array.block_col_from = cycle + 600)

  // Wait for the first blocked cycle
  started = cycle;
  do begin
    @(negedge clk);
    `AQ_GET(hung, p, array.block_run_first)
  end while (p < 0 && cycle - started < 10_000);
  if (p < 0) begin
    fail($sformatf("ch%0d presented no column command to refuse", hung));
    return;
  end

  // Hold the lane past twice the abort limit
  while (cycle < p + 9000) @(negedge clk);
  reg_read(base + CH_STATUS, value);
  expect_equal(value[2:0], CH_RUNNING, $sformatf("ch%0d state after 9,000 blocked cycles", hung));
  for (int ch = 0; ch < CHANNELS - 1; ch++) begin
    reg_read(REG_CHAN_BASE + 16'(ch * CHAN_WINDOW) + CH_STATUS, value);
    expect_equal(value[2:0], CH_DONE, $sformatf("ch%0d state before the abort", ch));
  end
  `AQ_GET(hung, last_valid, array.last_valid)
  `AQ_GET(hung, run_start, array.last_blocked_run_start)
  note($sformatf("ch%0d: blocked from cycle %0d, still presenting in cycle %0d", hung, run_start,
                 last_valid));
  if (run_start != p || last_valid < p + 9000)
    fail($sformatf("ch%0d: blocked run from %0d and last valid %0d, expected %0d and %0d on", hung,
                   run_start, last_valid, p, p + 9000));

  // Abort and isolate at the limit 4096 from P
  note("ABORT");
  reg_write(REG_CTRL, 32'h2);
  pulse = hang_off_pready;
  note($sformatf("ABORT PREADY in cycle %0d, abort pulse of ch%0d in cycle %0d", pulse, hung,
                 hang_off_pulse));
  expect_equal(hang_off_pulse, pulse, $sformatf("ch%0d abort pulse against the PREADY cycle", hung));
  while (cycle < pulse + LIMIT - 100) @(negedge clk);
  poll_hung(hung, pulse + LIMIT + 3);

  wait_done(300_000, status);
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS - 1; ch++) check_channel(ch);
  check_channel(hung, int'(CH_HUNG));
  `AQ_GET(hung, last_valid, array.last_valid)
  `AQ_GET(hung, last_column, array.last_column)
  note($sformatf("ch%0d: P %0d, last valid %0d, last column handshake %0d", hung, pulse,
                 last_valid, last_column));
  expect_equal(last_valid, pulse + LIMIT + 1, $sformatf("ch%0d last presented cycle", hung));
  if (last_column >= p)
    fail($sformatf("ch%0d: column handshake in cycle %0d, after the lane hung in %0d", hung,
                   last_column, p));
  check_gfail();
  `AQ_ON_CHANNEL(hung, array.block_col_from = -1)
endtask

// A read of one test returns in the next one, under the issue bits of a read outstanding there
// Channel 0 holds back the return of the last read of a test, which times out. The return comes
// well after the settle window, while the next test's read with the same issue bits waits for its
// own return. It must be counted as spurious and never compared, so the next test is exact.
task automatic test_stale_return();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  longint unsigned spurious;
  longint unsigned stale;
  longint delivered;
  longint matched;
  int held;
  int reads;

  c.rd_timeout = 64;
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  code.delete();
  element(code, short_region(), '{w0()});
  element(code, short_region(), '{r0()});
  finish(code);
  load_program(code);
  reads = 2 * (short_region().row_hi + 1) * (1 << cfg.col_bits);
  note($sformatf("ch0 holds back the return of read %0d, the last of the test", reads - 1));
  g_chan[0].array.stale_reads = '{reads - 1};
  start_test();
  wait_idle(300_000);
  repeat (20) @(posedge clk);
  check_channel(0, int'(CH_ERROR));
  for (int ch = 1; ch < CHANNELS; ch++) check_channel(ch);
  `AQ_GET(0, held, array.held_returns.size())
  expect_equal(held, 1, "returns held back by ch0");

  note("March C- at once, its read with the same issue bits is outstanding when the return comes");
  g_chan[0].array.stale_reads.delete();
  code.delete();
  march_c_minus(code, short_region());
  load_program(code);
  start_test();
  run_and_check(300_000, 1);
  `AQ_GET(0, stale, array.stale_returns)
  `AQ_GET(0, delivered, array.stale_delivered_at)
  `AQ_GET(0, matched, array.stale_match_issued_at)
  expect_equal(stale, 1, "stale returns delivered by ch0");
  note($sformatf("ch0: stale return in cycle %0d, %0d cycles after the RD with the same issue bits",
                 delivered, delivered - matched));
  if (delivered - matched > c.rd_latency)
    fail("the RD with the same issue bits had returned before the stale return");
  reg_read64(REG_CHAN_BASE + CH_SPURIOUS_LO, spurious);
  expect_equal(spurious, 1, "ch0 CH_SPURIOUS");
  reg_read(REG_CHAN_BASE + CH_STATUS, value);
  expect_equal(value[6:4], CERR_NONE, "ch0 error code");
endtask

// One corrupted return tag per channel, in the issue number or in the generation
// A wrong issue number raises CERR_TAG at that return. A wrong generation makes the return stale,
// so it is counted as spurious and the next return, which is not the head's, raises CERR_TAG. On
// the test's last read nothing follows, so the head times out instead.
task automatic test_tag_flip();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  int reads = 0;
  int flipped[CHANNELS];
  int expected_error[CHANNELS];

  c.rd_timeout = 64;
  configure(c);
  clear_arrays();
  code.delete();
  march_c_minus(code, short_region());
  load_program(code);
  start_test();
  foreach (reference.ops[i]) reads += (reference.ops[i].kind == OPK_READ);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    flipped[ch] = (ch == 2) ? reads - 1 : 100 + ch;
    expected_error[ch] = (ch == 2) ? int'(CERR_READ_TIMEOUT) : int'(CERR_TAG);
    if (ch == 0) `AQ_ON_CHANNEL(ch, array.tag_reads = '{flipped[ch]})
    else `AQ_ON_CHANNEL(ch, array.generation_reads = '{flipped[ch]})
    note($sformatf("ch%0d: read %0d of %0d returns with a wrong %s", ch, flipped[ch], reads,
                   (ch == 0) ? "issue number" : "generation"));
  end
  wait_idle(300_000);
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    sb_counts_t counts;
    longint unsigned stale;
    check_channel(ch, int'(CH_ERROR));
    reg_read(REG_CHAN_BASE + 16'(ch * CHAN_WINDOW) + CH_STATUS, value);
    expect_equal(value[6:4], expected_error[ch], $sformatf("ch%0d error code", ch));
    `AQ_GET(ch, stale, board.stale)
    expect_equal(stale, (ch == 0) ? 0 : 1, $sformatf("ch%0d stale returns in the prediction", ch));
  end
endtask

task automatic run_port_test(string name, output bit found);
  found = 1;
  case (name)
    "timing_raised": test_timing_change(1);
    "timing_lowered": test_timing_change(0);
    "abort_at_end": test_abort_at_end();
    "isolate_count": test_isolate_count();
    "isolate_after_abort": test_isolate_after_abort();
    "stale_return": test_stale_return();
    "tag_flip": test_tag_flip();
    default: found = 0;
  endcase
endtask
