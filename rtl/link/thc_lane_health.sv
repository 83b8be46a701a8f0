// =============================================================================
// thc_lane_health.sv : raw-copy compare and statistical lane detector
// =============================================================================

`include "thc_assert.svh"

module thc_lane_health
  import thc_pkg::*;
  import thc_lane_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // decoder stage 2
    input  logic                      raw_valid_i,
    input  logic                      raw_bad_i,
    input  code_word_t                raw_code_i,
    // decoder output
    input  logic                      dec_valid_i,
    input  logic                      dec_bad_i,
    input  code_word_t                dec_code_i,
    input  col_vec_t                  col_err_i,
    // link retry
    input  logic                      dlv_valid_i,
    input  seq_t                      dlv_seq_i,
    input  seq_t                      exp_seq_i,
    // control
    input  lane_map_t                 map_i,
    input  logic                      pause_i,
    input  logic       [ WindowW-1:0] cfg_window_i,
    input  logic       [LaneCntW-1:0] cfg_threshold_i,
    output logic                      cmp_valid_o,
    output col_vec_t                  cmp_cols_o,
    output logic                      suspect_valid_o,
    output logic       [LaneIdxW-1:0] suspect_lane_o,
    output lane_vec_t                 suspect_vec_o
);

  localparam int unsigned TreeLevels = $clog2(NumLanes);
  localparam int unsigned TreeSize = 2 ** TreeLevels;
  localparam int unsigned ColCntW = $clog2(NumCols + 1);

  // ===========================================================================
  // Raw copy of the last flit that failed decode
  // ===========================================================================

  localparam int unsigned WaitW = $clog2(DeliverWait + 2);

  cmp_word_t             raw_q;
  cmp_word_t             clean_q;
  logic                  raw_held_q;
  logic                  clean_held_q;
  logic      [WaitW-1:0] seq_wait_q;
  logic      [WaitW-1:0] clean_age_q;
  seq_t                  raw_seq_q;
  // Only the control field of the decoded payload is read here.
  /* verilator lint_off UNUSEDSIGNAL */
  payload_t              dec_payload;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  raw_ready;
  logic                  clean_fresh;
  logic                  take_raw;
  logic                  take_clean;
  logic                  raw_done;
  logic                  compare;

  assign dec_payload = code_to_payload(dec_code_i);

  // A held raw copy is kept until its number is delivered. The failing flits
  // that follow it within the round trip are mostly flits link retry drops
  // anyway, and taking them would leave no pair to compare.
  assign take_raw = raw_valid_i && raw_bad_i && !raw_held_q && !pause_i;

  // The expected number is sampled DeliverWait cycles after the failing
  // flit leaves the decoder, when link retry has handled every flit ahead of
  // it and no replay of it can have been delivered yet.
  assign raw_ready = raw_held_q && (seq_wait_q == '0);

  // A clean copy not delivered within DeliverWait cycles failed its CRC, so
  // a later copy may replace it. A fresh one is kept for the delivery.
  assign clean_fresh = clean_held_q && (clean_age_q <= WaitW'(DeliverWait));

  assign take_clean = dec_valid_i && !dec_bad_i && dec_payload.ctrl.seqd &&
      (dec_payload.ctrl.seq == raw_seq_q) && raw_ready && !clean_fresh;

  // The first delivery after the number is known ends the raw copy. Any
  // other number than its own means the copy is stale (after a link-down).
  assign raw_done = dlv_valid_i && raw_ready;
  assign compare = raw_done && (dlv_seq_i == raw_seq_q) && clean_fresh;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_held_q   <= 1'b0;
      clean_held_q <= 1'b0;
      seq_wait_q   <= '0;
      clean_age_q  <= '0;
      raw_seq_q    <= '0;
    end else begin
      if (seq_wait_q == WaitW'(1)) begin
        raw_seq_q <= exp_seq_i;
      end
      if (take_raw) begin
        seq_wait_q <= WaitW'(DeliverWait + 1);
      end else if (seq_wait_q != '0) begin
        seq_wait_q <= seq_wait_q - 1'b1;
      end

      if (take_clean) begin
        clean_age_q <= '0;
      end else if (clean_age_q <= WaitW'(DeliverWait)) begin
        clean_age_q <= clean_age_q + 1'b1;
      end

      if (take_raw) begin
        raw_held_q   <= 1'b1;
        clean_held_q <= 1'b0;
      end else if (raw_done || pause_i) begin
        raw_held_q   <= 1'b0;
        clean_held_q <= 1'b0;
      end else if (take_clean) begin
        clean_held_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_raw) begin
      raw_q <= cmp_rows(raw_code_i);
    end
    if (take_clean) begin
      clean_q <= cmp_rows(dec_code_i);
    end
  end

  // ===========================================================================
  // Compare the slot rows
  // ===========================================================================

  col_vec_t diff_d;
  col_vec_t diff_q;
  logic     diff_valid_q;

  always_comb begin
    for (int unsigned c = 0; c < NumCols; c++) begin
      diff_d[c] = |(raw_q[c] ^ clean_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_valid_q <= 1'b0;
      diff_q       <= '0;
    end else begin
      diff_valid_q <= compare;
      diff_q       <= diff_d;
    end
  end

  // More than two differing columns means the copies are different flits
  // (an idle flit that failed while this number was expected), not a lane.
  logic [ColCntW-1:0] diff_count;
  logic               diff_use;

  assign diff_count  = ColCntW'($countones(diff_q));
  assign diff_use    = diff_valid_q && (diff_count != '0) && (diff_count <= ColCntW'(2));
  assign cmp_valid_o = diff_valid_q;
  assign cmp_cols_o  = diff_q;

  // ===========================================================================
  // Column hits to lanes
  // ===========================================================================

  function automatic lane_vec_t cols_to_lanes(col_vec_t cols, lane_map_t map);
    lane_vec_t lanes;
    lanes = '0;
    for (int unsigned c = 0; c < NumCols; c++) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (lane_of_col(map, c) == LaneIdxW'(l)) begin
          lanes[l] |= cols[c];
        end
      end
    end
    return lanes;
  endfunction

  lane_vec_t syn_lanes_q;
  lane_vec_t cmp_lanes_q;
  logic      flit_lanes_q;
  lane_vec_t syn_hit_q;
  lane_vec_t cmp_hit_q;
  logic      flit_q;
  logic      syn_many;

  // more than DetectMaxLanes lanes failing in one flit
  always_comb begin
    int unsigned count;
    count = 0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      count += int'(syn_lanes_q[l]);
    end
    syn_many = (count > DetectMaxLanes);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_lanes_q  <= '0;
      cmp_lanes_q  <= '0;
      flit_lanes_q <= 1'b0;
      syn_hit_q    <= '0;
      cmp_hit_q    <= '0;
      flit_q       <= 1'b0;
    end else begin
      flit_lanes_q <= dec_valid_i && !pause_i;
      syn_lanes_q  <= (dec_valid_i && !pause_i) ? cols_to_lanes(col_err_i, map_i) : '0;
      cmp_lanes_q  <= (diff_use && !pause_i) ? cols_to_lanes(diff_q, map_i) : '0;
      flit_q       <= flit_lanes_q && !pause_i;
      syn_hit_q    <= (syn_many || pause_i) ? '0 : syn_lanes_q;
      cmp_hit_q    <= pause_i ? '0 : cmp_lanes_q;
    end
  end

  // ===========================================================================
  // Window counters
  // ===========================================================================

  lane_cnt_t [NumLanes-1:0] cnt_q;
  logic      [ WindowW-1:0] window_q;
  logic                     window_end;

  assign window_end = flit_q && (cfg_window_i != '0) && (window_q >= cfg_window_i - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
      cnt_q    <= '0;
    end else begin
      if (window_end) begin
        window_q <= '0;
      end else if (flit_q) begin
        window_q <= window_q + 1'b1;
      end
      for (int unsigned l = 0; l < NumLanes; l++) begin
        logic [LaneCntW:0] sum;
        sum = {1'b0, cnt_q[l]} + (LaneCntW + 1)'(syn_hit_q[l]) + (LaneCntW + 1)'(cmp_hit_q[l]);
        if (window_end) begin
          cnt_q[l] <= '0;
        end else if (sum[LaneCntW]) begin
          cnt_q[l] <= '1;
        end else begin
          cnt_q[l] <= sum[LaneCntW-1:0];
        end
      end
    end
  end

  // ===========================================================================
  // Worst suspect, one tree level per cycle
  // ===========================================================================

  lane_cnt_t [TreeLevels:0][TreeSize-1:0] tree_cnt_q;
  logic [TreeLevels:0][TreeSize-1:0][LaneIdxW-1:0] tree_idx_q;
  logic [TreeLevels:0] tree_valid_q;
  lane_vec_t [TreeLevels:0] tree_vec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_valid_q <= '0;
      tree_cnt_q   <= '0;
      tree_idx_q   <= '0;
      tree_vec_q   <= '0;
    end else begin
      // leaves: suspects keep their count, others enter as zero
      tree_valid_q[0] <= window_end;
      for (int unsigned l = 0; l < TreeSize; l++) begin
        tree_idx_q[0][l] <= LaneIdxW'(l);
        if ((l < NumLanes) && (cnt_q[l] != '0) && (cnt_q[l] >= cfg_threshold_i)) begin
          tree_cnt_q[0][l] <= cnt_q[l];
          tree_vec_q[0][l] <= 1'b1;
        end else begin
          tree_cnt_q[0][l] <= '0;
          if (l < NumLanes) begin
            tree_vec_q[0][l] <= 1'b0;
          end
        end
      end

      for (int unsigned v = 1; v <= TreeLevels; v++) begin
        tree_valid_q[v] <= tree_valid_q[v-1];
        tree_vec_q[v]   <= tree_vec_q[v-1];
        for (int unsigned n = 0; n < (TreeSize >> v); n++) begin
          if (tree_cnt_q[v-1][2*n+1] > tree_cnt_q[v-1][2*n]) begin
            tree_cnt_q[v][n] <= tree_cnt_q[v-1][2*n+1];
            tree_idx_q[v][n] <= tree_idx_q[v-1][2*n+1];
          end else begin
            tree_cnt_q[v][n] <= tree_cnt_q[v-1][2*n];
            tree_idx_q[v][n] <= tree_idx_q[v-1][2*n];
          end
        end
      end
    end
  end

  assign suspect_valid_o = tree_valid_q[TreeLevels] && (tree_vec_q[TreeLevels] != '0);
  assign suspect_lane_o  = tree_idx_q[TreeLevels][0];
  assign suspect_vec_o   = tree_vec_q[TreeLevels];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT(health_suspect_in_vec, suspect_valid_o |-> suspect_vec_o[suspect_lane_o], clk_i,
              rst_ni)
  `THC_ASSERT(health_compare_held, compare |-> clean_held_q && raw_held_q, clk_i, rst_ni)
  `THC_ASSERT(health_raw_kept, raw_held_q && !raw_done && !pause_i |=> raw_held_q, clk_i, rst_ni)
  `THC_ASSERT(health_clean_after_seq, take_clean |-> seq_wait_q == '0, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(health_suspect_known, suspect_valid_o, clk_i, rst_ni)

endmodule
