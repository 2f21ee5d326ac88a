// Sequencer cover points

module aq_cov_seq
  import aq_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            i_instr_step,
    input opcode_e         i_opcode,
    input logic            i_word_valid,
    input logic      [1:0] i_word_idx,
    input logic            i_pat_apply,
    input insn_pat_t       i_pat
);

  covergroup cg_opcode with function sample (opcode_e opcode);
    cp_opcode: coverpoint opcode {
      bins elem = {OPC_ELEM};
      bins loop = {OPC_LOOP};
      bins loop_end = {OPC_LOOP_END};
      bins pat = {OPC_PAT};
      bins branch = {OPC_BRANCH};
      bins pause = {OPC_PAUSE};
      bins end_of_program = {OPC_END};
    }
  endgroup

  covergroup cg_ext with function sample (logic [1:0] word_idx);
    cp_ext_word: coverpoint word_idx {
      bins first_ext = {1}; bins second_ext = {2}; bins third_ext = {3};
    }
  endgroup

  covergroup cg_pattern with function sample (insn_pat_t pat);
    cp_pat_op: coverpoint pat.op {
      bins set_index = {PAT_SET_INDEX};
      bins step = {PAT_STEP};
      bins load_rom = {PAT_LOAD_ROM};
      bins step_load = {PAT_STEP_LOAD};
      bins set_class = {PAT_SET_CLASS};
      bins clear_class = {PAT_CLEAR_CLASS};
      bins toggle_class = {PAT_TOGGLE_CLASS};
      bins set_vector = {PAT_SET_VECTOR};
    }
    cp_rom5: coverpoint pat.rom5;
  endgroup

  cg_opcode opcode_cov = new();
  cg_ext ext_cov = new();
  cg_pattern pattern_cov = new();

  // Sample through arguments, because Verilator resolves a covergroup's own signal references
  // to one instance of the module and would count that instance for every channel
  always @(posedge clk) begin
    if (rst_n) begin
      if (i_instr_step) opcode_cov.sample(i_opcode);
      if (i_word_valid) ext_cov.sample(i_word_idx);
      if (i_pat_apply) pattern_cov.sample(i_pat);
    end
  end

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
