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

  // ===========================================================================
  // Sample values
  // ===========================================================================

  typedef enum int {
    LINK_NAK,
    LINK_REPLAY,
    LINK_CORRECTED,
    LINK_DOWN_TRAINING,
    LINK_DOWN_REPLAY,
    LINK_DOWN_UNDECODABLE,
    LINK_TRAIN_ERROR,
    LINK_LANE_FAULT,
    LINK_RETRAIN,
    LINK_FORCE_DOWN
  } link_event_e;

  typedef enum int {
    MAP_SPARE_ON,
    MAP_SPARE_OFF,
    MAP_HALF_ON,
    MAP_HALF_OFF
  } map_change_e;

  typedef enum int {
    FAILOVER_FREEZE,
    FAILOVER_TUNNEL,
    FAILOVER_TUNNEL_DONE,
    FAILOVER_TUNNEL_OUT,
    FAILOVER_TUNNEL_HEADER,
    FAILOVER_TUNNEL_LAST
  } failover_event_e;

  typedef enum int {
    RESET_COLD,
    RESET_AFTER_LINK,
    RESET_PEER_EMPTY,
    RESET_PEER_KEPT
  } reset_event_e;

  // Every covergroup takes its values as sample arguments. A covergroup that
  // reads module variables samples the first instance's variables in every
  // instance under the coverage simulator.

  // ===========================================================================
  // Flit kinds
  // ===========================================================================

  covergroup cg_flit_kinds with function sample (logic plane, msg_class_e mclass, msg_type_e mtype);
    plane_cp: coverpoint plane {bins p0 = {1'b0}; bins p1 = {1'b1};}
    class_cp: coverpoint mclass {
      bins link = {CLS_LINK};
      bins request = {CLS_REQ};
      bins snoop = {CLS_SNP};
      bins response = {CLS_RSP};
      bins data = {CLS_DAT};
    }
    type_cp: coverpoint mtype {
      bins credit = {MSG_CREDIT};
      bins plane_down = {MSG_PLANE_DOWN};
      bins rd_shared = {MSG_RD_SHARED};
      bins rd_unique = {MSG_RD_UNIQUE};
      bins upgrade = {MSG_UPGRADE};
      bins snp_shared = {MSG_SNP_SHARED};
      bins snp_inv = {MSG_SNP_INV};
      bins comp = {MSG_COMP};
      bins comp_ack = {MSG_COMP_ACK};
      bins snp_rsp = {MSG_SNP_RSP};
      bins snp_ack = {MSG_SNP_ACK};
      bins err_rsp = {MSG_ERR_RSP};
      bins comp_data = {MSG_COMP_DATA};
      bins snp_data = {MSG_SNP_DATA};
      bins wb_data = {MSG_WB_DATA};
    }
    plane_x_class: cross plane_cp, class_cp;
  endgroup

  // ===========================================================================
  // NAK, replay and link events
  // ===========================================================================

  covergroup cg_link_events with function sample (logic plane, link_event_e link_event);
    plane_cp: coverpoint plane {bins p0 = {1'b0}; bins p1 = {1'b1};}
    event_cp: coverpoint link_event {
      bins nak = {LINK_NAK};
      bins replay = {LINK_REPLAY};
      bins corrected = {LINK_CORRECTED};
      bins down_training = {LINK_DOWN_TRAINING};
      bins down_replay_limit = {LINK_DOWN_REPLAY};
      bins down_undecodable = {LINK_DOWN_UNDECODABLE};
      bins train_error = {LINK_TRAIN_ERROR};
      bins lane_fault = {LINK_LANE_FAULT};
      bins retrain = {LINK_RETRAIN};
      bins force_down = {LINK_FORCE_DOWN};
    }
    nak_replay: coverpoint link_event {bins nak = {LINK_NAK}; bins replay = {LINK_REPLAY};}
    plane_x_nak_replay: cross plane_cp, nak_replay;
  endgroup

  // ===========================================================================
  // Lane map changes
  // ===========================================================================

  covergroup cg_lane_map with function sample (logic plane, logic map_rx, map_change_e map_change);
    plane_cp: coverpoint plane {bins p0 = {1'b0}; bins p1 = {1'b1};}
    direction_cp: coverpoint map_rx {bins tx = {1'b0}; bins rx = {1'b1};}
    change_cp: coverpoint map_change {
      bins spare_on = {MAP_SPARE_ON};
      bins spare_off = {MAP_SPARE_OFF};
      bins half_on = {MAP_HALF_ON};
      bins half_off = {MAP_HALF_OFF};
    }
    direction_x_change: cross direction_cp, change_cp;
  endgroup

  // ===========================================================================
  // Failover states
  // ===========================================================================

  covergroup cg_failover_states with function sample (
      logic stream0_plane,
      logic stream1_plane,
      logic plane0_up,
      logic plane1_up,
      logic is_held,
      logic is_recovering,
      logic is_done,
      logic is_timeout
  );
    stream0_cp: coverpoint stream0_plane {bins p0 = {1'b0}; bins p1 = {1'b1};}
    stream1_cp: coverpoint stream1_plane {bins p0 = {1'b0}; bins p1 = {1'b1};}
    streams: cross stream0_cp, stream1_cp;
    up0_cp: coverpoint plane0_up {bins down = {1'b0}; bins up = {1'b1};}
    up1_cp: coverpoint plane1_up {bins down = {1'b0}; bins up = {1'b1};}
    planes: cross up0_cp, up1_cp;
    hold_cp: coverpoint is_held {bins held = {1'b1};}
    recovering_cp: coverpoint is_recovering {bins on = {1'b1};}
    recovery_done_cp: coverpoint is_done {bins done = {1'b1};}
    recovery_timeout_cp: coverpoint is_timeout {bins timeout = {1'b1};}
  endgroup

  covergroup cg_failover_events with function sample (logic plane, failover_event_e failover_event);
    plane_cp: coverpoint plane {bins p0 = {1'b0}; bins p1 = {1'b1};}
    event_cp: coverpoint failover_event {
      bins freeze = {FAILOVER_FREEZE};
      bins tunnel = {FAILOVER_TUNNEL};
      bins tunnel_done = {FAILOVER_TUNNEL_DONE};
      bins tunnel_out = {FAILOVER_TUNNEL_OUT};
      bins tunnel_header = {FAILOVER_TUNNEL_HEADER};
      bins tunnel_last = {FAILOVER_TUNNEL_LAST};
    }
    plane_x_event: cross plane_cp, event_cp;
  endgroup

  // ===========================================================================
  // Snoop retry and time-out
  // ===========================================================================

  covergroup cg_snoop_retry with function sample (logic plane, logic [1:0] retries);
    plane_cp: coverpoint plane {bins p0 = {1'b0}; bins p1 = {1'b1};}
    retries_cp: coverpoint retries {bins one = {2'd1}; bins two = {2'd2};}
    plane_x_retries: cross plane_cp, retries_cp;
  endgroup

  covergroup cg_snoop_end with function sample (logic is_timeout, logic is_stale);
    timeout_cp: coverpoint is_timeout {bins timeout = {1'b1};}
    stale_cp: coverpoint is_stale {bins stale = {1'b1};}
  endgroup

  // ===========================================================================
  // Credit exhaustion per class
  // ===========================================================================

  covergroup cg_credit_exhausted with function sample (logic stream, int unsigned credit_class);
    stream_cp: coverpoint stream {bins s0 = {1'b0}; bins s1 = {1'b1};}
    class_cp: coverpoint credit_class {
      bins request = {QcReq};
      bins snoop = {QcSnp};
      bins response = {QcRsp};
      bins read_data = {QcRdat};
      bins write_data = {QcWdat};
    }
    stream_x_class: cross stream_cp, class_cp;
  endgroup

  // ===========================================================================
  // Peer lost and resets
  // ===========================================================================

  covergroup cg_peer with function sample (
      logic [1:0] state,
      logic       is_lost,
      logic       is_by_report,
      logic       is_cleanup,
      logic       is_flush,
      logic       is_reject
  );
    state_cp: coverpoint state {
      bins none = {2'd0};
      bins empty = {2'd1};
      bins kept = {2'd2};
      bins lost = {2'd3};
    }
    lost_cp: coverpoint is_lost {bins lost = {1'b1};}
    lost_by_report_cp: coverpoint (is_lost && is_by_report) {bins by_report = {1'b1};}
    lost_by_timeout_cp: coverpoint (is_lost && !is_by_report) {bins by_timeout = {1'b1};}
    cleanup_cp: coverpoint is_cleanup {bins cleanup = {1'b1};}
    flush_cp: coverpoint is_flush {bins flush = {1'b1};}
    reject_cp: coverpoint is_reject {bins reject = {1'b1};}
  endgroup

  covergroup cg_resets with function sample (reset_event_e reset_event);
    event_cp: coverpoint reset_event {
      bins cold = {RESET_COLD};
      bins after_link = {RESET_AFTER_LINK};
      bins peer_empty = {RESET_PEER_EMPTY};
      bins peer_kept = {RESET_PEER_KEPT};
    }
  endgroup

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
    if (current.spare_used && !previous.spare_used) lane_map.sample(p, rx, MAP_SPARE_ON);
    if (!current.spare_used && previous.spare_used) lane_map.sample(p, rx, MAP_SPARE_OFF);
    if (current.half && !previous.half) lane_map.sample(p, rx, MAP_HALF_ON);
    if (!current.half && previous.half) lane_map.sample(p, rx, MAP_HALF_OFF);
  endtask

  task automatic sample_link(logic p, link_event_e kind);
    link_events.sample(p, kind);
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
