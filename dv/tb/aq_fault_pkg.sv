// Array fault classes

// The code tables come in by include, because the netlist simulation compiles this file without
// naming the table package in its list.
`include "aq_ecc_code_pkg.sv"

package aq_fault_pkg;

  import aq_pkg::*;
  import aq_ecc_code_pkg::*;

  // Classes of "Fault Models, Algorithms and Built-in Techniques for Testing DRAM Memory
  // Circuits", each with the section whose activation rule the array model applies
  typedef enum int {
    FLT_SAF,          // stuck-at, section 3.6.1
    FLT_TF,           // transition, section 3.6.1
    FLT_CFIN,         // inversion coupling, section 3.6.2 (c)
    FLT_CFID,         // idempotent coupling, section 3.6.2 (d)
    FLT_CFST,         // state coupling, section 3.6.2 (b)
    FLT_SNPSF,        // static NPSF, section 3.6.4
    FLT_PNPSF,        // passive NPSF, section 3.6.4
    FLT_ANPSF,        // active NPSF, section 3.6.4
    FLT_BLI,          // bit-line influence, sections 5.5.1 and 5.5.2
    FLT_NWSF,         // word-line sensitive, sections 5.6.1 and 5.6.2
    FLT_NLTF_S,       // static NLTF, sections 6.4 and 6.5
    FLT_NLTF_P,       // passive NLTF, sections 6.4 and 6.5
    FLT_NLTF_A,       // active NLTF, sections 6.4 and 6.5
    FLT_DRDF,         // dynamic read destructive, section 3.7 (a)
    FLT_DDRDF,        // dynamic deceptive read destructive, section 3.7 (a)
    FLT_DIRF,         // dynamic incorrect read, section 3.7 (a)
    FLT_DTF,          // dynamic transition, section 3.7 (a)
    FLT_DWDF,         // dynamic write destructive, section 3.7 (a)
    FLT_ROPEN,        // resistive open, sections 7.3 to 7.6
    FLT_RETENTION,    // leaky cell that loses its charge after a time
    FLT_INTERMITTENT  // marginal cell that reads wrong now and then
  } fault_class_e;

  localparam int FAULT_CLASSES = 21;

  // Deleted neighborhood of the neighborhood faults
  typedef enum int {
    NBHD_TYPE1,  // north, south, east, west (Figure 4.2 (a))
    NBHD_DELTA   // the other three cells of the Delta-type tile (section 5.4.2)
  } neighborhood_e;

  // Type-1 positions, the bit order of a Type-1 pattern
  typedef enum int {
    NB_NORTH = 0,
    NB_SOUTH = 1,
    NB_EAST  = 2,
    NB_WEST  = 3
  } neighbor_e;

  // Aggressor word line of a word-line sensitive fault
  localparam int WL_ADJOINING = 0;
  localparam int WL_COUPLED = 1;

  // Charge accumulation steps of a resistive open, in the units of fault_t.param and bias
  localparam int ROPEN_ROBUST = 6;
  localparam int ROPEN_READ_STEP = 3;

  // One injected fault at a physical position. Every value is a charge state, the logical data
  // bit XOR the true/complement map.
  typedef struct {
    fault_class_e  cls;
    neighborhood_e nbhd;
    int            bank;
    int            prow;
    int            pcol;
    int            bit_index;
    int            agg_prow;
    int            agg_pcol;
    int            agg_bit;
    bit            value;         // stuck, forced or bit-line value
    bit            agg_value;     // aggressor state, or the state its transition ends in
    bit            victim_up;     // victim transition that fails (1 = rising)
    bit [3:0]      pattern;       // deleted-neighborhood states, in neighborhood order
    bit [3:0]      care;          // neighbors that take part in the pattern
    int            agg_neighbor;  // neighbor, or WL_* word line, that aggresses
    int            first_op;      // dynamic faults: -1 any, 0 read, 1 write before the action
    int            at_value;      // dynamic faults: -1 any, else the state the cell must hold
    int            param;         // retention cycles, flip period or resistive-open weak level
    int            bias;          // bit-line imbalance of a resistive open
    int            id;
  } fault_t;

  function automatic fault_t empty_fault();
    fault_t f;
    f.cls = FLT_SAF;
    f.nbhd = NBHD_TYPE1;
    f.bank = 0;
    f.prow = 0;
    f.pcol = 0;
    f.bit_index = 0;
    f.agg_prow = 0;
    f.agg_pcol = 0;
    f.agg_bit = 0;
    f.value = 0;
    f.agg_value = 0;
    f.victim_up = 0;
    f.pattern = '0;
    f.care = '0;
    f.agg_neighbor = 0;
    f.first_op = -1;
    f.at_value = -1;
    f.param = 0;
    f.bias = 0;
    f.id = 0;
    return f;
  endfunction

  function automatic string class_name(fault_class_e cls);
    case (cls)
      FLT_SAF: return "stuck-at";
      FLT_TF: return "transition";
      FLT_CFIN: return "inversion coupling";
      FLT_CFID: return "idempotent coupling";
      FLT_CFST: return "state coupling";
      FLT_SNPSF: return "static NPSF";
      FLT_PNPSF: return "passive NPSF";
      FLT_ANPSF: return "active NPSF";
      FLT_BLI: return "bit-line influence";
      FLT_NWSF: return "word-line sensitive";
      FLT_NLTF_S: return "NLTF static";
      FLT_NLTF_P: return "NLTF passive";
      FLT_NLTF_A: return "NLTF active";
      FLT_DRDF: return "dynamic read destructive";
      FLT_DDRDF: return "dynamic deceptive read destructive";
      FLT_DIRF: return "dynamic incorrect read";
      FLT_DTF: return "dynamic transition";
      FLT_DWDF: return "dynamic write destructive";
      FLT_ROPEN: return "resistive open";
      FLT_RETENTION: return "retention";
      FLT_INTERMITTENT: return "intermittent";
      default: return "unknown";
    endcase
  endfunction

  // Short names used on the command line and in the detection table
  function automatic bit parse_class(string text, output fault_class_e cls,
                                     output neighborhood_e nbhd);
    nbhd = NBHD_TYPE1;
    case (text)
      "saf": cls = FLT_SAF;
      "tf": cls = FLT_TF;
      "cfin": cls = FLT_CFIN;
      "cfid": cls = FLT_CFID;
      "cfst": cls = FLT_CFST;
      "snpsf": cls = FLT_SNPSF;
      "pnpsf": cls = FLT_PNPSF;
      "anpsf": cls = FLT_ANPSF;
      "dsnpsf": begin
        cls  = FLT_SNPSF;
        nbhd = NBHD_DELTA;
      end
      "dpnpsf": begin
        cls  = FLT_PNPSF;
        nbhd = NBHD_DELTA;
      end
      "danpsf": begin
        cls  = FLT_ANPSF;
        nbhd = NBHD_DELTA;
      end
      "bli": begin
        cls  = FLT_BLI;
        nbhd = NBHD_DELTA;
      end
      "nwsf": begin
        cls  = FLT_NWSF;
        nbhd = NBHD_DELTA;
      end
      "nltfs": cls = FLT_NLTF_S;
      "nltfp": cls = FLT_NLTF_P;
      "nltfa": cls = FLT_NLTF_A;
      "drdf": cls = FLT_DRDF;
      "ddrdf": cls = FLT_DDRDF;
      "dirf": cls = FLT_DIRF;
      "dtf": cls = FLT_DTF;
      "dwdf": cls = FLT_DWDF;
      "ropen": cls = FLT_ROPEN;
      "retention": cls = FLT_RETENTION;
      "intermittent": cls = FLT_INTERMITTENT;
      default: begin
        cls = FLT_SAF;
        return 0;
      end
    endcase
    return 1;
  endfunction

  function automatic string describe(fault_t f);
    return $sformatf(
        "%s%s bank %0d prow %0d pcol %0d bit %0d agg (%0d,%0d,%0d) v%0d a%0d up%0d pat %b/%b n%0d op%0d at%0d p%0d b%0d",
        class_name(
            f.cls
        ),
        (f.nbhd == NBHD_DELTA) ? " (Delta)" : "",
        f.bank,
        f.prow,
        f.pcol,
        f.bit_index,
        f.agg_prow,
        f.agg_pcol,
        f.agg_bit,
        f.value,
        f.agg_value,
        f.victim_up,
        f.pattern,
        f.care,
        f.agg_neighbor,
        f.first_op,
        f.at_value,
        f.param,
        f.bias
    );
  endfunction

  // Type-1 offset of a neighbor inside the mat
  function automatic void neighbor_offset(input int neighbor, output int drow, output int dcol);
    drow = 0;
    dcol = 0;
    case (neighbor)
      NB_NORTH: drow = -1;
      NB_SOUTH: drow = 1;
      NB_EAST:  dcol = 1;
      default:  dcol = -1;
    endcase
  endfunction

  // Delta-type number of a cell in the folded layout
  function automatic int delta_number(int prow, int pcol);
    bit high;
    bit low;
    high = prow[1];
    low  = pcol[0] ^ ~(prow[1] ^ prow[0]);
    return {high, low};
  endfunction

  // Members of the Delta-type tile that holds a cell, indexed by cell number
  function automatic void delta_tile(input int prow, input int pcol, output int rows[4],
                                     output int cols[4]);
    int anchor_row;
    int anchor_col;
    bit down;

    // Find the anchor, cell 0 of the tile
    anchor_row = prow;
    anchor_col = pcol;
    down = (prow % 4) == 1;
    case (delta_number(prow, pcol))
      1: begin
        down = (prow % 4) == 0;
        anchor_row = down ? prow - 3 : prow + 3;
      end
      2: begin
        down = (prow % 4) == 2;
        anchor_row = down ? prow - 1 : prow + 1;
      end
      3: begin
        down = (prow % 4) == 2;
        anchor_row = down ? prow - 1 : prow + 1;
        anchor_col = pcol + 1;
      end
      default: ;
    endcase

    // List the members from the anchor
    rows[0] = anchor_row;
    cols[0] = anchor_col;
    rows[1] = down ? anchor_row + 3 : anchor_row - 3;
    cols[1] = anchor_col;
    rows[2] = down ? anchor_row + 1 : anchor_row - 1;
    cols[2] = anchor_col;
    rows[3] = rows[2];
    cols[3] = anchor_col - 1;
  endfunction

  // Deleted neighborhood of a base cell, in pattern bit order, cells outside the array included
  function automatic int deleted_cells(input neighborhood_e nbhd, input int prow, input int pcol,
                                       output int rows[4], output int cols[4]);
    int count;
    count = 0;
    if (nbhd == NBHD_DELTA) begin
      int tile_rows[4];
      int tile_cols[4];
      int base;
      base = delta_number(prow, pcol);
      delta_tile(prow, pcol, tile_rows, tile_cols);
      for (int n = 0; n < 4; n++) begin
        if (n != base) begin
          rows[count] = tile_rows[n];
          cols[count] = tile_cols[n];
          count++;
        end
      end
      rows[3] = prow;
      cols[3] = pcol;
    end else begin
      for (int n = 0; n < 4; n++) begin
        int drow;
        int dcol;
        neighbor_offset(n, drow, dcol);
        rows[n] = prow + drow;
        cols[n] = pcol + dcol;
      end
      count = 4;
    end
    return count;
  endfunction

  // Word line that aggresses a word-line sensitive victim
  function automatic int nwsf_row(int prow, int which);
    if (which == WL_ADJOINING) return prow ^ 1;
    return prow[0] ? prow + 1 : prow - 1;
  endfunction

  // Whether a base cell has an aggressor inside the array
  function automatic bit has_neighbor(neighborhood_e nbhd, int prow, int pcol, int prows,
                                      int pcols);
    int rows  [4];
    int cols  [4];
    int count;
    count = deleted_cells(nbhd, prow, pcol, rows, cols);
    for (int n = 0; n < count; n++)
    if (rows[n] >= 0 && cols[n] >= 0 && rows[n] < prows && cols[n] < pcols) return 1;
    return 0;
  endfunction

  // Small deterministic generator, one per user
  class aq_rand;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h9E37_79B9 : seed;
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function bit chance(int unsigned percent);
      return (next() % 100) < percent;
    endfunction
  endclass

  // Fill the class fields of a fault whose position is already set
  function automatic void random_behavior(aq_rand rng, ref fault_t f, input int prows,
                                          input int pcols);
    int rows[4];
    int cols[4];
    int count;
    bit [3:0] present;

    f.value = rng.next() & 1;
    f.agg_value = rng.next() & 1;
    f.victim_up = rng.next() & 1;
    f.agg_bit = f.bit_index;

    // Cells of the deleted neighborhood that exist
    count = deleted_cells(f.nbhd, f.prow, f.pcol, rows, cols);
    present = '0;
    for (int n = 0; n < count; n++)
    present[n] = rows[n] >= 0 && cols[n] >= 0 && rows[n] < prows && cols[n] < pcols;
    f.care = present;
    f.pattern = 4'(rng.next()) & present;

    // Aggressor among the existing neighbors
    f.agg_neighbor = 0;
    if (present != 0) do f.agg_neighbor = rng.below(count); while (!present[f.agg_neighbor]);
    f.agg_prow = rows[f.agg_neighbor];
    f.agg_pcol = cols[f.agg_neighbor];

    case (f.cls)
      // Neighborhood max-leakage patterns only (section 6.5)
      FLT_NLTF_S: f.pattern = f.value ? present : 4'b0;
      FLT_NLTF_P: f.pattern = f.victim_up ? 4'b0 : present;
      FLT_NLTF_A: f.pattern = f.value ? present : 4'b0;
      FLT_NWSF: begin
        f.agg_neighbor = rng.below(2);
        if (nwsf_row(f.prow, f.agg_neighbor) < 0 || nwsf_row(f.prow, f.agg_neighbor) >= prows)
          f.agg_neighbor = WL_ADJOINING;
        f.agg_prow = nwsf_row(f.prow, f.agg_neighbor);
        f.agg_pcol = f.pcol;

        // Hold the coupled cell at the victim's state
        // The coupled cell sits on the complement bit line and is part of the pattern, so a
        // pattern bit equal to the forced value would keep the fault from ever firing.
        if (f.agg_neighbor == WL_COUPLED) begin
          for (int n = 0; n < count; n++)
          if (present[n] && rows[n] == f.agg_prow && cols[n] == f.agg_pcol) f.pattern[n] = !f.value;
        end
      end
      FLT_DRDF, FLT_DDRDF, FLT_DIRF, FLT_DWDF: begin
        f.first_op = rng.below(2);
        f.at_value = rng.below(2);
      end
      FLT_DTF: begin
        f.first_op = rng.below(2);
        f.at_value = !f.victim_up;
      end
      FLT_RETENTION: f.param = 2000 + rng.below(2000);
      FLT_INTERMITTENT: f.param = 2 + rng.below(3);
      FLT_ROPEN: begin
        f.param = 1 + rng.below(2);
        f.bias  = 2 + rng.below(2);
      end
      default: ;
    endcase
  endfunction

  // Random fault of one class anywhere in the mat, every Type-1 neighbor inside it
  // The mat is one of bits mats from first_bit on, so a first_bit of DATA_W and ECC_K mats place
  // the fault in a check mat.
  function automatic fault_t random_fault(aq_rand rng, fault_class_e cls, int banks, int prows,
                                          int pcols, int bits, int id, int first_bit = 0);
    fault_t f;
    f = empty_fault();
    f.cls = cls;
    f.id = id;
    f.bank = rng.below(banks);
    f.prow = 1 + rng.below(prows - 2);
    f.pcol = 1 + rng.below(pcols - 2);
    f.bit_index = first_bit + rng.below(bits);
    random_behavior(rng, f, prows, pcols);
    return f;
  endfunction

  // On-die ECC code
  // Codeword bit b below DATA_W is data bit b, and bit DATA_W + k is check bit k.
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [ECC_K-1:0]  syndrome;
    sev_e              severity;
  } ecc_result_t;

  // Parity-check column of a codeword bit
  function automatic logic [ECC_K-1:0] code_column(int cw_bit);
    if (cw_bit >= DATA_W) return ECC_K'(1) << (cw_bit - DATA_W);
    if (DATA_W == 32) return ECC_K'(H_SMALL[cw_bit%32]);
    return ECC_K'(H_LARGE[cw_bit%64]);
  endfunction

  function automatic logic [ECC_K-1:0] ecc_encode(logic [DATA_W-1:0] data);
    logic [ECC_K-1:0] check = '0;
    for (int i = 0; i < DATA_W; i++) if (data[i]) check ^= code_column(i);
    return check;
  endfunction

  function automatic logic [CW_W-1:0] ecc_codeword(logic [DATA_W-1:0] data);
    return {ecc_encode(data), data};
  endfunction

  function automatic logic [ECC_K-1:0] ecc_syndrome(logic [CW_W-1:0] word);
    return ecc_encode(word[DATA_W-1:0]) ^ word[CW_W-1:DATA_W];
  endfunction

  // Codeword bit whose column equals a syndrome, -1 when none does
  function automatic int ecc_error_bit(logic [ECC_K-1:0] syndrome);
    if (syndrome == '0) return -1;
    for (int b = 0; b < CW_W; b++) if (code_column(b) == syndrome) return b;
    return -1;
  endfunction

  // Decode a sensed codeword as the array does with ECC on
  function automatic ecc_result_t ecc_decode(logic [CW_W-1:0] word);
    ecc_result_t result;
    int position;
    result.data = word[DATA_W-1:0];
    result.syndrome = ecc_syndrome(word);
    position = ecc_error_bit(result.syndrome);
    if (result.syndrome == '0) result.severity = SEV_NONE;
    else if (position < 0) result.severity = SEV_UNCORRECTABLE;
    else begin
      result.severity = SEV_CORRECTED;
      if (position < DATA_W) result.data[position] = !result.data[position];
    end
    return result;
  endfunction

endpackage
