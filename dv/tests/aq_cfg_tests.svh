// Configuration changes between tests

// Long DRAM timing, every value far above its default
function automatic tb_cfg_t slow_timing(tb_cfg_t c);
  c.t_rcd  = 40;
  c.t_rp   = 50;
  c.t_ras  = 63;
  c.t_wr   = 60;
  c.t_rfc  = 900;
  c.t_refi = 3000;
  return c;
endfunction

// Short DRAM timing with a short refresh interval
function automatic tb_cfg_t fast_timing(tb_cfg_t c);
  c.t_rcd  = 2;
  c.t_rp   = 2;
  c.t_ras  = 4;
  c.t_wr   = 2;
  c.t_rfc  = 8;
  c.t_refi = 80;
  return c;
endfunction

function automatic string describe_timing(tb_cfg_t c);
  return $sformatf("tRCD %0d tRP %0d tRAS %0d tWR %0d tRFC %0d tREFI %0d, latency %0d timeout %0d",
                   c.t_rcd, c.t_rp, c.t_ras, c.t_wr, c.t_rfc, c.t_refi, c.rd_latency,
                   c.rd_timeout);
endfunction

// Latest first REF after the start at full ready
function automatic longint refresh_bound(tb_cfg_t c);
  longint interval = (c.t_refi > c.t_rfc) ? c.t_refi : longint'(c.t_rfc);
  return interval + c.t_ras + c.t_wr + c.t_rp + 8;
endfunction

