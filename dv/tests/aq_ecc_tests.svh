// On-die ECC tests

// Syndrome entries taken out during a test, per channel, HEAD1 above HEAD0
logic [63:0] syn_taken[CHANNELS][$];

// Faulty cells of one word, at most two
typedef struct {
  int bank;
  int row;
  int col;
  int cells;
  int bits[2];
  bit values[2];
} ecc_word_t;

function automatic tb_cfg_t ecc_cfg(bit ecc_on);
  tb_cfg_t c = default_cfg();
  c.ecc_on = ecc_on;
  return c;
endfunction

function automatic int ecc_key(int bank, int row, int col);
  return (bank << 24) | (row << 6) | col;
endfunction

// Syndrome-logging program, every word written before it is read
// Each word is then read as zeros twice and as ones once, and as zeros again in each extra pass.
function automatic void syndrome_march(ref insn_word_t code[$], input region_t region,
                                       input int extra_passes = 0);
  code.delete();
  element(code, region, '{w0()});
  element(code, region, '{r0(), w1()});
  element(code, region, '{r1(), w0()}, 1);
  element(code, region, '{r0()});
  for (int i = 0; i < extra_passes; i++) element(code, region, '{r0()});
  finish(code);
endfunction

function automatic region_t ecc_small_region(int rows);
  return '{bank_lo: 0, bank_hi: 0, row_lo: 0, row_hi: rows - 1, col_lo: 0, col_hi: 7};
endfunction

// Stuck cells of one word, placed in the array of a channel
task automatic ecc_place(int ch, ecc_word_t w);
  for (int i = 0; i < w.cells; i++) stuck_cell(ch, w.bank, w.row, w.col, w.bits[i], w.values[i]);
endtask

function automatic ecc_word_t ecc_word(int bank, int row, int col, int bit_a, bit value_a,
                                       int bit_b = -1, bit value_b = 0);
  ecc_word_t w;
  w.bank = bank;
  w.row = row;
  w.col = col;
  w.cells = (bit_b < 0) ? 1 : 2;
  w.bits[0] = bit_a;
  w.values[0] = value_a;
  w.bits[1] = bit_b;
  w.values[1] = value_b;
  return w;
endfunction

// Outcome of the syndrome program on a word with stuck cells, from the faults alone
// The default map stores zeros and ones as solid codewords, so a read of value v finds the cells
// whose stuck value differs from bit b of the encoded solid word.
task automatic ecc_expected(ecc_word_t w, output int corrected, output int uncorrectable,
                            output int records, output logic [CW_W-1:0] mask);
  corrected = 0;
  uncorrectable = 0;
  records = 0;
  mask = '0;
  for (int value = 0; value < 2; value++) begin
    logic [CW_W-1:0] stored = value ? ecc_codeword('1) : '0;
    int reads = value ? 1 : 2;
    int wrong = 0;
    logic [CW_W-1:0] data_mask = '0;
    for (int i = 0; i < w.cells; i++) begin
      if (w.values[i] != stored[w.bits[i]]) begin
        wrong++;
        if (w.bits[i] < DATA_W) data_mask[w.bits[i]] = 1;
      end
    end
    if (wrong == 1) corrected += reads;
    if (wrong == 2) begin
      uncorrectable += reads;
      if (data_mask != 0) begin
        records += reads;
        mask = data_mask;
      end
    end
  end
endtask

// Events and records of one channel against the stuck cells of its words
task automatic ecc_check_words(int ch, ecc_word_t words[$]);
  int index_of[int];
  int corrected[$];
  int uncorrectable[$];
  int records[$];
  int events;
  int record_count;
  int stray = 0;

  foreach (words[i]) begin
    index_of[ecc_key(words[i].bank, words[i].row, words[i].col)] = i;
    corrected.push_back(0);
    uncorrectable.push_back(0);
    records.push_back(0);
  end

  // Tally the predicted events word by word, each with the syndrome of its wrong cells
  `AQ_GET(ch, events, board.event_count())
  for (int i = 0; i < events; i++) begin
    syn_event_t e;
    int k;
    bit known = 0;
    `AQ_GET(ch, e, board.event_at(i))
    if (!index_of.exists(ecc_key(e.bank, e.row, e.col))) begin
      stray++;
      if (stray <= 5)
        fail($sformatf("ch%0d: event at b%0d r%0d c%0d, a word without a faulty cell", ch, e.bank,
                       e.row, e.col));
      continue;
    end
    k = index_of[ecc_key(e.bank, e.row, e.col)];
    if (e.severity == SEV_CORRECTED) begin
      corrected[k]++;
      for (int j = 0; j < words[k].cells; j++)
        if (e.syndrome == code_column(words[k].bits[j])) known = 1;
    end else if (e.severity == SEV_UNCORRECTABLE) begin
      uncorrectable[k]++;
      known = words[k].cells == 2 &&
          e.syndrome == (code_column(words[k].bits[0]) ^ code_column(words[k].bits[1]));
    end
    if (!known)
      fail($sformatf("ch%0d: event %0d at b%0d r%0d c%0d has severity %0d and syndrome %h", ch, i,
                     e.bank, e.row, e.col, e.severity, e.syndrome));
  end

  // Tally the records, each with the data bits of its wrong cells
  `AQ_GET(ch, record_count, board.record_count())
  for (int i = 0; i < record_count; i++) begin
    fail_record_t r;
    `AQ_GET(ch, r, board.record_at(i))
    if (!index_of.exists(ecc_key(r.bank, r.row, r.col))) begin
      fail($sformatf("ch%0d: record at b%0d r%0d c%0d, a word without a faulty cell", ch, r.bank,
                     r.row, r.col));
      continue;
    end
    records[index_of[ecc_key(r.bank, r.row, r.col)]]++;
  end

  // Compare with what the faults give
  foreach (words[i]) begin
    int want_corrected;
    int want_uncorrectable;
    int want_records;
    logic [CW_W-1:0] want_mask;
    ecc_expected(words[i], want_corrected, want_uncorrectable, want_records, want_mask);
    if (corrected[i] != want_corrected || uncorrectable[i] != want_uncorrectable ||
        records[i] != want_records)
      fail($sformatf(
           "ch%0d word b%0d r%0d c%0d bits %0d/%0d: %0d corrected, %0d uncorrectable, %0d records, expected %0d, %0d, %0d",
           ch, words[i].bank, words[i].row, words[i].col, words[i].bits[0], words[i].bits[1],
           corrected[i], uncorrectable[i], records[i], want_corrected, want_uncorrectable,
           want_records));
    for (int r = 0; r < record_count; r++) begin
      fail_record_t rec;
      `AQ_GET(ch, rec, board.record_at(r))
      if (ecc_key(rec.bank, rec.row, rec.col) == ecc_key(words[i].bank, words[i].row, words[i].col)
          && (rec.mask != want_mask || rec.popcount != $countones(want_mask)))
        fail($sformatf("ch%0d record %0d: mask %h popcount %0d, expected %h", ch, r, rec.mask,
                       rec.popcount, want_mask));
    end
  end
endtask

// Read the syndrome counters of one channel against given values
task automatic ecc_expect_counters(int ch, longint unsigned corrected,
                                   longint unsigned uncorrectable, longint unsigned dropped);
  longint unsigned counter;
  reg_read64(chan_reg(ch, CH_CORRECTED_LO), counter);
  expect_equal(counter, corrected, $sformatf("ch%0d CH_CORRECTED", ch));
  reg_read64(chan_reg(ch, CH_UNCORR_LO), counter);
  expect_equal(counter, uncorrectable, $sformatf("ch%0d CH_UNCORR", ch));
  reg_read64(chan_reg(ch, CH_SYN_DROPPED_LO), counter);
  expect_equal(counter, dropped, $sformatf("ch%0d CH_SYN_DROPPED", ch));
endtask

// Turn the sensing errors of every channel on or off
task automatic ecc_sense_flips(bit on);
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.sense_flips = on)
endtask

// One faulty cell per word: CORRECTED events with the column of that cell, no record
task automatic test_ecc_correct_single();
  tb_cfg_t c = ecc_cfg(1);
  ecc_word_t words[CHANNELS][$];
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    for (int i = 0; i < 8; i++) begin
      ecc_word_t w;
      if (i == 7) w = ecc_word(1, (3 * i + ch) % 16, (5 * i + 2 * ch) % 8, DATA_W + ch % ECC_K, 1);
      else w = ecc_word(i % 2, (3 * i + ch) % 16, (5 * i + 2 * ch) % 8, (11 * i + 5 * ch) % DATA_W,
                        i % 2);
      ecc_place(ch, w);
      words[ch].push_back(w);
    end
  end
  note("one stuck cell in each of eight words per channel, one of them in a check mat");
  syndrome_march(code, full_region());
  load_program(code);
  start_test();
  run_and_check(400_000, 1);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    sb_counts_t counts;
    `AQ_GET(ch, counts, board.counts())
    ecc_check_words(ch, words[ch]);
    expect_equal(counts.fail_words, 0, $sformatf("ch%0d failing words with ECC on", ch));
    expect_equal(counts.uncorrectable, 0, $sformatf("ch%0d uncorrectable events", ch));
    if (counts.corrected == 0) fail($sformatf("ch%0d logged no CORRECTED event", ch));
  end
endtask

// Two faulty cells in one word: UNCORRECTABLE events, and records when a data cell is wrong
task automatic test_ecc_uncorrectable_double();
  tb_cfg_t c = ecc_cfg(1);
  ecc_word_t words[CHANNELS][$];
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int a = (7 * ch + 1) % DATA_W;
    int b = (7 * ch + 12) % DATA_W;
    words[ch].push_back(ecc_word(0, 2, (ch + 1) % 8, a, 0, b, 0));
    words[ch].push_back(ecc_word(1, 5, (ch + 3) % 8, a, 1, b, 1));
    words[ch].push_back(ecc_word(0, 9, (ch + 5) % 8, b, 1, DATA_W + ch % ECC_K, 1));
    words[ch].push_back(ecc_word(1, 12, ch % 8, DATA_W + 1, 1, DATA_W + 4, 1));
    words[ch].push_back(ecc_word(0, 14, (ch + 2) % 8, a, 0, a + 1 - 2 * (a % 2), 1));
    foreach (words[ch][i]) ecc_place(ch, words[ch][i]);
  end
  note("two stuck cells in each of five words per channel, data and check mats mixed");
  syndrome_march(code, full_region());
  load_program(code);
  start_test();
  run_and_check(400_000, 1);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    sb_counts_t counts;
    `AQ_GET(ch, counts, board.counts())
    ecc_check_words(ch, words[ch]);
    if (counts.uncorrectable == 0) fail($sformatf("ch%0d logged no UNCORRECTABLE event", ch));
    if (counts.fail_words == 0) fail($sformatf("ch%0d has no fail record", ch));
  end
endtask

// Faults in the check mats alone, found like data-cell faults in bypass and corrected with ECC on
task automatic test_ecc_check_mat_fault();
  string algorithms[6] = '{"march_c", "march_c", "march_c", "delta", "bit_line", "nwsf"};
  string classes[6] = '{"saf", "tf", "cfin", "dsnpsf", "bli", "nwsf"};
  tb_cfg_t c;
  ecc_word_t words[CHANNELS][$];
  int detected;
  int total;

  // Every class in the check mats under its detecting algorithm, in bypass
  foreach (classes[i]) begin
    run_detection(algorithms[i], classes[i], 6, 1, 1, 1, detected, total, 1);
    if (total == 0) fail($sformatf("no %s fault placed in a check mat", classes[i]));
    if (detected != total)
      fail($sformatf("%0d of %0d %s faults in check mats missed", total - detected, total,
                     classes[i]));
    for (int ch = 0; ch < CHANNELS; ch++) begin
      int records;
      `AQ_GET(ch, records, board.record_count())
      for (int r = 0; r < records; r++) begin
        fail_record_t rec;
        `AQ_GET(ch, rec, board.record_at(r))
        if (rec.mask[DATA_W-1:0] != 0)
          fail($sformatf("ch%0d %s record %0d fails data bits %h", ch, classes[i], r,
                         rec.mask[DATA_W-1:0]));
      end
    end
  end

  // Stuck check cells with ECC on: one corrects, two in a word leave the data intact
  note("stuck check cells with ECC on");
  c = ecc_cfg(1);
  configure(c);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    words[ch].push_back(ecc_word(0, 3, 2, DATA_W + ch % ECC_K, 1));
    words[ch].push_back(ecc_word(1, 6, 5, DATA_W + (ch + 3) % ECC_K, 1));
    words[ch].push_back(ecc_word(0, 11, 7, DATA_W + (ch + 1) % ECC_K, 1, DATA_W + (ch + 2) % ECC_K,
                                 1));
    foreach (words[ch][i]) ecc_place(ch, words[ch][i]);
  end
  syndrome_march(code, full_region());
  load_program(code);
  start_test();
  run_and_check(400_000, 1);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    sb_counts_t counts;
    `AQ_GET(ch, counts, board.counts())
    ecc_check_words(ch, words[ch]);
    expect_equal(counts.fail_words, 0, $sformatf("ch%0d failing words from check cells", ch));
    if (counts.corrected == 0 || counts.uncorrectable == 0)
      fail($sformatf("ch%0d: %0d corrected and %0d uncorrectable events", ch, counts.corrected,
                     counts.uncorrectable));
  end

  // The same cells in bypass fail in their check bits
  note("the same check cells in bypass");
  c = ecc_cfg(0);
  configure(c);
  clear_memory_only();
  load_program(code);
  start_test();
  run_and_check(400_000, 1);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int records;
    `AQ_GET(ch, records, board.record_count())
    if (records == 0) fail($sformatf("ch%0d: no record of the stuck check cells in bypass", ch));
    for (int r = 0; r < records; r++) begin
      fail_record_t rec;
      `AQ_GET(ch, rec, board.record_at(r))
      if (rec.mask[DATA_W-1:0] != 0 || rec.mask[CW_W-1:DATA_W] == 0)
        fail($sformatf("ch%0d bypass record %0d mask %h", ch, r, rec.mask));
    end
  end
endtask

task automatic clear_memory_only();
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.clear_memory())
endtask

// EC-01: late returns at latency 8 and timeout 20, byte and check parity errors
// Sensing errors make every read an event, stuck cells add uncorrectable ones, and two reads
// come back with the reserved severity 3. The bypass pass repeats the injections with the check
// bits compared.
task automatic test_ecc_late_parity();
  int late_issue[5] = '{5, 17, 29, 30, 44};
  int late_by[5] = '{12, 3, 7, 12, 9};
  for (int pass = 0; pass < 2; pass++) begin
    tb_cfg_t c = ecc_cfg(pass == 0);
    c.rd_latency = 8;
    c.rd_timeout = 20;
    configure(c);
    clear_arrays();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      stuck_cell(ch, 0, 1, (ch + 2) % 8, (3 * ch + 1) % DATA_W, 1);
      stuck_cell(ch, 0, 0, (ch + 5) % 8, DATA_W + ch % ECC_K, 1);
      `AQ_ON_CHANNEL(ch, array.sense_flips = 1)
      `AQ_ON_CHANNEL(ch, array.parity_reads = '{6, 17, 33})
      `AQ_ON_CHANNEL(ch, array.check_parity_reads = '{8, 17, 40, 44})
      `AQ_ON_CHANNEL(ch, array.reserved_reads = '{12, 30})
      for (int i = 0; i < 5; i++) `AQ_ON_CHANNEL(ch, array.late_reads[late_issue[i]] = late_by[i])
    end
    note($sformatf("%s: every read with a sensing error, late returns and parity errors",
                   (pass == 0) ? "ECC on" : "bypass"));
    syndrome_march(code, ecc_small_region(2));
    load_program(code);
    start_test();
    run_and_check(200_000);
    for (int ch = 0; ch < CHANNELS; ch++) begin
      sb_counts_t counts;
      int events;
      int logged;
      int issues[$];
      int flagged = 0;
      longint unsigned late_seen;
      `AQ_GET(ch, counts, board.counts())
      `AQ_GET(ch, late_seen, array.late_returns)
      expect_equal(counts.error, CERR_NONE, $sformatf("ch%0d comparator error", ch));
      expect_equal(counts.parity, 6, $sformatf("ch%0d returns with a parity error", ch));
      if (counts.late < 5 || counts.late != late_seen)
        fail($sformatf("ch%0d: %0d late returns predicted, %0d sent late", ch, counts.late,
                       late_seen));
      if (pass == 1) begin
        expect_equal(counts.syn_events, 0, $sformatf("ch%0d syndrome events in bypass", ch));
        continue;
      end
      // Match the events with the reads that the array returned with a severity
      `AQ_GET(ch, logged, array.rd_log.size())
      for (int i = 0; i < logged; i++) begin
        sev_e sev;
        `AQ_GET(ch, sev, array.rd_log[i].sev)
        if (sev != SEV_NONE) issues.push_back(i);
      end
      `AQ_GET(ch, events, board.event_count())
      expect_equal(events, issues.size(), $sformatf("ch%0d events, one per read with a severity",
                   ch));
      for (int i = 0; i < events && i < issues.size(); i++) begin
        syn_event_t e;
        bit injected = issues[i] inside {6, 17, 33, 8, 40, 44};
        bit reserved = issues[i] inside {12, 30};
        `AQ_GET(ch, e, board.event_at(i))
        flagged += e.parity_err;
        if (e.parity_err != injected)
          fail($sformatf("ch%0d event %0d of read %0d: parity flag %0d", ch, i, issues[i],
                         e.parity_err));
        if ((e.severity == SEV_RESERVED) != reserved)
          fail($sformatf("ch%0d event %0d of read %0d: severity %0d", ch, i, issues[i],
                         e.severity));
      end
      if (flagged == 0) fail($sformatf("ch%0d: no event carries the parity flag", ch));
      if (counts.uncorrectable == 0) fail($sformatf("ch%0d: no uncorrectable event", ch));
    end
  end
  ecc_sense_flips(0);
endtask

// Every register of the analyzer windows, allocations of every bank included, in a fixed order
task automatic ecc_analysis_words(output logic [31:0] words[$]);
  logic [7:0] offsets[9] = '{8'h00, 8'h04, 8'h08, 8'h0C, 8'h50, 8'h5C, 8'h54, 8'h60, 8'h58};
  logic [31:0] value;
  words.delete();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    foreach (offsets[i]) begin
      analyzer_read(ch, offsets[i], value);
      words.push_back(value);
    end
    for (int bank = 0; bank <= cfg.banks_m1; bank++) begin
      logic [31:0] count;
      reg_write(REG_ANA_BASE + 16'(ch * CHAN_WINDOW) + 16'h10, 32'(bank));
      analyzer_read(ch, 8'h14, count);
      words.push_back(count);
      for (int i = 0; i < int'(count[3:0]) && i < SPARE_ROWS; i++) begin
        analyzer_read(ch, 8'h20 + 8'(4 * i), value);
        words.push_back(value);
      end
      for (int i = 0; i < int'(count[10:8]) && i < SPARE_COLS; i++) begin
        analyzer_read(ch, 8'h40 + 8'(4 * i), value);
        words.push_back(value);
      end
    end
  end
endtask

// EC-02: a bypass test finds ch1 bank 2 unrepairable, a syndrome-logging test of the same
// channels leaves every verdict and allocation alone, and the repair commands then act on the
// bypass verdicts
task automatic test_ecc_repair_bypass_verdict();
  tb_cfg_t c = default_cfg();
  logic [31:0] first_words[$];
  logic [31:0] second_words[$];
  int used;
  int fails;
  c.banks_m1 = 3;
  prepare(c);

  note("nine word lines in ch1 bank 2, repairable faults on ch0 and ch1, bypass");
  for (int row = 0; row < 9; row++) word_line(1, 2, row);
  word_line(0, 1, 5);
  stuck_cell(0, 3, 8, 4, 6, 1);
  column_line_fail(1, 3, 1, 0, 15);
  load_march(c.banks_m1);
  run_program();
  if (bank_repairable[bank_key(1, 2)]) fail("ch1 bank 2 is not unrepairable after the bypass test");
  ecc_analysis_words(first_words);

  // Syndrome logging over the same channels, with new double faults the analyzer must not see
  note("syndrome-logging test with two stuck cells in words of ch0 bank 0 and ch1 bank 0");
  c.ecc_on = 1;
  configure(c);
  stuck_cell(0, 0, 4, 3, 10, 0);
  stuck_cell(0, 0, 4, 3, 20, 0);
  stuck_cell(1, 0, 7, 6, 2, 1);
  stuck_cell(1, 0, 7, 6, 30, 1);
  load_march(c.banks_m1);
  start_test();
  run_and_check(400_000);
  `AQ_GET(0, fails, board.record_count())
  if (fails == 0) fail("the syndrome-logging test logged no record on ch0");
  ecc_analysis_words(second_words);
  expect_equal(second_words.size(), first_words.size(), "analyzer words read back");
  foreach (first_words[i])
    if (i < second_words.size() && second_words[i] !== first_words[i])
      fail($sformatf("analyzer word %0d changed from %08h to %08h by the syndrome-logging test", i,
                     first_words[i], second_words[i]));
  note($sformatf("%0d analyzer words unchanged by the syndrome-logging test", first_words.size()));

  // Repair commands on the bypass verdicts
  soft_repair(REP_UNREPAIRABLE);
  for (int spare = 0; spare < SPARES; spare++)
    expect_equal(expected_rec[1][2][spare].valid, 0, $sformatf("ch1 bank 2 spare %0d merged",
                 spare));
  spares_used(0, 1, used);
  if (used == 0) fail("ch0 bank 1 not merged by the soft repair");
  spares_used(1, 3, used);
  if (used == 0) fail("ch1 bank 3 not merged by the soft repair");
  spares_used(0, 0, used);
  expect_equal(used, 0, "spares of ch0 bank 0, which failed only with ECC on");
  fuse_program(REP_UNREPAIRABLE);
endtask

// Read every analyzer window, the allocation registers of each tested bank included
// ALLOC_BANK is written to walk the banks and then set back to the value read first.
task automatic ecc_window_read(output logic [31:0] words[$], output string names[$]);
  logic [7:0] offsets[10] = '{8'h00, 8'h04, 8'h08, 8'h0C, 8'h10, 8'h58, 8'h50, 8'h5C, 8'h54, 8'h60};
  string labels[10] = '{
      "STATUS",
      "VERDICT_LO",
      "VERDICT_HI",
      "EARLY",
      "ALLOC_BANK",
      "NODES",
      "ANALYZED_LO",
      "ANALYZED_HI",
      "DROPPED_LO",
      "DROPPED_HI"
  };
  logic [31:0] value;
  words.delete();
  names.delete();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    logic [31:0] selected;
    foreach (offsets[i]) begin
      analyzer_read(ch, offsets[i], value);
      words.push_back(value);
      names.push_back($sformatf("ch%0d %s", ch, labels[i]));
      if (offsets[i] == 8'h10) selected = value;
    end

    // Walk the banks of the test
    for (int bank = 0; bank <= cfg.banks_m1; bank++) begin
      reg_write(REG_ANA_BASE + 16'(ch * CHAN_WINDOW) + 16'h10, 32'(bank));
      analyzer_read(ch, 8'h14, value);
      words.push_back(value);
      names.push_back($sformatf("ch%0d bank %0d ALLOC_COUNT", ch, bank));
      for (int i = 0; i < SPARE_ROWS; i++) begin
        analyzer_read(ch, 8'h20 + 8'(4 * i), value);
        words.push_back(value);
        names.push_back($sformatf("ch%0d bank %0d ALLOC_ROW%0d", ch, bank, i));
      end
      for (int i = 0; i < SPARE_COLS; i++) begin
        analyzer_read(ch, 8'h40 + 8'(4 * i), value);
        words.push_back(value);
        names.push_back($sformatf("ch%0d bank %0d ALLOC_COL%0d", ch, bank, i));
      end
    end
    reg_write(REG_ANA_BASE + 16'(ch * CHAN_WINDOW) + 16'h10, selected);
  end
endtask

// Value of one named register in a window read, X when the read has no such name
function automatic logic [31:0] ecc_window_word(logic [31:0] words[$], string names[$],
                                                string name);
  foreach (names[i]) if (names[i] == name && i < words.size()) return words[i];
  return 'x;
endfunction

// Compare a window read with the reference, reporting the first difference of each register
task automatic ecc_window_compare(logic [31:0] reference_words[$], logic [31:0] words[$],
                                  string names[$], string when, longint read_cycle,
                                  ref bit reported[$], ref int differences);
  if (words.size() != reference_words.size()) begin
    fail($sformatf(
         "%s: %0d window words read, expected %0d", when, words.size(), reference_words.size()));
    return;
  end
  foreach (words[i]) begin
    if (words[i] === reference_words[i]) continue;
    differences++;
    if (reported[i]) continue;
    reported[i] = 1;
    fail($sformatf(
         "%s, read from cycle %0d: %s is %08h, the bypass test left %08h",
         when,
         read_cycle,
         names[i],
         words[i],
         reference_words[i]
         ));
  end
endtask

// A syndrome-logging test leaves every analyzer window as the last bypass test left it, both
// while it runs and after it, STATUS included
task automatic test_ecc_ra_window_steady();
  tb_cfg_t c = default_cfg();
  logic [31:0] left[$];
  logic [31:0] words[$];
  string names[$];
  bit reported[$];
  int differences = 0;
  int busy_rounds = 0;
  int records;
  logic [31:0] verdicts;
  logic [31:0] mode;
  longint started;
  longint elapsed;
  c.banks_m1 = 3;
  prepare(c);

  // Leave fails and allocations on every channel and an unrepairable bank on ch1
  note("bypass test with stuck cells, a column and a word line on every channel");
  for (int ch = 0; ch < CHANNELS; ch++) begin
    stuck_cell(ch, 0, (3 + ch) % 16, ch % 8, (5 * ch + 1) % DATA_W, ch % 2);
    column_line_fail(ch, 1, (ch + 2) % 8, 4, 12);
    word_line(ch, 3, (ch + 6) % 16);
  end
  for (int row = 0; row < 9; row++) word_line(1 % CHANNELS, 2, row);
  load_march(c.banks_m1);
  run_program();

  // Read the window twice while idle, which must agree
  ecc_window_read(left, names);
  ecc_window_read(words, names);
  foreach (left[i]) reported.push_back(0);
  ecc_window_compare(left, words, names, "second read while idle", cycle, reported, differences);
  note($sformatf("%0d window words left by the bypass test", left.size()));

  // Check that the bypass test left a window worth comparing
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int allocations = 0;
    logic [31:0] value;
    value = ecc_window_word(left, names, $sformatf("ch%0d STATUS", ch));
    if (value[2:0] !== 3'b101)
      fail($sformatf(
           "ch%0d STATUS %08h after the bypass test, expected done and complete", ch, value));
    value = ecc_window_word(left, names, $sformatf("ch%0d ANALYZED_LO", ch));
    if ($isunknown(value) || value == 0)
      fail($sformatf("ch%0d ANALYZED_LO %08h after a bypass test with fails", ch, value));
    for (int bank = 0; bank <= c.banks_m1; bank++) begin
      value = ecc_window_word(left, names, $sformatf("ch%0d bank %0d ALLOC_COUNT", ch, bank));
      if (!$isunknown(value) && value != 0) allocations++;
    end
    if (allocations == 0) fail($sformatf("ch%0d allocated no spare in the bypass test", ch));
  end
  verdicts = ecc_window_word(left, names, "ch1 VERDICT_LO");
  if (verdicts[9:8] !== 2'(VERDICT_UNREPAIRABLE))
    fail($sformatf("ch1 VERDICT_LO %08h, bank 2 is not unrepairable", verdicts));

  // Syndrome-logging test over the same banks, long enough for several window reads
  // Two stuck cells in a word of each channel give records that the analyzers must not take.
  c.ecc_on = 1;
  configure(c);
  reg_read(REG_MODE, mode);
  if (!mode[2])
    fail($sformatf("MODE %08h has ECC_MODE clear before the syndrome-logging test", mode));
  for (int ch = 0; ch < CHANNELS; ch++) begin
    stuck_cell(ch, 0, 9, (ch + 5) % 8, (3 * ch + 10) % DATA_W, 0);
    stuck_cell(ch, 0, 9, (ch + 5) % 8, (3 * ch + 20) % DATA_W, 0);
  end
  syndrome_march(code, full_region(), 3 * CHANNELS);
  load_program(code);
  start_test();
  started = cycle;
  for (int i = 0; i < 100 && !busy; i++) @(posedge clk);
  if (!busy) fail("o_busy did not rise after START of the syndrome-logging test");

  // Read the window over and over while the engine is busy
  while (busy) begin
    longint read_cycle = cycle;
    string  when;
    ecc_window_read(words, names);
    busy_rounds++;
    when = $sformatf("syndrome-logging test busy, read %0d", busy_rounds);
    ecc_window_compare(left, words, names, when, read_cycle, reported, differences);
  end
  elapsed = cycle - started;
  note($sformatf("%0d window reads in the %0d cycles from START", busy_rounds, elapsed));
  if (busy_rounds < 2)
    fail($sformatf("only %0d window reads fell while the engine was busy", busy_rounds));
  run_and_check(600_000, 1);
  `AQ_GET(0, records, board.record_count())
  if (records == 0) fail("the syndrome-logging test logged no record on ch0");

  // Read the window twice after the end
  for (int round = 0; round < 2; round++) begin
    longint read_cycle = cycle;
    string  when = $sformatf("after the syndrome-logging test, read %0d", round + 1);
    ecc_window_read(words, names);
    ecc_window_compare(left, words, names, when, read_cycle, reported, differences);
  end
  note($sformatf("%0d window words differed from the bypass test's", differences));
endtask

// EC-03: a bit_mask that sets the top bit index alone turns the check mats to the other polarity
// and leaves every data mat as it is
task automatic test_ecc_check_polarity();
  tb_cfg_t c;
  logic [31:0] value;
  logic [CW_W-1:0] stored;
  int rows;
  int cols;

  // Width of the widened field, bit 14 reads 0 in the small build
  reg_write(REG_TC_COL, 32'hFFFF_FFFF);
  reg_read(REG_TC_COL, value);
  expect_equal(value, 32'h0001_003F | (((32'h1 << TC_BIT_W) - 1) << 8), "TC_COL with every bit written");

  for (int pass = 0; pass < 4; pass++) begin
    bit ecc_on = pass >= 2;
    bit solid = pass % 2;
    int wrong = 0;
    c = ecc_cfg(ecc_on);
    c.tc.bit_mask = TC_BIT_W'(1) << (TC_BIT_W - 1);
    configure(c);
    clear_arrays();
    for (int b = 0; b < CW_W; b++)
      if ((^(TC_BIT_W'(b) & c.tc.bit_mask)) != (b >= DATA_W))
        fail($sformatf("bit_mask %h does not single out check bit %0d", c.tc.bit_mask, b));
    note($sformatf("ECC_MODE %0d, bit_mask %h, all %0ds", ecc_on, c.tc.bit_mask, solid));
    code.delete();
    write_read(code, full_region(), solid, 1);
    load_program(code);
    start_test();
    run_and_check(300_000);

    // Bypass stores the generated codeword, a solid charge in every mat. ECC on stores the
    // encoder's check bits of the solid data, seen through the inverted check mats.
    rows = 1 << cfg.row_bits;
    cols = 1 << cfg.col_bits;
    stored = ecc_codeword(solid ? '1 : '0);
    for (int ch = 0; ch < CHANNELS; ch++)
      for (int bank = 0; bank <= cfg.banks_m1; bank++)
        for (int pr = 0; pr < rows; pr++)
          for (int pc = 0; pc < cols; pc++)
            for (int b = 0; b < CW_W; b++) begin
              bit charge;
              bit expected;
              expected = (ecc_on && b >= DATA_W) ? stored[b] ^ 1'b1 : solid;
              `AQ_GET(ch, charge, array.cell_charge(bank, pr, pc, b))
              if (charge != expected) begin
                wrong++;
                if (wrong <= 5)
                  fail($sformatf("ch%0d bank %0d cell (%0d, %0d) bit %0d holds charge %0d, expected %0d",
                                 ch, bank, pr, pc, b, charge, expected));
              end
            end
    if (wrong != 0) fail($sformatf("%0d cells hold the wrong charge", wrong));
  end
endtask

// Every read of every channel corrected, so the syndrome FIFO overflows at one event a cycle
task automatic test_ecc_event_storm();
  tb_cfg_t c = ecc_cfg(1);
  configure(c);
  clear_arrays();
  ecc_sense_flips(1);
  code.delete();
  write_read(code, full_region(), 0, 3);
  load_program(code);
  start_test();
  run_and_check(400_000, 1);
  for (int ch = 0; ch < CHANNELS; ch++) begin
    sb_counts_t counts;
    int logged;
    int run = 1;
    int longest = 0;
    longint previous = -10;
    `AQ_GET(ch, counts, board.counts())
    expect_equal(counts.corrected, counts.originals, $sformatf("ch%0d corrected reads", ch));
    expect_equal(counts.fail_words, 0, $sformatf("ch%0d failing words", ch));
    if (counts.syn_dropped == 0) fail($sformatf("ch%0d dropped no event", ch));

    // Returns in consecutive cycles, each an event
    `AQ_GET(ch, logged, array.return_log.size())
    for (int i = 0; i < logged; i++) begin
      longint at;
      `AQ_GET(ch, at, array.return_log[i].cycle)
      run = (at == previous + 1) ? run + 1 : 1;
      if (run > longest) longest = run;
      previous = at;
    end
    if (ch == 0) note($sformatf("ch0: %0d events, %0d dropped, longest run of one event a cycle %0d",
                                counts.syn_events, counts.syn_dropped, longest));
    if (longest < 8) fail($sformatf("ch%0d: no run of eight events in eight cycles", ch));
  end
  ecc_sense_flips(0);
endtask

// ECC_MODE is locked while busy like every configuration register
task automatic test_ecc_mode_busy();
  tb_cfg_t c;
  logic [31:0] value;
  logic [31:0] error_bits;
  for (int pass = 0; pass < 2; pass++) begin
    tb_cfg_t other;
    c = ecc_cfg(pass);
    other = c;
    other.ecc_on = !c.ecc_on;
    configure(c);
    clear_arrays();
    inject_march_faults(0);
    code.delete();
    march_c_minus(code, full_region());
    load_program(code);
    reg_write(REG_CTRL, 32'h4);
    start_test();
    note($sformatf("MODE writes with ECC_MODE %0d while busy", other.ecc_on));
    reg_write(REG_MODE, mode_word(other), 1);
    tap_write(REG_MODE, mode_word(other), 1);
    reg_read(REG_MODE, value);
    expect_equal(value, mode_word(c), "MODE after refused writes");
    reg_read(REG_ERROR, error_bits);
    if (!error_bits[18]) fail($sformatf("ERROR %08h lacks WRITE_REFUSED", error_bits));
    run_and_check(300_000);
    reg_read(REG_MODE, value);
    expect_equal(value, mode_word(c), "MODE after the test");

    // Idle, the same write is taken
    reg_write(REG_MODE, mode_word(other));
    reg_read(REG_MODE, value);
    expect_equal(value, mode_word(other), "MODE written while idle");
    reg_write(REG_CTRL, 32'h4);
  end
endtask

// A bypass test leaves the generated check field, which a syndrome-logging test then decodes
task automatic test_ecc_bypass_then_syndrome();
  tb_cfg_t c = ecc_cfg(0);
  aq_rand rng = new(31);
  c.tc.bit_mask = TC_BIT_W'(1 + rng.below((1 << TC_BIT_W) - 1));
  c.tc.col_mask = COL_W'(5);
  c.tc.row_mask = ROW_W'(2);
  configure(c);
  clear_arrays();
  code.delete();
  write_read(code, full_region(), 1, 1);
  load_program(code);
  note($sformatf("bypass test of ones, bit_mask %h", c.tc.bit_mask));
  start_test();
  run_and_check(300_000);

  // Read only, with ECC on
  c.ecc_on = 1;
  configure(c);
  code.delete();
  element(code, full_region(), '{r1()});
  finish(code);
  load_program(code);
  note("syndrome-logging read of the same content");
  start_test();
  run_and_check(300_000, 1);

  // The codewords the bypass test stored, decoded here
  for (int ch = 0; ch < CHANNELS; ch++) begin
    syn_event_t expected[$];
    int records = 0;
    int events;
    int seen_records;
    foreach (reference.ops[i]) begin
      ref_op_t op = reference.ops[i];
      ecc_result_t decoded;
      if (op.kind != OPK_READ) continue;
      decoded = ecc_decode(op.data);
      if (decoded.severity == SEV_NONE) continue;
      expected.push_back('{bank: op.bank, row: op.row, col: op.col, severity: decoded.severity,
                           syndrome: decoded.syndrome, parity_err: 0, pattern: op.pattern,
                           pc: op.pc});
      if (decoded.data != op.data[DATA_W-1:0]) records++;
    end
    `AQ_GET(ch, events, board.event_count())
    `AQ_GET(ch, seen_records, board.record_count())
    expect_equal(events, expected.size(), $sformatf("ch%0d events of the bypass content", ch));
    expect_equal(seen_records, records, $sformatf("ch%0d records of miscorrected words", ch));
    for (int i = 0; i < events && i < expected.size(); i++) begin
      syn_event_t e;
      `AQ_GET(ch, e, board.event_at(i))
      if (syn_head0(e) != syn_head0(expected[i]) || syn_head1(e) != syn_head1(expected[i])) begin
        fail($sformatf("ch%0d event %0d differs from the decoded bypass content", ch, i));
        break;
      end
    end
    if (ch == 0)
      note($sformatf("ch0: %0d of %0d words decode with an event, %0d miscorrected", events,
                     reference.ops.size() - 1, records));
    if (events == 0) fail($sformatf("ch%0d: the bypass content gave no event", ch));
  end
endtask

// Engine reset with ECC on, the access in the first cycle after it, then a clean test
task automatic ecc_engine_reset(bit window_first);
  tb_cfg_t c = ecc_cfg(1);
  logic [31:0] value;
  longint started;
  configure(c);
  clear_arrays();
  ecc_sense_flips(1);
  syndrome_march(code, full_region());
  load_program(code);
  start_test();

  // Wait for events of this test, past the start that clears the counters, then reset
  repeat (200) @(posedge clk);
  started = cycle;
  do begin
    repeat (32) @(posedge clk);
    reg_read(chan_reg(0, CH_CORRECTED_LO), value);
  end while (value < 40 && cycle - started < 100_000);
  if (value < 40) fail("no events logged before the reset");
  note($sformatf("rst_n with %0d events logged on ch0", value));
  #1;
  rst_n = 0;
  repeat (4) @(posedge clk);
  fork
    begin
      @(posedge clk);
      #1;
      rst_n = 1;
    end
    if (window_first) reg_read(chan_reg(0, CH_CORRECTED_LO), value);
    else reg_read(REG_MODE, value);
  join
  expect_equal(value, 0, window_first ? "CH_CORRECTED_LO in the first cycle after rst_n" :
                   "MODE in the first cycle after rst_n");

  // Every channel's syndrome state is clear
  for (int ch = 0; ch < CHANNELS; ch++) begin
    logic [31:0] head0;
    logic [31:0] head1;
    ecc_expect_counters(ch, 0, 0, 0);
    reg_read(chan_reg(ch, CH_SYN_STATUS), value);
    expect_equal(value, 0, $sformatf("ch%0d CH_SYN_STATUS after rst_n", ch));
    reg_read(chan_reg(ch, CH_SYN_HEAD0), head0);
    reg_read(chan_reg(ch, CH_SYN_HEAD1), head1);
    expect_equal({head1, head0}, 0, $sformatf("ch%0d syndrome head after rst_n", ch));
  end
  reg_read(REG_MODE, value);
  expect_equal(value[2], 0, "ECC_MODE after rst_n");
  ecc_sense_flips(0);
endtask

// Resets of both clock domains in mid-test with ECC on
task automatic test_ecc_reset_mid_test();
  tb_cfg_t c = ecc_cfg(1);
  logic [31:0] value;

  // TRST alone changes no ECC state
  // Four banks and four more read passes keep the test running through the TAP accesses.
  c.banks_m1 = 3;
  configure(c);
  clear_arrays();
  ecc_sense_flips(1);
  inject_march_faults(0);
  syndrome_march(code, full_region(), 4);
  load_program(code);
  start_test();
  repeat (300) @(posedge clk);
  note("TRST in mid-test");
  jtag.pulse_trst(3);
  jtag.reset_tms();
  tap_read(REG_MODE, value);
  expect_equal(value, mode_word(c), "MODE by the first TAP access after TRST");
  tap_read(REG_STATUS, value);
  if (!value[2]) fail("engine not busy after TRST");
  run_and_check(400_000, 1);
  ecc_sense_flips(0);

  // rst_n twice, with a configuration read and then a window read in its first cycle
  ecc_engine_reset(0);
  ecc_engine_reset(1);

  note("a clean syndrome-logging test after the resets");
  c = ecc_cfg(1);
  configure(c);
  syndrome_march(code, full_region());
  clear_arrays();
  ecc_sense_flips(1);
  inject_march_faults(1 % CHANNELS);
  load_program(code);
  start_test();
  run_and_check(400_000, 1);
  ecc_sense_flips(0);
endtask

// Take syndrome entries out of one channel while the engine is busy, then empty it
task automatic syn_pop_while_busy(int ch, bit by_tap);
  logic [31:0] head0;
  logic [31:0] head1;
  syn_taken[ch].delete();
  do begin
    if (by_tap) tap_read(chan_reg(ch, CH_SYN_HEAD0), head0);
    else reg_read(chan_reg(ch, CH_SYN_HEAD0), head0);
    if (head0[31]) begin
      if (by_tap) tap_read(chan_reg(ch, CH_SYN_HEAD1), head1);
      else reg_read(chan_reg(ch, CH_SYN_HEAD1), head1);
      syn_taken[ch].push_back({head1, head0});
      if (by_tap) tap_write(chan_reg(ch, CH_SYN_POP), 32'h1);
      else reg_write(chan_reg(ch, CH_SYN_POP), 32'h1);
    end else if (busy) repeat (8) @(posedge clk);
  end while (busy || head0[31]);
  if (by_tap) note($sformatf("ch%0d: %0d syndrome entries taken out by the TAP", ch,
                            syn_taken[ch].size()));
  else note($sformatf("ch%0d: %0d syndrome entries taken out by APB", ch, syn_taken[ch].size()));
endtask

// Entries taken out must be predicted events in order, the first 64 never dropped
task automatic syn_check_taken(int ch);
  int events;
  int next = 0;
  longint unsigned dropped;
  sb_counts_t counts;
  logic [31:0] value;
  `AQ_GET(ch, events, board.event_count())
  `AQ_GET(ch, counts, board.counts())
  foreach (syn_taken[ch][i]) begin
    bit found = 0;
    while (next < events && !found) begin
      syn_event_t e;
      `AQ_GET(ch, e, board.event_at(next))
      found = syn_taken[ch][i] == {syn_head1(e), syn_head0(e)};
      next++;
    end
    if (!found) begin
      fail($sformatf("ch%0d: syndrome entry %0d taken out (%016h) is not the next predicted one",
                     ch, i, syn_taken[ch][i]));
      break;
    end
    if (i < SYN_FIFO_DEPTH && next != i + 1)
      fail($sformatf("ch%0d: syndrome entry %0d taken out is predicted event %0d", ch, i, next - 1));
  end
  dropped = longint'(events) - longint'(syn_taken[ch].size());
  note($sformatf("ch%0d: %0d events predicted, %0d taken out, %0d dropped", ch, events,
                 syn_taken[ch].size(), dropped));
  check_counters(ch, int'(CH_DONE), counts.dropped);
  ecc_expect_counters(ch, counts.corrected, counts.uncorrectable, dropped);
  reg_read(chan_reg(ch, CH_SYN_STATUS), value);
  expect_equal(value, 32'(dropped != 0) << 9, $sformatf("ch%0d CH_SYN_STATUS after emptying", ch));
endtask

// Pops meeting events at a full syndrome FIFO, then starts meeting head reads and pops
task automatic test_ecc_fifo_meet();
  tb_cfg_t c = ecc_cfg(1);
  int offsets[3] = '{0, 5, 11};
  configure(c);
  clear_arrays();
  ecc_sense_flips(1);
  code.delete();
  write_read(code, full_region(), 0, 3);
  load_program(code);
  start_test();

  // Pop while the event storm runs
  fork
    syn_pop_while_busy(0, 0);
    syn_pop_while_busy(1, 1);
  join
  repeat (20) @(posedge clk);
  syn_check_taken(0);
  syn_check_taken(1);
  for (int ch = 2; ch < CHANNELS; ch++) check_channel(ch);
  check_gfail();
  if (syn_taken[0].size() <= SYN_FIFO_DEPTH)
    fail("APB took out no entry past the first 64, so no pop met a full FIFO");

  // A bypass START by the TAP while APB reads and pops ch0's entries of a short test
  foreach (offsets[trial]) begin
    int events;
    syn_event_t old_events[$];
    int pops = 0;
    int valid_reads = 0;
    int clear_reads = 0;
    bit cleared = 0;
    longint unsigned old_corrected;
    sb_counts_t counts;
    logic [31:0] status;

    c = ecc_cfg(1);
    configure(c);
    clear_arrays();
    ecc_sense_flips(1);
    code.delete();
    write_read(code, ecc_small_region(2), 0, 2);
    load_program(code);
    start_test();
    wait_done(100_000, status);
    repeat (20) @(posedge clk);
    for (int ch = 0; ch < CHANNELS; ch++) check_channel(ch, int'(CH_DONE), 0);
    `AQ_GET(0, counts, board.counts())
    `AQ_GET(0, events, board.event_count())
    old_corrected = counts.corrected;
    check_syn_level(0, events);

    // Keep the entries of ch0, because arming the next test clears the scoreboard
    for (int i = 0; i < events; i++) begin
      syn_event_t e;
      `AQ_GET(0, e, board.event_at(i))
      old_events.push_back(e);
    end

    // Arm a bypass test and start it from the TAP in the middle of the reads
    ecc_sense_flips(0);
    c = ecc_cfg(0);
    configure(c);
    load_program(code);
    meet_arm(1);
    note($sformatf("trial %0d: START by the TAP while APB reads and pops %0d entries", trial,
                   events));
    fork
      begin
        repeat (offsets[trial]) @(posedge clk);
        tap_write(REG_CTRL, 32'h1);
      end
      // The clear can fall between any two reads of a round, so a round that straddles it
      // shows the old values up to some read and zeros from there on
      for (int i = 0; i < 40; i++) begin
        logic [31:0] seen[4];
        logic [31:0] old[4];
        reg_read(chan_reg(0, CH_CORRECTED_LO), seen[0]);
        reg_read(chan_reg(0, CH_SYN_HEAD0), seen[1]);
        reg_read(chan_reg(0, CH_SYN_HEAD1), seen[2]);
        reg_read(chan_reg(0, CH_CORRECTED_LO), seen[3]);
        if (pops < events)
          old = '{32'(old_corrected), syn_head0(old_events[pops]), syn_head1(old_events[pops]),
                  32'(old_corrected)};
        else old = '{32'(old_corrected), 0, 0, 32'(old_corrected)};
        for (int k = 0; k < 4; k++) begin
          if (!cleared && seen[k] == old[k]) continue;
          if (seen[k] != 0)
            fail($sformatf("trial %0d round %0d: read %0d gave %08h, expected %08h", trial, i, k,
                           seen[k], cleared ? 0 : old[k]));
          else cleared = 1;
        end
        if (seen[1][31]) valid_reads++;
        if (cleared) clear_reads++;
        reg_write(chan_reg(0, CH_SYN_POP), 32'h1);
        pops++;
      end
    join
    note($sformatf("trial %0d: %0d rounds read an entry, %0d rounds saw the clear", trial,
                   valid_reads, clear_reads));
    if (valid_reads == 0 || clear_reads == 0)
      fail($sformatf("trial %0d: the start did not fall among the reads", trial));
    run_and_check(100_000);
  end
  ecc_sense_flips(0);
endtask

// Level, full and overflow bits of a syndrome FIFO that nobody popped
task automatic check_syn_level(int ch, int events);
  logic [31:0] value;
  int level = (events > SYN_FIFO_DEPTH) ? SYN_FIFO_DEPTH : events;
  reg_read(chan_reg(ch, CH_SYN_STATUS), value);
  expect_equal(value, 32'(level) | (32'(events >= SYN_FIFO_DEPTH) << 8) |
               (32'(events > SYN_FIFO_DEPTH) << 9), $sformatf("ch%0d CH_SYN_STATUS", ch));
endtask

// Release 1.1 reads back as its version
task automatic test_ecc_version();
  logic [31:0] value;
  configure(default_cfg());
  reg_read(REG_VERSION, value);
  expect_equal(value, 32'h0000_0101, "VERSION by APB");
  tap_read(REG_VERSION, value);
  expect_equal(value, 32'h0000_0101, "VERSION by the TAP");
endtask

task automatic run_ecc_test(string name, output bit found);
  found = 1;
  case (name)
    "ecc_correct_single": test_ecc_correct_single();
    "ecc_uncorrectable_double": test_ecc_uncorrectable_double();
    "ecc_check_mat_fault": test_ecc_check_mat_fault();
    "ecc_late_parity": test_ecc_late_parity();
    "ecc_repair_bypass_verdict": test_ecc_repair_bypass_verdict();
    "ecc_check_polarity": test_ecc_check_polarity();
    "ecc_event_storm": test_ecc_event_storm();
    "ecc_mode_busy": test_ecc_mode_busy();
    "ecc_bypass_then_syndrome": test_ecc_bypass_then_syndrome();
    "ecc_reset_mid_test": test_ecc_reset_mid_test();
    "ecc_fifo_meet": test_ecc_fifo_meet();
    "ecc_version": test_ecc_version();
    "ecc_ra_window_steady": test_ecc_ra_window_steady();
    default: found = 0;
  endcase
endtask
