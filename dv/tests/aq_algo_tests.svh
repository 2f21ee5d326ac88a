// Algorithm tests

// Feed each scheduler's re-read pulse to its array model and scoreboard
for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_reread_flag
  always @* begin
    g_chan[ch].array.reread_in = dut.g_chan[ch].u_chan.u_sched.o_reread_issued;
    g_chan[ch].board.reread_in = dut.g_chan[ch].u_chan.u_sched.o_reread_issued;
  end
  initial g_chan[ch].board.reread_probe = 1;
end

// Seeded scrambles, true/complement map and row twist
function automatic tb_cfg_t topology_cfg(int seed, bit folded, int row_bits = 4,
                                         int col_bits = 4, int banks_m1 = 1);
  tb_cfg_t c = default_cfg();
  aq_rand rng = new(32'(seed) * 48271 + 977);
  int perm[$];
  bit identity;

  c.row_bits = row_bits;
  c.col_bits = col_bits;
  c.banks_m1 = banks_m1;
  c.folded = folded;

  // Shuffle the row bits until the permutation moves one
  do begin
    perm.delete();
    for (int i = 0; i < row_bits; i++) perm.push_back(i);
    for (int i = row_bits - 1; i > 0; i--) begin
      int j = rng.below(i + 1);
      int t = perm[i];
      perm[i] = perm[j];
      perm[j] = t;
    end
    identity = 1;
    foreach (perm[i]) if (perm[i] != i) identity = 0;
  end while (identity);
  foreach (perm[i]) c.scramble.row_perm[i] = ROW_PERM_W'(perm[i]);
  c.scramble.row_xor = ROW_W'(1 + rng.below((1 << row_bits) - 1));

  do begin
    perm.delete();
    for (int i = 0; i < col_bits; i++) perm.push_back(i);
    for (int i = col_bits - 1; i > 0; i--) begin
      int j = rng.below(i + 1);
      int t = perm[i];
      perm[i] = perm[j];
      perm[j] = t;
    end
    identity = 1;
    foreach (perm[i]) if (perm[i] != i) identity = 0;
  end while (identity && col_bits > 1);
  foreach (perm[i]) c.scramble.col_perm[i] = COL_PERM_W'(perm[i]);
  c.scramble.col_xor = COL_W'(1 + rng.below((1 << col_bits) - 1));

  // Complement bit lines of the folded pairs, a twist every few rows, alternating mats
  c.tc.row_mask = ROW_W'((folded ? 2 : 0) | (1 << (2 + rng.below(row_bits - 2))));
  c.tc.col_mask = COL_W'(1 + rng.below((1 << col_bits) - 1));
  c.tc.bit_mask = 6'(1 + rng.below(63));
  c.tc.invert = rng.below(2);
  return c;
endfunction

function automatic string describe_topology(tb_cfg_t c);
  string rows = "";
  string cols = "";
  for (int i = 0; i < c.row_bits; i++) rows = {rows, $sformatf("%0d", c.scramble.row_perm[i])};
  for (int i = 0; i < c.col_bits; i++) cols = {cols, $sformatf("%0d", c.scramble.col_perm[i])};
  return $sformatf(
      "row perm %s xor %0h, col perm %s xor %0h, tc rows %0h cols %0h bits %0h invert %0d, folded %0d",
      rows, c.scramble.row_xor, cols, c.scramble.col_xor, c.tc.row_mask, c.tc.col_mask,
      c.tc.bit_mask, c.tc.invert, c.folded);
endfunction

function automatic region_t bank_region(int bank_lo, int bank_hi, int col_lo, int col_hi);
  return '{
      bank_lo: bank_lo,
      bank_hi: bank_hi,
      row_lo: 0,
      row_hi: (1 << cfg.row_bits) - 1,
      col_lo: col_lo,
      col_hi: col_hi
  };
endfunction

function automatic longint unsigned region_words(region_t r);
  return longint'(r.bank_hi - r.bank_lo + 1) * longint'(r.row_hi - r.row_lo + 1) *
      longint'(r.col_hi - r.col_lo + 1);
endfunction

