// Corner probes of logging, classing, abort and analysis

// Fail FIFO heads taken out during a test, per channel
logic [127:0] probe_heads[CHANNELS][$];
longint unsigned probe_column_bins[int];
longint unsigned probe_row_bins[int];

function automatic tb_cfg_t probe_cfg();
  tb_cfg_t c = default_cfg();
  c.row_bits = 5;
  c.col_bits = 4;
  return c;
endfunction

function automatic logic [15:0] chan_reg(int ch, logic [7:0] offset);
  return REG_CHAN_BASE + 16'(ch * CHAN_WINDOW) + 16'(offset);
endfunction

function automatic logic [15:0] ana_reg(int ch, logic [7:0] offset);
  return REG_ANA_BASE + 16'(ch * CHAN_WINDOW) + 16'(offset);
endfunction

// Compare a head, as four register words, with a predicted record
function automatic bit head_matches(logic [127:0] head, fail_record_t r);
  logic [DATA_W-1:0] mask = '0;
  mask[31:0] = head[63:32];
  if (DATA_W > 32) mask[DATA_W-1:DATA_W-32] = head[127:96];
  return head[31] && int'(head[16:0]) == r.row && int'(head[22:17]) == r.col &&
      int'(head[26:23]) == r.bank && mask == r.mask && int'(head[70:64]) == r.popcount &&
      int'(head[79:72]) == r.pattern && int'(head[88:80]) == r.pc &&
      head[90:89] == r.fclass && head[91] == r.parity_err;
endfunction

