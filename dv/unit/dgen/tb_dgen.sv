// Data generator and Eulerian ROM testbench

module tb_dgen;
  import aq_pkg::*;

  localparam int unsigned SEED = 32'hd6e0_0b17;
  localparam int unsigned OPS = 20000;

  logic                       clk = 1'b0;
  logic                       rst_n;
  cfg_t                       cfg;
  logic                       flush;
  logic                       in_valid;
  logic                       in_ready;
  gen_op_t                    in_op;
  logic                       out_valid;
  logic                       out_ready;
  chan_op_t                   out_op;

  logic                       rom5;
  logic     [  PAT_IDX_W-1:0] rom_index;
  logic     [EULER_VEC_W-1:0] rom_vector;
  logic                       rom_valid;
  logic                       group_half;
  logic     [            2:0] group_class;
  logic                       group_valid;

  int                         passed = 0;
  int                         failed = 0;

  always #5 clk = !clk;

  aq_dgen u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .i_cfg     (cfg),
      .i_flush   (flush),
      .i_op_valid(in_valid),
      .o_op_ready(in_ready),
      .i_op      (in_op),
      .o_op_valid(out_valid),
      .i_op_ready(out_ready),
      .o_op      (out_op)
  );

  aq_euler_rom u_rom (
      .i_rom5  (rom5),
      .i_index (rom_index),
      .o_vector(rom_vector),
      .o_valid (rom_valid)
  );

  aq_two_group_table u_group (
      .i_index(rom_index),
      .i_half (group_half),
      .o_class(group_class),
      .o_valid(group_valid)
  );

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // Expected channel operation, from the data generator's rules
  function automatic chan_op_t expected(input gen_op_t op);
    chan_op_t e;
    bit word_tc;
    e = '0;
    e.kind = op.kind;
    e.bank = op.bank;
    e.row = op.row;
    e.col = op.col;
    e.compare = op.compare;
    e.reread_ok = op.reread_ok;
    e.pair_first = op.pair_first;
    e.pattern = op.pattern;
    e.pc = op.pc;
    word_tc = ($countones(op.prow & cfg.tc.row_mask) % 2) ^
        ($countones(op.pcol & cfg.tc.col_mask) % 2) ^ cfg.tc.invert;
    case (op.kind)
      OPK_READ, OPK_WRITE:
      for (int b = 0; b < CW_W; b++) begin
        e.data[b] = op.value ^ word_tc ^ ($countones(b & cfg.tc.bit_mask) % 2);
      end
      OPK_PAUSE: e.data = CW_W'(op.pause_m1);
      default:   e.data = '0;
    endcase
    return e;
  endfunction

  function automatic gen_op_t random_op();
    gen_op_t op;
    op.kind = op_kind_e'($urandom_range(0, 3));
    if ($urandom_range(0, 3) != 0) op.kind = op_kind_e'($urandom_range(0, 1));
    op.bank = BANK_W'($urandom);
    op.row = ROW_W'($urandom);
    op.col = COL_W'($urandom);
    op.prow = ROW_W'($urandom);
    op.pcol = COL_W'($urandom);
    op.value = 1'($urandom);
    op.compare = 1'($urandom);
    op.reread_ok = 1'($urandom);
    op.pair_first = 1'($urandom);
    op.pattern = PAT_IDX_W'($urandom);
    op.pc = PC_W'($urandom);
    op.pause_m1 = $urandom;
    return op;
  endfunction

  function automatic void random_tc(input int mode);
    cfg = '0;
    case (mode)
      0: ;
      1: cfg.tc.invert = 1'b1;
      2: cfg.tc.row_mask = ROW_W'(2);
      3: cfg.tc.bit_mask = TC_BIT_W'(1);
      // The top mask bit alone splits the check mats from the data mats
      4: cfg.tc.bit_mask = TC_BIT_W'(DATA_W);
      5: cfg.tc.bit_mask = TC_BIT_W'(DATA_W + 1);
      default: begin
        cfg.tc.row_mask = ROW_W'($urandom);
        cfg.tc.col_mask = COL_W'($urandom);
        cfg.tc.bit_mask = TC_BIT_W'($urandom);
        cfg.tc.invert   = 1'($urandom);
      end
    endcase
  endfunction

  // Stream operations through the stage with backpressure and flushes
  task automatic run_stream();
    chan_op_t sent[$];
    int received = 0;
    int issued = 0;
    gen_op_t next_op;
    chan_op_t want;
    next_op = random_op();
    while (received < OPS) begin
      @(negedge clk);
      if (issued % 1000 == 999 && $urandom_range(0, 1) == 1) random_tc(6);
      out_ready = 1'($urandom_range(0, 3) != 0);
      flush = ($urandom_range(0, 499) == 0);
      in_valid = 1'($urandom_range(0, 4) != 0);
      in_op = next_op;
      @(posedge clk);
      if (out_valid && out_ready && !flush) begin
        want = sent.pop_front();
        check(out_op === want, $sformatf(
              "op %0d: kind %0d data %h, expected %h", received, out_op.kind, out_op.data, want.data
              ));
        received++;
      end
      if ($urandom_range(0, 1999) == 0) begin
        @(negedge clk);
        rst_n = 0;
        in_valid = 0;
        repeat (2) begin
          @(negedge clk);
          check(!out_valid && !in_ready, "ports closed in reset");
        end
        rst_n = 1;
        check(!out_valid && !in_ready, "closed in the first cycle after reset");
        @(negedge clk);
        check(in_ready, "ready after reset");
        sent.delete();
        continue;
      end
      if (flush) begin
        sent.delete();
      end else if (in_valid && in_ready) begin
        sent.push_back(expected(in_op));
        issued++;
        next_op = random_op();
      end
      #1;
      if (received % 5000 == 0 && out_valid && out_ready) begin
        $display("stream: %0d operations checked, %0d passed, %0d failed", received, passed,
                 failed);
      end
    end
    @(negedge clk);
    in_valid = 0;
    flush = 1;
    @(negedge clk);
    flush = 0;
    check(!out_valid, "no output after a flush");
  endtask

  // Check one Eulerian table
  task automatic check_table(input bit five, input int nodes, input int bits);
    int unsigned walk[$];
    bit used[int unsigned];
    rom5 = five;
    for (int index = 0; index < 256; index++) begin
      rom_index = PAT_IDX_W'(index);
      #1;
      check(rom_valid == (index < nodes), $sformatf("rom%0d index %0d valid", bits, index));
      if (index < nodes) begin
        walk.push_back(rom_vector);
        check((rom_vector >> bits) == 0, $sformatf("rom%0d index %0d width", bits, index));
      end
    end
    check(walk[0] == 0 && walk[nodes-1] == 0, $sformatf("rom%0d starts and ends at 0", bits));
    for (int i = 1; i < nodes; i++) begin
      int unsigned arc = walk[i-1] * 64 + walk[i];
      check($countones(walk[i-1] ^ walk[i]) == 1, $sformatf(
            "rom%0d nodes %0d and %0d differ in one bit", bits, i - 1, i));
      check(!used.exists(arc), $sformatf("rom%0d arc %0d used once", bits, i));
      used[arc] = 1;
    end
    check(used.num() == bits * (1 << bits), $sformatf("rom%0d covers %0d arcs", bits, used.num()));
    $display("rom%0d: %0d nodes checked, %0d passed, %0d failed", bits, nodes, passed, failed);
  endtask

  // Replay the two-group writes and collect the arcs of the eight neighborhoods
  task automatic check_two_group();
    int writes[$];
    bit [7:0] vector;
    bit seen[8][32][5];
    int arcs[8];
    for (int index = 0; index < 256; index++) begin
      for (int half = 0; half < 2; half++) begin
        rom_index  = PAT_IDX_W'(index);
        group_half = 1'(half);
        #1;
        check(group_valid == (index >= 1 && index <= TWO_GROUP_ENTRIES), $sformatf(
              "two-group index %0d valid", index));
        if (group_valid) writes.push_back(int'(group_class));
      end
    end
    check(writes.size() == 258, $sformatf("two-group has %0d writes", writes.size()));
    vector = '0;
    foreach (writes[i]) begin
      for (int base = 0; base < 8; base++) begin
        int members[5];
        int state;
        int flipped;
        members[0] = base;
        for (int m = 0; m < 4; m++) members[m+1] = (base < 4) ? 4 + m : m;
        state   = 0;
        flipped = -1;
        for (int m = 0; m < 5; m++) begin
          state |= int'(vector[members[m]]) << m;
          if (members[m] == writes[i]) flipped = m;
        end
        if (flipped >= 0) seen[base][state][flipped] = 1'b1;
      end
      vector[writes[i]] = !vector[writes[i]];
    end
    check(vector == '0, "two-group writes return to the all-zero vector");
    for (int base = 0; base < 8; base++) begin
      arcs[base] = 0;
      for (int state = 0; state < 32; state++) begin
        for (int m = 0; m < 5; m++) arcs[base] += int'(seen[base][state][m]);
      end
      check(arcs[base] == 160, $sformatf("two-group base class %0d saw %0d of 160 arcs", base,
                                         arcs[base]));
    end
    $display("two-group: %0d writes, arcs per neighborhood %p, %0d passed, %0d failed",
             writes.size(), arcs, passed, failed);
  endtask

  // Fixed maps with known words
  task automatic run_directed();
    gen_op_t op;
    chan_op_t got;
    logic [CW_W-1:0] alternate;
    logic [CW_W-1:0] check_mats;
    alternate = CW_W'({(CW_W + 1) / 2{2'b10}});
    check_mats = {{ECC_K{1'b1}}, {DATA_W{1'b0}}};
    op = '0;
    op.kind = OPK_WRITE;
    out_ready = 1;
    for (int mode = 0; mode < 6; mode++) begin
      random_tc(mode);
      for (int level = 0; level < 2; level++) begin
        for (int row_index = 0; row_index < 4; row_index++) begin
          op.value = 1'(level);
          op.prow  = ROW_W'(row_index);
          @(negedge clk);
          in_valid = 1;
          in_op = op;
          @(negedge clk);
          in_valid = 0;
          got = out_op;
          case (mode)
            0: check(got.data == {CW_W{1'(level)}}, "plain map");
            1: check(got.data == {CW_W{!1'(level)}}, "inverted map");
            2:
            check(got.data == {CW_W{1'(level) ^ 1'(row_index >> 1)}}, "complement 2-3 word lines");
            3:
            check(got.data == (alternate ^ {CW_W{1'(level)}}), $sformatf(
                  "alternating codeword bits: %h", got.data));
            4:
            check(got.data == (check_mats ^ {CW_W{1'(level)}}), $sformatf(
                  "check mats of their own polarity: %h", got.data));
            default:
            check(got.data == (check_mats ^ alternate ^ {CW_W{1'(level)}}), $sformatf(
                  "check mats of their own polarity with alternating bits: %h", got.data));
          endcase
        end
      end
    end
    $display("directed: %0d passed, %0d failed", passed, failed);
  endtask

  initial begin
    void'($urandom(SEED));
    rst_n = 0;
    flush = 0;
    in_valid = 0;
    in_op = '0;
    out_ready = 1;
    random_tc(0);
    repeat (3) @(negedge clk);
    rst_n = 1;

    check_table(1'b0, EULER4_NODES, 4);
    check_table(1'b1, EULER5_NODES, 5);
    check_two_group();
    run_directed();
    random_tc(6);
    run_stream();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "dgen bench failed");
    $finish;
  end

endmodule
