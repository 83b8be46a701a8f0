// =============================================================================
// tb_train_chan.sv : lane channel with bit offset, skew and order
// =============================================================================

module tb_train_chan
  import thc_pkg::*;
(
    input  logic                                     clk_i,
    input  phy_word_t                                in_i,
    input  logic        [NumLanes-1:0][         5:0] offset_i,
    input  logic        [NumLanes-1:0][         2:0] skew_i,
    input  logic        [NumLanes-1:0][LaneIdxW-1:0] source_i,
    input  lane_vec_t                                stuck_i,
    input  int unsigned                              noise_i,
    input  int unsigned                              delay_i,
    output phy_word_t                                out_o
);

  localparam int unsigned MaxDelay = 32;
  localparam int unsigned HistDepth = MaxDelay + 6;

  phy_word_t history_q[HistDepth];

  // one flipped bit on a wire in noise_i words out of 1024
  phy_word_t flip_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned wire_idx = 0; wire_idx < NumLanes; wire_idx++) begin
      flip_q[wire_idx] <= '0;
      if ($urandom_range(1023) < noise_i) begin
        flip_q[wire_idx][$urandom_range(UiPerFlit-1)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    history_q[0] <= in_i;
    for (int unsigned i = 1; i < HistDepth; i++) begin
      history_q[i] <= history_q[i-1];
    end
  end

  // Wire j carries transmit lane source_i[j], late by delay_i + skew_i[j]
  // cycles and offset_i[j] UIs.
  always_comb begin
    for (int unsigned wire_idx = 0; wire_idx < NumLanes; wire_idx++) begin
      logic        [2*UiPerFlit-1:0] pair;
      int unsigned                   lane;
      int unsigned                   skew;
      lane = source_i[wire_idx];
      skew = delay_i + skew_i[wire_idx];
      pair = {history_q[skew][lane], history_q[skew+1][lane]};
      out_o[wire_idx] = pair[UiPerFlit-offset_i[wire_idx]+:UiPerFlit];
      if (stuck_i[wire_idx]) begin
        out_o[wire_idx] = '0;
      end
      out_o[wire_idx] ^= flip_q[wire_idx];
    end
  end

endmodule
