// Behavioral DRAM array of one channel

`timescale 1ps / 1ps

module aq_array_model
  import aq_pkg::*;
  import aq_fault_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  i_row_valid,
    output logic                  o_row_ready,
    input  row_cmd_e              i_row_cmd,
    input  logic     [BANK_W-1:0] i_row_bank,
    input  logic     [ ROW_W-1:0] i_row_addr,
    input  logic                  i_col_valid,
    output logic                  o_col_ready,
    input  logic                  i_col_write,
    input  logic     [BANK_W-1:0] i_col_bank,
    input  logic     [ COL_W-1:0] i_col_addr,
    input  logic     [DATA_W-1:0] i_col_wdata,
    input  logic     [PORT_TAG_W-1:0] i_col_tag,
    input  logic                  i_col_pair,
    input  logic                  i_col_bypass,
    input  logic     [ ECC_K-1:0] i_col_wcheck,
    output logic                  o_rd_valid,
    output logic     [DATA_W-1:0] o_rd_data,
    output logic     [ PAR_W-1:0] o_rd_par,
    output logic     [PORT_TAG_W-1:0] o_rd_tag,
    output logic     [ ECC_K-1:0] o_rd_check,
    output sev_e                  o_rd_sev,
    output logic                  o_rd_cpar
);

  localparam longint NEVER = -64'sd1_000_000_000;

  // Configuration, set by the test before a start
  int unsigned t_rcd = 2;
  int unsigned t_rp = 2;
  int unsigned t_ras = 4;
  int unsigned t_wr = 2;
  int unsigned t_rfc = 8;
  longint unsigned t_refi = 0;
  int unsigned rd_latency = 8;
  int unsigned row_ready_percent = 100;
  int unsigned col_ready_percent = 100;
  bit pauses_expected = 0;
  bit allow_pair_gap = 0;
  bit quiet = 0;
  scramble_t scramble = '0;
  tc_map_t tc = '0;
  bit folded = 0;
  int unsigned row_bits = ROW_W;
  int unsigned col_bits = COL_W;

  // Return-path faults, by read issue number
  int drop_reads[$];
  int parity_reads[$];
  int check_parity_reads[$];

  // Reads returned with ECC on and the reserved severity 3, which a real array never sends
  int reserved_reads[$];
  int tag_reads[$];
  int generation_reads[$];
  int late_reads[int];
  longint spurious_cycles[$];

  // Spurious returns under the generation of the previous test
  bit spurious_stale = 0;
  int hang_returns_from = -1;
  longint hang_row_from = -1;
  longint hang_col_from = -1;
  int break_pairs = 0;
  bit storm = 0;
  longint storm_from = -1;

  // Sensing error in every read, one codeword bit inverted on its way out, a different bit from
  // one read to the next, so ECC on corrects every read
  bit sense_flips = 0;

  // Refused column run
  // From block_col_from on, the column lane is not ready until a column command is presented
  // (block_run_first) and then for block_col_cycles cycles in all, or for good with -1.
  longint block_col_from = -1;
  int block_col_cycles = -1;
  longint block_run_first = -1;

  // Results seen at the port
  longint cycle = 0;
  int unsigned errors = 0;
  longint unsigned acts = 0;
  longint unsigned pres = 0;
  longint unsigned preas = 0;
  longint unsigned refs = 0;
  longint unsigned reads = 0;
  longint unsigned writes = 0;
  longint unsigned returns = 0;
  longint unsigned late_returns = 0;
  longint unsigned spurious_returns = 0;
  longint unsigned dropped_returns = 0;
  longint unsigned pairs = 0;
  longint unsigned broken_pairs = 0;
  longint first_command = -1;
  longint last_command = -1;
  longint last_column = -1;
  longint last_prea = -1;
  longint longest_idle_after_prea = 0;
  bit act_in_idle_window = 0;

  // Bank state
  bit bank_open[BANKS];
  int bank_row[BANKS];
  longint t_act[BANKS];
  longint t_pre[BANKS];
  longint t_last_wr[BANKS];
  longint t_prea_all = NEVER;
  longint t_last_ref = NEVER;

  // Values in force at the handshake that started each distance
  // The scheduler loads its bank and tRFC timers at the handshake and they keep running across a
  // start, so a distance from a command of an earlier test must also keep the value of that test.
  // Reset expires the timers, so it clears these values.
  int unsigned rcd_held[BANKS];
  int unsigned ras_held[BANKS];
  int unsigned rp_held[BANKS];
  int unsigned wr_held[BANKS];
  int unsigned prea_rp_held = 0;
  int unsigned rfc_held = 0;

  // Refresh cadence
  longint refresh_base = -1;
  longint blocked_in_interval = 0;
  bit pause_in_interval = 0;
  bit refresh_overdue_flagged = 0;
  bit started = 0;
  int unsigned idle_run = 0;
  bit first_ref_of_test = 1;
  longint start_called = NEVER;
  longint first_ref = -1;

  // Refresh progress
  longint unsigned columns_since_ref = 0;
  longint idle_refresh_interval = -1;
  longint unsigned idle_interval_stalls = 0;
  bit lockstep_wait = 0;
  longint unsigned stalls_before_due = 0;
  longint unsigned intervals_checked = 0;
  longint unsigned intervals_stalled = 0;

  // Start gap, counted from the last handshake on either lane or the last cycle in reset
  longint last_handshake = NEVER;
  longint last_reset = NEVER;
  longint gap_base = -1;
  longint gap_earliest = -1;

  // Blocked runs and the last presented command, for the isolation cycle
  longint blocked_run_start = -1;
  longint last_blocked_run_start = -1;
  longint last_valid = -1;

  // Opening PREA of a test, owed after every reset and whenever a bank is open at the start
  bit prea_since_reset = 0;
  bit prea_owed = 0;
  bit test_commands_seen = 0;

  // Tags, the issue number under the test generation (starts since reset, modulo 16)
  int unsigned rd_issued = 0;
  int unsigned generation = 0;
  int unsigned reset_cycles = 0;

  // Stale returns
  // The returns of the reads in stale_reads are held past the end of their test and delivered in
  // the next one while a read with the same issue number is outstanding there.
  int stale_reads[$];
  longint unsigned stale_returns = 0;
  longint stale_delivered_at = -1;
  longint stale_match_issued_at = -1;

  // Pair tracking
  bit pair_open = 0;

  // Read returns in issue order
  typedef struct {
    longint nominal;
    longint due;
    logic [DATA_W-1:0] data;
    logic [PAR_W-1:0] par;
    logic [ECC_K-1:0] check;
    sev_e sev;
    logic cpar;
    logic [PORT_TAG_W-1:0] tag;
    bit drop;
    bit stale;
    longint issued;
  } rd_return_t;
  rd_return_t return_queue[$];
  rd_return_t held_returns[$];

  // Log of every RD handshake and every return, read by the scoreboard
  typedef struct {
    longint cycle;
    int bank;
    int row;
    int col;
    logic [PORT_TAG_W-1:0] tag;
    logic [DATA_W-1:0] data;
    logic [PAR_W-1:0] par;
    logic [ECC_K-1:0] check;
    sev_e sev;
    bit reread;
  } port_event_t;
  port_event_t rd_log[$];
  port_event_t return_log[$];
  bit keep_log = 1;

  // Storage, logical words of a whole codeword each
  logic [CW_W-1:0] memory[longint];
  longint last_restore[longint];

  // Faults
  fault_t faults[$];
  int victim_index[longint][$];
  int aggressor_index[longint][$];
  int row_index[longint][$];
  int line_index[int][$];
  int read_counts[int];
  int level[int];
  bit line_value[int];
  longint last_col_key = -1;
  longint last_col_cycle = NEVER;
  bit last_col_write = 0;

  aq_rand rng;
  int unsigned seed = 1;

  initial begin
    rng = new(32'h51ED_0000 + CHANNEL * 7919 + 1);
    clear_banks();
    o_row_ready = 0;
    o_col_ready = 0;
    o_rd_valid = 0;
    o_rd_data = '0;
    o_rd_par = '0;
    o_rd_tag = '0;
    o_rd_check = '0;
    o_rd_sev = SEV_NONE;
    o_rd_cpar = 0;
  end

  function automatic void reseed(int unsigned value);
    seed = value;
    rng  = new(value * 2654435761 + CHANNEL * 40503 + 17);
  endfunction

  function automatic void violation(string text);
    errors++;
    if (!quiet && errors <= 20) $display("ERROR ch%0d cycle %0d: %s", CHANNEL, cycle, text);
  endfunction

  function automatic void clear_banks();
    for (int b = 0; b < BANKS; b++) begin
      bank_open[b] = 0;
      bank_row[b] = 0;
      t_act[b] = NEVER;
      t_pre[b] = NEVER;
      t_last_wr[b] = NEVER;
    end
    t_prea_all = NEVER;
    t_last_ref = NEVER;
    pair_open  = 0;
    clear_held();
  endfunction

  function automatic void clear_held();
    for (int b = 0; b < BANKS; b++) begin
      rcd_held[b] = 0;
      ras_held[b] = 0;
      rp_held[b]  = 0;
      wr_held[b]  = 0;
    end
    prea_rp_held = 0;
    rfc_held = 0;
  endfunction

  function automatic void set_timing(int rcd, int rp, int ras, int wr, int rfc, longint refi,
                                     int latency);
    t_rcd = rcd;
    t_rp = rp;
    t_ras = ras;
    t_wr = wr;
    t_rfc = rfc;
    t_refi = refi;
    rd_latency = latency;
  endfunction

  function automatic void set_layout(int rows_log2, int cols_log2, scramble_t map, tc_map_t tc_map,
                                     bit folded_array);
    row_bits = rows_log2;
    col_bits = cols_log2;
    scramble = map;
    tc = tc_map;
    folded = folded_array;
  endfunction

  function automatic void set_backpressure(int row_percent, int col_percent);
    row_ready_percent = row_percent;
    col_ready_percent = col_percent;
  endfunction

  function automatic void clear_return_faults();
    drop_reads.delete();
    parity_reads.delete();
    check_parity_reads.delete();
    reserved_reads.delete();
    tag_reads.delete();
    generation_reads.delete();
    late_reads.delete();
    spurious_cycles.delete();
    spurious_stale = 0;
    stale_reads.delete();
    hang_returns_from = -1;
    hang_row_from = -1;
    hang_col_from = -1;
    break_pairs = 0;
    storm = 0;
    storm_from = -1;
    sense_flips = 0;
    block_col_from = -1;
    block_col_cycles = -1;
    block_run_first = -1;
  endfunction

  function automatic longint unsigned commands();
    return reads + writes + acts + pres + preas + refs;
  endfunction

  function automatic longint unsigned column_commands();
    return reads + writes;
  endfunction

  // Call just before writing START, with launched set when the channel will be started
  // The bank state, its timers and the returns still owed are kept, because the array does not
  // see the start: an ACT to a bank left open by the last test is a violation.
  function automatic void start_test(bit launched = 1);
    if (launched) generation = (generation + 1) % (1 << GEN_W);
    rd_issued = 0;
    errors = 0;
    started = 1;
    refresh_base = -1;
    blocked_in_interval = 0;
    pause_in_interval = 0;
    refresh_overdue_flagged = 0;
    first_ref_of_test = 1;
    start_called = cycle;
    first_ref = -1;
    columns_since_ref = 0;
    idle_refresh_interval = -1;
    stalls_before_due = 0;
    intervals_checked = 0;
    intervals_stalled = 0;
    gap_base = -1;
    gap_earliest = -1;
    prea_owed = !prea_since_reset || open_banks() != 0;
    test_commands_seen = 0;
    rd_log.delete();
    return_log.delete();
    acts = 0;
    pres = 0;
    preas = 0;
    refs = 0;
    reads = 0;
    writes = 0;
    returns = 0;
    late_returns = 0;
    spurious_returns = 0;
    dropped_returns = 0;
    stale_returns = 0;
    decodes = '{default: 0};
    pairs = 0;
    broken_pairs = 0;
    first_command = -1;
    last_command = -1;
    last_column = -1;
    longest_idle_after_prea = 0;
  endfunction

  function automatic int open_banks();
    int count = 0;
    for (int b = 0; b < BANKS; b++) count += bank_open[b];
    return count;
  endfunction

  // Largest of the five distances, the start gap that the first command of a test must wait
  function automatic int unsigned start_gap_need();
    int unsigned need = effective(t_rcd);
    if (effective(t_rp) > need) need = effective(t_rp);
    if (effective(t_ras) > need) need = effective(t_ras);
    if (effective(t_wr) > need) need = effective(t_wr);
    if (effective(t_rfc) > need) need = effective(t_rfc);
    return need;
  endfunction

  // The first command of a test keeps the start gap, and if the test owes a PREA it is that PREA
  task automatic check_opening(bit row_fire, bit col_fire);
    if (!started || test_commands_seen || !(row_fire || col_fire)) return;
    test_commands_seen = 1;
    gap_base = (last_handshake > last_reset) ? last_handshake : last_reset;
    gap_earliest = gap_base + start_gap_need();
    if (cycle < gap_earliest)
      violation($sformatf("first command of the test %0d cycles after cycle %0d, start gap %0d",
                          cycle - gap_base, gap_base, start_gap_need()));
    if (prea_owed && (col_fire || i_row_cmd != ROW_PREA))
      violation($sformatf("test begins with %s, but %s", col_fire ? "a column command" :
                          i_row_cmd.name(), prea_since_reset ? "a bank is open" :
                          "no PREA since reset"));
  endtask

  function automatic int unsigned effective(int unsigned value);
    return (value == 0) ? 1 : value;
  endfunction

  function automatic longint word_key(int bank, int row, int col);
    return (longint'(bank) << 32) | (longint'(row) << 8) | longint'(col);
  endfunction

  function automatic longint row_key(int bank, int row);
    return (longint'(bank) << 32) | longint'(row);
  endfunction

  // Scrambles: physical bit i takes logical bit perm[i], then the XOR mask
  function automatic int phys_row(int row);
    int value = 0;
    for (int i = 0; i < int'(row_bits); i++)
    value |= (((row >> scramble.row_perm[i]) & 1) ^ int'(scramble.row_xor[i])) << i;
    return value;
  endfunction

  function automatic int phys_col(int col);
    int value = 0;
    for (int i = 0; i < int'(col_bits); i++)
    value |= (((col >> scramble.col_perm[i]) & 1) ^ int'(scramble.col_xor[i])) << i;
    return value;
  endfunction

  function automatic int log_row(int prow);
    int value = 0;
    for (int i = 0; i < int'(row_bits); i++)
    value |= (((prow >> i) & 1) ^ int'(scramble.row_xor[i])) << scramble.row_perm[i];
    return value;
  endfunction

  function automatic int log_col(int pcol);
    int value = 0;
    for (int i = 0; i < int'(col_bits); i++)
    value |= (((pcol >> i) & 1) ^ int'(scramble.col_xor[i])) << scramble.col_perm[i];
    return value;
  endfunction

  // True or complement storage of a cell
  function automatic bit complement_cell(int prow, int pcol, int bit_index);
    return (^(ROW_W'(prow) & tc.row_mask)) ^ (^(COL_W'(pcol) & tc.col_mask)) ^
        (^(TC_BIT_W'(bit_index) & tc.bit_mask)) ^ tc.invert;
  endfunction

  function automatic bit inside_array(int prow, int pcol);
    return prow >= 0 && pcol >= 0 && prow < (1 << row_bits) && pcol < (1 << col_bits);
  endfunction

  // Unwritten words read as a fixed function of the address
  function automatic logic [CW_W-1:0] unwritten_word(longint key);
    logic [95:0] value = '0;
    for (int i = 0; i < CW_W; i += 32) value[i+:32] = 32'(key * 2654435761 + i * 97 + 12345);
    return value[CW_W-1:0];
  endfunction

  function automatic logic [CW_W-1:0] read_word(longint key);
    if (memory.exists(key)) return memory[key];
    return unwritten_word(key);
  endfunction

  // Words of a bank outside the physical rows lo to hi, accessed and written since clear_memory
  // A read stores the word it returns, so a word counts as written only when it differs from its
  // unwritten value.
  function automatic void words_outside(int bank, int prow_lo, int prow_hi, output int accessed,
                                        output int written);
    accessed = 0;
    written = 0;
    foreach (memory[key]) begin
      int prow = phys_row(int'((key >> 8) & 32'hFF_FFFF));
      if (int'(key >> 32) != bank || (prow >= prow_lo && prow <= prow_hi)) continue;
      accessed++;
      if (memory[key] !== unwritten_word(key)) written++;
    end
  endfunction

  function automatic bit cell_get(int bank, int prow, int pcol, int bit_index);
    logic [CW_W-1:0] word;
    word = read_word(word_key(bank, log_row(prow), log_col(pcol)));
    return word[bit_index];
  endfunction

  function automatic void cell_set(int bank, int prow, int pcol, int bit_index, bit value);
    longint key;
    logic [CW_W-1:0] word;
    key = word_key(bank, log_row(prow), log_col(pcol));
    word = read_word(key);
    word[bit_index] = value;
    memory[key] = word;
  endfunction

  // Charge state of a cell, the stored bit XOR the true/complement map
  function automatic bit state_get(int bank, int prow, int pcol, int bit_index);
    return cell_get(bank, prow, pcol, bit_index) ^ complement_cell(prow, pcol, bit_index);
  endfunction

  function automatic void state_set(int bank, int prow, int pcol, int bit_index, bit value);
    cell_set(bank, prow, pcol, bit_index, value ^ complement_cell(prow, pcol, bit_index));
  endfunction

  // Deleted-neighborhood states of a fault's victim, in pattern bit order
  function automatic bit [3:0] neighborhood(fault_t f);
    int rows[4];
    int cols[4];
    int count;
    bit [3:0] values;
    values = '0;
    count  = deleted_cells(f.nbhd, f.prow, f.pcol, rows, cols);
    for (int n = 0; n < count; n++)
    if (inside_array(rows[n], cols[n])) values[n] = state_get(f.bank, rows[n], cols[n], f.bit_index);
    return values;
  endfunction

  function automatic bit pattern_holds(fault_t f, bit [3:0] care);
    return ((neighborhood(f) ^ f.pattern) & care) == 0;
  endfunction

  // Register a fault, call after the layout is set
  function automatic void add_fault(fault_t f);
    int index;
    int rows[4];
    int cols[4];

    // Resolve the aggressor of the neighborhood and word-line classes
    case (f.cls)
      FLT_ANPSF, FLT_NLTF_A: begin
        void'(deleted_cells(f.nbhd, f.prow, f.pcol, rows, cols));
        f.agg_prow = rows[f.agg_neighbor];
        f.agg_pcol = cols[f.agg_neighbor];
        f.agg_bit  = f.bit_index;
      end
      FLT_NWSF: begin
        f.agg_prow = nwsf_row(f.prow, f.agg_neighbor);
        f.agg_pcol = f.pcol;
        f.agg_bit  = f.bit_index;
      end
      default: ;
    endcase

    index = faults.size();
    faults.push_back(f);
    victim_index[word_key(f.bank, log_row(f.prow), log_col(f.pcol))].push_back(index);
    row_index[row_key(f.bank, log_row(f.prow))].push_back(index);
    case (f.cls)
      FLT_CFIN, FLT_CFID, FLT_CFST, FLT_ANPSF, FLT_NLTF_A:
      if (inside_array(f.agg_prow, f.agg_pcol))
        aggressor_index[word_key(f.bank, log_row(f.agg_prow), log_col(f.agg_pcol))].push_back(index);
      FLT_BLI, FLT_NWSF: line_index[f.bank].push_back(index);
      FLT_ROPEN: begin
        line_index[f.bank].push_back(index);
        level[index] = state_get(f.bank, f.prow, f.pcol, f.bit_index) ? ROPEN_ROBUST : -ROPEN_ROBUST;
      end
      default: ;
    endcase
  endfunction

  function automatic void clear_faults();
    faults.delete();
    victim_index.delete();
    aggressor_index.delete();
    row_index.delete();
    line_index.delete();
    read_counts.delete();
    level.delete();
    line_value.delete();
  endfunction

  function automatic void clear_memory();
    memory.delete();
    last_restore.delete();
  endfunction

  // Retention: a cell left without restore for too long drifts to its discharged value
  function automatic void apply_leak(int index);
    fault_t f;
    longint key;
    f   = faults[index];
    key = row_key(f.bank, log_row(f.prow));
    if (f.cls != FLT_RETENTION) return;
    if (last_restore.exists(key) && (cycle - last_restore[key]) > f.param)
      state_set(f.bank, f.prow, f.pcol, f.bit_index, 0);
  endfunction

  // State that the cell (prow, pcol) puts on the bit line of a victim in the same column. In the
  // folded array the other word-line type sits on the complement bit line of the pair.
  function automatic bit line_drive(fault_t f, int prow, bit charge);
    if (folded && (prow[1] != f.prow[1])) return !charge;
    return charge;
  endfunction

  // Bit line of a victim moved by another word line (sections 5.5.1 and 5.6.1)
  function automatic void line_moved(int index, int prow, bit driven);
    fault_t f;
    bit victim;
    f = faults[index];
    line_value[index] = driven;
    if (f.cls == FLT_ROPEN) return;
    if (f.cls == FLT_NWSF && prow != f.agg_prow) return;
    victim = state_get(f.bank, f.prow, f.pcol, f.bit_index);
    if (driven == f.value && victim != driven && pattern_holds(f, f.care))
      state_set(f.bank, f.prow, f.pcol, f.bit_index, driven);
  endfunction

  // Resistive open sensed at an activation: a weak charge follows the bit-line imbalance left by
  // the last access to its bit line, and every sensing pulls the charge toward what was sensed
  // (sections 7.4 and 7.5)
  function automatic void ropen_sense(int index);
    fault_t f;
    int signal;
    bit sensed;
    f = faults[index];
    signal = level[index];
    if (line_value.exists(index)) signal += line_value[index] ? f.bias : -f.bias;
    if (signal > 0) sensed = 1;
    else if (signal < 0) sensed = 0;
    else sensed = line_value.exists(index) ? line_value[index] : (level[index] > 0);
    state_set(f.bank, f.prow, f.pcol, f.bit_index, sensed);
    ropen_pull(index, sensed, ROPEN_READ_STEP);
    line_value[index] = sensed;
  endfunction

  function automatic void ropen_pull(int index, bit target, int step);
    int value;
    value = level[index] + (target ? step : -step);
    if (value > ROPEN_ROBUST) value = ROPEN_ROBUST;
    if (value < -ROPEN_ROBUST) value = -ROPEN_ROBUST;
    level[index] = value;
  endfunction

  // Activation senses and rewrites the whole word line, a dummy read of every cell on it
  function automatic void activate(int bank, int row);
    longint key;
    int prow;
    key  = row_key(bank, row);
    prow = phys_row(row);
    if (row_index.exists(key)) begin
      foreach (row_index[key][i]) apply_leak(row_index[key][i]);
    end
    if (line_index.exists(bank)) begin
      foreach (line_index[bank][i]) begin
        int index = line_index[bank][i];
        fault_t f = faults[index];
        if (f.prow == prow) begin
          if (f.cls == FLT_ROPEN) ropen_sense(index);
          else line_value[index] = state_get(bank, prow, f.pcol, f.bit_index);
        end else begin
          line_moved(index, prow, line_drive(f, prow, state_get(bank, prow, f.pcol, f.bit_index)));
        end
      end
    end
    last_restore[key] = cycle;
  endfunction

  function automatic void refresh_all();
    foreach (last_restore[key]) begin
      if (row_index.exists(key)) foreach (row_index[key][i]) apply_leak(row_index[key][i]);
      last_restore[key] = cycle;
    end
  endfunction

  function automatic bit dynamic_armed(fault_t f, bit back_to_back, bit state);
    if (!back_to_back) return 0;
    if (f.first_op >= 0 && f.first_op != int'(last_col_write)) return 0;
    return f.at_value < 0 || f.at_value == int'(state);
  endfunction

  // Column write with the victim-side and aggressor-side rules
  function automatic void column_write(int bank, int row, int col, logic [CW_W-1:0] data);
    longint key;
    logic [CW_W-1:0] old_word;
    logic [CW_W-1:0] new_word;
    bit back_to_back;
    int prow;
    int pcol;

    key = repaired_key(bank, row, col);
    old_word = read_word(key);
    new_word = data;
    back_to_back = (last_col_key == key) && (last_col_cycle == cycle - 1);
    prow = phys_row(row);
    pcol = phys_col(col);

    // Victim cells of this word
    if (victim_index.exists(key)) begin
      foreach (victim_index[key][i]) begin
        int index = victim_index[key][i];
        fault_t f = faults[index];
        bit flip = complement_cell(prow, pcol, f.bit_index);
        bit old_state = old_word[f.bit_index] ^ flip;
        bit new_state = data[f.bit_index] ^ flip;
        bit failed_move = (f.victim_up && !old_state && new_state) ||
            (!f.victim_up && old_state && !new_state);
        bit keep_old = 0;
        case (f.cls)
          FLT_SAF: new_word[f.bit_index] = f.value ^ flip;
          FLT_TF: keep_old = failed_move;
          FLT_PNPSF, FLT_NLTF_P: keep_old = failed_move && pattern_holds(f, f.care);
          FLT_DTF:
          keep_old = failed_move && dynamic_armed(f, back_to_back, old_state);
          FLT_DWDF:
          if (old_state == new_state && dynamic_armed(f, back_to_back, old_state))
            new_word[f.bit_index] = !data[f.bit_index];
          FLT_ROPEN: ropen_pull(index, new_state, ROPEN_ROBUST + f.param);
          default: ;
        endcase
        if (keep_old) new_word[f.bit_index] = old_word[f.bit_index];
      end
    end
    memory[key] = new_word;

    // Aggressor cells of this word
    if (aggressor_index.exists(key)) begin
      foreach (aggressor_index[key][i]) begin
        fault_t f = faults[aggressor_index[key][i]];
        bit flip = complement_cell(prow, pcol, f.agg_bit);
        bit old_value = old_word[f.agg_bit] ^ flip;
        bit new_value = new_word[f.agg_bit] ^ flip;
        bit moved = (old_value != new_value) && (new_value == f.agg_value);
        case (f.cls)
          FLT_CFIN:
          if (moved)
            state_set(f.bank, f.prow, f.pcol, f.bit_index, !state_get(
                      f.bank, f.prow, f.pcol, f.bit_index));
          FLT_CFID: if (moved) state_set(f.bank, f.prow, f.pcol, f.bit_index, f.value);
          FLT_CFST:
          if (new_value == f.agg_value) state_set(f.bank, f.prow, f.pcol, f.bit_index, f.value);
          FLT_ANPSF, FLT_NLTF_A:
          if (moved && pattern_holds(f, f.care & ~(4'b1 << f.agg_neighbor)))
            state_set(f.bank, f.prow, f.pcol, f.bit_index, f.value);
          default: ;
        endcase
      end
    end

    // Bit lines of this column
    if (line_index.exists(bank)) begin
      foreach (line_index[bank][i]) begin
        int index = line_index[bank][i];
        fault_t f = faults[index];
        if (f.pcol != pcol) continue;
        if (f.prow == prow) line_value[index] = new_word[f.bit_index] ^ complement_cell(
            prow, pcol, f.bit_index);
        else
          line_moved(index, prow, line_drive(f, prow, new_word[f.bit_index] ^ complement_cell(
                     prow, pcol, f.bit_index)));
      end
    end
    last_col_key   = key;
    last_col_cycle = cycle;
    last_col_write = 1;
  endfunction

  // Column read, returns what the sense amplifiers deliver
  function automatic logic [CW_W-1:0] column_read(int bank, int row, int col);
    longint key;
    logic [CW_W-1:0] stored;
    logic [CW_W-1:0] delivered;
    bit back_to_back;
    int prow;
    int pcol;

    key = repaired_key(bank, row, col);
    back_to_back = (last_col_key == key) && (last_col_cycle == cycle - 1);
    prow = phys_row(row);
    pcol = phys_col(col);
    if (victim_index.exists(key)) foreach (victim_index[key][i]) apply_leak(victim_index[key][i]);
    stored = read_word(key);
    delivered = stored;

    if (victim_index.exists(key)) begin
      foreach (victim_index[key][i]) begin
        int index = victim_index[key][i];
        fault_t f = faults[index];
        int b = f.bit_index;
        bit flip = complement_cell(prow, pcol, b);
        bit state = stored[b] ^ flip;
        case (f.cls)
          FLT_SAF: begin
            stored[b] = f.value ^ flip;
            delivered[b] = stored[b];
          end
          FLT_CFST:
          if (inside_array(f.agg_prow, f.agg_pcol) &&
              state_get(f.bank, f.agg_prow, f.agg_pcol, f.agg_bit) == f.agg_value) begin
            stored[b] = f.value ^ flip;
            delivered[b] = stored[b];
          end
          FLT_SNPSF, FLT_NLTF_S:
          if (pattern_holds(f, f.care)) begin
            stored[b] = f.value ^ flip;
            delivered[b] = stored[b];
          end
          FLT_DRDF:
          if (dynamic_armed(f, back_to_back, state)) begin
            stored[b] = !stored[b];
            delivered[b] = stored[b];
          end
          FLT_DDRDF: if (dynamic_armed(f, back_to_back, state)) stored[b] = !stored[b];
          FLT_DIRF: if (dynamic_armed(f, back_to_back, state)) delivered[b] = !stored[b];
          FLT_INTERMITTENT: begin
            int count = read_counts.exists(index) ? read_counts[index] : 0;
            if ((count % f.param) == 0) delivered[b] = !stored[b];
            read_counts[index] = count + 1;
          end
          FLT_ROPEN: ropen_pull(index, state, ROPEN_READ_STEP);
          default: ;
        endcase
      end
    end
    memory[key] = stored;
    last_col_key   = key;
    last_col_cycle = cycle;
    last_col_write = 0;
    return delivered;
  endfunction

  // Re-read flag of the RD in this cycle, driven by the testbench, and physical cell readback
  logic reread_in = 0;

  function automatic longint unsigned logged_rereads();
    longint unsigned count = 0;
    foreach (rd_log[i]) count += rd_log[i].reread;
    return count;
  endfunction

  function automatic bit cell_charge(int bank, int prow, int pcol, int bit_index);
    return cell_get(bank, prow, pcol, bit_index) ^ complement_cell(prow, pcol, bit_index);
  endfunction

  function automatic bit word_stored(int bank, int prow, int pcol);
    return memory.exists(word_key(bank, log_row(prow), log_col(pcol)));
  endfunction

  function automatic int stored_words();
    return memory.num();
  endfunction

  function automatic logic [PORT_TAG_W-1:0] current_tag(int unsigned issue);
    return {GEN_W'(generation), TAG_W'(issue)};
  endfunction

  function automatic logic [PORT_TAG_W-1:0] previous_tag(int unsigned issue);
    return {GEN_W'(generation + (1 << GEN_W) - 1), TAG_W'(issue)};
  endfunction

  // Position of the outstanding read of the current test that a held return can shadow
  function automatic int stale_match(logic [PORT_TAG_W-1:0] tag);
    if (tag[PORT_TAG_W-1:TAG_W] == GEN_W'(generation)) return -1;
    foreach (return_queue[i])
      if (!return_queue[i].drop && !return_queue[i].stale && return_queue[i].tag == current_tag(tag[TAG_W-1:0]))
        return i;
    return -1;
  endfunction

  function automatic bit in_list(ref int list[$], input int value);
    foreach (list[i]) if (list[i] == value) return 1;
    return 0;
  endfunction

  function automatic longint refresh_limit();
    longint base_interval;
    base_interval = (t_refi > t_rfc) ? longint'(t_refi) : longint'(effective(t_rfc));
    return base_interval + effective(
        t_ras
    ) + effective(
        t_wr
    ) + effective(
        t_rp
    ) + 8 + blocked_in_interval;
  endfunction

  // A distance that keeps the value now in force but not the one in force at its first command
  task automatic check_held(string rule, string from, int bank, longint since, int unsigned value,
                            int unsigned held);
    longint distance = cycle - since;
    if (distance >= effective(value) && distance < longint'(held))
      violation($sformatf("%s %0d cycles after %s%s, %0d in force at the %s", rule, distance, from,
                          (bank >= 0) ? $sformatf(" bank %0d", bank) : "", held, from));
  endtask

  // Handshake checks
  task automatic check_column(bit row_fire);
    int b = int'(i_col_bank);
    if (!bank_open[b])
      violation($sformatf("%s to precharged bank %0d", i_col_write ? "WR" : "RD", b));
    if (cycle - t_act[b] < effective(t_rcd))
      violation($sformatf("tRCD: column %0d cycles after ACT bank %0d", cycle - t_act[b], b));
    if (cycle - t_last_ref < effective(t_rfc))
      violation($sformatf("tRFC: column %0d cycles after REF", cycle - t_last_ref));
    check_held("tRCD: column", "ACT", b, t_act[b], t_rcd, rcd_held[b]);
    check_held("tRFC: column", "REF", -1, t_last_ref, t_rfc, rfc_held);
    if (row_fire && (i_row_cmd == ROW_PREA || i_row_cmd == ROW_REF || int'(i_row_bank) == b))
      violation($sformatf("row %s and column to bank %0d in one cycle", i_row_cmd.name(), b));
  endtask

  task automatic check_row();
    int b = int'(i_row_bank);
    if (cycle - t_last_ref < effective(t_rfc))
      violation($sformatf("tRFC: %s %0d cycles after REF", i_row_cmd.name(), cycle - t_last_ref));
    check_held($sformatf("tRFC: %s", i_row_cmd.name()), "REF", -1, t_last_ref, t_rfc, rfc_held);
    case (i_row_cmd)
      ROW_ACT: begin
        if (bank_open[b]) violation($sformatf("ACT to open bank %0d", b));
        if (cycle - t_pre[b] < effective(t_rp))
          violation($sformatf("tRP: ACT %0d cycles after PRE bank %0d", cycle - t_pre[b], b));
        if (cycle - t_prea_all < effective(t_rp))
          violation($sformatf("tRP: ACT %0d cycles after PREA", cycle - t_prea_all));
        check_held("tRP: ACT", "PRE", b, t_pre[b], t_rp, rp_held[b]);
        check_held("tRP: ACT", "PREA", -1, t_prea_all, t_rp, prea_rp_held);
        if (int'(i_row_addr) >= (1 << row_bits))
          violation($sformatf("ACT row %0h outside the geometry", i_row_addr));
      end
      ROW_PRE: begin
        if (bank_open[b] && cycle - t_act[b] < effective(t_ras))
          violation($sformatf("tRAS: PRE %0d cycles after ACT bank %0d", cycle - t_act[b], b));
        if (cycle - t_last_wr[b] < effective(t_wr))
          violation($sformatf("tWR: PRE %0d cycles after WR bank %0d", cycle - t_last_wr[b], b));
        if (bank_open[b]) check_held("tRAS: PRE", "ACT", b, t_act[b], t_ras, ras_held[b]);
        check_held("tWR: PRE", "WR", b, t_last_wr[b], t_wr, wr_held[b]);
      end
      ROW_PREA: begin
        for (int k = 0; k < BANKS; k++) begin
          if (bank_open[k] && cycle - t_act[k] < effective(t_ras))
            violation($sformatf("tRAS: PREA %0d cycles after ACT bank %0d", cycle - t_act[k], k));
          if (cycle - t_last_wr[k] < effective(t_wr))
            violation($sformatf("tWR: PREA %0d cycles after WR bank %0d", cycle - t_last_wr[k], k));
          if (bank_open[k]) check_held("tRAS: PREA", "ACT", k, t_act[k], t_ras, ras_held[k]);
          check_held("tWR: PREA", "WR", k, t_last_wr[k], t_wr, wr_held[k]);
        end
      end
      default: begin
        for (int k = 0; k < BANKS; k++)
        if (bank_open[k]) violation($sformatf("REF with bank %0d open", k));
        if (cycle - t_prea_all < effective(t_rp))
          violation($sformatf("tRP: REF %0d cycles after PREA", cycle - t_prea_all));
        check_held("tRP: REF", "PREA", -1, t_prea_all, t_rp, prea_rp_held);
        if (t_refi != 0) check_refresh_cadence();
      end
    endcase
  endtask

  // The first interval is measured from the first command, which comes after the start, and the
  // first REF is held at least tREFI after the models were armed for the START write
  task automatic check_refresh_cadence();
    longint interval;

    // The refresh timer restarts at the start, which comes after the models are armed
    if (first_ref_of_test && cycle - start_called < longint'(t_refi))
      violation($sformatf("refresh early: first REF of the test %0d cycles after START, tREFI %0d",
                          cycle - start_called, t_refi));
    if (refresh_base < 0) return;
    interval = cycle - refresh_base;
    if (!pause_in_interval && interval > refresh_limit())
      violation($sformatf(
                "refresh late: REF %0d cycles after the last, limit %0d", interval, refresh_limit()
                ));
    if (!first_ref_of_test && interval < longint'(t_refi))
      violation($sformatf(
                "refresh early: REF %0d cycles after the last, tREFI %0d", interval, t_refi));
  endtask

  // Room that an interval leaves for stalls before its first column command must be late
  // An accepted tREFI leaves tREFI - tRFC cycles after the REF's tRFC for an ACT, tRCD and the
  // column command. Each cycle of waiting for the lockstep enable withholds one operation and
  // each refused command holds its lane for one cycle, so the column command may slip by one
  // cycle for each. PROGRESS_LATENCY covers the path from the enable to a presented ACT (enable
  // register, sequencer output, data generator, FIFO head, scheduler decision and lane register).
  localparam int PROGRESS_LATENCY = 8;

  function automatic longint progress_room();
    return longint'(t_refi) - effective(t_rfc) - effective(t_rcd) - PROGRESS_LATENCY;
  endfunction

  // Two REFs with no column command between them, while operations remain, break that guarantee
  // unless the stalls before the refresh fell due used up the room. An interval with a pause is
  // left out, because a pause suppresses refresh and issues nothing.
  task automatic check_refresh_progress();
    if (!first_ref_of_test && !pause_in_interval) begin
      intervals_checked++;
      if (columns_since_ref == 0) begin
        if (longint'(stalls_before_due) >= progress_room()) intervals_stalled++;
        else if (idle_refresh_interval < 0) begin
          idle_refresh_interval = cycle;
          idle_interval_stalls  = stalls_before_due;
        end
      end
    end
    columns_since_ref = 0;
    stalls_before_due = 0;
  endtask

  // Soft repair
  // A repaired row or column is served by its spare, and a word on both goes to the cell where
  // the spare row crosses the spare column. Spare cells use keys that no logical word can have.
  localparam int SPARE_ROW_FLAG = 1 << 18;
  localparam int SPARE_COL_FLAG = 1 << 7;

  rep_rec_t repair_rec[BANKS][SPARES] = '{default: '0};
  longint unsigned spare_hits[BANKS][SPARES] = '{default: 0};

  function automatic void load_repair(logic [REP_CHAIN_LEN-1:0] settings);
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < SPARES; s++) begin
        repair_rec[b][s] = rep_rec_t'(settings[(SPARES*b+s)*REP_REC_W+:REP_REC_W]);
        for (int k = (s < SPARE_ROWS) ? 0 : SPARE_ROWS; k < s; k++)
          if (answers(repair_rec[b][k]) && answers(repair_rec[b][s]) &&
              repair_rec[b][k].addr == repair_rec[b][s].addr)
            violation($sformatf("bank %0d spares %0d and %0d answer address %0d", b, k, s,
                                repair_rec[b][s].addr));
      end
    end
  endfunction

  function automatic bit answers(rep_rec_t r);
    return r.valid && !r.retired;
  endfunction

  function automatic int spare_row_of(int bank, int row);
    for (int s = 0; s < SPARE_ROWS; s++)
      if (answers(repair_rec[bank][s]) && int'(repair_rec[bank][s].addr) == row) return s;
    return -1;
  endfunction

  function automatic int spare_col_of(int bank, int col);
    for (int s = 0; s < SPARE_COLS; s++)
      if (answers(repair_rec[bank][SPARE_ROWS+s]) && int'(repair_rec[bank][SPARE_ROWS+s].addr) == col)
        return s;
    return -1;
  endfunction

  // Key of the cell that serves a logical word, counting every access to a spare
  function automatic longint repaired_key(int bank, int row, int col);
    int spare_row = spare_row_of(bank, row);
    int spare_col = spare_col_of(bank, col);
    if (spare_row >= 0) spare_hits[bank][spare_row]++;
    if (spare_col >= 0) spare_hits[bank][SPARE_ROWS+spare_col]++;
    return word_key(bank, (spare_row >= 0) ? SPARE_ROW_FLAG | spare_row : row,
                    (spare_col >= 0) ? SPARE_COL_FLAG | spare_col : col);
  endfunction

  // Place a single-cell fault on a spare row (at logical column col), a spare column (at
  // logical row row) or where both cross; -1 leaves that coordinate on the main array
  function automatic void add_spare_fault(fault_t f, int spare_row, int spare_col, int row,
                                          int col);
    longint key;
    key = word_key(f.bank, (spare_row >= 0) ? SPARE_ROW_FLAG | spare_row : row,
                   (spare_col >= 0) ? SPARE_COL_FLAG | spare_col : col);
    if (!(f.cls inside {FLT_SAF, FLT_TF, FLT_DRDF, FLT_DDRDF, FLT_DIRF, FLT_DTF, FLT_DWDF,
                        FLT_INTERMITTENT}))
      violation($sformatf("%s cannot sit on a spare", class_name(f.cls)));
    victim_index[key].push_back(faults.size());
    faults.push_back(f);
  endfunction

  function automatic void clear_spare_hits();
    for (int b = 0; b < BANKS; b++) for (int s = 0; s < SPARES; s++) spare_hits[b][s] = 0;
  endfunction

  // ECC mode of the last column command, and the severities of the decoded reads
  bit ecc_last = 0;
  longint unsigned decodes[4] = '{default: 0};

  function automatic int flip_bit(int unsigned issue);
    return int'((issue * 7 + CHANNEL * 3) % CW_W);
  endfunction

  task automatic drive_return(rd_return_t entry);
    o_rd_valid <= 1;
    o_rd_data  <= entry.data;
    o_rd_par   <= entry.par;
    o_rd_tag   <= entry.tag;
    o_rd_check <= entry.check;
    o_rd_sev   <= entry.sev;
    o_rd_cpar  <= entry.cpar;
  endtask

  // Clock the port
  always @(posedge clk) begin
    bit row_fire;
    bit col_fire;
    bit any_valid;

    cycle++;
    row_fire = rst_n && i_row_valid && o_row_ready;
    col_fire = rst_n && i_col_valid && o_col_ready;
    any_valid = i_row_valid || i_col_valid;

    reset_cycles = rst_n ? 0 : reset_cycles + 1;
    if (!rst_n) begin
      if (reset_cycles > 3 && (i_row_valid || i_col_valid)) violation("command presented in reset");

      // The array keeps its open rows through the engine's reset
      prea_since_reset = 0;
      last_reset = cycle;
      clear_held();
      generation = 0;
      pair_open = 0;
      return_queue.delete();
      held_returns.delete();
      o_row_ready <= 0;
      o_col_ready <= 0;
      o_rd_valid  <= 0;
      o_rd_sev    <= SEV_NONE;
    end else begin

      // Pair partner due in this cycle
      if (pair_open) begin
        if (!i_col_valid && !allow_pair_gap) violation("pair partner not presented");
        if (i_col_valid && !o_col_ready) broken_pairs++;
        pair_open = 0;
      end

      // Refresh bookkeeping
      if (started && (i_row_valid && !o_row_ready || i_col_valid && !o_col_ready))
        blocked_in_interval++;
      if (started && refresh_base >= 0 && cycle < refresh_base + longint'(t_refi) &&
          (lockstep_wait || i_row_valid && !o_row_ready || i_col_valid && !o_col_ready))
        stalls_before_due++;

      // Blocked runs
      if (i_row_valid && !o_row_ready || i_col_valid && !o_col_ready) begin
        if (blocked_run_start < 0) blocked_run_start = cycle;
        last_blocked_run_start = blocked_run_start;
      end else blocked_run_start = -1;
      if (any_valid) last_valid = cycle;
      idle_run = any_valid ? 0 : idle_run + 1;
      if (pauses_expected && idle_run > 16) pause_in_interval = 1;
      if (last_prea >= 0 && !any_valid) begin
        if (cycle - last_prea > longest_idle_after_prea)
          longest_idle_after_prea = cycle - last_prea;
      end

      check_opening(row_fire, col_fire);
      if (col_fire || row_fire) begin
        if (first_command < 0) first_command = cycle;
        last_command = cycle;
        last_handshake = cycle;
        if (started && refresh_base < 0) refresh_base = cycle;
      end

      // Column lane
      if (col_fire) begin
        check_column(row_fire);
        columns_since_ref++;
        last_column = cycle;
        if (idle_refresh_interval >= 0) begin
          violation($sformatf(
                    "no column command between the REF at cycle %0d and the one before, %0d stall cycles, room %0d",
                    idle_refresh_interval, idle_interval_stalls, progress_room()));
          idle_refresh_interval = -1;
        end
        if (t_refi != 0 && refresh_base >= 0 && !pause_in_interval && !refresh_overdue_flagged &&
            cycle - refresh_base > refresh_limit()) begin
          violation(
              $sformatf(
              "column command with refresh overdue by %0d", cycle - refresh_base - refresh_limit()
              ));
          refresh_overdue_flagged = 1;
        end
        if (i_col_pair) begin
          pair_open = 1;
          pairs++;
        end
        if ($isunknown(i_col_bypass))
          violation($sformatf("%s with an unknown ECC mode", i_col_write ? "WR" : "RD"));
        ecc_last = !i_col_bypass;
        if (i_col_write) begin
          logic [CW_W-1:0] word;
          writes++;
          t_last_wr[int'(i_col_bank)] = cycle;
          wr_held[int'(i_col_bank)] = effective(t_wr);

          // Bypass stores the check field as sent, ECC on stores the encoder's check bits
          word = i_col_bypass ? {i_col_wcheck, i_col_wdata} : ecc_codeword(i_col_wdata);
          column_write(int'(i_col_bank), bank_row[int'(i_col_bank)], int'(i_col_addr), word);
        end else begin
          rd_return_t  entry;
          port_event_t event_entry;
          logic [CW_W-1:0] sensed;
          if (i_col_tag != current_tag(rd_issued))
            violation($sformatf("RD tag %0d:%0d, expected %0d:%0d", i_col_tag[PORT_TAG_W-1:TAG_W],
                                i_col_tag[TAG_W-1:0], generation, TAG_W'(rd_issued)));
          sensed = column_read(int'(i_col_bank), bank_row[int'(i_col_bank)], int'(i_col_addr));
          if (storm || storm_from >= 0 && cycle >= storm_from) sensed = ~sensed;
          if (sense_flips) sensed[flip_bit(rd_issued)] = !sensed[flip_bit(rd_issued)];

          // Return the codeword raw in bypass, decoded with ECC on
          if (i_col_bypass) begin
            entry.data  = sensed[DATA_W-1:0];
            entry.check = sensed[CW_W-1:DATA_W];
            entry.sev   = SEV_NONE;
          end else begin
            ecc_result_t decoded;
            decoded = ecc_decode(sensed);
            entry.data = decoded.data;
            entry.check = decoded.syndrome;
            entry.sev = decoded.severity;
            if (in_list(reserved_reads, int'(rd_issued))) entry.sev = SEV_RESERVED;
            decodes[entry.sev]++;
          end
          entry.par = byte_parity(entry.data);
          if (in_list(parity_reads, int'(rd_issued))) entry.par[0] = !entry.par[0];
          entry.cpar = check_parity(entry.check, entry.sev);
          if (in_list(check_parity_reads, int'(rd_issued))) entry.cpar = !entry.cpar;
          entry.tag = i_col_tag;

          // Corrupt the issue number (bits 6 to 0) or the generation (bit 7) of the returned tag
          if (in_list(tag_reads, int'(rd_issued))) entry.tag[TAG_W-1:0] = entry.tag[TAG_W-1:0] + 1;
          if (in_list(generation_reads, int'(rd_issued))) entry.tag[TAG_W] = !entry.tag[TAG_W];
          entry.stale = in_list(stale_reads, int'(rd_issued));
          entry.issued = cycle;
          entry.nominal = cycle + rd_latency;
          entry.due = entry.nominal;
          if (late_reads.exists(int'(rd_issued))) entry.due += late_reads[int'(rd_issued)];
          entry.drop = in_list(drop_reads, int'(rd_issued)) ||
              (hang_returns_from >= 0 && int'(rd_issued) >= hang_returns_from);
          return_queue.push_back(entry);
          if (keep_log) begin
            event_entry.cycle = cycle;
            event_entry.bank  = int'(i_col_bank);
            event_entry.row   = bank_row[int'(i_col_bank)];
            event_entry.col   = int'(i_col_addr);
            event_entry.tag   = i_col_tag;
            event_entry.data  = entry.data;
            event_entry.par   = entry.par;
            event_entry.check = entry.check;
            event_entry.sev   = entry.sev;
            rd_log.push_back(event_entry);
            rd_log[$].reread = reread_in;
          end
          rd_issued++;
          reads++;
        end
      end

      // Row lane
      if (row_fire) begin
        int b;
        b = int'(i_row_bank);
        check_row();
        case (i_row_cmd)
          ROW_ACT: begin
            acts++;
            bank_open[b] = 1;
            bank_row[b] = int'(i_row_addr);
            t_act[b] = cycle;
            rcd_held[b] = effective(t_rcd);
            ras_held[b] = effective(t_ras);
            activate(b, int'(i_row_addr));
            if (last_prea >= 0 && pauses_expected && !any_valid) act_in_idle_window = 1;
          end
          ROW_PRE: begin
            pres++;
            bank_open[b] = 0;
            t_pre[b] = cycle;
            rp_held[b] = effective(t_rp);
          end
          ROW_PREA: begin
            preas++;
            prea_since_reset = 1;
            for (int k = 0; k < BANKS; k++) bank_open[k] = 0;
            t_prea_all = cycle;
            prea_rp_held = effective(t_rp);
            last_prea = cycle;
          end
          default: begin
            refs++;
            if (t_refi != 0 && started) check_refresh_progress();
            t_last_ref = cycle;
            rfc_held = effective(t_rfc);
            if (first_ref_of_test) first_ref = cycle;
            refresh_all();
            refresh_base = cycle;
            blocked_in_interval = 0;
            pause_in_interval = 0;
            refresh_overdue_flagged = 0;
            first_ref_of_test = 0;
          end
        endcase
        if (i_row_cmd != ROW_PREA) last_prea = -1;
      end else if (col_fire) last_prea = -1;

      // Ready for the next cycle
      begin
        bit row_ready;
        bit col_ready;
        row_ready = rng.chance(row_ready_percent);
        col_ready = rng.chance(col_ready_percent);
        if (col_fire && i_col_pair) begin
          if (break_pairs > 0) begin
            col_ready = 0;
            break_pairs--;
          end else col_ready = 1;
        end
        if (hang_row_from >= 0 && cycle + 1 >= hang_row_from) row_ready = 0;
        if (hang_col_from >= 0 && cycle + 1 >= hang_col_from) col_ready = 0;
        if (block_col_from >= 0 && cycle + 1 >= block_col_from) begin
          if (block_run_first < 0 && cycle >= block_col_from && i_col_valid && !o_col_ready)
            block_run_first = cycle;
          if (block_run_first < 0 || block_col_cycles < 0 ||
              cycle + 1 < block_run_first + block_col_cycles)
            col_ready = 0;
          else block_col_from = -1;
        end
        o_row_ready <= row_ready;
        o_col_ready <= col_ready;
      end

      // Return for the next cycle
      begin
        bit sent;
        int match;
        sent = 0;
        while (return_queue.size() > 0 && (return_queue[0].drop || return_queue[0].stale) &&
               return_queue[0].due <= cycle + 1) begin
          rd_return_t entry;
          entry = return_queue.pop_front();
          if (entry.stale) held_returns.push_back(entry);
          else dropped_returns++;
        end

        // A held return goes out as soon as a read of a later test with the same issue bits is
        // outstanding, ahead of that read's own return
        match = held_returns.size() > 0 ? stale_match(held_returns[0].tag) : -1;
        if (match >= 0 && (return_queue[match].due <= cycle + 1 || !(return_queue.size() > 0 &&
                                                                     return_queue[0].due <= cycle + 1))) begin
          rd_return_t  entry;
          port_event_t event_entry;
          entry = held_returns.pop_front();
          drive_return(entry);
          stale_returns++;
          stale_delivered_at = cycle + 1;
          stale_match_issued_at = return_queue[match].issued;
          if (keep_log) begin
            event_entry = '{
                cycle: cycle + 1,
                bank: -2,
                row: 0,
                col: 0,
                tag: entry.tag,
                data: entry.data,
                par: entry.par,
                check: entry.check,
                sev: entry.sev,
                reread: 0
            };
            return_log.push_back(event_entry);
          end
          sent = 1;
        end else if (return_queue.size() > 0 && return_queue[0].due <= cycle + 1) begin
          rd_return_t  entry;
          port_event_t event_entry;
          entry = return_queue.pop_front();
          drive_return(entry);
          returns++;
          if (cycle + 1 > entry.nominal) late_returns++;
          if (keep_log) begin
            event_entry = '{
                cycle: cycle + 1,
                bank: 0,
                row: 0,
                col: 0,
                tag: entry.tag,
                data: entry.data,
                par: entry.par,
                check: entry.check,
                sev: entry.sev,
                reread: 0
            };
            return_log.push_back(event_entry);
          end
          sent = 1;
        end else if (spurious_cycles.size() > 0 && spurious_cycles[0] <= cycle + 1) begin
          port_event_t event_entry;
          rd_return_t  entry;
          void'(spurious_cycles.pop_front());

          // A spurious return in a test with ECC on claims a correction, which must log nothing
          entry.data  = '1;
          entry.par   = byte_parity('1);
          entry.check = '1;
          entry.sev   = ecc_last ? SEV_CORRECTED : SEV_NONE;
          entry.cpar  = check_parity(entry.check, entry.sev);
          entry.tag   = spurious_stale ? previous_tag(rd_issued + 64) : current_tag(rd_issued + 64);
          drive_return(entry);
          spurious_returns++;
          if (keep_log) begin
            event_entry = '{
                cycle: cycle + 1,
                bank: -1,
                row: 0,
                col: 0,
                tag: entry.tag,
                data: '1,
                par: byte_parity('1),
                check: entry.check,
                sev: entry.sev,
                reread: 0
            };
            return_log.push_back(event_entry);
          end
          sent = 1;
        end
        if (!sent) o_rd_valid <= 0;
      end
    end
  end

endmodule
