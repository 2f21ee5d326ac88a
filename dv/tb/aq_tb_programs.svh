// Program builders of the testbench

// The builders of aq_prog_lib_pkg are called from many tests. Each call of a package function
// is inlined by Verilator, so the functions below shadow the package's and call a class whose
// methods compile once.
class aq_tb_programs;

  static function void element(ref insn_word_t code[$], input region_t region, input uop_t ops[$],
                               input bit down = 0, input order_e order = ORDER_ROW,
                               input sel_e sel = SEL_ALL, input int sel_arg = 0,
                               input class_fn_e class_fn = CFN_NONE);
    aq_prog_lib_pkg::element(code, region, ops, down, order, sel, sel_arg, class_fn);
  endfunction

  static function void march_c_minus(ref insn_word_t code[$], input region_t region);
    aq_prog_lib_pkg::march_c_minus(code, region);
  endfunction

  static function void march_a(ref insn_word_t code[$], input region_t region);
    aq_prog_lib_pkg::march_a(code, region);
  endfunction

  static function void march_b(ref insn_word_t code[$], input region_t region);
    aq_prog_lib_pkg::march_b(code, region);
  endfunction

  static function void march_raw1(ref insn_word_t code[$], input region_t region);
    aq_prog_lib_pkg::march_raw1(code, region);
  endfunction

  static function void march_raw(ref insn_word_t code[$], input region_t region);
    aq_prog_lib_pkg::march_raw(code, region);
  endfunction

  static function void march_md2(ref insn_word_t code[$], input region_t region);
    aq_prog_lib_pkg::march_md2(code, region);
  endfunction

  static function void tiled_type1(ref insn_word_t code[$], input region_t region);
    aq_prog_lib_pkg::tiled_type1(code, region);
  endfunction

  static function void delta_type(ref insn_word_t code[$], input region_t region);
    aq_prog_lib_pkg::delta_type(code, region);
  endfunction

  static function void bit_line(ref insn_word_t code[$], input region_t region);
    aq_prog_lib_pkg::bit_line(code, region);
  endfunction

  static function void nwsf(ref insn_word_t code[$], input region_t region, input bit multiple);
    aq_prog_lib_pkg::nwsf(code, region, multiple);
  endfunction

  static function void two_group(ref insn_word_t code[$], input region_t region);
    aq_prog_lib_pkg::two_group(code, region);
  endfunction

  static function void two_group_euler(ref insn_word_t code[$], input region_t region);
    aq_prog_lib_pkg::two_group_euler(code, region);
  endfunction

  static function void nltf(ref insn_word_t code[$], input region_t region);
    aq_prog_lib_pkg::nltf(code, region);
  endfunction

  static function void resistive_open(ref insn_word_t code[$], input region_t region,
                                      input int reads = 1);
    aq_prog_lib_pkg::resistive_open(code, region, reads);
  endfunction

  static function void checkerboard(ref insn_word_t code[$], input region_t region);
    aq_prog_lib_pkg::checkerboard(code, region);
  endfunction

  static function void write_read(ref insn_word_t code[$], input region_t region, input bit value,
                                  input int read_passes = 1);
    aq_prog_lib_pkg::write_read(code, region, value, read_passes);
  endfunction

  static function void retention(ref insn_word_t code[$], input region_t region, input bit value,
                                 input longint cycles);
    aq_prog_lib_pkg::retention(code, region, value, cycles);
  endfunction

endclass

function automatic void element(ref insn_word_t code[$], input region_t region, input uop_t ops[$],
                                input bit down = 0, input order_e order = ORDER_ROW,
                                input sel_e sel = SEL_ALL, input int sel_arg = 0,
                                input class_fn_e class_fn = CFN_NONE);
  aq_tb_programs::element(code, region, ops, down, order, sel, sel_arg, class_fn);
endfunction

function automatic void march_c_minus(ref insn_word_t code[$], input region_t region);
  aq_tb_programs::march_c_minus(code, region);
endfunction

function automatic void march_a(ref insn_word_t code[$], input region_t region);
  aq_tb_programs::march_a(code, region);
endfunction

function automatic void march_b(ref insn_word_t code[$], input region_t region);
  aq_tb_programs::march_b(code, region);
endfunction

function automatic void march_raw1(ref insn_word_t code[$], input region_t region);
  aq_tb_programs::march_raw1(code, region);
endfunction

function automatic void march_raw(ref insn_word_t code[$], input region_t region);
  aq_tb_programs::march_raw(code, region);
endfunction

function automatic void march_md2(ref insn_word_t code[$], input region_t region);
  aq_tb_programs::march_md2(code, region);
endfunction

function automatic void tiled_type1(ref insn_word_t code[$], input region_t region);
  aq_tb_programs::tiled_type1(code, region);
endfunction

function automatic void delta_type(ref insn_word_t code[$], input region_t region);
  aq_tb_programs::delta_type(code, region);
endfunction

function automatic void bit_line(ref insn_word_t code[$], input region_t region);
  aq_tb_programs::bit_line(code, region);
endfunction

function automatic void nwsf(ref insn_word_t code[$], input region_t region, input bit multiple);
  aq_tb_programs::nwsf(code, region, multiple);
endfunction

function automatic void two_group(ref insn_word_t code[$], input region_t region);
  aq_tb_programs::two_group(code, region);
endfunction

function automatic void two_group_euler(ref insn_word_t code[$], input region_t region);
  aq_tb_programs::two_group_euler(code, region);
endfunction

function automatic void nltf(ref insn_word_t code[$], input region_t region);
  aq_tb_programs::nltf(code, region);
endfunction

function automatic void resistive_open(ref insn_word_t code[$], input region_t region,
                                       input int reads = 1);
  aq_tb_programs::resistive_open(code, region, reads);
endfunction

function automatic void checkerboard(ref insn_word_t code[$], input region_t region);
  aq_tb_programs::checkerboard(code, region);
endfunction

function automatic void write_read(ref insn_word_t code[$], input region_t region, input bit value,
                                   input int read_passes = 1);
  aq_tb_programs::write_read(code, region, value, read_passes);
endfunction

function automatic void retention(ref insn_word_t code[$], input region_t region, input bit value,
                                  input longint cycles);
  aq_tb_programs::retention(code, region, value, cycles);
endfunction
