// Corner probes of logging, classing, abort and analysis

// Fail FIFO heads taken out during a test, per channel, CH_HEAD4 in the top word
logic [159:0] probe_heads[CHANNELS][$];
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

// Compare a head, as five register words, with a predicted record
function automatic bit head_matches(logic [159:0] head, fail_record_t r);
  logic [CW_W-1:0] mask = '0;
  mask[31:0] = head[63:32];
  if (DATA_W > 32) mask[DATA_W-1:DATA_W-32] = head[127:96];
  mask[CW_W-1:DATA_W] = head[128+:ECC_K];
  if (head[159:128+ECC_K] != 0) return 0;
  return head[31] && int'(head[16:0]) == r.row && int'(head[22:17]) == r.col &&
      int'(head[26:23]) == r.bank && mask == r.mask && int'(head[70:64]) == r.popcount &&
      int'(head[79:72]) == r.pattern && int'(head[88:80]) == r.pc &&
      head[90:89] == r.fclass && head[91] == r.parity_err;
endfunction

task automatic read_head(int ch, bit by_tap, output logic [159:0] head);
  logic [31:0] value;
  logic [7:0] offset;
  for (int k = 0; k < 5; k++) begin
    offset = (k < 4) ? CH_HEAD0 + 8'(4 * k) : CH_HEAD4;
    if (by_tap) tap_read(chan_reg(ch, offset), value);
    else reg_read(chan_reg(ch, offset), value);
    head[32*k+:32] = value;
  end
endtask

