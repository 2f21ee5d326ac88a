// Scheduler unit bench

module tb_sched;
  import aq_pkg::*;

  // Clock and DUT ports
  logic clk = 1'b0;
  logic rst_n;
  cfg_t cfg;
  logic start;
  logic abort;
  logic isolate;
  logic op_valid;
  logic op_ready;
  chan_op_t op;
  logic rd_issue_valid;
  rd_issue_t rd_issue;
  logic rd_room;
  logic reread_valid;
  logic reread_ready;
  reread_req_t reread;
  logic release_valid;
  word_addr_t release_addr;
  logic drained;
  logic stop;
  logic row_valid;
  logic row_ready;
  row_cmd_e row_cmd;
  logic [BANK_W-1:0] row_bank;
  logic [ROW_W-1:0] row_addr;
  logic col_valid;
  logic col_ready;
  col_cmd_e col_cmd;
  logic [BANK_W-1:0] col_bank;
  logic [COL_W-1:0] col_addr;
  logic [DATA_W-1:0] col_wdata;
  logic [ECC_K-1:0] col_wcheck;
  logic col_bypass;
  logic [PORT_TAG_W-1:0] col_tag;
  logic [GEN_W-1:0] tag_gen;
  logic col_pair;
  logic ended;
  logic aborted;
  logic blocked;
  logic pausing;
  logic broken_pair;
  logic reread_issued;

  always #5 clk = ~clk;

  // Step the tag generation at every start, as the channel does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_gen <= '0;
    end else if (start) begin
      tag_gen <= tag_gen + 1'b1;
    end
  end

  aq_sched dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_cfg           (cfg),
      .i_start         (start),
      .i_tag_gen       (tag_gen),
      .i_abort         (abort),
      .i_isolate       (isolate),
      .i_op_valid      (op_valid),
      .o_op_ready      (op_ready),
      .i_op            (op),
      .o_rd_issue_valid(rd_issue_valid),
      .o_rd_issue      (rd_issue),
      .i_rd_room       (rd_room),
      .i_reread_valid  (reread_valid),
      .o_reread_ready  (reread_ready),
      .i_reread        (reread),
      .i_release_valid (release_valid),
      .i_release_addr  (release_addr),
      .i_drained       (drained),
      .i_stop          (stop),
      .o_row_valid     (row_valid),
      .i_row_ready     (row_ready),
      .o_row_cmd       (row_cmd),
      .o_row_bank      (row_bank),
      .o_row_addr      (row_addr),
      .o_col_valid     (col_valid),
      .i_col_ready     (col_ready),
      .o_col_cmd       (col_cmd),
      .o_col_bank      (col_bank),
      .o_col_addr      (col_addr),
      .o_col_wdata     (col_wdata),
      .o_col_wcheck    (col_wcheck),
      .o_col_bypass    (col_bypass),
      .o_col_tag       (col_tag),
      .o_col_pair      (col_pair),
      .o_ended         (ended),
      .o_aborted       (aborted),
      .o_blocked       (blocked),
      .o_pausing       (pausing),
      .o_broken_pair   (broken_pair),
      .o_reread_issued (reread_issued)
  );

  // ---------------------------------------------------------------------------
  // Random numbers and program building
  // ---------------------------------------------------------------------------

  // Kept in a class so that the simulator builds each method once
  class bench_program;
    int unsigned rng_state;
    chan_op_t prog[$];
    logic [CW_W-1:0] gen_mem[longint];

    function int unsigned rand32();
      rng_state ^= rng_state << 13;
      rng_state ^= rng_state >> 17;
      rng_state ^= rng_state << 5;
      return rng_state;
    endfunction

    function int unsigned below(input int unsigned limit);
      return (limit == 0) ? 0 : rand32() % limit;
    endfunction

    function bit chance(input int unsigned percent);
      return below(100) < percent;
    endfunction

    function longint word_key(input logic [BANK_W-1:0] bank, input logic [ROW_W-1:0] row,
                              input logic [COL_W-1:0] col);
      return (longint'(bank) << 32) | (longint'(row) << 8) | longint'(col);
    endfunction

    // Codeword first found in a word, check bits included
    function logic [CW_W-1:0] initial_word(input longint key);
      return CW_W'({32'h7F4A_7C15 ^ 32'(key * 40503),
                    {2{32'h9E37_79B9 ^ 32'(key * 2654435761)}}});
    endfunction

    function void program_clear();
      prog.delete();
      gen_mem.delete();
    endfunction

    function chan_op_t make_access(input bit write, input int bank, input int row, input int col);
      chan_op_t item;
      longint   key;
      item = '0;
      key  = word_key(BANK_W'(bank), ROW_W'(row), COL_W'(col));
      if (!gen_mem.exists(key)) begin
        gen_mem[key] = initial_word(key);
      end
      item.kind = write ? OPK_WRITE : OPK_READ;
      item.bank = BANK_W'(bank);
      item.row = ROW_W'(row);
      item.col = COL_W'(col);
      item.compare = !write;
      item.reread_ok = !write;
      item.pattern = PAT_IDX_W'(prog.size());
      item.pc = PC_W'(prog.size());
      if (write) begin
        int unsigned word;
        word = rand32();
        item.data = CW_W'({32'(word * 2654435761) ^ 32'h85EB_CA6B, {DATA_W / 32{word}}});
        gen_mem[key] = item.data;
      end else begin
        item.data = gen_mem[key];
      end
      return item;
    endfunction

    function void add_access(input bit write, input int bank, input int row, input int col);
      prog.push_back(make_access(write, bank, row, col));
    endfunction

    // A read opening a pair with a write to the same word is never re-read
    function void add_pair(input bit first_write, input int bank, input int row, input int col,
                           input bit second_write, input int bank2, input int row2, input int col2,
                           input bit allow_reread);
      chan_op_t first;
      chan_op_t second;
      first = make_access(first_write, bank, row, col);
      first.pair_first = 1'b1;
      if (!first_write && second_write && bank == bank2 && row == row2 && col == col2) begin
        first.reread_ok = allow_reread;
      end
      second = make_access(second_write, bank2, row2, col2);
      prog.push_back(first);
      prog.push_back(second);
    endfunction

    function void add_pause(input longint unsigned length_m1);
      chan_op_t item;
      item = '0;
      item.kind = OPK_PAUSE;
      item.data = CW_W'(length_m1);
      prog.push_back(item);
    endfunction

    function void add_end();
      chan_op_t item;
      item = '0;
      item.kind = OPK_END;
      prog.push_back(item);
    endfunction

    function void build_random(input int count, input int banks, input int rows, input int cols,
                               input int pair_pct, input int pause_pct);
      int made;
      made = 0;
      while (made < count) begin
        int bank;
        int row;
        int col;
        bank = below(banks);
        row  = below(rows);
        col  = below(cols);
        if (chance(pause_pct)) begin
          add_pause(below(30));
          made++;
        end else if (chance(pair_pct)) begin
          int bank2;
          int row2;
          int col2;
          bank2 = below(banks);
          row2  = (bank2 == bank) ? row : below(rows);
          col2  = chance(50) ? col : below(cols);
          add_pair(chance(50), bank, row, col, chance(50), bank2, row2, col2, 1'b0);
          made += 2;
        end else begin
          add_access(chance(45), bank, row, col);
          made++;
        end
      end
      add_end();
    endfunction

    // Tiled Type-1 sweep: initial write and read, then 160 patterns of one class written
    // and every word read, bank loop inside the row loop
    function void build_type1(input int patterns);
      for (int pass = 0; pass < 2 + 2 * patterns; pass++) begin
        bit write;
        int cls;
        write = (pass == 0) || ((pass >= 2) && (pass % 2 == 0));
        cls   = (pass / 2 - 1) % 5;
        for (int row = 0; row < 32; row++) begin
          for (int bank = 0; bank < 2; bank++) begin
            for (int col = 0; col < 64; col++) begin
              if ((pass < 2) || !write || (((col + 2 * row) % 5) == cls)) begin
                add_access(write, bank, row, col);
              end
            end
          end
        end
      end
      add_end();
    endfunction

    // Two rows of 16 accesses each side of one pause
    function void build_paused(input longint unsigned length_m1);
      for (int i = 0; i < 16; i++) add_access(i % 2, i % 2, 1, i);
      add_pause(length_m1);
      for (int i = 0; i < 16; i++) add_access(i % 2, i % 2, 2, i);
      add_end();
    endfunction

  endclass

  bench_program pb = new;

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------

  typedef struct {
    rd_issue_t info;
    logic [CW_W-1:0] data;
    logic [CW_W-1:0] stored;
    longint due;
  } flight_t;

  typedef struct {
    word_addr_t addr;
    logic [CW_W-1:0] expected;
    logic [PAT_IDX_W-1:0] pattern;
    logic [PC_W-1:0] pc;
    logic [CW_W-1:0] stored;
    int to_request;
    int to_return;
  } class_t;

  typedef struct {
    word_addr_t addr;
    longint due;
  } release_t;

  // Test knobs
  int row_ready_pct;
  int col_ready_pct;
  int op_valid_pct;
  int fail_pct;
  int capacity;
  int ana_used;
  int cmp_pipe;
  longint cycle_limit;

  // Program
  int prog_fed;
  int feed_limit;
  longint last_accept;
  int prog_next;

  // Array
  logic [CW_W-1:0] array_mem[longint];
  flight_t flight[$];
  longint cmp_done[$];

  // Comparator stand-in
  int reserved;
  class_t classes[$];
  release_t releases[$];
  int unsigned tag_count;
  int compared;
  int issued_reads;
  int fails_seen;
  int rereads_seen;

  // Checker
  longint cycle;
  longint since_act[BANKS];
  longint since_pre[BANKS];
  longint since_wr[BANKS];
  bit bank_open[BANKS];
  logic [ROW_W-1:0] bank_row[BANKS];
  longint since_prea;
  longint since_ref;
  longint since_any;
  string last_hs_kind;
  int last_wr_bank;
  bit first_pending;
  int gap_checks;
  longint need_rcd[BANKS];
  longint need_ras[BANKS];
  longint need_rp[BANKS];
  longint need_wr[BANKS];
  longint need_prea_rp;
  longint need_rfc;
  bit port_unknown;
  bit start_prea_due;
  bit end_seen;
  bit prev_isolate;
  longint last_ref;
  longint blocked_since_ref;
  bit pause_since_ref;
  bit pair_pending;
  bit prev_row_hold;
  bit prev_col_hold;
  row_cmd_e prev_row_cmd;
  logic [BANK_W-1:0] prev_row_bank;
  logic [ROW_W-1:0] prev_row_addr;
  col_cmd_e prev_col_cmd;
  logic [BANK_W-1:0] prev_col_bank;
  logic [COL_W-1:0] prev_col_addr;
  logic [DATA_W-1:0] prev_col_wdata;
  logic [ECC_K-1:0] prev_col_wcheck;
  logic prev_col_bypass;
  logic prev_col_pair;
  logic [PORT_TAG_W-1:0] prev_col_tag;
  bit prev_pausing;
  bit prev_blocked;
  bit prev_rd_room;
  bit ana_ok;
  bit prev_ana_ok;
  bit prev_in_reset;
  bit pause_cut;
  longint pause_len;
  longint pause_expect;
  bit pause_prea_prev;
  bit refresh_owed_check;
  bit refresh_prea_seen;
  int refs_seen;
  int broken_seen;
  int mode_writes[2];
  int mode_reads[2];
  int mode_rereads[2];
  int col_cmds;
  longint first_col;
  longint last_col;
  int row_hs_in_pair;
  bit checking_refresh;

  int errors;
  int passed;
  int failed;
  string test_name;

  function automatic void error(input string message);
    errors++;
    if (errors <= 10) begin
      $display("  ERROR [%s] cycle %0d: %s", test_name, cycle, message);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle drive and check
  // ---------------------------------------------------------------------------

  function automatic longint refresh_bound();
    longint base;
    base = (longint'(cfg.timing.t_refi) > longint'(cfg.timing.t_rfc)) ?
        longint'(cfg.timing.t_refi) : longint'(cfg.timing.t_rfc);
    return base + cfg.timing.t_ras + cfg.timing.t_wr + cfg.timing.t_rp + 8;
  endfunction

  function automatic void drive_inputs();
    op_valid = (prog_fed < pb.prog.size()) && (prog_fed < feed_limit) && pb.chance(op_valid_pct);
    op = (prog_fed < pb.prog.size()) ? pb.prog[prog_fed] : '0;
    row_ready = pb.chance(row_ready_pct);
    col_ready = pb.chance(col_ready_pct);
    drained   = (reserved == 0) && (classes.size() == 0) && (releases.size() == 0) &&
                (flight.size() == 0);

    reread_valid = 1'b0;
    reread = '0;
    if (classes.size() != 0 && classes[0].to_request > 0) begin
      reread_valid = 1'b1;
      reread.bank = classes[0].addr.bank;
      reread.row = classes[0].addr.row;
      reread.col = classes[0].addr.col;
      reread.expected = classes[0].expected;
      reread.pattern = classes[0].pattern;
      reread.pc = classes[0].pc;
    end

    // The analyzer's entries take the margin of two, and a waiting re-read needs none
    ana_ok  = (ana_used < 0) || (ana_used + 2 <= OUTSTANDING);
    rd_room = ((capacity - reserved) >= 2) && (ana_ok || reread_valid);

    release_valid = 1'b0;
    release_addr  = '0;
    if (releases.size() != 0 && releases[0].due <= cycle) begin
      release_valid = 1'b1;
      release_addr  = releases[0].addr;
    end
  endfunction

  function automatic void check_reset_quiet();
    if (row_valid || col_valid || op_ready || rd_issue_valid || reread_ready || ended ||
        aborted || pausing || broken_pair || reread_issued) begin
      error("output active during reset");
    end
  endfunction

  // Largest timing value of the test, with 0 taken as 1
  function automatic longint start_need();
    longint need;
    need = 1;
    if (longint'(cfg.timing.t_rcd) > need) need = longint'(cfg.timing.t_rcd);
    if (longint'(cfg.timing.t_rp) > need) need = longint'(cfg.timing.t_rp);
    if (longint'(cfg.timing.t_ras) > need) need = longint'(cfg.timing.t_ras);
    if (longint'(cfg.timing.t_wr) > need) need = longint'(cfg.timing.t_wr);
    if (longint'(cfg.timing.t_rfc) > need) need = longint'(cfg.timing.t_rfc);
    return need;
  endfunction

  // Check the distances of one bank to a precharge, then close it
  function automatic void precharge(input int b, input string command);
    if (since_act[b] < need_ras[b]) error({"ACT to ", command, " below tRAS"});
    if (since_wr[b] < need_wr[b]) error({"WR to ", command, " below tWR"});
    if (since_act[b] < longint'(cfg.timing.t_ras))
      error({"ACT to ", command, " below the new tRAS"});
    if (since_wr[b] < longint'(cfg.timing.t_wr)) error({"WR to ", command, " below the new tWR"});
    bank_open[b] = 1'b0;
    since_pre[b] = 0;
    need_rp[b]   = longint'(cfg.timing.t_rp);
  endfunction

  // Handshake rules, counted from handshakes
  // Each distance is checked against the value in force at its second
  // handshake and, within the scheduler's own timers, against the value
  // programmed at its first, which differ only across a start with new timing.
  function automatic void check_row_hs();
    int b;
    b = int'(row_bank);
    if (pausing) error("row command during a pause");
    if (ended || aborted || end_seen) error("row command after the end of the test");
    if (since_ref < need_rfc) error("REF to row command below tRFC");
    if (since_ref < longint'(cfg.timing.t_rfc)) error("REF to row command below the new tRFC");
    if (start_prea_due && row_cmd != ROW_PREA) begin
      error($sformatf("test began with %s, not PREA, with a bank open or unknown", row_cmd.name()));
    end
    case (row_cmd)
      ROW_ACT: begin
        if (bank_open[b]) error($sformatf("ACT to open bank %0d", b));
        if (port_unknown) error("ACT with the bank state unknown after reset");
        if (since_pre[b] < need_rp[b]) error("PRE to ACT below tRP");
        if (since_pre[b] < longint'(cfg.timing.t_rp)) error("PRE to ACT below the new tRP");
        if (refresh_owed_check) error("ACT before the refresh owed after a pause");
        bank_open[b] = 1'b1;
        bank_row[b]  = row_addr;
        since_act[b] = 0;
        need_rcd[b]  = longint'(cfg.timing.t_rcd);
        need_ras[b]  = longint'(cfg.timing.t_ras);
      end
      ROW_PRE: precharge(b, "PRE");
      ROW_PREA: begin
        for (int i = 0; i < BANKS; i++) precharge(i, "PREA");
        since_prea = 0;
        need_prea_rp = longint'(cfg.timing.t_rp);
        port_unknown = 1'b0;
        start_prea_due = 1'b0;
        if (refresh_owed_check) refresh_prea_seen = 1'b1;
      end
      ROW_REF: begin
        for (int i = 0; i < BANKS; i++) begin
          if (bank_open[i]) error("REF with an open bank");
        end
        if (since_prea < need_prea_rp) error("PREA to REF below tRP");
        if (since_prea < longint'(cfg.timing.t_rp)) error("PREA to REF below the new tRP");
        if (cfg.timing.t_refi == 0) error("REF with refresh disabled");
        if (!pause_since_ref) begin
          if (cycle - last_ref < longint'(cfg.timing.t_refi)) error("REF before tREFI");
          if (cycle - last_ref > refresh_bound() + blocked_since_ref) begin
            error($sformatf("REF late by %0d", cycle - last_ref - refresh_bound()));
          end
        end
        if (refresh_owed_check && !refresh_prea_seen) error("owed REF without its PREA");
        refresh_owed_check = 1'b0;
        refresh_prea_seen = 1'b0;
        last_ref = cycle;
        blocked_since_ref = 0;
        pause_since_ref = 1'b0;
        since_ref = 0;
        need_rfc = longint'(cfg.timing.t_rfc);
        refs_seen++;
      end
      default: error("unknown row command");
    endcase
  endfunction

  // A test ends with every bank precharged, tRP after the closing PREA and
  // tRFC after the last REF
  function automatic void check_closed();
    end_seen = 1'b1;
    if (ended && aborted) error("o_ended and o_aborted together");
    for (int i = 0; i < BANKS; i++) begin
      if (bank_open[i]) error($sformatf("test ended with bank %0d open", i));
      if (since_pre[i] < need_rp[i]) error("test ended within tRP of a precharge");
    end
    if (since_ref < need_rfc) error("test ended within tRFC of a REF");
    if (row_valid || col_valid) error("test ended with a command presented");
  endfunction

  function automatic void issue_to_array(input bit is_reread);
    flight_t item;
    longint  key;
    item.info = rd_issue;
    key = pb.word_key(col_bank, bank_row[int'(col_bank)], col_addr);
    if (!array_mem.exists(key)) array_mem[key] = pb.initial_word(key);
    item.stored = array_mem[key];
    item.data   = array_mem[key];
    if (rd_issue.compare && pb.chance(fail_pct)) begin
      int unsigned flip;
      flip = issued_reads % CW_W;
      item.data[flip] = ~item.data[flip];
    end
    item.due = cycle + longint'(cfg.rd_latency);
    flight.push_back(item);
    reserved++;
    if (reserved > capacity) error("read issued without reserved room");
    if (col_tag != {tag_gen, TAG_W'(tag_count)}) error("tag out of sequence");
    if (rd_issue.tag != col_tag[TAG_W-1:0]) error("issue tag differs from the column tag");
    tag_count++;
    issued_reads++;

    // A re-read must see the word exactly as its failing read saw it
    if (is_reread) begin
      if (classes.size() == 0) begin
        error("re-read with no word being classed");
      end else if (item.stored != classes[0].stored) begin
        error("re-read sees a write made after the failing read");
      end
    end
  endfunction

  function automatic void check_col_hs();
    int b;
    bit is_reread;
    b = int'(col_bank);
    is_reread = reread_ready;
    if (pausing) error("column command during a pause");
    if (ended || aborted || end_seen) error("column command after the end of the test");
    if (start_prea_due) error("column command before the PREA that begins the test");
    if (!bank_open[b]) error($sformatf("column command to closed bank %0d", b));
    if (since_act[b] < need_rcd[b]) error("ACT to column below tRCD");
    if (since_ref < need_rfc) error("REF to column below tRFC");
    if (since_act[b] < longint'(cfg.timing.t_rcd)) error("ACT to column below the new tRCD");
    if (since_ref < longint'(cfg.timing.t_rfc)) error("REF to column below the new tRFC");
    if (refresh_owed_check) error("column command before the refresh owed after a pause");
    if (rd_issue_valid != (col_cmd == COL_RD)) error("o_rd_issue_valid differs from RD handshake");
    if (col_bypass != !cfg.ecc_on) begin
      error($sformatf(
            "%s with o_col_bypass %0d and ECC mode %0d", col_cmd.name(), col_bypass, cfg.ecc_on));
    end
    if (col_cmd == COL_RD && {col_wcheck, col_wdata} != rd_issue.expected) begin
      error("RD does not carry its expected codeword on the write lines");
    end
    if (is_reread) begin
      if (!reread_valid) error("re-read accepted with no request");
      if (col_cmd != COL_RD || col_bank != reread.bank || col_addr != reread.col ||
          bank_row[b] != reread.row) begin
        error("re-read to the wrong word");
      end
      if (!rd_issue.reread) error("re-read not flagged");
      if (pair_pending) error("re-read inside a pair");
      if (rd_issue.expected != reread.expected) error("re-read expected codeword wrong");
      mode_rereads[col_bypass]++;
      issue_to_array(1'b1);
      classes[0].to_request--;
      rereads_seen++;
      if (classes[0].to_request == 0) begin
        release_t item;
        item.addr = classes[0].addr;
        item.due  = cycle + 1 + pb.below(3);
        releases.push_back(item);
      end
    end else begin
      chan_op_t want;
      while (prog_next < pb.prog.size() && !(pb.prog[prog_next].kind inside {OPK_READ, OPK_WRITE})) begin
        error("column command while a pause or the end marker is due");
        prog_next++;
      end
      if (prog_next >= pb.prog.size()) begin
        error("column command beyond the program");
        return;
      end
      want = pb.prog[prog_next];
      prog_next++;
      if (col_cmd != ((want.kind == OPK_WRITE) ? COL_WR : COL_RD) || col_bank != want.bank ||
          col_addr != want.col || bank_row[b] != want.row) begin
        error($sformatf(
              "column command out of order: got %s b%0d c%0d, want %s b%0d r%0d c%0d",
              col_cmd.name(),
              col_bank,
              col_addr,
              want.kind.name(),
              want.bank,
              want.row,
              want.col
              ));
      end
      if (col_pair != (want.pair_first && prog_next < pb.prog.size() &&
                       (pb.prog[prog_next].kind inside {OPK_READ, OPK_WRITE}))) begin
        error("pair flag wrong");
      end
      if (col_cmd == COL_WR) begin
        if (col_wdata != want.data[DATA_W-1:0]) error("write data wrong");
        if (col_wcheck != want.data[CW_W-1:DATA_W]) begin
          error($sformatf("write check bits %h, want %h", col_wcheck, want.data[CW_W-1:DATA_W]));
        end
        array_mem[pb.word_key(col_bank, bank_row[b], col_addr)] = {col_wcheck, col_wdata};
        mode_writes[col_bypass]++;
        last_wr_bank = b;
        since_wr[b] = 0;
        need_wr[b]  = longint'(cfg.timing.t_wr);
      end else begin
        if (rd_issue.reread) error("original read flagged as re-read");
        if (rd_issue.expected != want.data || rd_issue.row != want.row ||
            rd_issue.compare != want.compare || rd_issue.reread_ok != want.reread_ok) begin
          error("read issue record wrong");
        end
        issue_to_array(1'b0);
        mode_reads[col_bypass]++;
      end
    end
    col_cmds++;
    if (first_col < 0) first_col = cycle;
    last_col = cycle;
  endfunction

  // Array returns, compare and classing
  function automatic void comparator_step();
    while (cmp_done.size() != 0 && cmp_done[0] <= cycle) begin
      void'(cmp_done.pop_front());
      reserved--;
    end

    if (flight.size() != 0 && flight[0].due <= cycle) begin
      flight_t item;
      bit failing;
      item = flight.pop_front();
      compared++;
      cmp_done.push_back(cycle + cmp_pipe);
      failing = item.info.compare && (item.data != item.info.expected);
      if (item.info.reread) begin
        if (classes.size() == 0) begin
          error("re-read result with no word being classed");
        end else begin
          classes[0].to_return--;
          if (classes[0].to_return == 0) void'(classes.pop_front());
        end
      end else begin
        word_addr_t addr;
        addr.bank = item.info.bank;
        addr.row  = item.info.row;
        addr.col  = item.info.col;
        if (failing) fails_seen++;
        if (failing && item.info.reread_ok && cfg.reread != 0) begin
          class_t entry;
          entry.addr = addr;
          entry.expected = item.info.expected;
          entry.pattern = item.info.pattern;
          entry.pc = item.info.pc;
          entry.stored = item.stored;
          entry.to_request = int'(cfg.reread);
          entry.to_return = int'(cfg.reread);
          classes.push_back(entry);
        end else begin
          release_t rel;
          rel.addr = addr;
          rel.due  = cycle + pb.below(3);
          releases.push_back(rel);
        end
      end
    end
  endfunction

  function automatic void observe();
    bit row_hs;
    bit col_hs;

    row_hs = row_valid && row_ready;
    col_hs = col_valid && col_ready;

    // Stream rules
    if (blocked != prev_blocked) error("o_blocked does not follow the port a cycle later");
    if (prev_row_hold && !start && !prev_isolate) begin
      if (!row_valid || row_cmd != prev_row_cmd ||
          ((row_cmd == ROW_ACT || row_cmd == ROW_PRE) && row_bank != prev_row_bank) ||
          (row_cmd == ROW_ACT && row_addr != prev_row_addr)) begin
        error("row command changed before it was accepted");
      end
    end
    if (prev_col_hold && !start && !prev_isolate) begin
      if (!col_valid || col_cmd != prev_col_cmd || col_bank != prev_col_bank ||
          col_addr != prev_col_addr || col_pair != prev_col_pair || col_tag != prev_col_tag ||
          col_bypass != prev_col_bypass || (col_cmd == COL_WR &&
          (col_wdata != prev_col_wdata || col_wcheck != prev_col_wcheck))) begin
        error("column command changed before it was accepted");
      end
    end
    if (col_valid && col_cmd == COL_RD && !prev_col_hold && !pair_pending && !prev_rd_room) begin
      error("RD presented without room in the cycle before");
    end
    if (col_valid && col_cmd == COL_RD && !prev_col_hold && !pair_pending && !rd_issue.reread &&
        !prev_ana_ok) begin
      error("original read took the credit kept for re-reads");
    end
    if (row_hs && col_hs) begin
      if (row_cmd == ROW_PREA || row_cmd == ROW_REF) error("PREA or REF with a column command");
      else if (row_bank == col_bank) error("both lanes on one bank");
    end
    if (pausing && (row_valid || col_valid)) error("command presented during a pause");
    if ((ended || aborted) && !end_seen && !start) check_closed();
    if ((ended || aborted) && (row_valid || col_valid)) error("command presented after the end");

    // Pair partner in the next cycle
    if (pair_pending) begin
      if (row_hs) error("row command inside a pair");
      if (!col_valid && !stop && !isolate) error("pair partner not presented");
      if (broken_pair != (row_hs_in_pair == 0 && col_valid && !col_ready))
        error("broken pair flag wrong");
      if (broken_pair) broken_seen++;
      row_hs_in_pair++;
    end else if (broken_pair) begin
      error("broken pair outside a pair");
    end

    // First command of the test against the start gap
    if ((row_hs || col_hs) && first_pending) begin
      if (since_any < start_need()) begin
        error($sformatf("first command %0d cycles after the last handshake, want %0d", since_any,
                        start_need()));
      end
      first_pending = 1'b0;
      gap_checks++;
    end
    if (row_hs || col_hs) since_any = 0;
    if (col_hs) last_hs_kind = "column";
    if (row_hs) last_hs_kind = row_cmd.name();

    if (row_hs) check_row_hs();
    if (col_hs) begin
      bit opens_pair;
      opens_pair = col_pair;
      check_col_hs();
      if (pair_pending) begin
        pair_pending = 1'b0;
      end else if (opens_pair) begin
        pair_pending   = 1'b1;
        row_hs_in_pair = 0;
      end
    end
    if (reread_issued != (col_hs && reread_ready)) error("o_reread_issued wrong");

    // Pause length and its drain
    if (pausing && !prev_pausing) begin
      if (!pause_prea_prev) error("pause without a PREA just before it");
      if (prog_next >= pb.prog.size() || pb.prog[prog_next].kind != OPK_PAUSE) begin
        error("pause while operations are still due");
      end else begin
        pause_expect = longint'(pb.prog[prog_next].data[31:0]) + 1;
      end
      if (reserved != 0 || flight.size() != 0 || classes.size() != 0) error("pause before drain");
      pause_len = 0;
      pause_since_ref = 1'b1;
    end
    if (pausing) pause_len++;
    if (!pausing && prev_pausing) begin
      if (pause_len != pause_expect && !pause_cut) begin
        error($sformatf("pause lasted %0d cycles, want %0d", pause_len, pause_expect));
      end
      prog_next++;
      if (cfg.timing.t_refi != 0 && cycle - last_ref >= longint'(cfg.timing.t_refi)) begin
        refresh_owed_check = 1'b1;
        refresh_prea_seen  = 1'b0;
      end
    end
    pause_prea_prev = row_hs && row_cmd == ROW_PREA;

    // Refresh must not be overdue
    if (checking_refresh && cfg.timing.t_refi != 0 && !pause_since_ref && !ended && !aborted &&
        !stop && !isolate && (cycle - last_ref > refresh_bound() + blocked_since_ref + 1)) begin
      error($sformatf("refresh overdue, %0d cycles from %0d with a bound of %0d",
                      cycle - last_ref, last_ref, refresh_bound() + blocked_since_ref));
      last_ref = cycle;
    end
    if ((row_valid && !row_ready) || (col_valid && !col_ready)) blocked_since_ref++;

    // Keep what was presented
    prev_row_hold  = row_valid && !row_ready;
    prev_col_hold  = col_valid && !col_ready;
    prev_row_cmd   = row_cmd;
    prev_row_bank  = row_bank;
    prev_row_addr  = row_addr;
    prev_col_cmd   = col_cmd;
    prev_col_bank  = col_bank;
    prev_col_addr  = col_addr;
    prev_col_wdata = col_wdata;
    prev_col_wcheck = col_wcheck;
    prev_col_bypass = col_bypass;
    prev_col_pair  = col_pair;
    prev_col_tag   = col_tag;
    prev_pausing   = pausing;
    prev_blocked   = !start && ((row_valid && !row_ready) || (col_valid && !col_ready));
    prev_rd_room   = rd_room;
    prev_ana_ok    = ana_ok;
    if (prev_isolate && (row_valid || col_valid)) error("command presented after the isolation");
    prev_isolate   = isolate;

    // Inputs consumed
    if (op_valid && op_ready) begin
      prog_fed++;
      last_accept = cycle;
    end
    if (release_valid) void'(releases.pop_front());
    comparator_step();

    // Clocks of the timing rules
    for (int i = 0; i < BANKS; i++) begin
      since_act[i]++;
      since_pre[i]++;
      since_wr[i]++;
    end
    since_prea++;
    since_ref++;
    since_any++;
  endfunction

  // The array's own clocks run on through an engine reset
  function automatic void age_port_clocks();
    for (int i = 0; i < BANKS; i++) begin
      since_act[i]++;
      since_pre[i]++;
      since_wr[i]++;
    end
    since_prea++;
    since_ref++;
  endfunction

  // ---------------------------------------------------------------------------
  // Test runner
  // ---------------------------------------------------------------------------

  function automatic void bench_reset_state();
    flight.delete();
    cmp_done.delete();
    classes.delete();
    releases.delete();
    array_mem.delete();
    reserved = 0;
    tag_count = 0;
    compared = 0;
    issued_reads = 0;
    fails_seen = 0;
    rereads_seen = 0;
    end_seen = 1'b0;
    blocked_since_ref = 0;
    pause_since_ref = 1'b0;
    pair_pending = 1'b0;
    prev_blocked = 1'b0;
    prev_rd_room = 1'b0;
    prev_ana_ok = 1'b1;
    prev_row_hold = 1'b0;
    prev_col_hold = 1'b0;
    prev_pausing = 1'b0;
    pause_cut = 1'b0;
    pause_prea_prev = 1'b0;
    refresh_owed_check = 1'b0;
    refresh_prea_seen = 1'b0;
    refs_seen = 0;
    broken_seen = 0;
    mode_writes = '{0, 0};
    mode_reads = '{0, 0};
    mode_rereads = '{0, 0};
    col_cmds = 0;
    first_col = -1;
    last_col = -1;
    prog_fed = 0;
    feed_limit = 1 << 30;
    last_accept = -1;
    prog_next = 0;
    checking_refresh = 1'b1;
    last_ref = cycle;
  endfunction

  // The port state follows the handshakes across tests and is unknown after
  // reset. The distances run on through a reset and are checked against the
  // values of the next test only, because the scheduler's timers restart.
  function automatic void port_reset_state();
    for (int i = 0; i < BANKS; i++) begin
      bank_open[i] = 1'b0;
      need_rcd[i]  = 0;
      need_ras[i]  = 0;
      need_rp[i]   = 0;
      need_wr[i]   = 0;
    end
    need_prea_rp = 0;
    need_rfc = 0;
    port_unknown = 1'b1;
    start_prea_due = 1'b0;
    since_any = 0;
    first_pending = 1'b0;
  endfunction

  function automatic void port_clocks_init();
    for (int i = 0; i < BANKS; i++) begin
      since_act[i] = 1 << 20;
      since_pre[i] = 1 << 20;
      since_wr[i]  = 1 << 20;
    end
    since_prea = 1 << 20;
    since_ref  = 1 << 20;
  endfunction

  // Expect a PREA first when a bank may be open at the start
  function automatic void note_start();
    bit any_open;
    any_open = 1'b0;
    for (int i = 0; i < BANKS; i++) any_open |= bank_open[i];
    start_prea_due = any_open || port_unknown;
    end_seen = 1'b0;
    first_pending = 1'b1;
  endfunction

  // One process drives and checks every cycle, so the checks are built once
  always @(negedge clk) begin
    drive_inputs();
    #1;
    // The lane registers clear at the first clock edge in reset
    if (!rst_n) begin
      if (prev_in_reset) check_reset_quiet();
      prev_blocked = 1'b0;
      port_reset_state();
      age_port_clocks();
    end else begin
      if (start) note_start();
      observe();
    end
    prev_in_reset = !rst_n;
    cycle++;
  end

  task automatic tick();
    @(negedge clk);
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) tick();
    rst_n = 1'b1;
  endtask

  // Clear the bench state and pulse the start of a new test
  task automatic start_test(input string name, input int ops_allowed = 1 << 30);
    test_name = name;
    errors = 0;
    bench_reset_state();
    feed_limit = ops_allowed;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  // Run until the scheduler reports aborted or the limit passes
  task automatic wait_aborted(input int limit);
    int waited;
    waited = 0;
    while (!aborted && waited < limit) begin
      tick();
      waited++;
    end
  endtask

  // Start the loaded program and run it to its end
  task automatic run_program(input string name);
    start_test(name);
    last_ref = cycle - 1;
    begin
      longint begin_cycle;
      begin_cycle = cycle;
      while (!ended && (cycle - begin_cycle < cycle_limit)) begin
        tick();
      end
      if (!ended) error($sformatf("no end after %0d cycles", cycle_limit));
    end
    repeat (3) tick();
    if (prog_next != pb.prog.size() - 1)
      error($sformatf("%0d operations not issued", pb.prog.size() - 1 - prog_next));
    if (compared != issued_reads) error("a read was not compared");
    if (releases.size() != 0 || classes.size() != 0) error("classing left unfinished");
  endtask

  function automatic void report(input string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s (%0d column commands, %0d refreshes, %0d re-reads, %0d broken pairs)",
               name, col_cmds, refs_seen, rereads_seen, broken_seen);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
  endfunction

  function automatic void default_cfg();
    cfg = '0;
    cfg.timing.t_rcd = 2;
    cfg.timing.t_rp = 2;
    cfg.timing.t_ras = 4;
    cfg.timing.t_wr = 2;
    cfg.timing.t_rfc = 8;
    cfg.timing.t_refi = 0;
    cfg.rd_latency = 8;
    cfg.reread = 0;
    row_ready_pct = 100;
    col_ready_pct = 100;
    op_valid_pct = 100;
    fail_pct = 0;
    capacity = OUTSTANDING;
    ana_used = -1;
    cmp_pipe = 4;
    cycle_limit = 200000;
  endfunction

  function automatic void random_cfg();
    default_cfg();
    cfg.timing.t_rcd  = T_SHORT_W'(pb.below(pb.chance(20) ? 64 : 6));
    cfg.timing.t_rp   = T_SHORT_W'(pb.below(pb.chance(20) ? 64 : 6));
    cfg.timing.t_ras  = T_SHORT_W'(pb.below(pb.chance(20) ? 64 : 10));
    cfg.timing.t_wr   = T_SHORT_W'(pb.below(pb.chance(20) ? 64 : 6));
    cfg.timing.t_rfc  = T_RFC_W'(pb.below(pb.chance(20) ? 300 : 20));
    cfg.timing.t_refi = pb.chance(30) ? '0 : T_REFI_W'(40 + pb.below(400));

    // Keep refresh from taking most of the cycles
    if (cfg.timing.t_refi != 0) begin
      cfg.timing.t_refi += 4 * (cfg.timing.t_rfc + cfg.timing.t_rp + cfg.timing.t_ras + cfg.timing.t_wr);
    end
    cfg.rd_latency = LAT_W'(1 + pb.below(63));
    cfg.reread = pb.chance(50) ? '0 : REREAD_W'(1 + pb.below(4));
    row_ready_pct = pb.chance(30) ? 100 : 40 + pb.below(60);
    col_ready_pct = pb.chance(30) ? 100 : 40 + pb.below(60);
    op_valid_pct = pb.chance(30) ? 100 : 50 + pb.below(50);
    fail_pct = (cfg.reread != 0) ? 10 + pb.below(30) : 0;
    capacity = pb.chance(50) ? OUTSTANDING : 3 + pb.below(8);
    cmp_pipe = 1 + pb.below(4);
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_random(input int seed);
    string name;
    pb.rng_state = 32'h1234_5678 ^ (seed * 32'h9E37_79B9);
    name = $sformatf("random seed %0d", seed);
    random_cfg();
    cfg.ecc_on = 1'(seed / 2);
    pb.program_clear();
    pb.build_random(1500, (seed % 2 == 0) ? 2 : BANKS, 4, 6, 12, 2);
    $display(
        "run: %s: tRCD %0d tRP %0d tRAS %0d tWR %0d tRFC %0d tREFI %0d latency %0d re-reads %0d",
        name, cfg.timing.t_rcd, cfg.timing.t_rp, cfg.timing.t_ras, cfg.timing.t_wr,
        cfg.timing.t_rfc, cfg.timing.t_refi, cfg.rd_latency, cfg.reread);
    $display("run: %s: ECC mode %0d", name, cfg.ecc_on);
    run_program(name);
    report(name);
  endtask

  // End a random program early by an abort, a stop or an isolation at a random cycle, in a
  // random configuration, then run a new random program and configuration to its end
  task automatic test_end_soak(input int seed);
    string name;
    string kind;
    int how;
    int run_for;
    pb.rng_state = 32'h5A5A_0001 ^ (seed * 32'h9E37_79B9);
    random_cfg();
    cfg.ecc_on = 1'(seed / 2);
    how = pb.below(3);
    kind = (how == 0) ? "abort" : (how == 1) ? "stop" : "isolation";
    pb.program_clear();
    pb.build_random(600, (seed % 2 == 0) ? 2 : BANKS, 4, 6, 12, 3);
    name = $sformatf("%s soak seed %0d", kind, seed);
    $display("run: %s: tRCD %0d tRP %0d tRAS %0d tWR %0d tRFC %0d tREFI %0d re-reads %0d",
             name, cfg.timing.t_rcd, cfg.timing.t_rp, cfg.timing.t_ras, cfg.timing.t_wr,
             cfg.timing.t_rfc, cfg.timing.t_refi, cfg.reread);
    start_test(name);
    last_ref = cycle - 1;
    run_for = 10 + pb.below(1500);
    for (int i = 0; i < run_for && !ended; i++) tick();
    if (!ended) begin
      // An abort ends a pause at once
      pause_cut = 1'b1;
      if (how == 0) begin
        abort = 1'b1;
        tick();
        abort = 1'b0;
        wait_aborted(300000);
        if (!aborted && !ended) error("no end after the abort");
        if (aborted && !drained) error("aborted before the drain");
      end else if (how == 1) begin
        stop = 1'b1;
        tick();
        for (int i = 0; i < 2000 && !aborted; i++) tick();
        if (!aborted && !ended) error("no end after the stop");
        stop = 1'b0;
      end else begin
        isolate = 1'b1;
        tick();
        #2;
        if (row_valid || col_valid) error("command still presented a cycle after the isolation");
        repeat (10) tick();
        if (ended || aborted) error("isolated scheduler reported an end");
        isolate = 1'b0;
      end
      repeat (2) tick();
      if (row_valid || col_valid) error("command presented after the end");
    end
    report(name);

    pb.rng_state = 32'hA5A5_0001 ^ (seed * 32'h9E37_79B9);
    random_cfg();
    pb.program_clear();
    pb.build_random(400, (seed % 2 == 0) ? BANKS : 2, 4, 6, 12, 3);
    name = $sformatf("run after the %s soak seed %0d", kind, seed);
    run_program(name);
    report(name);
  endtask

  task automatic test_refresh_cadence();
    pb.rng_state = 32'hC0FF_EE01;
    default_cfg();
    cfg.timing.t_refi = 120;
    cfg.timing.t_rfc  = 20;
    cfg.timing.t_ras  = 9;
    pb.program_clear();
    pb.build_random(4000, 2, 8, 16, 5, 0);
    run_program("refresh cadence");
    if (refs_seen < 20) error($sformatf("only %0d refreshes", refs_seen));
    report("refresh cadence");
  endtask

  task automatic test_refresh_wrap();
    pb.rng_state = 32'hC0FF_EE02;
    default_cfg();
    cfg.timing.t_refi = 32'h0001_0003;
    pb.program_clear();
    for (int i = 0; i < 70000; i++) begin
      pb.add_access(i % 3 == 0, i % 2, (i / 64) % 4, i % 64);
    end
    pb.add_end();
    cycle_limit = 400000;
    run_program("refresh timer across its low-half wrap");
    if (refs_seen == 0) error("no refresh");
    report("refresh timer across its low-half wrap");
  endtask

  task automatic test_pause(input longint unsigned length_m1, input bit with_refresh);
    string name;
    pb.rng_state = 32'hABCD_0000 ^ 32'(length_m1);
    name = $sformatf("pause of %0d cycles", length_m1 + 1);
    if (with_refresh) name = {name, " with refresh owed"};
    default_cfg();
    if (with_refresh) cfg.timing.t_refi = 200;
    pb.program_clear();
    for (int i = 0; i < 24; i++) pb.add_access(i % 2, i % 2, 1, i);
    pb.add_pause(length_m1);
    for (int i = 0; i < 24; i++) pb.add_access(i % 3 == 0, i % 2, 2, i);
    pb.add_end();
    cycle_limit = 300000 + length_m1;
    run_program(name);
    report(name);
  endtask

  // Write held behind a failing read until its re-reads are out
  task automatic test_cx_write_hold();
    pb.rng_state = 32'h0DD0_0001;
    default_cfg();
    cfg.reread = 3;
    fail_pct = 100;
    cfg.rd_latency = 12;
    pb.program_clear();
    pb.add_access(1'b0, 0, 3, 5);
    pb.add_access(1'b1, 0, 3, 5);
    pb.add_access(1'b0, 1, 3, 5);
    pb.add_access(1'b1, 1, 3, 5);
    pb.add_access(1'b0, 0, 3, 5);
    pb.add_end();
    run_program("counterexample: write hold with re-reads first");
    if (rereads_seen != 9) error($sformatf("%0d re-reads, want 9", rereads_seen));
    report("counterexample: write hold with re-reads first");
  endtask

  // A pair's write is never held by its own read
  task automatic test_cx_pair_write_held();
    pb.rng_state = 32'h0DD0_0002;
    default_cfg();
    cfg.reread = 2;
    cfg.rd_latency = 30;
    pb.program_clear();
    for (int i = 0; i < 8; i++) pb.add_pair(1'b0, 0, 1, i, 1'b1, 0, 1, i, 1'b0);
    pb.add_end();
    run_program("counterexample: pair write not held by its read");
    if (broken_seen != 0) error("the scheduler split a pair");
    report("counterexample: pair write not held by its read");
  endtask

  // Writes, reads and re-reads of codewords with their own check bits, in one ECC mode
  task automatic test_ecc_fields(input bit ecc_on);
    string name;
    int bypass;
    name = ecc_on ? "check bits and mode line with ECC on" : "check bits and mode line in bypass";
    bypass = ecc_on ? 0 : 1;
    pb.rng_state = 32'hECC0_0000 + 32'(ecc_on);
    default_cfg();
    cfg.ecc_on = ecc_on;
    cfg.reread = 2;
    fail_pct = 30;
    col_ready_pct = 70;
    pb.program_clear();
    pb.build_random(800, BANKS, 4, 6, 10, 0);
    run_program(name);
    $display("run: %0d WRs, %0d RDs and %0d re-reads with o_col_bypass %0d", mode_writes[bypass],
             mode_reads[bypass], mode_rereads[bypass], bypass);
    if (mode_writes[bypass] == 0) error("no WR checked");
    if (mode_reads[bypass] == 0) error("no RD checked");
    if (mode_rereads[bypass] == 0) error("no re-read checked");
    report(name);
  endtask

  // A failing pair read with reread_ok clear is not re-read
  task automatic test_cx_pair_read_reread();
    pb.rng_state = 32'h0DD0_0003;
    default_cfg();
    cfg.reread = 2;
    fail_pct   = 100;
    pb.program_clear();
    for (int i = 0; i < 6; i++) pb.add_pair(1'b0, 1, 2, i, 1'b1, 1, 2, i, 1'b0);
    pb.add_end();
    run_program("counterexample: pair read not re-read");
    if (rereads_seen != 0) error("pair read was re-read");
    if (broken_seen != 0) error("the scheduler split a pair");
    report("counterexample: pair read not re-read");
  endtask

  // Back-to-back RD pairs with room for three results
  task automatic test_cx_room_for_one();
    pb.rng_state = 32'h0DD0_0004;
    default_cfg();
    capacity = 3;
    cfg.rd_latency = 20;
    pb.program_clear();
    for (int i = 0; i < 12; i++) pb.add_pair(1'b0, 0, 0, 2 * i, 1'b0, 1, 0, 2 * i + 1, 1'b0);
    pb.add_end();
    run_program("counterexample: pair of reads with little room");
    if (broken_seen != 0) error("the scheduler split a pair");
    report("counterexample: pair of reads with little room");
  endtask

  // Array backpressure inside pairs must be reported
  task automatic test_broken_pair();
    pb.rng_state = 32'h0DD0_0005;
    default_cfg();
    col_ready_pct = 50;
    pb.program_clear();
    for (int i = 0; i < 40; i++) pb.add_pair(1'b1, 0, 0, i, 1'b0, 0, 0, i, 1'b0);
    pb.add_end();
    run_program("broken pairs under backpressure");
    if (broken_seen == 0) error("no broken pair reported");
    report("broken pairs under backpressure");
  endtask

  // An operation to an open row reaches the column lane two cycles after it is accepted
  task automatic test_latency();
    longint presented;
    pb.rng_state = 32'h0DD0_000C;
    default_cfg();
    pb.program_clear();
    pb.add_access(1'b1, 0, 1, 0);
    pb.add_access(1'b0, 0, 1, 1);
    pb.add_end();
    start_test("operation to port latency", 1);
    repeat (30) tick();
    if (col_cmds != 1) error("the first write did not go out");
    feed_limit = 2;
    presented  = -1;
    for (int i = 0; i < 20 && presented < 0; i++) begin
      tick();
      #2;
      if (col_valid) presented = cycle - 1;
    end
    $display("run: operation accepted in cycle %0d, presented in cycle %0d", last_accept,
             presented);
    if (presented - last_accept != 2) begin
      error($sformatf(
            "operation presented %0d cycles after it was accepted, want 2", presented - last_accept
            ));
    end
    feed_limit = 3;
    while (!ended) tick();
    repeat (3) tick();
    report("operation to port latency");
  endtask

  task automatic test_abort();
    pb.rng_state = 32'h0DD0_0006;
    default_cfg();
    cfg.reread = 2;
    fail_pct = 20;
    col_ready_pct = 70;
    pb.program_clear();
    pb.build_random(600, 2, 4, 8, 10, 0);
    start_test("abort");
    last_ref = cycle - 1;
    repeat (300) tick();
    abort = 1'b1;
    tick();
    abort = 1'b0;

    // Operations after the abort are dropped, so stop matching them
    wait_aborted(5000);
    if (!aborted) error("no aborted after the drain");
    if (!drained) error("aborted before the drain");
    if (row_valid || col_valid) error("command presented after aborted");
    report("abort");
  endtask

  // Hold a row command with rows open, isolate, then start a new program
  task automatic test_isolate();
    bit any_open;
    pb.rng_state = 32'h0DD0_0007;
    default_cfg();
    pb.program_clear();
    pb.build_random(200, 2, 4, 8, 0, 0);
    start_test("isolation withdraws a held command");
    checking_refresh = 1'b0;
    repeat (40) tick();
    row_ready_pct = 0;
    for (int i = 0; i < 200 && !prev_row_hold; i++) tick();
    if (!prev_row_hold) error("no row command held for the isolation");
    any_open = 1'b0;
    for (int i = 0; i < BANKS; i++) any_open |= bank_open[i];
    if (!any_open) error("no bank open at the isolation");
    repeat (5) tick();
    isolate = 1'b1;
    tick();
    #2;
    if (row_valid || col_valid) error("command still presented a cycle after the isolation");
    col_ready_pct = 100;
    row_ready_pct = 100;
    begin
      int cols_before;
      cols_before = col_cmds;
      repeat (20) tick();
      if (col_cmds != cols_before) error("new command issued after isolation");
      if (ended || aborted) error("isolated scheduler reported an end");
    end
    isolate = 1'b0;
    report("isolation withdraws a held command");

    // The next test must begin with a PREA, and its checker keeps the bank state
    pb.rng_state = 32'h0DD0_0017;
    default_cfg();
    cfg.timing.t_rp = 9;
    pb.program_clear();
    pb.build_random(200, 2, 4, 8, 0, 0);
    run_program("start after isolation begins with PREA");
    report("start after isolation begins with PREA");
  endtask

  // Ending, aborting and stopping with rows open must close the banks
  task automatic test_closing(input int how);
    string name;
    pb.rng_state = 32'h0DD0_0020 + how;
    default_cfg();
    cfg.timing.t_ras = 12;
    cfg.timing.t_wr = 7;
    cfg.timing.t_rp = 5;
    cfg.reread = (how == 1) ? 2 : 0;
    fail_pct = (how == 1) ? 20 : 0;
    col_ready_pct = 70;
    pb.program_clear();
    pb.build_random(300, BANKS, 4, 8, 5, 0);
    name = (how == 0) ? "closing PREA after the end marker" :
        (how == 1) ? "closing PREA after an abort" : "closing PREA after a stop";
    if (how == 0) begin
      run_program(name);
    end else begin
      start_test(name);
      last_ref = cycle - 1;
      repeat (200) tick();
      if (how == 1) begin
        abort = 1'b1;
        tick();
        abort = 1'b0;
      end else begin
        // Stop with a command held, which must still be accepted before the PREA
        col_ready_pct = 0;
        for (int i = 0; i < 100 && !prev_col_hold; i++) tick();
        stop = 1'b1;
        tick();
        repeat (5) tick();
        col_ready_pct = 100;
      end
      begin
        int cols_after_stop;
        cols_after_stop = col_cmds;
        wait_aborted(5000);
        if (!aborted) error("no aborted after the drain");
        if (ended) error("o_ended after an abort or stop");
        if (how == 2 && col_cmds > cols_after_stop + 1) error("column commands after the stop");
      end
      stop = 1'b0;
      repeat (3) tick();
    end
    report(name);
  endtask

  task automatic test_reset_mid_traffic();
    pb.rng_state = 32'h0DD0_0008;
    default_cfg();
    col_ready_pct = 80;
    pb.program_clear();
    pb.build_random(300, 2, 4, 8, 5, 0);
    start_test("reset in mid-traffic");
    repeat (150) tick();
    do_reset(4);
    tick();
    if (op_ready) error("operation accepted in the first cycle after reset");
    report("reset in mid-traffic");

    // A fresh program runs after the reset
    pb.rng_state = 32'h0DD0_0009;
    default_cfg();
    pb.program_clear();
    pb.build_random(300, 2, 4, 8, 5, 1);
    run_program("program after reset");
    report("program after reset");
  endtask

  // Start the paused program at the default timing and run 100 cycles into its pause
  task automatic run_into_pause(input string name, input int unsigned seed,
                                input longint unsigned length_m1);
    int waited;
    pb.rng_state = seed;
    default_cfg();
    pb.program_clear();
    pb.build_paused(length_m1);
    start_test(name);
    waited = 0;
    while (!pausing && waited < 20000) begin
      tick();
      waited++;
    end
    if (!pausing) error("pause never began");
    repeat (100) tick();
  endtask

  task automatic test_reset_mid_pause();
    run_into_pause("reset in mid-pause", 32'h0DD0_000A, 5000);
    $display("run: reset at cycle %0d, %0d cycles into the pause", cycle, pause_len);

    // Clear the pause tracking during reset because this pause is cut short on purpose
    rst_n = 1'b0;
    repeat (4) tick();
    bench_reset_state();
    rst_n = 1'b1;
    tick();
    if (pausing) error("o_pausing still high after reset");
    repeat (10) tick();
    if (pausing || row_valid || col_valid) error("pause or command after reset with no start");
    report("reset in mid-pause");
  endtask

  task automatic test_abort_mid_pause();
    run_into_pause("abort in mid-pause", 32'h0DD0_000B, 50000);
    $display("run: abort at cycle %0d, %0d cycles into a pause of 50001", cycle, pause_len);
    pause_cut = 1'b1;
    abort = 1'b1;
    tick();
    abort = 1'b0;

    // Expect the pause to end at once and the abort to finish soon after
    repeat (2) tick();
    if (pausing) error("o_pausing still high two cycles after the abort");
    wait_aborted(1000);
    if (!aborted) error("no aborted within 1000 cycles of an abort in a pause");
    if (pausing) error("o_pausing high with o_aborted");
    report("abort in mid-pause");
  endtask

  // Hold the analyzer's entries at 127 or 128 while words are in classing with
  // R = 15, so that only a waiting re-read raises i_rd_room
  task automatic test_reread_credit(input int level);
    string name;
    int rereads_before;
    int reads_before;
    int held;
    name = $sformatf("re-read credit kept with the analyzer at %0d entries", level);
    pb.rng_state = 32'h0DD0_0030 + level;
    default_cfg();
    cfg.reread = 15;
    cfg.rd_latency = 24;
    fail_pct = 100;
    pb.program_clear();
    for (int i = 0; i < 240; i++) pb.add_access(1'b0, i % 2, 1, i % 64);
    pb.add_end();
    start_test(name);
    last_ref = cycle - 1;

    // Wait for a word in classing, then hold the analyzer
    for (int i = 0; i < 2000 && classes.size() == 0; i++) tick();
    if (classes.size() == 0) error("no word in classing");
    rereads_before = rereads_seen;
    reads_before = issued_reads;
    ana_used = level;
    held = 0;
    for (int i = 0; i < 600; i++) begin
      tick();
      if (reread_valid) held++;
    end
    ana_used = -1;
    $display("run: %0d re-reads and %0d original reads in 600 cycles, %0d with a re-read waiting",
             rereads_seen - rereads_before, issued_reads - reads_before - (rereads_seen -
             rereads_before), held);
    if (rereads_seen - rereads_before < 15) error("fewer than 15 re-reads while held");
    if (held < 100) error("too few cycles with a re-read waiting");

    // Let the test finish with the analyzer free
    for (int i = 0; i < cycle_limit && !ended; i++) tick();
    if (!ended) error("no end after the analyzer was freed");
    repeat (3) tick();
    if (prog_next != pb.prog.size() - 1)
      error($sformatf("%0d operations not issued", pb.prog.size() - 1 - prog_next));
    if (compared != issued_reads) error("a read was not compared");
    report(name);
  endtask

  // Set one timing value, the others at their defaults
  function automatic void timing_value(input int which, input int value);
    default_cfg();
    case (which)
      0: cfg.timing.t_rcd = T_SHORT_W'(value);
      1: cfg.timing.t_rp = T_SHORT_W'(value);
      2: cfg.timing.t_ras = T_SHORT_W'(value);
      3: cfg.timing.t_wr = T_SHORT_W'(value);
      default: cfg.timing.t_rfc = T_RFC_W'(value);
    endcase
    cfg.timing.t_refi = 200 + 2 * (cfg.timing.t_rcd + cfg.timing.t_rp + cfg.timing.t_ras +
                                   cfg.timing.t_wr + cfg.timing.t_rfc);
  endfunction

  // Start a test and run it for a while without waiting for its end
  task automatic start_only(input string name, input int cycles);
    start_test(name);
    last_ref = cycle - 1;
    repeat (cycles) tick();
  endtask

  // Change one timing value between two tests that follow each other at
  // once, after a test that ends on a REF, across an isolation that leaves
  // rows open, or across a reset
  task automatic test_timing_change(input int which, input bit raise, input int how);
    string value_name;
    string change;
    string old_name;
    string name;
    string direction;
    int low;
    int high;
    int gaps_before;
    value_name = (which == 0) ? "tRCD" : (which == 1) ? "tRP" : (which == 2) ? "tRAS" :
        (which == 3) ? "tWR" : "tRFC";
    change = (how == 0) ? "at a start" : (how == 1) ? "after an isolation" :
        (how == 2) ? "across a reset" : "after a REF";
    old_name = $sformatf("%s %s: old value", value_name, change);
    direction = "lowered";
    if (raise) direction = "raised";
    low = 0;
    high = (which == 4) ? (1 << T_RFC_W) - 1 : (1 << T_SHORT_W) - 1;
    gaps_before = gap_checks;
    pb.rng_state = 32'h6A90_0000 + which * 8 + (raise ? 4 : 0) + how;

    // First test with the old value, ended close to the start of the next
    timing_value(which, raise ? low : high);
    pb.program_clear();
    pb.build_random(120, 2, 3, 8, 0, 0);
    if (how == 0) begin
      run_program(old_name);
      report(old_name);
    end else if (how == 3) begin
      // Keep the reads unclassed past tREFI, so a refresh falls into the drain and
      // the REF is the last command before the end
      cmp_pipe = int'(cfg.timing.t_refi) + 100;
      run_program(old_name);
      if (last_hs_kind != "ROW_REF") error($sformatf("test ended on %s, not a REF", last_hs_kind));
      report(old_name);
    end else if (how == 1) begin
      start_only(old_name, 60 + int'(start_need()));
      checking_refresh = 1'b0;

      // Hold the row lane just after a WR, so the isolation leaves its bank open
      last_wr_bank = -1;
      for (int i = 0; i < 400 && last_wr_bank < 0; i++) tick();
      if (last_wr_bank < 0) error("no WR before the isolation");
      row_ready_pct = 0;
      for (int i = 0; i < 300 && !prev_row_hold; i++) tick();
      if (!prev_row_hold) error("no row command held for the isolation");
      if (last_wr_bank >= 0 && !bank_open[last_wr_bank]) error("bank of the last WR closed");
      isolate = 1'b1;
      repeat (5) tick();
      isolate = 1'b0;
      row_ready_pct = 100;
      report(old_name);
    end else begin
      start_only(old_name, 80 + int'(start_need()));
      report(old_name);
      do_reset(2);
    end

    // Second test with the new value, every command checked against it
    timing_value(which, raise ? high : low);
    pb.program_clear();
    pb.build_random(120, 2, 3, 8, 0, 0);
    name = $sformatf("%s %s %s", value_name, direction, change);
    $display("run: %s from %0d to %0d", name, raise ? low : high, raise ? high : low);
    run_program(name);
    if (gap_checks != gaps_before + 2) begin
      error($sformatf("%0d first commands checked, want 2", gap_checks - gaps_before));
    end
    report(name);
  endtask

  task automatic test_utilization(input int latency, input bit with_refresh);
    real   use_pct;
    string name;
    string suffix;
    pb.rng_state = 32'h7E57_0000 + latency;
    default_cfg();
    cfg.rd_latency = LAT_W'(latency);

    // Nominal refresh: 3.9 us interval and 350 ns tRFC at 480 MHz
    if (with_refresh) begin
      cfg.timing.t_refi = 1872;
      cfg.timing.t_rfc  = 168;
    end
    pb.program_clear();
    pb.build_type1(160);
    cycle_limit = 2000000;
    suffix = "";
    if (with_refresh) suffix = " with refresh";
    name = $sformatf("tiled Type-1 command rate at latency %0d%s", latency, suffix);
    $display("run: %s, %0d operations", name, pb.prog.size() - 1);
    run_program(name);
    use_pct = 100.0 * real'(col_cmds) / real'(last_col - first_col + 1);
    $display("RESULT column slot use at latency %0d%s: %0.2f%% (%0d commands in %0d cycles)",
             latency, suffix, use_pct, col_cmds, last_col - first_col + 1);

    // The target applies with refresh off, the refresh figure is reported beside it
    if (!with_refresh && use_pct < 97.0) begin
      error($sformatf("column slot use %0.2f%% below 97%%", use_pct));
    end
    report(name);
  endtask

  initial begin
    string only;
    passed = 0;
    failed = 0;
    cycle = 0;
    start = 1'b0;
    abort = 1'b0;
    isolate = 1'b0;
    stop = 1'b0;
    default_cfg();
    pb.rng_state = 32'h1;
    gap_checks = 0;
    port_clocks_init();
    bench_reset_state();
    test_name = "reset";
    errors = 0;
    do_reset(5);
    if (!$value$plusargs("only=%s", only)) only = "ci";

    if (only == "long") begin
      test_pause(64'hFFFF_FFFF, 1'b0);
    end else if (only == "timing") begin
      for (int which = 0; which < 5; which++) begin
        for (int how = 0; how < 4; how++) begin
          test_timing_change(which, 1'b1, how);
          test_timing_change(which, 1'b0, how);
        end
      end
    end else if (only == "soak") begin
      int seeds;
      if (!$value$plusargs("seeds=%d", seeds)) seeds = 40;
      for (int seed = 1; seed <= seeds; seed++) test_end_soak(seed);
    end else if (only == "quick") begin
      test_ecc_fields(1'b0);
      test_ecc_fields(1'b1);
      test_cx_write_hold();
      test_cx_pair_write_held();
      test_cx_pair_read_reread();
      test_cx_room_for_one();
      test_latency();
      for (int seed = 1; seed <= 4; seed++) test_random(seed);
      test_refresh_cadence();
      test_pause(64'h0000_FFFF, 1'b1);
    end else begin
      test_ecc_fields(1'b0);
      test_ecc_fields(1'b1);
      test_ecc_fields(1'b0);
      test_cx_write_hold();
      test_cx_pair_write_held();
      test_cx_pair_read_reread();
      test_cx_room_for_one();
      test_reread_credit(127);
      test_reread_credit(128);
      test_broken_pair();
      test_latency();
      for (int seed = 1; seed <= 10; seed++) test_random(seed);
      test_refresh_cadence();
      test_pause(0, 1'b0);
      test_pause(1, 1'b1);
      test_pause(64'h0000_FFFF, 1'b0);
      test_pause(64'h0001_0000, 1'b1);
      test_pause(64'h0002_0001, 1'b0);
      test_refresh_wrap();
      test_abort();
      test_closing(0);
      test_closing(1);
      test_closing(2);
      test_isolate();
      for (int which = 0; which < 5; which++) begin
        for (int how = 0; how < 4; how++) begin
          test_timing_change(which, 1'b1, how);
          test_timing_change(which, 1'b0, how);
        end
      end
      do_reset(3);
      test_reset_mid_traffic();
      test_reset_mid_pause();
      test_abort_mid_pause();
      test_utilization(8, 1'b0);
      test_utilization(63, 1'b0);
      test_utilization(63, 1'b1);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "scheduler bench failed");
    $finish;
  end

endmodule
