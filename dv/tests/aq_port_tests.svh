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

// Time PREADY, the START and abort writes and o_irq
// The count runs at the rising edge like that of the array models, so a cycle here is the one
// in which the array models see a signal.
longint bus_cycle = 0;
longint last_ready_cycle = -1;
longint start_ready_cycle = -1;
longint abort_ready_cycle = -1;
longint irq_rise_cycle = -1;
always @(posedge clk) begin
  bus_cycle++;
  if (apb_bus.psel && apb_bus.penable && apb_bus.pready) begin
    last_ready_cycle = bus_cycle;
    if (apb_bus.pwrite && apb_bus.paddr == REG_CTRL && apb_bus.pwdata[0])
      start_ready_cycle = bus_cycle;
    if (apb_bus.pwrite && (apb_bus.paddr == REG_CTRL && apb_bus.pwdata[1] ||
                           apb_bus.paddr == REG_CHAN_ABORT))
      abort_ready_cycle = bus_cycle;
  end
  if (irq && irq_rise_cycle < 0) irq_rise_cycle = bus_cycle;
end

// Compare a cycle number
task automatic expect_cycle(longint seen, longint expected, string what);
  if (seen != expected) fail($sformatf("%s: saw cycle %0d, expected %0d", what, seen, expected));
endtask

// Measure the read latency from the falling edge of the call
int global_read_latency = -1;
int window_read_latency = -1;

task automatic measure_read_latency();
  logic [31:0] value;
  longint called;
  @(negedge clk);
  called = cycle;
  reg_read(REG_ID, value);
  global_read_latency = int'(last_ready_cycle - called);
  @(negedge clk);
  called = cycle;
  reg_read(REG_CHAN_BASE + CH_STATUS, value);
  window_read_latency = int'(last_ready_cycle - called);
  note($sformatf("PREADY %0d cycles after the call of a global read, %0d after a window read",
                 global_read_latency, window_read_latency));
  expect_equal(window_read_latency - global_read_latency, 2,
               "window read PREADY after a global read PREADY");
endtask

// Read with PREADY in a given cycle
// A global register read returns the value of the cycle two before its PREADY, and a window read
// that of the cycle three before it.
task automatic read_ready_at(logic [15:0] address, bit window, longint ready,
                             output logic [31:0] value);
  longint call = ready - (window ? window_read_latency : global_read_latency);
  @(negedge clk);
  if (cycle > call)
    fail($sformatf("read of %04h called in cycle %0d, too late for PREADY in %0d", address, cycle,
                   ready));
  while (cycle < call) @(negedge clk);
  reg_read(address, value);
  if (last_ready_cycle != ready)
    fail($sformatf("read of %04h had PREADY in cycle %0d, aimed at %0d", address,
                   last_ready_cycle, ready));
endtask

// Wait for a clean end and check every channel
task automatic finish_clean_run(string label);
  logic [31:0] status;
  wait_not_busy(200_000, status);
  expect_equal(status[4], 0, $sformatf("%s: STATUS.CHECK_FAIL", label));
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++) if (cfg.chan_enable[ch]) check_channel(ch);
  check_gfail();
endtask

