// Fail logger unit testbench

module tb_log;
  import aq_pkg::*;

  localparam int unsigned COUNTERS = 12;
  localparam int unsigned FAIL_COUNTERS = 9;
  localparam int CNT_CORRECTED = 9;
  localparam int CNT_UNCORR = 10;
  localparam int CNT_SYN_DROP = 11;
  localparam int unsigned COL_BINS = BANKS * 64;
  localparam int unsigned HIST_LAG = 4;
  localparam logic [7:0] CH_HIST_DATA_HI = 8'h80;
  localparam longint unsigned COUNTER_PRESET = 64'h0000_0000_FFFF_F000;
  localparam longint unsigned SYN_PRESET = 64'h0000_0000_FFFF_FC18;
  localparam longint unsigned BIN_PRESET = 48'h0000_00FF_FFF0;

  typedef struct {
    longint when;
    int     col_bin;
    int     row_bin;
  } recent_t;

  typedef struct {
    bit          check;
    logic [31:0] data;
    bit          err;
    string       what;
  } expect_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic start;
  logic fail_valid;
  fail_rec_t fail;
  chan_evt_t evt;
  ch_state_e state;
  ch_err_e chan_err;
  logic [BOUND_W-1:0] steps;
  logic isolated;
  logic [DISCARD_W-1:0] discard;
  logic syn_valid;
  syn_evt_t syn;
  rbus_req_t rbus;
  rbus_rsp_t rsp;

  aq_log dut (
      .clk(clk),
      .rst_n(rst_n),
      .i_cfg(cfg),
      .i_start(start),
      .i_fail_valid(fail_valid),
      .i_fail(fail),
      .i_evt(evt),
      .i_state(state),
      .i_err(chan_err),
      .i_steps(steps),
      .i_isolated(isolated),
      .i_discard(discard),
      .i_syn_valid(syn_valid),
      .i_syn(syn),
      .i_rbus(rbus),
      .o_rbus(rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle;
  int unsigned checks_passed;
  int unsigned checks_failed;
  int unsigned tests_passed;
  int unsigned tests_failed;

  // Reference model
  longint unsigned count[COUNTERS];
  longint unsigned snap[COUNTERS];
  longint unsigned col_hist[COL_BINS];
  longint unsigned row_hist[ROW_BINS];
  fail_rec_t fifo[$];
  bit overflow;
  logic [31:0] steps_snap;
  logic [31:0] hist_hi;
  int hist_index;
  bit hist_row;
  recent_t recent[$];
  expect_t expected[$];
  bit prev_valid;
  bit prev_ready;
  bit rec_prev;
  fail_rec_t rec_prev_data;
  chan_evt_t evt_prev;
  logic [DISCARD_W-1:0] discard_prev;
  longint unsigned discarded;
  bit model_on;
  syn_evt_t syn_fifo[$];
  bit syn_overflow;
  bit syn_prev;
  syn_evt_t syn_prev_data;
  bit meet_full_seen;
  bit meet_partial_seen;
  bit meet_empty_seen;
  bit start_take_seen;

  function automatic int col_bin_of(fail_rec_t r);
    return int'(r.bank) * 64 + int'(r.col);
  endfunction

  function automatic int row_bin_of(fail_rec_t r);
    return int'((r.row >> cfg.row_bin_shift) & 17'hFF);
  endfunction

  function automatic bit is_counter(logic [7:0] offset);
    return ((offset >= CH_FAIL_WORDS_LO && offset <= CH_REREADS_HI)
            || (offset >= CH_CORRECTED_LO && offset <= CH_SYN_DROPPED_HI)) && offset[1:0] == 2'b00;
  endfunction

  function automatic int counter_of(logic [7:0] offset);
    if (offset >= CH_CORRECTED_LO) return CNT_CORRECTED + ((offset - CH_CORRECTED_LO) >> 3);
    return (offset - CH_FAIL_WORDS_LO) >> 3;
  endfunction

  function automatic logic [7:0] counter_offset(int k);
    if (k >= CNT_CORRECTED) return CH_CORRECTED_LO + 8'(8 * (k - CNT_CORRECTED));
    return CH_FAIL_WORDS_LO + 8'(8 * k);
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) checks_passed++;
    else begin
      checks_failed++;
      if (checks_failed <= 20) $display("  FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // Model the register read of one cycle
  function automatic expect_t read_model(logic [7:0] offset);
    expect_t e;
    logic [63:0] mask;
    logic [ECC_K-1:0] check_mask;
    e.check = 1'b1;
    e.err = 1'b0;
    e.data = '0;
    e.what = $sformatf("read 0x%02h", offset);
    mask = 64'(fifo.size() > 0 ? fifo[0].mask[DATA_W-1:0] : '0);
    check_mask = fifo.size() > 0 ? fifo[0].mask[CW_W-1:DATA_W] : '0;
    if (is_counter(offset)) begin
      int k;
      k = counter_of(offset);
      if (!offset[2]) begin
        e.data  = count[k][31:0];
        snap[k] = count[k];
      end else begin
        e.data = snap[k][63:32];
      end
    end else begin
      case (offset)
        CH_STATUS: begin
          e.data[2:0] = state;
          e.data[6:4] = chan_err;
          e.data[8]   = isolated;
          e.data[16]  = fifo.size() > 0;
          e.data[17]  = fifo.size() == FAIL_FIFO_DEPTH;
          e.data[18]  = overflow;
        end
        CH_STEPS_LO: begin
          e.data = steps[31:0];
          steps_snap = 32'(steps[BOUND_W-1:32]);
        end
        CH_STEPS_HI: e.data = steps_snap;
        CH_FIFO_STATUS: begin
          e.data[6:0] = 7'(fifo.size());
          e.data[8]   = fifo.size() == FAIL_FIFO_DEPTH;
          e.data[9]   = overflow;
        end
        CH_FIFO_POP: e.data = '0;
        CH_HEAD0:
        if (fifo.size() > 0) begin
          e.data[16:0] = fifo[0].row;
          e.data[22:17] = fifo[0].col;
          e.data[26:23] = 4'(fifo[0].bank);
          e.data[31] = 1'b1;
        end
        CH_HEAD1: e.data = mask[31:0];
        CH_HEAD2:
        if (fifo.size() > 0) begin
          e.data[6:0] = 7'(fifo[0].popcount);
          e.data[15:8] = fifo[0].pattern;
          e.data[24:16] = fifo[0].pc;
          e.data[26:25] = fifo[0].fclass;
          e.data[27] = fifo[0].parity_err;
        end
        CH_HEAD3: e.data = mask[63:32];
        CH_HEAD4: e.data[ECC_K-1:0] = check_mask;
        CH_SYN_STATUS: begin
          e.data[6:0] = 7'(syn_fifo.size());
          e.data[8]   = syn_fifo.size() == SYN_FIFO_DEPTH;
          e.data[9]   = syn_overflow;
        end
        CH_SYN_POP: e.data = '0;
        CH_SYN_HEAD0:
        if (syn_fifo.size() > 0) begin
          e.data[16:0] = syn_fifo[0].row;
          e.data[22:17] = syn_fifo[0].col;
          e.data[26:23] = 4'(syn_fifo[0].bank);
          e.data[31] = 1'b1;
        end
        CH_SYN_HEAD1:
        if (syn_fifo.size() > 0) begin
          e.data[ECC_K-1:0] = syn_fifo[0].syndrome;
          e.data[9:8] = syn_fifo[0].severity;
          e.data[10] = syn_fifo[0].parity_err;
          e.data[19:12] = syn_fifo[0].pattern;
          e.data[28:20] = syn_fifo[0].pc;
        end
        CH_HIST_ADDR: begin
          e.data[9:0] = 10'(hist_index);
          e.data[16]  = hist_row;
        end
        CH_HIST_DATA: begin
          e.check = 1'b0;
          hist_index = (hist_index + 1) % 1024;
        end
        CH_HIST_DATA_HI: e.check = 1'b0;
        CH_DISCARDED: e.data = discarded[31:0];
        default: e.err = 1'b1;
      endcase
    end
    return e;
  endfunction

  // Follow the DUT cycle by cycle
  always @(posedge clk) begin
    if (model_on) begin
      bit take;
      bit full_before;
      bit syn_full_before;
      bit syn_pop;
      take = rbus.valid && !(prev_valid && !prev_ready);

      // Requests taken in this cycle see the state before this cycle's records
      if (take) begin
        expect_t e;
        if (rbus.write) begin
          e.check = 1'b1;
          e.data = '0;
          e.what = $sformatf("write 0x%02h", rbus.addr);
          e.err   = !(rbus.addr == CH_FIFO_POP || rbus.addr == CH_SYN_POP
                      || rbus.addr == CH_HIST_ADDR);
          expected.push_back(e);
        end else begin
          expected.push_back(read_model(rbus.addr));
        end
      end

      // The start clears everything but the histogram address, and the spurious counter takes
      // the event in the input register
      if (start) begin
        if (take) start_take_seen = 1'b1;
        clear_results();
        if (evt_prev.spurious) count[4] = 1;
      end else begin
        // Records and events presented in the previous cycle
        full_before = (fifo.size() == FAIL_FIFO_DEPTH);
        syn_full_before = (syn_fifo.size() == SYN_FIFO_DEPTH);
        syn_pop = take && rbus.write && rbus.addr == CH_SYN_POP;
        if (rec_prev) begin
          recent_t r;
          count[0]++;
          count[1] += rec_prev_data.popcount;
          if (fifo.size() == FAIL_FIFO_DEPTH) begin
            count[6]++;
            overflow = 1'b1;
          end
          col_hist[col_bin_of(rec_prev_data)]++;
          row_hist[row_bin_of(rec_prev_data)]++;
          r.when = cycle;
          r.col_bin = col_bin_of(rec_prev_data);
          r.row_bin = row_bin_of(rec_prev_data);
          recent.push_back(r);
          while (recent.size() > 0 && recent[0].when + 64 < cycle) void'(recent.pop_front());
        end
        if (evt_prev.parity_err) count[2]++;
        if (evt_prev.late) count[3]++;
        if (evt_prev.spurious) count[4]++;
        if (evt_prev.broken_pair) count[5]++;
        if (evt_prev.intermittent) count[7]++;
        if (evt_prev.reread) count[8]++;
        discarded += discard_prev;
        if (discarded > 64'hFFFF_FFFF) discarded = 64'hFFFF_FFFF;
        if (syn_prev) begin
          if (syn_prev_data.severity == SEV_CORRECTED) count[CNT_CORRECTED]++;
          if (syn_prev_data.severity[1]) count[CNT_UNCORR]++;
          if (syn_full_before) begin
            count[CNT_SYN_DROP]++;
            syn_overflow = 1'b1;
          end
          if (syn_pop) begin
            if (syn_full_before) meet_full_seen = 1'b1;
            else if (syn_fifo.size() > 0) meet_partial_seen = 1'b1;
            else meet_empty_seen = 1'b1;
          end
        end

        // Pop before the push, a push into a full FIFO is dropped
        if (take && rbus.write && rbus.addr == CH_FIFO_POP && fifo.size() > 0)
          void'(fifo.pop_front());
        if (rec_prev && !full_before) fifo.push_back(rec_prev_data);
        if (syn_pop && syn_fifo.size() > 0) void'(syn_fifo.pop_front());
        if (syn_prev && !syn_full_before) syn_fifo.push_back(syn_prev_data);
      end
      if (take && rbus.write && rbus.addr == CH_HIST_ADDR) begin
        hist_index = int'(rbus.wdata[9:0]);
        hist_row   = rbus.wdata[16];
      end
    end
    prev_valid <= rbus.valid;
    prev_ready <= rsp.ready;
    rec_prev <= fail_valid && !start;
    rec_prev_data <= fail;
    evt_prev <= start ? '{spurious: evt.spurious, default: 1'b0} : evt;
    discard_prev <= start ? '0 : discard;
    syn_prev <= syn_valid && !start;
    syn_prev_data <= syn;
    cycle <= cycle + 1;
  end

  // Register bus tasks
  task automatic bus(input bit write, input logic [7:0] offset, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit err);
    int unsigned waited;
    @(negedge clk);
    rbus.valid <= 1'b1;
    rbus.write <= write;
    rbus.addr  <= offset;
    rbus.wdata <= wdata;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!rsp.ready && waited < 100000);
    rdata = rsp.rdata;
    err   = rsp.err;
    @(negedge clk);
    rbus.valid <= 1'b0;
    check(waited < 100000, $sformatf("bus access to 0x%02h never answered", offset));
  endtask

  // Read and compare with the model, returns the data
  task automatic reg_read(input logic [7:0] offset, output logic [31:0] rdata);
    bit err;
    expect_t e;
    bus(1'b0, offset, '0, rdata, err);
    check(expected.size() > 0, "no model entry for a read");
    if (expected.size() > 0) begin
      e = expected.pop_front();
      check(err == e.err, $sformatf("%s: err %0b, expected %0b", e.what, err, e.err));
      if (e.check)
        check(rdata == e.data, $sformatf("%s: 0x%08h, expected 0x%08h", e.what, rdata, e.data));
    end
  endtask

  task automatic reg_write(input logic [7:0] offset, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit err;
    expect_t e;
    bus(1'b1, offset, wdata, rdata, err);
    if (expected.size() > 0) begin
      e = expected.pop_front();
      check(err == e.err, $sformatf("%s: err %0b, expected %0b", e.what, err, e.err));
    end
  endtask

  // Read one histogram bin and check it against the model within the lag
  task automatic hist_read(input bit row, input int index, input bit exact);
    logic [31:0] lo;
    logic [31:0] hi;
    longint unsigned now_value;
    longint unsigned low_bound;
    longint unsigned value;
    longint take_cycle;
    int lagging;
    reg_write(CH_HIST_ADDR, {15'd0, row, 6'd0, 10'(index)});
    take_cycle = cycle + 1;
    lagging = 0;
    foreach (recent[i]) begin
      if (recent[i].when + (HIST_LAG - 1) > take_cycle
          && (row ? recent[i].row_bin : recent[i].col_bin) == index)
        lagging++;
    end
    low_bound = (row ? row_hist[index] : col_hist[index]) - longint'(lagging);
    reg_read(CH_HIST_DATA, lo);
    reg_read(CH_HIST_DATA_HI, hi);
    now_value = row ? row_hist[index] : col_hist[index];
    value = {16'd0, hi[15:0], lo};
    if (exact)
      check(value == now_value, $sformatf(
            "%s bin %0d: %0d, expected %0d", row ? "row" : "column", index, value, now_value));
    else
      check(value >= low_bound && value <= now_value, $sformatf(
            "%s bin %0d during a storm: %0d, expected %0d to %0d",
            row ? "row" : "column",
            index,
            value,
            low_bound,
            now_value
            ));
  endtask

  // Read a whole counter and compare
  task automatic counter_read(input int k, input string name);
    logic [31:0] lo;
    logic [31:0] hi;
    reg_read(counter_offset(k), lo);
    reg_read(counter_offset(k) + 8'h4, hi);
    check({hi, lo} == snap[k], $sformatf("%s reads %0d, model %0d", name, {hi, lo}, snap[k]));
  endtask

  // Pulse the start, the model clears itself in the start cycle
  task automatic start_test();
    @(negedge clk);
    start <= 1'b1;
    @(negedge clk);
    start <= 1'b0;
  endtask

  function automatic void clear_results();
    for (int k = 0; k < COUNTERS; k++) begin
      count[k] = 0;
      snap[k]  = 0;
    end
    foreach (col_hist[i]) col_hist[i] = 0;
    foreach (row_hist[i]) row_hist[i] = 0;
    fifo.delete();
    syn_fifo.delete();
    recent.delete();
    overflow = 1'b0;
    syn_overflow = 1'b0;
    discarded = 0;
    steps_snap = '0;
    hist_hi = '0;
  endfunction

  function automatic void clear_model();
    clear_results();
    expected.delete();
  endfunction

  function automatic syn_evt_t random_event(input int severity_mode);
    syn_evt_t e;
    e.bank = BANK_W'($urandom);
    e.row  = ROW_W'($urandom);
    e.col  = COL_W'($urandom);
    case (severity_mode)
      1: e.severity = SEV_CORRECTED;
      2: e.severity = sev_e'($urandom_range(3, 2));
      default: e.severity = sev_e'($urandom_range(3, 1));
    endcase
    e.syndrome = ECC_K'($urandom);
    e.parity_err = 1'($urandom);
    e.pattern = PAT_IDX_W'($urandom);
    e.pc = PC_W'($urandom);
    return e;
  endfunction

  // Drive syndrome events only, at a given rate in percent
  task automatic syn_storm(input int cycles, input int severity_mode, input int rate);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      syn_valid <= ($urandom_range(99, 0) < rate);
      syn <= random_event(severity_mode);
    end
    @(negedge clk);
    syn_valid <= 1'b0;
  endtask

  // Drive records for a number of cycles
  task automatic storm(input int cycles, input int mode, input bit all_events);
    fail_rec_t r;
    int same_left;
    same_left = 0;
    r = '0;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      if (mode == 0 || same_left > 0) begin
        if (same_left > 0) same_left--;
      end else begin
        r.bank = BANK_W'($urandom);
        r.row  = ROW_W'($urandom);
        r.col  = COL_W'($urandom);
        if ($urandom_range(3, 0) == 0) same_left = $urandom_range(3, 1);
      end
      r.mask = (mode == 0) ? '1 : CW_W'({$urandom, $urandom, $urandom});
      r.popcount = (mode == 0) ? POP_W'(CW_W) : POP_W'($countones(r.mask));
      r.pattern = PAT_IDX_W'($urandom);
      r.pc = PC_W'($urandom);
      r.fclass = fail_class_e'($urandom_range(3, 0));
      r.parity_err = 1'($urandom);
      fail_valid <= (mode == 2) ? ($urandom_range(3, 0) != 0) : 1'b1;
      fail <= r;
      if (all_events) evt <= '1;
      else evt <= chan_evt_t'($urandom);
      discard <= ($urandom_range(7, 0) == 0) ? DISCARD_W'($urandom) : '0;
      syn_valid <= all_events || ($urandom_range(1, 0) == 0);
      syn <= random_event(0);
      steps <= steps + BOUND_W'(3);
    end
    @(negedge clk);
    fail_valid <= 1'b0;
    evt <= '0;
    discard <= '0;
    syn_valid <= 1'b0;
  endtask

  // Present one record or one syndrome event
  task automatic drive_record(input fail_rec_t r);
    @(negedge clk);
    fail_valid <= 1'b1;
    fail <= r;
    @(negedge clk);
    fail_valid <= 1'b0;
  endtask

  task automatic drive_event(input syn_evt_t e);
    @(negedge clk);
    syn_valid <= 1'b1;
    syn <= e;
    @(negedge clk);
    syn_valid <= 1'b0;
  endtask

  // Take a syndrome pop in the cycle in which an event reaches the FIFO
  task automatic pop_meets_event(input syn_evt_t e);
    fork
      drive_event(e);
      begin
        @(negedge clk);
        reg_write(CH_SYN_POP, 32'd0);
      end
    join
  endtask

  // Take one access in the start cycle
  task automatic start_with_access(input bit write, input logic [7:0] offset);
    logic [31:0] d;
    start_take_seen = 1'b0;
    fork
      start_test();
      if (write) reg_write(offset, 32'd0);
      else reg_read(offset, d);
    join
    check(start_take_seen, $sformatf("access to 0x%02h not taken in the start cycle", offset));
  endtask

  // Present every event, a record, a syndrome event and discarded reads for returns seen at the
  // port in each cycle from first to last, counted from a start. The comparator presents them
  // three cycles after the port cycle. Of the returns from four cycles before the start to the
  // start cycle, only the spurious event reaches the new test.
  task automatic events_at_start(input int first, input int last, input bit carry);
    int kept;
    int after;
    fail_rec_t r;
    kept = 0;
    after = 0;
    r = '0;
    r.popcount = POP_W'(3);
    r.mask = CW_W'(7);
    if (carry) begin
      // Put the spurious counter at the top of its low half, so the ending test leaves a carry
      $assertoff(0, dut);
      count[4] = 64'hFFFF_FFFF;
      dut.g_counter[4].g_single.u_counter.lo_r = 32'hFFFF_FFFF;
      @(posedge clk);
      @(negedge clk);
      $asserton(0, dut);
    end

    // Present the results of port cycle p in cycle p + 3, the start in cycle 0
    for (int p = -6; p <= 2; p++) begin
      bit on;
      @(negedge clk);
      on = (p >= first) && (p <= last);
      start <= (p + 3 == 0);
      evt <= on ? '1 : '0;
      fail_valid <= on;
      fail <= r;
      syn_valid <= on;
      syn <= random_event(1);
      discard <= on ? DISCARD_W'(2) : '0;
      if (on && p >= -4) kept++;
      if (on && p >= -2) after++;
    end
    @(negedge clk);
    start <= 1'b0;
    evt <= '0;
    fail_valid <= 1'b0;
    syn_valid <= 1'b0;
    discard <= '0;
    settle();

    // Compare the model with the expected outcome, then the DUT with the model
    for (int k = 0; k < COUNTERS; k++) begin
      longint unsigned expected_count;
      case (k)
        1: expected_count = 3 * after;
        4: expected_count = kept;
        6, CNT_UNCORR, CNT_SYN_DROP: expected_count = 0;
        default: expected_count = after;
      endcase
      check(count[k] == expected_count, $sformatf(
            "returns at %0d to %0d: model counter %0d reads %0d, expected %0d",
            first,
            last,
            k,
            count[k],
            expected_count
            ));
    end
    check(fifo.size() == after && syn_fifo.size() == after && discarded == 2 * after, $sformatf(
          "returns at %0d to %0d: model holds %0d records, %0d syndrome events, %0d discarded",
          first,
          last,
          fifo.size(),
          syn_fifo.size(),
          discarded
          ));
    check_all_counters();
    check_fifo_drain(after);
    check_syn_drain(after);
  endtask

  // Let the pipelines empty
  task automatic settle();
    repeat (20) @(posedge clk);
  endtask

  task automatic check_all_counters();
    string names[COUNTERS] = '{
        "failing words",
        "failing bits",
        "parity errors",
        "late",
        "spurious",
        "broken pairs",
        "dropped",
        "intermittent",
        "re-reads",
        "corrected",
        "uncorrectable",
        "syndromes dropped"
    };
    logic [31:0] d;
    for (int k = 0; k < COUNTERS; k++) counter_read(k, names[k]);
    reg_read(CH_DISCARDED, d);
  endtask

  task automatic check_fifo_drain(input int expect_level);
    logic [31:0] d;
    int n;
    reg_read(CH_FIFO_STATUS, d);
    check(d[6:0] == 7'(expect_level), $sformatf("FIFO level %0d, expected %0d", d[6:0], expect_level
          ));
    n = 0;
    while (fifo.size() > 0 && n < 100) begin
      reg_read(CH_HEAD0, d);
      reg_read(CH_HEAD1, d);
      reg_read(CH_HEAD2, d);
      reg_read(CH_HEAD3, d);
      reg_read(CH_HEAD4, d);
      reg_write(CH_FIFO_POP, 32'd0);
      n++;
    end
    reg_read(CH_HEAD0, d);
    reg_read(CH_HEAD4, d);
    reg_read(CH_FIFO_STATUS, d);
  endtask

  task automatic check_syn_drain(input int expect_level);
    logic [31:0] d;
    int n;
    reg_read(CH_SYN_STATUS, d);
    check(d[6:0] == 7'(expect_level), $sformatf(
          "syndrome FIFO level %0d, expected %0d", d[6:0], expect_level));
    n = 0;
    while (syn_fifo.size() > 0 && n < 100) begin
      reg_read(CH_SYN_HEAD0, d);
      reg_read(CH_SYN_HEAD1, d);
      reg_write(CH_SYN_POP, 32'd0);
      n++;
    end
    reg_read(CH_SYN_HEAD0, d);
    reg_read(CH_SYN_HEAD1, d);
    reg_write(CH_SYN_POP, 32'd0);
    reg_read(CH_SYN_STATUS, d);
    check(d[6:0] == 0 && !d[8], $sformatf("syndrome FIFO status 0x%08h after the drain", d));
  endtask

  task automatic finish_test(input string name, input int unsigned failed_before);
    if (checks_failed == failed_before) begin
      tests_passed++;
      $display("  pass");
    end else begin
      tests_failed++;
      $display("  FAILED with %0d mismatches", checks_failed - failed_before);
    end
  endtask

  initial begin
    int unsigned failed_before;
    logic [31:0] d;
    void'($urandom(32'd1414));
    checks_passed = 0;
    checks_failed = 0;
    tests_passed = 0;
    tests_failed = 0;
    model_on = 1'b0;
    cycle = 0;
    cfg = '0;
    cfg.row_bin_shift = ROW_SHIFT_W'(3);
    start = 1'b0;
    fail_valid = 1'b0;
    fail = '0;
    evt = '0;
    state = CH_RUNNING;
    chan_err = CERR_NONE;
    steps = BOUND_W'(48'h0001_2345_6789);
    isolated = 1'b0;
    discard = '0;
    syn_valid = 1'b0;
    syn = '0;
    rbus = '0;
    model_on = 1'b1;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Storm to one bin
    $display("test 1: full-mask storm to one bin");
    failed_before = checks_failed;
    start_test();
    storm(3000, 0, 1'b1);
    settle();
    check_all_counters();
    for (int b = 0; b < COL_BINS; b++) hist_read(1'b0, b, 1'b1);
    for (int b = 0; b < ROW_BINS; b++) hist_read(1'b1, b, 1'b1);
    check(count[6] == 3000 - FAIL_FIFO_DEPTH, $sformatf("model dropped %0d", count[6]));
    check_fifo_drain(FAIL_FIFO_DEPTH);
    finish_test("storm one bin", failed_before);

    // Storm over many bins with runs of repeats
    $display("test 2: full-rate storm over many bins");
    failed_before = checks_failed;
    start_test();
    storm(4000, 1, 1'b0);
    settle();
    check_all_counters();
    for (int b = 0; b < COL_BINS; b++) hist_read(1'b0, b, 1'b1);
    for (int b = 0; b < ROW_BINS; b++) hist_read(1'b1, b, 1'b1);
    check_fifo_drain(FAIL_FIFO_DEPTH);
    finish_test("storm many bins", failed_before);

    // Reads while records stream in
    $display("test 3: snapshot and histogram reads during a storm");
    failed_before = checks_failed;
    start_test();
    fork
      storm(6000, 1, 1'b0);
      begin
        repeat (50) @(negedge clk);
        for (int i = 0; i < 40; i++) begin
          check_all_counters();
          reg_read(CH_STEPS_LO, d);
          reg_read(CH_STEPS_HI, d);
          reg_read(CH_STATUS, d);
          reg_read(CH_FIFO_STATUS, d);
          hist_read(1'b0, $urandom_range(COL_BINS - 1, 0), 1'b0);
          hist_read(1'b1, $urandom_range(ROW_BINS - 1, 0), 1'b0);
        end
      end
    join
    fork
      storm(2000, 0, 1'b1);
      begin
        repeat (20) @(negedge clk);
        for (int i = 0; i < 100; i++) begin
          hist_read(1'b0, 0, 1'b0);
          hist_read(1'b1, 0, 1'b0);
        end
      end
    join
    settle();
    check_all_counters();
    finish_test("reads during storm", failed_before);

    // Pops while records arrive at a partial rate
    $display("test 4: FIFO pops during traffic");
    failed_before = checks_failed;
    start_test();
    fork
      storm(800, 2, 1'b0);
      begin
        for (int i = 0; i < 60; i++) begin
          reg_read(CH_HEAD0, d);
          reg_read(CH_HEAD2, d);
          reg_write(CH_FIFO_POP, 32'd0);
        end
      end
    join
    settle();
    check_all_counters();
    check_fifo_drain(fifo.size());
    finish_test("pops during traffic", failed_before);

    // Carries across the counter and bin halves
    $display("test 5: carries between the halves");
    failed_before = checks_failed;
    start_test();
    // Deposits jump the counters, so the counter assertions are paused
    $assertoff(0, dut);
    for (int k = 0; k < COUNTERS; k++) count[k] = COUNTER_PRESET;
    count[CNT_CORRECTED] = SYN_PRESET;
    count[CNT_UNCORR] = SYN_PRESET;
    dut.g_counter[0].g_single.u_counter.lo_r = COUNTER_PRESET[31:0];
    dut.g_counter[1].g_wide.u_counter.lo_r = COUNTER_PRESET[31:0];
    dut.g_counter[2].g_single.u_counter.lo_r = COUNTER_PRESET[31:0];
    dut.g_counter[3].g_single.u_counter.lo_r = COUNTER_PRESET[31:0];
    dut.g_counter[4].g_single.u_counter.lo_r = COUNTER_PRESET[31:0];
    dut.g_counter[5].g_single.u_counter.lo_r = COUNTER_PRESET[31:0];
    dut.g_counter[6].g_single.u_counter.lo_r = COUNTER_PRESET[31:0];
    dut.g_counter[7].g_single.u_counter.lo_r = COUNTER_PRESET[31:0];
    dut.g_counter[8].g_single.u_counter.lo_r = COUNTER_PRESET[31:0];
    dut.g_counter[9].g_single.u_counter.lo_r = SYN_PRESET[31:0];
    dut.g_counter[10].g_single.u_counter.lo_r = SYN_PRESET[31:0];
    dut.g_counter[11].g_single.u_counter.lo_r = COUNTER_PRESET[31:0];
    col_hist[0] = BIN_PRESET;
    dut.u_col_hist.seen_r[0] = 1'b1;
    dut.u_col_hist.u_ram.g_macro.g_row[0].g_col[0].g_m.u_macro.mem[0] = 64'(BIN_PRESET);
    dut.u_col_hist.u_copy.g_macro.g_row[0].g_col[0].g_m.u_macro.mem[0] = 64'(BIN_PRESET);
    @(posedge clk);
    @(negedge clk);
    $asserton(0, dut);
    fork
      storm(5000, 0, 1'b1);
      begin
        repeat (20) @(negedge clk);
        for (int i = 0; i < 100; i++) check_all_counters();
      end
    join
    settle();
    check_all_counters();
    hist_read(1'b0, 0, 1'b1);
    check(col_hist[0] > 48'h0000_0100_0000, "bin 0 did not cross the low half");
    check(count[1] > 64'h0000_0001_0000_0000, "failing bits did not cross the low half");
    for (int k = CNT_CORRECTED; k <= CNT_SYN_DROP; k++)
    check(count[k] > 64'h0000_0001_0000_0000, $sformatf("counter %0d did not cross the low half", k
          ));
    finish_test("carries", failed_before);

    // Snapshot taken in the cycle of a registered carry
    $display("test 6: LO reads around the low-half wrap");
    failed_before = checks_failed;
    for (int delta = 0; delta < 10; delta++) begin
      start_test();
      $assertoff(0, dut);
      count[0] = 64'hFFFF_FFFF - 64'(25 + delta);
      dut.g_counter[0].g_single.u_counter.lo_r = count[0][31:0];
      @(posedge clk);
      @(negedge clk);
      $asserton(0, dut);
      fork
        storm(80, 0, 1'b0);
        repeat (10) counter_read(0, "failing words");
      join
    end
    finish_test("wrap snapshots", failed_before);

    // Register map, errors and the clear at start
    $display("test 7: register map, errors and clear");
    failed_before = checks_failed;
    state = CH_ERROR;
    chan_err = CERR_TAG;
    isolated = 1'b1;
    reg_read(CH_STATUS, d);
    reg_read(8'h04, d);
    reg_read(8'h58, d);
    reg_read(8'hFC, d);
    reg_read(8'hB4, d);
    reg_read(8'h5C, d);
    reg_read(8'h8A, d);
    reg_read(CH_SYN_POP, d);
    reg_write(CH_STATUS, 32'h1);
    reg_write(CH_FAIL_WORDS_LO, 32'h1);
    reg_write(CH_SYN_STATUS, 32'h1);
    reg_write(CH_SYN_HEAD0, 32'h1);
    reg_write(CH_HEAD4, 32'h1);
    reg_write(CH_CORRECTED_LO, 32'h1);
    reg_write(CH_SYN_POP, 32'h1);
    reg_write(CH_HIST_ADDR, 32'h0001_0005);
    reg_read(CH_HIST_ADDR, d);
    start_test();
    check_all_counters();
    reg_read(CH_FIFO_STATUS, d);
    reg_read(CH_HEAD0, d);
    reg_read(CH_SYN_STATUS, d);
    reg_read(CH_SYN_HEAD0, d);
    reg_read(CH_SYN_HEAD1, d);
    reg_read(CH_HEAD4, d);
    hist_read(1'b0, 0, 1'b1);
    hist_read(1'b1, 5, 1'b1);
    finish_test("register map", failed_before);

    // Reset in mid-storm, then a read in the first cycle after it
    $display("test 8: reset in mid-storm and a read in the first cycle after it");
    failed_before = checks_failed;
    start_test();
    fork
      storm(150, 1, 1'b0);
      begin
        repeat (100) @(negedge clk);
        rst_n <= 1'b0;
        model_on = 1'b0;
      end
    join
    repeat (10) @(negedge clk);
    clear_model();
    hist_index = 0;
    hist_row   = 1'b0;
    rst_n <= 1'b1;
    model_on = 1'b1;
    rbus.valid <= 1'b1;
    rbus.write <= 1'b0;
    rbus.addr  <= CH_FAIL_WORDS_LO;
    do @(posedge clk); while (!rsp.ready);
    begin
      expect_t e;
      e = expected.pop_front();
      check(rsp.rdata == e.data && !rsp.err, $sformatf(
            "first read after reset: 0x%08h, expected 0x%08h", rsp.rdata, e.data));
    end
    @(negedge clk);
    rbus.valid <= 1'b0;
    reg_read(CH_FIFO_STATUS, d);
    reg_read(CH_SYN_STATUS, d);
    reg_read(CH_SYN_HEAD0, d);
    reg_read(CH_HIST_ADDR, d);
    storm(300, 1, 1'b0);
    settle();
    check_all_counters();
    for (int b = 0; b < COL_BINS; b++) hist_read(1'b0, b, 1'b1);
    for (int b = 0; b < ROW_BINS; b++) hist_read(1'b1, b, 1'b1);
    check_fifo_drain(FAIL_FIFO_DEPTH);
    check_syn_drain(syn_fifo.size());
    finish_test("reset", failed_before);

    // Read consecutive bins from one address write
    $display("test 9: histogram bins read in a row after one address write");
    failed_before = checks_failed;
    start_test();
    storm(2000, 1, 1'b0);
    settle();
    for (int row = 0; row < 2; row++) begin
      int bin_count;
      logic [31:0] lo;
      logic [31:0] hi;
      longint unsigned value;
      bin_count = (row != 0) ? ROW_BINS : COL_BINS;
      reg_write(CH_HIST_ADDR, {15'd0, row[0], 16'd0});
      for (int b = 0; b < bin_count; b++) begin
        reg_read(CH_HIST_DATA, lo);
        reg_read(CH_HIST_DATA_HI, hi);
        value = {16'd0, hi[15:0], lo};
        check(value == ((row != 0) ? row_hist[b] : col_hist[b]), $sformatf(
              "%s bin %0d read in a row: %0d, expected %0d",
              (row != 0) ? "row" : "column",
              b,
              value,
              (row != 0) ? row_hist[b] : col_hist[b]
              ));
      end
      reg_read(CH_HIST_ADDR, d);
    end
    finish_test("histogram in a row", failed_before);

    // Discarded reads hold at the top and clear at the start
    $display("test 10: discarded-read counter saturates and clears");
    failed_before = checks_failed;
    start_test();
    $assertoff(0, dut);
    discarded = 64'hFFFF_FE00;
    dut.discarded_r = 32'hFFFF_FE00;
    @(posedge clk);
    @(negedge clk);
    $asserton(0, dut);
    reg_read(CH_DISCARDED, d);
    check(d == 32'hFFFF_FE00, $sformatf("discarded preset reads 0x%08h", d));
    fork
      begin
        for (int i = 0; i < 40; i++) begin
          @(negedge clk);
          discard <= DISCARD_W'($urandom_range(2 ** DISCARD_W - 1, 0));
        end
        @(negedge clk);
        discard <= '0;
      end
      repeat (10) reg_read(CH_DISCARDED, d);
    join
    settle();
    reg_read(CH_DISCARDED, d);
    check(d == 32'hFFFF_FFFF, $sformatf("discarded reads 0x%08h after the top", d));
    @(negedge clk);
    discard <= DISCARD_W'(3);
    @(negedge clk);
    discard <= '0;
    settle();
    reg_read(CH_DISCARDED, d);
    check(d == 32'hFFFF_FFFF, "discarded left the top");
    start_test();
    reg_read(CH_DISCARDED, d);
    check(d == 0, "discarded not cleared by the start");
    @(negedge clk);
    discard <= DISCARD_W'(129);
    @(negedge clk);
    discard <= DISCARD_W'(1);
    @(negedge clk);
    discard <= '0;
    settle();
    reg_read(CH_DISCARDED, d);
    check(d == 130, $sformatf("discarded reads %0d, expected 130", d));
    finish_test("discarded reads", failed_before);

    // Fill the syndrome FIFO, then overflow it by a known number
    $display("test 11: syndrome FIFO fill, overflow and drop count");
    failed_before = checks_failed;
    start_test();
    syn_storm(SYN_FIFO_DEPTH - 1, 0, 100);
    settle();
    reg_read(CH_SYN_STATUS, d);
    check(d == 32'(SYN_FIFO_DEPTH - 1), $sformatf("status 0x%08h one short of full", d));
    syn_storm(1 + 37, 0, 100);
    settle();
    check(count[CNT_SYN_DROP] == 37, $sformatf("model dropped %0d, expected 37", count[CNT_SYN_DROP]
          ));
    check(count[CNT_CORRECTED] + count[CNT_UNCORR] == SYN_FIFO_DEPTH + 37, $sformatf(
          "model counted %0d events", count[CNT_CORRECTED] + count[CNT_UNCORR]));
    check_all_counters();
    reg_read(CH_SYN_STATUS, d);
    check(d == (32'h300 | 32'(SYN_FIFO_DEPTH)), $sformatf("status 0x%08h when overflowed", d));
    reg_read(CH_STATUS, d);
    check(d[18:16] == 3'b000, "syndrome overflow shows in the fail FIFO bits of CH_STATUS");
    check_syn_drain(SYN_FIFO_DEPTH);
    reg_read(CH_SYN_STATUS, d);
    check(d == 32'h200, $sformatf("status 0x%08h after the drain, overflow must stay", d));
    finish_test("syndrome fill and overflow", failed_before);

    // Pops that meet an event at a full, a partly filled and an empty FIFO
    $display("test 12: syndrome pops meeting events");
    failed_before = checks_failed;
    start_test();
    meet_full_seen = 1'b0;
    meet_partial_seen = 1'b0;
    meet_empty_seen = 1'b0;
    syn_storm(SYN_FIFO_DEPTH, 0, 100);
    settle();
    reg_read(CH_SYN_STATUS, d);
    check(d == (32'h100 | 32'(SYN_FIFO_DEPTH)), $sformatf("status 0x%08h when just full", d));
    pop_meets_event(random_event(0));
    settle();
    check(meet_full_seen, "no pop met an event at the full FIFO");
    reg_read(CH_SYN_STATUS, d);
    check(d == (32'h200 | 32'(SYN_FIFO_DEPTH - 1)), $sformatf(
          "status 0x%08h after a pop met an event at the full FIFO", d));
    check(count[CNT_SYN_DROP] == 1, $sformatf("model dropped %0d, expected 1", count[CNT_SYN_DROP]
          ));
    counter_read(CNT_SYN_DROP, "syndromes dropped");
    for (int i = 0; i < SYN_FIFO_DEPTH - 6; i++) reg_write(CH_SYN_POP, 32'd0);
    reg_read(CH_SYN_STATUS, d);
    check(d[6:0] == 5, $sformatf("level %0d after the pops, expected 5", d[6:0]));
    pop_meets_event(random_event(0));
    settle();
    check(meet_partial_seen, "no pop met an event at a partly filled FIFO");
    reg_read(CH_SYN_STATUS, d);
    check(d[6:0] == 5, $sformatf("level %0d after a pop met an event, expected 5", d[6:0]));
    check_syn_drain(5);
    pop_meets_event(random_event(0));
    settle();
    check(meet_empty_seen, "no pop met an event at the empty FIFO");
    reg_read(CH_SYN_STATUS, d);
    check(d[6:0] == 1, $sformatf("level %0d after a pop met an event at the empty FIFO", d[6:0]));
    reg_read(CH_SYN_HEAD0, d);
    reg_read(CH_SYN_HEAD1, d);
    check_syn_drain(1);
    check_all_counters();
    finish_test("syndrome pops meeting events", failed_before);

    // Accesses in the start cycle and events around it
    $display("test 13: start clears the syndrome FIFO and counters");
    failed_before = checks_failed;
    start_test();
    syn_storm(70, 0, 100);
    settle();
    start_with_access(1'b0, CH_CORRECTED_LO);
    reg_read(CH_CORRECTED_HI, d);
    check(d == 0, $sformatf("HI after a LO read in the start cycle reads 0x%08h", d));
    check_all_counters();
    for (int k = CNT_CORRECTED; k <= CNT_SYN_DROP; k++)
    check(count[k] == 0, $sformatf("model counter %0d not cleared", k));
    reg_read(CH_SYN_STATUS, d);
    check(d == 0, $sformatf("status 0x%08h after the start", d));
    syn_storm(20, 0, 100);
    settle();
    start_with_access(1'b0, CH_SYN_HEAD1);
    reg_read(CH_SYN_HEAD0, d);
    check(d == 0, $sformatf("head 0x%08h after the start", d));
    syn_storm(20, 0, 100);
    settle();
    start_with_access(1'b1, CH_SYN_POP);
    reg_read(CH_SYN_STATUS, d);
    check(d == 0, $sformatf("status 0x%08h after a pop in the start cycle", d));
    syn_storm(3, 0, 100);
    settle();
    check_syn_drain(3);
    syn_storm(20, 0, 100);
    settle();
    fork
      begin
        repeat (3) @(negedge clk);
        start_test();
      end
      syn_storm(10, 0, 100);
    join
    settle();
    reg_read(CH_SYN_STATUS, d);
    check(d == 32'd6, $sformatf("status 0x%08h, expected the 6 events after the start", d));
    check_all_counters();
    check_syn_drain(6);
    finish_test("syndrome start", failed_before);

    // One event every cycle with the counters near the low-half wrap
    $display("test 14: one syndrome event every cycle across the low-half wrap");
    failed_before = checks_failed;
    for (int mode = 1; mode <= 2; mode++) begin
      for (int delta = 0; delta < 6; delta++) begin
        start_test();
        $assertoff(0, dut);
        count[CNT_CORRECTED] = 64'hFFFF_FFFF - 64'(25 + delta);
        count[CNT_UNCORR] = 64'hFFFF_FFFF - 64'(30 + delta);
        count[CNT_SYN_DROP] = 64'hFFFF_FFFF - 64'(delta);
        dut.g_counter[9].g_single.u_counter.lo_r = count[CNT_CORRECTED][31:0];
        dut.g_counter[10].g_single.u_counter.lo_r = count[CNT_UNCORR][31:0];
        dut.g_counter[11].g_single.u_counter.lo_r = count[CNT_SYN_DROP][31:0];
        @(posedge clk);
        @(negedge clk);
        $asserton(0, dut);
        fork
          syn_storm(200, mode, 100);
          repeat (8) begin
            counter_read(CNT_CORRECTED, "corrected");
            counter_read(CNT_UNCORR, "uncorrectable");
            counter_read(CNT_SYN_DROP, "syndromes dropped");
          end
        join
        settle();
        check_all_counters();
        check(count[mode==1?CNT_CORRECTED : CNT_UNCORR] > 64'hFFFF_FFFF, $sformatf(
              "mode %0d: severity counter did not cross the low half", mode));
        check(count[CNT_SYN_DROP] > 64'hFFFF_FFFF, "dropped counter did not cross the low half");
      end
    end
    finish_test("syndrome counters every cycle", failed_before);

    // Field placement of the heads, against constants
    $display("test 15: head fields and the check bits of the fail record");
    failed_before = checks_failed;
    start_test();
    begin
      fail_rec_t r;
      syn_evt_t e;
      logic [31:0] ones_k;
      ones_k = (32'd1 << ECC_K) - 1;
      r = '0;
      r.mask = {{ECC_K{1'b1}}, {DATA_W{1'b0}}};
      r.popcount = POP_W'(ECC_K);
      drive_record(r);
      r.mask = {{ECC_K{1'b0}}, {DATA_W{1'b1}}};
      r.popcount = POP_W'(DATA_W);
      drive_record(r);
      r.mask = '0;
      r.mask[CW_W-1] = 1'b1;
      r.mask[DATA_W] = 1'b1;
      r.mask[DATA_W-1] = 1'b1;
      r.popcount = 3;
      drive_record(r);
      settle();
      reg_read(CH_HEAD4, d);
      check(d == ones_k, $sformatf("HEAD4 0x%08h for a check-bit mask", d));
      reg_read(CH_HEAD1, d);
      check(d == 0, $sformatf("HEAD1 0x%08h for a check-bit mask", d));
      reg_read(CH_HEAD3, d);
      check(d == 0, $sformatf("HEAD3 0x%08h for a check-bit mask", d));
      reg_write(CH_FIFO_POP, 32'd0);
      reg_read(CH_HEAD4, d);
      check(d == 0, $sformatf("HEAD4 0x%08h for a data mask", d));
      reg_read(CH_HEAD1, d);
      check(d == 32'hFFFF_FFFF, $sformatf("HEAD1 0x%08h for a data mask", d));
      reg_read(CH_HEAD3, d);
      check(d == ((DATA_W > 32) ? 32'hFFFF_FFFF : 32'd0), $sformatf(
            "HEAD3 0x%08h for a data mask", d));
      reg_write(CH_FIFO_POP, 32'd0);
      reg_read(CH_HEAD4, d);
      check(d == (32'd1 << (ECC_K - 1)) + 1, $sformatf("HEAD4 0x%08h for the edge bits", d));
      reg_read(CH_HEAD3, d);
      check(d == ((DATA_W > 32) ? 32'h8000_0000 : 32'd0), $sformatf(
            "HEAD3 0x%08h for the edge bits", d));
      reg_read(CH_HEAD1, d);
      check(d == ((DATA_W > 32) ? 32'd0 : 32'h8000_0000), $sformatf(
            "HEAD1 0x%08h for the edge bits", d));
      reg_write(CH_FIFO_POP, 32'd0);
      reg_read(CH_HEAD4, d);
      check(d == 0, $sformatf("HEAD4 0x%08h with the FIFO empty", d));

      e.bank = BANK_W'(5);
      e.row = 17'h1_ABCD;
      e.col = 6'h2D;
      e.severity = SEV_RESERVED;
      e.syndrome = '1;
      e.parity_err = 1'b1;
      e.pattern = 8'hC3;
      e.pc = 9'h1A5;
      drive_event(e);
      settle();
      reg_read(CH_SYN_HEAD0, d);
      check(d == 32'h8000_0000 + 5 * 2 ** 23 + 'h2D * 2 ** 17 + 'h1_ABCD, $sformatf(
            "SYN_HEAD0 0x%08h", d));
      reg_read(CH_SYN_HEAD1, d);
      check(d == 'h1A5 * 2 ** 20 + 'hC3 * 2 ** 12 + 2 ** 10 + 3 * 2 ** 8 + ones_k, $sformatf(
            "SYN_HEAD1 0x%08h", d));
      check_all_counters();
      check(count[CNT_UNCORR] == 1 && count[CNT_CORRECTED] == 0,
            "severity 3 not counted as uncorrectable");
      check_syn_drain(1);
    end
    finish_test("head fields", failed_before);

    // Returns from six cycles before a start to two after it
    $display("test 16: events of returns around a start");
    failed_before = checks_failed;
    for (int p = -6; p <= 2; p++) events_at_start(p, p, 1'b0);
    events_at_start(-4, -3, 1'b0);
    events_at_start(-6, 2, 1'b0);
    events_at_start(-5, -4, 1'b1);
    finish_test("events at a start", failed_before);

    $display("%0d checks passed, %0d checks failed", checks_passed, checks_failed);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "logger bench failed");
    $finish;
  end

endmodule
