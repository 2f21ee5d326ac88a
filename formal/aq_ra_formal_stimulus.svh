// Analyzer harness random stimulus

// verilog_syntax: parse-as-module-body

logic clk;
logic rst_n;
logic start;
bank_used_t [BANKS-1:0] seed;
logic fail_valid;
fail_rec_t fail;
logic finalize;
logic complete;
logic [BANK_W-1:0] alloc_bank;
rbus_req_t rbus;

initial begin
  clk = 1'b0;
  forever #5 clk = ~clk;
end

// Hold reset for three cycles with every input low
task automatic reset_inputs();
  rst_n = 1'b0;
  start = 1'b0;
  seed = '0;
  fail_valid = 1'b0;
  fail = '0;
  finalize = 1'b0;
  complete = 1'b0;
  alloc_bank = '0;
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
endtask

// Draw a fail from a few rows and columns, so that lines fill and promote
function automatic fail_rec_t draw_fail(input int unsigned hot_bank);
  fail_rec_t record;
  record = '0;
  record.bank = BANK_W'(($urandom_range(3) == 0) ? $urandom_range(BANKS - 1) : hot_bank);
  record.row = ROW_W'($urandom_range(40));
  record.col = COL_W'($urandom_range(15));
  record.mask = CW_W'({$urandom, $urandom});
  return record;
endfunction

// Start a bypass test with a few banks that have no spare left, so their fails are dropped
task automatic start_bypass_test();
  @(negedge clk);
  for (int b = 0; b < BANKS; b++) begin
    seed[b].rows = ($urandom_range(5) == 0) ? SPARE_ROW_CNT_W'(SPARE_ROWS) :
        SPARE_ROW_CNT_W'($urandom_range(3));
    seed[b].cols = ($urandom_range(5) == 0) ? SPARE_COL_CNT_W'(SPARE_COLS) :
        SPARE_COL_CNT_W'($urandom_range(2));
  end
  start = 1'b1;
  @(negedge clk);
  start = 1'b0;
endtask

// Present a fail at the given rate while the FIFO has room
task automatic present_fail(input int unsigned hot_bank, input int unsigned rate);
  fail_valid = ($urandom_range(99) < rate) && (u_dut.level != ANA_LEVEL_W'(ANA_FIFO_DEPTH));
  fail = draw_fail(hot_bank);
  alloc_bank = BANK_W'($urandom_range(BANKS - 1));
  @(negedge clk);
endtask

// End a bypass test, complete three times in four
task automatic finalize_bypass_test();
  fail_valid = 1'b0;
  finalize   = 1'b1;
  complete   = ($urandom_range(3) != 0);
  @(negedge clk);
  finalize = 1'b0;
  complete = 1'b0;
endtask