// Write the timing, read and scramble registers of a new setting between two tests
// READ and the scrambles are written only when they change, so that a change of timing alone
// takes three writes and the next test starts as early as it would after retime.
task automatic reconfigure(tb_cfg_t c);
  logic [31:0] word;
  reg_write(REG_TIMING0,
            32'(c.t_rcd) | (32'(c.t_rp) << 8) | (32'(c.t_ras) << 16) | (32'(c.t_wr) << 24));
  reg_write(REG_TIMING1, 32'(c.t_rfc));
  reg_write(REG_REFRESH, 32'(c.t_refi));
  if (c.rd_latency != cfg.rd_latency || c.rd_timeout != cfg.rd_timeout)
    reg_write(REG_READ, 32'(c.rd_latency) | (32'(c.rd_timeout) << 16));
  if (c.scramble != cfg.scramble) begin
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
  end
  cfg = c;
  for (int ch = 0; ch < CHANNELS; ch++) set_model(ch, c);
  reference_timing(c);
  reference.cfg.scramble = c.scramble;
endtask

// Reconfigure, start and wait for the end
// Without at_once the engine first idles long enough for every start gap to run out.
task automatic cfg_round(tb_cfg_t c, bit at_once, string label, output longint start_done);
  logic [31:0] status;
  if (!at_once) repeat (1100) @(posedge clk);
  reconfigure(c);
  note($sformatf("%s: %s", label, describe_timing(c)));
  start_test();
  start_done = cycle;
  wait_not_busy(400_000, status);
endtask

// Port events of one channel in the test that ran last
typedef struct {
  longint first;
  longint last;
  longint first_ref;
  longint refs;
  longint preas;
  longint start_called;
} port_span_t;

task automatic get_span(int ch, output port_span_t s);
  `AQ_GET(ch, s.first, array.first_command)
  `AQ_GET(ch, s.last, array.last_handshake)
  `AQ_GET(ch, s.first_ref, array.first_ref)
  `AQ_GET(ch, s.refs, array.refs)
  `AQ_GET(ch, s.preas, array.preas)
  `AQ_GET(ch, s.start_called, array.start_called)
endtask

// Largest START latency of the channels in the test that ran last
function automatic longint start_latency(longint start_done);
  longint latency = -1;
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint first;
    `AQ_GET(ch, first, array.first_command)
    if (first - start_done > latency) latency = first - start_done;
  end
  return latency;
endfunction

// First command of every channel against the start gap of the values now in force
// It must come no earlier than the largest new value after the last handshake of the test
// before, and no more than SLACK cycles after the later of that cycle and the START latency.
// With decides at GAP_OLD the gap of the old values must end later than that, and with GAP_NEW
// the new gap must end after the START latency, so that the check tells the settings apart.
localparam int GAP_ANY = 0;
localparam int GAP_OLD = 1;
localparam int GAP_NEW = 2;

task automatic check_start_gap(tb_cfg_t old_cfg, tb_cfg_t new_cfg, longint last[CHANNELS],
                               longint start_done, longint latency, int decides, string label);
  localparam int SLACK = 3;
  for (int ch = 0; ch < CHANNELS; ch++) begin
    port_span_t s;
    longint earliest;
    longint old_end;
    longint natural;
    longint expected;
    get_span(ch, s);
    earliest = last[ch] + start_gap(new_cfg);
    old_end = last[ch] + start_gap(old_cfg);
    natural = start_done + latency;
    expected = (earliest > natural) ? earliest : natural;
    note($sformatf(
         "%s ch%0d: last handshake %0d, START written %0d, first command %0d, new gap ends %0d, old gap %0d",
         label, ch, last[ch], start_done, s.first, earliest, old_end));
    if (s.first < earliest)
      fail($sformatf("%s ch%0d: first command in cycle %0d, before the start gap ends in %0d",
                     label, ch, s.first, earliest));
    if (s.first > expected + SLACK)
      fail($sformatf("%s ch%0d: first command in cycle %0d, more than %0d cycles after %0d", label,
                     ch, s.first, SLACK, expected));
    if (decides == GAP_OLD && old_end <= expected + SLACK)
      fail($sformatf("%s ch%0d: the old start gap ends in %0d and cannot be told apart", label, ch,
                     old_end));
    if (decides == GAP_NEW && earliest <= natural)
      fail($sformatf("%s ch%0d: the new start gap ends in %0d, before the START latency", label,
                     ch, earliest));
  end
endtask

// Refresh of the test that ran last: at least two REFs, the first no earlier than tREFI after
// the models were armed for START and no later than the cadence bound after the first command
task automatic check_first_refresh(tb_cfg_t c, string label);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    port_span_t s;
    get_span(ch, s);
    note($sformatf("%s ch%0d: %0d REFs, first REF %0d cycles after START and %0d after the first command",
                   label, ch, s.refs, s.first_ref - s.start_called, s.first_ref - s.first));
    if (s.refs < 2) begin
      fail($sformatf("%s ch%0d: %0d REFs, at least 2 expected", label, ch, s.refs));
      continue;
    end
    if (s.first_ref - s.start_called < c.t_refi)
      fail($sformatf("%s ch%0d: first REF %0d cycles after START, tREFI %0d", label, ch,
                     s.first_ref - s.start_called, c.t_refi));
    if (s.first_ref - s.first > refresh_bound(c))
      fail($sformatf("%s ch%0d: first REF %0d cycles after the first command, bound %0d", label,
                     ch, s.first_ref - s.first, refresh_bound(c)));
  end
endtask

// Long timing then short timing at once, or the reverse
// Test A runs March C- over two banks of 16 rows with one setting, TIMING0, TIMING1 and REFRESH
// are rewritten and test B starts as soon as the engine is idle. The array models check every
// distance of B with both the new values and the values in force at the earlier command, and the
// first REF of B against the new interval.
task automatic test_cfg_timing(bit raise);
  tb_cfg_t fast = fast_timing(default_cfg());
  tb_cfg_t slow = slow_timing(default_cfg());
  tb_cfg_t old_cfg = raise ? fast : slow;
  tb_cfg_t new_cfg = raise ? slow : fast;
  longint start_done;
  longint latency;
  longint last[CHANNELS];

  configure(fast);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);

  // Measure the START latency with no start gap in force
  cfg_round(fast, 0, "first test after reset", start_done);
  check_results();
  cfg_round(fast, 0, "latency measurement", start_done);
  latency = start_latency(start_done);
  note($sformatf("first command %0d cycles after the START write", latency));
  check_results();

  // Run A to its end
  cfg_round(old_cfg, 0, "A", start_done);
  expect_models_clean("in A");
  expect_closed();
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_GET(ch, last[ch], array.last_handshake)

  // Start B at once
  cfg_round(new_cfg, 1, raise ? "B raised at once" : "B lowered at once", start_done);
  expect_models_clean("in B");
  expect_closed();
  check_start_gap(old_cfg, new_cfg, last, start_done, latency, raise ? GAP_NEW : GAP_OLD, "B");
  check_first_refresh(new_cfg, "B");
  check_results();
endtask

// A channel isolated with a refresh owed, then short timing at once
// Test A runs March C- over two banks of 16 rows at long timing with tREFI 1,500. Near the end
// of A, channel 2 refuses its row lane from 10 cycles before a refresh falls due and channel 3
// its column lane from 150 cycles before, so both are isolated with that refresh owed. The reads
// of channel 1 stop returning at the same point, so it ends in a read timeout. TIMING0, TIMING1
// and REFRESH are then rewritten with short values and B starts at once on every channel.
task automatic test_cfg_after_isolation();
  localparam int TIMED_OUT = 1;
  localparam int ROW_HUNG = 2;
  localparam int COL_HUNG = 3;
  tb_cfg_t slow = slow_timing(default_cfg());
  tb_cfg_t fast;
  longint start_done;
  longint refs_seen;
  longint last[CHANNELS];
  int aim_refs;
  logic [31:0] value;

  slow.t_refi = 1500;
  slow.hang_limit = 200;
  slow.rd_timeout = 300;
  fast = fast_timing(slow);
  configure(slow);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);

  // Count the REFs of a whole test
  cfg_round(slow, 0, "first test after reset", start_done);
  check_results();
  `AQ_GET(ROW_HUNG, refs_seen, array.refs)
  aim_refs = int'(refs_seen) - 1;
  note($sformatf("%0d REFs a channel, the hangs aim at the refresh due after REF %0d", refs_seen,
                 aim_refs));
  if (aim_refs < 2) begin
    fail("too few REFs to aim at");
    return;
  end

  // Hang the ports at the refresh due after REF aim_refs
  reconfigure(slow);
  start_test();
  start_done = cycle;
  begin
    bit armed[CHANNELS];
    for (int ch = 0; ch < CHANNELS; ch++)
      armed[ch] = !(ch == TIMED_OUT || ch == ROW_HUNG || ch == COL_HUNG);
    while (!(armed[TIMED_OUT] && armed[ROW_HUNG] && armed[COL_HUNG]) &&
           cycle - start_done < 200_000) begin
      @(negedge clk);
      for (int ch = 1; ch < CHANNELS; ch++) begin
        longint refs;
        longint last_ref;
        int issued;
        if (armed[ch]) continue;
        `AQ_GET(ch, refs, array.refs)
        if (refs < aim_refs) continue;
        `AQ_GET(ch, last_ref, array.t_last_ref)
        `AQ_GET(ch, issued, array.rd_issued)
        armed[ch] = 1;
        case (ch)
          TIMED_OUT: begin
            note($sformatf("ch%0d: reads from %0d on never return", ch, issued + 4));
            `AQ_ON_CHANNEL(ch, array.hang_returns_from = issued + 4)
          end
          ROW_HUNG: begin
            note($sformatf("ch%0d: row lane refused from cycle %0d, refresh due in %0d", ch,
                           last_ref + slow.t_refi - 10, last_ref + slow.t_refi));
            `AQ_ON_CHANNEL(ch, array.hang_row_from = last_ref + slow.t_refi - 10)
          end
          default: begin
            note($sformatf("ch%0d: column lane refused from cycle %0d, refresh due in %0d", ch,
                           last_ref + slow.t_refi - 150, last_ref + slow.t_refi));
            `AQ_ON_CHANNEL(ch, array.hang_col_from = last_ref + slow.t_refi - 150)
          end
        endcase
      end
    end
  end
  begin
    logic [31:0] status;
    wait_not_busy(400_000, status);
  end
  expect_models_clean("in A");

  // States of A and the refresh owed at each isolation
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int want_state = (ch == TIMED_OUT) ? int'(CH_ERROR) :
        (ch == ROW_HUNG || ch == COL_HUNG) ? int'(CH_HUNG) : int'(CH_DONE);
    reg_read(REG_CHAN_BASE + 16'(ch * CHAN_WINDOW) + CH_STATUS, value);
    expect_equal(value[2:0], want_state, $sformatf("ch%0d state of A", ch));
    if (ch == TIMED_OUT)
      expect_equal(value[6:4], CERR_READ_TIMEOUT, $sformatf("ch%0d error of A", ch));
    if (ch == ROW_HUNG || ch == COL_HUNG) begin
      longint last_valid;
      longint last_ref;
      int open;
      `AQ_GET(ch, last_valid, array.last_valid)
      `AQ_GET(ch, last_ref, array.t_last_ref)
      `AQ_GET(ch, open, array.open_banks())
      note($sformatf("ch%0d: last presented cycle %0d, last REF %0d, %0d banks open", ch,
                     last_valid, last_ref, open));
      if (last_valid - last_ref <= slow.t_refi)
        fail($sformatf("ch%0d: isolated with no refresh owed", ch));
      if (ch == COL_HUNG && open == 0)
        fail($sformatf("ch%0d: isolated with every bank precharged", ch));
    end
  end
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int open;
    `AQ_GET(ch, last[ch], array.last_handshake)
    `AQ_ON_CHANNEL(ch, array.clear_return_faults())
    `AQ_GET(ch, open, array.open_banks())
    if (ch != ROW_HUNG && ch != COL_HUNG)
      expect_equal(open, 0, $sformatf("ch%0d banks open at the end of A", ch));
  end

  // Short timing at once
  reconfigure(fast);
  note($sformatf("B at once: %s", describe_timing(fast)));
  start_test();
  start_done = cycle;
  begin
    logic [31:0] status;
    wait_not_busy(400_000, status);
  end
  expect_models_clean("in B");
  expect_closed();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    port_span_t s;
    get_span(ch, s);
    if (s.first < last[ch] + start_gap(fast))
      fail($sformatf("ch%0d: first command of B in cycle %0d, start gap ends in %0d", ch, s.first,
                     last[ch] + start_gap(fast)));
    if ((ch == ROW_HUNG || ch == COL_HUNG) && s.preas == 0)
      fail($sformatf("ch%0d: B after the isolation issued no PREA", ch));
  end
  check_first_refresh(fast, "B");
  check_results();
endtask

// Read latency, read timeout and scrambles changed between tests, with data checked
// Three tests of March C- over two banks of 16 rows, each with its own seeded row and column
// scramble and the faults at the same physical cells. Latency 40 with timeout 255 is lowered to
// 8 with timeout 60 and raised back. In the second test a return of channel 1 is late by 20
// cycles, which is late only at the new latency, and a return of channel 2 is late by 70, which
// times out only at the new timeout.
task automatic test_cfg_read_scramble();
  localparam int LATE = 1;
  localparam int TIMED_OUT = 2;
  tb_cfg_t c[3];
  int seeds[3] = '{11, 23, 37};
  int latencies[3] = '{40, 8, 40};
  int timeouts[3] = '{255, 60, 255};
  string first_words[3];

  foreach (c[i]) begin
    c[i] = default_cfg();
    c[i].scramble = topology_cfg(seeds[i], 0, c[i].row_bits, c[i].col_bits, c[i].banks_m1).scramble;
    c[i].rd_latency = latencies[i];
    c[i].rd_timeout = timeouts[i];
  end
  configure(c[0]);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);

  foreach (c[i]) begin
    logic [31:0] status;
    logic [31:0] value;
    longint unsigned late;
    reconfigure(c[i]);
    clear_arrays();
    for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
    note($sformatf("test %0d: %s, %s", i, describe_timing(c[i]), describe_topology(c[i])));
    if (i == 0) `AQ_ON_CHANNEL(LATE, array.late_reads[50] = 100)
    if (i == 1) begin
      `AQ_ON_CHANNEL(LATE, array.late_reads[60] = 20)
      `AQ_ON_CHANNEL(TIMED_OUT, array.late_reads[80] = 70)
    end
    start_test();
    wait_not_busy(400_000, status);
    repeat (20) @(posedge clk);
    for (int ch = 0; ch < CHANNELS; ch++)
      check_channel(ch, (i == 1 && ch == TIMED_OUT) ? int'(CH_ERROR) : int'(CH_DONE));
    check_gfail();

    // Confirm the injections and the scramble in what the channels reported
    reg_read64(REG_CHAN_BASE + 16'(LATE * CHAN_WINDOW) + CH_LATE_LO, late);
    note($sformatf("test %0d: ch%0d CH_LATE %0d", i, LATE, late));
    if (i < 2 && late == 0) fail($sformatf("test %0d: no late return on ch%0d", i, LATE));
    if (i == 2 && late != 0) fail($sformatf("test %0d: %0d late returns on ch%0d", i, late, LATE));
    if (i == 1) begin
      reg_read(REG_CHAN_BASE + 16'(TIMED_OUT * CHAN_WINDOW) + CH_STATUS, value);
      expect_equal(value[6:4], CERR_READ_TIMEOUT, $sformatf("test 1: ch%0d error", TIMED_OUT));
    end
    first_words[i] = "";
    for (int r = 0; r < 4; r++) begin
      fail_record_t record;
      int records;
      `AQ_GET(0, records, board.record_count())
      if (r >= records) break;
      `AQ_GET(0, record, board.record_at(r))
      first_words[i] = {first_words[i], $sformatf(" b%0d r%0d c%0d", record.bank, record.row,
                                                  record.col)};
    end
    note($sformatf("test %0d: first failing words of ch0:%s", i, first_words[i]));
    if (first_words[i] == "") fail($sformatf("test %0d: ch0 found no fail", i));
    if (i > 0 && first_words[i] == first_words[i-1])
      fail($sformatf("test %0d: ch0 fails at the same logical words as before", i));
  end
endtask

// A stuck-at and a transition fault in the four rows of short_region on every channel
task automatic inject_short_faults(int ch);
  fault_t f;
  f = empty_fault();
  f.cls = FLT_SAF;
  f.bank = ch % 2;
  f.prow = ch % 4;
  f.pcol = (1 + ch) % 8;
  f.bit_index = (5 * ch + 3) % DATA_W;
  f.value = ch % 2;
  inject(ch, f);

  f = empty_fault();
  f.cls = FLT_TF;
  f.bank = (ch + 1) % 2;
  f.prow = (ch + 2) % 4;
  f.pcol = (5 + ch) % 8;
  f.bit_index = (7 * ch + 11) % DATA_W;
  f.victim_up = 1;
  inject(ch, f);
endtask

// Cycle of the PREADY of the last APB write of ABORT, counted like the array models' cycles
longint abort_pready = -1;
longint port_cycle = 0;
always @(posedge clk) begin
  port_cycle++;
  if (apb_bus.psel && apb_bus.penable && apb_bus.pready && apb_bus.pwrite &&
      apb_bus.paddr == REG_CTRL && apb_bus.pwdata[1])
    abort_pready = port_cycle;
end

// ABORT around the end of a test at long timing, then short timing and a late return at once
// Test A (W0, R0 W1, R1 over four rows, tRP 50, no refresh, latency 40) follows the last test at
// once and is aborted at a sweep of offsets from its first command. Each channel must end aborted
// when the ABORT's PREADY cycle P is no later than h + tRP - 2 of A, h being its closing PREA,
// and done otherwise. TIMING0, TIMING1, REFRESH and READ are then rewritten (latency 8, tREFI 80)
// and test B starts at once, with one return of channel 1 late by 20 cycles.
task automatic test_cfg_after_abort();
  localparam int LATE = 1;
  tb_cfg_t fast = fast_timing(default_cfg());
  tb_cfg_t slow = slow_timing(default_cfg());
  longint start_done;
  longint latency;
  longint ends[CHANNELS];
  longint end_lo;
  longint end_hi;
  int offsets[$];
  int tail_aborts[CHANNELS];
  int dones[CHANNELS];

  slow.t_refi = 0;
  slow.rd_latency = 40;
  configure(fast);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    inject_short_faults(ch);
    tail_aborts[ch] = 0;
    dones[ch] = 0;
  end
  code.delete();
  element(code, short_region(), '{w0()});
  element(code, short_region(), '{r0(), w1()});
  element(code, short_region(), '{r1()});
  finish(code);
  load_program(code);

  // Measure the START latency of B and the closing PREA of A from its first command
  cfg_round(fast, 0, "first test after reset", start_done);
  check_results();
  cfg_round(fast, 0, "latency measurement", start_done);
  latency = start_latency(start_done);
  check_results();
  cfg_round(slow, 1, "A without ABORT", start_done);
  expect_models_clean("in A without ABORT");
  expect_closed();
  check_results();
  begin
    longint first;
    `AQ_GET(0, first, array.first_command)
    for (int ch = 0; ch < CHANNELS; ch++) begin
      `AQ_GET(ch, ends[ch], array.t_prea_all)
      ends[ch] -= first;
      if (ch == 0 || ends[ch] < end_lo) end_lo = ends[ch];
      if (ch == 0 || ends[ch] > end_hi) end_hi = ends[ch];
    end
  end
  note($sformatf("START latency %0d, closing PREAs %0d to %0d cycles after the first command",
                 latency, end_lo, end_hi));

  // Coarse steps up to the closing PREA, then every cycle around the end of the tRP window
  for (int offset = int'(end_lo) - 12; offset < int'(end_lo) + slow.t_rp - 12; offset += 6)
    offsets.push_back(offset);
  for (int offset = int'(end_lo) + slow.t_rp - 12; offset <= int'(end_hi) + slow.t_rp + 2; offset++)
    offsets.push_back(offset);

  foreach (offsets[k]) begin
    logic [31:0] status;
    logic [31:0] value;
    longint first;
    longint last[CHANNELS];
    string label = $sformatf("offset %0d", offsets[k]);

    // A at once after the last B
    for (int ch = 0; ch < CHANNELS; ch++) `AQ_GET(ch, last[ch], array.last_handshake)
    `AQ_ON_CHANNEL(LATE, array.late_reads.delete())
    reconfigure(slow);
    start_test();
    start_done = cycle;
    do begin
      @(negedge clk);
      `AQ_GET(0, first, array.first_command)
    end while (first < 0 && cycle - start_done < 10_000);
    while (cycle < first + offsets[k]) @(negedge clk);
    reg_write(REG_CTRL, 32'h2);
    wait_not_busy(200_000, status);
    if (status[4]) fail($sformatf("%s: CHECK_FAIL set, STATUS %08h", label, status));
    expect_models_clean($sformatf("in A at %s", label));
    expect_closed();
    check_start_gap(fast, slow, last, start_done, latency, GAP_ANY, $sformatf("A at %s", label));
    reg_read(REG_ERROR, value);
    expect_equal(value[20], 0, $sformatf("%s: ERROR.CHAN_ERROR", label));
    reg_read(REG_CHAN_ENDED, value);
    expect_equal(value[CHANNELS-1:0], cfg.chan_enable, $sformatf("%s: CHAN_ENDED", label));

    // Each channel's end against the ABORT's PREADY cycle
    for (int ch = 0; ch < CHANNELS; ch++) begin
      longint closing;
      longint window;
      int want_state;
      `AQ_GET(ch, closing, array.t_prea_all)
      window = closing + ((slow.t_rp > 2) ? slow.t_rp - 2 : 0);
      want_state = (abort_pready <= window) ? int'(CH_ABORTED) : int'(CH_DONE);
      reg_read(REG_CHAN_BASE + 16'(ch * CHAN_WINDOW) + CH_STATUS, value);
      if (int'(value[2:0]) != want_state)
        fail($sformatf("%s ch%0d: state %0d with ABORT PREADY in %0d, closing PREA in %0d, expected %0d",
                       label, ch, value[2:0], abort_pready, closing, want_state));
      if (want_state == int'(CH_DONE)) dones[ch]++;
      else if (abort_pready > closing) tail_aborts[ch]++;
      if (ch == 0)
        note($sformatf("%s: ABORT PREADY %0d cycles after the closing PREA of ch0, state %0d",
                       label, abort_pready - closing, value[2:0]));
    end

    // B at once
    for (int ch = 0; ch < CHANNELS; ch++) `AQ_GET(ch, last[ch], array.last_handshake)
    reconfigure(fast);
    `AQ_ON_CHANNEL(LATE, array.late_reads[5] = 20)
    start_test();
    start_done = cycle;
    wait_not_busy(200_000, status);
    expect_models_clean($sformatf("in B after %s", label));
    expect_closed();
    check_start_gap(slow, fast, last, start_done, latency, GAP_OLD, $sformatf("B after %s", label));
    check_first_refresh(fast, $sformatf("B after %s", label));
    check_results();
    begin
      longint unsigned late;
      reg_read64(REG_CHAN_BASE + 16'(LATE * CHAN_WINDOW) + CH_LATE_LO, late);
      if (late == 0) fail($sformatf("B after %s: no late return on ch%0d", label, LATE));
    end
  end

  // Both ends must occur, including an abort after the closing PREA
  for (int ch = 0; ch < CHANNELS; ch++) begin
    note($sformatf("ch%0d: %0d runs ended done, %0d aborted after the closing PREA", ch, dones[ch],
                   tail_aborts[ch]));
    if (dones[ch] == 0 || tail_aborts[ch] == 0)
      fail($sformatf("ch%0d: the sweep did not cross the end of the tRP window", ch));
  end
endtask

task automatic run_cfg_test(string name, output bit found);
  found = 1;
  case (name)
    "cfg_timing_lowered": test_cfg_timing(0);
    "cfg_timing_raised": test_cfg_timing(1);
    "cfg_after_isolation": test_cfg_after_isolation();
    "cfg_read_scramble": test_cfg_read_scramble();
    "cfg_after_abort": test_cfg_after_abort();
    default: found = 0;
  endcase
endtask
