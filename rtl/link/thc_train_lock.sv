// =============================================================================
// thc_train_lock.sv : block lock and bit shift for one lane
// =============================================================================

`include "thc_assert.svh"

module thc_train_lock
  import thc_pkg::*;
  import thc_train_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 restart_i,
    input  logic                 freeze_i,
    input  logic [UiPerFlit-1:0] rx_i,
    output logic [UiPerFlit-1:0] word_o,
    output logic                 good_o,
    output logic                 go_o,
    output logic                 locked_o,
    output logic [ LaneIdxW-1:0] lane_num_o
);

  typedef enum logic [1:0] {
    LOCK_HUNT,
    LOCK_SETTLE,
    LOCK_CHECK,
    LOCK_LOCKED
  } lock_state_e;

  localparam int unsigned GoodCntW = $clog2(LockGood);
  localparam int unsigned BadCntW = $clog2(LockBad);
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  logic [  UiPerFlit-1:0] cur_q;
  logic [  UiPerFlit-1:0] prev_q;
  logic [2*UiPerFlit-1:0] window;
  logic [  UiPerFlit-1:0] match;
  logic [  UiPerFlit-1:0] match_high;
  logic [    OffsetW-1:0] pick;
  logic [  UiPerFlit-1:0] word_q;
  logic [    MarkerW-1:0] marker;
  logic [            7:0] check;
  logic                   marker_train;
  logic                   marker_go;
  logic                   crc_ok;
  logic                   good;
  logic                   good_q;

  lock_state_e state_q, state_d;
  logic [OffsetW-1:0] offset_q, offset_d;
  logic [OffsetW-1:0] start_q, start_d;
  logic [GoodCntW-1:0] good_cnt_q, good_cnt_d;
  logic [BadCntW-1:0] bad_cnt_q, bad_cnt_d;
  logic [SettleW-1:0] settle_q, settle_d;
  logic [LaneIdxW-1:0] lane_num_q;

  // ===========================================================================
  // Window and bit shift
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q  <= '0;
      prev_q <= '0;
      word_q <= '0;
    end else begin
      cur_q  <= rx_i;
      prev_q <= cur_q;
      word_q <= window[{1'b0, offset_q}+:UiPerFlit];
    end
  end

  // older word in the low half, so offset k takes UIs k..k+63
  assign window = {cur_q, prev_q};

  // ===========================================================================
  // Marker hunt
  // ===========================================================================

  always_comb begin
    for (int unsigned k = 0; k < UiPerFlit; k++) begin
      match[k] = (window[k+:MarkerW] == TrainMarker);
    end
  end

  // rotate the search past offsets that failed their check
  assign match_high = match & ({UiPerFlit{1'b1}} << start_q);

  always_comb begin
    pick = '0;
    if (match_high != '0) begin
      for (int k = UiPerFlit - 1; k >= 0; k--) begin
        if (match_high[k]) begin
          pick = OffsetW'(k);
        end
      end
    end else begin
      for (int k = UiPerFlit - 1; k >= 0; k--) begin
        if (match[k]) begin
          pick = OffsetW'(k);
        end
      end
    end
  end

  // ===========================================================================
  // Block check
  // ===========================================================================

  assign marker       = word_q[MarkerW-1:0];
  assign check        = word_q[BlockBits-1:CheckBits];
  assign marker_train = (marker == TrainMarker);
  assign marker_go    = (marker == GoMarker);
  assign crc_ok       = (train_crc8(word_q[CheckBits-1:0]) == check);
  assign good         = (marker_train || marker_go) && crc_ok;

  // ===========================================================================
  // Lock state
  // ===========================================================================

  always_comb begin
    state_d    = state_q;
    offset_d   = offset_q;
    start_d    = start_q;
    good_cnt_d = good_cnt_q;
    bad_cnt_d  = bad_cnt_q;
    settle_d   = settle_q;

    unique case (state_q)
      LOCK_HUNT: begin
        if (match != '0) begin
          offset_d = pick;
          settle_d = SettleW'(SettleCycles - 1);
          state_d  = LOCK_SETTLE;
        end
      end

      LOCK_SETTLE: begin
        settle_d = settle_q - 1'b1;
        if (settle_q == '0) begin
          good_cnt_d = '0;
          state_d    = LOCK_CHECK;
        end
      end

      LOCK_CHECK: begin
        if (good_q) begin
          good_cnt_d = good_cnt_q + 1'b1;
          if (good_cnt_q == GoodCntW'(LockGood - 1)) begin
            bad_cnt_d = '0;
            state_d   = LOCK_LOCKED;
          end
        end else begin
          start_d = offset_q + 1'b1;
          state_d = LOCK_HUNT;
        end
      end

      LOCK_LOCKED: begin
        if (good_q) begin
          bad_cnt_d = '0;
        end else begin
          bad_cnt_d = bad_cnt_q + 1'b1;
          if (bad_cnt_q == BadCntW'(LockBad - 1)) begin
            start_d = offset_q;
            state_d = LOCK_HUNT;
          end
        end
      end

      default: state_d = LOCK_HUNT;
    endcase

    // the bit shift stays fixed while the plane carries flits
    if (freeze_i) begin
      state_d  = state_q;
      offset_d = offset_q;
    end
    if (restart_i) begin
      state_d = LOCK_HUNT;
      start_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= LOCK_HUNT;
      offset_q   <= '0;
      start_q    <= '0;
      good_cnt_q <= '0;
      bad_cnt_q  <= '0;
      settle_q   <= '0;
      good_q     <= 1'b0;
      lane_num_q <= '0;
    end else begin
      state_q    <= state_d;
      offset_q   <= offset_d;
      start_q    <= start_d;
      good_cnt_q <= good_cnt_d;
      bad_cnt_q  <= bad_cnt_d;
      settle_q   <= settle_d;
      good_q     <= good;
      if (good) begin
        lane_num_q <= word_q[MarkerW+:LaneIdxW];
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign word_o     = word_q;
  assign good_o     = good;
  assign go_o       = good && marker_go;
  assign locked_o   = (state_q == LOCK_LOCKED);
  assign lane_num_o = lane_num_q;

  for (genvar back = 1; back <= LockGood; back++) begin : g_lock_run
    `THC_ASSERT(lock_after_good_run, $rose(locked_o) |-> $past(good_q, back), clk_i, rst_ni)
  end

  `THC_ASSERT_KNOWN(lock_state_known, state_q, clk_i, rst_ni)
  `THC_ASSERT(lock_needs_match, (state_q == LOCK_HUNT && state_d == LOCK_SETTLE) |-> match != '0,
              clk_i, rst_ni)
  `THC_ASSERT(lock_pick_matches, (match != '0) |-> match[pick], clk_i, rst_ni)

endmodule
