// Scheduler timing harness random run

module aq_sched_timing_formal_tb;

  import aq_pkg::*;

  localparam int unsigned SEGMENTS = 20;
  localparam int unsigned SEGMENT_CYCLES = 1500;
  localparam int unsigned OPS_PER_SEGMENT = 200;

  logic clk;
  logic rst_n;
  timing_t timing;
  logic [REREAD_W-1:0] reread_count;
  logic start;
  logic op_valid;
  chan_op_t op;
  logic rd_room;
  logic release_valid;
  word_addr_t release_addr;
  logic drained;
  logic row_ready;
  logic col_ready;
  word_addr_t release_queue[$];
  int unsigned release_due[$];
  int unsigned ops_sent;
  int unsigned now;
  int unsigned acts;
  int unsigned columns;
  int unsigned ended_segments;

  aq_sched_timing_formal u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_t_rcd        (timing.t_rcd),
      .i_t_rp         (timing.t_rp),
      .i_t_ras        (timing.t_ras),
      .i_t_wr         (timing.t_wr),
      .i_t_rfc        (timing.t_rfc),
      .i_t_refi       (timing.t_refi),
      .i_reread_count (reread_count),
      .i_start        (start),
      .i_abort        (1'b0),
      .i_isolate      (1'b0),
      .i_op_valid     (op_valid),
      .i_op           (op),
      .i_rd_room      (rd_room),
      .i_reread_valid (1'b0),
      .i_reread       ('0),
      .i_release_valid(release_valid),
      .i_release_addr (release_addr),
      .i_drained      (drained),
      .i_stop         (1'b0),
      .i_row_ready    (row_ready),
      .i_col_ready    (col_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Make the next operation, with the end marker last
  function automatic chan_op_t next_op(input int unsigned index);
    chan_op_t result;
    result = '0;
    if (index == OPS_PER_SEGMENT - 1) begin
      result.kind = OPK_END;
    end else if ($urandom_range(99) < 2) begin
      result.kind = OPK_PAUSE;
      result.data = CW_W'($urandom_range(12));
    end else begin
      result.kind       = ($urandom_range(1) == 0) ? OPK_READ : OPK_WRITE;
      result.bank       = BANK_W'($urandom);
      result.row        = ROW_W'($urandom_range(3));
      result.col        = COL_W'($urandom);
      result.data       = CW_W'({$urandom, $urandom});
      result.compare    = 1'b1;
      result.reread_ok  = 1'b1;
      result.pair_first = ($urandom_range(99) < 10);
    end
    return result;
  endfunction

  initial begin
    void'($urandom(32'd37));
    acts           = 0;
    columns        = 0;
    ended_segments = 0;
    now            = 0;
    rst_n          = 1'b0;
    timing         = '0;
    reread_count   = '0;
    start          = 1'b0;
    op_valid       = 1'b0;
    op             = '0;
    rd_room        = 1'b1;
    release_valid  = 1'b0;
    release_addr   = '0;
    drained        = 1'b1;
    row_ready      = 1'b0;
    col_ready      = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int segment = 0; segment < SEGMENTS; segment++) begin
      // Let the lanes empty, because the timing can change only with nothing presented
      op_valid  = 1'b0;
      row_ready = 1'b1;
      col_ready = 1'b1;
      for (int wait_cycles = 0; wait_cycles < 50; wait_cycles++) begin
        if (!u_dut.row_valid && !u_dut.col_valid) break;
        @(negedge clk);
        now++;
      end
      if (u_dut.row_valid || u_dut.col_valid) begin
        $display("sched_timing: lanes still busy before segment %0d", segment);
        $display("0 passed, 1 failed");
        $fatal(1);
      end

      // Program the timing for this segment
      timing.t_rcd  = T_SHORT_W'($urandom_range(5));
      timing.t_rp   = T_SHORT_W'($urandom_range(5));
      timing.t_ras  = T_SHORT_W'($urandom_range(6));
      timing.t_wr   = T_SHORT_W'($urandom_range(5));
      timing.t_rfc  = T_RFC_W'($urandom_range(10, 1));
      timing.t_refi = ($urandom_range(1) == 0) ? '0 : T_REFI_W'($urandom_range(200, 60));
      reread_count  = REREAD_W'($urandom_range(1));
      ops_sent      = 0;
      release_queue.delete();
      release_due.delete();
      start = 1'b1;
      @(negedge clk);
      now++;
      start = 1'b0;
      op    = next_op(0);

      for (int cycle = 0; cycle < SEGMENT_CYCLES; cycle++) begin
        // Offer operations and randomize the array's ready
        op_valid = (ops_sent < OPS_PER_SEGMENT) && ($urandom_range(99) < 80);
        row_ready = ($urandom_range(99) < 75);
        col_ready = ($urandom_range(99) < 80);

        // Release each original read a few cycles after its handshake
        release_valid = (release_due.size() != 0) && (release_due[0] <= now);
        release_addr = release_valid ? release_queue[0] : '0;
        drained = (release_queue.size() == 0) && !u_dut.rd_issue_valid;

        @(posedge clk);
        if (op_valid && u_dut.op_ready) begin
          ops_sent++;
          op = next_op(ops_sent);
        end
        if (u_dut.rd_issue_valid) begin
          release_queue.push_back('{bank: u_dut.rd_issue.bank, row: u_dut.rd_issue.row,
                                  col: u_dut.rd_issue.col});
          release_due.push_back(now + 4 + $urandom_range(6));
        end
        if (release_valid) begin
          void'(release_queue.pop_front());
          void'(release_due.pop_front());
        end
        acts += int'(u_dut.act_hs);
        columns += int'(u_dut.col_hs);
        @(negedge clk);
        now++;
      end
      ended_segments += int'(u_dut.ended);
      if ((segment + 1) % 4 == 0) begin
        $display("sched_timing: %0d segments, %0d ACT and %0d column handshakes, %0d ended",
                 segment + 1, acts, columns, ended_segments);
      end
    end

    // Require traffic to have been checked
    if ((acts < 1000) || (columns < 1500)) begin
      $display("sched_timing: too little traffic checked");
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