task automatic read_head(int ch, bit by_tap, output logic [127:0] head);
  logic [31:0] value;
  for (int k = 0; k < 4; k++) begin
    if (by_tap) tap_read(chan_reg(ch, CH_HEAD0 + 8'(4 * k)), value);
    else reg_read(chan_reg(ch, CH_HEAD0 + 8'(4 * k)), value);
    head[32*k+:32] = value;
  end
endtask

task automatic pop_head(int ch, bit by_tap);
  if (by_tap) tap_write(chan_reg(ch, CH_FIFO_POP), 32'h1);
  else reg_write(chan_reg(ch, CH_FIFO_POP), 32'h1);
endtask

// Take records out of one channel's FIFO while the engine is busy, then empty it
task automatic pop_while_busy(int ch, bit by_tap);
  logic [127:0] head;
  probe_heads[ch].delete();
  while (busy) begin
    read_head(ch, by_tap, head);
    if (head[31]) begin
      probe_heads[ch].push_back(head);
      pop_head(ch, by_tap);
    end else begin
      repeat (8) @(posedge clk);
    end
  end
  repeat (20) @(posedge clk);
  do begin
    read_head(ch, by_tap, head);
    if (head[31]) begin
      probe_heads[ch].push_back(head);
      pop_head(ch, by_tap);
    end
  end while (head[31]);
  note($sformatf("ch%0d: %0d records taken out by %s", ch, probe_heads[ch].size(),
                 by_tap ? "the TAP" : "APB"));
endtask

// Counters of one channel against its scoreboard, with the dropped count given
task automatic check_counters(int ch, int state, longint unsigned dropped);
  sb_counts_t expected;
  logic [31:0] value;
  longint unsigned counter;
  int model_errors;

  `AQ_GET(ch, expected, board.counts())
  `AQ_GET(ch, model_errors, array.errors)
  expect_equal(model_errors, 0, $sformatf("ch%0d array port rule violations", ch));
  expect_equal(expected.errors, 0, $sformatf("ch%0d operation stream mismatches", ch));
  reg_read(chan_reg(ch, CH_STATUS), value);
  expect_equal(value[2:0], state, $sformatf("ch%0d state", ch));
  expect_equal(value[6:4], expected.error, $sformatf("ch%0d error code", ch));

  reg_read64(chan_reg(ch, CH_FAIL_WORDS_LO), counter);
  expect_equal(counter, expected.fail_words, $sformatf("ch%0d failing words", ch));
  reg_read64(chan_reg(ch, CH_FAIL_BITS_LO), counter);
  expect_equal(counter, expected.fail_bits, $sformatf("ch%0d failing bits", ch));
  reg_read64(chan_reg(ch, CH_PARITY_LO), counter);
  expect_equal(counter, expected.parity, $sformatf("ch%0d parity errors", ch));
  reg_read64(chan_reg(ch, CH_LATE_LO), counter);
  expect_equal(counter, expected.late, $sformatf("ch%0d late returns", ch));
  reg_read64(chan_reg(ch, CH_SPURIOUS_LO), counter);
  expect_equal(counter, expected.spurious, $sformatf("ch%0d spurious returns", ch));
  reg_read64(chan_reg(ch, CH_INTERMIT_LO), counter);
  expect_equal(counter, expected.intermittent, $sformatf("ch%0d intermittent words", ch));
  reg_read64(chan_reg(ch, CH_REREADS_LO), counter);
  expect_equal(counter, expected.rereads, $sformatf("ch%0d re-reads", ch));
  reg_read64(chan_reg(ch, CH_DROPPED_LO), counter);
  expect_equal(counter, dropped, $sformatf("ch%0d dropped records", ch));
  if (state == int'(CH_DONE)) begin
    reg_read64(chan_reg(ch, CH_STEPS_LO), counter);
    expect_equal(counter, reference.steps() + expected.reread_issues, $sformatf("ch%0d steps", ch
                 ));
  end
endtask

// Records taken out must be the predicted records in order, with the first 64 never dropped
task automatic check_taken(int ch);
  int records;
  int next = 0;
  longint unsigned dropped;
  logic [31:0] value;

  `AQ_GET(ch, records, board.record_count())
  foreach (probe_heads[ch][i]) begin
    fail_record_t r;
    bit found = 0;
    while (next < records && !found) begin
      `AQ_GET(ch, r, board.record_at(next))
      found = head_matches(probe_heads[ch][i], r);
      next++;
    end
    if (!found) begin
      fail($sformatf("ch%0d: record %0d taken out (row %0d col %0d bank %0d) is not the next predicted one",
                     ch, i, probe_heads[ch][i][16:0], probe_heads[ch][i][22:17],
                     probe_heads[ch][i][26:23]));
      break;
    end
    if (i < FAIL_FIFO_DEPTH && next != i + 1)
      fail($sformatf("ch%0d: record %0d taken out is predicted record %0d", ch, i, next - 1));
  end

  // Count the records not taken out as dropped
  dropped = longint'(records) - longint'(probe_heads[ch].size());
  note($sformatf("ch%0d: %0d records predicted, %0d taken out, %0d dropped", ch, records,
                 probe_heads[ch].size(), dropped));
  check_counters(ch, int'(CH_DONE), dropped);
  reg_read(chan_reg(ch, CH_FIFO_STATUS), value);
  expect_equal(value[6:0], 0, $sformatf("ch%0d FIFO level after emptying", ch));
  expect_equal(value[8], 0, $sformatf("ch%0d FIFO full after emptying", ch));
  expect_equal(value[9], dropped != 0, $sformatf("ch%0d FIFO overflow flag", ch));
  reg_read(chan_reg(ch, CH_STATUS), value);
  expect_equal(value[18:16], {dropped != 0, 2'b00}, $sformatf("ch%0d CH_STATUS FIFO bits", ch));
endtask

// Pops during a fail storm, by APB on one channel and by the TAP on another
// Each pop from APB takes about 25 cycles and records arrive every cycle, so most pops meet a
// record that reaches a full FIFO.
task automatic test_pop_storm();
  tb_cfg_t c = default_cfg();
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.storm = 1)
  `AQ_ON_CHANNEL(2, array.set_backpressure(60, 50))
  code.delete();
  write_read(code, full_region(), 0, 3);
  load_program(code);
  start_test();

  // Pop while the storm runs
  fork
    pop_while_busy(0, 0);
    pop_while_busy(1, 1);
  join
  wait_idle(10_000);
  repeat (20) @(posedge clk);

  // Compare the taken records and the counters
  check_taken(0);
  check_taken(1);
  for (int ch = 2; ch < CHANNELS; ch++) check_channel(ch);
  for (int ch = 0; ch < CHANNELS; ch++) check_histograms(ch, cfg.banks_m1 + 1);
  check_gfail();
  if (probe_heads[0].size() <= FAIL_FIFO_DEPTH)
    fail("APB took out no record past the first 64, so no pop met a full FIFO");
endtask

// Intermittent cells on the channel of a given index, spread over both banks
task automatic inject_intermittent(int ch, int count);
  fault_t f;
  for (int i = 0; i < count; i++) begin
    f = empty_fault();
    f.cls = FLT_INTERMITTENT;
    f.bank = i % 2;
    f.prow = (3 * i + ch) % (1 << cfg.row_bits);
    f.pcol = (5 * i + 1) % (1 << cfg.col_bits);
    f.bit_index = (7 * i + 2) % DATA_W;
    f.param = 2 + i % 3;
    inject(ch, f);
  end
endtask

// Re-read classing with channels of very different fail rates
task automatic test_storm_reread();
  tb_cfg_t c = default_cfg();
  sb_counts_t counts;
  c.reread = 2;
  configure(c);
  clear_arrays();

  note("ch0 storm, ch1 intermittent cells, ch2 storm from mid-test, ch3 single faults");
  `AQ_ON_CHANNEL(0, array.storm = 1)
  inject_intermittent(1, 12);
  inject_march_faults(1);
  g_chan[2].array.storm_from = g_chan[2].array.cycle + 3000;
  inject_march_faults(3);
  `AQ_ON_CHANNEL(0, array.set_backpressure(85, 70))
  `AQ_ON_CHANNEL(3, array.set_backpressure(60, 60))
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  run_and_check(600_000, 1);

  counts = g_chan[1].board.counts();
  if (counts.intermittent == 0) fail("no word of ch1 was classed intermittent");
  counts = g_chan[0].board.counts();
  if (counts.dropped == 0) fail("the storm on ch0 dropped no record");
endtask

// Lockstep with one channel in a fail storm under re-read classing
task automatic test_lockstep_storm();
  tb_cfg_t c = default_cfg();
  c.lockstep = 1;
  c.reread = 1;
  configure(c);
  clear_arrays();
  note("lockstep, ch0 storm, ch1 intermittent cells, ch2 single faults, ch3 backpressure");
  `AQ_ON_CHANNEL(0, array.storm = 1)
  inject_intermittent(1, 10);
  inject_march_faults(2);
  `AQ_ON_CHANNEL(3, array.set_backpressure(50, 40))
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  run_and_check(600_000, 1);
endtask

// Expected bins of one channel, kept for a later compare
task automatic keep_bins(int ch);
  int records;
  probe_column_bins.delete();
  probe_row_bins.delete();
  `AQ_GET(ch, records, board.record_count())
  for (int i = 0; i < records; i++) begin
    fail_record_t r;
    `AQ_GET(ch, r, board.record_at(i))
    probe_column_bins[r.bank*64+r.col]++;
    probe_row_bins[(r.row>>cfg.row_bin_shift)&255]++;
  end
endtask

task automatic compare_kept_bins(int ch, int banks);
  logic [31:0] value;
  reg_write(chan_reg(ch, CH_HIST_ADDR), 32'h0);
  for (int i = 0; i < banks * 64; i++) begin
    reg_read(chan_reg(ch, CH_HIST_DATA), value);
    expect_equal(value, probe_column_bins.exists(i) ? probe_column_bins[i] : 0, $sformatf(
                 "ch%0d kept column bin %0d", ch, i));
  end
  reg_write(chan_reg(ch, CH_HIST_ADDR), 32'h1_0000);
  for (int i = 0; i < 256; i++) begin
    reg_read(chan_reg(ch, CH_HIST_DATA), value);
    expect_equal(value, probe_row_bins.exists(i) ? probe_row_bins[i] : 0, $sformatf(
                 "ch%0d kept row bin %0d", ch, i));
  end
endtask

// A storm test, then a clean test started at once with one channel left out
// The left-out channel must keep every result of the storm, and the others must start clean.
task automatic test_storm_then_start();
  tb_cfg_t c = default_cfg();
  sb_counts_t kept;
  fail_record_t kept_records[$];
  logic [31:0] value;
  longint unsigned counter;
  logic [127:0] head;
  int records;
  int left_out = 1;

  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.storm = 1)
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  wait_idle(400_000);

  // Keep what the left-out channel must still show
  `AQ_GET(left_out, kept, board.counts())
  `AQ_GET(left_out, records, board.record_count())
  for (int i = 0; i < records; i++) begin
    fail_record_t r;
    `AQ_GET(left_out, r, board.record_at(i))
    kept_records.push_back(r);
  end
  keep_bins(left_out);

  // Start the clean test at once
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) if (ch != left_out) inject_march_faults(ch);
  c.chan_enable = '1;
  c.chan_enable[left_out] = 0;
  cfg.chan_enable = c.chan_enable;
  reg_write(REG_CHAN_ENABLE, 32'(c.chan_enable));
  start_test();
  run_and_check(400_000, 1);
  expect_closed();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    if (ch == left_out) continue;
    reg_read(chan_reg(ch, CH_STATUS), value);
    expect_equal(value[18], 0, $sformatf("ch%0d overflow flag after the clean test", ch));
    reg_read(chan_reg(ch, CH_FIFO_STATUS), value);
    expect_equal(value[9], 0, $sformatf("ch%0d FIFO_STATUS overflow after the clean test", ch));
    check_alloc_order(ch);
  end

  // Check the left-out channel against the storm
  note($sformatf("ch%0d left out after %0d storm records", left_out, records));
  reg_read(chan_reg(left_out, CH_STATUS), value);
  expect_equal(value[2:0], CH_DISABLED, $sformatf("ch%0d state while left out", left_out));
  expect_equal(value[18:16], 3'b111, $sformatf("ch%0d FIFO bits while left out", left_out));
  reg_read64(chan_reg(left_out, CH_FAIL_WORDS_LO), counter);
  expect_equal(counter, kept.fail_words, $sformatf("ch%0d kept failing words", left_out));
  reg_read64(chan_reg(left_out, CH_FAIL_BITS_LO), counter);
  expect_equal(counter, kept.fail_bits, $sformatf("ch%0d kept failing bits", left_out));
  reg_read64(chan_reg(left_out, CH_DROPPED_LO), counter);
  expect_equal(counter, kept.dropped, $sformatf("ch%0d kept dropped records", left_out));
  reg_read64(chan_reg(left_out, CH_STEPS_LO), counter);
  if (counter == 0) fail($sformatf("ch%0d steps cleared while left out", left_out));
  check_alloc_records(left_out, kept_records);
  compare_kept_bins(left_out, cfg.banks_m1 + 1);
  reg_read(chan_reg(left_out, CH_FIFO_STATUS), value);
  expect_equal(value[6:0], FAIL_FIFO_DEPTH, $sformatf("ch%0d kept FIFO level", left_out));
  for (int i = 0; i < FAIL_FIFO_DEPTH; i++) begin
    read_head(left_out, 0, head);
    if (!head_matches(head, kept_records[i]))
      fail($sformatf("ch%0d kept record %0d differs (row %0d col %0d bank %0d)", left_out, i,
                     head[16:0], head[22:17], head[26:23]));
    pop_head(left_out, 0);
  end
endtask

// CHAN_ABORT of the storm channel while the others run, then a repair and a test at once
task automatic test_chan_abort_storm();
  tb_cfg_t c = default_cfg();
  logic [31:0] status;
  logic [31:0] value;
  int writes_before;

  c.reread = 2;
  configure(c);
  clear_arrays();
  clear_expected_records();
  `AQ_ON_CHANNEL(0, array.storm = 1)
  for (int ch = 1; ch < CHANNELS; ch++) inject_march_faults(ch);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  repeat (1500) @(posedge clk);
  note("CHAN_ABORT of ch0");
  reg_write(REG_CHAN_ABORT, 32'h1);
  wait_done(300_000, status);
  repeat (20) @(posedge clk);
  expect_equal(status[4:0], 5'b01000, "STATUS after the test with ch0 aborted");
  check_channel(0, int'(CH_ABORTED));
  for (int ch = 1; ch < CHANNELS; ch++) check_channel(ch);
  check_gfail();
  reg_read(REG_ERROR, value);
  expect_equal(value, 0, "ERROR after CHAN_ABORT");

  // Check the incomplete analysis of the aborted channel
  check_incomplete_analysis(0);
  for (int ch = 1; ch < CHANNELS; ch++) check_alloc_order(ch);

  // Expect both repair commands refused
  writes_before = fuse.writes;
  reg_write(REG_CTRL, 32'h8);
  expect_repair_result(REP_NOT_COMPLETE, 0, "soft repair after CHAN_ABORT");
  reg_write(REG_CTRL, 32'h10);
  expect_repair_result(REP_NOT_COMPLETE, 1, "fuse programming after CHAN_ABORT");
  expect_equal(fuse.writes - writes_before, 0, "fuse words written after CHAN_ABORT");

  // Start a clean test as soon as the repair command has ended
  note("test at once after the refused repairs");
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  start_test();
  run_and_check(300_000, 1);
  for (int ch = 0; ch < CHANNELS; ch++) check_alloc_order(ch);
endtask

// Must-repair front end and allocator of one bank, as the analyzer section models the store
// Row and column lists are kept in promotion order, and the cover follows the search order.
class aq_probe_bank;
  int free_rows;
  int free_cols;
  int must_rows[$];
  int must_cols[$];
  bit valid[64];
  int entry_row[64];
  int entry_col[64];
  bit unrepairable = 0;
  longint unsigned analyzed = 0;
  longint unsigned dropped = 0;
  int cover_rows[$];
  int cover_cols[$];
  bit covered = 0;
  string reason = "";
  int last_index = -1;
  int index = -1;

  function new(int rows, int cols);
    free_rows = rows;
    free_cols = cols;
    foreach (valid[i]) valid[i] = 0;
  endfunction

  function bit listed(int values[$], int value);
    foreach (values[i]) if (values[i] == value) return 1;
    return 0;
  endfunction

  function int rows_left();
    return free_rows - must_rows.size();
  endfunction

  function int cols_left();
    return free_cols - must_cols.size();
  endfunction

  function int in_row(int row);
    int count = 0;
    foreach (valid[i]) if (valid[i] && entry_row[i] == row) count++;
    return count;
  endfunction

  function int in_col(int col);
    int count = 0;
    foreach (valid[i]) if (valid[i] && entry_col[i] == col) count++;
    return count;
  endfunction

  function int sparse();
    int count = 0;
    foreach (valid[i]) count += valid[i];
    return count;
  endfunction

  // Promote a line and free its entries
  function void promote(bit column, int line);
    if (!column && rows_left() == 0 || column && cols_left() == 0) begin
      unrepairable = 1;
      reason = $sformatf("%s %0d promoted with no spare left", column ? "column" : "row", line);
      return;
    end
    if (column) must_cols.push_back(line);
    else must_rows.push_back(line);
    foreach (valid[i]) if (valid[i] && (column ? entry_col[i] : entry_row[i]) == line) valid[i] = 0;
  endfunction

  // Check the remaining entries in ascending order, starting again after each promotion
  function void cascade();
    bit promoted;
    do begin
      promoted = 0;
      for (int i = 0; i < 64 && !promoted && !unrepairable; i++) begin
        if (!valid[i]) continue;
        if (in_row(entry_row[i]) > cols_left()) begin
          promote(0, entry_row[i]);
          promoted = 1;
        end else if (in_col(entry_col[i]) > rows_left()) begin
          promote(1, entry_col[i]);
          promoted = 1;
        end
      end
    end while (promoted && !unrepairable);
  endfunction

  function void take(int row, int col);
    int slot = -1;
    index++;
    if (unrepairable) begin
      dropped++;
      return;
    end
    analyzed++;
    last_index = index;
    if (listed(must_rows, row) || listed(must_cols, col)) return;
    foreach (valid[i]) if (valid[i] && entry_row[i] == row && entry_col[i] == col) return;

    // Promote the fail's own lines, the row first
    if (in_row(row) + 1 > cols_left()) begin
      promote(0, row);
      if (!unrepairable) cascade();
    end else if (in_col(col) + 1 > rows_left()) begin
      promote(1, col);
      if (!unrepairable) cascade();
    end else begin
      foreach (valid[i]) if (!valid[i] && slot < 0) slot = i;
      if (slot < 0) begin
        unrepairable = 1;
        reason = "store full";
        return;
      end
      valid[slot] = 1;
      entry_row[slot] = row;
      entry_col[slot] = col;
    end
    if (!unrepairable && sparse() > 2 * rows_left() * cols_left()) begin
      unrepairable = 1;
      reason = $sformatf("%0d sparse faults past the bound of %0d rows and %0d columns", sparse(),
                         rows_left(), cols_left());
    end
  endfunction

  function int first_uncovered(int rows[$], int cols[$]);
    for (int i = 0; i < 64; i++)
      if (valid[i] && !listed(rows, entry_row[i]) && !listed(cols, entry_col[i])) return i;
    return -1;
  endfunction

  // Branch on the lowest uncovered entry, row first, and keep only a strictly smaller cover
  function void allocate();
    int kinds[$];
    int rows[$];
    int cols[$];
    int best = 1000;
    bit descend = 1;
    int entry;
    covered = 0;
    if (unrepairable) return;
    while (1) begin
      if (descend) begin
        entry = first_uncovered(rows, cols);
        if (entry < 0) begin
          if (kinds.size() < best) begin
            best = kinds.size();
            cover_rows = rows;
            cover_cols = cols;
            covered = 1;
          end
          descend = 0;
        end else if (rows.size() < rows_left() && kinds.size() + 1 < best) begin
          kinds.push_back(0);
          rows.push_back(entry_row[entry]);
        end else if (cols.size() < cols_left() && kinds.size() + 1 < best) begin
          kinds.push_back(1);
          cols.push_back(entry_col[entry]);
        end else begin
          descend = 0;
        end
      end else begin
        int kind;
        if (kinds.size() == 0) break;
        kind = kinds.pop_back();
        if (kind == 1) begin
          void'(cols.pop_back());
        end else begin
          void'(rows.pop_back());
          entry = first_uncovered(rows, cols);
          if (cols.size() < cols_left() && kinds.size() + 1 < best) begin
            kinds.push_back(1);
            cols.push_back(entry_col[entry]);
            descend = 1;
          end
        end
      end
    end
    if (!covered) unrepairable = 1;
  endfunction
endclass

// Verdicts, EARLY, counters and the ordered allocation of every bank of one channel
task automatic check_alloc_order(int ch);
  fail_record_t records[$];
  int count;
  `AQ_GET(ch, count, board.record_count())
  for (int i = 0; i < count; i++) begin
    fail_record_t r;
    `AQ_GET(ch, r, board.record_at(i))
    records.push_back(r);
  end
  check_alloc_records(ch, records);
endtask

// Fails of every unrepairable bank around the one that made it so
task automatic show_fails_near(int ch, fail_record_t records[$], aq_probe_bank model[BANKS]);
  for (int bank = 0; bank < BANKS; bank++) begin
    int seen = -1;
    if (!model[bank].unrepairable) continue;
    foreach (records[i]) begin
      if (records[i].bank != bank) continue;
      seen++;
      if (seen >= model[bank].last_index - 3 && seen <= model[bank].last_index + 3)
        note($sformatf("ch%0d bank %0d fail %0d (record %0d): row %0d column %0d", ch, bank, seen,
                       i, records[i].row, records[i].col));
    end
  end
endtask

task automatic check_alloc_records(int ch, fail_record_t records[$]);
  aq_probe_bank model[BANKS];
  logic [31:0] value;
  logic [31:0] verdicts;
  logic [31:0] early;
  longint unsigned analyzed = 0;
  longint unsigned dropped = 0;
  longint unsigned counter;
  logic [BANKS-1:0] early_expected = '0;

  for (int bank = 0; bank < BANKS; bank++)
    model[bank] = new(SPARE_ROWS - used_rows(ch, bank), SPARE_COLS - used_cols(ch, bank));
  foreach (records[i]) model[records[i].bank].take(records[i].row, records[i].col);
  for (int bank = 0; bank < BANKS; bank++) begin
    if (model[bank].unrepairable)
      note($sformatf("ch%0d bank %0d unrepairable at its fail %0d of %0d: %s", ch, bank,
                     model[bank].last_index, model[bank].index + 1, model[bank].reason));
    early_expected[bank] = model[bank].unrepairable;
    analyzed += model[bank].analyzed;
    dropped += model[bank].dropped;
    model[bank].allocate();
  end

  analyzer_read(ch, 8'h04, verdicts);
  analyzer_read(ch, 8'h0C, early);
  expect_equal(early[BANKS-1:0], early_expected, $sformatf("ch%0d EARLY", ch));
  reg_read(ana_reg(ch, 8'h50), value);
  counter = value;
  reg_read(ana_reg(ch, 8'h5C), value);
  counter |= longint'(value) << 32;
  expect_equal(counter, analyzed, $sformatf("ch%0d ANALYZED", ch));
  if (counter != analyzed) show_fails_near(ch, records, model);
  reg_read(ana_reg(ch, 8'h54), value);
  counter = value;
  reg_read(ana_reg(ch, 8'h60), value);
  counter |= longint'(value) << 32;
  expect_equal(counter, dropped, $sformatf("ch%0d DROPPED", ch));

  for (int bank = 0; bank < BANKS; bank++) begin
    logic [3:0] verdict;
    int rows[$];
    int cols[$];
    logic [31:0] count;
    if (bank < 8) verdict = verdicts[4*bank+:4];
    else begin
      analyzer_read(ch, 8'h08, value);
      verdict = value[4*(bank-8)+:4];
    end
    expect_equal(verdict, model[bank].unrepairable ? 4'h7 : 4'h6, $sformatf(
                 "ch%0d bank %0d verdict and complete bit", ch, bank));
    if (model[bank].unrepairable) continue;

    // List the must-repair lines first, then the cover
    rows = model[bank].must_rows;
    foreach (model[bank].cover_rows[i]) rows.push_back(model[bank].cover_rows[i]);
    cols = model[bank].must_cols;
    foreach (model[bank].cover_cols[i]) cols.push_back(model[bank].cover_cols[i]);
    reg_write(ana_reg(ch, 8'h10), 32'(bank));
    analyzer_read(ch, 8'h14, count);
    expect_equal(count[3:0], rows.size(), $sformatf("ch%0d bank %0d new spare rows", ch, bank));
    expect_equal(count[10:8], cols.size(), $sformatf("ch%0d bank %0d new spare columns", ch, bank
                 ));
    foreach (rows[i]) begin
      analyzer_read(ch, 8'h20 + 8'(4 * i), value);
      expect_equal(value, rows[i], $sformatf("ch%0d bank %0d ALLOC_ROW%0d", ch, bank, i));
    end
    foreach (cols[i]) begin
      analyzer_read(ch, 8'h40 + 8'(4 * i), value);
      expect_equal(value, cols[i], $sformatf("ch%0d bank %0d ALLOC_COL%0d", ch, bank, i));
    end
    for (int i = rows.size(); i < SPARE_ROWS; i++) begin
      analyzer_read(ch, 8'h20 + 8'(4 * i), value);
      expect_equal(value, 0, $sformatf("ch%0d bank %0d unused ALLOC_ROW%0d", ch, bank, i));
    end
    if (rows.size() + cols.size() > 0)
      note($sformatf("ch%0d bank %0d: must rows %p, must columns %p, cover rows %p, columns %p",
                     ch, bank, model[bank].must_rows, model[bank].must_cols,
                     model[bank].cover_rows, model[bank].cover_cols));
  end
  note($sformatf("ch%0d: %0d records, %0d analyzed, %0d dropped, EARLY %0h", ch, records.size(),
                 analyzed, dropped, early_expected));
endtask

// Random fail map of one bank, from lines of several lengths and scattered cells
task automatic random_bank_map(aq_rand rng, int ch, int bank);
  int rows = 1 << cfg.row_bits;
  int cols = 1 << cfg.col_bits;
  bit used[int];
  int lines;

  // Add partial word lines, in a quarter of the banks more than the spare rows
  lines = rng.chance(25) ? 6 + rng.below(5) : rng.below(4);
  for (int i = 0; i < lines; i++) begin
    int row = rng.below(rows);
    int length = 2 + rng.below(cols - 1);
    int first = rng.below(cols);
    for (int k = 0; k < length; k++) used[row*cols+(first+k)%cols] = 1;
  end

  // Add partial bit lines
  lines = rng.below(3);
  for (int i = 0; i < lines; i++) begin
    int col = rng.below(cols);
    int length = 2 + rng.below(12);
    int first = rng.below(rows);
    for (int k = 0; k < length; k++) used[((first+k)%rows)*cols+col] = 1;
  end

  // Add scattered cells
  lines = rng.below(24);
  for (int i = 0; i < lines; i++) used[rng.below(rows)*cols+rng.below(cols)] = 1;

  foreach (used[word])
    stuck_cell(ch, bank, word / cols, word % cols, rng.below(DATA_W), rng.below(2));
endtask

// Analyzer outcome and allocation order against the front-end model, over seeded maps
task automatic test_alloc_order();
  tb_cfg_t c = probe_cfg();
  aq_rand rng;
  int seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  rng = new(32'h5EED_0000 + seed);
  prepare(c);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  for (int round = 0; round < 6; round++) begin
    note($sformatf("round %0d", round));
    clear_arrays();
    for (int ch = 0; ch < CHANNELS; ch++)
      for (int bank = 0; bank <= cfg.banks_m1; bank++) random_bank_map(rng, ch, bank);
    start_test();
    run_and_check(600_000);
    for (int ch = 0; ch < CHANNELS; ch++) check_alloc_order(ch);
  end
endtask

// Directed cascades, with lines at their limits and lines that take spares of the other kind
task automatic test_alloc_cascade();
  tb_cfg_t c = probe_cfg();
  prepare(c);
  clear_arrays();

  // Promote column 9 of ch0 bank 0, which takes rows 2 to 5 past three spare columns
  for (int row = 2; row <= 5; row++)
    for (int k = 0; k < 4; k++) stuck_cell(0, 0, row, 10 + k, 1, 1);
  for (int row = 16; row <= 24; row++) stuck_cell(0, 0, row, 9, 2, 0);

  // Take row 7 and column 4 of ch0 bank 1 past their limits with one fail
  for (int k = 0; k < 4; k++) stuck_cell(0, 1, 7, k, 3, 1);
  for (int row = 8; row < 16; row++) stuck_cell(0, 1, row, 4, 3, 1);
  stuck_cell(0, 1, 7, 4, 5, 1);

  // Fill the bound of 64 sparse cells in ch1 bank 0 and pass it by one in bank 1
  for (int row = 0; row < 16; row++)
    for (int k = 0; k < 4; k++) stuck_cell(1, 0, row, (row + 4 * k) % 16, 6, 0);
  for (int row = 0; row < 16; row++)
    for (int k = 0; k < 4; k++) stuck_cell(1, 1, row, (row + 4 * k) % 16, 6, 0);
  stuck_cell(1, 1, 20, 3, 6, 1);

  // Cross eight word lines with four bit lines on ch2, and put nine word lines in bank 1
  for (int i = 0; i < 8; i++) word_line(2, 0, 3 * i + 1);
  for (int i = 0; i < 4; i++) column_line_fail(2, 0, 2 * i + 3, 0, 31);
  for (int i = 0; i < 9; i++) word_line(2, 1, 3 * i);

  // Promote four columns of ch3, then a row with no spare column left
  for (int col = 0; col < 4; col++) column_line_fail(3, 0, col, col, col + 9);
  for (int k = 0; k < 5; k++) stuck_cell(3, 0, 30, 5 + k, 7, 1);

  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  run_and_check(600_000);
  for (int ch = 0; ch < CHANNELS; ch++) check_alloc_order(ch);
endtask

// Seven word lines and three short bit lines leave one spare row and one spare column, so the
// third sparse cell after them passes the bound of two
task automatic bound_map(int ch, int bank, int last_row);
  for (int row = 0; row < 7; row++) word_line(ch, bank, row);
  for (int col = 0; col < 3; col++) begin
    stuck_cell(ch, bank, 8 + 2 * col, col, 4, 1);
    stuck_cell(ch, bank, 9 + 2 * col, col, 4, 1);
  end
  stuck_cell(ch, bank, 20, 5, 6, 1);
  stuck_cell(ch, bank, 22, 7, 6, 1);
  stuck_cell(ch, bank, last_row, 9, 6, 1);
endtask

// A bank passes the sparse bound with its last new fault, or with a fault followed at once by
// another new fault of the same row
task automatic test_bound_passed();
  tb_cfg_t c = probe_cfg();
  prepare(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    bound_map(ch, 0, 24 + ch);
    bound_map(ch, 1, 24 + ch);
    for (int k = 1; k <= ch; k++) stuck_cell(ch, 1, 24 + ch, 9 + k, 6, 1);
  end
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  run_and_check(600_000);
  for (int ch = 0; ch < CHANNELS; ch++) check_alloc_order(ch);
endtask

// One bank programmed through a GEOMETRY write with bank bits beyond the build
task automatic test_one_bank();
  tb_cfg_t c = probe_cfg();
  aq_rand rng = new(32'h0B0B_0001);
  logic [31:0] value;
  logic [31:0] geometry;

  prepare(c);
  geometry = geometry_word(c) & 32'h0000_FFFF | 32'hFFF8_0000;
  reg_write(REG_GEOMETRY, geometry);
  reg_read(REG_GEOMETRY, value);
  expect_equal(value, geometry_word(c) & 32'h0000_FFFF, "GEOMETRY with banks_m1 bits past the build");
  c.banks_m1 = 0;
  cfg = c;
  set_models(c);

  // Write other index fields past the build
  reg_write(REG_CHAN_ENABLE, 32'hFFFF_FFFF);
  reg_read(REG_CHAN_ENABLE, value);
  expect_equal(value, (64'h1 << CHANNELS) - 1, "CHAN_ENABLE with every bit written");
  reg_write(ana_reg(0, 8'h10), 32'hFFFF_FFF9);
  analyzer_read(0, 8'h10, value);
  expect_equal(value, 32'hFFFF_FFF9 & (BANKS - 1), "ALLOC_BANK with bits past the bank width");
  reg_write(ana_reg(0, 8'h10), 32'h0);

  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) random_bank_map(rng, ch, 0);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  run_and_check(600_000);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    check_histograms(ch, BANKS);
    check_alloc_order(ch);
  end
endtask

// Window rules: partial writes, read-only offsets, bin index wrap, pops by both ports
task automatic test_window_edges();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  logic [31:0] level;
  logic [127:0] head;
  int records;
  int bin = -1;
  int row_bin = -1;
  longint unsigned column_bins[int];
  longint unsigned row_bins[int];
  bit error;

  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  word_line(0, 1, 6);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);
  start_test();
  wait_done(300_000, value);
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++) check_channel(ch, int'(CH_DONE), ch != 0);
  check_gfail();
  `AQ_GET(0, records, board.record_count())
  if (records < 8) fail($sformatf("ch0 has %0d records, at least 8 are needed", records));
  for (int i = 0; i < records; i++) begin
    fail_record_t r;
    `AQ_GET(0, r, board.record_at(i))
    column_bins[r.bank*64+r.col]++;
    row_bins[r.row&255]++;
  end
  foreach (column_bins[i]) if (bin < 0) bin = i;
  foreach (row_bins[i]) if (row_bin < 0) row_bin = i;

  // Write part of a window register
  reg_read(chan_reg(0, CH_FIFO_STATUS), level);
  expect_equal(level[6:0], records, "ch0 FIFO level before the pops");
  apb.write_strb(chan_reg(0, CH_FIFO_POP), 32'hFFFF_FFFF, 4'h1, error);
  expect_equal(error, 1, "PSLVERR of a partial CH_FIFO_POP write");
  reg_read(chan_reg(0, CH_FIFO_STATUS), value);
  expect_equal(value[6:0], level[6:0], "FIFO level after a partial CH_FIFO_POP write");
  reg_write(chan_reg(0, CH_HIST_ADDR), 32'h5);
  apb.write_strb(chan_reg(0, CH_HIST_ADDR), 32'h0001_0077, 4'h1, error);
  expect_equal(error, 1, "PSLVERR of a partial CH_HIST_ADDR write");
  reg_read(chan_reg(0, CH_HIST_ADDR), value);
  expect_equal(value, 32'h5, "CH_HIST_ADDR after a partial write");

  // Write read-only offsets and read unlisted ones
  reg_write(chan_reg(0, CH_STATUS), 32'hFFFF_FFFF, 1);
  reg_write(chan_reg(0, CH_FAIL_WORDS_LO), 32'h0, 1);
  reg_read(chan_reg(0, CH_FAIL_WORDS_LO), value);
  expect_equal(value, records, "CH_FAIL_WORDS_LO after a refused write");
  reg_read(chan_reg(0, 8'h04), value, 1);
  expect_equal(value, 0, "unlisted channel offset 0x04");
  reg_write(ana_reg(0, 8'h04), 32'h0, 1);
  reg_read(ana_reg(0, 8'h18), value, 1);
  expect_equal(value, 0, "unlisted analyzer offset 0x18");
  reg_read(chan_reg(CHANNELS, CH_STATUS), value, 1);
  expect_equal(value, 0, "channel window past the build");
  reg_read(ana_reg(CHANNELS, 8'h00), value, 1);
  expect_equal(value, 0, "analyzer window past the build");

  // Select bins by the low index bits and wrap the index at 1,024
  reg_write(chan_reg(0, CH_HIST_ADDR), 32'(bin + BANKS * 64));
  reg_read(chan_reg(0, CH_HIST_DATA), value);
  expect_equal(value, column_bins[bin], $sformatf("column bin %0d through index %0d", bin,
                                                   bin + BANKS * 64));
  reg_write(chan_reg(0, CH_HIST_ADDR), 32'h1_0000 | 32'(row_bin + 512));
  reg_read(chan_reg(0, CH_HIST_DATA), value);
  expect_equal(value, row_bins[row_bin], $sformatf("row bin %0d through index %0d", row_bin,
                                                    row_bin + 512));
  reg_read(chan_reg(0, 8'h80), value);
  expect_equal(value, 0, "CH_HIST_DATA_HI of a small bin");
  reg_write(chan_reg(0, CH_HIST_ADDR), 32'h3FF);
  reg_read(chan_reg(0, CH_HIST_DATA), value);
  expect_equal(value, column_bins.exists(BANKS * 64 - 1) ? column_bins[BANKS*64-1] : 0,
               "column bin through index 1023");
  reg_read(chan_reg(0, CH_HIST_DATA), value);
  expect_equal(value, column_bins.exists(0) ? column_bins[0] : 0, "column bin 0 after the wrap");
  reg_read(chan_reg(0, CH_HIST_ADDR), value);
  expect_equal(value, 32'h1, "CH_HIST_ADDR after the wrap");

  // Pop twice by APB and twice by the TAP at once
  reg_read(chan_reg(0, CH_FIFO_STATUS), level);
  fork
    begin
      pop_head(0, 0);
      pop_head(0, 0);
    end
    begin
      pop_head(0, 1);
      pop_head(0, 1);
    end
  join
  reg_read(chan_reg(0, CH_FIFO_STATUS), value);
  expect_equal(value[6:0], level[6:0] - 4, "FIFO level after pops by both ports");
  read_head(0, 0, head);
  begin
    fail_record_t r;
    `AQ_GET(0, r, board.record_at(4))
    if (!head_matches(head, r)) fail("head after four pops is not predicted record 4");
  end

  // Pop past the last record
  for (int i = 0; i < int'(level[6:0]) - 4 + 3; i++) pop_head(0, i % 2);
  reg_read(chan_reg(0, CH_FIFO_STATUS), value);
  expect_equal(value[8:0], 0, "FIFO level and full bit after pops past empty");
  expect_equal(value[9], records > FAIL_FIFO_DEPTH, "FIFO overflow flag after pops past empty");
  read_head(0, 0, head);
  expect_equal(head[31:0], 0, "CH_HEAD0 of an empty FIFO");
  expect_equal(head[63:32], 0, "CH_HEAD1 of an empty FIFO");

  // Select repair records past the build
  reg_write(REG_REPAIR_BASE + 16'h04, 32'(CHANNELS) << 16);
  reg_read(REG_REPAIR_BASE + 16'h04, value);
  expect_equal(value, 32'(CHANNELS) << 16, "REP_REC_SEL of a channel past the build");
  reg_read(REG_REPAIR_BASE + 16'h08, value);
  expect_equal(value, 0, "REP_REC_DATA of a channel past the build");
  reg_read(REG_REPAIR_BASE + 16'h0C, value);
  expect_equal(value, 0, "REP_USED of a channel past the build");
  reg_write(REG_REPAIR_BASE + 16'h04, 32'hD);
  reg_read(REG_REPAIR_BASE + 16'h08, value);
  expect_equal(value, 0, "REP_REC_DATA of spare 13");
endtask

// Analyzer of a channel whose test did not complete
task automatic check_incomplete_analysis(int ch);
  longint unsigned analyzed;
  longint unsigned dropped;
  logic [BANKS-1:0] early;
  logic [31:0] value;
  predict_analysis(ch, analyzed, dropped, early);
  analyzer_read(ch, 8'h0C, value);
  expect_equal(value[BANKS-1:0], early, $sformatf("ch%0d EARLY", ch));
  analyzer_read(ch, 8'h50, value);
  expect_equal(value, analyzed, $sformatf("ch%0d ANALYZED", ch));
  analyzer_read(ch, 8'h54, value);
  expect_equal(value, dropped, $sformatf("ch%0d DROPPED", ch));
  analyzer_read(ch, 8'h04, value);
  for (int bank = 0; bank < BANKS && bank < 8; bank++)
    expect_equal(value[4*bank+:3], early[bank] ? 3'b011 : 3'b000, $sformatf(
                 "ch%0d bank %0d verdict of an incomplete test", ch, bank));
endtask

// Storms and intermittent cells at the largest re-read count around pauses under refresh
task automatic test_pause_storm();
  tb_cfg_t c = default_cfg();
  region_t region;
  c.reread = 15;
  c.t_refi = 200;
  configure(c);
  reference_timing(c);
  clear_arrays();
  region = full_region();
  note("R 15, tREFI 200, ch0 storm, ch1 storm from mid-test, ch2 intermittent cells, ch3 slow");
  `AQ_ON_CHANNEL(0, array.storm = 1)
  g_chan[1].array.storm_from = g_chan[1].array.cycle + 4000;
  inject_intermittent(2, 10);
  inject_march_faults(3);
  `AQ_ON_CHANNEL(3, array.set_backpressure(60, 45))
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.pauses_expected = 1)

  code.delete();
  element(code, region, '{w0()});
  element(code, region, '{r0()});
  pause(code, 500);
  element(code, region, '{r0(), w1()});
  pause(code, 1);
  pause(code, 300);
  element(code, region, '{r1()});
  finish(code);
  load_program(code);
  start_test();
  run_and_check(2_000_000, 1);
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.pauses_expected = 0)
endtask

// ABORT at several points of a test whose words are mostly in classing
task automatic test_abort_classing();
  tb_cfg_t c = default_cfg();
  logic [31:0] status;
  c.reread = 15;
  c.t_refi = least_refresh(c);
  configure(c);
  reference_timing(c);
  code.delete();
  march_c_minus(code, full_region());
  load_program(code);

  for (int run = 0; run < 5; run++) begin
    int delay = 600 + 450 * run;
    clear_arrays();
    `AQ_ON_CHANNEL(0, array.storm = 1)
    g_chan[1].array.storm_from = g_chan[1].array.cycle + delay / 2;
    inject_intermittent(2, 10);
    inject_march_faults(3);
    `AQ_ON_CHANNEL(3, array.set_backpressure(70, 60))
    start_test();
    repeat (delay) @(posedge clk);
    note($sformatf("ABORT %0d cycles after START", delay));
    for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, board.abort_requested())
    reg_write(REG_CTRL, 32'h2);
    wait_idle(400_000);
    repeat (20) @(posedge clk);
    reg_read(REG_STATUS, status);
    expect_equal(status[4:0], 5'b01000, "STATUS after the ABORT");
    reg_read(REG_ERROR, status);
    expect_equal(status, 0, "ERROR after the ABORT");
    expect_closed();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      check_channel(ch, int'(CH_ABORTED));
      check_incomplete_analysis(ch);
    end
    check_gfail();
  end

  note("clean test at once");
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
  start_test();
  run_and_check(400_000, 1);
  for (int ch = 0; ch < CHANNELS; ch++) check_alloc_order(ch);
endtask

task automatic run_probe_test(string name, output bit found);
  found = 1;
  case (name)
    "probe_pop_storm": test_pop_storm();
    "probe_storm_reread": test_storm_reread();
    "probe_lockstep_storm": test_lockstep_storm();
    "probe_storm_then_start": test_storm_then_start();
    "probe_chan_abort_storm": test_chan_abort_storm();
    "probe_alloc_order": test_alloc_order();
    "probe_alloc_cascade": test_alloc_cascade();
    "probe_one_bank": test_one_bank();
    "probe_bound_passed": test_bound_passed();
    "probe_window_edges": test_window_edges();
    "probe_pause_storm": test_pause_storm();
    "probe_abort_classing": test_abort_classing();
    default: found = 0;
  endcase
endtask
