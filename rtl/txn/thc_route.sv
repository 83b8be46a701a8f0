// =============================================================================
// thc_route.sv : stream map, epoch, failover and restore control
// =============================================================================

`include "thc_assert.svh"

module thc_route
  import thc_pkg::*;
#(
    parameter int unsigned LookupLanes  = 4,
    parameter int unsigned DrainSettle  = 4,
    parameter int unsigned DrainLimit   = 2048,
    parameter int unsigned DrainBackoff = 2048,
    parameter int unsigned OpenSettle   = 8
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // plane status
    input  logic        [  NumPlanes-1:0]                plane_up_i,
    input  logic        [  NumPlanes-1:0]                link_down_i,
    input  logic        [  NumPlanes-1:0]                llr_idle_i,
    input  seq_t        [  NumPlanes-1:0]                last_good_i,
    output logic        [  NumPlanes-1:0]                force_down_o,
    // peer state from training
    input  logic                                         state_kept_i,
    input  logic                                         peer_lost_i,
    input  logic        [  NumPlanes-1:0]                peer_seq_valid_i,
    input  seq_t        [  NumPlanes-1:0][NumPlanes-1:0] peer_last_good_i,
    // stream lookup
    input  line_addr_t  [LookupLanes-1:0]                lookup_addr_i,
    output logic        [LookupLanes-1:0]                lookup_stream_o,
    output logic        [LookupLanes-1:0]                lookup_plane_o,
    // map and epoch
    output logic        [ NumStreams-1:0]                stream_plane_o,
    output logic        [ NumStreams-1:0]                stream_hold_o,
    output epoch_t                                       epoch_o,
    // plane-down reports
    output logic        [  NumPlanes-1:0]                pdown_valid_o,
    output pdown_body_t [  NumPlanes-1:0]                pdown_o,
    input  logic        [  NumPlanes-1:0]                pdown_ready_i,
    input  logic        [  NumPlanes-1:0]                pdown_rx_valid_i,
    input  pdown_body_t [  NumPlanes-1:0]                pdown_rx_i,
    // handoff
    output logic        [  NumPlanes-1:0]                rx_freeze_o,
    output logic        [  NumPlanes-1:0]                tunnel_valid_o,
    output seq_t        [  NumPlanes-1:0]                tunnel_from_o,
    input  logic        [  NumPlanes-1:0]                tunnel_done_i,
    // recovery
    input  logic                                         old_open_i,
    input  logic        [           23:0]                cfg_recovery_tmo_i,
    output logic                                         recovering_o,
    output logic                                         recovery_done_o,
    output logic                                         err_recovery_tmo_o,
    output logic                                         err_link_down_o,
    output err_info_t                                    err_link_down_info_o
);

  // ===========================================================================
  // States
  // ===========================================================================

  // PL_FORCE to PL_TUNNEL are the failover handoff of a plane, carried by
  // the other plane, which must stay in PL_UP throughout.
  typedef enum logic [2:0] {
    PL_DOWN   = 3'd0,
    PL_UP     = 3'd1,
    PL_FORCE  = 3'd2,
    PL_FREEZE = 3'd3,
    PL_REPORT = 3'd4,
    PL_WAIT   = 3'd5,
    PL_TUNNEL = 3'd6
  } plane_state_e;

  localparam int unsigned DrainW = $clog2(DrainLimit + DrainBackoff + 1);

  plane_state_e [NumPlanes-1:0] state_q, state_a, state_d;
  logic [NumPlanes-1:0] seen_low_q, seen_low_d;
  logic [NumPlanes-1:0] up_q;
  outage_t [NumPlanes-1:0] outage_q, outage_d;
  logic [NumPlanes-1:0] untunneled_q, untunneled_a, untunneled_d;
  logic [NumPlanes-1:0] freeze_wait_q, freeze_wait_d;
  logic [NumPlanes-1:0] ack_wait_q, ack_wait_a, ack_wait_d;
  logic [NumPlanes-1:0] peer_g_valid_q, peer_g_valid_a, peer_g_valid_d;
  seq_t [NumPlanes-1:0] peer_g_q, peer_g_d;
  seq_t [NumPlanes-1:0] own_g_q, own_g_d;
  seq_t [NumPlanes-1:0] tunnel_from_q, tunnel_from_d;

  logic [NumStreams-1:0] map_q, map_a, map_d;
  logic [NumStreams-1:0][NumPlanes-1:0] pend_q, pend_a, pend_d;
  logic [NumStreams-1:0] home_up;
  logic [NumStreams-1:0] away_up;
  logic [NumStreams-1:0] drain_q, drain_d;
  logic drain_all_q, drain_all_d;
  logic [NumStreams-1:0] hold_q, hold_d;
  logic [NumStreams-1:0] sent_on_q;
  logic cut_q;
  logic [DrainW-1:0] drain_cnt_q, drain_cnt_d;
  logic [DrainW-1:0] backoff_q, backoff_d;
  epoch_t epoch_q;
  logic advance;

  logic [NumPlanes-1:0] report_hit;
  seq_t [NumPlanes-1:0] report_g;
  logic [NumPlanes-1:0] lost_now;
  logic [NumPlanes-1:0] forced_now;
  logic [NumPlanes-1:0] leave_up;
  logic [NumPlanes-1:0] stay_up;
  logic [NumPlanes-1:0] up_ready;
  logic [NumPlanes-1:0] trained;
  logic [NumPlanes-1:0] train_end;
  logic [NumPlanes-1:0] force_d;
  logic link_err_d;
  err_info_t link_err_info_d;
  logic none_up_d;
  logic any_up_q;
  logic first_back;
  logic tunnel_back;
  logic both_back;
  logic drop_now;

  // ===========================================================================
  // Stream lookup
  // ===========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < LookupLanes; lane++) begin
      lookup_stream_o[lane] = stream_of(lookup_addr_i[lane]);
      lookup_plane_o[lane]  = map_q[lookup_stream_o[lane]];
    end
  end

  // ===========================================================================
  // Plane events
  // ===========================================================================

  // A report names the plane that went down and arrives on the other one.
  // Tunnel headers belong to the link and are dropped here, and so is a
  // report whose outage count is not the plane's current one, because the
  // plane has trained since it was made.
  always_comb begin
    for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
      report_hit[plane] = pdown_rx_valid_i[1-plane] && !pdown_rx_i[1-plane].tunnel &&
          pdown_rx_i[1-plane].plane == 1'(plane) &&
          pdown_rx_i[1-plane].outage == outage_q[plane];
      report_g[plane] = pdown_rx_i[1-plane].last_good;
      lost_now[plane] = state_q[plane] == PL_UP && (link_down_i[plane] || !plane_up_i[plane]);
      trained[plane] = plane_up_i[plane] && seen_low_q[plane];
      up_ready[plane] = state_q[plane] == PL_DOWN && trained[plane];
      train_end[plane] = trained[plane] && state_q[plane] inside {PL_FREEZE, PL_REPORT, PL_WAIT};
    end
    // A report for a plane still up here takes it down, carried by the plane
    // the report came on. Without that carrier the report is dropped.
    for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
      forced_now[plane] = state_q[plane] == PL_UP && !lost_now[plane] && report_hit[plane] &&
          state_q[1-plane] == PL_UP && !lost_now[1-plane];
      leave_up[plane] = lost_now[plane] || forced_now[plane];
    end
    for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
      stay_up[plane] = state_q[plane] == PL_UP && !leave_up[plane];
    end
  end

  // First plane back after an outage carries every stream. Its own buffer
  // replays at resume, and the other plane's flits follow as a tunnel when
  // the link resumed kept. With both back in one cycle plane 0 goes first
  // and plane 1 still sends its tunnel, because a stream may have left
  // plane 1 before all of its flits there were delivered.
  assign any_up_q = state_q[0] == PL_UP || state_q[1] == PL_UP;
  assign first_back = !up_ready[0];
  assign tunnel_back = untunneled_q[!first_back] && state_kept_i && peer_seq_valid_i[first_back];
  assign both_back = tunnel_back && up_ready == '1 && !cut_q;

  // ===========================================================================
  // Failover and outage
  // ===========================================================================

  always_comb begin
    state_a         = state_q;
    ack_wait_a      = ack_wait_q;
    untunneled_a    = untunneled_q;
    freeze_wait_d   = freeze_wait_q;
    peer_g_valid_a  = peer_g_valid_q;
    peer_g_d        = peer_g_q;
    own_g_d         = own_g_q;
    tunnel_from_d   = tunnel_from_q;
    map_a           = map_q;
    pend_a          = pend_q;
    force_d         = '0;
    link_err_d      = 1'b0;
    link_err_info_d = '0;
    drop_now        = 1'b0;

    // planes leaving up, and handoffs in progress
    for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
      if (leave_up[plane]) begin
        peer_g_valid_a[plane] = report_hit[plane];
        peer_g_d[plane]       = report_g[plane];
        freeze_wait_d[plane]  = 1'b1;
        if (stay_up[1-plane]) begin
          state_a[plane] = forced_now[plane] ? PL_FORCE : PL_FREEZE;
          for (int unsigned stream = 0; stream < NumStreams; stream++) begin
            if (map_q[stream] == 1'(plane)) begin
              map_a[stream]         = 1'(1 - plane);
              pend_a[stream][plane] = 1'b1;
            end
          end
        end else begin
          state_a[plane]      = PL_DOWN;
          untunneled_a[plane] = 1'b1;
        end
        if (forced_now[plane]) begin
          force_d[plane]                = 1'b1;
          link_err_d                    = 1'b1;
          link_err_info_d.plane         = 1'(plane);
          link_err_info_d.ctx[SeqW-1:0] = report_g[plane];
        end
      end else if (state_q[plane] inside {PL_FORCE, PL_FREEZE, PL_REPORT, PL_WAIT, PL_TUNNEL}) begin
        if (!stay_up[1-plane] && state_q[plane] == PL_TUNNEL &&
            (!plane_up_i[plane] || trained[1-plane])) begin
          // A started tunnel is kept across the carrier's outage, because the
          // carrier's resume replays the items it took and the source goes on
          // from there. It is dropped once this plane comes back first. When
          // both come back in one cycle it is kept, because the receiver
          // counts the rest of a header it has taken against the items that
          // follow on the carrier, and a new tunnel there would be counted
          // as the old one's items.
          if (tunnel_done_i[plane]) begin
            state_a[plane]        = PL_DOWN;
            untunneled_a[plane]   = 1'b0;
            peer_g_valid_a[plane] = 1'b0;
            for (int unsigned stream = 0; stream < NumStreams; stream++) begin
              pend_a[stream][plane] = 1'b0;
            end
          end
        end else if (!stay_up[1-plane]) begin
          // carrier lost: the outage rule takes over
          drop_now              = drop_now || state_q[plane] == PL_TUNNEL;
          state_a[plane]        = PL_DOWN;
          untunneled_a[plane]   = 1'b1;
          peer_g_valid_a[plane] = 1'b0;
          for (int unsigned stream = 0; stream < NumStreams; stream++) begin
            pend_a[stream][plane] = 1'b0;
          end
        end else if (train_end[plane]) begin
          // The plane trained before its tunnel was requested. Its resume
          // replays every flit after the peer's last good number, so the
          // report is dropped, no tunnel follows and the held streams go
          // back to the plane at once.
          state_a[plane]        = PL_UP;
          untunneled_a[plane]   = 1'b0;
          peer_g_valid_a[plane] = 1'b0;
          for (int unsigned stream = 0; stream < NumStreams; stream++) begin
            if (pend_q[stream][plane]) begin
              map_a[stream]         = 1'(plane);
              pend_a[stream][plane] = 1'b0;
            end
          end
        end else begin
          if (report_hit[plane] && !peer_g_valid_q[plane]) begin
            peer_g_valid_a[plane] = 1'b1;
            peer_g_d[plane]       = report_g[plane];
          end
          unique case (state_q[plane])
            PL_FORCE: begin
              if (link_down_i[plane] || !plane_up_i[plane]) begin
                state_a[plane] = PL_FREEZE;
              end
            end
            // The receiver is frozen from the first cycle of PL_FREEZE, so
            // last_good is sampled in the second, after the last delivery.
            PL_FREEZE: begin
              freeze_wait_d[plane] = 1'b0;
              if (!freeze_wait_q[plane]) begin
                state_a[plane] = PL_REPORT;
                own_g_d[plane] = last_good_i[plane];
              end
            end
            PL_REPORT: begin
              if (pdown_ready_i[1-plane]) begin
                state_a[plane] = PL_WAIT;
              end
            end
            PL_WAIT: begin
              if (peer_g_valid_q[plane]) begin
                state_a[plane]       = PL_TUNNEL;
                tunnel_from_d[plane] = peer_g_q[plane];
              end
            end
            // A plane that trained during its tunnel keeps the request, and
            // with it its own transmitter idle, until the carrier has every
            // tunneled flit acknowledged. New flits of the plane could
            // otherwise wrap onto the numbers of copies still on the carrier.
            PL_TUNNEL: begin
              if (tunnel_done_i[plane] && trained[plane]) begin
                ack_wait_a[plane] = 1'b1;
              end else if (tunnel_done_i[plane] || (ack_wait_q[plane] && llr_idle_i[1-plane])) begin
                state_a[plane]        = PL_DOWN;
                untunneled_a[plane]   = 1'b0;
                peer_g_valid_a[plane] = 1'b0;
                for (int unsigned stream = 0; stream < NumStreams; stream++) begin
                  pend_a[stream][plane] = 1'b0;
                end
              end
            end
            default: ;
          endcase
        end
      end
    end

    // Planes back up, only in a cycle without a plane leaving. A dropped
    // tunnel waits a cycle, so that its plane and the carrier come back by
    // the same rule.
    if (leave_up == '0 && !drop_now) begin
      if (any_up_q) begin
        for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
          if (up_ready[plane]) begin
            state_a[plane]      = PL_UP;
            untunneled_a[plane] = 1'b0;
          end
        end
      end else if (both_back) begin
        // Two planes back in one cycle each resume their own flits, rather
        // than one tunneling the other's, which would hold the second
        // plane's transmitter idle until the tunnel ends. A stream goes to
        // the plane it last sent on, behind its own unacknowledged flits.
        for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
          state_a[plane] = PL_UP;
        end
        untunneled_a = '0;
        map_a        = sent_on_q;
      end else if (up_ready != '0) begin
        state_a[first_back] = PL_UP;
        untunneled_a        = '0;
        map_a               = {NumStreams{first_back}};
        if (tunnel_back) begin
          state_a[!first_back]       = PL_TUNNEL;
          tunnel_from_d[!first_back] = peer_last_good_i[first_back][!first_back];
        end
        if (tunnel_back || state_a[!first_back] == PL_TUNNEL) begin
          for (int unsigned stream = 0; stream < NumStreams; stream++) begin
            pend_a[stream][!first_back] = 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Restore
  // ===========================================================================

  // Stream s drains off the other plane, then moves home. One stream at a
  // time. Under steady traffic on the carrier its link never idles, so a
  // drain that finds no idle moment holds every stream for a second round,
  // which empties the carrier within an ack round trip. A drain that still
  // finds no idle moment gives up for a while.
  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      home_up[stream] = stay_up[stream] && state_a[stream] == PL_UP;
      away_up[stream] = map_q[stream] != 1'(stream) && stay_up[map_q[stream]];
    end
  end

  always_comb begin
    map_d       = map_a;
    drain_d     = drain_q;
    drain_all_d = drain_all_q;
    drain_cnt_d = drain_cnt_q;
    backoff_d   = (backoff_q != '0) ? backoff_q - 1'b1 : backoff_q;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      if (drain_q[stream]) begin
        if (!home_up[stream] || !away_up[stream] || pend_a[stream] != '0) begin
          drain_d[stream] = 1'b0;
          drain_all_d     = 1'b0;
        end else if (drain_cnt_q >= DrainW'(DrainSettle) && llr_idle_i[map_q[stream]]) begin
          drain_d[stream] = 1'b0;
          drain_all_d     = 1'b0;
          map_d[stream]   = 1'(stream);
        end else if (drain_cnt_q == DrainW'(DrainLimit) && !drain_all_q) begin
          drain_all_d = 1'b1;
          drain_cnt_d = '0;
        end else if (drain_cnt_q == DrainW'(DrainLimit)) begin
          drain_d[stream] = 1'b0;
          drain_all_d     = 1'b0;
          backoff_d       = DrainW'(DrainBackoff);
        end else begin
          drain_cnt_d = drain_cnt_q + 1'b1;
        end
      end else if (home_up[stream] && away_up[stream] && pend_q[stream] == '0 &&
                   pend_a[stream] == '0 && drain_q == '0 && backoff_q == '0 &&
                   leave_up == '0) begin
        drain_d[stream] = 1'b1;
        drain_cnt_d     = '0;
      end
    end
    if (peer_lost_i) begin
      drain_d     = '0;
      drain_all_d = 1'b0;
    end
  end

  // ===========================================================================
  // Peer lost and holds
  // ===========================================================================

  // Peer lost restarts both links empty, so nothing is left to hand off.
  always_comb begin
    state_d        = state_a;
    untunneled_d   = untunneled_a;
    peer_g_valid_d = peer_g_valid_a;
    pend_d         = pend_a;
    if (peer_lost_i) begin
      for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
        if (state_a[plane] != PL_UP) begin
          state_d[plane] = PL_DOWN;
        end
      end
      untunneled_d   = '0;
      peer_g_valid_d = '0;
      pend_d         = '0;
    end
    for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
      seen_low_d[plane] = (state_d[plane] != PL_UP) && (seen_low_q[plane] || !plane_up_i[plane]);
      ack_wait_d[plane] = ack_wait_a[plane] && state_d[plane] == PL_TUNNEL;
    end

    // outage count, one step per link-up, cleared with the peer
    for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
      outage_d[plane] = outage_q[plane] + outage_t'(plane_up_i[plane] && !up_q[plane]);
    end
    if (peer_lost_i) begin
      outage_d = '0;
    end
    none_up_d = state_d[0] != PL_UP && state_d[1] != PL_UP;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      hold_d[stream] = none_up_d || pend_d[stream] != '0 || drain_d[stream] || drain_all_d;
    end
  end

  assign advance = (map_d != map_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= '{default: PL_DOWN};
      seen_low_q     <= '1;
      up_q           <= '0;
      outage_q       <= '0;
      untunneled_q   <= '0;
      freeze_wait_q  <= '0;
      ack_wait_q     <= '0;
      peer_g_valid_q <= '0;
      peer_g_q       <= '0;
      own_g_q        <= '0;
      tunnel_from_q  <= '0;
      map_q          <= 2'b10;
      pend_q         <= '0;
      drain_q        <= '0;
      drain_all_q    <= 1'b0;
      hold_q         <= '1;
      drain_cnt_q    <= '0;
      backoff_q      <= '0;
      epoch_q        <= '0;
    end else begin
      state_q        <= state_d;
      seen_low_q     <= seen_low_d;
      up_q           <= plane_up_i;
      outage_q       <= outage_d;
      untunneled_q   <= untunneled_d;
      freeze_wait_q  <= freeze_wait_d;
      ack_wait_q     <= ack_wait_d;
      peer_g_valid_q <= peer_g_valid_d;
      peer_g_q       <= peer_g_d;
      own_g_q        <= own_g_d;
      tunnel_from_q  <= tunnel_from_d;
      map_q          <= map_d;
      pend_q         <= pend_d;
      drain_q        <= drain_d;
      drain_all_q    <= drain_all_d;
      hold_q         <= hold_d;
      drain_cnt_q    <= drain_cnt_d;
      backoff_q      <= backoff_d;
      if (advance) begin
        epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  // Plane each stream last sent on, and a tunnel cut by the outage. The
  // carrier's resume repeats only the part of a cut tunnel it had sent, so
  // both planes may not resume together after one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_on_q <= 2'b10;
      cut_q     <= 1'b0;
    end else begin
      cut_q <= (drop_now || (cut_q && !any_up_q)) && !peer_lost_i;
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (!hold_q[stream]) begin
          sent_on_q[stream] <= map_q[stream];
        end
      end
    end
  end

  assign stream_plane_o = map_q;
  assign stream_hold_o  = hold_q;
  assign epoch_o        = epoch_q;

  // ===========================================================================
  // Handoff outputs
  // ===========================================================================

  logic        [NumPlanes-1:0] freeze_q;
  logic        [NumPlanes-1:0] tunnel_q;
  logic        [NumPlanes-1:0] report_q;
  pdown_body_t [NumPlanes-1:0] report_body_q;
  logic        [NumPlanes-1:0] force_q;
  logic                        link_err_q;
  err_info_t                   link_err_info_q;

  // The report for plane p goes out on the other plane, so it sits in the
  // other plane's slot of the pdown outputs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freeze_q        <= '0;
      tunnel_q        <= '0;
      report_q        <= '0;
      report_body_q   <= '0;
      force_q         <= '0;
      link_err_q      <= 1'b0;
      link_err_info_q <= '0;
    end else begin
      for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
        int unsigned other;
        other = NumPlanes - 1 - plane;
        // A tunnel that goes on after its plane trained leaves the
        // receiver open to the resumed link.
        freeze_q[plane] <= state_d[plane] != PL_UP &&
            !(state_d[plane] == PL_TUNNEL && trained[plane]);
        tunnel_q[plane] <= state_d[plane] == PL_TUNNEL;
        report_q[other] <= state_d[plane] == PL_REPORT;
        report_body_q[other] <= '{
            rsvd: '0,
            outage: outage_q[plane],
            tunnel_last: '0,
            tunnel: 1'b0,
            last_good: own_g_d[plane],
            plane: 1'(plane)
        };
      end
      force_q         <= force_d;
      link_err_q      <= link_err_d;
      link_err_info_q <= link_err_info_d;
    end
  end

  assign rx_freeze_o          = freeze_q;
  assign tunnel_valid_o       = tunnel_q;
  assign tunnel_from_o        = tunnel_from_q;
  assign pdown_valid_o        = report_q;
  assign pdown_o              = report_body_q;
  assign force_down_o         = force_q;
  assign err_link_down_o      = link_err_q;
  assign err_link_down_info_o = link_err_info_q;

  // ===========================================================================
  // Recovery
  // ===========================================================================

  thc_route_recovery #(
      .OpenSettle(OpenSettle)
  ) u_recovery (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .advance_i         (advance),
      .hold_next_i       (hold_d),
      .hold_i            (hold_q),
      .old_open_i        (old_open_i),
      .peer_lost_i       (peer_lost_i),
      .cfg_recovery_tmo_i(cfg_recovery_tmo_i),
      .recovering_o      (recovering_o),
      .recovery_done_o   (recovery_done_o),
      .err_recovery_tmo_o(err_recovery_tmo_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT_INIT(route_two_planes, NumPlanes == 2 && NumStreams == 2)
  `THC_ASSERT_INIT(route_drain_sizes, DrainSettle < DrainLimit && DrainLimit > 0)

  // one epoch step for every map change and none without one
  `THC_ASSERT(route_epoch_on_move, $changed(map_q) |-> epoch_q == $past(epoch_q) + 1'b1, clk_i,
              rst_ni)
  `THC_ASSERT(route_epoch_only_on_move, $changed(epoch_q) |-> $changed(map_q), clk_i, rst_ni)

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_stream_check
    // a released stream rides an up plane
    `THC_ASSERT(route_release_on_up_plane, !hold_q[stream] |-> state_q[map_q[stream]] == PL_UP,
                clk_i, rst_ni)
    for (genvar plane = 0; plane < NumPlanes; plane++) begin : g_plane_check
      // no release while a handoff of a plane it rode is open, and that
      // handoff closes only on tunnel_done or with every stream held
      `THC_ASSERT(route_hold_until_tunnel_done, pend_q[stream][plane] |-> hold_q[stream], clk_i,
                  rst_ni)
      `THC_ASSERT(route_handoff_closes_on_done,
                  $fell(
                      pend_q[stream][plane]
                  ) |-> $past(
                      tunnel_done_i[plane] && state_q[plane] == PL_TUNNEL
                  ) || $past(
                      train_end[plane] || (ack_wait_q[plane] && llr_idle_i[1-plane])
                  ) || hold_q[stream],
                  clk_i, rst_ni)
    end
  end

  for (genvar plane = 0; plane < NumPlanes; plane++) begin : g_report_check
    `THC_ASSERT(route_no_report_for_up_plane,
                pdown_valid_o[plane] |-> state_q[pdown_o[plane].plane] != PL_UP &&
                pdown_o[plane].plane != 1'(plane) && !pdown_o[plane].tunnel,
                clk_i, rst_ni)
    `THC_ASSERT(route_report_on_up_plane, pdown_valid_o[plane] |-> state_q[plane] == PL_UP, clk_i,
                rst_ni)
    `THC_ASSERT(route_tunnel_on_up_plane,
                tunnel_valid_o[plane] |-> state_q[1-plane] inside {PL_UP, PL_DOWN}, clk_i, rst_ni)
    `THC_ASSERT(route_tunnel_frozen,
                tunnel_valid_o[plane] |-> rx_freeze_o[plane] || $past(plane_up_i[plane]), clk_i,
                rst_ni)
    // a handoff that has not requested its tunnel ends when its plane trains
    `THC_ASSERT(route_train_ends_handoff,
                train_end[plane] && stay_up[1-plane] && !peer_lost_i |=> state_q[plane] == PL_UP,
                clk_i, rst_ni)
    // a report from before the plane last trained takes nothing down
    `THC_ASSERT(route_stale_report_dropped,
                pdown_rx_valid_i[1-plane] && pdown_rx_i[1-plane].outage != outage_q[plane] |=>
                !force_down_o[plane],
                clk_i, rst_ni)
  end

  `THC_ASSERT(route_drain_bounded, drain_cnt_q <= DrainW'(DrainLimit), clk_i, rst_ni)
  `THC_ASSERT(route_one_drain, $onehot0(drain_q), clk_i, rst_ni)
  `THC_ASSERT(route_drain_all_in_drain, drain_all_q |-> drain_q != '0, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(route_status_known, {plane_up_i, link_down_i, llr_idle_i, pdown_ready_i,
                                         pdown_rx_valid_i, tunnel_done_i, old_open_i, peer_lost_i,
                                         state_kept_i}, clk_i, rst_ni)

endmodule
