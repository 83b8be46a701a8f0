// =============================================================================
// thc_top_cover.sv : test plan cover points at thc_top's unit ports
// =============================================================================

module thc_top_cover
  import thc_pkg::*;
  import thc_txn_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     rst_n,
    // planes
    input logic        [NumPlanes-1:0]              tx_valid,
    input slots_t      [NumPlanes-1:0]              tx_slots,
    input logic        [NumPlanes-1:0]              tx_ready,
    input logic        [NumPlanes-1:0]              plane_up,
    input logic        [NumPlanes-1:0]              plane_training,
    input logic        [NumPlanes-1:0]              retrain,
    input logic        [NumPlanes-1:0]              force_down,
    input lane_map_t   [NumPlanes-1:0]              plane_rx_map,
    input lane_map_t   [NumPlanes-1:0]              plane_tx_map,
    input logic        [NumPlanes-1:0]              plane_link_down,
    input logic        [NumPlanes-1:0][        1:0] plane_down_cause,
    input logic        [NumPlanes-1:0]              plane_train_err,
    input logic        [NumPlanes-1:0]              plane_lane_fault,
    input logic        [NumPlanes-1:0]              cnt_replay,
    input logic        [NumPlanes-1:0]              cnt_nak,
    input logic        [NumPlanes-1:0]              cnt_corrected,
    input logic        [NumPlanes-1:0]              tunnel_valid,
    input logic        [NumPlanes-1:0]              tunnel_done,
    input logic        [NumPlanes-1:0]              tunnel_out_valid,
    input tunnel_flit_t [NumPlanes-1:0]             sink,
    input logic        [NumPlanes-1:0]              rx_freeze,
    // route
    input logic        [NumStreams-1:0]             stream_plane,
    input logic        [NumStreams-1:0]             stream_hold,
    input logic                                     recovering,
    input logic                                     recovery_done,
    input logic                                     err_recovery_tmo,
    // peer
    input logic        [           1:0]             peer_state,
    input logic                                     peer_lost,
    input logic                                     err_peer_lost,
    input logic                                     err_by_report,
    input logic                                     hold,
    input logic                                     flush,
    input logic                                     reject,
    // snoop retry
    input logic        [NumPlanes-1:0][        1:0] cnt_snp_retry,
    input logic        [NumPlanes-1:0][        1:0] cnt_stale,
    input logic                                     err_snp_timeout,
    input logic                                     err_snp_stale,
    // credits
    input crd_vec_t    [NumStreams-1:0]             pack_credit
);

  `include "thc_cover_link.svh"
  `include "thc_cover_txn.svh"

  cg_flit_kinds       flit_kinds = new;
  cg_link_events      link_events = new;
  cg_lane_map         lane_map = new;
  cg_failover_states  failover_states = new;
  cg_failover_events  failover_events = new;
  cg_snoop_retry      snoop_retry = new;
  cg_snoop_end        snoop_end = new;
  cg_credit_exhausted credit_exhausted = new;
  cg_peer             peer = new;
  cg_resets           resets = new;

  // ===========================================================================
  // Sampling
  // ===========================================================================

  // History kept across the bridge's reset, so that a reset after link-up
  // and a peer that comes back empty or with its state can be told apart.
  lane_map_t [NumPlanes-1:0]               rx_map_last;
  lane_map_t [NumPlanes-1:0]               tx_map_last;
  crd_vec_t  [NumStreams-1:0]              credit_last;
  logic                                    in_reset = 1'b1;
  logic                                    link_seen = 1'b0;
  logic      [           1:0]              peer_state_last = 2'd0;

  task automatic sample_map(logic p, logic rx, lane_map_t previous, lane_map_t current);
    if (current.spare_used && !previous.spare_used) lane_map.sample(1'b1, p, rx, MAP_SPARE_ON);
    if (!current.spare_used && previous.spare_used) lane_map.sample(1'b1, p, rx, MAP_SPARE_OFF);
    if (current.half && !previous.half) lane_map.sample(1'b1, p, rx, MAP_HALF_ON);
    if (!current.half && previous.half) lane_map.sample(1'b1, p, rx, MAP_HALF_OFF);
  endtask

  task automatic sample_link(logic p, link_event_e kind);
    link_events.sample(1'b1, p, kind);
  endtask

  task automatic sample_failover(logic p, failover_event_e kind);
    failover_events.sample(p, kind);
  endtask

  always @(posedge clk_i) begin
    if (!rst_n) begin
      if (!in_reset || link_seen) resets.sample(link_seen ? RESET_AFTER_LINK : RESET_COLD);
      in_reset  <= 1'b1;
      link_seen <= 1'b0;
    end else begin
      in_reset <= 1'b0;
      if (in_reset && !link_seen) resets.sample(RESET_COLD);
      if (|plane_up) begin
        link_seen <= 1'b1;
      end

      // flits into the planes, one sample per header slot
      for (int p = 0; p < NumPlanes; p++) begin
        if (tx_valid[p] && tx_ready[p]) begin
          for (int h = 0; h < NumHdrSlots; h++) begin
            if (tx_slots[p].hdr[h].mtype != MSG_NONE) begin
              flit_kinds.sample(1'(p), msg_class(tx_slots[p].hdr[h].mtype), tx_slots[p].hdr[h].mtype);
            end
          end
        end
      end

      // link events
      for (int p = 0; p < NumPlanes; p++) begin
        if (cnt_nak[p]) sample_link(1'(p), LINK_NAK);
        if (cnt_replay[p]) sample_link(1'(p), LINK_REPLAY);
        if (cnt_corrected[p]) sample_link(1'(p), LINK_CORRECTED);
        if (plane_link_down[p]) begin
          case (plane_down_cause[p])
            DOWN_TRAINING:    sample_link(1'(p), LINK_DOWN_TRAINING);
            DOWN_REPLAY:      sample_link(1'(p), LINK_DOWN_REPLAY);
            DOWN_UNDECODABLE: sample_link(1'(p), LINK_DOWN_UNDECODABLE);
            default:          ;
          endcase
        end
        if (plane_train_err[p]) sample_link(1'(p), LINK_TRAIN_ERROR);
        if (plane_lane_fault[p]) sample_link(1'(p), LINK_LANE_FAULT);
        if (retrain[p]) sample_link(1'(p), LINK_RETRAIN);
        if (force_down[p]) sample_link(1'(p), LINK_FORCE_DOWN);
      end

      // lane maps
      for (int p = 0; p < NumPlanes; p++) begin
        sample_map(1'(p), 1'b1, rx_map_last[p], plane_rx_map[p]);
        sample_map(1'(p), 1'b0, tx_map_last[p], plane_tx_map[p]);
      end

      // failover
      failover_states.sample(stream_plane[0], stream_plane[1], plane_up[0], plane_up[1], |stream_hold,
                             recovering, recovery_done, err_recovery_tmo);
      for (int p = 0; p < NumPlanes; p++) begin
        if (rx_freeze[p]) sample_failover(1'(p), FAILOVER_FREEZE);
        if (tunnel_valid[p]) sample_failover(1'(p), FAILOVER_TUNNEL);
        if (tunnel_done[p]) sample_failover(1'(p), FAILOVER_TUNNEL_DONE);
        if (tunnel_out_valid[p]) sample_failover(1'(p), FAILOVER_TUNNEL_OUT);
        if (sink[p].valid && sink[p].header) sample_failover(1'(p), FAILOVER_TUNNEL_HEADER);
        if (sink[p].valid && sink[p].last) sample_failover(1'(p), FAILOVER_TUNNEL_LAST);
      end

      // snoop retry and time-out
      for (int p = 0; p < NumPlanes; p++) begin
        if (cnt_snp_retry[p] != 2'd0) snoop_retry.sample(1'(p), cnt_snp_retry[p]);
      end
      snoop_end.sample(err_snp_timeout, err_snp_stale);

      // a class's credits used up after some were granted
      for (int s = 0; s < NumStreams; s++) begin
        for (int c = 0; c < NumQc; c++) begin
          if (credit_last[s][c] != '0 && pack_credit[s][c] == '0 && !flush) begin
            credit_exhausted.sample(1'(s), c);
          end
        end
      end

      // peer state, and how a peer came back
      peer.sample(peer_state, err_peer_lost, err_by_report, hold, flush, reject);
      if (peer_state != peer_state_last) begin
        if (peer_state == 2'd1 && peer_state_last != 2'd0) resets.sample(RESET_PEER_EMPTY);
        if (peer_state == 2'd2 && peer_state_last != 2'd0) resets.sample(RESET_PEER_KEPT);
      end
    end
    rx_map_last     <= plane_rx_map;
    tx_map_last     <= plane_tx_map;
    credit_last     <= pack_credit;
    peer_state_last <= peer_state;
  end

endmodule