// Operation count of each algorithm as the thesis gives it, per bank for the sqrt(N) terms
function automatic longint unsigned thesis_count(string algorithm, region_t r, int reads = 1,
                                                 output string formula);
  longint unsigned n = region_words(r);
  longint unsigned banks = r.bank_hi - r.bank_lo + 1;
  longint unsigned m = r.row_hi - r.row_lo + 1;
  longint unsigned c = r.col_hi - r.col_lo + 1;
  case (algorithm)
    "march_raw1": begin
      formula = "13N";
      return 13 * n;
    end
    "march_raw": begin
      formula = "26N";
      return 26 * n;
    end
    "march_md2": begin
      formula = "66N (70N printed)";
      return 66 * n;
    end
    "tiled": begin
      formula = "194N";
      return 194 * n;
    end
    "two_group": begin
      formula = "195.5N";
      return (391 * n) / 2;
    end
    "two_group_euler": begin
      formula = "226N";
      return 226 * n;
    end
    "delta": begin
      formula = "82N";
      return 82 * n;
    end
    "bit_line": begin
      formula = "82N + 33 (3C + M) per bank, 82N + 132 sqrt(N) for one bank with M = C";
      return 82 * n + 33 * banks * (3 * c + m);
    end
    "nwsf": begin
      formula = "82N + 8M per bank, 82N + 8 sqrt(N) for one bank with M = C";
      return 82 * n + 8 * banks * m;
    end
    "nwsf_multiple": begin
      formula = "90N + 8M per bank, 90N + 8 sqrt(N) for one bank with M = C";
      return 90 * n + 8 * banks * m;
    end
    "nltf": begin
      formula = "26N";
      return 26 * n;
    end
    "resistive_open": begin
      formula = $sformatf("(3 + 2R)N with R = %0d", reads);
      return (3 + 2 * reads) * n;
    end
    default: begin
      formula = "unknown";
      return 0;
    end
  endcase
endfunction

function automatic void build_algorithm(string algorithm, region_t r, int reads = 1);
  code.delete();
  case (algorithm)
    "march_raw1": march_raw1(code, r);
    "march_raw": march_raw(code, r);
    "march_md2": march_md2(code, r);
    "tiled": tiled_type1(code, r);
    "two_group": two_group(code, r);
    "two_group_euler": two_group_euler(code, r);
    "delta": delta_type(code, r);
    "bit_line": bit_line(code, r);
    "nwsf": nwsf(code, r, 0);
    "nwsf_multiple": nwsf(code, r, 1);
    "nltf": nltf(code, r);
    "resistive_open": resistive_open(code, r, reads);
    default: ;
  endcase
endfunction

// Pairs of the expanded stream
function automatic longint unsigned reference_pairs();
  longint unsigned count = 0;
  foreach (reference.ops[i]) count += reference.ops[i].pair_first;
  return count;
endfunction

// Check the column commands of every channel against the thesis count
task automatic check_count(string algorithm, region_t r, int reads = 1);
  string formula;
  longint unsigned expected = thesis_count(algorithm, r, reads, formula);
  longint unsigned n = region_words(r);

  note($sformatf("%s: N = %0d, reference expands %0d operations, %s = %0d", algorithm, n,
                 reference.column_ops(), formula, expected));
  if (expected == 0) fail($sformatf("no count for %s", algorithm));
  expect_equal(reference.column_ops(), expected, $sformatf("%s reference operations", algorithm));
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint unsigned columns;
    longint unsigned rereads;
    `AQ_GET(ch, columns, array.column_commands())
    `AQ_GET(ch, rereads, array.logged_rereads())
    note($sformatf("ch%0d: %0d column commands, %0d of them re-reads, %0.3fN", ch, columns, rereads,
                   real'(columns - rereads) / real'(n)));
    expect_equal(columns - rereads, expected, $sformatf("ch%0d %s column commands", ch, algorithm));
  end
endtask

// Re-reads logged by the array model against the scoreboard's count
task automatic check_rereads();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint unsigned logged;
    sb_counts_t counts;
    `AQ_GET(ch, logged, array.logged_rereads())
    `AQ_GET(ch, counts, board.counts())
    expect_equal(logged, counts.reread_issues, $sformatf("ch%0d re-reads in the array log", ch));
  end
