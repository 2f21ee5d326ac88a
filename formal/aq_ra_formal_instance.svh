// Analyzer under proof

// verilog_syntax: parse-as-module-body

cfg_t cfg;
logic [ANA_LEVEL_W-1:0] level;
logic final_done;
bank_verdict_t [BANKS-1:0] verdict;
bank_alloc_t alloc;
rbus_rsp_t rbus_rsp;

aq_ra #(
    .MACRO     ("none"),
    .FIFO_MACRO("none")
) u_ra (
    .clk         (clk),
    .rst_n       (rst_n),
    .i_cfg       (cfg),
    .i_start     (i_start),
    .i_seed      (i_seed),
    .i_fail_valid(i_fail_valid),
    .i_fail      (i_fail),
    .o_level     (level),
    .i_finalize  (i_finalize),
    .i_complete  (i_complete),
    .o_final_done(final_done),
    .o_verdict   (verdict),
    .i_alloc_bank(i_alloc_bank),
    .o_alloc     (alloc),
    .i_rbus      (i_rbus),
    .o_rbus      (rbus_rsp)
);
