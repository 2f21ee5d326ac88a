// Channel engine testbench

module tb_chan;
  import aq_pkg::*;
  import aq_unit_pkg::*;
  import aq_ecc_code_pkg::*;

  localparam int unsigned ROWS = 8;
  localparam int unsigned COLS = 4;
  localparam int unsigned USED_BANKS = 2;
  localparam int unsigned WORDS = USED_BANKS * ROWS * COLS;
  localparam int unsigned ELEMENTS = 6;
  localparam int unsigned PROGRAM_OPS = WORDS * 10;
  localparam int unsigned PROGRAM_STEPS = PROGRAM_OPS + ELEMENTS + 1;
  localparam int unsigned CYCLE_LIMIT = 60000;
  localparam int unsigned SWEEP_LATENCY[3] = '{4, 12, 31};
  localparam int unsigned SWEEP_RD[2] = '{1, WORDS * 4 + 1};

  typedef struct {
    string       name;
    int unsigned reread;
    int unsigned latency;
    int unsigned timeout;
    int unsigned bound;
    int unsigned row_ready_pct;
    int unsigned col_ready_pct;
    int unsigned fault_pct;
    int unsigned late_pct;
    int unsigned drop_read;
    int unsigned drop_delay;
    int unsigned isolate_after_reads;
    int unsigned isolate_rd;
    int unsigned isolate_delay;
    bit          expect_stale;
    bit          ecc_on;
    int unsigned double_pct;
    bit          check_bits_only;
    logic [TC_BIT_W-1:0] bit_mask;
  } test_t;

  typedef struct {
    longint                due;
    logic [PORT_TAG_W-1:0] tag;
    logic [DATA_W-1:0]     data;
    logic [ECC_K-1:0]      check;
    sev_e                  severity;
    bit                    fails;
    bit                    first_fail;
  } return_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic [BOUND_W-1:0] bound;
  logic start;
  logic isolate;
  logic fetch_req;
  logic [PC_W-1:0] fetch_pc;
  logic fetch_valid;
  logic [INSN_W-1:0] fetch_insn;
  logic row_valid;
  logic row_ready;
  row_cmd_e row_cmd;
  logic [BANK_W-1:0] row_bank;
  logic [ROW_W-1:0] row_addr;
  logic col_valid;
  logic col_ready;
  logic col_write;
  logic [BANK_W-1:0] col_bank;
  logic [COL_W-1:0] col_addr;
  logic [DATA_W-1:0] col_wdata;
  logic [ECC_K-1:0] col_wcheck;
  logic col_bypass;
  logic [PORT_TAG_W-1:0] col_tag;
  logic col_pair;
  logic rd_valid;
  logic [DATA_W-1:0] rd_data;
  logic [PAR_W-1:0] rd_par;
  logic [PORT_TAG_W-1:0] rd_tag;
  logic [ECC_K-1:0] rd_check;
  sev_e rd_sev;
  logic rd_cpar;
  ch_state_e state;
  logic room;
  logic blocked;
  logic pausing;
  logic [POP_W-1:0] pop;
  bank_alloc_t alloc;
  bank_verdict_t [BANKS-1:0] verdict;
  logic ana_done;
  rbus_req_t ch_rbus_req;
  rbus_rsp_t ch_rbus_rsp;
  rbus_rsp_t ana_rbus_rsp;

  aq_chan dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_cfg(cfg),
      .i_enabled(1'b1),
      .i_bound(bound),
      .i_start(start),
      .i_abort(1'b0),
      .i_isolate(isolate),
      .i_adv_en(1'b1),
      .o_fetch_req(fetch_req),
      .o_fetch_pc(fetch_pc),
      .i_fetch_gnt(fetch_req),
      .i_fetch_valid(fetch_valid),
      .i_fetch_insn(fetch_insn),
      .o_row_valid(row_valid),
      .i_row_ready(row_ready),
      .o_row_cmd(row_cmd),
      .o_row_bank(row_bank),
      .o_row_addr(row_addr),
      .o_col_valid(col_valid),
      .i_col_ready(col_ready),
      .o_col_write(col_write),
      .o_col_bank(col_bank),
      .o_col_addr(col_addr),
      .o_col_wdata(col_wdata),
      .o_col_wcheck(col_wcheck),
      .o_col_bypass(col_bypass),
      .o_col_tag(col_tag),
      .o_col_pair(col_pair),
      .i_rd_valid(rd_valid),
      .i_rd_data(rd_data),
      .i_rd_par(rd_par),
      .i_rd_tag(rd_tag),
      .i_rd_check(rd_check),
      .i_rd_sev(rd_sev),
      .i_rd_cpar(rd_cpar),
      .o_state(state),
      .o_room(room),
      .o_blocked(blocked),
      .o_pausing(pausing),
      .o_pop(pop),
      .i_seed('0),
      .i_alloc_bank('0),
      .o_alloc(alloc),
      .o_verdict(verdict),
      .o_ana_done(ana_done),
      .i_ch_rbus(ch_rbus_req),
      .o_ch_rbus(ch_rbus_rsp),
      .i_ana_rbus('0),
      .o_ana_rbus(ana_rbus_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  test_t tc;
  bit running;
  longint cycle;
  longint now;
  int unsigned passed;
  int unsigned failed;
  int unsigned errors_in_test;

  // Program store
  logic [INSN_W-1:0] prog[PROG_DEPTH];

  // Array contents and faults, whole codewords
  logic [CW_W-1:0] mem[WORDS];
  logic [CW_W-1:0] written[WORDS];
  logic [CW_W-1:0] stuck_mask[WORDS];
  logic [CW_W-1:0] stuck_value[WORDS];
  int unsigned fails_since_write[WORDS];
  return_t returns[$];
  longint last_due;
  bit dropped_valid;
  longint dropped_due;
  return_t dropped;
  int unsigned stale_delivered;
  longint isolate_cycle;
  longint fail_returned_at;
  longint marked_rd_at;
  sev_e last_severity;
  bit bank_open[BANKS];
  logic [ROW_W-1:0] open_row[BANKS];

  // Port observations of the current test
  int unsigned rd_handshakes;
  int unsigned wr_handshakes;
  int unsigned returned;
  int unsigned failing_returns;
  longint last_activity;
  longint last_return;
  longint left_running;
  longint finalized_at;
  longint last_event_at;
  longint bound_err_at;
  int unsigned finalizations;
  int unsigned outstanding_at_bound;
  int unsigned outstanding_at_leave;
  int unsigned commands_after_leave;
  bit open_at_last_col;
  bit last_row_was_prea;
  int unsigned records_ra;
  int unsigned records_log;
  int unsigned records_after_final;
  int unsigned records_by_class[4];
  int unsigned records_after_isolate;
  int unsigned mode_errors;
  int unsigned codeword_errors;
  int unsigned events_expected;
  int unsigned events_log;
  int unsigned event_errors;
  int unsigned severity_returns[4];
  syn_evt_t event_queue[$];
  ch_state_e prev_state;

  function automatic int unsigned word_index(logic [BANK_W-1:0] b, logic [ROW_W-1:0] r,
                                             logic [COL_W-1:0] c);
    return (int'(b) * ROWS + int'(r)) * COLS + int'(c);
  endfunction

  // Column of data bit i in the parity-check matrix
  function automatic logic [ECC_K-1:0] h_column(input int i);
    return (DATA_W == 64) ? ECC_K'(H_LARGE[i]) : ECC_K'(H_SMALL[i%32]);
  endfunction

  function automatic logic [ECC_K-1:0] encode(input logic [DATA_W-1:0] data);
    logic [ECC_K-1:0] check;
    check = '0;
    for (int i = 0; i < DATA_W; i++) if (data[i]) check ^= h_column(i);
    return check;
  endfunction

  // Decode a stored codeword as the array does with ECC on
  function automatic void decode(input logic [CW_W-1:0] stored, output logic [DATA_W-1:0] data,
                                 output logic [ECC_K-1:0] syndrome, output sev_e severity);
    data = stored[DATA_W-1:0];
    syndrome = encode(data) ^ stored[CW_W-1:DATA_W];
    severity = (syndrome == '0) ? SEV_NONE : SEV_UNCORRECTABLE;
    if ($onehot(syndrome)) severity = SEV_CORRECTED;
    for (int i = 0; i < DATA_W; i++) begin
      if (syndrome == h_column(i)) begin
        data[i]  = !data[i];
        severity = SEV_CORRECTED;
      end
    end
  endfunction

  // Codeword bit b of a march write with the value of bit 0
  function automatic logic [CW_W-1:0] march_word(input logic value,
                                                 input logic [TC_BIT_W-1:0] mask);
    logic [CW_W-1:0] word;
    for (int b = 0; b < CW_W; b++) word[b] = value ^ 1'($countones(b & mask) % 2);
    return word;
  endfunction

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      failed++;
      errors_in_test++;
      if (errors_in_test <= 10) $display("  FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // Write one element of a march with up to two operations
  function automatic void put_elem(input int at, input bit down, input int n, input bit w0,
                                   input bit v0, input bit w1, input bit v1);
    insn_elem_t h;
    h = '0;
    h.opcode = OPC_ELEM;
    h.ops_m1 = OP_IDX_W'(n - 1);
    h.down = down;
    h.sel = SEL_ALL;
    h.bank_lo = 0;
    h.bank_hi = USED_BANKS - 1;
    h.row_lo = 0;
    h.row_hi = ROWS - 1;
    h.col_lo = 0;
    h.col_hi = COLS - 1;
    h.ops[0].write = w0;
    h.ops[0].src = v0 ? SRC_ONE : SRC_ZERO;
    h.ops[1].write = w1;
    h.ops[1].src = v1 ? SRC_ONE : SRC_ZERO;
    prog[at] = h;
  endfunction

  // Program store with a one-cycle read
  always @(posedge clk) begin
    fetch_valid <= rst_n && fetch_req;
    fetch_insn  <= prog[fetch_pc];
  end

  // Array: ready, storage, returns in issue order after the latency
  always @(negedge clk) begin
    row_ready <= running && (pct() < tc.row_ready_pct);
    col_ready <= running && (pct() < tc.col_ready_pct);
    rd_valid  <= 1'b0;
    if (returns.size() > 0 && returns[0].due <= cycle) begin
      return_t r;
      r = returns.pop_front();
      if (r.fails) failing_returns++;
      if (r.first_fail) fail_returned_at = cycle;
      last_severity = r.severity;
      rd_valid <= 1'b1;
      rd_data  <= r.data;
      rd_par   <= parity_of(r.data);
      rd_tag   <= r.tag;
      rd_check <= r.check;
      rd_sev   <= r.severity;
      rd_cpar  <= ^{r.check, r.severity};
    end else if (dropped_valid && now >= dropped_due) begin
      // Hand back the dropped read long after its test gave up on it
      dropped_valid = 1'b0;
      rd_valid <= 1'b1;
      rd_data  <= dropped.data;
      rd_par   <= parity_of(dropped.data);
      rd_tag   <= dropped.tag;
      rd_check <= dropped.check;
      rd_sev   <= dropped.severity;
      rd_cpar  <= ^{dropped.check, dropped.severity};
      if (running) stale_delivered++;
    end
  end

  always @(posedge clk) now++;

  // Observe the port and the units behind the comparator
  always @(posedge clk) begin
    if (running) begin
      if (row_valid && row_ready) begin
        check(left_running < 0, "row command after the channel left running");
        if (left_running >= 0) commands_after_leave++;
        case (row_cmd)
          ROW_ACT: begin
            check(!bank_open[row_bank], "ACT to an open bank");
            bank_open[row_bank] = 1'b1;
            open_row[row_bank]  = row_addr;
          end
          ROW_PRE:  bank_open[row_bank] = 1'b0;
          ROW_PREA: foreach (bank_open[b]) bank_open[b] = 1'b0;
          default:  ;
        endcase
        last_row_was_prea = (row_cmd == ROW_PREA);
      end
      if (col_valid && col_ready) begin
        int unsigned w;
        check(left_running < 0, "column command after the channel left running");
        check(bank_open[col_bank], "column command to a closed bank");
        if (left_running >= 0) commands_after_leave++;
        open_at_last_col = 1'b1;
        last_row_was_prea = 1'b0;
        last_activity = cycle;
        w = word_index(col_bank, open_row[col_bank], col_addr);
        if (col_bypass != !tc.ecc_on) mode_errors++;
        if (col_write) begin
          // The array keeps the check bits of a bypass WR and encodes its own with ECC on
          if ({col_wcheck, col_wdata} != march_word(col_wdata[0], tc.bit_mask)) codeword_errors++;
          written[w] = {col_wcheck, col_wdata};
          mem[w] = tc.ecc_on ? {encode(col_wdata), col_wdata} : written[w];
          fails_since_write[w] = 0;
          wr_handshakes++;
        end else begin
          return_t r;
          longint  hold;
          logic [CW_W-1:0] stored;
          bit original;
          rd_handshakes++;
          if (rd_handshakes == tc.isolate_rd) marked_rd_at = cycle;
          hold  = (pct() < tc.late_pct) ? $urandom_range(30, 1) : 0;
          r.due = cycle + tc.latency + hold;
          if (r.due <= last_due) r.due = last_due + 1;
          r.tag = col_tag;
          stored = (mem[w] & ~stuck_mask[w]) | (stuck_value[w] & stuck_mask[w]);
          if (tc.ecc_on) begin
            decode(stored, r.data, r.check, r.severity);
            r.fails = (r.data != written[w][DATA_W-1:0]);
          end else begin
            r.data = stored[DATA_W-1:0];
            r.check = stored[CW_W-1:DATA_W];
            r.severity = SEV_NONE;
            r.fails = (stored != written[w]);
          end
          severity_returns[r.severity]++;

          // The first failing RD of a word since its last write is an original read
          r.first_fail = r.fails && (fails_since_write[w] == 0);
          original = !r.fails || (fails_since_write[w] == 0);
          if (r.fails) fails_since_write[w]++;

          // Every original read with ECC on and a severity gives one syndrome event
          if (tc.ecc_on && original && (r.severity != SEV_NONE)) begin
            syn_evt_t e;
            e = '0;
            e.bank = col_bank;
            e.row = open_row[col_bank];
            e.col = col_addr;
            e.severity = r.severity;
            e.syndrome = r.check;
            event_queue.push_back(e);
            events_expected++;
          end

          // Stop returning from the dropped read on, and keep that one for later
          if (tc.drop_read != 0 && rd_handshakes == tc.drop_read) begin
            dropped = r;
            dropped_valid = 1'b1;
            dropped_due = now + tc.drop_delay;
          end else if (tc.drop_read == 0 || rd_handshakes < tc.drop_read) begin
            last_due = r.due;
            returns.push_back(r);
          end
        end
      end
      if (rd_valid) begin
        returned++;
        last_activity = cycle;
        last_return   = cycle;
      end

      // Note when the channel leaves running and what is left at the array
      if (prev_state == CH_RUNNING && state != CH_RUNNING) begin
        left_running = cycle;
        outstanding_at_leave = returns.size();
      end
      prev_state = state;

      // Note the bound error and the reads still at the array
      if (cycle > 2 && dut.u_seq.o_bound_err && bound_err_at < 0) begin
        bound_err_at = cycle;
        outstanding_at_bound = returns.size();
      end

      // Finalization of the analyzer
      if (dut.u_ra.i_finalize) begin
        finalizations++;
        finalized_at = cycle;
        check(state != CH_RUNNING, "analyzer finalized while running");
        check(left_running >= 0 && cycle >= left_running, "finalized before leaving running");
        check(returns.size() == 0, "finalized with reads at the array");
        check(last_return < 0 || cycle - last_return > 2, $sformatf(
              "finalized %0d cycles after the last return", cycle - last_return));
        if (tc.drop_read != 0) begin
          check(cycle - last_activity > longint'(tc.timeout) + 1, $sformatf(
                "finalized %0d cycles after the last RD or return, timeout %0d",
                cycle - last_activity,
                tc.timeout
                ));
        end
      end

      // Records reaching the analyzer and the logger
      if (dut.u_ra.i_fail_valid) begin
        records_ra++;
        if (finalizations != 0) records_after_final++;
      end
      if (dut.u_log.i_fail_valid) begin
        records_log++;
        records_by_class[dut.u_log.i_fail.fclass]++;
        if (isolate && dut.u_log.i_fail.fclass == CLS_UNCLASSED) records_after_isolate++;
        if (finalizations != 0) records_after_final++;
      end

      // Syndrome events in return order
      if (dut.u_log.i_syn_valid) begin
        syn_evt_t seen;
        syn_evt_t want;
        events_log++;
        last_event_at = cycle;
        seen = dut.u_log.i_syn;
        if (event_queue.size() == 0) begin
          event_errors++;
        end else begin
          want = event_queue.pop_front();
          if (seen.bank != want.bank || seen.row != want.row || seen.col != want.col ||
              seen.severity != want.severity || seen.syndrome != want.syndrome ||
              seen.parity_err) begin
            event_errors++;
            if (event_errors <= 3) begin
              $display("  event b%0d r%0d c%0d %s syndrome %h, want b%0d r%0d c%0d %s %h",
                       seen.bank, seen.row, seen.col, seen.severity.name(), seen.syndrome,
                       want.bank, want.row, want.col, want.severity.name(), want.syndrome);
            end
          end
        end
        if (finalizations != 0) records_after_final++;
      end
      cycle++;
    end
  end

  // Read one register of the channel window
  task automatic read_reg(input logic [7:0] offset, output logic [REG_DW-1:0] value);
    @(negedge clk);
    ch_rbus_req = '{valid: 1'b1, write: 1'b0, addr: offset, wdata: '0};
    do @(posedge clk); while (!ch_rbus_rsp.ready);
    value = ch_rbus_rsp.rdata;
    @(negedge clk);
    ch_rbus_req = '0;
  endtask

  // Run one test from a start pulse until the analysis is done
  int unsigned tests;

  task automatic run(input test_t t);
    int unsigned limit;
    logic [REG_DW-1:0] status;
    logic [REG_DW-1:0] steps;
    logic [REG_DW-1:0] fail_words;
    logic [REG_DW-1:0] spurious;
    ch_err_e expected_err;
    ch_state_e expected_state;
    bit isolating;
    int unsigned failed_before;
    bank_verdict_t [BANKS-1:0] verdict_before;
    tc = t;
    tests++;
    isolating = (t.isolate_after_reads != 0) || (t.isolate_delay != 0);
    failed_before  = failed;
    errors_in_test = 0;
    $display("test %s: R = %0d, latency %0d, timeout %0d, bound %0d, ECC %0d, bit mask %h", t.name,
             t.reread, t.latency, t.timeout, t.bound, t.ecc_on, t.bit_mask);

    // Place the faults, one or two stuck cells of a codeword
    foreach (mem[w]) begin
      mem[w] = {ECC_K'($urandom), random_word()};
      written[w] = mem[w];
      stuck_mask[w] = '0;
      stuck_value[w] = '0;
      fails_since_write[w] = 0;
      if (pct() < t.fault_pct) begin
        int unsigned low;
        int unsigned first;
        int unsigned second;
        low = t.check_bits_only ? DATA_W : 0;
        first = $urandom_range(CW_W - 1, low);
        second = $urandom_range(CW_W - 1, low);
        stuck_mask[w] = CW_W'(1) << first;
        if (pct() < t.double_pct && second != first) stuck_mask[w] |= CW_W'(1) << second;
        stuck_value[w] = {ECC_K'($urandom), random_word()};
      end
    end

    // Reset the observations
    rd_handshakes = 0;
    wr_handshakes = 0;
    returned = 0;
    failing_returns = 0;
    last_activity = -1;
    last_return = -1;
    left_running = -1;
    finalized_at = -1;
    last_event_at = -1;
    bound_err_at = -1;
    finalizations = 0;
    outstanding_at_bound = 0;
    outstanding_at_leave = 0;
    commands_after_leave = 0;
    open_at_last_col = 1'b0;
    last_row_was_prea = 1'b0;
    records_ra = 0;
    records_log = 0;
    records_after_final = 0;
    records_by_class = '{default: 0};
    records_after_isolate = 0;
    mode_errors = 0;
    codeword_errors = 0;
    events_expected = 0;
    events_log = 0;
    event_errors = 0;
    severity_returns = '{default: 0};
    event_queue.delete();
    stale_delivered = 0;
    isolate_cycle = -1;
    marked_rd_at = -1;
    fail_returned_at = -1;
    last_severity = SEV_NONE;
    returns.delete();
    last_due = 0;
    cycle = 0;

    // Configure and start
    @(negedge clk);
    cfg.rd_latency = LAT_W'(t.latency);
    cfg.rd_timeout = TIMEOUT_W'(t.timeout);
    cfg.reread = REREAD_W'(t.reread);
    cfg.ecc_on = t.ecc_on;
    cfg.tc.bit_mask = t.bit_mask;
    bound = BOUND_W'(t.bound);
    @(negedge clk);
    verdict_before = verdict;
    start = 1'b1;
    prev_state = state;
    running = 1'b1;
    @(negedge clk);
    start = 1'b0;

    // Run until the analysis is done and the array is empty
    limit = 0;
    while (!(ana_done && state != CH_RUNNING && returns.size() == 0) && limit < CYCLE_LIMIT) begin
      @(negedge clk);
      // Isolate just after a failing return, so that its word waits for re-reads
      if (t.isolate_after_reads != 0 && isolate_cycle < 0 && rd_handshakes >= t.isolate_after_reads
          && fail_returned_at >= cycle - 1) begin
        isolate_cycle = cycle + 5;
      end
      if (t.isolate_delay != 0 && isolate_cycle < 0 && marked_rd_at >= 0) begin
        isolate_cycle = marked_rd_at + t.isolate_delay;
      end
      if (isolate_cycle >= 0 && cycle >= isolate_cycle) isolate = 1'b1;
      limit++;
    end
    repeat (20) @(negedge clk);
    running = 1'b0;
    isolate = 1'b0;

    // Read the logger
    read_reg(8'h00, status);
    read_reg(8'h08, steps);
    read_reg(8'h10, fail_words);
    read_reg(8'h30, spurious);

    // Every test finalizes once, after which no record reaches the analyzer or the logger
    check(limit < CYCLE_LIMIT, "test did not finish");
    check(finalizations == 1, $sformatf("%0d finalizations", finalizations));
    check(records_after_final == 0, $sformatf(
          "%0d records after the finalization", records_after_final));
    // The analyzer keeps the verdicts of the last bypass test through a test with ECC on
    if (t.ecc_on) begin
      check(verdict == verdict_before, "analyzer verdicts changed by a test with ECC on");
    end else begin
      check(records_ra == records_log, $sformatf(
            "%0d records to the analyzer, %0d to the logger", records_ra, records_log));
    end
    check(mode_errors == 0, $sformatf(
          "%0d commands with o_col_bypass not %0d", mode_errors, !t.ecc_on));
    check(codeword_errors == 0, $sformatf(
          "%0d WRs whose check bits do not follow the bit mask", codeword_errors));
    check(events_log == events_expected, $sformatf(
          "%0d syndrome events, expected %0d", events_log, events_expected));
    check(event_errors == 0, $sformatf("%0d syndrome events wrong or unexpected", event_errors));
    check(fail_words == records_log, $sformatf(
          "logger counted %0d failing words of %0d", fail_words, records_log));
    check(commands_after_leave == 0, "commands after the channel left running");
    foreach (bank_open[b])
      check(!bank_open[b] || isolating, $sformatf("bank %0d open at the end", b));
    if (open_at_last_col && !isolating) check(last_row_was_prea, "no closing PREA");

    // Outcome by cause
    expected_state = CH_DONE;
    expected_err   = CERR_NONE;
    if (isolating) begin
      expected_state = CH_HUNG;
      expected_err   = CERR_HANG;
    end else if (t.drop_read != 0) begin
      expected_state = CH_ERROR;
      expected_err   = CERR_READ_TIMEOUT;
    end else if (t.bound < PROGRAM_STEPS) begin
      expected_state = CH_ERROR;
      expected_err   = CERR_BOUND;
    end
    check(status[2:0] == expected_state, $sformatf(
          "state %0d, expected %s", status[2:0], expected_state.name()));
    check(status[6:4] == expected_err, $sformatf(
          "error %0d, expected %s", status[6:4], expected_err.name()));

    if (!isolating && t.drop_read == 0) begin
      // Every RD returned before the end, and every failing word got its re-reads
      check(outstanding_at_leave == 0, $sformatf(
            "%0d reads at the array when the channel left", outstanding_at_leave));
      check(returned == rd_handshakes + stale_delivered, "reads without a return");
      check(records_by_class[CLS_UNCLASSED] == 0, "unclassed record without an isolation");
      check(
          records_log * (t.reread + 1) == failing_returns, $sformatf(
          "%0d records with R = %0d for %0d failing returns", records_log, t.reread, failing_returns
          ));
      if (t.reread != 0) begin
        check(records_by_class[CLS_STABLE] == records_log, "stuck-at word not classed stable");
      end
    end
    if (t.bound >= PROGRAM_STEPS && !isolating && t.drop_read == 0) begin
      check(steps == PROGRAM_STEPS + t.reread * records_log, $sformatf(
            "%0d steps, expected %0d", steps, PROGRAM_STEPS + t.reread * records_log));
      check(wr_handshakes == WORDS * 5, $sformatf("%0d writes", wr_handshakes));
      check(rd_handshakes == WORDS * 5 + t.reread * records_log, $sformatf(
            "%0d reads", rd_handshakes));
    end
    if (t.bound < PROGRAM_STEPS) begin
      check(bound_err_at >= 0, "no bound error");
      check(outstanding_at_bound > 0, "no read outstanding at the bound error");
      check(steps > t.bound && steps <= t.bound + 4 + t.reread * records_log, $sformatf(
            "%0d steps for bound %0d", steps, t.bound));
    end
    if (t.drop_read != 0) begin
      check(returned == tc.drop_read - 1, "returns before the dropped read missing");
      check(rd_handshakes >= tc.drop_read, "dropped read not issued");
      check(stale_delivered == 0, "dropped return came back in its own test");
    end
    if (t.expect_stale) begin
      check(stale_delivered == 1, "no return of the previous test arrived during this one");
      check(spurious == 1, $sformatf("%0d spurious returns counted, expected 1", spurious));
    end else if (t.drop_read == 0 && !isolating) begin
      check(spurious == 0, $sformatf("%0d spurious returns counted", spurious));
    end
    if (t.isolate_after_reads != 0) begin
      check(records_by_class[CLS_UNCLASSED] > 0, "no word logged unclassed after the isolation");
      check(records_after_isolate == records_by_class[CLS_UNCLASSED],
            "unclassed record before the isolation");
    end
    if (isolating) begin
      check(returned == rd_handshakes + stale_delivered,
            "reads of the isolated test without a return");
    end
    if (t.isolate_delay != 0) begin
      check(outstanding_at_leave > 0, "no read at the array at the isolation");
    end

    $display("  %0d cycles, %0d RDs, %0d WRs, %0d records (stable %0d, unclassed %0d), %0d steps",
             cycle, rd_handshakes, wr_handshakes, records_log, records_by_class[CLS_STABLE],
             records_by_class[CLS_UNCLASSED], steps);
    $display("  returns by severity %p, %0d syndrome events of %0d expected", severity_returns,
             events_log, events_expected);
    $display("  left running at %0d, finalized at %0d, last return at %0d, last event at %0d",
             left_running, finalized_at, last_return, last_event_at);
    if (t.bound < PROGRAM_STEPS) begin
      $display("  bound error at %0d with %0d reads at the array", bound_err_at,
               outstanding_at_bound);
    end
    if (failed == failed_before) begin
      passed++;
      $display("  pass");
    end else begin
      $display("  FAILED with %0d mismatches", failed - failed_before);
    end
  endtask

  function automatic test_t base(string name);
    test_t t;
    t.name = name;
    t.reread = 3;
    t.latency = 12;
    t.timeout = 60;
    t.bound = PROGRAM_STEPS + 200;
    t.row_ready_pct = 100;
    t.col_ready_pct = 100;
    t.fault_pct = 15;
    t.late_pct = 0;
    t.drop_read = 0;
    t.drop_delay = 0;
    t.isolate_after_reads = 0;
    t.isolate_rd = 0;
    t.isolate_delay = 0;
    t.expect_stale = 1'b0;
    t.ecc_on = 1'b0;
    t.double_pct = 0;
    t.check_bits_only = 1'b0;
    t.bit_mask = '0;
    return t;
  endfunction

  initial begin
    test_t t;
    int unsigned severe_last;
    int unsigned sweep_points;
    void'($urandom(32'd4242));
    passed = 0;
    failed = 0;
    tests = 0;
    now = 0;
    dropped_valid = 1'b0;
    running = 1'b0;
    start = 1'b0;
    isolate = 1'b0;
    ch_rbus_req = '0;
    rd_valid = 1'b0;
    rd_data = '0;
    rd_par = '0;
    rd_tag = '0;
    rd_check = '0;
    rd_sev = SEV_NONE;
    rd_cpar = 1'b0;
    row_ready = 1'b0;
    col_ready = 1'b0;
    bound = '0;
    foreach (bank_open[b]) bank_open[b] = 1'b0;

    // March C- over two banks of 8 rows and 4 column words
    foreach (prog[i]) prog[i] = '0;
    put_elem(0, 0, 1, 1, 0, 0, 0);
    put_elem(1, 0, 2, 0, 0, 1, 1);
    put_elem(2, 0, 2, 0, 1, 1, 0);
    put_elem(3, 1, 2, 0, 0, 1, 1);
    put_elem(4, 1, 2, 0, 1, 1, 0);
    put_elem(5, 0, 1, 0, 0, 0, 0);
    prog[6][INSN_W-1-:4] = OPC_END;

    cfg = '0;
    cfg.row_bits = 5'd6;
    cfg.col_bits = 3'd2;
    cfg.banks_m1 = BANK_W'(USED_BANKS - 1);
    for (int i = 0; i < ROW_W; i++) cfg.scramble.row_perm[i] = ROW_PERM_W'(i);
    for (int i = 0; i < COL_W; i++) cfg.scramble.col_perm[i] = COL_PERM_W'(i);
    cfg.timing.t_rcd = 2;
    cfg.timing.t_rp = 2;
    cfg.timing.t_ras = 4;
    cfg.timing.t_wr = 2;
    cfg.timing.t_rfc = 8;
    cfg.timing.t_refi = 0;

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    t = base("normal end R=3");
    run(t);

    t = base("normal end R=0, backpressure");
    t.reread = 0;
    t.row_ready_pct = 70;
    t.col_ready_pct = 60;
    run(t);

    t = base("bound error with reads outstanding R=3");
    t.latency = 30;
    t.bound = 300;
    run(t);

    t = base("bound error with reads outstanding R=0, backpressure");
    t.reread = 0;
    t.latency = 40;
    t.bound = 450;
    t.col_ready_pct = 70;
    run(t);

    t = base("read timeout with late returns R=3");
    t.late_pct = 20;
    t.drop_read = 200;
    t.drop_delay = 1500;
    run(t);

    // The read dropped above comes back during this test with the old generation
    t = base("return of the previous test during a normal end R=3");
    t.expect_stale = 1'b1;
    run(t);

    t = base("isolation with words in classing R=15");
    t.reread = 15;
    t.latency = 40;
    t.fault_pct = 40;
    t.isolate_after_reads = 60;
    t.bound = 100000;
    run(t);

    t = base("normal end after an isolation R=3");
    run(t);

    // Check mats of their own polarity, faults in the check bits alone
    t = base("bypass with check-bit faults R=3");
    t.bit_mask = TC_BIT_W'(DATA_W);
    t.fault_pct = 30;
    t.check_bits_only = 1'b1;
    run(t);

    t = base("ECC on with corrected faults R=3");
    t.ecc_on = 1'b1;
    t.bit_mask = TC_BIT_W'(DATA_W);
    t.fault_pct = 30;
    run(t);

    t = base("ECC on with corrected and uncorrectable faults R=2, backpressure");
    t.ecc_on = 1'b1;
    t.reread = 2;
    t.bit_mask = TC_BIT_W'(DATA_W + 3);
    t.fault_pct = 40;
    t.double_pct = 50;
    t.col_ready_pct = 70;
    run(t);

    // Isolate while RDs are at the array, in the first element with reads and in
    // the last one, so that the last return with a severity can reach the compare
    // stage just before the comparator settles
    severe_last = 0;
    sweep_points = 0;
    foreach (SWEEP_RD[m]) foreach (SWEEP_LATENCY[l]) begin
      for (int unsigned delay = 1; delay + 1 < SWEEP_LATENCY[l]; delay++) begin
        t = base($sformatf("isolation %0d cycles after RD %0d with ECC on, latency %0d", delay,
                           SWEEP_RD[m], SWEEP_LATENCY[l]));
        t.ecc_on = 1'b1;
        t.bit_mask = TC_BIT_W'(DATA_W);
        t.fault_pct = 100;
        t.latency = SWEEP_LATENCY[l];
        t.isolate_rd = SWEEP_RD[m];
        t.isolate_delay = delay;
        t.bound = 100000;
        run(t);
        sweep_points++;
        if (last_severity != SEV_NONE) severe_last++;
      end
    end
    $display("isolation sweep: %0d of %0d last returns with a severity", severe_last,
             sweep_points);
    check(severe_last > 0, "no isolation whose last return had a severity");

    t = base("bypass after ECC on R=3");
    t.bit_mask = TC_BIT_W'(DATA_W + 5);
    run(t);

    $display("%0d passed, %0d failed", passed, tests - passed);
    if (failed != 0) $fatal(1, "channel bench failed with %0d mismatches", failed);
    $finish;
  end

endmodule
