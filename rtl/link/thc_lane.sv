// =============================================================================
// thc_lane.sv : product code, lane health and spare steering
// =============================================================================

`include "thc_assert.svh"

module thc_lane
  import thc_pkg::*;
  import thc_lane_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      tx_valid_i,
    input  payload_t                  tx_payload_i,
    output logic                      tx_ready_o,
    output phy_word_t                 lane_tx_o,
    input  phy_word_t                 lane_rx_i,
    input  logic                      lane_rx_valid_i,
    output logic                      rx_valid_o,
    output payload_t                  rx_payload_o,
    output logic                      rx_corrected_o,
    output logic                      rx_uncorrectable_o,
    input  logic                      dlv_valid_i,
    input  seq_t                      dlv_seq_i,
    input  seq_t                      exp_seq_i,
    output logic      [LaneCodeW-1:0] lc_tx_o,
    input  logic                      lc_rx_valid_i,
    input  logic      [LaneCodeW-1:0] lc_rx_i,
    input  lane_map_t                 tx_map_init_i,
    input  lane_map_t                 rx_map_init_i,
    output lane_map_t                 rx_map_o,
    output lane_map_t                 tx_map_o,
    input  logic      [         15:0] cfg_window_i,
    input  logic      [          7:0] cfg_threshold_i,
    input  logic      [         15:0] cfg_check_len_i,
    output col_vec_t                  col_err_o,
    output logic                      lane_fault_o,
    output logic      [ LaneIdxW-1:0] lane_fault_idx_o
);

  // ===========================================================================
  // Control and maps
  // ===========================================================================

  lane_map_t                  tx_flit_map;
  half_shift_t                tx_flit_shift;
  lane_vec_t                  tx_release;
  logic                       tx_ready;
  logic                       dec_valid;
  logic                       dec_bad;
  code_word_t                 dec_code;
  lane_vec_t                  pattern_err;
  logic                       raw_valid;
  logic                       raw_bad;
  code_word_t                 raw_code;
  logic                       suspect_valid;
  logic        [LaneIdxW-1:0] suspect_lane;
  lane_vec_t                  suspect_vec;
  logic                       pause;
  lane_map_t                  dec_map;
  logic                       rx_drop;
  logic                       dec_corrected;
  col_vec_t                   dec_col_err;
  logic                       cmp_valid;
  col_vec_t                   cmp_cols;

  thc_lane_ctl u_ctl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tx_valid_i      (tx_valid_i),
      .tx_ready_i      (tx_ready),
      .tx_payload_i    (tx_payload_i),
      .tx_flit_map_o   (tx_flit_map),
      .tx_flit_shift_o (tx_flit_shift),
      .tx_release_o    (tx_release),
      .rx_up_i         (lane_rx_valid_i),
      .dec_valid_i     (dec_valid),
      .dec_bad_i       (dec_bad),
      .pattern_err_i   (pattern_err),
      .suspect_valid_i (suspect_valid),
      .suspect_lane_i  (suspect_lane),
      .pause_o         (pause),
      .rx_drop_o       (rx_drop),
      .lc_tx_o         (lc_tx_o),
      .dlv_valid_i     (dlv_valid_i),
      .lc_rx_valid_i   (lc_rx_valid_i),
      .lc_rx_i         (lc_rx_i),
      .tx_map_init_i   (tx_map_init_i),
      .rx_map_init_i   (rx_map_init_i),
      .rx_map_o        (rx_map_o),
      .dec_map_o       (dec_map),
      .tx_map_o        (tx_map_o),
      .cfg_check_len_i (cfg_check_len_i),
      .lane_fault_o    (lane_fault_o),
      .lane_fault_idx_o(lane_fault_idx_o)
  );

  // ===========================================================================
  // Transmit
  // ===========================================================================

  // In half width the encoder takes a flit every second cycle.
  logic tx_lane_valid;

  thc_lane_enc u_enc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (tx_valid_i),
      .payload_i(tx_payload_i),
      .map_i    (tx_flit_map),
      .shift_i  (tx_flit_shift),
      .release_i(tx_release),
      .ready_o  (tx_ready),
      .valid_o  (tx_lane_valid),
      .lane_o   (lane_tx_o)
  );

  // ===========================================================================
  // Receive
  // ===========================================================================

  thc_lane_dec u_dec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (lane_rx_valid_i),
      .lane_i         (lane_rx_i),
      .map_i          (dec_map),
      .raw_valid_o    (raw_valid),
      .raw_bad_o      (raw_bad),
      .raw_code_o     (raw_code),
      .valid_o        (dec_valid),
      .code_o         (dec_code),
      .corrected_o    (dec_corrected),
      .uncorrectable_o(dec_bad),
      .col_err_o      (dec_col_err),
      .pattern_err_o  (pattern_err)
  );

  // a flit held back during a change of width is not shown at all
  assign tx_ready_o         = tx_ready;
  assign rx_valid_o         = dec_valid && !rx_drop;
  assign rx_corrected_o     = dec_corrected;
  assign rx_uncorrectable_o = dec_bad && !rx_drop;
  assign rx_payload_o       = code_to_payload(dec_code);
  assign col_err_o          = rx_drop ? '0 : dec_col_err;

  // ===========================================================================
  // Lane health
  // ===========================================================================

  thc_lane_health u_health (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .raw_valid_i    (raw_valid),
      .raw_bad_i      (raw_bad),
      .raw_code_i     (raw_code),
      .dec_valid_i    (dec_valid),
      .dec_bad_i      (dec_bad),
      .dec_code_i     (dec_code),
      .col_err_i      (dec_col_err),
      .dlv_valid_i    (dlv_valid_i),
      .dlv_seq_i      (dlv_seq_i),
      .exp_seq_i      (exp_seq_i),
      .map_i          (rx_map_o),
      .pause_i        (pause),
      .cfg_window_i   (cfg_window_i),
      .cfg_threshold_i(cfg_threshold_i),
      .cmp_valid_o    (cmp_valid),
      .cmp_cols_o     (cmp_cols),
      .suspect_valid_o(suspect_valid),
      .suspect_lane_o (suspect_lane),
      .suspect_vec_o  (suspect_vec)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef THC_ASSERTS_ON
  // Edges out of reset. The edge that releases rst_ni is not disabled, and a
  // $past of three edges or more reaches from it back across a short reset
  // to a flit that the reset has flushed. Such a property stays disabled
  // until four edges after the release.
  logic [3:0] settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[2:0], 1'b1};
    end
  end
`endif

  `THC_ASSERT(lane_tx_valid_follows, $past(tx_ready, 2) |-> tx_lane_valid == $past(tx_valid_i, 2),
              clk_i, rst_ni)
  `THC_ASSERT(lane_ready_low_once, !tx_ready |=> tx_ready, clk_i, rst_ni)
  `THC_ASSERT(lane_rx_latency, rx_valid_o |-> $past(lane_rx_valid_i, 3), clk_i, rst_ni)
  `THC_ASSERT(lane_rx_full_latency, $past(lane_rx_valid_i, 3) && !$past(dec_map.half, 4)
                                    |-> dec_valid, clk_i, rst_ni && settled_q[3])
  `THC_ASSERT(lane_drop_only_bad, rx_drop |-> dec_valid && dec_bad, clk_i, rst_ni)
  `THC_ASSERT(lane_flags_with_valid, (rx_corrected_o || rx_uncorrectable_o) |-> rx_valid_o, clk_i,
              rst_ni)
  `THC_ASSERT(lane_cmp_cols_known, cmp_valid |-> !$isunknown(cmp_cols), clk_i, rst_ni)
  `THC_ASSERT(lane_suspect_known, suspect_valid |-> !$isunknown(suspect_vec), clk_i, rst_ni)
  `THC_ASSERT_KNOWN(lane_lc_known, lc_tx_o, clk_i, rst_ni)

endmodule
