// Repair-flow tests

// Follow every chain update in the array models
// Compare the settings rather than the update count, because the update count moves in the
// same time step as the settings while the settings arrive through a nonblocking assignment.
for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_repair_link
  logic [REP_CHAIN_LEN-1:0] loaded = '0;
  always @(posedge clk) begin
    if (g_chan[ch].chain.active !== loaded) begin
      loaded = g_chan[ch].chain.active;
      g_chan[ch].array.load_repair(loaded);
    end
  end
end

// Records as the repair interface must hold them, kept by the testbench
// They start blank, because tests that never call prepare still count the used spares.
rep_rec_t expected_rec[CHANNELS][BANKS][SPARES] = '{default: '0};
bit in_fuse[CHANNELS][BANKS][SPARES];
bit damaged[CHANNELS][BANKS][SPARES];
bit merge_pending[CHANNELS][BANKS];
bit merged_since_start = 0;
int alloc_rows[int][$];
int alloc_cols[int][$];
bit bank_repairable[int];

function automatic int bank_key(int ch, int bank);
  return ch * BANKS + bank;
endfunction

function automatic int fuse_address(int ch, int bank, int spare);
  return (ch << (BANK_W + 4)) | (bank << 4) | spare;
endfunction

function automatic int used_rows(int ch, int bank);
  int count = 0;
  for (int s = 0; s < SPARE_ROWS; s++)
    count += expected_rec[ch][bank][s].valid || damaged[ch][bank][s];
  return count;
endfunction

function automatic int used_cols(int ch, int bank);
  int count = 0;
  for (int s = SPARE_ROWS; s < SPARES; s++)
    count += expected_rec[ch][bank][s].valid || damaged[ch][bank][s];
  return count;
endfunction

function automatic rep_rec_t record_of(int address);
  return '{valid: 1, retired: 0, addr: ROW_W'(address)};
endfunction

// Smallest number of free spares that covers every cell, -1 when none does
function automatic int minimum_spares(int rows[$], int cols[$], int free_rows, int free_cols);
  int row_list[$];
  int col_list[$];
  longint masks[$];
  int pick[SPARE_COLS];
  int best = -1;
  int n;
  int i;

  // Give each failing column the set of its failing rows
  foreach (rows[c]) begin
    int r_index = -1;
    int c_index = -1;
    foreach (row_list[k]) if (row_list[k] == rows[c]) r_index = k;
    if (r_index < 0) begin
      r_index = row_list.size();
      row_list.push_back(rows[c]);
    end
    foreach (col_list[k]) if (col_list[k] == cols[c]) c_index = k;
    if (c_index < 0) begin
      c_index = col_list.size();
      col_list.push_back(cols[c]);
      masks.push_back(0);
    end
    if (r_index < 64) masks[c_index] |= 64'd1 << r_index;
  end
  if (row_list.size() > 64) begin
    $display("ERROR solver: %0d failing rows, at most 64 are supported", row_list.size());
    return -2;
  end

  // Try every set of up to free_cols spare columns and cover the rest with rows
  n = col_list.size();
  for (int k = 0; k <= free_cols && k <= n; k++) begin
    for (int j = 0; j < k; j++) pick[j] = j;
    forever begin
      longint need = 0;
      int p = 0;
      int cost;
      for (int c = 0; c < n; c++) begin
        if (p < k && pick[p] == c) p++;
        else need |= masks[c];
      end
      cost = k + $countones(need);
      if ($countones(need) <= free_rows && (best < 0 || cost < best)) best = cost;
      i = k - 1;
      while (i >= 0 && pick[i] == n - k + i) i--;
      if (i < 0) break;
      pick[i]++;
      for (int j = i + 1; j < k; j++) pick[j] = pick[j-1] + 1;
    end
  end
  return best;
endfunction