task automatic pop_head(int ch, bit by_tap);
  if (by_tap) tap_write(chan_reg(ch, CH_FIFO_POP), 32'h1);
  else reg_write(chan_reg(ch, CH_FIFO_POP), 32'h1);
endtask

// Take records out of one channel's FIFO while the engine is busy, then empty it
task automatic pop_while_busy(int ch, bit by_tap);
  logic [159:0] head;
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
  logic [159:0] head;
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
  logic [159:0] head;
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

// Trace the APB phases and PREADY, sampled where the bus model samples PREADY
longint probe_setup = -1;
longint probe_ready = -1;
longint probe_busy_rise = -1;
longint probe_busy_fall = -1;
bit probe_pready_at[longint];
bit probe_keep_pready = 0;
bit probe_busy_before = 0;
always @(negedge clk) begin
  #1;
  if (apb_bus.psel && !apb_bus.penable) probe_setup = cycle;
  if (apb_bus.psel && apb_bus.penable && apb_bus.pready) probe_ready = cycle;
  if (probe_keep_pready && apb_bus.pready) probe_pready_at[cycle] = 1;
  if (busy && !probe_busy_before) probe_busy_rise = cycle;
  if (!busy && probe_busy_before) probe_busy_fall = cycle;
  probe_busy_before = busy;
end

// One APB read set up in the cycle after the PREADY of the one before, left in its access phase
task automatic probe_read_b2b(logic [15:0] addr, output logic [31:0] data, output bit error,
                              output longint setup, output longint ready);
  int waited = 0;
  @(negedge clk);
  apb_bus.psel = 1;
  apb_bus.penable = 0;
  apb_bus.pwrite = 0;
  apb_bus.paddr = addr;
  apb_bus.pwdata = '0;
  apb_bus.pstrb = '0;
  setup = cycle;
  @(negedge clk);
  apb_bus.penable = 1;
  while (!apb_bus.pready && waited < 2000) begin
    @(negedge clk);
    waited++;
  end
  ready = apb_bus.pready ? cycle : -1;
  data  = apb_bus.prdata;
  error = apb_bus.pslverr;
endtask

// Close the last back-to-back transfer
task automatic probe_read_b2b_end();
  @(negedge clk);
  apb_bus.psel = 0;
  apb_bus.penable = 0;
endtask

// Counters of one channel that a test leaves, read after the FIFO check
task automatic probe_counters(int ch, output longint unsigned counters[5]);
  reg_read64(chan_reg(ch, CH_FAIL_WORDS_LO), counters[0]);
  reg_read64(chan_reg(ch, CH_FAIL_BITS_LO), counters[1]);
  reg_read64(chan_reg(ch, CH_REREADS_LO), counters[2]);
  reg_read64(chan_reg(ch, CH_STEPS_LO), counters[3]);
  reg_read64(chan_reg(ch, CH_DROPPED_LO), counters[4]);
endtask

// Read the whole store back to back, pass after pass, until the engine is idle
// A read taken outside a check is answered in S + 6, and one taken during a check by S + 518.
task automatic probe_read_passes(insn_word_t store[PROG_DEPTH], bit in_check, output int reads,
                                 output int reads_in_test, output int checked_waits);
  logic [31:0] value;
  int passes = 0;
  int whole_passes = 0;
  int limit = in_check ? 518 : 6;
  reads = 0;
  reads_in_test = 0;
  checked_waits = 0;
  do begin
    bit busy_at_start = busy;
    for (int pc = 0; pc < PROG_DEPTH; pc++) begin
      for (int k = 0; k < 4; k++) begin
        bit error;
        longint setup;
        longint ready;
        probe_read_b2b(REG_PROG_RDATA0 + 16'(4 * k), value, error, setup, ready);
        reads++;
        if (busy) reads_in_test++;
        if (error) fail($sformatf("PROG_RDATA%0d at pc %0d: PSLVERR", k, pc));
        if (ready < 0) begin
          fail($sformatf("PROG_RDATA%0d at pc %0d: no PREADY within 2,000 cycles", k, pc));
          break;
        end
        if (ready - setup < 6 || ready - setup > limit)
          fail($sformatf(
               "PROG_RDATA%0d at pc %0d: PREADY in S + %0d, expected S + 6%0s",
               k,
               pc,
               ready - setup,
               in_check ? " to S + 518" : ""
               ));
        if (ready - setup > 6) checked_waits++;
        expect_equal(value, store[pc][32*k+:32], $sformatf("PROG_RDATA%0d at pc %0d", k, pc));
      end
    end
    passes++;
    if (busy_at_start && busy) whole_passes++;
  end while (busy && passes < 40);
  probe_read_b2b_end();
  reg_read(REG_PROG_ADDR, value);
  expect_equal(value, 0, "PROG_ADDR after whole passes, wrapped from 511");
  note($sformatf(
       "%0d reads in %0d passes, %0d of them while busy, %0d passes wholly in the test",
       reads,
       passes,
       reads_in_test,
       whole_passes
       ));
  if (whole_passes == 0) fail("no pass over the store lay wholly inside the test");
endtask

// Every program word read back to back by APB while all channels run, against a run without reads
// The second run reads from the running state on, the third from START on, through the check.
task automatic test_prog_read_b2b(bit lockstep);
  tb_cfg_t c = default_cfg();
  region_t one_word = '{bank_lo: 0, bank_hi: 0, row_lo: 0, row_hi: 0, col_lo: 0, col_hi: 0};
  insn_word_t store[PROG_DEPTH];
  longint unsigned quiet[CHANNELS][5];
  longint unsigned counters[5];
  longint unsigned first[5];
  string names[5] = '{"failing words", "failing bits", "re-reads", "steps", "dropped records"};
  string runs[3] = '{
      "run without reads",
      "run with reads while running",
      "run with reads from START"
  };
  longint lengths[3];
  logic [31:0] value;
  longint waited;
  int reads[3] = '{0, 0, 0};
  int reads_in_test[3] = '{0, 0, 0};
  int long_waits = 0;

  c.lockstep = lockstep;
  c.row_bits = 5;
  c.col_bits = 4;
  configure(c);

  // Loop on one word, so that the channels fetch in most cycles, then a march over the array
  code.delete();
  loop_begin(code, 3000);
  element(code, one_word, '{w0()});
  element(code, one_word, '{r0(), w1()});
  element(code, one_word, '{r1()});
  loop_end(code);
  march_c_minus(code, full_region());
  load_program(code);

  // Fill the rest of the store with distinct words
  foreach (code[i]) store[i] = code[i];
  for (int pc = code.size(); pc < PROG_DEPTH; pc++) begin
    store[pc] = meet_word(pc);
    meet_write_word(pc, store[pc]);
    reference.store[pc] = store[pc];
  end
  note($sformatf(
       "%0s mode, %0d program words and %0d filler words loaded",
       lockstep ? "lockstep" : "independent",
       code.size(),
       PROG_DEPTH - code.size()
       ));

  for (int run = 0; run < 3; run++) begin
    clear_arrays();
    for (int ch = 0; ch < CHANNELS; ch++) inject_march_faults(ch);
    probe_busy_rise = -1;
    probe_busy_fall = -1;
    if (run == 2) reg_write(REG_PROG_ADDR, 32'h0);
    start_test();

    // Read PROG_RDATA0 to PROG_RDATA3 of all 512 words
    if (run == 1) begin
      waited = cycle;
      do reg_read(REG_STATUS, value); while (value[1:0] != 2'd2 && cycle - waited < 50_000);
      if (value[1:0] != 2'd2) fail($sformatf("STATUS %08h, the test never reached running", value));
      note("reading the store back to back from the running state on");
      reg_write(REG_PROG_ADDR, 32'h0);
      probe_read_passes(store, 0, reads[run], reads_in_test[run], long_waits);
    end
    if (run == 2) begin
      note("reading the store back to back from START on");
      probe_read_passes(store, 1, reads[run], reads_in_test[run], long_waits);
      note($sformatf(
           "%0d reads answered after S + 6, taken while the checker read the store", long_waits));
    end

    // Check every channel against its scoreboard and the run without reads
    wait_idle(2_000_000);
    repeat (20) @(posedge clk);
    lengths[run] = probe_busy_fall - probe_busy_rise;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      check_channel(ch);
      probe_counters(ch, counters);
      if (ch == 0) first = counters;
      if (run == 0) quiet[ch] = counters;
      else
        for (int i = 0; i < 5; i++)
        expect_equal(counters[i], quiet[ch][i], $sformatf(
                     "ch%0d %0s against the run without reads", ch, names[i]));
    end
    check_gfail();
    expect_closed();
    note($sformatf(
         "%0s: busy for %0d cycles, ch0 %0d failing bits and %0d steps",
         runs[run],
         lengths[run],
         first[1],
         first[3]
         ));
  end
  note($sformatf(
       "%0d and %0d program reads checked for data and PREADY, %0d and %0d in the tests",
       reads[1],
       reads[2],
       reads_in_test[1],
       reads_in_test[2]
       ));
  note($sformatf(
       "the reads lengthened the test by %0d and %0d cycles",
       lengths[1] - lengths[0],
       lengths[2] - lengths[0]
       ));
endtask

// Engine reset of hold clk cycles, rst_n falling now
task automatic probe_reset(int hold);
  rst_n = 0;
  repeat (hold) @(posedge clk);
  #1;
  rst_n = 1;
endtask

// One REG_ACCESS access by the TAP, polled until it is no longer BUSY
task automatic probe_tap(int op, logic [15:0] addr, logic [31:0] wdata, output int status,
                         output logic [31:0] data, output logic [15:0] raddr);
  logic [49:0] captured;
  meet_scan_to_update(op, addr, wdata, captured);
  meet_leave_update();
  meet_tap_poll(status, data, raddr);
endtask

// Expect the TAP to serve a read of ID with its data
task automatic probe_tap_serves(string when);
  logic [31:0] id_value = {8'(BANKS), 8'(DATA_W), 8'(CHANNELS), BUILD_CODE};
  logic [31:0] data;
  logic [15:0] raddr;
  int status;
  probe_tap(1, REG_ID, 32'h0, status, data, raddr);
  expect_equal(status, 0, $sformatf("TAP status of an ID read %0s", when));
  expect_equal(data, id_value, $sformatf("TAP read of ID %0s", when));
  expect_equal(raddr, REG_ID, $sformatf("TAP address of the ID read %0s", when));
endtask

// Leave TRST through Test-Logic-Reset and select REG_ACCESS
task automatic probe_trst_release();
  jtag.task_trst_n = 1;
  jtag.drive();
  jtag.free_run(5, 1);
  jtag.idle(2);
  meet_select_access();
endtask

// rst_n while a PROG_WDATA3 write by the TAP is in flight, with TCK stopped from its request on
// TRST ends the wait after the reset when trst is set, otherwise TCK runs again.
task automatic probe_tap_rst_stopped(int pc, int delay, bit trst);
  logic [31:0] new_value = 32'h7A00_0000 | 32'(pc);
  logic [95:0] held;
  logic [49:0] captured;
  logic [31:0] value;
  logic [31:0] data;
  logic [15:0] raddr;
  insn_word_t old_word;
  insn_word_t word;
  bit performed;
  int status;

  // Arm the write with distinct held words
  meet_read_word(pc, old_word);
  for (int w = 0; w < 3; w++) begin
    held[32*w+:32] = 32'h0300_0000 * (w + 1) | 32'(pc);
    reg_write(REG_PROG_WDATA0 + 16'(4 * w), held[32*w+:32]);
  end
  reg_write(REG_PROG_ADDR, 32'(pc));
  meet_scan_to_update(2, REG_PROG_WDATA3, new_value, captured);

  // Raise the request, stop TCK and reset clk delay cycles later
  fork
    meet_leave_update();
    begin
      #(longint'(jtag.tck_half_ps) + longint'(delay) * longint'(CLK_PERIOD));
      probe_reset(8);
    end
  join
  repeat (100) @(posedge clk);

  // Drop the request by TRST, or let the TAP see the crossing not ready
  if (trst) begin
    jtag.task_trst_n = 0;
    jtag.drive();
    #(4 * longint'(jtag.tck_half_ps));
    probe_trst_release();
    meet_scan_to_update(0, 16'h0, 32'h0, captured);
    meet_leave_update();
    expect_equal(captured, 0, $sformatf(
                 "REG_ACCESS capture after TRST, rst_n %0d cycles late", delay));
  end else begin
    meet_tap_poll(status, data, raddr);
    expect_equal(status, 2, $sformatf(
                 "TAP status of a write met by rst_n %0d cycles late, TCK stopped", delay));
    expect_equal(data, 0, "TAP data of the write answered NOT_READY");
    expect_equal(raddr, REG_PROG_WDATA3, "TAP address of the write answered NOT_READY");
  end
  repeat (100) @(posedge clk);

  // Expect reset values, the write at most once before the reset and never at pc 0 after it
  reg_read(REG_PROG_ADDR, value);
  expect_equal(value, 0, "PROG_ADDR after rst_n");
  reg_read(REG_PROG_WDATA0, value);
  expect_equal(value, 0, "PROG_WDATA0 after rst_n");
  meet_read_word(0, word);
  if (word != meet_word(0))
    fail($sformatf("pc 0 holds %h after a write met by rst_n %0d cycles late", word, delay));
  meet_read_word(pc, word);
  performed = word == {new_value, held};
  if (!performed && word != old_word)
    fail($sformatf("pc %0d holds %h after rst_n %0d cycles late", pc, word, delay));
  if (delay <= 1 && performed)
    fail($sformatf("write performed although rst_n fell %0d cycle after its TCK edge", delay));
  if (delay >= 12 && !performed)
    fail($sformatf("write lost although clk took it %0d cycles before rst_n", delay - 3));
  probe_tap_serves(trst ? "after TRST" : "after the NOT_READY answer");
  note($sformatf(
       "rst_n %0d cycles after the request, TCK stopped, %0s: write %0s",
       delay,
       trst ? "then TRST" : "then TCK again",
       performed ? "performed before the reset" : "not performed"
       ));
endtask

// rst_n while a TAP read of GEOMETRY is in flight, TCK running
task automatic probe_tap_rst_running(int delay);
  logic [31:0] reset_geometry = 32'd17 | (32'd6 << 8) | (32'(BANKS - 1) << 16);
  logic [49:0] captured;
  logic [31:0] value;
  logic [31:0] data;
  logic [15:0] raddr;
  longint tap_edge;
  bit performed;
  int answer;
  int status;

  // Keep the TCK edges about 700 ps off the clk edges, so that the answer can be judged
  reg_write(REG_GEOMETRY, geometry_word(cfg));
  meet_phase(1000);
  meet_scan_to_update(1, REG_GEOMETRY, 32'h0, captured);
  tap_edge = $time + longint'(jtag.tck_half_ps);
  fork
    begin
      meet_leave_update();
      jtag.idle(18);
    end
    begin
      #(longint'(jtag.tck_half_ps) + longint'(delay) * longint'(CLK_PERIOD));
      probe_reset(8);
    end
  join
  meet_tap_poll(status, data, raddr);

  // Expect the answer that the TCK edges around the acknowledge and L2 give
  answer =
      meet_rst_answer(tap_edge, 4, tap_edge + longint'(delay) * longint'(CLK_PERIOD), performed);
  if (answer < 0)
    fail($sformatf("rst_n %0d cycles after the request is too close to judge", delay));
  else
    expect_equal(status, (answer == 1) ? 0 : 2, $sformatf(
                 "TAP status of a GEOMETRY read met by rst_n %0d cycles late", delay));
  expect_equal(data, (status == 0) ? geometry_word(cfg) : 32'h0, $sformatf(
               "TAP data with status %0d, rst_n %0d cycles late", status, delay));
  expect_equal(raddr, REG_GEOMETRY, "TAP address of the GEOMETRY read");
  reg_read(REG_GEOMETRY, value);
  expect_equal(value, reset_geometry, "GEOMETRY after rst_n");
  probe_tap_serves("after the GEOMETRY read met by rst_n");
  note($sformatf(
       "GEOMETRY read, rst_n %0d cycles after the request, TCK running: status %0d", delay, status
       ));
endtask

// rst_n while a TAP access is in flight, TCK running, and TCK stopped with the wait ended by TCK
// or by TRST
task automatic test_tap_rst_busy();
  configure(default_cfg());
  meet_write_word(0, meet_word(0));
  for (int pc = 60; pc < 64; pc++) meet_write_word(pc, meet_word(pc));
  meet_select_access();
  probe_tap_rst_running(1);
  probe_tap_rst_running(40);
  probe_tap_rst_stopped(60, 1, 0);
  probe_tap_rst_stopped(61, 12, 0);
  probe_tap_rst_stopped(62, 1, 1);
  probe_tap_rst_stopped(63, 12, 1);
  note("6 accesses met by rst_n checked for answer, store words, reset values and the next access");
endtask

// rst_n with the TAP idle: STATUS bit [4] against the reset, and the last result kept
task automatic test_tap_rst_idle();
  logic [31:0] value;
  logic [31:0] captured_ir;
  logic [31:0] data;
  logic [15:0] raddr;
  longint period = 2 * longint'(jtag.tck_half_ps);
  longint lag = 3 * period + 50;
  int status;
  int judged[2] = '{0, 0};

  configure(default_cfg());
  meet_select_access();
  for (int run = 0; run < 3; run++) begin
    longint times[$];
    logic [4:0] samples[$];
    longint rst_fall;
    longint l2;
    longint h6;
    int hold = 120 + 37 * run;

    // Leave a completed write as the last result
    probe_tap(2, REG_IRQ_ENABLE, 32'h5 + 32'(run), status, data, raddr);
    expect_equal(status, 0, "TAP status of the IRQ_ENABLE write");
    jtag.ir_scan(TAP_STATUS, captured_ir);

    // Sample STATUS across the reset, TAP idle
    fork
      meet_status_samples(30, times, samples);
      begin
        #(longint'(run) * 700 + 3000);
        rst_fall = $time;
        probe_reset(hold);
      end
    join
    l2 = meet_edge_at(meet_cycle_at(rst_fall) + 2);
    h6 = meet_edge_at(meet_cycle_at(rst_fall) + 1 + longint'(hold) + 5);
    foreach (samples[i]) begin
      int want = -1;
      if (times[i] - lag >= h6) want = 1;
      else if (times[i] - lag >= l2 && times[i] <= h6 - 50) want = 0;
      else if (times[i] < l2 - 50) want = 1;
      if (want < 0) continue;
      judged[want]++;
      if (samples[i][4] != want)
        fail($sformatf(
             "STATUS bit [4] %0d at %0d ps from the fall of rst_n, expected %0d",
             samples[i][4],
             times[i] - rst_fall,
             want
             ));
      expect_equal(
          samples[i][3:0], 4'b0000, $sformatf(
          "STATUS bits 3 to 0 with the TAP idle, %0d ps from the fall of rst_n", times[i] - rst_fall
          ));
    end

    // Expect the result of the write kept and IRQ_ENABLE reset
    meet_select_access();
    meet_tap_poll(status, data, raddr);
    expect_equal(status, 0, "captured status of the write after rst_n");
    expect_equal(raddr, REG_IRQ_ENABLE, "captured address of the write after rst_n");
    expect_equal(data, 0, "captured data of the write after rst_n");
    probe_tap(1, REG_IRQ_ENABLE, 32'h0, status, data, raddr);
    expect_equal(status, 0, "TAP status of the IRQ_ENABLE read after rst_n");
    expect_equal(data, 0, "IRQ_ENABLE through the TAP after rst_n");
    reg_read(REG_IRQ_ENABLE, value);
    expect_equal(value, 0, "IRQ_ENABLE through APB after rst_n");
    note($sformatf(
         "rst_n for %0d cycles with the TAP idle: %0d STATUS captures", hold, samples.size()));
  end
  note($sformatf("STATUS bit [4] judged 0 in %0d and 1 in %0d captures", judged[0], judged[1]));
  if (judged[0] == 0 || judged[1] == 0) fail("the captures did not judge both values of bit [4]");
  probe_tap_serves("after the resets");
endtask

// A TAP access whose request edge is the first TCK edge after rst_n rises
task automatic test_tap_rst_first();
  logic [31:0] value;
  logic [31:0] data;
  logic [15:0] raddr;
  logic [49:0] captured;
  int status;
  int not_ready = 0;

  configure(default_cfg());
  meet_select_access();
  for (int k = 0; k < 8; k++) begin
    longint lead = longint'(k) * longint'(CLK_PERIOD) + 700;
    bit write = k % 2 == 0;
    logic [15:0] addr = write ? REG_IRQ_ENABLE : REG_PROG_RDATA3;

    // Scan in reset and stop TCK in Update-DR
    wait_fuse_load();
    @(posedge clk);
    #1;
    rst_n = 0;
    meet_scan_to_update(write ? 2 : 1, addr, 32'h9, captured);

    // Release rst_n lead ps before the TCK edge that leaves Update-DR
    fork
      begin
        #(20_000);
        meet_leave_update();
      end
      begin
        #(20_000 + longint'(jtag.tck_half_ps) - lead);
        rst_n = 1;
      end
    join
    meet_tap_poll(status, data, raddr);
    if (status == 2) not_ready++;
    expect_equal(status, 2, $sformatf(
                 "TAP status of a %0s with its edge %0d ps after rst_n rose",
                 write ? "IRQ_ENABLE write" : "PROG_RDATA3 read",
                 lead
                 ));
    expect_equal(data, 0, $sformatf("TAP data with its edge %0d ps after rst_n rose", lead));
    expect_equal(raddr, addr, $sformatf("TAP address with its edge %0d ps after rst_n rose", lead));

    // Expect the access not performed
    repeat (50) @(posedge clk);
    reg_read(REG_IRQ_ENABLE, value);
    expect_equal(value, 0, $sformatf("IRQ_ENABLE after an access %0d ps after rst_n rose", lead));
    reg_read(REG_PROG_ADDR, value);
    expect_equal(value, 0, $sformatf("PROG_ADDR after an access %0d ps after rst_n rose", lead));
    probe_tap_serves("after the NOT_READY answer");
    note($sformatf(
         "%0s with its TCK edge %0d ps after rst_n rose: status %0d",
         write ? "IRQ_ENABLE write" : "PROG_RDATA3 read",
         lead,
         status
         ));
  end
  note($sformatf(
       "%0d of 8 accesses in the first TCK cycle after rst_n answered NOT_READY", not_ready));
endtask

// TRST alone across a TAP write of IRQ_ENABLE, before and after its request edge
task automatic test_tap_trst();
  int offsets[4] = '{-1, 2, 8, 30};
  logic [31:0] value;
  logic [49:0] captured;
  logic [31:0] old_value = 32'h0;

  configure(default_cfg());
  foreach (offsets[i]) begin
    longint offset = longint'(offsets[i]) * longint'(CLK_PERIOD) + 300;
    logic [31:0] new_value = 32'(i + 1) | 32'h8;
    bit performed;

    // Interrupt the write with TRST, TCK stopped
    reg_write(REG_IRQ_ENABLE, old_value);
    meet_select_access();
    meet_scan_to_update(2, REG_IRQ_ENABLE, new_value, captured);
    fork
      meet_leave_update();
      begin
        #(longint'(jtag.tck_half_ps) + offset);
        jtag.task_trst_n = 0;
        jtag.drive();
      end
    join
    #(4 * longint'(jtag.tck_half_ps));
    if (jtag_bus.tdo !== 1'b0 || jtag_bus.tdo_en !== 1'b0) fail("TDO or its enable not 0 in TRST");
    probe_trst_release();
    repeat (64) @(posedge clk);

    // Expect a clean capture and the write performed exactly when the request was raised
    meet_scan_to_update(0, 16'h0, 32'h0, captured);
    meet_leave_update();
    expect_equal(captured, 0, $sformatf("REG_ACCESS capture after TRST at %0d ps", offset));
    reg_read(REG_IRQ_ENABLE, value);
    performed = value == new_value;
    if (value != new_value && value != old_value)
      fail($sformatf("IRQ_ENABLE %h after TRST at %0d ps", value, offset));
    if (offset < 0 && performed)
      fail($sformatf("write performed although TRST fell %0d ps before its edge", -offset));
    if (offset >= 2 * longint'(CLK_PERIOD) && !performed)
      fail($sformatf("write lost although TRST fell %0d ps after its edge", offset));
    probe_tap_serves("after TRST");
    note($sformatf(
         "TRST %0d ps after the request edge: write %0s",
         offset,
         performed ? "performed" : "not performed"
         ));
    old_value = value;
  end
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

// Expected PRDATA of a read kind, before the reset and from reset values
function automatic logic [31:0] probe_read_value(int kind, bit after_reset);
  logic [31:0] reset_geometry = 32'd17 | (32'd6 << 8) | (32'(BANKS - 1) << 16);
  insn_word_t word = meet_word(after_reset ? 0 : 9);
  if (kind == 2) return after_reset ? reset_geometry : geometry_word(cfg);
  if (kind == 5) return after_reset ? 32'h0 : 32'h1_0023;
  return word[127:96];
endfunction

// One transfer of a kind set up in cycle setup, rst_n falling in cycle fall for 8 cycles
// Kinds: 0 write IRQ_ENABLE, 1 write PROG_ADDR, 2 read GEOMETRY, 3 read PROG_RDATA3 at pc 9,
// 4 write and 5 read CH_HIST_ADDR of channel 0.
task automatic probe_apb_cut(int kind, int offset, int ready_after, output bit cut);
  logic [15:0] addrs[6] = '{
      REG_IRQ_ENABLE,
      REG_PROG_ADDR,
      REG_GEOMETRY,
      REG_PROG_RDATA3,
      chan_reg(0, CH_HIST_ADDR),
      chan_reg(0, CH_HIST_ADDR)
  };
  logic [31:0] wdata[6] = '{32'hB, 32'h1A5, 32'h0, 32'h0, 32'h1_0005, 32'h0};
  string names[6] = '{
      "IRQ_ENABLE write",
      "PROG_ADDR write",
      "GEOMETRY read",
      "PROG_RDATA3 read",
      "CH_HIST_ADDR write",
      "CH_HIST_ADDR read"
  };
  bit write = kind == 0 || kind == 1 || kind == 4;
  logic [31:0] rdata;
  logic [31:0] value;
  logic [31:0] expected;
  bit slverr;
  bit timed_out;
  bit taken;
  bit completes;
  longint base;
  longint fall;
  longint setup;
  longint ready;
  longint want_ready;
  string what;

  // Arm the register that the transfer reads
  if (kind == 2) reg_write(REG_GEOMETRY, geometry_word(cfg));
  if (kind == 3) reg_write(REG_PROG_ADDR, 32'd9);
  if (kind == 5) reg_write(chan_reg(0, CH_HIST_ADDR), 32'h1_0023);
  @(posedge clk);
  #1;
  base = cycle;
  fall = base + 40;
  setup = fall - longint'(offset);
  what = $sformatf(
      "%0s set up %0d cycles %0s the fall of rst_n",
      names[kind],
      (offset < 0) ? -offset : offset,
      (offset < 0) ? "after" : "before"
  );
  probe_pready_at.delete();
  probe_ready = -1;
  fork
    begin
      meet_wait_cycle(setup);
      apb.transfer(write, addrs[kind], wdata[kind], write ? 4'hF : 4'h0, rdata, slverr, timed_out);
    end
    begin
      meet_wait_cycle(fall);
      probe_reset(8);
    end
  join
  ready = probe_ready;
  expect_equal(probe_setup, setup, $sformatf("setup cycle of the %0s", what));
  if (timed_out) fail($sformatf("%0s: no PREADY", what));

  // L1 begins fall + 1 and H3 fall + 11. Taken before the reset if set up in fall or earlier.
  taken = setup <= fall;
  completes = taken && setup + ready_after <= fall + 1;
  cut = taken && !completes;
  if (cut) want_ready = fall + 11;
  else if (completes) want_ready = setup + ready_after;
  else want_ready = (setup >= fall + 10) ? setup + ready_after : fall + 10 + ready_after;
  expect_equal(slverr, cut, $sformatf("PSLVERR of the %0s", what));
  if (cut || taken || setup >= fall + 10)
    expect_equal(ready, want_ready, $sformatf("PREADY cycle of the %0s, fall in %0d", what, fall));
  else if (ready < want_ready || ready > want_ready + 1)
    fail($sformatf(
         "%0s: PREADY in cycle %0d, expected %0d or %0d", what, ready, want_ready, want_ready + 1));
  for (longint n = fall + 2; n <= fall + 10; n++)
    if (probe_pready_at.exists(n)) fail($sformatf("%0s: PREADY 1 in reset, cycle %0d", what, n));
  if (!write) begin
    expected = cut ? 32'h0 : probe_read_value(kind, !taken);
    expect_equal(rdata, expected, $sformatf("PRDATA of the %0s", what));
  end
  repeat (40) @(posedge clk);

  // Expect the register reset, or written by a transfer served after the reset
  case (kind)
    0: begin
      reg_read(REG_IRQ_ENABLE, value);
      expect_equal(value, taken ? 32'h0 : 32'hB, $sformatf("IRQ_ENABLE after the %0s", what));
    end
    1: begin
      reg_read(REG_PROG_ADDR, value);
      expect_equal(value, taken ? 32'h0 : 32'h1A5, $sformatf("PROG_ADDR after the %0s", what));
    end
    2: begin
      reg_read(REG_GEOMETRY, value);
      expect_equal(value, probe_read_value(2, 1), $sformatf("GEOMETRY after the %0s", what));
    end
    3: begin
      reg_read(REG_PROG_ADDR, value);
      expect_equal(value, taken ? 32'h0 : 32'h1, $sformatf("PROG_ADDR after the %0s", what));
    end
    4: begin
      reg_read(chan_reg(0, CH_HIST_ADDR), value);
      expect_equal(value, taken ? 32'h0 : 32'h1_0005, $sformatf("CH_HIST_ADDR after the %0s", what
                   ));
    end
    default: begin
      reg_read(chan_reg(0, CH_HIST_ADDR), value);
      expect_equal(value, 32'h0, $sformatf("CH_HIST_ADDR after the %0s", what));
    end
  endcase
  note($sformatf(
       "%0s: %0s, PREADY %0d cycles after setup, PSLVERR %0d",
       what,
       cut ? "cut off" : completes ? "completed before the reset" : "served after the reset",
       ready - setup,
       slverr
       ));
  reg_write(REG_IRQ_ENABLE, 32'h0);
endtask

// APB writes or reads cut off by rst_n, and set up in and just after the reset
task automatic test_apb_rst_cut(bit writes);
  int kinds[$];
  int offsets[$];
  int ready_after[6] = '{4, 4, 4, 6, 0, 0};
  configure(default_cfg());
  meet_write_word(0, meet_word(0));
  meet_write_word(9, meet_word(9));
  probe_keep_pready = 1;
  if (writes) kinds = '{0, 1, 4};
  else kinds = '{2, 3, 5};

  foreach (kinds[j]) begin
    int kind = kinds[j];
    int cut_count = 0;
    logic [31:0] value;
    bit cut;

    // Measure the PREADY cycle of the transfer without a reset
    if (kind == 2) reg_write(REG_GEOMETRY, geometry_word(cfg));
    if (kind == 3) reg_write(REG_PROG_ADDR, 32'd9);
    probe_ready = -1;
    case (kind)
      0: reg_write(REG_IRQ_ENABLE, 32'h0);
      1: reg_write(REG_PROG_ADDR, 32'h0);
      2: reg_read(REG_GEOMETRY, value);
      3: reg_read(REG_PROG_RDATA3, value);
      4: reg_write(chan_reg(0, CH_HIST_ADDR), 32'h0);
      default: reg_read(chan_reg(0, CH_HIST_ADDR), value);
    endcase
    if (kind < 4) begin
      expect_equal(probe_ready - probe_setup, ready_after[kind], $sformatf(
                   "PREADY cycle of kind %0d after its setup cycle", kind));
    end else begin
      ready_after[kind] = int'(probe_ready - probe_setup);
      if (ready_after[kind] < 4)
        fail($sformatf(
             "window access with PREADY in S + %0d, expected S + 4 or later", ready_after[kind]));
    end
    note($sformatf("kind %0d: PREADY in S + %0d without a reset", kind, ready_after[kind]));

    // Sweep the setup cycle from before the access phase meets L1 to after the reset
    offsets.delete();
    for (int step = ready_after[kind]; step >= 0; step--) offsets.push_back(step);
    offsets.push_back(-1);
    offsets.push_back(-4);
    offsets.push_back(-9);
    offsets.push_back(-10);
    offsets.push_back(-11);
    foreach (offsets[i]) begin
      probe_apb_cut(kind, offsets[i], ready_after[kind], cut);
      if (cut) cut_count++;
    end
    note($sformatf("kind %0d: %0d of %0d transfers cut off", kind, cut_count, offsets.size()));
    if (cut_count != ready_after[kind] - 1)
      fail($sformatf("%0d transfers cut off, expected %0d", cut_count, ready_after[kind] - 1));
  end
  probe_keep_pready = 0;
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
    "probe_prog_read_b2b": test_prog_read_b2b(0);
    "probe_prog_read_lockstep": test_prog_read_b2b(1);
    "probe_tap_rst_busy": test_tap_rst_busy();
    "probe_tap_rst_idle": test_tap_rst_idle();
    "probe_tap_rst_first": test_tap_rst_first();
    "probe_tap_trst": test_tap_trst();
    "probe_apb_rst_write": test_apb_rst_cut(1);
    "probe_apb_rst_read": test_apb_rst_cut(0);
    default: found = 0;
  endcase
endtask
