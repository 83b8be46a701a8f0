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
  logic      [  NumPlanes-1:0]               plane_train_unaligned;
  logic      [  NumPlanes-1:0]               plane_train_no_go;
  logic      [  NumPlanes-1:0]               plane_lane_fault;
  logic      [  NumPlanes-1:0][LaneIdxW-1:0] plane_lane_fault_idx;
  logic      [  NumPlanes-1:0]               plane_lane_fault_half;
  logic      [  NumPlanes-1:0]               plane_lane_fault_train;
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
        .llr_clear_i       (flush),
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
        .train_unaligned_o (plane_train_unaligned[p]),
        .train_no_go_o     (plane_train_no_go[p]),
        .lane_fault_o      (plane_lane_fault[p]),
        .lane_fault_idx_o  (plane_lane_fault_idx[p]),
        .lane_fault_half_o (plane_lane_fault_half[p]),
        .lane_fault_train_o(plane_lane_fault_train[p]),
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
  logic                        txn_old_open;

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
      .old_open_i          (txn_old_open),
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
  // Transaction layer
  // ===========================================================================

  logic      [OpenCntW-1:0] out_old_count;
  logic      [     InIdW:0] in_old_count;
  logic      [  IdCntW-1:0] snp_old_count;
  logic                     err_pack_ovf;
  err_info_t                err_pack_ovf_info;
  logic                     err_unpack_ovf;
  err_info_t                err_unpack_ovf_info;
  logic                     err_unpack_opcode;
  msg_type_e                err_unpack_op_mtype;
  logic                     err_unpack_clash;
  msg_type_e                err_clash_mtype;
  logic                     err_dispatch;
  logic      [         4:0] err_dispatch_mtype;
  logic      [         3:0] err_fab_op;
  logic      [        15:0] err_fab_opcode;
  logic      [         3:0] err_fab_d2b_ovf;
  logic      [         3:0] err_fab_d2b_stream;
  logic      [         3:0] err_fab_b2d_ovf;
  logic                     err_out_unknown;
  err_info_t                err_out_unknown_info;
  logic                     err_out_bad;
  msg_type_e                err_out_bad_mtype;
  logic                     err_in_dup;
  err_info_t                err_in_dup_info;
  logic                     err_in_unknown;
  err_info_t                err_in_unknown_info;
  logic                     err_snp_stale;
  err_info_t                err_snp_stale_info;
  logic                     err_snp_timeout;
  err_info_t                err_snp_timeout_info;

  thc_txn u_txn (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .ready_i               (ready_q),
      .d2b_req_valid_i       (d2b_req_valid_i),
      .d2b_req_i             (d2b_req_i),
      .d2b_req_crd_o         (d2b_req_crd_o),
      .d2b_snp_valid_i       (d2b_snp_valid_i),
      .d2b_snp_i             (d2b_snp_i),
      .d2b_snp_crd_o         (d2b_snp_crd_o),
      .d2b_rsp_valid_i       (d2b_rsp_valid_i),
      .d2b_rsp_i             (d2b_rsp_i),
      .d2b_rsp_crd_o         (d2b_rsp_crd_o),
      .d2b_dat_valid_i       (d2b_dat_valid_i),
      .d2b_dat_i             (d2b_dat_i),
      .d2b_dat_crd_o         (d2b_dat_crd_o),
      .b2d_req_valid_o       (b2d_req_valid_o),
      .b2d_req_o             (b2d_req_o),
      .b2d_req_crd_i         (b2d_req_crd_i),
      .b2d_snp_valid_o       (b2d_snp_valid_o),
      .b2d_snp_o             (b2d_snp_o),
      .b2d_snp_crd_i         (b2d_snp_crd_i),
      .b2d_rsp_valid_o       (b2d_rsp_valid_o),
      .b2d_rsp_o             (b2d_rsp_o),
      .b2d_rsp_crd_i         (b2d_rsp_crd_i),
      .b2d_dat_valid_o       (b2d_dat_valid_o),
      .b2d_dat_o             (b2d_dat_o),
      .b2d_dat_crd_i         (b2d_dat_crd_i),
      .plane_up_i            (plane_up),
      .tx_valid_o            (tx_valid),
      .tx_slots_o            (tx_slots),
      .tx_ready_i            (tx_ready),
      .dlv_valid_i           (dlv_valid),
      .dlv_slots_i           (dlv_slots),
      .lookup_addr_o         (lookup_addr),
      .lookup_stream_i       (lookup_stream),
      .lookup_plane_i        (lookup_plane),
      .stream_plane_i        (stream_plane),
      .stream_hold_i         (stream_hold),
      .epoch_i               (epoch),
      .old_open_o            (txn_old_open),
      .pdown_valid_i         (route_pdown_valid),
      .pdown_i               (route_pdown),
      .pdown_ready_o         (pack_pdown_ready),
      .pdown_rx_valid_o      (unpack_pdown_valid),
      .pdown_rx_o            (unpack_pdown),
      .flush_i               (flush),
      .peer_lost_i           (peer_lost),
      .reject_i              (reject),
      .cleanup_o             (tracker_cleanup),
      .cfg_snp_timeout_i     (cfg_snp_timeout),
      .snp_retry_count_o     (cnt_snp_retry),
      .stale_count_o         (cnt_stale),
      .out_old_count_o       (out_old_count),
      .in_old_count_o        (in_old_count),
      .snp_old_count_o       (snp_old_count),
      .err_pack_ovf_o        (err_pack_ovf),
      .err_pack_ovf_info_o   (err_pack_ovf_info),
      .err_unpack_ovf_o      (err_unpack_ovf),
      .err_unpack_ovf_info_o (err_unpack_ovf_info),
      .err_unpack_opcode_o   (err_unpack_opcode),
      .err_unpack_op_mtype_o (err_unpack_op_mtype),
      .err_unpack_clash_o    (err_unpack_clash),
      .err_clash_mtype_o     (err_clash_mtype),
      .err_dispatch_o        (err_dispatch),
      .err_dispatch_mtype_o  (err_dispatch_mtype),
      .err_fab_op_o          (err_fab_op),
      .err_fab_opcode_o      (err_fab_opcode),
      .err_fab_d2b_ovf_o     (err_fab_d2b_ovf),
      .err_fab_d2b_stream_o  (err_fab_d2b_stream),
      .err_fab_b2d_ovf_o     (err_fab_b2d_ovf),
      .err_out_unknown_o     (err_out_unknown),
      .err_out_unknown_info_o(err_out_unknown_info),
      .err_out_bad_o         (err_out_bad),
      .err_out_bad_mtype_o   (err_out_bad_mtype),
      .err_in_dup_o          (err_in_dup),
      .err_in_dup_info_o     (err_in_dup_info),
      .err_in_unknown_o      (err_in_unknown),
      .err_in_unknown_info_o (err_in_unknown_info),
      .err_snp_stale_o       (err_snp_stale),
      .err_snp_stale_info_o  (err_snp_stale_info),
      .err_snp_timeout_o     (err_snp_timeout),
      .err_snp_timeout_info_o(err_snp_timeout_info)
  );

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
    err_info[EUnknownId] = err_in_unknown ? err_in_unknown_info : err_out_unknown_info;

    // die channels ahead of the link
    err_valid[ECreditOvf] = err_pack_ovf || err_unpack_ovf || |err_fab_d2b_ovf || |err_fab_b2d_ovf;
    if (|err_fab_d2b_ovf || |err_fab_b2d_ovf) begin
      err_info[ECreditOvf].ctx[31] = 1'b1;
      for (int c = 3; c >= 0; c--) begin
        if (err_fab_d2b_ovf[c]) begin
          err_info[ECreditOvf].ctx[2:0] = 3'(c);
          err_info[ECreditOvf].ctx[30]  = 1'b0;
          err_info[ECreditOvf].stream   = err_fab_d2b_stream[c];
        end else if (err_fab_b2d_ovf[c]) begin
          err_info[ECreditOvf].ctx[2:0] = 3'(c);
          err_info[ECreditOvf].ctx[30]  = 1'b1;
          err_info[ECreditOvf].stream   = 1'b0;
        end
      end
    end else if (err_unpack_ovf) begin
      err_info[ECreditOvf] = err_unpack_ovf_info;
    end else begin
      err_info[ECreditOvf] = err_pack_ovf_info;
    end

    err_valid[EBadOpcode] = |err_fab_op || err_unpack_opcode || err_unpack_clash ||
        err_out_bad || err_dispatch;
    if (|err_fab_op) begin
      err_info[EBadOpcode].ctx[31] = 1'b1;
      for (int c = 3; c >= 0; c--) begin
        if (err_fab_op[c]) begin
          err_info[EBadOpcode].ctx[3:0] = err_fab_opcode[4*c+:4];
        end
      end
    end else if (err_unpack_opcode) begin
      err_info[EBadOpcode].ctx[4:0] = err_unpack_op_mtype;
    end else if (err_unpack_clash) begin
      err_info[EBadOpcode].ctx[4:0] = err_clash_mtype;
    end else if (err_dispatch) begin
      err_info[EBadOpcode].ctx[4:0] = err_dispatch_mtype;
    end else begin
      err_info[EBadOpcode].ctx[4:0] = err_out_bad_mtype;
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
    err_info[ETrain].ctx[30] = plane_train_no_go[pl];
    err_info[ETrain].ctx[31] = plane_train_unaligned[pl];

    err_valid[ELaneFault] = |plane_lane_fault;
    pl = first_plane(plane_lane_fault);
    err_info[ELaneFault].plane = pl;
    err_info[ELaneFault].ctx[4:0] = plane_lane_fault_idx[pl];
    err_info[ELaneFault].ctx[8] = plane_lane_fault_half[pl];
    err_info[ELaneFault].ctx[9] = plane_lane_fault_train[pl];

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
  assign unused = ^tunnel_high;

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
