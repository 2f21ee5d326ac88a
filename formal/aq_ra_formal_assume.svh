// Analyzer proof start and input room

// verilog_syntax: parse-as-module-body

logic reset_seen_r = 1'b0;
logic checking;

// Start from reset
always_ff @(posedge clk) begin
  if (!rst_n) begin
    reset_seen_r <= 1'b1;
  end
end

assign checking = reset_seen_r && rst_n;

m_reset_first :
assume property (@(posedge clk) reset_seen_r || !rst_n);
m_room :
assume property (@(posedge clk) !i_fail_valid || (level != ANA_LEVEL_W'(ANA_FIFO_DEPTH)));
