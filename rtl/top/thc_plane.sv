// =============================================================================
// thc_plane.sv : training, lane unit and link retry of one plane
// =============================================================================

`include "thc_assert.svh"

module thc_plane
  import thc_pkg::*;
#(
    parameter int unsigned Plane = 0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // PHY
    input  phy_word_t                   phy_rx_i,
    output phy_word_t                   phy_tx_o,
    // pack and unpack
    input  logic                        tx_valid_i,
    input  slots_t                      tx_slots_i,
    output logic                        tx_ready_o,
    input  logic                        stream_on_i,
    output logic                        dlv_valid_o,
    output slots_t                      dlv_slots_o,
    // training control
    input  logic                        enable_i,
    input  logic                        retrain_i,
    input  lane_vec_t                   lane_en_i,
    input  logic                        state_kept_i,
    input  logic                        hold_i,
    input  logic                        llr_clear_i,
    input  seq_t         [         1:0] last_good_all_i,
    output logic                        peer_state_kept_o,
    output logic                        peer_valid_o,
    output logic                        peer_seq_valid_o,
    output seq_t         [         1:0] peer_last_good_o,
    // configuration
    input  logic         [        15:0] cfg_window_i,
    input  logic         [         7:0] cfg_threshold_i,
    input  logic         [        15:0] cfg_check_len_i,
    input  logic         [        15:0] cfg_ack_timeout_i,
    input  logic         [         7:0] cfg_replay_limit_i,
    input  logic         [         7:0] cfg_undec_limit_i,
    // status
    output logic                        up_o,
    output logic                        training_o,
    output logic                        reversed_o,
    output logic                        idle_o,
    output seq_t                        last_good_o,
    output lane_map_t                   rx_map_o,
    output lane_map_t                   tx_map_o,
    output lane_vec_t                   lock_fail_o,
    output logic                        link_down_o,
    output down_cause_e                 down_cause_o,
    output logic                        train_err_o,
    output logic                        train_unaligned_o,
    output logic                        train_no_go_o,
    output logic                        lane_fault_o,
    output logic         [LaneIdxW-1:0] lane_fault_idx_o,
    output logic                        lane_fault_half_o,
    output logic                        lane_fault_train_o,
    // counter events
    output logic                        cnt_tx_flit_o,
    output logic                        cnt_rx_flit_o,
    output logic                        cnt_replay_o,
    output logic                        cnt_nak_o,
    output logic                        cnt_corrected_o,
    // handoff, from and to route
    input  logic                        rx_freeze_i,
    input  logic                        tunnel_valid_i,
    input  seq_t                        tunnel_from_i,
    output logic                        tunnel_done_o,
    output seq_t                        tunnel_high_o,
    // tunnel to and from the other plane
    output logic                        tunnel_out_valid_o,
    output slots_t                      tunnel_out_slots_o,
    input  logic                        tunnel_out_ready_i,
    input  logic                        tunnel_in_hold_i,
    input  logic                        tunnel_in_valid_i,
    input  slots_t                      tunnel_in_slots_i,
    output logic                        tunnel_in_ready_o,
    output logic                        tunnel_in_open_o,
    input  logic                        tunnel_out_open_i,
    output tunnel_flit_t                sink_o,
    input  tunnel_flit_t                tunnel_rx_i
);

  // ===========================================================================
  // Lane enables
  // ===========================================================================

  // A disabled lane is held at zero in both directions, so training sees it
  // fail lock and maps it out at the next training.
  phy_word_t train_tx;
  phy_word_t phy_rx_masked;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      phy_tx_o[l]      = lane_en_i[l] ? train_tx[l] : '0;
      phy_rx_masked[l] = lane_en_i[l] ? phy_rx_i[l] : '0;
    end
  end

  // ===========================================================================
  // Training
  // ===========================================================================

  phy_word_t                lane_tx;
  phy_word_t                lane_rx;
  logic                     lane_rx_valid;
  logic                     llr_retrain;
  lane_map_t                peer_rx_map;
  lane_map_t                rx_map_init;
  logic                     train_fault;
  logic      [LaneIdxW-1:0] train_fault_lane;
  logic                     train_fault_half;
  logic                     start_kept;

  // A link starts in the state that its handshake held, which stays empty
  // when the other plane makes the side kept during the handshake. Such a
  // plane has not linked since the side was empty, so its link retry holds
  // nothing to resume.
  thc_train u_train (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .phy_rx_i         (phy_rx_masked),
      .phy_tx_o         (train_tx),
      .lane_tx_i        (lane_tx),
      .lane_rx_o        (lane_rx),
      .lane_rx_valid_o  (lane_rx_valid),
      .enable_i         (enable_i),
      .retrain_i        (retrain_i || llr_retrain),
      .rx_map_i         (rx_map_o),
      .lane_en_i        (lane_en_i),
      .peer_rx_map_o    (peer_rx_map),
      .lock_fail_o      (lock_fail_o),
      .fault_o          (train_fault),
      .fault_lane_o     (train_fault_lane),
      .fault_half_o     (train_fault_half),
      .state_kept_i     (state_kept_i),
      .link_kept_o      (start_kept),
      .peer_state_kept_o(peer_state_kept_o),
      .peer_valid_o     (peer_valid_o),
      .hold_i           (hold_i),
      .seq_valid_i      (state_kept_i),
      .last_good_i      (last_good_all_i),
      .peer_seq_valid_o (peer_seq_valid_o),
      .peer_last_good_o (peer_last_good_o),
      .up_o             (up_o),
      .train_err_o      (train_err_o),
      .train_unaligned_o(train_unaligned_o),
      .train_no_go_o    (train_no_go_o),
      .reversed_o       (reversed_o)
  );

  assign training_o  = enable_i && !up_o;

  assign rx_map_init = thc_train_pkg::train_rx_map(rx_map_o, lock_fail_o);

  // ===========================================================================
  // Lane unit
  // ===========================================================================

  logic                     llr_tx_valid;
  payload_t                 llr_tx_payload;
  logic                     lane_tx_ready;
  logic                     rx_valid;
  payload_t                 rx_payload;
  logic                     rx_uncorrectable;
  logic                     rx_corrected;
  seq_t                     dlv_seq;
  seq_t                     exp_seq;
  logic     [LaneCodeW-1:0] lc_tx;
  logic                     lc_rx_valid;
  logic     [LaneCodeW-1:0] lc_rx;
  col_vec_t                 col_err;
  logic                     dlv_wire;
  logic                     check_fault;
  logic     [ LaneIdxW-1:0] check_fault_lane;

  thc_lane u_lane (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tx_valid_i        (llr_tx_valid),
      .tx_payload_i      (llr_tx_payload),
      .tx_ready_o        (lane_tx_ready),
      .lane_tx_o         (lane_tx),
      .lane_rx_i         (lane_rx),
      .lane_rx_valid_i   (lane_rx_valid),
      .rx_valid_o        (rx_valid),
      .rx_payload_o      (rx_payload),
      .rx_corrected_o    (rx_corrected),
      .rx_uncorrectable_o(rx_uncorrectable),
      .dlv_valid_i       (dlv_wire),
      .dlv_seq_i         (dlv_seq),
      .exp_seq_i         (exp_seq),
      .lc_tx_o           (lc_tx),
      .lc_rx_valid_i     (lc_rx_valid),
      .lc_rx_i           (lc_rx),
      .tx_map_init_i     (peer_rx_map),
      .rx_map_init_i     (rx_map_init),
      .rx_map_o          (rx_map_o),
      .tx_map_o          (tx_map_o),
      .cfg_window_i      (cfg_window_i),
      .cfg_threshold_i   (cfg_threshold_i),
      .cfg_check_len_i   (cfg_check_len_i),
      .col_err_o         (col_err),
      .lane_fault_o      (check_fault),
      .lane_fault_idx_o  (check_fault_lane)
  );

  // The check only runs with the plane up and training reports only while it
  // is down, so the two never coincide.
  assign lane_fault_o       = check_fault || train_fault;
  assign lane_fault_idx_o   = train_fault ? train_fault_lane : check_fault_lane;
  assign lane_fault_half_o  = train_fault ? train_fault_half : rx_map_o.half;
  assign lane_fault_train_o = train_fault;

  // ===========================================================================
  // Park enable
  // ===========================================================================

  // Pack registers the stream map and hold of route once more, so this copy
  // is low exactly while pack's builder of the plane still has a released
  // stream. A down plane parks only once it is high. An earlier park would
  // let pack build another flit for the plane in the same cycle, which finds
  // no room in the replay RAM once the park has filled the window, and is
  // never sent. Route can request the plane's tunnel in the cycle this
  // copy rises, and the link then parks before its tunnel source starts.
  logic park_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_q <= 1'b1;
    end else begin
      park_q <= !stream_on_i;
    end
  end

  // ===========================================================================
  // Link retry
  // ===========================================================================

  thc_llr #(
      .Plane(Plane)
  ) u_llr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tx_valid_i        (tx_valid_i),
      .tx_slots_i        (tx_slots_i),
      .tx_ready_o        (tx_ready_o),
      .tx_valid_o        (llr_tx_valid),
      .tx_payload_o      (llr_tx_payload),
      .tx_ready_i        (lane_tx_ready),
      .lc_tx_i           (lc_tx),
      .rx_valid_i        (rx_valid),
      .rx_payload_i      (rx_payload),
      .rx_corrected_i    (rx_corrected),
      .rx_uncorrectable_i(rx_uncorrectable),
      .dlv_valid_o       (dlv_valid_o),
      .dlv_wire_o        (dlv_wire),
      .dlv_slots_o       (dlv_slots_o),
      .dlv_seq_o         (dlv_seq),
      .exp_seq_o         (exp_seq),
      .lc_rx_valid_o     (lc_rx_valid),
      .lc_rx_o           (lc_rx),
      .up_i              (up_o),
      .resume_i          (start_kept),
      .clear_i           (llr_clear_i),
      .peer_last_good_i  (peer_last_good_o[Plane]),
      .link_down_o       (link_down_o),
      .down_cause_o      (down_cause_o),
      .retrain_o         (llr_retrain),
      .last_good_o       (last_good_o),
      .cfg_ack_timeout_i (cfg_ack_timeout_i),
      .cfg_replay_limit_i(cfg_replay_limit_i),
      .cfg_undec_limit_i (cfg_undec_limit_i),
      .cnt_tx_flit_o     (cnt_tx_flit_o),
      .cnt_rx_flit_o     (cnt_rx_flit_o),
      .cnt_replay_o      (cnt_replay_o),
      .cnt_nak_o         (cnt_nak_o),
      .cnt_corrected_o   (cnt_corrected_o),
      .idle_o            (idle_o),
      .freeze_i          (rx_freeze_i),
      .park_i            (park_q),
      .tunnel_valid_i    (tunnel_valid_i),
      .tunnel_from_i     (tunnel_from_i),
      .tunnel_done_o     (tunnel_done_o),
      .tunnel_high_o     (tunnel_high_o),
      .tunnel_out_valid_o(tunnel_out_valid_o),
      .tunnel_out_slots_o(tunnel_out_slots_o),
      .tunnel_out_ready_i(tunnel_out_ready_i),
      .tunnel_in_hold_i  (tunnel_in_hold_i),
      .tunnel_in_valid_i (tunnel_in_valid_i),
      .tunnel_in_slots_i (tunnel_in_slots_i),
      .tunnel_in_ready_o (tunnel_in_ready_o),
      .tunnel_in_open_o  (tunnel_in_open_o),
      .tunnel_out_open_i (tunnel_out_open_i),
      .sink_o            (sink_o),
      .tunnel_rx_i       (tunnel_rx_i)
  );

  // per-column syndromes are for the lane unit's own detector
  logic unused_col_err;
  assign unused_col_err = ^col_err;

  // A flit in the receive pipeline when up falls is still delivered, one
  // cycle after the fall at the latest. Tunneled flits arrive while down.
  `THC_ASSERT_INIT(plane_index, Plane < NumPlanes)
  `THC_ASSERT(plane_dlv_needs_up, dlv_wire |-> $past(up_o, 2), clk_i, rst_ni)
  `THC_ASSERT(plane_rx_valid_needs_up, lane_rx_valid |-> up_o, clk_i, rst_ni)
  `THC_ASSERT(plane_fault_one_source, !(check_fault && train_fault), clk_i, rst_ni)
  // a tunnel is requested only with the park enabled, so a built flit is due at the start
  `THC_ASSERT(plane_tunnel_park_enabled, tunnel_valid_i |-> park_q, clk_i, rst_ni)
  // the link starts with the state both sides' blocks showed at the go decision
  `THC_ASSERT(plane_start_matched, $rose(up_o) |-> start_kept == $past(peer_state_kept_o), clk_i,
              rst_ni)

endmodule