// Find the channel start, counted from the PREADY cycle of START
// The channels start in the second cycle in which STATE reads running. Back-to-back STATUS reads
// bracket the first such cycle, and one run per cycle inside the bracket narrows it, because the
// check of one program takes the same number of cycles in every run.
task automatic measure_channel_start(output longint start_after);
  logic [31:0] status;
  longint started;
  longint checking_until = -1;
  longint running_from = -1;

  start_test();
  started = start_ready_cycle;
  while (running_from < 0 && cycle - started < 50_000) begin
    reg_read(REG_STATUS, status);
    if (status[1:0] == 2'd1) checking_until = last_ready_cycle - 2 - started;
    else if (status[1:0] == 2'd2) running_from = last_ready_cycle - 2 - started;
    else begin
      fail($sformatf("STATUS %08h while the check of a good program should run", status));
      break;
    end
  end
  finish_clean_run("bracketing run");
  if (running_from < 0) begin
    fail("STATE never read running");
    start_after = 0;
    return;
  end
  note($sformatf("STATE read checking in cycle %0d and running in cycle %0d after START",
                 checking_until, running_from));

  // Narrow the bracket
  for (longint k = checking_until + 1; k < running_from; k++) begin
    start_test();
    started = start_ready_cycle;
    read_ready_at(REG_STATUS, 0, started + k + 2, status);
    finish_clean_run($sformatf("STATUS performed %0d cycles after START", k));
    if (status[1:0] == 2'd2) begin
      running_from = k;
      break;
    end
    if (status[1:0] != 2'd1)
      fail($sformatf("STATUS %08h performed %0d cycles after START", status, k));
  end
  start_after = running_from + 1;
  note($sformatf("STATE reads running from cycle %0d after START, so the channels start in %0d",
                 running_from, start_after));
endtask

// Find the spurious return of this test
task automatic spurious_sent_at(int ch, output longint at, output logic [PORT_TAG_W-1:0] tag);
  int count;
  int bank;
  at = -1;
  tag = 'x;
  `AQ_GET(ch, count, array.return_log.size())
  for (int i = 0; i < count; i++) begin
    `AQ_GET(ch, bank, array.return_log[i].bank)
    if (bank == -1) begin
      `AQ_GET(ch, at, array.return_log[i].cycle)
      `AQ_GET(ch, tag, array.return_log[i].tag)
    end
  end
endtask

// Place returns from s - 6 to s + 2 around the channel start s
localparam int START_WINDOW_FIRST = -6;
localparam int START_WINDOW_OFFSETS = 9;

int window_checked[START_WINDOW_OFFSETS];
int window_matched[START_WINDOW_OFFSETS];
int ending_checked[START_WINDOW_OFFSETS];
int ending_matched[START_WINDOW_OFFSETS];

function automatic string start_offset_name(int offset);
  if (offset == 0) return "s";
  return $sformatf("s %s %0d", (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset);
endfunction

// Send one spurious return per channel around each start
// The offsets rotate over the channels, so that nine starts give each channel each offset. The
// ending test shows its count only up to cycle s, which leaves room for one read, so that read
// goes to one channel per pass. With stale set, each return carries the generation of the ending
// test instead of that of the new one.
task automatic start_window_pass(bit ecc_on, int read_channel, bit stale);
  tb_cfg_t c = default_cfg();
  string mode = {ecc_on ? "ECC on" : "bypass", stale ? ", stale tag" : ""};
  longint start_after;
  logic [15:0] read_base = REG_CHAN_BASE + 16'(read_channel * CHAN_WINDOW);

  c.ecc_on = ecc_on;
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    inject_march_faults(ch);
    `AQ_ON_CHANNEL(ch, array.spurious_stale = stale)
  end
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  measure_channel_start(start_after);
  if (start_after + START_WINDOW_FIRST < 4) begin
    fail($sformatf("%s: the channels start %0d cycles after START, too early to place a return",
                   mode, start_after));
    return;
  end

  for (int run = 0; run < START_WINDOW_OFFSETS; run++) begin
    int offset[CHANNELS];
    int ending_offset;
    logic [31:0] value;
    logic [31:0] ending_count;
    logic [31:0] ending_expected;
    longint start;

    // Arm the returns after START
    reg_read(read_base + CH_SPURIOUS_LO, ending_count);
    start_test();
    start = start_ready_cycle + start_after;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      offset[ch] = START_WINDOW_FIRST + (run + ch) % START_WINDOW_OFFSETS;
      if (start + offset[ch] < cycle + 2)
        fail($sformatf("%s: ch%0d cannot send its return in cycle %0d", mode, ch,
                       start + offset[ch]));
      else `AQ_ON_CHANNEL(ch, array.spurious_cycles = '{start + offset[ch]})
    end
    ending_offset = offset[read_channel];
    note($sformatf("%s: channel start in cycle %0d, return of ch%0d at %s", mode, start,
                   read_channel, start_offset_name(ending_offset)));

    // Read the ending test in cycle s
    read_ready_at(read_base + CH_SPURIOUS_LO, 1, start + 3, value);
    ending_expected = ending_count + 32'(ending_offset + 4 < 0);
    ending_checked[ending_offset-START_WINDOW_FIRST]++;
    if (value == ending_expected) ending_matched[ending_offset-START_WINDOW_FIRST]++;
    expect_equal(value, ending_expected, $sformatf(
                 "%s, return at %s (cycle %0d, s %0d): ch%0d CH_SPURIOUS_LO of the ending test",
                 mode, start_offset_name(ending_offset), start + ending_offset, start,
                 read_channel));

    wait_not_busy(200_000, value);
    expect_equal(value[4], 0, $sformatf("%s: STATUS.CHECK_FAIL", mode));
    repeat (20) @(posedge clk);
    reg_read(REG_ERROR, value);
    expect_equal(value, 0, $sformatf("%s: ERROR", mode));

    // Check the new test
    for (int ch = 0; ch < CHANNELS; ch++) begin
      longint sent;
      logic [PORT_TAG_W-1:0] tag;
      int unsigned generation;
      longint unsigned seen;
      longint unsigned board_count;
      longint unsigned expected;
      expected = longint'(offset[ch] >= -4);
      spurious_sent_at(ch, sent, tag);
      expect_cycle(sent, start + offset[ch], $sformatf("ch%0d spurious return", ch));
      `AQ_GET(ch, generation, array.generation)
      if (stale) generation = (generation + (1 << GEN_W) - 1) % (1 << GEN_W);
      expect_equal(tag[PORT_TAG_W-1:TAG_W], generation, $sformatf(
                   "ch%0d generation of the spurious return", ch));
      `AQ_GET(ch, board_count, board.spurious)
      expect_equal(board_count, 1, $sformatf("ch%0d spurious returns seen by the scoreboard", ch));
      reg_read64(REG_CHAN_BASE + 16'(ch * CHAN_WINDOW) + CH_SPURIOUS_LO, seen);
      window_checked[offset[ch]-START_WINDOW_FIRST]++;
      if (seen == expected) window_matched[offset[ch]-START_WINDOW_FIRST]++;
      note($sformatf("%s: ch%0d return at %s (cycle %0d, s %0d), new test CH_SPURIOUS %0d, expected %0d",
                     mode, ch, start_offset_name(offset[ch]), start + offset[ch], start, seen,
                     expected));

      // Predict the counter by the start rule
      // The scoreboard has no start cycle and counts every return after the START write.
      `AQ_ON_CHANNEL(ch, board.spurious = expected)
      check_channel(ch);
    end
    check_gfail();
  end
endtask

task automatic test_start_window(bit stale);
  logic [31:0] value;

  window_checked = '{default: 0};
  window_matched = '{default: 0};
  ending_checked = '{default: 0};
  ending_matched = '{default: 0};
  reg_write(REG_CTRL, 32'h4);
  measure_read_latency();
  start_window_pass(0, 0, stale);
  start_window_pass(1, CHANNELS - 1, stale);
  reg_read(REG_ERROR, value);
  expect_equal(value, 0, "ERROR after both passes");

  // Sum up each offset
  for (int i = 0; i < START_WINDOW_OFFSETS; i++) begin
    int offset = START_WINDOW_FIRST + i;
    note($sformatf("return at %s: ending test +%0d in %0d of %0d reads, new test %0d in %0d of %0d",
                   start_offset_name(offset), (offset + 4 < 0) ? 1 : 0, ending_matched[i],
                   ending_checked[i], (offset >= -4) ? 1 : 0, window_matched[i],
                   window_checked[i]));
    if (ending_checked[i] == 0 || window_checked[i] == 0)
      fail($sformatf("return at %s was never checked", start_offset_name(offset)));
  end
endtask

// Check a blocked channel that still runs
task automatic expect_not_isolated(int ch, longint blocked_for, string when);
  logic [31:0] value;
  longint last_valid;
  longint run_start;
  reg_read(REG_CHAN_BASE + 16'(ch * CHAN_WINDOW) + CH_STATUS, value);
  expect_equal(value[2:0], CH_RUNNING, $sformatf("%s: ch%0d state", when, ch));
  expect_equal(value[8], 0, $sformatf("%s: ch%0d CH_STATUS.ISOLATED", when, ch));
  reg_read(REG_CHAN_ENDED, value);
  expect_equal(value[ch], 0, $sformatf("%s: ch%0d CHAN_ENDED", when, ch));
  `AQ_GET(ch, last_valid, array.last_valid)
  `AQ_GET(ch, run_start, array.blocked_run_start)
  if (last_valid < cycle - 1)
    fail($sformatf("%s: ch%0d last presented a command in cycle %0d", when, ch, last_valid));
  if (run_start < 0 || cycle - run_start < blocked_for)
    fail($sformatf("%s: ch%0d blocked since cycle %0d, expected at least %0d cycles", when, ch,
                   run_start, blocked_for));
endtask

// Wait for o_busy low up to a cycle
task automatic wait_busy_low(longint last, output bit ended);
  while (busy && cycle < last) @(posedge clk);
  ended = !busy;
endtask

// Release every refused lane
task automatic release_lanes();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    `AQ_ON_CHANNEL(ch, array.hang_row_from = -1)
    `AQ_ON_CHANNEL(ch, array.hang_col_from = -1)
  end
endtask

// End a hang under hang limit 0 by ABORT or CHAN_ABORT
// The last channel has its column lane refused for good 600 cycles into the test, and channel
// CHANNELS - 3 has both lanes refused from before START, so no command of it is ever accepted.
// Both must be isolated at the limit 4096 counted from the abort pulse in the PREADY cycle P of
// the write. With ABORT, channel CHANNELS - 2 runs at 5 % ready and ends aborted. With CHAN_ABORT
// of the two hung channels, channel CHANNELS - 2 hangs too and must keep running until released.
task automatic test_abort_hang_off(bit per_channel);
  localparam longint BLOCKED_WAIT = 20_000;
  localparam longint ABORT_LIMIT = 4096;
  tb_cfg_t c = default_cfg();
  int refused = CHANNELS - 1;
  int silent = CHANNELS - 3;
  int other = CHANNELS - 2;
  int hung[2];
  string how = per_channel ? "CHAN_ABORT" : "ABORT";
  string other_role;
  logic [31:0] hung_mask;
  logic [31:0] value;
  longint aborted;
  longint blocked_since[2];
  bit ended;

  hung = '{refused, silent};
  hung_mask = (32'(1) << refused) | (32'(1) << silent);
  c.hang_limit = 0;
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  measure_read_latency();
  reg_write(REG_CTRL, 32'h4);
  reg_write(REG_IRQ_STATUS, 32'hF);
  reg_write(REG_IRQ_ENABLE, 32'h8);

  // Refuse the lanes
  `AQ_ON_CHANNEL(silent, array.hang_row_from = cycle)
  `AQ_ON_CHANNEL(silent, array.hang_col_from = cycle)
  if (!per_channel) `AQ_ON_CHANNEL(other, array.set_backpressure(5, 5))
  start_test();
  `AQ_ON_CHANNEL(refused, array.hang_col_from = cycle + 600)
  if (per_channel) `AQ_ON_CHANNEL(other, array.hang_col_from = cycle + 900)
  other_role = per_channel ? "column lane refused after 900 cycles" : "at 5 % ready";
  note($sformatf("hang limit 0: ch%0d refused from START, ch%0d column lane refused after 600 cycles, ch%0d %s",
                 silent, refused, other, other_role));
  repeat (BLOCKED_WAIT) @(posedge clk);
  @(negedge clk);

  // Check the state before the abort
  foreach (hung[i]) expect_not_isolated(hung[i], BLOCKED_WAIT - 1000, "hang limit 0");
  if (per_channel) expect_not_isolated(other, BLOCKED_WAIT - 1000, "hang limit 0");
  reg_read(REG_CHAN_BASE + 16'(other * CHAN_WINDOW) + CH_STATUS, value);
  expect_equal(value[2:0], CH_RUNNING, $sformatf("ch%0d state before the %s", other, how));
  for (int ch = 0; ch < silent; ch++) begin
    reg_read(REG_CHAN_BASE + 16'(ch * CHAN_WINDOW) + CH_STATUS, value);
    expect_equal(value[2:0], CH_DONE, $sformatf("ch%0d state before the %s", ch, how));
  end
  reg_read(REG_STATUS, value);
  expect_equal(value[2:0], 3'b110, "STATUS state and BUSY before the abort");
  expect_equal(busy, 1, "o_busy before the abort");
  expect_equal(irq, 0, "o_irq before the abort");

  // Abort
  irq_rise_cycle = -1;
  abort_ready_cycle = -1;
  if (per_channel) reg_write(REG_CHAN_ABORT, hung_mask);
  else reg_write(REG_CTRL, 32'h2);
  aborted = abort_ready_cycle;
  if (aborted < 0) fail($sformatf("no PREADY seen for the %s write", how));
  foreach (hung[i]) `AQ_ON_CHANNEL(hung[i], board.abort_requested())
  if (!per_channel) `AQ_ON_CHANNEL(other, board.abort_requested())
  foreach (hung[i]) begin
    `AQ_GET(hung[i], blocked_since[i], array.blocked_run_start)
    if (blocked_since[i] < 0 || blocked_since[i] > aborted - 1)
      fail($sformatf("ch%0d blocked since cycle %0d, not in every cycle from P - 1 = %0d on",
                     hung[i], blocked_since[i], aborted - 1));
    note($sformatf("%s with PREADY in cycle P = %0d, ch%0d blocked since cycle %0d", how, aborted,
                   hung[i], blocked_since[i]));
  end

  // Read CHAN_ENDED on either side of its rise in P + 4098
  if (per_channel) begin
    read_ready_at(REG_CHAN_ENDED, 0, aborted + ABORT_LIMIT + 3, value);
    expect_equal(value & hung_mask, 0, "CHAN_ENDED of the hung channels in P + 4097");
  end else begin
    read_ready_at(REG_CHAN_ENDED, 0, aborted + ABORT_LIMIT + 4, value);
    expect_equal(value & hung_mask, hung_mask, "CHAN_ENDED of the hung channels in P + 4098");
  end

  // Release the channel that was not aborted
  if (per_channel) begin
    while (cycle < aborted + ABORT_LIMIT + 2000) @(posedge clk);
    @(negedge clk);
    expect_not_isolated(other, BLOCKED_WAIT, $sformatf("after the %s", how));
    `AQ_ON_CHANNEL(other, array.hang_col_from = -1)
  end

  // Wait for the end
  wait_busy_low(aborted + ABORT_LIMIT + 4000, ended);
  if (!ended) begin
    foreach (hung[i]) begin
      reg_read(REG_CHAN_BASE + 16'(hung[i] * CHAN_WINDOW) + CH_STATUS, value);
      fail($sformatf("still busy in P + %0d after the %s, ch%0d CH_STATUS %08h", cycle - aborted,
                     how, hung[i], value));
    end
    note("lanes released to end the test");
    release_lanes();
  end
  wait_not_busy(200_000, value);
  expect_equal(value[4], 0, "STATUS.CHECK_FAIL");
  repeat (20) @(posedge clk);

  // Check the isolation cycles
  // The valids fall in P + 4098 and ERROR.CHAN_ERROR rises in P + 4099, so o_irq rises in P + 4100.
  foreach (hung[i]) begin
    longint last_valid;
    longint run_start;
    `AQ_GET(hung[i], last_valid, array.last_valid)
    `AQ_GET(hung[i], run_start, array.last_blocked_run_start)
    expect_cycle(last_valid, aborted + ABORT_LIMIT + 1, $sformatf(
                 "ch%0d last presented, %s in %0d", hung[i], how, aborted));
    expect_cycle(run_start, blocked_since[i], $sformatf(
                 "ch%0d start of its last blocked run", hung[i]));
  end
  begin
    longint first;
    `AQ_GET(silent, first, array.first_command)
    expect_cycle(first, -1, $sformatf("ch%0d first accepted command", silent));
  end
  expect_cycle(irq_rise_cycle, aborted + ABORT_LIMIT + 4, $sformatf("o_irq rise, %s in %0d", how,
                                                                     aborted));

  // Check the registers
  reg_read(REG_ERROR, value);
  expect_equal(value, 32'h0010_0000, "ERROR");
  reg_read(REG_IRQ_STATUS, value);
  expect_equal(value, 32'h9, "IRQ_STATUS");
  reg_read(REG_CHAN_ENDED, value);
  expect_equal(value[CHANNELS-1:0], cfg.chan_enable, "CHAN_ENDED");
  foreach (hung[i]) begin
    reg_read(REG_CHAN_BASE + 16'(hung[i] * CHAN_WINDOW) + CH_STATUS, value);
    expect_equal(value[8], 1, $sformatf("ch%0d CH_STATUS.ISOLATED", hung[i]));
    check_channel(hung[i], int'(CH_HUNG));
  end
  reg_read(REG_CHAN_BASE + 16'(other * CHAN_WINDOW) + CH_STATUS, value);
  expect_equal(value[8], 0, $sformatf("ch%0d CH_STATUS.ISOLATED", other));
  check_channel(other, per_channel ? int'(CH_DONE) : int'(CH_ABORTED));
  for (int ch = 0; ch < silent; ch++) check_channel(ch);
  check_gfail();

  // Start again without an abort
  release_lanes();
  `AQ_ON_CHANNEL(other, array.set_backpressure(100, 100))
  reg_write(REG_CTRL, 32'h4);
  reg_write(REG_IRQ_STATUS, 32'hF);
  note("next test with the hang limit still 0 and no abort");
  start_test();
  reg_read(REG_ERROR, value);
  expect_equal(value[17], 0, "ERROR.START_REFUSED after the next START");
  `AQ_ON_CHANNEL(refused, array.hang_col_from = cycle + 600)
  repeat (BLOCKED_WAIT) @(posedge clk);
  @(negedge clk);
  expect_not_isolated(refused, BLOCKED_WAIT - 1000, "next test");
  expect_equal(busy, 1, "o_busy in the next test");
  `AQ_ON_CHANNEL(refused, array.hang_col_from = -1)
  finish_clean_run("next test");
  reg_read(REG_ERROR, value);
  expect_equal(value, 0, "ERROR after the next test");
  if (!per_channel) return;

  // Hang both channels again for the read in P + 4098
  // APB reads are more than one cycle apart, so the read in P + 4097 of the first test leaves no
  // room for this one, and a third test repeats the hang and the CHAN_ABORT.
  `AQ_ON_CHANNEL(silent, array.hang_row_from = cycle)
  `AQ_ON_CHANNEL(silent, array.hang_col_from = cycle)
  note("third test with both channels hung again and CHAN_ABORT after 3,000 cycles");
  start_test();
  `AQ_ON_CHANNEL(refused, array.hang_col_from = cycle + 600)
  repeat (3000) @(posedge clk);
  @(negedge clk);
  foreach (hung[i]) expect_not_isolated(hung[i], 2000, "third test");

  // Abort the hung channels
  abort_ready_cycle = -1;
  reg_write(REG_CHAN_ABORT, hung_mask);
  aborted = abort_ready_cycle;
  if (aborted < 0) fail("no PREADY seen for the CHAN_ABORT write of the third test");
  foreach (hung[i]) begin
    `AQ_ON_CHANNEL(hung[i], board.abort_requested())
    `AQ_GET(hung[i], blocked_since[i], array.blocked_run_start)
    if (blocked_since[i] < 0 || blocked_since[i] > aborted - 1)
      fail($sformatf("third test: ch%0d blocked since cycle %0d, not from P - 1 = %0d on",
                     hung[i], blocked_since[i], aborted - 1));
  end
  note($sformatf("third test: CHAN_ABORT with PREADY in cycle P = %0d", aborted));

  // Read CHAN_ENDED in P + 4098
  read_ready_at(REG_CHAN_ENDED, 0, aborted + ABORT_LIMIT + 4, value);
  expect_equal(value & hung_mask, hung_mask,
               "third test: CHAN_ENDED of the hung channels in P + 4098");

  // Wait for the end and check the channels
  wait_busy_low(aborted + ABORT_LIMIT + 4000, ended);
  if (!ended) begin
    fail($sformatf("third test: still busy in P + %0d after the CHAN_ABORT", cycle - aborted));
    release_lanes();
  end
  wait_not_busy(200_000, value);
  expect_equal(value[4], 0, "third test: STATUS.CHECK_FAIL");
  repeat (20) @(posedge clk);
  reg_read(REG_ERROR, value);
  expect_equal(value, 32'h0010_0000, "third test: ERROR");
  foreach (hung[i]) check_channel(hung[i], int'(CH_HUNG));
  for (int ch = 0; ch < CHANNELS; ch++)
    if (ch != refused && ch != silent) check_channel(ch);
  check_gfail();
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
    "start_window_spurious": test_start_window(0);
    "start_window_stale": test_start_window(1);
    "abort_hang_off": test_abort_hang_off(0);
    "chan_abort_hang_off": test_abort_hang_off(1);
    default: found = 0;
  endcase
endtask
