// Operation check of one word

module aq_prog_ops
  import aq_pkg::*;
#(
    parameter int unsigned SUM_W = 9
) (
    input  uop_t     [OPS_PER_WORD-1:0] i_ops,
    input  logic     [             1:0] i_word,
    input  logic     [    OP_IDX_W-1:0] i_last,
    /* verilator lint_off UNUSEDSIGNAL */
    // The write bit and source of the partner do not matter for a pair
    input  uop_t                        i_earlier,
    /* verilator lint_on UNUSEDSIGNAL */
    output chk_err_e                    o_err,
    output logic                        o_dummy,
    output logic                        o_conjugate,
    output logic                        o_adjoining,
    output logic     [       SUM_W-1:0] o_all,
    output logic     [       SUM_W-1:0] o_reads
);

  // Check each operation up to the last one of the element
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    uop_t prev;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [OP_IDX_W:0] index;
    logic class_src;
    logic format_bad;
    logic link_bad;
    o_err = CHK_OK;
    o_dummy = 1'b0;
    o_conjugate = 1'b0;
    o_adjoining = 1'b0;
    o_all = '0;
    o_reads = '0;
    for (int i = 0; i < OPS_PER_WORD; i++) begin
      index = {1'b0, i_word, 2'(i)};
      prev = (i == 0) ? i_earlier : i_ops[i-1];
      class_src = (i_ops[i].src == SRC_CLASS) || (i_ops[i].src == SRC_CLASS_N);
      format_bad = class_src && (i_ops[i].target != TGT_CURRENT);
      link_bad = i_ops[i].link && ((index == '0) || prev.link || (i_ops[i].repeat_m1 != '0) ||
                                   (prev.repeat_m1 != '0) || (i_ops[i].guard != prev.guard) ||
                                   (i_ops[i].target != prev.target));
      if (index <= {1'b0, i_last}) begin
        if (o_err == CHK_OK) begin
          if (format_bad) begin
            o_err = CHK_ELEM_FORMAT;
          end else if (link_bad) begin
            o_err = CHK_PAIR_LINK;
          end
        end
        o_dummy = o_dummy || (i_ops[i].target == TGT_DUMMY);
        o_conjugate = o_conjugate || (i_ops[i].target == TGT_CONJUGATE);
        o_adjoining = o_adjoining || (i_ops[i].target == TGT_ADJOINING);
        o_all = o_all + SUM_W'(i_ops[i].repeat_m1) + 1'b1;
        if (!i_ops[i].write) begin
          o_reads = o_reads + SUM_W'(i_ops[i].repeat_m1) + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    a_reads_within_all : assert (o_reads <= o_all);
    a_word_at_most_64 : assert (o_all <= SUM_W'(OPS_PER_WORD * 16));
    a_no_error_past_last : assert ((o_err == CHK_OK) || ({1'b0, i_word, 2'b00} <= {1'b0, i_last}));
  end
`endif

endmodule