endtask

// Back-to-back pairs all issued whole
task automatic check_pairs();
  longint unsigned expected = reference_pairs();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    longint unsigned seen;
    longint unsigned broken;
    `AQ_GET(ch, seen, array.pairs)
    `AQ_GET(ch, broken, array.broken_pairs)
    expect_equal(seen, expected, $sformatf("ch%0d pairs", ch));
    expect_equal(broken, 0, $sformatf("ch%0d broken pairs seen by the array", ch));
    reg_read64(REG_CHAN_BASE + 16'(ch * CHAN_WINDOW) + CH_BROKEN_LO, broken);
    expect_equal(broken, 0, $sformatf("ch%0d broken pairs", ch));
  end
  note($sformatf("%0d pairs per channel, none split", expected));
endtask

// One resistive open per channel in the region, weak for a few reads after each write
task automatic inject_open(int ch, region_t r);
  fault_t f = empty_fault();
  f.cls = FLT_ROPEN;
  f.bank = r.bank_lo;
  f.prow = 5 + ch % 4;
  f.pcol = r.col_lo + 1 + ch % 3;
  f.bit_index = (11 * ch + 2) % DATA_W;
  f.param = 2;
  inject(ch, f);
endtask

// Arcs of the eight two-group neighborhoods left unwalked by a class write sequence
function automatic int two_group_arcs_missing(int writes[$], output int end_vector);
  bit seen[8][32][5];
  int vector = 0;
  int missing = 0;
  foreach (writes[w]) begin
    int x = writes[w];
    for (int b = 0; b < 8; b++) begin
      int members[5];
      int state = 0;
      members[0] = b;
      for (int k = 0; k < 4; k++) members[k+1] = ((b < 4) ? 4 : 0) + k;
      for (int k = 0; k < 5; k++) state |= ((vector >> members[k]) & 1) << k;
      for (int k = 0; k < 5; k++) if (members[k] == x) seen[b][state][k] = 1;
    end
    vector ^= 1 << x;
  end
  for (int b = 0; b < 8; b++)
  for (int state = 0; state < 32; state++)
  for (int k = 0; k < 5; k++) if (!seen[b][state][k]) missing++;
  end_vector = vector;
  return missing;
endfunction

// Classes written by the expanded stream after the initial pattern, one entry a run of writes
function automatic bit written_classes(longint unsigned skip, output int writes[$]);
  int current = -1;
  writes.delete();
  for (longint unsigned i = skip; i < reference.ops.size(); i++) begin
    ref_op_t item = reference.ops[i];
    int cls;
    if (item.kind != OPK_WRITE) begin
      current = -1;
      continue;
    end
    cls = reference.cell_class(CFN_TWO_GROUP, item.prow, item.pcol);
    if (current < 0) begin
      current = cls;
      writes.push_back(cls);
    end else if (cls != current) return 0;
  end
  return 1;
endfunction

// Run one algorithm on every channel under the seeded topology
task automatic test_algorithm(string algorithm, bit folded, int reread = 0, int reads = 1,
                              int banks_in_region = 1);
  tb_cfg_t c;
  region_t r;
  int seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  c = topology_cfg(seed, folded);
  c.reread = reread;
  configure(c);
  note(describe_topology(c));
  r = bank_region(0, banks_in_region - 1, 0, (1 << c.col_bits) - 1);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) begin
    inject_march_faults(ch);
    if (algorithm == "resistive_open") inject_open(ch, r);
    `AQ_ON_CHANNEL(ch, array.set_backpressure(92, 88))
  end
  build_algorithm(algorithm, r, reads);
  if (algorithm == "two_group") begin
    int end_vector;
    int missing = two_group_arcs_missing(two_group_writes, end_vector);
    note($sformatf("two-group table: %0d writes, %0d of 1,280 arcs unwalked, end vector %0h",
                   two_group_writes.size(), missing, end_vector));
    if (missing != 0 || end_vector != 0 || two_group_writes.size() != 258)
      fail("the two-group table does not walk every arc of all eight neighborhoods");
  end
  note($sformatf("%s program of %0d words", algorithm, code.size()));
  load_program(code);
  start_test();
  run_and_check(20_000_000, 1);
  check_count(algorithm, r, reads);

  // Arcs of the class writes that the checked stream carried
  if (algorithm == "two_group") begin
    int writes[$];
    int end_vector;
    int missing;
    if (!written_classes(2 * region_words(r), writes)) fail("a run of writes mixes classes");
    missing = two_group_arcs_missing(writes, end_vector);
    note($sformatf("stream: %0d class writes, %0d of 1,280 arcs unwalked", writes.size(), missing));
    if (missing != 0 || writes.size() != 258) fail("the stream misses two-group arcs");
  end
  check_rereads();
  check_pairs();
endtask

// Checkerboard of the class function, checked on the cells the array model holds
task automatic test_physical_checkerboard();
  tb_cfg_t c;
  region_t r;
  int seed;
  int rows;
  int cols;
  int logical_breaks = 0;
  int cells = 0;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  c = topology_cfg(seed, 1);
  configure(c);
  note(describe_topology(c));
  clear_arrays();
  r = bank_region(0, c.banks_m1, 0, (1 << c.col_bits) - 1);
  code.delete();
  checkerboard(code, r);
  load_program(code);
  start_test();
  run_and_check(1_000_000, 1);

  // Charge states alternate in rows and columns of every mat
  rows = 1 << c.row_bits;
  cols = 1 << c.col_bits;
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int errors = 0;
    for (int b = 0; b <= c.banks_m1; b++)
    for (int pr = 0; pr < rows; pr++)
    for (int pc = 0; pc < cols; pc++)
    for (int k = 0; k < DATA_W; k++) begin
      bit charge;
      `AQ_GET(ch, charge, array.cell_charge(b, pr, pc, k))
      cells++;
      if (charge != ((pr ^ pc) & 1)) begin
        errors++;
        if (errors <= 5)
          fail($sformatf("ch%0d bank %0d cell (%0d, %0d) bit %0d holds %0d", ch, b, pr, pc, k,
                         charge));
      end
    end
    if (errors != 0) fail($sformatf("ch%0d: %0d cells break the physical checkerboard", ch, errors));
  end

  // The same data seen through the logical addresses is no checkerboard
  for (int row = 0; row < rows; row++)
  for (int col = 0; col < cols; col++) begin
    int pr = 0;
    int pc = 0;
    bit charge;
    for (int i = 0; i < c.row_bits; i++)
    pr |= (((row >> c.scramble.row_perm[i]) & 1) ^ c.scramble.row_xor[i]) << i;
    for (int i = 0; i < c.col_bits; i++)
    pc |= (((col >> c.scramble.col_perm[i]) & 1) ^ c.scramble.col_xor[i]) << i;
    `AQ_GET(0, charge, array.cell_charge(0, pr, pc, 0))
    if ((charge ^ reference.tc_bit(pr, pc, 0)) != ((row ^ col) & 1)) logical_breaks++;
  end
  note($sformatf("%0d cells checked, %0d of %0d logical words of mat 0 off a logical checkerboard",
                 cells, logical_breaks, rows * cols));
  if (logical_breaks == 0) fail("the topology left the logical checkerboard intact");
endtask

// Bit-line influence test with its dummy word lines at the array edge or scrambled away from it
task automatic test_dummy_edge(bit scrambled);
  tb_cfg_t c;
  region_t r;
  int seed;
  int rows;
  int last_row;
  int dummy_rows[int];
  int outside;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  c = topology_cfg(seed, 1);
  rows = 1 << c.row_bits;
  if (!scrambled) begin
    for (int i = 0; i < ROW_W; i++) c.scramble.row_perm[i] = ROW_PERM_W'(i);
    c.scramble.row_xor = '0;
  end else begin
    // Rotate the row bits and pick the mask that moves physical row M - 1 off both logical edges
    for (int i = 0; i < c.row_bits; i++) c.scramble.row_perm[i] = ROW_PERM_W'((i + 1) % c.row_bits);
    for (int mask = 1; mask < rows; mask++) begin
      int row = 0;
      for (int i = 0; i < c.row_bits; i++) row |= (1 ^ ((mask >> i) & 1)) << ((i + 1) % c.row_bits);
      if (row >= rows / 4 && row < 3 * rows / 4) begin
        c.scramble.row_xor = ROW_W'(mask);
        break;
      end
    end
  end
  configure(c);
  note(describe_topology(c));
  last_row = reference.log_row(rows - 1);
  note($sformatf("last physical word line %0d has the logical address %0d", rows - 1, last_row));
  if (scrambled && (last_row == rows - 1 || last_row == 0))
    fail("the scramble left the last word line at a logical edge");
  if (!scrambled && last_row != rows - 1) fail("the last word line is not at the logical edge");

  // Region of one bank and the inner columns, rows up to the bank's last word line
  r = bank_region(1, 1, 2, (1 << c.col_bits) - 3);
  clear_arrays();
  for (int ch = 0; ch < CHANNELS; ch++) `AQ_ON_CHANNEL(ch, array.set_backpressure(90, 90))
  build_algorithm("bit_line", r);
  load_program(code);
  start_test();
  run_and_check(20_000_000, 1);
  check_count("bit_line", r);

  // Dummy reads only on the first and last T-C word lines, some at the array edge
  foreach (reference.ops[i]) begin
    ref_op_t item = reference.ops[i];
    if (item.kind == OPK_READ && !item.compare) begin
      if (item.prow != 0 && item.prow != 2 && item.prow != rows - 3 && item.prow != rows - 1)
        fail($sformatf("dummy read on physical row %0d", item.prow));
      if (item.row != reference.log_row(item.prow))
        fail($sformatf("dummy read of physical row %0d sent to row %0d", item.prow, item.row));
      dummy_rows[item.prow]++;
    end
  end
  foreach (dummy_rows[pr])
  note($sformatf("%0d dummy reads on physical row %0d, logical row %0d", dummy_rows[pr], pr,
                 reference.log_row(pr)));
  if (!dummy_rows.exists(rows - 1)) fail("no dummy read on the word line at the array edge");

  // Nothing stored outside the region on any channel
  for (int ch = 0; ch < CHANNELS; ch++) begin
    int in_region = 0;
    int stored;
    for (int pr = r.row_lo; pr <= r.row_hi; pr++)
    for (int pc = r.col_lo; pc <= r.col_hi; pc++) begin
      bit present;
      `AQ_GET(ch, present, array.word_stored(r.bank_lo, pr, pc))
      in_region += present;
    end
    `AQ_GET(ch, stored, array.stored_words())
    outside = stored - in_region;
    if (outside != 0) fail($sformatf("ch%0d: %0d words outside the region were accessed", ch, outside));
    if (in_region != region_words(r))
      fail($sformatf("ch%0d: %0d of %0d region words accessed", ch, in_region, region_words(r)));
  end
