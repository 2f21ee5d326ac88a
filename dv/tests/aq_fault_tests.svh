// Fault-class tests

// Physical to logical address through the test's scrambles
function automatic int logical_row(int prow);
  int value = 0;
  for (int i = 0; i < cfg.row_bits; i++)
  value |= (((prow >> i) & 1) ^ int'(cfg.scramble.row_xor[i])) << cfg.scramble.row_perm[i];
  return value;
endfunction

function automatic int logical_col(int pcol);
  int value = 0;
  for (int i = 0; i < cfg.col_bits; i++)
  value |= (((pcol >> i) & 1) ^ int'(cfg.scramble.col_xor[i])) << cfg.scramble.col_perm[i];
  return value;
endfunction

// Seeded layout: non-identity scrambles, a true/complement map with a row twist, folded array
function automatic void random_topology(aq_rand rng, ref tb_cfg_t c);
  int order[$];
  bit identity;

  // Shuffle the row bits until the permutation moves one
  do begin
    order.delete();
    for (int i = 0; i < c.row_bits; i++) order.push_back(i);
    for (int i = c.row_bits - 1; i > 0; i--) begin
      int j = rng.below(i + 1);
      int t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    identity = 1;
    foreach (order[i]) if (order[i] != i) identity = 0;
  end while (identity);
  foreach (order[i]) c.scramble.row_perm[i] = ROW_PERM_W'(order[i]);
  c.scramble.row_xor = ROW_W'(1 + rng.below((1 << c.row_bits) - 1));

  // Shuffle the column bits the same way
  do begin
    order.delete();
    for (int i = 0; i < c.col_bits; i++) order.push_back(i);
    for (int i = c.col_bits - 1; i > 0; i--) begin
      int j = rng.below(i + 1);
      int t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    identity = 1;
    foreach (order[i]) if (order[i] != i) identity = 0;
  end while (identity);
  foreach (order[i]) c.scramble.col_perm[i] = COL_PERM_W'(order[i]);
  c.scramble.col_xor = COL_W'(1 + rng.below((1 << c.col_bits) - 1));

  // Complement bit lines of the 2-3 word lines, one twist, and random column and bit terms
  c.tc.row_mask = ROW_W'(2 | (1 << (2 + rng.below(c.row_bits - 2))));
  c.tc.col_mask = COL_W'(rng.below(1 << c.col_bits));
  c.tc.bit_mask = 6'(rng.below(64));
  c.tc.invert = rng.next() & 1;
  c.folded = 1;
endfunction

function automatic bit topological(string algorithm);
  return algorithm.substr(0, 4) != "march";
endfunction

// Program of a named algorithm over the whole array
function automatic bit detect_program(string algorithm, ref insn_word_t words[$]);
  words.delete();
  case (algorithm)
    "march_c": march_c_minus(words, full_region());
    "march_a": march_a(words, full_region());
    "march_b": march_b(words, full_region());
    "march_raw1": march_raw1(words, full_region());
    "march_raw": march_raw(words, full_region());
    "march_md2": march_md2(words, full_region());
    "tiled": tiled_type1(words, full_region());
    "two_group": two_group(words, full_region());
    "delta": delta_type(words, full_region());
    "bit_line": bit_line(words, full_region());
    "nwsf": nwsf(words, full_region(), 0);
    "nwsf_multiple": nwsf(words, full_region(), 1);
    "nltf": nltf(words, full_region());
    "resistive_open": resistive_open(words, full_region());
    "resistive_open_reads": resistive_open(words, full_region(), 3);
    default: return 0;
  endcase
  return 1;
endfunction

// Two faults of one mat must not share a neighborhood or, for the bit-line classes, a column
function automatic bit placement_clash(fault_t a, fault_t b);
  bit line_class;
  if (a.bank != b.bank || a.bit_index != b.bit_index) return 0;
  line_class = a.cls inside {FLT_BLI, FLT_NWSF, FLT_ROPEN};
  if (line_class && a.pcol == b.pcol) return 1;
  return (a.prow - b.prow <= 7 && b.prow - a.prow <= 7) &&
      (a.pcol - b.pcol <= 2 && b.pcol - a.pcol <= 2);
endfunction

// Inject faults of one class, run an algorithm and count the faults a fail record covers
// With check_mats set, every fault and its aggressors sit in a check mat (codeword bits DATA_W
// and up), and the run stays in bypass, where the check bits are written and compared.
task automatic run_detection(input string algorithm, input string class_text, input int count,
                             input int seed, input int banks, input bit print_misses,
                             output int detected, output int total, input bit check_mats = 0);
  tb_cfg_t c = default_cfg();
  fault_class_e cls;
  neighborhood_e nbhd;
  aq_rand rng;
  logic [31:0] status;
  logic [31:0] mode;
  fault_t placed[CHANNELS][$];
  int rows;
  int cols;
  int data_records = 0;

  detected = 0;
  total = 0;
  if (!parse_class(class_text, cls, nbhd)) begin
    fail($sformatf("unknown fault class %s", class_text));
    return;
  end
  rng = new(seed * 7919 + 13);
  c.banks_m1 = banks - 1;
  c.ecc_on = 0;
  if (topological(algorithm)) random_topology(rng, c);
  configure(c);
  clear_arrays();
  rows = 1 << cfg.row_bits;
  cols = 1 << cfg.col_bits;
  note($sformatf("%s, %0d %s faults per channel, row perm %h xor %h, col perm %h xor %h, tc %h %h",
                 algorithm, count, class_name(cls), cfg.scramble.row_perm, cfg.scramble.row_xor,
                 cfg.scramble.col_perm, cfg.scramble.col_xor, cfg.tc, cfg.folded));
  if (check_mats) note("every fault in a check mat");

  // Check the mode, because only bypass compares the check bits
  reg_read(REG_MODE, mode);
  if (mode[2]) fail($sformatf("MODE %08h has ECC_MODE set in a detection run", mode));

  // Place the faults, spread over banks and mats
  // Check mats take the next bank after every ECC_K faults, so each bank gets its share of the
  // few check mats.
  for (int ch = 0; ch < CHANNELS; ch++) begin
    for (int i = 0; i < count; i++) begin
      fault_t f;
      bit clash;
      int tries = 0;
      do begin
        f = empty_fault();
        f.cls = cls;
        f.nbhd = nbhd;
        f.id = i;
        f.bank = (i / (check_mats ? ECC_K : DATA_W)) % (cfg.banks_m1 + 1);
        f.bit_index = check_mats ? DATA_W + (i + ch) % ECC_K : (i + ch) % DATA_W;
        f.prow = rng.below(rows);
        f.pcol = rng.below(cols);
        clash = 0;
        foreach (placed[ch][k]) if (placement_clash(f, placed[ch][k])) clash = 1;

        // Skip a base cell with no neighbor inside the array
        if (cls inside {FLT_ANPSF, FLT_NLTF_A} && !has_neighbor(nbhd, f.prow, f.pcol, rows, cols))
          clash = 1;
        tries++;
      end while (clash && tries < 100);
      if (clash) continue;
      random_behavior(rng, f, rows, cols);

      // Only write-then-read pairs exist in March RAW1 and March RAW
      if (algorithm == "march_raw1" || algorithm == "march_raw") f.first_op = 1;
      inject(ch, f);
      placed[ch].push_back(f);
    end
  end

  // Count the faults whose victim and aggressor both sit in a check mat
  if (check_mats) begin
    int in_check = 0;
    int placed_total = 0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      foreach (placed[ch][i]) begin
        fault_t f = placed[ch][i];
        placed_total++;
        if (f.bit_index >= DATA_W && f.bit_index < CW_W && f.agg_bit >= DATA_W && f.agg_bit < CW_W)
          in_check++;
        else fail($sformatf("ch%0d fault %s is outside the check mats", ch, describe(f)));
      end
    end
    note($sformatf("%0d of %0d faults placed in check mats", in_check, placed_total));
    if (placed_total == 0) fail("no fault placed in a check mat");
  end

  // Run the algorithm
  if (!detect_program(algorithm, code)) begin
    fail($sformatf("no program for %s", algorithm));
    return;
  end
  load_program(code);
  start_test();
  wait_done(20_000_000, status);

  // Look for a record that covers each victim
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int records;
    bit seen[longint];
    `AQ_GET(ch, records, board.record_count())
    for (int r = 0; r < records; r++) begin
      fail_record_t rec;
      `AQ_GET(ch, rec, board.record_at(r))
      // Expect no failing data bit, because only check cells are faulty
      if (check_mats && rec.mask[DATA_W-1:0] != 0) begin
        data_records++;
        if (data_records <= 5)
          fail($sformatf(
               "ch%0d record %0d fails data bits %h with faults in check mats only",
               ch,
               r,
               rec.mask[DATA_W-1:0]
               ));
      end
      for (int b = 0; b < CW_W; b++)
      if (rec.mask[b])
        seen[(longint'(rec.bank) << 40) | (longint'(rec.row) << 16) | (longint'(rec.col) << 8) | b] = 1;
    end
    foreach (placed[ch][i]) begin
      fault_t f = placed[ch][i];
      longint key;
      key = (longint'(f.bank) << 40) | (longint'(logical_row(f.prow)) << 16) |
          (longint'(logical_col(f.pcol)) << 8) | f.bit_index;
      total++;
      if (seen.exists(key)) detected++;
      else if (print_misses)
        $display("MISS %s ch%0d seed %0d: %s, logical row %0d col %0d", algorithm, ch, seed,
                 describe(f), logical_row(f.prow), logical_col(f.pcol));
    end
    check_channel(ch, int'(CH_DONE), 0);
  end
  if (data_records > 5) fail($sformatf("%0d records in all fail data bits", data_records));
  note($sformatf("%0d of %0d %s faults detected", detected, total, class_name(cls)));
endtask

// Detection figure of one algorithm and class, one seed
task automatic test_detect();
  string algorithm;
  string class_text;
  int count;
  int seed;
  int detected;
  int total;
  bit check_mats;
  if (!$value$plusargs("ALG=%s", algorithm)) algorithm = "march_c";
  if (!$value$plusargs("CLASS=%s", class_text)) class_text = "saf";
  if (!$value$plusargs("COUNT=%d", count)) count = 50;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  check_mats = $test$plusargs("CHECK_MATS");
  run_detection(algorithm, class_text, count, seed, 2, 1, detected, total, check_mats);
  if (total == 0) fail("no fault placed");
  $display("DETECT %s %s %0d of %0d", algorithm, class_text, detected, total);
endtask

// A handful of faults of one class, every one must be detected
task automatic test_fault_class(string algorithm, string class_text);
  int detected;
  int total;
  run_detection(algorithm, class_text, 6, 1, 1, 1, detected, total);
  if (total == 0) fail("no fault placed");
  if (detected != total) fail($sformatf("%0d of %0d faults missed", total - detected, total));
endtask

task automatic run_fault_test(string name, output bit found);
  found = 1;
  case (name)
    "detect": test_detect();
    "fault_delta_static": test_fault_class("delta", "dsnpsf");
    "fault_delta_passive": test_fault_class("delta", "dpnpsf");
    "fault_delta_active": test_fault_class("delta", "danpsf");
    "fault_bit_line": test_fault_class("bit_line", "bli");
    "fault_nwsf": test_fault_class("nwsf", "nwsf");
    "fault_nltf_static": test_fault_class("nltf", "nltfs");
    "fault_nltf_passive": test_fault_class("nltf", "nltfp");
    "fault_nltf_active": test_fault_class("nltf", "nltfa");
    "fault_resistive_open": test_fault_class("resistive_open", "ropen");
    "fault_ddrdf": test_fault_class("march_md2", "ddrdf");
    "fault_dtf": test_fault_class("march_md2", "dtf");
    "fault_dwdf": test_fault_class("march_md2", "dwdf");
    default: found = 0;
  endcase
endtask
