// =============================================================================
// thc_train_tx.sv : training block transmitter and data pass
// =============================================================================

`include "thc_assert.svh"

module thc_train_tx
  import thc_pkg::*;
  import thc_train_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            enable_i,
    input  logic            up_i,
    input  logic            go_i,
    input  logic            ready_i,
    input  logic            ack_seen_i,
    input  logic            state_kept_i,
    input  lane_map_t       rx_map_i,
    input  logic            seq_valid_i,
    input  seq_t      [1:0] last_good_i,
    input  phy_word_t       lane_tx_i,
    output phy_word_t       phy_tx_o
);

  logic        [FrameCntW-1:0] frame_cnt_q;
  train_word_t                 common;
  logic        [          7:0] common_check;
  phy_word_t                   phy_tx_d;
  phy_word_t                   phy_tx_q;

  // ===========================================================================
  // Block fields
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_cnt_q <= '0;
    end else begin
      frame_cnt_q <= frame_cnt_q + 1'b1;
    end
  end

  always_comb begin
    common             = '0;
    common.marker      = go_i ? GoMarker : TrainMarker;
    common.ack_seen    = ack_seen_i;
    common.ready       = ready_i;
    common.state_kept  = state_kept_i;
    common.rx_map      = rx_map_i;
    common.last_good_0 = last_good_i[0];
    common.last_good_1 = last_good_i[1];
    common.seq_valid   = seq_valid_i;
    common.frame       = (frame_cnt_q == '0);
  end

  // The check is linear with a zero start, so the lane number adds a constant.
  assign common_check = train_crc8(common[CheckBits-1:0]);

  // ===========================================================================
  // Lane words
  // ===========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      train_word_t block;
      block       = common;
      block.lane  = LaneIdxW'(lane);
      block.check = common_check ^ train_crc8(CheckBits'(lane) << 16);
      if (up_i) begin
        phy_tx_d[lane] = lane_tx_i[lane];
      end else if (enable_i) begin
        phy_tx_d[lane] = block;
      end else begin
        phy_tx_d[lane] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phy_tx_q <= '0;
    end else begin
      phy_tx_q <= phy_tx_d;
    end
  end

  assign phy_tx_o = phy_tx_q;

  `THC_ASSERT(tx_go_not_up, go_i |-> !up_i, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(tx_word_known, phy_tx_q, clk_i, rst_ni)

endmodule
