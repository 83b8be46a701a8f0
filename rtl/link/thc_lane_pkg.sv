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

  // Raw-copy compare rows, slot bits only. Row 3 holds slot bits in columns
  // 8 to 15 and CRC bits in the others, so it is masked there.
  localparam int unsigned CmpRowFirst = 3;
  localparam int unsigned CmpRowLast = 62;
  localparam int unsigned CmpRows = CmpRowLast - CmpRowFirst + 1;
  localparam int unsigned CmpSlotColFirst = 8;
  localparam int unsigned CmpSlotColLast = 15;

  localparam int unsigned LaneCntW = 8;
  localparam int unsigned CheckSettle = 16;
  localparam int unsigned WindowW = 16;

  // A flit whose failing columns lie on more than two lanes is not counted,
  // because one or two faulty lanes cannot make it.
  localparam int unsigned DetectMaxLanes = 2;

  // The isolation check confirms a lane on pattern errors in at least one
  // flit in 2**CheckHitShift of the check length, and at least one. A fault
  // on 1% of flits gives 2.56 times that on average.
  localparam int unsigned CheckHitShift = 8;

  // During a change of width a failing flit is passed to link retry only at
  // the start of a failing run and then once in DropRun.
  localparam int unsigned DropRun = 32;

  // failing flits in a row before the decoder tries the other map after a
  // switch of width, a power of two no larger than DropRun
  localparam int unsigned HuntRun = 16;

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

  // rows 3 to 62 of a code word, row 3 cleared outside columns 8 to 15
  function automatic cmp_word_t cmp_rows(code_word_t code);
    cmp_word_t rows;
    for (int unsigned c = 0; c < NumCols; c++) begin
      rows[c] = code[c][CmpRowLast:CmpRowFirst];
      if ((c < CmpSlotColFirst) || (c > CmpSlotColLast)) begin
        rows[c][0] = 1'b0;
      end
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
