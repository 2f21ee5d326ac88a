// Channel scoreboard

`timescale 1ps / 1ps

module aq_scoreboard
  import aq_pkg::*;
  import aq_ref_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  i_row_valid,
    input logic                  i_row_ready,
    input row_cmd_e              i_row_cmd,
    input logic     [BANK_W-1:0] i_row_bank,
    input logic     [ ROW_W-1:0] i_row_addr,
    input logic                  i_col_valid,
    input logic                  i_col_ready,
    input logic                  i_col_write,
    input logic     [BANK_W-1:0] i_col_bank,
    input logic     [ COL_W-1:0] i_col_addr,
    input logic     [DATA_W-1:0] i_col_wdata,
    input logic     [PORT_TAG_W-1:0] i_col_tag,
    input logic                  i_col_pair,
    input logic                  i_col_bypass,
    input logic     [ ECC_K-1:0] i_col_wcheck,
    input logic                  i_rd_valid,
    input logic     [DATA_W-1:0] i_rd_data,
    input logic     [ PAR_W-1:0] i_rd_par,
    input logic     [PORT_TAG_W-1:0] i_rd_tag,
    input logic     [ ECC_K-1:0] i_rd_check,
    input sev_e                  i_rd_sev,
    input logic                  i_rd_cpar
);

  // Outstanding read as the comparator sees it
  typedef struct {
    longint issue;
    logic [PORT_TAG_W-1:0] tag;
    logic [CW_W-1:0] expected;
    bit compare;
    bit reread_ok;
    bit reread;
    int bank;
    int row;
    int col;
    int pattern;
    int pc;
  } pending_t;

  // Word in classing
  typedef struct {
    int bank;
    int row;
    int col;
    logic [CW_W-1:0] expected;
    logic [CW_W-1:0] mask;
    bit parity_err;
    bit differs;
    int requests;
    int answers;
    longint report;
    int pattern;
    int pc;
  } classing_t;

  aq_ref_model reference;
  bit active = 0;
  int unsigned reread_count = 0;
  int unsigned rd_latency = 8;
  int unsigned rd_timeout = 255;
  bit quiet = 0;
  bit check_data = 1;

  // Re-read flag of the RD in this cycle, driven by the testbench when it can see it
  logic reread_in = 0;
  bit reread_probe = 0;

  longint cycle = 0;
  int op_index = 0;
  int open_row[BANKS];
  bit pair_partner_due = 0;
  pending_t outstanding[$];
  classing_t classing[$];
  fail_record_t records[$];
  syn_event_t syn_events[$];
  bit ecc_on = 0;
  ch_err_e error = CERR_NONE;
  longint error_cycle = -1;
  int outstanding_at_error = 0;
  int classing_at_error = 0;
  int unsigned errors = 0;
  bit ended = 0;

  // Expected counters
  longint unsigned fail_words = 0;
  longint unsigned fail_bits = 0;
  longint unsigned parity_errors = 0;
  longint unsigned late = 0;
  longint unsigned spurious = 0;
  longint unsigned stale = 0;
  int unsigned generation = 0;
  longint unsigned intermittent = 0;
  longint unsigned rereads = 0;
  longint unsigned reread_issues = 0;
  longint unsigned originals = 0;
  longint unsigned passed_originals = 0;
  longint unsigned writes_seen = 0;
  longint unsigned pauses_seen = 0;
  longint unsigned pauses_checked = 0;
  longint unsigned stream_mismatches = 0;
  longint unsigned corrected = 0;
  longint unsigned uncorrectable = 0;

  // Pause window check
  longint pause_prea = -1;
  longint pause_lengths[$];
  bit pause_armed = 0;
  bit aborted = 0;
  longint abort_cycle = -1;
  longint pause_shortfall = 0;
  bit prea_drained = 0;
  bit refresh_owed = 0;
  longint first_command = -1;
  longint last_ref = -1;
  int outstanding_before = 0;
  int classing_before = 0;
  bit column_was_reread = 0;

  function automatic void mismatch(string text);
    errors++;
    if (!quiet && errors <= 20) $display("ERROR sb ch%0d cycle %0d: %s", CHANNEL, cycle, text);
  endfunction

  // launched is set when the channel will see the start, which advances the tag generation
  function automatic void start(aq_ref_model model, int unsigned reread, int unsigned latency,
                                int unsigned timeout, bit launched = 1);
    if (launched) generation = (generation + 1) % (1 << GEN_W);
    reference = model;
    reread_count = reread;
    ecc_on = (model != null) && model.cfg.ecc_on;
    rd_latency = latency;
    rd_timeout = timeout;
    active = 1;
    op_index = 0;
    outstanding.delete();
    classing.delete();
    records.delete();
    syn_events.delete();
    corrected = 0;
    uncorrectable = 0;
    error = CERR_NONE;
    error_cycle = -1;
    outstanding_at_error = 0;
    classing_at_error = 0;
    ended = 0;
    fail_words = 0;
    fail_bits = 0;
    parity_errors = 0;
    late = 0;
    spurious = 0;
    stale = 0;
    intermittent = 0;
    rereads = 0;
    reread_issues = 0;
    originals = 0;
    passed_originals = 0;
    writes_seen = 0;
    pauses_seen = 0;
    pauses_checked = 0;
    stream_mismatches = 0;
    pair_partner_due = 0;
    pause_armed = 0;
    pause_lengths.delete();
    aborted = 0;
    abort_cycle = -1;
    pause_prea = -1;
    pause_shortfall = 0;
    prea_drained = 0;
    refresh_owed = 0;
    first_command = -1;
    last_ref = -1;
    skip_markers();
  endfunction

  function automatic int popcount(logic [CW_W-1:0] value);
    int count = 0;
    for (int i = 0; i < CW_W; i++) count += value[i];
    return count;
  endfunction

  // Step over pause and end markers in the reference stream
  function automatic void skip_markers();
    while (reference != null && op_index < reference.ops.size() &&
           reference.ops[op_index].kind inside {OPK_PAUSE, OPK_END}) begin
      if (reference.ops[op_index].kind == OPK_PAUSE) begin
        pause_armed = 1;
        pause_lengths.push_back(reference.ops[op_index].pause_m1 + 1);
        pauses_seen++;
      end else ended = 1;
      op_index++;
    end
  endfunction

  function automatic void add_record(int bank, int row, int col, logic [CW_W-1:0] mask,
                                     int pattern, int pc, fail_class_e fclass, bit parity_err);
    fail_record_t r;
    r.bank = bank;
    r.row = row;
    r.col = col;
    r.mask = mask;
    r.popcount = popcount(mask);
    r.pattern = pattern;
    r.pc = pc;
    r.fclass = fclass;
    r.parity_err = parity_err;
    records.push_back(r);
    fail_words++;
    fail_bits += r.popcount;
    if (fclass == CLS_INTERMITTENT) intermittent++;
  endfunction

  // Syndrome event of a compared original read with ECC on
  function automatic void add_event(pending_t head, bit parity_bad);
    syn_event_t e;
    e.bank = head.bank;
    e.row = head.row;
    e.col = head.col;
    e.severity = i_rd_sev;
    e.syndrome = i_rd_check;
    e.parity_err = parity_bad;
    e.pattern = head.pattern;
    e.pc = head.pc;
    syn_events.push_back(e);
    if (i_rd_sev == SEV_CORRECTED) corrected++;
    else uncorrectable++;
  endfunction

  function automatic void raise(ch_err_e code);
    if (error != CERR_NONE) return;
    error = code;
    error_cycle = cycle;
    outstanding_at_error = outstanding.size();
    classing_at_error = classing.size();
  endfunction

  // Column handshake
  function automatic void column(bit is_write);
    int bank = int'(i_col_bank);
    int row = open_row[bank];
    int col = int'(i_col_addr);
    ref_op_t expected_op;
    bit is_reread = 0;
    column_was_reread = 0;
    if (reference != null && i_col_bypass !== !ecc_on)
      mismatch($sformatf("%s b%0d r%0d c%0d with o_col_bypass %b in a test with ECC %s",
                         is_write ? "WR" : "RD", bank, row, col, i_col_bypass, ecc_on ? "on" : "off"));

    if (reread_probe && !is_write && reread_in) begin
      int owed = -1;
      foreach (classing[i]) begin
        if (classing[i].requests < int'(reread_count)) begin
          owed = i;
          break;
        end
      end
      if (owed < 0)
        mismatch($sformatf("re-read of b%0d r%0d c%0d with no word owed one", bank, row, col));
      else if (classing[owed].bank != bank || classing[owed].row != row ||
               classing[owed].col != col)
        mismatch($sformatf(
                 "re-read of b%0d r%0d c%0d, expected b%0d r%0d c%0d",
                 bank,
                 row,
                 col,
                 classing[owed].bank,
                 classing[owed].row,
                 classing[owed].col
                 ));
      else if (cycle < classing[owed].report)
        mismatch($sformatf("re-read before the report cycle %0d", classing[owed].report));
      if (pair_partner_due) mismatch("re-read between the two commands of a pair");
      if (owed < 0) return;
      is_reread = 1;
    end else if (!reread_probe && !is_write && classing.size() > 0) begin
      // Without the flag, a read of the owed word after its report cycle is taken as a re-read
      foreach (classing[i]) begin
        if (classing[i].requests < int'(reread_count)) begin
          if (classing[i].bank == bank && classing[i].row == row && classing[i].col == col &&
              cycle >= classing[i].report && !pair_partner_due)
            is_reread = 1;
          break;
        end
      end
    end

    if (is_reread) begin
      pending_t p;
      foreach (classing[i]) begin
        if (classing[i].requests < int'(reread_count)) begin
          classing[i].requests++;
          p.expected = classing[i].expected;
          p.pattern = classing[i].pattern;
          p.pc = classing[i].pc;
          break;
        end
      end
      p.issue = cycle;
      p.tag = i_col_tag;
      p.compare = 1;
      p.reread_ok = 0;
      p.reread = 1;
      p.bank = bank;
      p.row = row;
      p.col = col;
      outstanding.push_back(p);
      reread_issues++;
      column_was_reread = 1;
      return;
    end

    if (reference == null || op_index >= reference.ops.size()) begin
      mismatch($sformatf("%s beyond the end of the reference stream", is_write ? "WR" : "RD"));
      stream_mismatches++;
      return;
    end
    expected_op = reference.ops[op_index];
    op_index++;
    if ((expected_op.kind == OPK_WRITE) != is_write || expected_op.bank != bank ||
        expected_op.row != row || expected_op.col != col ||
        (is_write && check_data && expected_op.data != {i_col_wcheck, i_col_wdata})) begin
      stream_mismatches++;
      mismatch($sformatf(
               "op %0d: saw %s b%0d r%0d c%0d d%h, expected %s b%0d r%0d c%0d d%h pc %0d",
               op_index - 1,
               is_write ? "WR" : "RD",
               bank,
               row,
               col,
               {i_col_wcheck, i_col_wdata},
               expected_op.kind.name(),
               expected_op.bank,
               expected_op.row,
               expected_op.col,
               expected_op.data,
               expected_op.pc
               ));
    end
    if (expected_op.pair_first != i_col_pair && !(expected_op.pair_first && op_index < reference.ops.size() && reference.ops[op_index].kind != OPK_READ && reference.ops[op_index].kind != OPK_WRITE))
      mismatch(
          $sformatf(
          "op %0d: pair flag %0d, expected %0d", op_index - 1, i_col_pair, expected_op.pair_first));
    if (is_write) writes_seen++;
    else begin
      pending_t p;
      p.issue = cycle;
      p.tag = i_col_tag;
      p.expected = expected_op.data;
      p.compare = expected_op.compare;
      p.reread_ok = expected_op.reread_ok;
      p.reread = 0;
      p.bank = bank;
      p.row = row;
      p.col = col;
      p.pattern = expected_op.pattern;
      p.pc = expected_op.pc;
      outstanding.push_back(p);
      originals++;
    end
    skip_markers();
  endfunction

  // Return in port cycle p
  function automatic void read_return();
    pending_t head;
    logic [CW_W-1:0] mask;
    bit parity_bad;
    longint age;

    // A return of another generation is stale, spurious and never compared
    if (i_rd_tag[PORT_TAG_W-1:TAG_W] != GEN_W'(generation)) begin
      spurious++;
      stale++;
      return;
    end
    if (error != CERR_NONE || outstanding.size() == 0) begin
      spurious++;
      return;
    end
    head = outstanding[0];
    age  = cycle - head.issue;
    if (i_rd_tag != head.tag) begin
      raise(CERR_TAG);
      return;
    end
    void'(outstanding.pop_front());
    if (age > longint'(rd_latency)) late++;
    parity_bad = byte_parity(i_rd_data) != i_rd_par || check_parity(i_rd_check, i_rd_sev) != i_rd_cpar;
    if (parity_bad) parity_errors++;

    // Bypass compares the whole codeword, ECC on the data bits alone
    if (ecc_on) mask = {ECC_K'(0), i_rd_data ^ head.expected[DATA_W-1:0]};
    else mask = {i_rd_check, i_rd_data} ^ head.expected;
    if (ecc_on && !head.reread && head.compare && i_rd_sev != SEV_NONE)
      add_event(head, parity_bad);

    if (head.reread) begin
      rereads++;
      foreach (classing[i]) begin
        if (classing[i].answers < classing[i].requests) begin
          classing[i].answers++;
          if (mask != classing[i].mask) classing[i].differs = 1;
          if (classing[i].answers == int'(reread_count)) begin
            add_record(classing[i].bank, classing[i].row, classing[i].col, classing[i].mask,
                       classing[i].pattern, classing[i].pc,
                       classing[i].differs ? CLS_INTERMITTENT : CLS_STABLE, classing[i].parity_err);
            classing.delete(i);
          end
          break;
        end
      end
      return;
    end

    if (!head.compare || mask == '0 || !check_data) begin
      passed_originals++;
      return;
    end
    if (reread_count == 0)
      add_record(head.bank, head.row, head.col, mask, head.pattern, head.pc, CLS_NONE, parity_bad);
    else if (!head.reread_ok)
      add_record(head.bank, head.row, head.col, mask, head.pattern, head.pc, CLS_UNCLASSED,
                 parity_bad);
    else begin
      classing_t c;
      c.bank = head.bank;
      c.row = head.row;
      c.col = head.col;
      c.expected = head.expected;
      c.mask = mask;
      c.parity_err = parity_bad;
      c.differs = 0;
      c.requests = 0;
      c.answers = 0;
      c.report = cycle + 3;
      c.pattern = head.pattern;
      c.pc = head.pc;
      classing.push_back(c);
    end
  endfunction

  // Latest cycle in which the refresh of this test falls due. The start cycle is internal, so the
  // first interval is taken from the first command, which bounds it from above.
  function automatic longint refresh_due();
    if (last_ref >= 0) return last_ref + reference.cfg.t_refi;
    return first_command + reference.cfg.t_refi;
  endfunction

  // A PREA seen past a pause marker is the pause's own PREA unless a REF follows it. At the
  // pause's PREA every read must have returned and every re-read must have been answered.
  function automatic void pause_prea_seen();
    pause_prea   = cycle;
    prea_drained = (outstanding_before == 0) && (classing_before == 0);
  endfunction

  // An ABORT ends a pause at once and drops the pauses not yet reached, so from then on only the
  // drain at a pause PREA is checked
  function automatic void abort_requested();
    aborted = 1;
    abort_cycle = cycle;
  endfunction

  // First command after the pause PREA confirms it, then the drain, the length and an owed refresh
  function automatic void pause_confirmed(string command);
    longint prea = pause_prea;
    longint pause_length = pause_lengths.pop_front();
    longint after = prea + pause_length + 1;
    if (!prea_drained)
      mismatch($sformatf("pause PREA at cycle %0d with reads or re-reads still owed", prea));
    pauses_checked++;
    pause_prea  = -1;
    pause_armed = pause_lengths.size() > 0;
    if (aborted) begin
      pause_lengths.delete();
      pause_armed = 0;
      return;
    end
    if (cycle < after) begin
      pause_shortfall = after - cycle;
      mismatch($sformatf(
               "%s %0d cycles after the pause PREA, pause %0d", command, cycle - prea, pause_length
               ));
    end
    if (reference.cfg.t_refi != 0 && refresh_due() + 1 <= after) begin
      if (command != "ROW_PREA")
        mismatch($sformatf(
                 "refresh owed since cycle %0d, first command after the pause is %s",
                 refresh_due(),
                 command
                 ));
      else refresh_owed = 1;
    end
  endfunction

  // Row handshake against the pause and the owed refresh
  function automatic void pause_row();
    string command = i_row_cmd.name();
    if (refresh_owed) begin
      if (i_row_cmd != ROW_REF)
        mismatch($sformatf("%s before the REF owed after the pause", command));
      refresh_owed = 0;
    end
    if (i_row_cmd == ROW_REF && pause_armed && reference.cfg.t_refi == 0)
      mismatch("REF in a test with a pause, but the reference has no refresh timing");
    if (pause_prea >= 0) begin
      if (i_row_cmd == ROW_REF) pause_prea = -1;
      else begin
        pause_confirmed(command);

        // Open the next pause of a run of pauses with this PREA
        if (pause_armed && i_row_cmd == ROW_PREA) pause_prea_seen();
      end
    end else if (pause_armed && i_row_cmd == ROW_PREA) pause_prea_seen();
    if (i_row_cmd == ROW_REF) last_ref = cycle;
  endfunction

  // Column handshake against the pause and the owed refresh, before the stream is followed
  function automatic void pause_column();
    if (refresh_owed) begin
      mismatch("column command before the REF owed after the pause");
      refresh_owed = 0;
    end
    if (pause_prea >= 0) pause_confirmed(i_col_write ? "WR" : "RD");
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      generation = 0;
      outstanding.delete();
      classing.delete();
      pair_partner_due = 0;
    end else if (active) begin
      outstanding_before = outstanding.size();
      classing_before = classing.size();
      if (first_command < 0 && (i_row_valid && i_row_ready || i_col_valid && i_col_ready))
        first_command = cycle;

      // Timeout of the head
      if (error == CERR_NONE && outstanding.size() > 0 &&
          cycle - outstanding[0].issue > longint'(rd_timeout)) begin
        raise(CERR_READ_TIMEOUT);
        if (i_rd_valid) spurious++;
      end else if (i_rd_valid) read_return();

      // Row lane
      if (i_row_valid && i_row_ready) begin
        if (reference != null) pause_row();
        if (i_row_cmd == ROW_ACT) open_row[int'(i_row_bank)] = int'(i_row_addr);
      end

      // Column lane
      if (i_col_valid && i_col_ready) begin
        bit waiting;
        if (reference != null) pause_column();
        waiting = pause_armed;
        column(i_col_write);
        if (waiting && !column_was_reread)
          mismatch("operation past a pause marker issued with no pause PREA before it");
        pair_partner_due = i_col_pair;
      end else if (pair_partner_due && !(i_col_valid && !i_col_ready)) pair_partner_due = 0;
    end
  end

  function automatic longint unsigned dropped();
    return (records.size() > FAIL_FIFO_DEPTH) ? records.size() - FAIL_FIFO_DEPTH : 0;
  endfunction

  function automatic longint unsigned syn_dropped();
    return (syn_events.size() > SYN_FIFO_DEPTH) ? syn_events.size() - SYN_FIFO_DEPTH : 0;
  endfunction

  function automatic syn_event_t event_at(int index);
    return syn_events[index];
  endfunction

  function automatic int event_count();
    return syn_events.size();
  endfunction

  function automatic sb_counts_t counts();
    sb_counts_t c;
    c.fail_words = fail_words;
    c.fail_bits = fail_bits;
    c.parity = parity_errors;
    c.late = late;
    c.spurious = spurious;
    c.intermittent = intermittent;
    c.rereads = rereads;
    c.dropped = dropped();
    c.originals = originals;
    c.reread_issues = reread_issues;
    c.corrected = corrected;
    c.uncorrectable = uncorrectable;
    c.syn_events = syn_events.size();
    c.syn_dropped = syn_dropped();
    c.error = int'(error);
    c.errors = errors;
    c.complete = stream_complete();
    return c;
  endfunction

  // Original reads that end with neither a pass nor a record, which only an error leaves
  function automatic longint unsigned discarded();
    return originals - passed_originals - records.size();
  endfunction

  function automatic fail_record_t record_at(int index);
    return records[index];
  endfunction

  function automatic int record_count();
    return records.size();
  endfunction

  // Every column operation of the stream issued
  function automatic bit stream_complete();
    return reference != null && op_index >= reference.ops.size();
  endfunction

endmodule
