// Unit bench helpers

package aq_unit_pkg;

  import aq_pkg::*;

  // Percent draw, 0 to 99
  function automatic int unsigned pct();
    return $urandom_range(99, 0);
  endfunction

  function automatic logic [DATA_W-1:0] random_word();
    return DATA_W'({$urandom, $urandom});
  endfunction

  // Even parity of every byte of a word
  function automatic logic [PAR_W-1:0] parity_of(logic [DATA_W-1:0] v);
    logic [PAR_W-1:0] p;
    for (int k = 0; k < PAR_W; k++) p[k] = ^v[k*8+:8];
    return p;
  endfunction

endpackage
