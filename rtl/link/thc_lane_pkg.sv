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

  // Cycles from rx_valid_o until link retry has updated exp_seq_i and raised
  // dlv_valid_i for that flit. Link retry takes three, and a replay of a
  // failed flit needs a full round trip, which is far longer.
  localparam int unsigned DeliverWait = 4;

  // ===========================================================================
  // Half width
  // ===========================================================================

  localparam int unsigned HalfCols = HalfLanes - 1;
  localparam int unsigned FramePos = HalfLanes - 1;
  localparam int unsigned HalfShiftW = 2;

  // positions reach lanes 0 to 10, so the lanes above never carry a column
  localparam int unsigned HalfReach = HalfLanes + 2;

  typedef logic [NumCols-1:0][CmpRows-1:0] cmp_word_t;
  typedef logic [LaneCntW-1:0] lane_cnt_t;
  typedef logic [HalfLanes-1:0][HalfShiftW-1:0] half_shift_t;
  typedef logic [HalfLanes-1:0][UiPerFlit-1:0] half_word_t;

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

  // Half-width position i sits on the i-th lane that the map does not
  // exclude, which is lane i plus 0, 1 or 2. The half bit is not read, so
  // the shifts are ready before the map turns to half width.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic half_shift_t half_shift(lane_map_t map);
    half_shift_t                shift;
    logic        [LaneIdxW-1:0] low;
    logic        [LaneIdxW-1:0] high;
    logic                       two;
    two  = map.spare_used && (map.spare_col != map.half_bad);
    low  = (two && (map.spare_col < map.half_bad)) ? map.spare_col : map.half_bad;
    high = (two && (map.spare_col > map.half_bad)) ? map.spare_col : map.half_bad;
    for (int unsigned i = 0; i < HalfLanes; i++) begin
      logic [LaneIdxW:0] lane;
      lane = (LaneIdxW + 1)'(i);
      if (lane >= {1'b0, low}) begin
        lane = lane + 1'b1;
      end
      if (two && (lane >= {1'b0, high})) begin
        lane = lane + 1'b1;
      end
      shift[i] = HalfShiftW'(lane - (LaneIdxW + 1)'(i));
    end
    return shift;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // physical lane that carries logical column col under a map
  function automatic logic [LaneIdxW-1:0] lane_of_col(lane_map_t map, int unsigned col);
    half_shift_t shift;
    int unsigned position;
    if (map.half) begin
      shift    = half_shift(map);
      position = (col < HalfLanes) ? col : col - HalfLanes;
      return LaneIdxW'(position) + LaneIdxW'(shift[position]);
    end
    if (map.spare_used && (map.spare_col == LaneIdxW'(col))) begin
      return LaneIdxW'(SpareLane);
    end
    return LaneIdxW'(col);
  endfunction

endpackage