endtask

task automatic run_algo_test(string name, output bit found);
  found = 1;
  case (name)
    "algo_march_raw1": test_algorithm("march_raw1", 0, 0, 1, 2);
    "algo_march_raw": test_algorithm("march_raw", 0, 0, 1, 2);
    "algo_march_md2": test_algorithm("march_md2", 0, 2, 1, 2);
    "algo_tiled": test_algorithm("tiled", 0);
    "algo_two_group": test_algorithm("two_group", 0);
    "algo_two_group_euler": test_algorithm("two_group_euler", 0);
    "algo_delta": test_algorithm("delta", 1, 0, 1, 2);
    "algo_bit_line": test_algorithm("bit_line", 1);
    "algo_nwsf": test_algorithm("nwsf", 1);
    "algo_nwsf_multiple": test_algorithm("nwsf_multiple", 1);
    "algo_nltf": test_algorithm("nltf", 0, 0, 1, 2);
    "algo_resistive_open": test_algorithm("resistive_open", 1);
    "algo_resistive_open_reads": test_algorithm("resistive_open", 1, 2, 3);
    "algo_checkerboard": test_physical_checkerboard();
    "algo_dummy_edge": test_dummy_edge(0);
    "algo_dummy_scrambled": test_dummy_edge(1);
    default: found = 0;
  endcase
endtask
