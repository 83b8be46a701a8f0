// =============================================================================
// thc_top.sv : coherent backplane bridge, one peer, two planes
// =============================================================================

`include "thc_assert.svh"

module thc_top
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
  import thc_out_trk_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // PHY
    output phy_word_t [ NumPlanes-1:0] phy_tx_o,
    input  phy_word_t [ NumPlanes-1:0] phy_rx_i,
    // die to bridge
    input  logic      [  ReqLanes-1:0] d2b_req_valid_i,
    input  fab_msg_t  [  ReqLanes-1:0] d2b_req_i,
    output logic      [      CrdW-1:0] d2b_req_crd_o,
    input  logic      [  SnpLanes-1:0] d2b_snp_valid_i,
    input  fab_msg_t  [  SnpLanes-1:0] d2b_snp_i,
    output logic      [      CrdW-1:0] d2b_snp_crd_o,
    input  logic      [  RspLanes-1:0] d2b_rsp_valid_i,
    input  fab_msg_t  [  RspLanes-1:0] d2b_rsp_i,
    output logic      [      CrdW-1:0] d2b_rsp_crd_o,
    input  logic      [  DatLanes-1:0] d2b_dat_valid_i,
    input  fab_dat_t  [  DatLanes-1:0] d2b_dat_i,
    output logic      [      CrdW-1:0] d2b_dat_crd_o,
    // bridge to die
    output logic      [  ReqLanes-1:0] b2d_req_valid_o,
    output fab_msg_t  [  ReqLanes-1:0] b2d_req_o,
    input  logic      [      CrdW-1:0] b2d_req_crd_i,
    output logic      [  SnpLanes-1:0] b2d_snp_valid_o,
    output fab_msg_t  [  SnpLanes-1:0] b2d_snp_o,
    input  logic      [      CrdW-1:0] b2d_snp_crd_i,
    output logic      [  RspLanes-1:0] b2d_rsp_valid_o,
    output fab_msg_t  [  RspLanes-1:0] b2d_rsp_o,
    input  logic      [      CrdW-1:0] b2d_rsp_crd_i,
    output logic      [  DatLanes-1:0] b2d_dat_valid_o,
    output fab_dat_t  [  DatLanes-1:0] b2d_dat_o,
    input  logic      [      CrdW-1:0] b2d_dat_crd_i,
    // APB4
    input  logic                       psel_i,
    input  logic                       penable_i,
    input  logic                       pwrite_i,
    input  logic      [  ApbAddrW-1:0] paddr_i,
    input  logic      [  ApbDataW-1:0] pwdata_i,
    input  logic      [ApbDataW/8-1:0] pstrb_i,
    input  logic      [           2:0] pprot_i,
    output logic      [  ApbDataW-1:0] prdata_o,
    output logic                       pready_o,
    output logic                       pslverr_o,
    output logic                       irq_o
);

  // ===========================================================================
  // Reset and ready
  // ===========================================================================

  logic rst_n;
  logic ready_q;

  thc_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic      [  NumPlanes-1:0]               plane_en;
  logic      [  NumPlanes-1:0]               retrain;
  logic      [  NumPlanes-1:0]               force_down;
  lane_vec_t [  NumPlanes-1:0]               lane_en;
  logic      [           15:0]               cfg_window;
  logic      [            7:0]               cfg_threshold;
  logic      [           15:0]               cfg_check_len;
  logic      [           19:0]               cfg_snp_timeout;
  logic      [           15:0]               cfg_ack_timeout;
  logic      [            7:0]               cfg_replay_limit;
  logic      [            7:0]               cfg_undec_limit;
  logic      [           31:0]               cfg_peer_lost;
  logic      [           23:0]               cfg_recovery_tmo;

  // plane status
  logic      [  NumPlanes-1:0]               plane_up;
  logic      [  NumPlanes-1:0]               plane_training;
  logic      [  NumPlanes-1:0]               plane_reversed;
  logic      [  NumPlanes-1:0]               plane_idle;
  seq_t      [  NumPlanes-1:0]               plane_last_good;
  lane_map_t [  NumPlanes-1:0]               plane_rx_map;
  lane_map_t [  NumPlanes-1:0]               plane_tx_map;
  lane_vec_t [  NumPlanes-1:0]               plane_lock_fail;
  logic      [  NumPlanes-1:0]               plane_link_down;
  logic      [  NumPlanes-1:0][         1:0] plane_down_cause;
  logic      [  NumPlanes-1:0]               plane_train_err;
  logic      [  NumPlanes-1:0]               plane_lane_fault;
  logic      [  NumPlanes-1:0][LaneIdxW-1:0] plane_lane_fault_idx;
  logic      [  NumPlanes-1:0]               plane_peer_kept;
  logic      [  NumPlanes-1:0]               plane_peer_valid;
  logic      [  NumPlanes-1:0]               plane_peer_seq_valid;
  seq_t      [  NumPlanes-1:0][         1:0] plane_peer_last_good;
  logic      [  NumPlanes-1:0]               cnt_tx_flit;
  logic      [  NumPlanes-1:0]               cnt_rx_flit;
  logic      [  NumPlanes-1:0]               cnt_replay;
  logic      [  NumPlanes-1:0]               cnt_nak;
  logic      [  NumPlanes-1:0]               cnt_corrected;
  logic      [  NumPlanes-1:0][         1:0] cnt_snp_retry;
  logic      [  NumPlanes-1:0][         1:0] cnt_stale;

  // block status
  logic      [ NumStreams-1:0]               stream_plane;
  logic      [ NumStreams-1:0]               stream_hold;
  epoch_t                                    epoch;
  logic                                      state_kept;
  logic                                      peer_lost;
  logic      [  NumPlanes-1:0]               report_hold;
  logic                                      reject;
  logic                                      hold;
  logic                                      flush;
  logic      [            1:0]               peer_state;
  logic                                      recovering;
  logic                                      recovery_done;
  logic                                      err_peer_lost;
  logic                                      err_by_report;
  logic                                      err_recovery_tmo;
  logic                                      err_link_down;
  err_info_t                                 err_link_down_info;
  logic      [NumErrCodes-1:0]               err_valid;
  err_info_t [NumErrCodes-1:0]               err_info;

  thc_csr #(
      .Reduced(InTrkEntries != 256)
  ) u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .irq_o             (irq_o),
      .plane_en_o        (plane_en),
      .retrain_o         (retrain),
      .lane_en_o         (lane_en),
      .cfg_window_o      (cfg_window),
      .cfg_threshold_o   (cfg_threshold),
      .cfg_check_len_o   (cfg_check_len),
      .cfg_snp_timeout_o (cfg_snp_timeout),
      .cfg_ack_timeout_o (cfg_ack_timeout),
      .cfg_replay_limit_o(cfg_replay_limit),
      .cfg_undec_limit_o (cfg_undec_limit),
      .cfg_peer_lost_o   (cfg_peer_lost),
      .cfg_recovery_tmo_o(cfg_recovery_tmo),
      .stream_plane_i    (stream_plane),
      .epoch_i           (epoch),
      .peer_state_i      (peer_state),
      .state_kept_i      (state_kept),
      .cleanup_i         (hold),
      .recovering_i      (recovering),
      .recovery_done_i   (recovery_done),
      .plane_up_i        (plane_up),
      .training_i        (plane_training),
      .peer_valid_i      (plane_peer_valid),
      .reversed_i        (plane_reversed),
      .llr_idle_i        (plane_idle),
      .last_good_i       (plane_last_good),
      .rx_map_i          (plane_rx_map),
      .tx_map_i          (plane_tx_map),
      .lock_fail_i       (plane_lock_fail),
      .cnt_tx_flit_i     (cnt_tx_flit),
      .cnt_rx_flit_i     (cnt_rx_flit),
      .cnt_replay_i      (cnt_replay),
      .cnt_nak_i         (cnt_nak),
      .cnt_corrected_i   (cnt_corrected),
      .cnt_snp_retry_i   (cnt_snp_retry),
      .cnt_stale_i       (cnt_stale),
      .err_valid_i       (err_valid),
      .err_info_i        (err_info)
  );

  // ===========================================================================
  // Planes
  // ===========================================================================

  logic         [NumPlanes-1:0] tx_valid;
  slots_t       [NumPlanes-1:0] tx_slots;
  logic         [NumPlanes-1:0] tx_ready;
  logic         [NumPlanes-1:0] dlv_valid;
  slots_t       [NumPlanes-1:0] dlv_slots;
  logic         [NumPlanes-1:0] rx_freeze;
  logic         [NumPlanes-1:0] tunnel_valid;
  seq_t         [NumPlanes-1:0] tunnel_from;
  logic         [NumPlanes-1:0] tunnel_done;
  seq_t         [NumPlanes-1:0] tunnel_high;
  logic         [NumPlanes-1:0] tunnel_out_valid;
  slots_t       [NumPlanes-1:0] tunnel_out_slots;
  logic         [NumPlanes-1:0] tunnel_in_ready;
  logic         [NumPlanes-1:0] tunnel_in_open;
  tunnel_flit_t [NumPlanes-1:0] sink;

  // released streams of each plane, for the park of a plane that is down
  logic         [NumPlanes-1:0] stream_on;

  always_comb begin
    stream_on = '0;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      if (!stream_hold[stream]) begin
        stream_on[stream_plane[stream]] = 1'b1;
      end
    end
  end

  for (genvar p = 0; p < NumPlanes; p++) begin : g_plane
    thc_plane #(
        .Plane(p)
    ) u_plane (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .phy_rx_i          (phy_rx_i[p]),
        .phy_tx_o          (phy_tx_o[p]),
        .tx_valid_i        (tx_valid[p]),
        .tx_slots_i        (tx_slots[p]),
        .tx_ready_o        (tx_ready[p]),
        .stream_on_i       (stream_on[p]),
        .dlv_valid_o       (dlv_valid[p]),
        .dlv_slots_o       (dlv_slots[p]),
        .enable_i          (plane_en[p]),
        .retrain_i         (retrain[p] || force_down[p]),
        .lane_en_i         (lane_en[p]),
        .state_kept_i      (state_kept),
        .hold_i            (hold || report_hold[p]),
        .last_good_all_i   (plane_last_good),
        .peer_state_kept_o (plane_peer_kept[p]),
        .peer_valid_o      (plane_peer_valid[p]),
        .peer_seq_valid_o  (plane_peer_seq_valid[p]),
        .peer_last_good_o  (plane_peer_last_good[p]),
        .cfg_window_i      (cfg_window),
        .cfg_threshold_i   (cfg_threshold),
        .cfg_check_len_i   (cfg_check_len),
        .cfg_ack_timeout_i (cfg_ack_timeout),
        .cfg_replay_limit_i(cfg_replay_limit),
        .cfg_undec_limit_i (cfg_undec_limit),
        .up_o              (plane_up[p]),
        .training_o        (plane_training[p]),
        .reversed_o        (plane_reversed[p]),
        .idle_o            (plane_idle[p]),
        .last_good_o       (plane_last_good[p]),
        .rx_map_o          (plane_rx_map[p]),
        .tx_map_o          (plane_tx_map[p]),
        .lock_fail_o       (plane_lock_fail[p]),
        .link_down_o       (plane_link_down[p]),
        .down_cause_o      (plane_down_cause[p]),
        .train_err_o       (plane_train_err[p]),
        .lane_fault_o      (plane_lane_fault[p]),
        .lane_fault_idx_o  (plane_lane_fault_idx[p]),
        .cnt_tx_flit_o     (cnt_tx_flit[p]),
        .cnt_rx_flit_o     (cnt_rx_flit[p]),
        .cnt_replay_o      (cnt_replay[p]),
        .cnt_nak_o         (cnt_nak[p]),
        .cnt_corrected_o   (cnt_corrected[p]),
        .rx_freeze_i       (rx_freeze[p]),
        .tunnel_valid_i    (tunnel_valid[p]),
        .tunnel_from_i     (tunnel_from[p]),
        .tunnel_done_o     (tunnel_done[p]),
        .tunnel_high_o     (tunnel_high[p]),
        .tunnel_out_valid_o(tunnel_out_valid[p]),
        .tunnel_out_slots_o(tunnel_out_slots[p]),
        .tunnel_out_ready_i(tunnel_in_ready[1-p]),
        .tunnel_in_hold_i  (tunnel_valid[1-p]),
        .tunnel_in_valid_i (tunnel_out_valid[1-p]),
        .tunnel_in_slots_i (tunnel_out_slots[1-p]),
        .tunnel_in_ready_o (tunnel_in_ready[p]),
        .tunnel_in_open_o  (tunnel_in_open[p]),
        .tunnel_out_open_i (tunnel_in_open[1-p]),
        .sink_o            (sink[p]),
        .tunnel_rx_i       (sink[1-p])
    );
  end

  // ===========================================================================
  // Peer state
  // ===========================================================================

  logic tracker_cleanup;

  thc_peer u_peer (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .plane_up_i       (plane_up),
      .peer_valid_i     (plane_peer_valid),
      .peer_state_kept_i(plane_peer_kept),
      .cfg_peer_lost_i  (cfg_peer_lost),
      .tracker_cleanup_i(tracker_cleanup),
      .state_kept_o     (state_kept),
      .peer_lost_o      (peer_lost),
      .reject_o         (reject),
      .hold_o           (hold),
      .flush_o          (flush),
      .peer_state_o     (peer_state),
      .err_peer_lost_o  (err_peer_lost),
      .err_by_report_o  (err_by_report)
  );

  // ===========================================================================
  // Route
  // ===========================================================================

  line_addr_t  [ ReqLanes-1:0] lookup_addr;
  logic        [ ReqLanes-1:0] lookup_stream;
  logic        [ ReqLanes-1:0] lookup_plane;
  logic        [NumPlanes-1:0] route_pdown_valid;
  pdown_body_t [NumPlanes-1:0] route_pdown;
  logic        [NumPlanes-1:0] pack_pdown_ready;
  logic        [NumPlanes-1:0] unpack_pdown_valid;
  pdown_body_t [NumPlanes-1:0] unpack_pdown;
  logic                        out_old_open;
  logic                        in_old_open;
  logic                        snp_old_open;

  thc_route #(
      .LookupLanes(ReqLanes)
  ) u_route (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .plane_up_i          (plane_up),
      .link_down_i         (plane_link_down),
      .llr_idle_i          (plane_idle),
      .last_good_i         (plane_last_good),
      .force_down_o        (force_down),
      .state_kept_i        (state_kept),
      .peer_lost_i         (peer_lost),
      .peer_seq_valid_i    (plane_peer_seq_valid),
      .peer_last_good_i    (plane_peer_last_good),
      .lookup_addr_i       (lookup_addr),
      .lookup_stream_o     (lookup_stream),
      .lookup_plane_o      (lookup_plane),
      .stream_plane_o      (stream_plane),
      .stream_hold_o       (stream_hold),
      .epoch_o             (epoch),
      .pdown_valid_o       (route_pdown_valid),
      .pdown_o             (route_pdown),
      .pdown_ready_i       (pack_pdown_ready),
      .pdown_rx_valid_i    (unpack_pdown_valid),
      .pdown_rx_i          (unpack_pdown),
      .rx_freeze_o         (rx_freeze),
      .tunnel_valid_o      (tunnel_valid),
      .tunnel_from_o       (tunnel_from),
      .tunnel_done_i       (tunnel_done),
      .old_open_i          (out_old_open || in_old_open || snp_old_open),
      .cfg_recovery_tmo_i  (cfg_recovery_tmo),
      .recovering_o        (recovering),
      .recovery_done_o     (recovery_done),
      .err_recovery_tmo_o  (err_recovery_tmo),
      .err_link_down_o     (err_link_down),
      .err_link_down_info_o(err_link_down_info)
  );

  // training hold while a plane-down report may still be on its carrier
  thc_report_hold u_report_hold (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .plane_up_i    (plane_up),
      .report_valid_i(route_pdown_valid),
      .report_ready_i(pack_pdown_ready),
      .offer_i       (tx_valid),
      .idle_i        (plane_idle),
      .peer_lost_i   (peer_lost),
      .train_hold_o  (report_hold)
  );

  // ===========================================================================
  // Pack and unpack
  // ===========================================================================

  // tracker side of pack, per stream and class
  logic        [NumStreams-1:0][TxLanes-1:0] pack_req_valid;
  txn_msg_t    [NumStreams-1:0][TxLanes-1:0] pack_req;
  logic        [NumStreams-1:0]              pack_req_ready;
  logic        [NumStreams-1:0][TxLanes-1:0] pack_snp_valid;
  txn_msg_t    [NumStreams-1:0][TxLanes-1:0] pack_snp;
  logic        [NumStreams-1:0]              pack_snp_ready;
  logic        [NumStreams-1:0][TxLanes-1:0] pack_rsp_valid;
  txn_msg_t    [NumStreams-1:0][TxLanes-1:0] pack_rsp;
  logic        [NumStreams-1:0]              pack_rsp_ready;
  logic        [NumStreams-1:0][TxLanes-1:0] pack_rdat_valid;
  txn_dat_t    [NumStreams-1:0][TxLanes-1:0] pack_rdat;
  logic        [NumStreams-1:0]              pack_rdat_ready;
  logic        [NumStreams-1:0][TxLanes-1:0] pack_wdat_valid;
  txn_dat_t    [NumStreams-1:0][TxLanes-1:0] pack_wdat;
  logic        [NumStreams-1:0]              pack_wdat_ready;

  // tracker side of unpack
  logic        [NumStreams-1:0][RxLanes-1:0] unpack_req_valid;
  txn_msg_t    [NumStreams-1:0][RxLanes-1:0] unpack_req;
  logic        [NumStreams-1:0][RxLanes-1:0] unpack_req_ready;
  logic        [NumStreams-1:0][RxLanes-1:0] unpack_snp_valid;
  txn_msg_t    [NumStreams-1:0][RxLanes-1:0] unpack_snp;
  logic        [NumStreams-1:0][RxLanes-1:0] unpack_snp_ready;
  logic        [NumStreams-1:0][RxLanes-1:0] unpack_rsp_valid;
  txn_msg_t    [NumStreams-1:0][RxLanes-1:0] unpack_rsp;
  logic        [NumStreams-1:0][RxLanes-1:0] unpack_rsp_ready;
  logic        [NumStreams-1:0]              unpack_rdat_valid;
  txn_dat_t    [NumStreams-1:0]              unpack_rdat;
  logic        [NumStreams-1:0]              unpack_rdat_ready;
  logic        [NumStreams-1:0]              unpack_wdat_valid;
  txn_dat_t    [NumStreams-1:0]              unpack_wdat;
  logic        [NumStreams-1:0]              unpack_wdat_ready;

  // credit exchange between unpack and pack
  logic        [NumStreams-1:0]              crd_rx_valid;
  crd_rx_vec_t [NumStreams-1:0]              crd_rx;
  crd_free_t   [NumStreams-1:0]              crd_free;
  crd_free_t   [NumStreams-1:0]              crd_free_q;
  crd_vec_t    [NumStreams-1:0]              pack_credit;
  crd_vec_t    [NumStreams-1:0]              pack_pending;
  crd_vec_t    [NumStreams-1:0]              unpack_count;
  logic                                      err_pack_ovf;
  logic                                      err_unpack_ovf;
  logic                                      err_unpack_opcode;
  logic                                      err_unpack_clash;

  thc_pack u_pack (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .flush_i       (flush),
      .req_valid_i   (pack_req_valid),
      .req_i         (pack_req),
      .req_ready_o   (pack_req_ready),
      .snp_valid_i   (pack_snp_valid),
      .snp_i         (pack_snp),
      .snp_ready_o   (pack_snp_ready),
      .rsp_valid_i   (pack_rsp_valid),
      .rsp_i         (pack_rsp),
      .rsp_ready_o   (pack_rsp_ready),
      .rdat_valid_i  (pack_rdat_valid),
      .rdat_i        (pack_rdat),
      .rdat_ready_o  (pack_rdat_ready),
      .wdat_valid_i  (pack_wdat_valid),
      .wdat_i        (pack_wdat),
      .wdat_ready_o  (pack_wdat_ready),
      .stream_plane_i(stream_plane),
      .stream_hold_i (stream_hold),
      .pdown_valid_i (route_pdown_valid),
      .pdown_i       (route_pdown),
      .pdown_ready_o (pack_pdown_ready),
      .plane_up_i    (plane_up),
      .crd_rx_valid_i(crd_rx_valid),
      .crd_rx_i      (crd_rx),
      .crd_free_i    (crd_free_q),
      .tx_valid_o    (tx_valid),
      .tx_slots_o    (tx_slots),
      .tx_ready_i    (tx_ready),
      .credit_o      (pack_credit),
      .pending_o     (pack_pending),
      .err_crd_ovf_o (err_pack_ovf)
  );

  thc_unpack u_unpack (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .dlv_valid_i     (dlv_valid),
      .dlv_slots_i     (dlv_slots),
      .req_valid_o     (unpack_req_valid),
      .req_o           (unpack_req),
      .req_ready_i     (unpack_req_ready),
      .snp_valid_o     (unpack_snp_valid),
      .snp_o           (unpack_snp),
      .snp_ready_i     (unpack_snp_ready),
      .rsp_valid_o     (unpack_rsp_valid),
      .rsp_o           (unpack_rsp),
      .rsp_ready_i     (unpack_rsp_ready),
      .rdat_valid_o    (unpack_rdat_valid),
      .rdat_o          (unpack_rdat),
      .rdat_ready_i    (unpack_rdat_ready),
      .wdat_valid_o    (unpack_wdat_valid),
      .wdat_o          (unpack_wdat),
      .wdat_ready_i    (unpack_wdat_ready),
      .crd_rx_valid_o  (crd_rx_valid),
      .crd_rx_o        (crd_rx),
      .crd_free_o      (crd_free),
      .pdown_valid_o   (unpack_pdown_valid),
      .pdown_o         (unpack_pdown),
      .count_o         (unpack_count),
      .err_crd_ovf_o   (err_unpack_ovf),
      .err_bad_opcode_o(err_unpack_opcode),
      .err_clash_o     (err_unpack_clash)
  );

  // Freed receive entries reach pack's return counters a cycle later, to
  // keep the unpack queue pop off the path into pack's return arithmetic.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      crd_free_q <= '0;
    end else begin
      crd_free_q <= crd_free;
    end
  end

  // ===========================================================================
  // Response merge and dispatch
  // ===========================================================================

  // producers and consumers: 0 out_trk, 1 in_trk, 2 snp_retry
  logic     [2:0][NumStreams-1:0][TxLanes-1:0] prod_rsp_valid;
  txn_msg_t [2:0][NumStreams-1:0][TxLanes-1:0] prod_rsp;
  logic     [2:0][NumStreams-1:0]              prod_rsp_ready;
  logic     [2:0][NumStreams-1:0][RxLanes-1:0] cons_rsp_valid;
  txn_msg_t [2:0][NumStreams-1:0][RxLanes-1:0] cons_rsp;
  logic     [2:0][NumStreams-1:0][RxLanes-1:0] cons_rsp_ready;
  logic     [1:0][NumStreams-1:0]              cons_rdat_valid;
  txn_dat_t [1:0][NumStreams-1:0]              cons_rdat;
  logic     [1:0][NumStreams-1:0]              cons_rdat_ready;
  logic                                        err_dispatch;
  logic     [4:0]                              err_dispatch_mtype;
  logic                                        err_dispatch_stream;

  thc_rsp_merge #(
      .Producers(3)
  ) u_rsp_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (prod_rsp_valid),
      .in_i       (prod_rsp),
      .in_ready_o (prod_rsp_ready),
      .out_valid_o(pack_rsp_valid),
      .out_o      (pack_rsp),
      .out_ready_i(pack_rsp_ready)
  );

  thc_rsp_dispatch u_rsp_dispatch (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .rsp_valid_i      (unpack_rsp_valid),
      .rsp_i            (unpack_rsp),
      .rsp_ready_o      (unpack_rsp_ready),
      .rdat_valid_i     (unpack_rdat_valid),
      .rdat_i           (unpack_rdat),
      .rdat_ready_o     (unpack_rdat_ready),
      .cons_rsp_valid_o (cons_rsp_valid),
      .cons_rsp_o       (cons_rsp),
      .cons_rsp_ready_i (cons_rsp_ready),
      .cons_rdat_valid_o(cons_rdat_valid),
      .cons_rdat_o      (cons_rdat),
      .cons_rdat_ready_i(cons_rdat_ready),
      .err_bad_o        (err_dispatch),
      .err_mtype_o      (err_dispatch_mtype),
      .err_stream_o     (err_dispatch_stream)
  );

  // ===========================================================================
  // Die port
  // ===========================================================================

  logic     [ReqLanes-1:0]      out_req_valid;
  fab_msg_t [ReqLanes-1:0]      out_req;
  logic     [ReqLanes-1:0]      out_req_ready;
  logic     [RspLanes-1:0]      out_ack_valid;
  fab_msg_t [RspLanes-1:0]      out_ack;
  logic     [RspLanes-1:0]      out_ack_ready;
  logic     [DatLanes-1:0]      out_wb_valid;
  fab_dat_t [DatLanes-1:0]      out_wb;
  logic     [DatLanes-1:0]      out_wb_ready;
  logic     [RspLanes-1:0]      in_rsp_valid;
  fab_msg_t [RspLanes-1:0]      in_rsp;
  logic     [RspLanes-1:0]      in_rsp_ready;
  logic     [DatLanes-1:0]      in_dat_valid;
  fab_dat_t [DatLanes-1:0]      in_dat;
  logic     [DatLanes-1:0]      in_dat_ready;
  logic     [SnpLanes-1:0]      snp_snp_valid;
  fab_msg_t [SnpLanes-1:0]      snp_snp;
  logic     [SnpLanes-1:0]      snp_snp_ready;
  logic     [RspLanes-1:0]      out_b2d_rsp_valid;
  fab_msg_t [RspLanes-1:0]      out_b2d_rsp;
  logic     [RspLanes-1:0]      out_b2d_rsp_ready;
  logic     [DatLanes-1:0]      out_b2d_dat_valid;
  fab_dat_t [DatLanes-1:0]      out_b2d_dat;
  logic     [DatLanes-1:0]      out_b2d_dat_ready;
  logic     [ReqLanes-1:0]      in_b2d_req_valid;
  fab_msg_t [ReqLanes-1:0]      in_b2d_req;
  logic     [ReqLanes-1:0]      in_b2d_req_ready;
  logic     [SnpLanes-1:0]      in_b2d_snp_valid;
  fab_msg_t [SnpLanes-1:0]      in_b2d_snp;
  logic     [SnpLanes-1:0]      in_b2d_snp_ready;
  logic     [RspLanes-1:0]      in_b2d_rsp_valid;
  fab_msg_t [RspLanes-1:0]      in_b2d_rsp;
  logic     [RspLanes-1:0]      in_b2d_rsp_ready;
  logic     [DatLanes-1:0]      in_b2d_dat_valid;
  fab_dat_t [DatLanes-1:0]      in_b2d_dat;
  logic     [DatLanes-1:0]      in_b2d_dat_ready;
  logic     [RspLanes-1:0]      snp_b2d_rsp_valid;
  fab_msg_t [RspLanes-1:0]      snp_b2d_rsp;
  logic     [RspLanes-1:0]      snp_b2d_rsp_ready;
  logic     [DatLanes-1:0]      snp_b2d_dat_valid;
  fab_dat_t [DatLanes-1:0]      snp_b2d_dat;
  logic     [DatLanes-1:0]      snp_b2d_dat_ready;
  logic     [         3:0][7:0] b2d_credit;
  logic     [         3:0]      err_fab_op;
  logic     [         3:0]      err_fab_d2b_ovf;
  logic     [         3:0]      err_fab_b2d_ovf;

  thc_fab_port u_fab_port (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .ready_i                  (ready_q),
      .d2b_req_valid_i          (d2b_req_valid_i),
      .d2b_req_i                (d2b_req_i),
      .d2b_req_crd_o            (d2b_req_crd_o),
      .d2b_snp_valid_i          (d2b_snp_valid_i),
      .d2b_snp_i                (d2b_snp_i),
      .d2b_snp_crd_o            (d2b_snp_crd_o),
      .d2b_rsp_valid_i          (d2b_rsp_valid_i),
      .d2b_rsp_i                (d2b_rsp_i),
      .d2b_rsp_crd_o            (d2b_rsp_crd_o),
      .d2b_dat_valid_i          (d2b_dat_valid_i),
      .d2b_dat_i                (d2b_dat_i),
      .d2b_dat_crd_o            (d2b_dat_crd_o),
      .b2d_req_valid_o          (b2d_req_valid_o),
      .b2d_req_o                (b2d_req_o),
      .b2d_req_crd_i            (b2d_req_crd_i),
      .b2d_snp_valid_o          (b2d_snp_valid_o),
      .b2d_snp_o                (b2d_snp_o),
      .b2d_snp_crd_i            (b2d_snp_crd_i),
      .b2d_rsp_valid_o          (b2d_rsp_valid_o),
      .b2d_rsp_o                (b2d_rsp_o),
      .b2d_rsp_crd_i            (b2d_rsp_crd_i),
      .b2d_dat_valid_o          (b2d_dat_valid_o),
      .b2d_dat_o                (b2d_dat_o),
      .b2d_dat_crd_i            (b2d_dat_crd_i),
      .out_trk_req_valid_o      (out_req_valid),
      .out_trk_req_o            (out_req),
      .out_trk_req_ready_i      (out_req_ready),
      .out_trk_ack_valid_o      (out_ack_valid),
      .out_trk_ack_o            (out_ack),
      .out_trk_ack_ready_i      (out_ack_ready),
      .out_trk_wb_valid_o       (out_wb_valid),
      .out_trk_wb_o             (out_wb),
      .out_trk_wb_ready_i       (out_wb_ready),
      .in_trk_rsp_valid_o       (in_rsp_valid),
      .in_trk_rsp_o             (in_rsp),
      .in_trk_rsp_ready_i       (in_rsp_ready),
      .in_trk_dat_valid_o       (in_dat_valid),
      .in_trk_dat_o             (in_dat),
      .in_trk_dat_ready_i       (in_dat_ready),
      .snp_retry_snp_valid_o    (snp_snp_valid),
      .snp_retry_snp_o          (snp_snp),
      .snp_retry_snp_ready_i    (snp_snp_ready),
      .out_trk_b2d_rsp_valid_i  (out_b2d_rsp_valid),
      .out_trk_b2d_rsp_i        (out_b2d_rsp),
      .out_trk_b2d_rsp_ready_o  (out_b2d_rsp_ready),
      .out_trk_b2d_dat_valid_i  (out_b2d_dat_valid),
      .out_trk_b2d_dat_i        (out_b2d_dat),
      .out_trk_b2d_dat_ready_o  (out_b2d_dat_ready),
      .in_trk_b2d_req_valid_i   (in_b2d_req_valid),
      .in_trk_b2d_req_i         (in_b2d_req),
      .in_trk_b2d_req_ready_o   (in_b2d_req_ready),
      .in_trk_b2d_snp_valid_i   (in_b2d_snp_valid),
      .in_trk_b2d_snp_i         (in_b2d_snp),
      .in_trk_b2d_snp_ready_o   (in_b2d_snp_ready),
      .in_trk_b2d_rsp_valid_i   (in_b2d_rsp_valid),
      .in_trk_b2d_rsp_i         (in_b2d_rsp),
      .in_trk_b2d_rsp_ready_o   (in_b2d_rsp_ready),
      .in_trk_b2d_dat_valid_i   (in_b2d_dat_valid),
      .in_trk_b2d_dat_i         (in_b2d_dat),
      .in_trk_b2d_dat_ready_o   (in_b2d_dat_ready),
      .snp_retry_b2d_rsp_valid_i(snp_b2d_rsp_valid),
      .snp_retry_b2d_rsp_i      (snp_b2d_rsp),
      .snp_retry_b2d_rsp_ready_o(snp_b2d_rsp_ready),
      .snp_retry_b2d_dat_valid_i(snp_b2d_dat_valid),
      .snp_retry_b2d_dat_i      (snp_b2d_dat),
      .snp_retry_b2d_dat_ready_o(snp_b2d_dat_ready),
      .b2d_credit_o             (b2d_credit),
      .err_bad_op_o             (err_fab_op),
      .err_d2b_ovf_o            (err_fab_d2b_ovf),
      .err_b2d_ovf_o            (err_fab_b2d_ovf)
  );

  // ===========================================================================
  // Trackers
  // ===========================================================================

  logic                    out_cleanup;
  logic     [OpenCntW-1:0] out_old_count;
  logic     [OpenCntW-1:0] out_open_count;
  logic                    err_out_unknown;
  logic                    err_out_bad;
  fab_tag_t                err_out_id;
  logic                    err_out_die;

  thc_out_trk u_out_trk (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .req_valid_i        (out_req_valid),
      .req_i              (out_req),
      .req_ready_o        (out_req_ready),
      .ack_valid_i        (out_ack_valid),
      .ack_i              (out_ack),
      .ack_ready_o        (out_ack_ready),
      .wb_valid_i         (out_wb_valid),
      .wb_i               (out_wb),
      .wb_ready_o         (out_wb_ready),
      .b2d_rsp_valid_o    (out_b2d_rsp_valid),
      .b2d_rsp_o          (out_b2d_rsp),
      .b2d_rsp_ready_i    (out_b2d_rsp_ready),
      .b2d_dat_valid_o    (out_b2d_dat_valid),
      .b2d_dat_o          (out_b2d_dat),
      .b2d_dat_ready_i    (out_b2d_dat_ready),
      .pack_req_valid_o   (pack_req_valid),
      .pack_req_o         (pack_req),
      .pack_req_ready_i   (pack_req_ready),
      .pack_rsp_valid_o   (prod_rsp_valid[0]),
      .pack_rsp_o         (prod_rsp[0]),
      .pack_rsp_ready_i   (prod_rsp_ready[0]),
      .pack_wdat_valid_o  (pack_wdat_valid),
      .pack_wdat_o        (pack_wdat),
      .pack_wdat_ready_i  (pack_wdat_ready),
      .unpack_rsp_valid_i (cons_rsp_valid[0]),
      .unpack_rsp_i       (cons_rsp[0]),
      .unpack_rsp_ready_o (cons_rsp_ready[0]),
      .unpack_rdat_valid_i(cons_rdat_valid[0]),
      .unpack_rdat_i      (cons_rdat[0]),
      .unpack_rdat_ready_o(cons_rdat_ready[0]),
      .lookup_addr_o      (lookup_addr),
      .lookup_stream_i    (lookup_stream),
      .lookup_plane_i     (lookup_plane),
      .epoch_i            (epoch),
      .old_open_o         (out_old_open),
      .old_count_o        (out_old_count),
      .open_count_o       (out_open_count),
      .peer_lost_i        (peer_lost),
      .reject_i           (reject),
      .cleanup_o          (out_cleanup),
      .err_unknown_id_o   (err_out_unknown),
      .err_bad_msg_o      (err_out_bad),
      .err_id_o           (err_out_id),
      .err_die_o          (err_out_die)
  );

  logic                                 in_cleanup;
  logic       [     InIdW:0]            in_old_count;
  logic                                 err_in_dup;
  err_info_t                            err_in_dup_info;
  logic                                 err_in_unknown;
  err_info_t                            err_in_unknown_info;

  // retained lines between in_trk and snp_retry
  logic       [NumBanks-1:0]            keep_avail;
  logic       [NumBanks-1:0][KeepW-1:0] keep_line;
  logic       [NumBanks-1:0]            keep_take;
  logic                                 keep_write;
  logic       [   KeepW-1:0]            keep_write_line;
  keep_line_t                           keep_write_data;
  logic                                 keep_read;
  logic       [   KeepW-1:0]            keep_read_line;
  keep_line_t                           keep_read_data;
  logic                                 keep_release;
  logic       [   KeepW-1:0]            keep_release_line;
  logic                                 keep_flush;
  logic                                 keep_empty;

  thc_in_trk u_in_trk (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .epoch_i            (epoch),
      .peer_lost_i        (peer_lost),
      .cleanup_o          (in_cleanup),
      .old_open_o         (in_old_open),
      .old_count_o        (in_old_count),
      .unpack_req_valid_i (unpack_req_valid),
      .unpack_req_i       (unpack_req),
      .unpack_req_ready_o (unpack_req_ready),
      .unpack_snp_valid_i (unpack_snp_valid),
      .unpack_snp_i       (unpack_snp),
      .unpack_snp_ready_o (unpack_snp_ready),
      .unpack_rsp_valid_i (cons_rsp_valid[1]),
      .unpack_rsp_i       (cons_rsp[1]),
      .unpack_rsp_ready_o (cons_rsp_ready[1]),
      .unpack_wdat_valid_i(unpack_wdat_valid),
      .unpack_wdat_i      (unpack_wdat),
      .unpack_wdat_ready_o(unpack_wdat_ready),
      .pack_rsp_valid_o   (prod_rsp_valid[1]),
      .pack_rsp_o         (prod_rsp[1]),
      .pack_rsp_ready_i   (prod_rsp_ready[1]),
      .pack_rdat_valid_o  (pack_rdat_valid),
      .pack_rdat_o        (pack_rdat),
      .pack_rdat_ready_i  (pack_rdat_ready),
      .rsp_valid_i        (in_rsp_valid),
      .rsp_i              (in_rsp),
      .rsp_ready_o        (in_rsp_ready),
      .dat_valid_i        (in_dat_valid),
      .dat_i              (in_dat),
      .dat_ready_o        (in_dat_ready),
      .b2d_req_valid_o    (in_b2d_req_valid),
      .b2d_req_o          (in_b2d_req),
      .b2d_req_ready_i    (in_b2d_req_ready),
      .b2d_snp_valid_o    (in_b2d_snp_valid),
      .b2d_snp_o          (in_b2d_snp),
      .b2d_snp_ready_i    (in_b2d_snp_ready),
      .b2d_rsp_valid_o    (in_b2d_rsp_valid),
      .b2d_rsp_o          (in_b2d_rsp),
      .b2d_rsp_ready_i    (in_b2d_rsp_ready),
      .b2d_dat_valid_o    (in_b2d_dat_valid),
      .b2d_dat_o          (in_b2d_dat),
      .b2d_dat_ready_i    (in_b2d_dat_ready),
      .keep_avail_i       (keep_avail),
      .keep_line_i        (keep_line),
      .keep_take_o        (keep_take),
      .keep_write_o       (keep_write),
      .keep_write_line_o  (keep_write_line),
      .keep_write_data_o  (keep_write_data),
      .keep_read_o        (keep_read),
      .keep_read_line_o   (keep_read_line),
      .keep_read_data_i   (keep_read_data),
      .keep_release_o     (keep_release),
      .keep_release_line_o(keep_release_line),
      .keep_flush_o       (keep_flush),
      .err_dup_req_o      (err_in_dup),
      .err_dup_info_o     (err_in_dup_info),
      .err_unknown_id_o   (err_in_unknown),
      .err_unknown_info_o (err_in_unknown_info)
  );

  logic                   snp_cleanup;
  logic      [IdCntW-1:0] snp_old_count;
  logic                   snp_empty;
  logic                   err_snp_stale;
  err_info_t              err_snp_stale_info;
  logic                   err_snp_timeout;
  err_info_t              err_snp_timeout_info;

  thc_snp_retry u_snp_retry (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .epoch_i            (epoch),
      .stream_plane_i     (stream_plane),
      .cfg_timeout_i      (cfg_snp_timeout),
      .peer_lost_i        (peer_lost),
      .reject_i           (reject),
      .cleanup_o          (snp_cleanup),
      .old_open_o         (snp_old_open),
      .old_count_o        (snp_old_count),
      .empty_o            (snp_empty),
      .snp_valid_i        (snp_snp_valid),
      .snp_i              (snp_snp),
      .snp_ready_o        (snp_snp_ready),
      .b2d_rsp_valid_o    (snp_b2d_rsp_valid),
      .b2d_rsp_o          (snp_b2d_rsp),
      .b2d_rsp_ready_i    (snp_b2d_rsp_ready),
      .b2d_dat_valid_o    (snp_b2d_dat_valid),
      .b2d_dat_o          (snp_b2d_dat),
      .b2d_dat_ready_i    (snp_b2d_dat_ready),
      .pack_snp_valid_o   (pack_snp_valid),
      .pack_snp_o         (pack_snp),
      .pack_snp_ready_i   (pack_snp_ready),
      .pack_rsp_valid_o   (prod_rsp_valid[2]),
      .pack_rsp_o         (prod_rsp[2]),
      .pack_rsp_ready_i   (prod_rsp_ready[2]),
      .unpack_rsp_valid_i (cons_rsp_valid[2]),
      .unpack_rsp_i       (cons_rsp[2]),
      .unpack_rsp_ready_o (cons_rsp_ready[2]),
      .unpack_rdat_valid_i(cons_rdat_valid[1]),
      .unpack_rdat_i      (cons_rdat[1]),
      .unpack_rdat_ready_o(cons_rdat_ready[1]),
      .keep_avail_o       (keep_avail),
      .keep_line_o        (keep_line),
      .keep_take_i        (keep_take),
      .keep_write_i       (keep_write),
      .keep_write_line_i  (keep_write_line),
      .keep_write_data_i  (keep_write_data),
      .keep_read_i        (keep_read),
      .keep_read_line_i   (keep_read_line),
      .keep_read_data_o   (keep_read_data),
      .keep_release_i     (keep_release),
      .keep_release_line_i(keep_release_line),
      .keep_flush_i       (keep_flush),
      .keep_empty_o       (keep_empty),
      .retry_count_o      (cnt_snp_retry),
      .stale_count_o      (cnt_stale),
      .err_stale_o        (err_snp_stale),
      .err_stale_info_o   (err_snp_stale_info),
      .err_timeout_o      (err_snp_timeout),
      .err_timeout_info_o (err_snp_timeout_info)
  );

  assign tracker_cleanup = out_cleanup || in_cleanup || snp_cleanup;

  // ===========================================================================
  // Errors
  // ===========================================================================

  // The lowest plane with an event gives the plane context.
  function automatic logic first_plane(logic [NumPlanes-1:0] events);
    return events == 2'b10;
  endfunction

  localparam int unsigned EDupReq = int'(ERR_DUP_REQ);
  localparam int unsigned EUnknownId = int'(ERR_UNKNOWN_ID);
  localparam int unsigned ECreditOvf = int'(ERR_CREDIT_OVF);
  localparam int unsigned EBadOpcode = int'(ERR_BAD_OPCODE);
  localparam int unsigned EStaleEpoch = int'(ERR_STALE_EPOCH);
  localparam int unsigned ESnpTimeout = int'(ERR_SNP_TIMEOUT);
  localparam int unsigned ELinkDown = int'(ERR_LINK_DOWN);
  localparam int unsigned ETrain = int'(ERR_TRAIN);
  localparam int unsigned ELaneFault = int'(ERR_LANE_FAULT);
  localparam int unsigned EPeerLost = int'(ERR_PEER_LOST);
  localparam int unsigned ERecoveryTmo = int'(ERR_RECOVERY_TMO);
  localparam int unsigned EReplayLimit = int'(ERR_REPLAY_LIMIT);
  localparam int unsigned EUndecodable = int'(ERR_UNDECODABLE);

  logic [NumPlanes-1:0] replay_limit;
  logic [NumPlanes-1:0] undecodable;

  always_comb begin
    for (int unsigned p = 0; p < NumPlanes; p++) begin
      replay_limit[p] = plane_link_down[p] && plane_down_cause[p] == DOWN_REPLAY;
      undecodable[p]  = plane_link_down[p] && plane_down_cause[p] == DOWN_UNDECODABLE;
    end
  end

  always_comb begin
    logic        pl;
    logic [11:0] old_total;
    err_valid = '0;
    err_info = '0;

    err_valid[EDupReq] = err_in_dup;
    err_info[EDupReq] = err_in_dup_info;

    err_valid[EUnknownId] = err_in_unknown || err_out_unknown;
    if (err_in_unknown) begin
      err_info[EUnknownId] = err_in_unknown_info;
    end else begin
      err_info[EUnknownId].ctx = {err_out_die, 19'd0, err_out_id};
    end

    err_valid[ECreditOvf] = err_pack_ovf || err_unpack_ovf || |err_fab_d2b_ovf || |err_fab_b2d_ovf;
    if (|err_fab_d2b_ovf || |err_fab_b2d_ovf) begin
      err_info[ECreditOvf].ctx[31] = 1'b1;
      for (int c = 3; c >= 0; c--) begin
        if (err_fab_d2b_ovf[c] || err_fab_b2d_ovf[c]) begin
          err_info[ECreditOvf].ctx[2:0] = 3'(c);
        end
      end
    end

    err_valid[EBadOpcode] = |err_fab_op || err_unpack_opcode || err_unpack_clash ||
        err_out_bad || err_dispatch;
    if (|err_fab_op) begin
      err_info[EBadOpcode].ctx[31] = 1'b1;
    end else if (err_dispatch) begin
      err_info[EBadOpcode].ctx[4:0] = err_dispatch_mtype;
      err_info[EBadOpcode].stream   = err_dispatch_stream;
    end

    err_valid[EStaleEpoch] = err_snp_stale;
    err_info[EStaleEpoch] = err_snp_stale_info;

    err_valid[ESnpTimeout] = err_snp_timeout;
    err_info[ESnpTimeout] = err_snp_timeout_info;

    err_valid[ELinkDown] = err_link_down;
    err_info[ELinkDown] = err_link_down_info;

    err_valid[ETrain] = |plane_train_err;
    pl = first_plane(plane_train_err);
    err_info[ETrain].plane = pl;
    err_info[ETrain].ctx[NumLanes-1:0] = plane_lock_fail[pl];

    err_valid[ELaneFault] = |plane_lane_fault;
    pl = first_plane(plane_lane_fault);
    err_info[ELaneFault].plane = pl;
    err_info[ELaneFault].ctx[4:0] = plane_lane_fault_idx[pl];
    err_info[ELaneFault].ctx[8] = plane_rx_map[pl].half;

    err_valid[EPeerLost] = err_peer_lost;
    err_info[EPeerLost].ctx[0] = err_by_report;

    err_valid[ERecoveryTmo] = err_recovery_tmo;
    old_total = 12'(out_old_count) + 12'(in_old_count) + 12'(snp_old_count);
    err_info[ERecoveryTmo].ctx[9:0] = (old_total > 12'd1023) ? 10'd1023 : old_total[9:0];
    err_info[ERecoveryTmo].ctx[19:16] = epoch;

    err_valid[EReplayLimit] = |replay_limit;
    pl = first_plane(replay_limit);
    err_info[EReplayLimit].plane = pl;
    err_info[EReplayLimit].ctx[7:0] = plane_last_good[pl];

    err_valid[EUndecodable] = |undecodable;
    pl = first_plane(undecodable);
    err_info[EUndecodable].plane = pl;
    err_info[EUndecodable].ctx[7:0] = plane_last_good[pl];
  end

  // ===========================================================================
  // Unused status
  // ===========================================================================

  logic unused;
  assign unused = ^{pack_credit, pack_pending, unpack_count, b2d_credit, out_open_count, tunnel_high,
                    snp_empty, keep_empty};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT_KNOWN(top_b2d_req_valid_known, b2d_req_valid_o, clk_i, rst_n)
  `THC_ASSERT_KNOWN(top_b2d_snp_valid_known, b2d_snp_valid_o, clk_i, rst_n)
  `THC_ASSERT_KNOWN(top_b2d_rsp_valid_known, b2d_rsp_valid_o, clk_i, rst_n)
  `THC_ASSERT_KNOWN(top_b2d_dat_valid_known, b2d_dat_valid_o, clk_i, rst_n)
  `THC_ASSERT(
      top_no_credit_in_reset,
      !ready_q |-> (d2b_req_crd_o == '0 && d2b_snp_crd_o == '0 && d2b_rsp_crd_o == '0 && d2b_dat_crd_o == '0),
      clk_i, rst_n)

endmodule
