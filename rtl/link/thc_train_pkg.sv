// =============================================================================
// thc_train_pkg.sv : training block layout and lane map rule
// =============================================================================

package thc_train_pkg;

  import thc_pkg::*;

  // ===========================================================================
  // Block layout
  // ===========================================================================

  // Same field order as train_blk_t, with the reserved nibble cut to one frame
  // bit so that the block fills exactly 64 bits and the check sits in 63:56.
  typedef struct packed {
    logic [7:0]          check;
    logic                frame;
    logic                seq_valid;
    seq_t                last_good_1;
    seq_t                last_good_0;
    lane_map_t           rx_map;
    logic [1:0]          rsvd_map;
    logic                state_kept;
    logic                ready;
    logic                ack_seen;
    logic [LaneIdxW-1:0] lane;
    logic [15:0]         marker;
  } train_word_t;

  localparam int unsigned BlockBits = 64;
  localparam int unsigned CheckBits = 56;
  localparam int unsigned MarkerW = 16;
  localparam int unsigned OffsetW = 6;

  // the final block before data carries the inverted marker
  localparam logic [MarkerW-1:0] GoMarker = ~TrainMarker;

  // ===========================================================================
  // Timing constants
  // ===========================================================================

  localparam int unsigned LockGood = 4;  // good blocks to confirm lock
  localparam int unsigned LockBad = 4;  // bad blocks to lose lock
  localparam int unsigned SettleCycles = 2;  // offset change to checked block
  localparam int unsigned LockWait = 64;  // first lock to lane evaluation
  localparam int unsigned FramePeriod = 16;  // blocks per frame bit
  localparam int unsigned DeskewDepth = 8;
  localparam int unsigned MaxSkew = 6;  // cycles, after the bit shift
  localparam int unsigned AlignWait = 64;  // frame capture time-out
  localparam int unsigned AckLead = 4;  // ack blocks before the go block
  localparam int unsigned GoWait = 1024;  // own go block to the peer's, at most
  localparam int unsigned MaxFailLanes = 2;

  localparam int unsigned FrameCntW = $clog2(FramePeriod);
  localparam int unsigned DeskewPtrW = $clog2(DeskewDepth);
  localparam int unsigned AgeW = $clog2(FramePeriod);
  localparam int unsigned DeskewW = BlockBits + 2;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // CRC-8 x^8+x^2+x+1, init 0, bit 55 first
  function automatic logic [7:0] train_crc8(logic [CheckBits-1:0] data);
    logic [7:0] crc;
    logic       feedback;
    crc = '0;
    for (int i = CheckBits - 1; i >= 0; i--) begin
      feedback = crc[7] ^ data[i];
      crc = {crc[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
    end
    return crc;
  endfunction

  // lanes left out by a receive map
  function automatic lane_vec_t map_isolated(lane_map_t map);
    lane_vec_t lanes;
    lanes = '0;
    if (map.spare_used && map.spare_col < LaneIdxW'(NumLanes)) begin
      lanes[map.spare_col] = 1'b1;
    end
    if (map.half && map.half_bad < LaneIdxW'(NumLanes)) begin
      lanes[map.half_bad] = 1'b1;
    end
    return lanes;
  endfunction

  function automatic int unsigned lane_count(lane_vec_t lanes);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < NumLanes; i++) begin
      count += int'(lanes[i]);
    end
    return count;
  endfunction

  // Receive map to advertise and to use at link-up, given the map kept from
  // before and the lanes that failed training. A kept map stays as it is
  // when it already leaves out every failed lane.
  function automatic lane_map_t train_rx_map(lane_map_t map, lane_vec_t fail);
    lane_vec_t   out_lanes;
    lane_map_t   result;
    int unsigned low;
    int unsigned high;
    out_lanes = fail | map_isolated(map);
    if ((fail & ~map_isolated(map)) == '0) begin
      return map;
    end
    low  = NumLanes;
    high = NumLanes;
    for (int i = NumLanes - 1; i >= 0; i--) begin
      if (out_lanes[i]) begin
        low = i;
      end
    end
    for (int i = 0; i < NumLanes; i++) begin
      if (out_lanes[i]) begin
        high = i;
      end
    end
    result = LaneMapStraight;
    if (lane_count(out_lanes) == 1 && low != SpareLane) begin
      result.spare_used = 1'b1;
      result.spare_col  = LaneIdxW'(low);
    end else if (lane_count(out_lanes) == 2 && high == SpareLane) begin
      result.half     = 1'b1;
      result.half_bad = LaneIdxW'(low);
    end else if (lane_count(out_lanes) == 2) begin
      result.spare_used = 1'b1;
      result.spare_col  = LaneIdxW'(low);
      result.half       = 1'b1;
      result.half_bad   = LaneIdxW'(high);
    end
    return result;
  endfunction

endpackage
