// =============================================================================
// thc_lane_pkg.sv : lane unit constants and functions
// =============================================================================

package thc_lane_pkg;

  import thc_pkg::*;

  // ===========================================================================
  // Check pattern
  // ===========================================================================

  // Runs of one to four equal bits, so a lane that drops ones and a lane that
  // fails on transitions both show in every flit. Lane L sends it rotated
  // left by L to keep neighbours apart.
  localparam logic [UiPerFlit-1:0] CheckBase = 64'h3C5A_96F0_E1A5_0F69;

  // raw-copy compare rows (slot bits only)
  localparam int unsigned CmpRowFirst = 4;
  localparam int unsigned CmpRowLast = 62;
  localparam int unsigned CmpRows = CmpRowLast - CmpRowFirst + 1;

  localparam int unsigned LaneCntW = 8;
  localparam int unsigned CheckSettle = 16;
  localparam int unsigned WindowW = 16;

  typedef logic [NumCols-1:0][CmpRows-1:0] cmp_word_t;
  typedef logic [LaneCntW-1:0] lane_cnt_t;

  function automatic logic [UiPerFlit-1:0] check_pattern(int unsigned lane);
    logic [UiPerFlit-1:0] pattern;
    for (int unsigned i = 0; i < UiPerFlit; i++) begin
      pattern[(i+lane)%UiPerFlit] = CheckBase[i];
    end
    return pattern;
  endfunction

  // rows 4 to 62 of a code word
  function automatic cmp_word_t cmp_rows(code_word_t code);
    cmp_word_t rows;
    for (int unsigned c = 0; c < NumCols; c++) begin
      rows[c] = code[c][CmpRowLast:CmpRowFirst];
    end
    return rows;
  endfunction

  // physical lane that carries logical column col under a map
  // The half-width fields are not read because half width is not built.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LaneIdxW-1:0] lane_of_col(lane_map_t map, int unsigned col);
    if (map.spare_used && (map.spare_col == LaneIdxW'(col))) begin
      return LaneIdxW'(SpareLane);
    end
    return LaneIdxW'(col);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