// Failing words of one bank as the scoreboard predicts them
task automatic bank_cells(int ch, int bank, output int rows[$], output int cols[$]);
  int records;
  bit seen[longint];
  rows.delete();
  cols.delete();
  `AQ_GET(ch, records, board.record_count())
  for (int i = 0; i < records; i++) begin
    fail_record_t r;
    longint key;
    `AQ_GET(ch, r, board.record_at(i))
    key = (longint'(r.row) << 8) | r.col;
    if (r.bank != bank || seen.exists(key)) continue;
    seen[key] = 1;
    rows.push_back(r.row);
    cols.push_back(r.col);
  end
endtask

task automatic read_verdict(int ch, int bank, output logic [2:0] verdict);
  logic [31:0] value;
  analyzer_read(ch, (bank < 8) ? 8'h04 : 8'h08, value);
  verdict = value[4*(bank%8)+:3];
endtask

// Compare every bank's verdict and allocation with the exhaustive solver
task automatic check_analysis(int ch);
  logic [31:0] value;
  logic [31:0] analyzed;
  logic [31:0] dropped;
  int records;
  bit any_unrepairable = 0;
  `AQ_GET(ch, records, board.record_count())

  for (int bank = 0; bank <= cfg.banks_m1; bank++) begin
    int rows[$];
    int cols[$];
    int free_rows = SPARE_ROWS - used_rows(ch, bank);
    int free_cols = SPARE_COLS - used_cols(ch, bank);
    int minimum;
    int key = bank_key(ch, bank);
    logic [2:0] verdict;
    logic [31:0] count;

    bank_cells(ch, bank, rows, cols);
    minimum = minimum_spares(rows, cols, free_rows, free_cols);
    read_verdict(ch, bank, verdict);
    if (!verdict[2]) fail($sformatf("ch%0d bank %0d verdict %03b is not complete", ch, bank, verdict));
    if (minimum >= 0 && verdict[1:0] != VERDICT_REPAIRABLE)
      fail($sformatf("ch%0d bank %0d verdict %0d, the solver covers %0d words with %0d spares",
                     ch, bank, verdict[1:0], rows.size(), minimum));
    if (minimum < 0 && verdict[1:0] != VERDICT_UNREPAIRABLE)
      fail($sformatf("ch%0d bank %0d verdict %0d, the solver finds no cover of %0d words", ch,
                     bank, verdict[1:0], rows.size()));
    bank_repairable[key] = verdict[1:0] == VERDICT_REPAIRABLE;
    if (minimum < 0) any_unrepairable = 1;

    // Read the allocation back
    reg_write(REG_ANA_BASE + 16'(ch * CHAN_WINDOW) + 16'h10, 32'(bank));
    analyzer_read(ch, 8'h14, count);
    alloc_rows[key] = {};
    alloc_cols[key] = {};
    for (int i = 0; i < int'(count[3:0]) && i < SPARE_ROWS; i++) begin
      analyzer_read(ch, 8'h20 + 8'(4 * i), value);
      alloc_rows[key].push_back(int'(value));
    end
    for (int i = 0; i < int'(count[10:8]) && i < SPARE_COLS; i++) begin
      analyzer_read(ch, 8'h40 + 8'(4 * i), value);
      alloc_cols[key].push_back(int'(value));
    end
    if (rows.size() > 0 || count[10:0] != 0)
      note($sformatf("ch%0d bank %0d: %0d failing words, %0d and %0d spares free, minimum %0d, allocated rows %p columns %p",
                     ch, bank, rows.size(), free_rows, free_cols, minimum, alloc_rows[key],
                     alloc_cols[key]));
    if (minimum < 0) continue;

    // Check the allocation as a minimum cover
    if (alloc_rows[key].size() > free_rows || alloc_cols[key].size() > free_cols)
      fail($sformatf("ch%0d bank %0d allocation exceeds the free spares", ch, bank));
    foreach (alloc_rows[key][i])
      for (int k = 0; k < i; k++)
        if (alloc_rows[key][k] == alloc_rows[key][i])
          fail($sformatf("ch%0d bank %0d row %0d allocated twice", ch, bank, alloc_rows[key][i]));
    foreach (alloc_cols[key][i])
      for (int k = 0; k < i; k++)
        if (alloc_cols[key][k] == alloc_cols[key][i])
          fail($sformatf("ch%0d bank %0d column %0d allocated twice", ch, bank, alloc_cols[key][i]));
    foreach (rows[i])
      if (!holds(alloc_rows[key], rows[i]) && !holds(alloc_cols[key], cols[i]))
        fail($sformatf("ch%0d bank %0d word at row %0d column %0d not covered", ch, bank, rows[i],
                       cols[i]));
    expect_equal(alloc_rows[key].size() + alloc_cols[key].size(), minimum, $sformatf(
                 "ch%0d bank %0d spares allocated", ch, bank));
  end

  // Every fail fed is either analyzed or counted as dropped
  analyzer_read(ch, 8'h50, analyzed);
  analyzer_read(ch, 8'h54, dropped);
  expect_equal(analyzed + dropped, records, $sformatf("ch%0d analyzed plus dropped fails", ch));
  if (!any_unrepairable) expect_equal(dropped, 0, $sformatf("ch%0d analyzer DROPPED", ch));
endtask

// Start a test and mark the allocation of every bank of its channels as pending
// A channel left out of the test keeps its allocation, verdicts and pending flags.
task automatic start_repair_test();
  start_test();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    if (!cfg.chan_enable[ch]) continue;
    for (int bank = 0; bank < BANKS; bank++) begin
      int key = bank_key(ch, bank);
      merge_pending[ch][bank] = 1;
      alloc_rows.delete(key);
      alloc_cols.delete(key);
      bank_repairable.delete(key);
    end
  end
  merged_since_start = 0;
endtask

function automatic void clear_pending();
  for (int ch = 0; ch < CHANNELS; ch++)
    for (int bank = 0; bank < BANKS; bank++) merge_pending[ch][bank] = 0;
  merged_since_start = 0;
endfunction

// Pending banks that the next command takes, up to banks_m1 of the enabled channels
function automatic int pending_in_reach();
  int count = 0;
  for (int ch = 0; ch < CHANNELS; ch++)
    if (cfg.chan_enable[ch])
      for (int bank = 0; bank <= cfg.banks_m1; bank++) count += merge_pending[ch][bank];
  return count;
endfunction

// First checked bank with an unrepairable verdict, lowest channel first, then lowest bank
function automatic bit unrepairable_place(output int place_channel, output int place_bank);
  place_channel = 0;
  place_bank = 0;
  for (int ch = 0; ch < CHANNELS; ch++) begin
    if (!cfg.chan_enable[ch]) continue;
    for (int bank = 0; bank <= cfg.banks_m1; bank++) begin
      int key = bank_key(ch, bank);
      if (bank_repairable.exists(key) && !bank_repairable[key]) begin
        place_channel = ch;
        place_bank = bank;
        return 1;
      end
    end
  end
  return 0;
endfunction

// Apply the merge rules to the testbench records of every pending bank in reach
// A pending bank above the banks_m1 of its test has no allocation read back and merges nothing.
task automatic merge_model();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    if (!cfg.chan_enable[ch]) continue;
    for (int bank = 0; bank <= cfg.banks_m1; bank++) begin
      int key = bank_key(ch, bank);
      rep_rec_t line[SPARES];
      bit full = 0;
      if (!merge_pending[ch][bank]) continue;
      merge_pending[ch][bank] = 0;
      merged_since_start = 1;
      if (bank_repairable.exists(key) && !bank_repairable[key]) continue;
      line = expected_rec[ch][bank];
      if (alloc_rows.exists(key))
        foreach (alloc_rows[key][i])
          merge_address(line, damaged[ch][bank], 0, alloc_rows[key][i], full);
      if (alloc_cols.exists(key))
        foreach (alloc_cols[key][i])
          merge_address(line, damaged[ch][bank], SPARE_ROWS, alloc_cols[key][i], full);
      if (full) begin
        fail($sformatf("ch%0d bank %0d: the testbench finds no spare for the merge", ch, bank));
        continue;
      end
      for (int s = 0; s < SPARES; s++)
        if (line[s] !== expected_rec[ch][bank][s]) in_fuse[ch][bank][s] = 0;
      expected_rec[ch][bank] = line;
    end
  end
endtask

// Retire the spares of this address, then take the lowest unused spare of its kind that is not
// damaged
function automatic void merge_address(inout rep_rec_t line[SPARES], input bit skip[SPARES],
                                      input int first, input int address, inout bit full);
  int last = (first == 0) ? SPARE_ROWS : SPARES;
  for (int s = first; s < last; s++)
    if (line[s].valid && !line[s].retired && int'(line[s].addr) == address) line[s].retired = 1;
  for (int s = first; s < last; s++) begin
    if (!line[s].valid && !skip[s]) begin
      line[s] = record_of(address);
      return;
    end
  end
  full = 1;
endfunction

// Records in the repair window and the chains against the testbench records
task automatic check_records(bit check_chains = 1);
  logic [31:0] value;
  for (int ch = 0; ch < CHANNELS; ch++) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      reg_write(REG_REPAIR_BASE + 16'h04, 32'(bank << 8) | (32'(ch) << 16));
      reg_read(REG_REPAIR_BASE + 16'h0C, value);
      expect_equal(value[3:0], used_rows(ch, bank), $sformatf("ch%0d bank %0d REP_USED rows", ch,
                   bank));
      expect_equal(value[10:8], used_cols(ch, bank), $sformatf("ch%0d bank %0d REP_USED columns",
                   ch, bank));
      for (int spare = 0; spare < SPARES; spare++) begin
        rep_rec_t seen;
        rep_rec_t expected = expected_rec[ch][bank][spare];
        repair_record(ch, bank, spare, value);
        expect_equal(value, 32'(expected) | (32'(damaged[ch][bank][spare]) << 19), $sformatf(
                     "ch%0d bank %0d spare %0d REP_REC_DATA", ch, bank, spare));
        if (check_chains) begin
          `AQ_GET(ch, seen, chain.record(bank, spare))
          if (seen !== expected)
            fail($sformatf("ch%0d bank %0d spare %0d chain record %h, expected %h", ch, bank, spare,
                           seen, expected));
        end
      end
    end
  end
endtask

// Run the loaded program again and expect the models and the counters to agree
task automatic run_program(longint unsigned limit = 400_000);
  start_repair_test();
  run_and_check(limit);
  for (int ch = 0; ch < CHANNELS; ch++) if (cfg.chan_enable[ch]) check_analysis(ch);
endtask

task automatic expect_no_fails(string when);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int records;
    `AQ_GET(ch, records, board.record_count())
    expect_equal(records, 0, $sformatf("ch%0d failing words %s", ch, when));
  end
endtask

// Result of a repair command in STATUS, REP_STATUS and ERROR
// A place of -1 leaves ERR_CHANNEL and ERR_BANK unchecked. REP_OK has no place, so all three
// place fields must read 0.
task automatic expect_repair_result(rep_err_e expected, bit fuse_command, string what,
                                    int place_channel = -1, int place_bank = -1);
  logic [31:0] status;
  logic [31:0] value;
  wait_repair(status);
  expect_equal(status[11:8], expected, $sformatf("%s STATUS.REP_ERR", what));
  reg_read(REG_REPAIR_BASE, value);
  expect_equal(value[3:0], expected, $sformatf("%s REP_STATUS.ERR", what));
  expect_equal(value[6], fuse_command, $sformatf("%s REP_STATUS.LAST_FUSE", what));
  if (expected == REP_OK) expect_equal(value[27:8], 0, $sformatf("%s REP_STATUS places", what));
  if (place_channel >= 0) begin
    expect_equal(value[15:8], place_channel, $sformatf("%s REP_STATUS.ERR_CHANNEL", what));
    expect_equal(value[23:16], place_bank, $sformatf("%s REP_STATUS.ERR_BANK", what));
  end
  reg_read(REG_ERROR, value);
  expect_equal(value[21], expected != REP_OK, $sformatf("%s ERROR.REPAIR_ERROR", what));
  if (expected != REP_OK) reg_write(REG_CTRL, 32'h4);
  if (place_channel >= 0)
    note($sformatf("%s ended with %s at ch%0d bank %0d", what, expected.name(), place_channel,
                   place_bank));
  else note($sformatf("%s ended with %s", what, expected.name()));
endtask

// Place of REP_UNREPAIRABLE as the testbench records give it
task automatic expected_place(rep_err_e expected, output int place_channel,
                             output int place_bank);
  place_channel = -1;
  place_bank = -1;
  if (expected != REP_UNREPAIRABLE) return;
  if (!unrepairable_place(place_channel, place_bank)) begin
    fail("the testbench finds no unrepairable bank for REP_UNREPAIRABLE");
    place_channel = -1;
  end
endtask

// Soft repair, then the chain traffic and the records
// MERGED must read 1 once a command since the last test start found a pending bank in reach.
task automatic soft_repair(rep_err_e expected = REP_OK);
  int unsigned shifts_before[CHANNELS];
  int unsigned updates_before[CHANNELS];
  int place_channel;
  int place_bank;
  int pending = pending_in_reach();
  logic [31:0] value;
  for (int ch = 0; ch < CHANNELS; ch++) begin
    `AQ_GET(ch, shifts_before[ch], chain.shifts)
    `AQ_GET(ch, updates_before[ch], chain.updates)
  end
  expected_place(expected, place_channel, place_bank);
  note($sformatf("soft repair, %0d pending banks in reach", pending));
  reg_write(REG_CTRL, 32'h8);
  expect_repair_result(expected, 0, "soft repair", place_channel, place_bank);
  if (expected inside {REP_OK, REP_UNREPAIRABLE}) merge_model();
  reg_read(REG_REPAIR_BASE, value);
  if (expected inside {REP_OK, REP_UNREPAIRABLE})
    expect_equal(value[7], merged_since_start, "soft repair REP_STATUS.MERGED");
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int unsigned shifts;
    int unsigned updates;
    int unsigned errors;
    `AQ_GET(ch, shifts, chain.shifts)
    `AQ_GET(ch, updates, chain.updates)
    `AQ_GET(ch, errors, chain.errors)
    expect_equal(shifts - shifts_before[ch], 2 * REP_CHAIN_LEN, $sformatf("ch%0d chain shifts", ch));
    expect_equal(updates - updates_before[ch], 1, $sformatf("ch%0d chain updates", ch));
    expect_equal(errors, 0, $sformatf("ch%0d chain protocol errors", ch));
  end
  check_records();
endtask

// Fuse programming, then the macro's words and the order of the accesses
task automatic fuse_program(rep_err_e expected = REP_OK);
  logic [31:0] value;
  int written[$];
  int checked[$];
  int position = 0;
  int place_channel;
  int place_bank;
  if (fuse.errors != 0) fail($sformatf("%0d fuse handshake violations", fuse.errors));
  fuse.clear_counts();
  expected_place(expected, place_channel, place_bank);
  note($sformatf("fuse programming, %0d pending banks in reach", pending_in_reach()));
  reg_write(REG_CTRL, 32'h10);
  expect_repair_result(expected, 1, "fuse programming", place_channel, place_bank);
  if (fuse.errors != 0) fail($sformatf("%0d fuse handshake violations", fuse.errors));
  if (expected inside {REP_NOT_COMPLETE, REP_UNREPAIRABLE}) begin
    expect_equal(fuse.accesses.size(), 0, "fuse accesses of a refused command");
    return;
  end

  // A command refused for LOAD_FAIL merges nothing, a handshake timeout comes after the merge
  reg_read(REG_REPAIR_BASE, value);
  if (expected == REP_FUSE_TIMEOUT && value[29]) begin
    expect_equal(fuse.accesses.size(), 0, "fuse accesses of a command refused for LOAD_FAIL");
    return;
  end
  merge_model();
  if (expected == REP_FUSE_TIMEOUT) return;

  // New records are written, then every valid record is read back, in address order
  for (int ch = 0; ch < CHANNELS; ch++) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int spare = 0; spare < SPARES; spare++) begin
        if (!expected_rec[ch][bank][spare].valid) continue;
        checked.push_back(fuse_address(ch, bank, spare));
        if (!in_fuse[ch][bank][spare]) written.push_back(fuse_address(ch, bank, spare));
      end
    end
  end
  reg_read(REG_REPAIR_BASE + 16'h10, value);
  expect_equal(value[15:0], written.size(), "REP_FUSE_WORDS");
  expect_equal(fuse.accesses.size(), written.size() + checked.size(), "fuse accesses");
  foreach (written[k]) check_fuse_access(position++, 1, written[k]);
  foreach (checked[k]) check_fuse_access(position++, 0, checked[k]);
  foreach (written[k]) begin
    int ch = written[k] >> (BANK_W + 4);
    int bank = (written[k] >> 4) & ((1 << BANK_W) - 1);
    in_fuse[ch][bank][written[k]&15] = 1;
  end
  if (expected != REP_OK) return;
  foreach (checked[k]) begin
    int ch = checked[k] >> (BANK_W + 4);
    int bank = (checked[k] >> 4) & ((1 << BANK_W) - 1);
    expect_equal(fuse.word(checked[k]), 32'(expected_rec[ch][bank][checked[k]&15]), $sformatf(
                 "fuse word %0h", checked[k]));
  end
  note($sformatf("%0d fuse words programmed, %0d read back", written.size(), checked.size()));
endtask

// One logged fuse access against the expected kind, word and written data
task automatic check_fuse_access(int index, bit write, int address);
  int ch = address >> (BANK_W + 4);
  int bank = (address >> 4) & ((1 << BANK_W) - 1);
  logic [FUSE_DW-1:0] data = 32'(expected_rec[ch][bank][address&15]);
  if (index >= fuse.accesses.size()) return;
  if (fuse.accesses[index].write != write || fuse.accesses[index].addr != address)
    fail($sformatf("fuse access %0d: %s of word %0h, expected %s of %0h", index,
                   fuse.accesses[index].write ? "write" : "read", fuse.accesses[index].addr,
                   write ? "write" : "read", address));
  else if (write && fuse.accesses[index].data !== data)
    fail($sformatf("fuse word %0h written as %08h, expected %08h", address,
                   fuse.accesses[index].data, data));
endtask

// Wait for the fuse records read back after reset
task automatic load_result(output logic [31:0] value);
  longint started = cycle;
  do begin
    repeat (64) @(posedge clk);
    reg_read(REG_REPAIR_BASE, value);
  end while (value[28] && cycle - started < 200_000);
  if (value[28]) fail("fuse records still loading");
endtask

// Start from a blank part once the read-back after the last reset is over
task automatic prepare(tb_cfg_t c);
  logic [31:0] value;
  load_result(value);
  configure(c);
  clear_arrays();
  clear_expected_records();
endtask

function automatic void clear_expected_records();
  for (int ch = 0; ch < CHANNELS; ch++)
    for (int bank = 0; bank < BANKS; bank++)
      for (int spare = 0; spare < SPARES; spare++) begin
        expected_rec[ch][bank][spare] = '0;
        in_fuse[ch][bank][spare] = 0;
        damaged[ch][bank][spare] = 0;
      end
endfunction

// Fault helpers, physical positions equal logical ones with the default scrambles
task automatic stuck_cell(int ch, int bank, int row, int col, int bit_index, bit value);
  fault_t f = empty_fault();
  f.cls = FLT_SAF;
  f.bank = bank;
  f.prow = row;
  f.pcol = col;
  f.bit_index = bit_index;
  f.value = value;
  inject(ch, f);
endtask

task automatic word_line(int ch, int bank, int row);
  for (int col = 0; col < (1 << cfg.col_bits); col++) stuck_cell(ch, bank, row, col, col % DATA_W, col % 2);
endtask

task automatic column_line_fail(int ch, int bank, int col, int first_row, int last_row);
  for (int row = first_row; row <= last_row; row++) stuck_cell(ch, bank, row, col, 3, row % 2);
endtask

task automatic spare_stuck(int ch, int bank, int spare_row, int spare_col, int row, int col,
                           int bit_index, bit value);
  fault_t f = empty_fault();
  f.cls = FLT_SAF;
  f.bank = bank;
  f.bit_index = bit_index;
  f.value = value;
  `AQ_ON_CHANNEL(ch, array.add_spare_fault(f, spare_row, spare_col, row, col))
endtask

task automatic load_march(int banks_m1);
  region_t region = full_region();
  region.bank_hi = banks_m1;
  code.delete();
  march_c_minus(code, region);
  load_program(code);
endtask

// Rows and columns on several banks and channels, repair, retest and fuses
task automatic test_repair_retest();
  tb_cfg_t c = default_cfg();
  int last = CHANNELS - 1;
  c.banks_m1 = 3;
  prepare(c);

  note("faults needing rows and columns on channels 0, 1 and the last");
  word_line(0, 0, 2);
  stuck_cell(0, 0, 5, 1, 4, 0);
  stuck_cell(0, 0, 9, 1, 9, 1);
  stuck_cell(0, 0, 12, 1, 17, 0);
  stuck_cell(0, 0, 7, 6, 2, 1);
  column_line_fail(0, 2, 5, 0, 15);
  stuck_cell(0, 2, 3, 0, 1, 1);
  stuck_cell(0, 2, 3, 2, 6, 0);
  stuck_cell(1, 1, 1, 1, 0, 1);
  stuck_cell(1, 1, 1, 2, 0, 0);
  stuck_cell(1, 1, 1, 3, 8, 1);
  stuck_cell(1, 1, 4, 6, 11, 0);
  stuck_cell(1, 1, 8, 6, 12, 1);
  stuck_cell(1, 1, 11, 6, 13, 0);
  stuck_cell(1, 1, 14, 0, 31, 1);
  stuck_cell(1, 3, 6, 4, 5, 0);
  stuck_cell(last, 3, 15, 7, 30, 1);
  stuck_cell(last, 3, 0, 0, 29, 0);
  stuck_cell(last, 1, 10, 3, 3, 1);
  load_march(c.banks_m1);
  run_program();
  soft_repair();

  note("retest through the spares");
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.clear_spare_hits())
  run_program();
  expect_no_fails("after soft repair");
  for (int ch = 0; ch < CHANNELS; ch++) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int spare = 0; spare < SPARES; spare++) begin
        longint unsigned hits;
        `AQ_GET(ch, hits, array.spare_hits[bank][spare])
        if (expected_rec[ch][bank][spare].valid && hits == 0)
          fail($sformatf("ch%0d bank %0d spare %0d never served an access", ch, bank, spare));
        if (!expected_rec[ch][bank][spare].valid && hits != 0)
          fail($sformatf("ch%0d bank %0d unused spare %0d served %0d accesses", ch, bank, spare, hits));
      end
    end
  end
  fuse_program();
endtask

// A spare row that fails is replaced and its record retired
task automatic test_faulty_spare();
  tb_cfg_t c = default_cfg();
  int bank = 1;
  longint unsigned hits;
  prepare(c);

  note("word lines at rows 5 and 9 of bank 1");
  word_line(0, bank, 5);
  word_line(0, bank, 9);
  load_march(c.banks_m1);
  run_program();
  soft_repair();
  if (expected_rec[0][bank][0] !== record_of(5) && expected_rec[0][bank][1] !== record_of(5))
    fail("row 5 is not on spare row 0 or 1");

  note("five bad words on the spare row of row 5");
  for (int s = 0; s < 2; s++) begin
    if (expected_rec[0][bank][s] !== record_of(5)) continue;
    for (int col = 0; col < 5; col++) spare_stuck(0, bank, s, -1, 5, col, 2 * col + 1, col % 2);
  end
  run_program();
  soft_repair();
  for (int s = 0; s < 2; s++)
    if (int'(expected_rec[0][bank][s].addr) == 5 && !expected_rec[0][bank][s].retired)
      fail($sformatf("the bad spare row %0d was not retired", s));
  if (expected_rec[0][bank][2] !== record_of(5)) fail("row 5 did not move to spare row 2");

  note("retest, only the new spare row serves row 5");
  `AQ_ON_CHANNEL(0, array.clear_spare_hits())
  run_program();
  expect_no_fails("after the replacement");
  for (int s = 0; s < 3; s++) begin
    `AQ_GET(0, hits, array.spare_hits[bank][s])
    if (expected_rec[0][bank][s].retired && hits != 0)
      fail($sformatf("retired spare row %0d served %0d accesses", s, hits));
    if (!expected_rec[0][bank][s].retired && hits == 0)
      fail($sformatf("spare row %0d served no access", s));
  end
  fuse_program();
endtask

// A word line through four repaired columns takes one spare row
task automatic test_spare_columns_full();
  tb_cfg_t c = default_cfg();
  int bank = 0;
  int columns[4] = '{1, 3, 4, 6};
  logic [31:0] value;
  prepare(c);

  note("bit lines in columns 1, 3, 4 and 6 of bank 0");
  foreach (columns[i]) column_line_fail(0, bank, columns[i], 0, 15);
  load_march(c.banks_m1);
  run_program();
  soft_repair();
  expect_equal(used_cols(0, bank), SPARE_COLS, "spare columns in use");

  note("word line at row 10 across the array and the spare columns");
  word_line(0, bank, 10);
  for (int s = 0; s < SPARE_COLS; s++) spare_stuck(0, bank, -1, s, 10, 0, 20 + s, s % 2);
  run_program();
  analyzer_read(0, 8'h0C, value);
  expect_equal(value, 0, "ch0 EARLY");
  expect_equal(alloc_rows[bank_key(0, bank)].size(), 1, "new spare rows");
  soft_repair();
  run_program();
  expect_no_fails("after the row repair");
  fuse_program();
endtask

// Fuse records read back at reset, then more records programmed on top
task automatic test_fuse_preloaded();
  tb_cfg_t c = default_cfg();
  int other = 1 % CHANNELS;
  prepare(c);

  note($sformatf("fuse records in banks 0 and 1 of ch0 and bank 1 of ch%0d", other));
  preload(0, 0, 0, record_of(4));
  preload(0, 0, SPARE_ROWS, record_of(2));
  preload(0, 1, 0, '{valid: 1, retired: 1, addr: 7});
  preload(0, 1, 1, record_of(7));
  preload(other, 1, SPARE_ROWS, record_of(5));
  reset_and_load(c);

  note("faults under the loaded spares, a bad retired spare, and new faults");
  word_line(0, 0, 4);
  column_line_fail(0, 0, 2, 0, 15);
  word_line(0, 1, 7);
  for (int col = 0; col < 5; col++) spare_stuck(0, 1, 0, -1, 7, col, col + 8, 1);
  column_line_fail(other, 1, 5, 0, 15);
  word_line(0, 1, 11);
  stuck_cell(0, 0, 9, 5, 6, 1);
  stuck_cell(other, 0, 3, 3, 2, 0);
  load_march(c.banks_m1);
  run_program();
  if (expected_rec[0][1][0].retired !== 1) fail("the retired spare row lost its retired bit");
  fuse_program();

  note("engine reset, the part starts with every record");
  reset_and_load(c);
  load_march(c.banks_m1);
  run_program();
  expect_no_fails("after the reset");
endtask

// Place a record in the fuses before a reset
task automatic preload(int ch, int bank, int spare, rep_rec_t record);
  fuse.preload(fuse_address(ch, bank, spare), 32'(record));
  expected_rec[ch][bank][spare] = record;
  in_fuse[ch][bank][spare] = 1;
endtask

// Place a damaged word in the fuses before a reset, its spare then holds no record
task automatic preload_damaged(int ch, int bank, int spare, logic [FUSE_DW-1:0] word);
  fuse.preload(fuse_address(ch, bank, spare), word);
  expected_rec[ch][bank][spare] = '0;
  in_fuse[ch][bank][spare] = 0;
  damaged[ch][bank][spare] = 1;
endtask

// Reset the engine and check the fuse read-back, the refusals meanwhile and the loaded records
task automatic reset_and_load(tb_cfg_t c);
  int unsigned shifts_before[CHANNELS];
  int unsigned updates_before[CHANNELS];
  logic [31:0] value;
  int words = CHANNELS * BANKS * SPARES;
  for (int ch = 0; ch < CHANNELS; ch++) begin
    `AQ_GET(ch, shifts_before[ch], chain.shifts)
    `AQ_GET(ch, updates_before[ch], chain.updates)
  end
  if (fuse.errors != 0) fail($sformatf("%0d fuse handshake violations", fuse.errors));
  fuse.clear_counts();
  engine_reset();
  clear_pending();
  alloc_rows.delete();
  alloc_cols.delete();
  bank_repairable.delete();

  // Commands are refused while the records load, configuration is not
  repeat (4) @(posedge clk);
  reg_read(REG_REPAIR_BASE, value);
  expect_equal(value[28], 1, "REP_STATUS.LOADING after reset");
  expect_equal(value[4], 1, "REP_STATUS.BUSY after reset");
  reg_read(REG_STATUS, value);
  expect_equal(value[2:0], 0, "STATUS state and busy while loading");
  reg_write(REG_CTRL, 32'h1, 1);
  reg_write(REG_CTRL, 32'h10, 1);
  reg_read(REG_ERROR, value);
  expect_equal(value[18:17], 2'b11, "ERROR START_REFUSED and WRITE_REFUSED while loading");
  reg_write(REG_CTRL, 32'h4);
  reg_write(REG_IRQ_STATUS, 32'hF);
  configure(c);
  load_result(value);
  expect_equal(value[3:0], REP_OK, "REP_STATUS.ERR of the fuse load");
  expect_equal(value[5], 1, "REP_STATUS.DONE after the fuse load");
  expect_equal(value[29], 0, "REP_STATUS.LOAD_FAIL");
  reg_read(REG_ERROR, value);
  expect_equal(value, 0, "ERROR after the fuse load");
  reg_read(REG_STATUS, value);
  expect_equal(value[11:8], REP_OK, "STATUS.REP_ERR after the fuse load");
  reg_read(REG_IRQ_STATUS, value);
  expect_equal(value, 0, "IRQ_STATUS after the fuse load");
  note($sformatf("fuse load read %0d words", fuse.reads));

  // Every word is read once, in channel, bank and spare order
  expect_equal(fuse.accesses.size(), words, "fuse words read at reset");
  expect_equal(fuse.writes, 0, "fuse words written at reset");
  foreach (fuse.accesses[index]) begin
    int address = fuse_address(index / (BANKS * SPARES), (index / SPARES) % BANKS, index % SPARES);
    if (fuse.accesses[index].write || fuse.accesses[index].addr != address)
      fail($sformatf("fuse load access %0d: %s of %0h, expected a read of %0h", index,
                     fuse.accesses[index].write ? "write" : "read", fuse.accesses[index].addr,
                     address));
  end
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int unsigned shifts;
    int unsigned updates;
    `AQ_GET(ch, shifts, chain.shifts)
    `AQ_GET(ch, updates, chain.updates)
    expect_equal(shifts - shifts_before[ch], 2 * REP_CHAIN_LEN, $sformatf(
                 "ch%0d chain shifts of the fuse load", ch));
    expect_equal(updates - updates_before[ch], 1, $sformatf("ch%0d chain updates of the fuse load",
                 ch));
  end
  check_records();
endtask

// A fuse load that is still running shows no repair error yet
task automatic expect_no_load_error(string when);
  logic [31:0] value;
  reg_read(REG_REPAIR_BASE, value);
  expect_equal(value[28], 1, $sformatf("REP_STATUS.LOADING %s", when));
  reg_read(REG_STATUS, value);
  expect_equal(value[11:8], REP_OK, $sformatf("STATUS.REP_ERR %s", when));
  reg_read(REG_ERROR, value);
  expect_equal(value[21], 0, $sformatf("ERROR.REPAIR_ERROR %s", when));
endtask

// A failed fuse load is a repair error, with the error interrupt and no REPAIR_DONE, and
// ERROR_CLEAR with the W1C of IRQ_STATUS drops the interrupt, the result stays in STATUS
task automatic expect_load_error(rep_err_e code);
  logic [31:0] value;
  reg_read(REG_STATUS, value);
  expect_equal(value[11:8], code, "STATUS.REP_ERR after the failed load");
  expect_equal(value[5], 0, "STATUS.REPAIR_DONE after the failed load");
  reg_read(REG_ERROR, value);
  expect_equal(value[21], 1, "ERROR.REPAIR_ERROR after the failed load");
  reg_read(REG_IRQ_STATUS, value);
  expect_equal(value[3], 1, "IRQ_STATUS.ERROR after the failed load");
  expect_equal(value[2], 0, "IRQ_STATUS.REPAIR_DONE after the failed load");
  expect_equal(irq, 1, "o_irq with IRQ_ENABLE.ERROR after the failed load");
  reg_write(REG_CTRL, 32'h4);
  reg_write(REG_IRQ_STATUS, 32'hF);
  repeat (2) @(posedge clk);
  expect_equal(irq, 0, "o_irq after ERROR_CLEAR and the IRQ_STATUS write");
  reg_read(REG_ERROR, value);
  expect_equal(value, 0, "ERROR after ERROR_CLEAR");
  reg_read(REG_STATUS, value);
  expect_equal(value[11:8], code, "STATUS.REP_ERR after ERROR_CLEAR");
  reg_write(REG_IRQ_ENABLE, 32'h0);
  note($sformatf("failed fuse load reported as %s", code.name()));
endtask

// The fuse macro does not answer the read-back at reset
task automatic test_fuse_load_timeout();
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  int unsigned shifts_before;
  prepare(c);
  word_line(0, 1, 6);

  note("fuse macro silent through an engine reset");
  fuse.silent = 1;
  fuse.clear_counts();
  shifts_before = g_chan[0].chain.shifts;
  engine_reset();
  expect_no_load_error("while the fuse load runs");
  reg_write(REG_IRQ_ENABLE, 32'h8);
  configure(c);
  load_result(value);
  expect_equal(value[3:0], REP_FUSE_TIMEOUT, "REP_STATUS.ERR of the fuse load");
  expect_equal(value[29], 1, "REP_STATUS.LOAD_FAIL");
  expect_equal(value[27:8], 0, "REP_STATUS channel, bank and spare of the failed word");
  expect_equal(fuse.abandoned, 1, "abandoned fuse requests");
  expect_equal(g_chan[0].chain.shifts - shifts_before, 2 * REP_CHAIN_LEN,
               "chain shifts after the failed load");
  fuse.silent = 0;
  expect_load_error(REP_FUSE_TIMEOUT);

  note("soft repair is allowed, fuse programming is refused");
  load_march(c.banks_m1);
  run_program();
  soft_repair();
  fuse_program(REP_FUSE_TIMEOUT);
  expect_equal(fuse.accesses.size(), 0, "fuse accesses after the failed load");
  reg_read(REG_REPAIR_BASE, value);
  expect_equal(value[29], 1, "REP_STATUS.LOAD_FAIL after fuse programming");
endtask

// Word-line shorts in one row of every bank flood the analyzer while its store swaps banks
// A flood confined to one bank cannot back up the analyzer input FIFO: once the row is promoted
// (at its fifth fail) every later fail is filtered at one a cycle, as fast as fails can arrive.
// Reading the shorted row of all banks in column order alternates the bank from one fail to the
// next, so each of the first five fails of every bank needs the store loaded with its own bank,
// a swap of 5 to 9 cycles, while the flood goes on at up to one fail a cycle behind them.
task automatic test_wordline_flood();
  tb_cfg_t c = default_cfg();
  int bank = 1;
  int flood_row = 10;
  int peak_level = 0;
  int store_fails;
  region_t region;
  logic [31:0] status;
  logic [31:0] value;
  logic [2:0] verdict;
  c.lockstep = 1;
  c.col_bits = 6;
  c.banks_m1 = (BANKS >= 8) ? 7 : BANKS - 1;
  prepare(c);
  region = full_region();

  note("24 sparse cells in columns 40 to 42, rows 0 to 7, of bank 1 on ch0");
  for (int col = 40; col < 43; col++)
    for (int row = 0; row < 8; row++) stuck_cell(0, bank, row, col, row + col % 8, (row + col) % 2);

  // Promoting row 10 of bank 1 leaves 7 spare rows, so columns 40 to 42 follow in a cascade
  note($sformatf("every word of row %0d fails every read in banks 0 to %0d, column 20 of bank 1 fails in rows 11 to 15",
                 flood_row, c.banks_m1));
  for (int flooded = 0; flooded <= c.banks_m1; flooded++) begin
    for (int col = 0; col < 64; col++) begin
      stuck_cell(0, flooded, flood_row, col, col % DATA_W, 0);
      stuck_cell(0, flooded, flood_row, col, (col + 1) % DATA_W, 1);
    end
  end
  column_line_fail(0, bank, 20, 11, 15);

  // Sparse cells first, then the flood in column order with the bank innermost, then March C-
  code.delete();
  element(code, region, '{w0()});
  element(code, with_rows(region, 0, 7), '{r0(), w1(), r1(), w0()});
  element(code, with_rows(region, flood_row, flood_row), '{r0()}, 0, ORDER_COL);
  march_c_minus(code, region);
  load_program(code);
  start_repair_test();

  // Watch the analyzer while the test runs
  for (int poll = 0; 1; poll++) begin
    repeat (4) @(posedge clk);
    analyzer_read(0, 8'h00, value);
    if (int'(value[15:8]) > peak_level) peak_level = int'(value[15:8]);
    if (value[15:8] > ANA_FIFO_DEPTH) fail($sformatf("analyzer level %0d", value[15:8]));
    if (poll % 16 != 0) continue;
    read_verdict(0, bank, verdict);
    if (verdict[1:0] == VERDICT_UNREPAIRABLE) fail("bank 1 called unrepairable during the test");
    reg_read(REG_STATUS, status);
    if (status[3] || status[4]) break;
  end

  // Each of the first five fails of every bank takes at least 5 cycles of store swap, and fails
  // arrive at one a read, so the level must pass half the FIFO before the swaps are over
  store_fails = 5 * (c.banks_m1 + 1);
  note($sformatf("analyzer input level peaked at %0d of %0d, %0d fails needed a swap", peak_level,
                 ANA_FIFO_DEPTH, store_fails));
  if (peak_level < ANA_FIFO_DEPTH / 2)
    fail($sformatf("the analyzer input FIFO peaked at %0d, below %0d", peak_level,
                   ANA_FIFO_DEPTH / 2));
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++) check_channel(ch);
  check_gfail();
  for (int ch = 0; ch < CHANNELS; ch++) check_analysis(ch);
  begin
    int records = g_chan[0].board.record_count();
    if (records <= FAIL_FIFO_DEPTH)
      fail($sformatf("only %0d records, the fail FIFO did not overflow", records));
    analyzer_read(0, 8'h50, value);
    expect_equal(value, records, "ch0 analyzer ANALYZED");
    note($sformatf("ch0: %0d records, %0d past the fail FIFO", records, records - FAIL_FIFO_DEPTH));
  end
  analyzer_read(0, 8'h0C, value);
  expect_equal(value, 0, "ch0 EARLY");
  for (int flooded = 0; flooded <= c.banks_m1; flooded++)
    if (!holds(alloc_rows[bank_key(0, flooded)], flood_row))
      fail($sformatf("row %0d of bank %0d has no spare row", flood_row, flooded));
  for (int col = 40; col < 43; col++)
    if (!holds(alloc_cols[bank_key(0, bank)], col)) fail($sformatf("column %0d has no spare column", col));
  if (!holds(alloc_cols[bank_key(0, bank)], 20)) fail("column 20 has no spare column");
  soft_repair();
  run_program();
  expect_no_fails("after soft repair");
endtask

// More must-repair rows than spares, found while the test runs
task automatic test_early_unrepairable();
  tb_cfg_t c = default_cfg();
  logic [31:0] status;
  logic [31:0] value;
  logic [2:0] verdict;
  longint started;
  longint found = -1;
  c.banks_m1 = 3;
  prepare(c);

  note("nine word lines in bank 0 and one cell in bank 2 of ch0");
  for (int row = 0; row < 9; row++) word_line(0, 0, row);
  stuck_cell(0, 2, 4, 4, 7, 1);
  load_march(c.banks_m1);
  start_repair_test();
  started = cycle;

  // Poll the verdict until the test ends
  do begin
    repeat (8) @(posedge clk);
    read_verdict(0, 0, verdict);
    reg_read(REG_STATUS, status);
    if (found < 0 && verdict[1:0] == VERDICT_UNREPAIRABLE) begin
      if (status[3]) fail("bank 0 reported unrepairable only after the test ended");
      else begin
        found = cycle;
        if (verdict[2]) fail("complete bit set during the test");
        analyzer_read(0, 8'h0C, value);
        expect_equal(value[0], 1, "ch0 EARLY bit of bank 0 during the test");
      end
    end
  end while (!status[3] && !status[4] && cycle - started < 400_000);
  if (found < 0) fail("bank 0 was not reported unrepairable during the test");
  else note($sformatf("bank 0 unrepairable %0d cycles after the start, test ended after %0d",
                      found - started, cycle - started));
  repeat (20) @(posedge clk);
  for (int ch = 0; ch < CHANNELS; ch++) check_channel(ch);
  for (int ch = 0; ch < CHANNELS; ch++) check_analysis(ch);
  analyzer_read(0, 8'h0C, value);
  expect_equal(value, 1, "ch0 EARLY after the test");
  analyzer_read(0, 8'h54, value);
  if (value == 0) fail("no fail of the unrepairable bank was dropped");

  fuse_program(REP_UNREPAIRABLE);
  soft_repair(REP_UNREPAIRABLE);
  for (int s = 0; s < SPARES; s++)
    expect_equal(expected_rec[0][0][s].valid, 0, $sformatf("bank 0 spare %0d merged", s));
  fuse_program(REP_UNREPAIRABLE);
endtask

// Fuse macro faults after a repairable test
task automatic test_fuse_fault(bit timeout);
  tb_cfg_t c = default_cfg();
  logic [31:0] value;
  c.fuse_timeout = 40;
  prepare(c);
  word_line(0, 1, 6);
  stuck_cell(1 % CHANNELS, 0, 2, 2, 2, 1);
  load_march(c.banks_m1);
  run_program();

  if (timeout) begin
    note("fuse macro that never acknowledges");
    fuse.silent = 1;
    fuse_program(REP_FUSE_TIMEOUT);
    expect_equal(fuse.writes, 0, "fuse words written");
    expect_equal(fuse.abandoned, 1, "abandoned fuse requests");
    reg_read(REG_REPAIR_BASE + 16'h10, value);
    expect_equal(value[15:0], 0, "REP_FUSE_WORDS");
    // The registered acknowledge holds a timed-out request for FUSE_TIMEOUT + 1 cycles
    if (fuse.req_fall - fuse.req_rise != c.fuse_timeout + 1)
      fail($sformatf("request held for %0d cycles, FUSE_TIMEOUT %0d",
                     fuse.req_fall - fuse.req_rise, c.fuse_timeout));
    repeat (200) @(posedge clk);
    if (fuse_req) fail("fuse request raised again after the timeout");

    note("fuse macro whose acknowledge never falls");
    fuse.silent = 0;
    fuse.hold_ack = 1;
    fuse_program(REP_FUSE_TIMEOUT);
    expect_equal(fuse.writes, 1, "fuse words written");
    reg_read(REG_REPAIR_BASE + 16'h10, value);
    expect_equal(value[15:0], 1, "REP_FUSE_WORDS");
    fuse.hold_ack = 0;
    repeat (4) @(posedge clk);
    if (fuse_ack) fail("acknowledge still high");
  end else begin
    note("fuse macro whose valid bit cannot be blown");
    fuse.stuck_zero = 32'h4_0000;
    fuse_program(REP_FUSE_MISMATCH);
    expect_equal(fuse.reads, fuse.writes, "fuse words read back");
  end
  reg_read(REG_STATUS, value);
  if (value[11:8] == REP_OK) fail("STATUS reports the repair as done without error");
endtask

task automatic run_repair_test(string name, output bit found);
  found = 1;
  case (name)
    "repair_retest": test_repair_retest();
    "faulty_spare": test_faulty_spare();
    "spare_columns_full": test_spare_columns_full();
    "fuse_preloaded": test_fuse_preloaded();
    "wordline_flood": test_wordline_flood();
    "early_unrepairable": test_early_unrepairable();
    "fuse_load_timeout": test_fuse_load_timeout();
    "fuse_timeout": test_fuse_fault(1);
    "fuse_mismatch": test_fuse_fault(0);
    default: found = 0;
  endcase
endtask
