// RAM-backed FIFO with flop head

module aq_cmp_fifo #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    parameter string MACRO = "fakeregfile_128x64",
    parameter int unsigned LEVEL_W = $clog2(DEPTH + 1),
    parameter int unsigned FLOP_W = 0
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               i_flush,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [LEVEL_W-1:0] o_level
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned HEAD_DEPTH = 2;
  localparam int unsigned RAM_W = WIDTH - FLOP_W;

  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] ram_count_r;
  logic [LEVEL_W-1:0] ram_count_nxt;
  logic [AW-1:0] wr_ptr_r;
  logic [AW-1:0] rd_ptr_r;
  logic pending_r;
  logic [1:0] head_count_r;
  logic [1:0] head_count_nxt;
  logic [HEAD_DEPTH-1:0][WIDTH-1:0] head_r;
  logic [WIDTH-1:0] ram_rdata;
  logic push;
  logic pop;
  logic bypass;
  logic ram_we;
  logic ram_re;
  logic [1:0] kept;

  assign o_ready = (level_r != LEVEL_W'(DEPTH));
  assign o_valid = (head_count_r != '0);
  assign o_data = head_r[0];
  assign o_level = level_r;
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  // Route the push around the RAM while the RAM holds nothing. It lands
  // behind a RAM word that arrives in the same cycle.
  assign kept = head_count_r - {1'b0, pop};
  assign bypass = push && (ram_count_r == '0) && ((kept + {1'b0, pending_r}) < 2'(HEAD_DEPTH));
  assign ram_we = push && !bypass;

  // Prefetch the next RAM entry whenever the head has room for it
  assign ram_re = (ram_count_r != '0) && ((kept + {1'b0, pending_r}) < 2'(HEAD_DEPTH));


  always_comb begin
    ram_count_nxt = ram_count_r;
    if (ram_we && !ram_re) begin
      ram_count_nxt = ram_count_r + 1'b1;
    end else if (!ram_we && ram_re) begin
      ram_count_nxt = ram_count_r - 1'b1;
    end
    head_count_nxt = kept + {1'b0, pending_r} + {1'b0, bypass};
  end

  aq_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(RAM_W),
      .MACRO(MACRO)
  ) u_ram (
      .clk(clk),
      .i_we(ram_we),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_data[RAM_W-1:0]),
      .i_re(ram_re),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata[RAM_W-1:0])
  );

  // Keep the top FLOP_W bits of each entry in a flop array beside the macros,
  // written and read at the same addresses in the same cycles, so that they
  // take no further macro column
  if (FLOP_W != 0) begin : g_side
    aq_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(FLOP_W),
        .MACRO("none")
    ) u_flops (
        .clk(clk),
        .i_we(ram_we),
        .i_waddr(wr_ptr_r),
        .i_wdata(i_data[WIDTH-1:RAM_W]),
        .i_re(ram_re),
        .i_raddr(rd_ptr_r),
        .o_rdata(ram_rdata[WIDTH-1:RAM_W])
    );
  end

  // Pointers and counts
  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      level_r <= '0;
      ram_count_r <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      pending_r <= 1'b0;
      head_count_r <= '0;
    end else begin
      if (push && !pop) begin
        level_r <= level_r + 1'b1;
      end else if (pop && !push) begin
        level_r <= level_r - 1'b1;
      end
      ram_count_r <= ram_count_nxt;
      if (ram_we) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (ram_re) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      pending_r <= ram_re;
      head_count_r <= head_count_nxt;
    end
  end

  // Shift the head registers and append
  always_ff @(posedge clk) begin
    if (pop) begin
      head_r[0] <= head_r[1];
    end
    if (pending_r) begin
      head_r[kept[0]] <= ram_rdata;
    end
    if (bypass) begin
      head_r[kept[0]^pending_r] <= i_data;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) level_r <= LEVEL_W'(DEPTH));
  a_level_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
                   level_r == ram_count_r + LEVEL_W'(pending_r) + LEVEL_W'(head_count_r));
  a_head_filled :
  assert property (@(posedge clk) disable iff (!rst_n) (level_r != '0) |-> (head_count_r != '0));
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n || i_flush)
                   (o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  )));
`endif

endmodule
