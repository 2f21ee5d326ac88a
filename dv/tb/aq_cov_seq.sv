// Sequencer cover points

module aq_cov_seq
  import aq_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      i_instr_step,
    input opcode_e   i_opcode,
    input logic      i_word_valid,
    input logic [1:0] i_word_idx,
    input logic      i_pat_apply,
    input insn_pat_t i_pat
);

  covergroup cg_opcode @(posedge clk iff (rst_n && i_instr_step));
    cp_opcode: coverpoint i_opcode {
      bins elem = {OPC_ELEM};
      bins loop = {OPC_LOOP};
      bins loop_end = {OPC_LOOP_END};
      bins pat = {OPC_PAT};
      bins branch = {OPC_BRANCH};
      bins pause = {OPC_PAUSE};
      bins end_of_program = {OPC_END};
    }
  endgroup

  covergroup cg_ext @(posedge clk iff (rst_n && i_word_valid));
    cp_ext_word: coverpoint i_word_idx {
      bins first_ext = {1};
      bins second_ext = {2};
      bins third_ext = {3};
    }
  endgroup

  covergroup cg_pattern @(posedge clk iff (rst_n && i_pat_apply));
    cp_pat_op: coverpoint i_pat.op {
      bins set_index = {PAT_SET_INDEX};
      bins step = {PAT_STEP};
      bins load_rom = {PAT_LOAD_ROM};
      bins step_load = {PAT_STEP_LOAD};
      bins set_class = {PAT_SET_CLASS};
      bins clear_class = {PAT_CLEAR_CLASS};
      bins toggle_class = {PAT_TOGGLE_CLASS};
      bins set_vector = {PAT_SET_VECTOR};
    }
    cp_rom5: coverpoint i_pat.rom5;
  endgroup

  cg_opcode opcode_cov = new();
  cg_ext ext_cov = new();
  cg_pattern pattern_cov = new();

endmodule

bind aq_seq aq_cov_seq u_cov_seq (
    .clk         (clk),
    .rst_n       (rst_n),
    .i_instr_step(instr_step),
    .i_opcode    (opcode),
    .i_word_valid(word_valid),
    .i_word_idx  (word_idx),
    .i_pat_apply (pat_apply),
    .i_pat       (head_pat)
);
