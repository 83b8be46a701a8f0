// =============================================================================
// thc_route_formal.sv : route with free plane, peer and link inputs
// =============================================================================

module thc_route_formal
  import thc_pkg::*;
#(
    parameter int unsigned DrainSettle  = 2,
    parameter int unsigned DrainLimit   = 6,
    parameter int unsigned DrainBackoff = 3,
    parameter int unsigned OpenSettle   = 2
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic        [NumPlanes-1:0]                plane_up_i,
    input logic        [NumPlanes-1:0]                link_down_i,
    input logic        [NumPlanes-1:0]                llr_idle_i,
    input seq_t        [NumPlanes-1:0]                last_good_i,
    input logic                                       state_kept_i,
    input logic                                       peer_lost_i,
    input logic        [NumPlanes-1:0]                peer_seq_valid_i,
    input seq_t        [NumPlanes-1:0][NumPlanes-1:0] peer_last_good_i,
    input logic        [NumPlanes-1:0]                pdown_ready_i,
    input logic        [NumPlanes-1:0]                pdown_rx_valid_i,
    input pdown_body_t [NumPlanes-1:0]                pdown_rx_i,
    input logic        [NumPlanes-1:0]                tunnel_done_i,
    input logic                                       old_open_i,
    input logic        [         23:0]                cfg_recovery_tmo_i
);

  logic        [ NumPlanes-1:0] force_down;
  logic        [NumStreams-1:0] stream_plane;
  logic        [NumStreams-1:0] stream_hold;
  epoch_t                       epoch;
  logic        [ NumPlanes-1:0] pdown_valid;
  pdown_body_t [ NumPlanes-1:0] pdown;
  logic        [ NumPlanes-1:0] rx_freeze;
  logic        [ NumPlanes-1:0] tunnel_valid;
  seq_t        [ NumPlanes-1:0] tunnel_from;
  logic                         recovering;
  logic                         recovery_done;
  logic                         err_recovery_tmo;
  logic                         err_link_down;
  err_info_t                    err_link_down_info;

  thc_route #(
      .LookupLanes (1),
      .DrainSettle (DrainSettle),
      .DrainLimit  (DrainLimit),
      .DrainBackoff(DrainBackoff),
      .OpenSettle  (OpenSettle)
  ) u_route (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .plane_up_i          (plane_up_i),
      .link_down_i         (link_down_i),
      .llr_idle_i          (llr_idle_i),
      .last_good_i         (last_good_i),
      .force_down_o        (force_down),
      .state_kept_i        (state_kept_i),
      .peer_lost_i         (peer_lost_i),
      .peer_seq_valid_i    (peer_seq_valid_i),
      .peer_last_good_i    (peer_last_good_i),
      .lookup_addr_i       ('0),
      .lookup_stream_o     (),
      .lookup_plane_o      (),
      .stream_plane_o      (stream_plane),
      .stream_hold_o       (stream_hold),
      .epoch_o             (epoch),
      .pdown_valid_o       (pdown_valid),
      .pdown_o             (pdown),
      .pdown_ready_i       (pdown_ready_i),
      .pdown_rx_valid_i    (pdown_rx_valid_i),
      .pdown_rx_i          (pdown_rx_i),
      .rx_freeze_o         (rx_freeze),
      .tunnel_valid_o      (tunnel_valid),
      .tunnel_from_o       (tunnel_from),
      .tunnel_done_i       (tunnel_done_i),
      .old_open_i          (old_open_i),
      .cfg_recovery_tmo_i  (cfg_recovery_tmo_i),
      .recovering_o        (recovering),
      .recovery_done_o     (recovery_done),
      .err_recovery_tmo_o  (err_recovery_tmo),
      .err_link_down_o     (err_link_down),
      .err_link_down_info_o(err_link_down_info)
  );

`ifdef FORMAL
  // reset once at the start, then never again
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    assume (rst_ni == !init_q);
  end

  // ===========================================================================
  // Evidence gathered while a stream is held
  // ===========================================================================

  // A stream may come back on another plane than the one it was last
  // released on only after one of: that plane's tunnel accepted, a peer
  // lost, a link from empty, or a move home with the survivor idle.
  logic   [NumStreams-1:0]                rel_valid_q = '0;
  logic   [NumStreams-1:0]                rel_plane_q = '0;
  logic   [NumStreams-1:0][NumPlanes-1:0] done_seen_q = '0;
  logic   [NumStreams-1:0]                lost_seen_q = '0;
  logic   [NumStreams-1:0]                empty_seen_q = '0;
  logic   [NumStreams-1:0]                plane_past_q = '0;
  logic   [NumStreams-1:0]                hold_past_q = '1;
  logic   [ NumPlanes-1:0]                idle_past_q = '0;
  logic   [ NumPlanes-1:0]                done_past_q = '0;
  logic                                   carrier_past_q = 1'b0;
  epoch_t                                 epoch_past_q = '0;
  logic   [NumStreams-1:0][          4:0] quiet_hold_q = '0;

  logic                                   quiet;
  // a tunnel that goes on after its plane trained waits for tunnel_done
  assign quiet = plane_up_i == 2'b11 && link_down_i == '0 && pdown_rx_valid_i == '0 &&
      !peer_lost_i && rx_freeze == '0 && tunnel_valid == '0;

  // Outage count as the specification gives it: one step per link-up,
  // cleared by peer lost. A plane is forced down only by a report that
  // carried the current count.
  outage_t [NumPlanes-1:0] count_q = '0;
  logic    [NumPlanes-1:0] up_past_q = '0;
  logic    [NumPlanes-1:0] fresh_q = '0;
  logic    [NumPlanes-1:0] freeze_past_q = '0;
  logic    [NumPlanes-1:0] tunnel_past_q = '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q   <= '0;
      up_past_q <= '0;
      fresh_q   <= '0;
    end else begin
      up_past_q <= plane_up_i;
      for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
        fresh_q[plane] <= pdown_rx_valid_i[1-plane] && !pdown_rx_i[1-plane].tunnel &&
            pdown_rx_i[1-plane].plane == 1'(plane) &&
            pdown_rx_i[1-plane].outage == count_q[plane];
        if (peer_lost_i) begin
          count_q[plane] <= '0;
        end else if (plane_up_i[plane] && !up_past_q[plane]) begin
          count_q[plane] <= count_q[plane] + 1'b1;
        end
      end
    end
    freeze_past_q <= rx_freeze;
    tunnel_past_q <= tunnel_valid;
  end

  always_ff @(posedge clk_i) begin
    plane_past_q <= stream_plane;
    hold_past_q  <= stream_hold;
    idle_past_q  <= llr_idle_i;
    epoch_past_q <= epoch;
    if (rst_ni) begin
      for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
        // a plane that trained during its tunnel waits for the carrier's idle
        done_past_q[plane] <= tunnel_valid[plane] && tunnel_done_i[plane] && !plane_up_i[plane] &&
            plane_up_i[1-plane] && !rx_freeze[1-plane] && !link_down_i[1-plane] && !peer_lost_i &&
            !(pdown_rx_valid_i[plane] && !pdown_rx_i[plane].tunnel &&
              pdown_rx_i[plane].plane != 1'(plane));
      end

      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        // An event in the last released cycle already belongs to the next
        // hold, because the hold output is registered.
        if (!stream_hold[stream]) begin
          rel_valid_q[stream] <= 1'b1;
          rel_plane_q[stream] <= stream_plane[stream];
        end
        for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
          done_seen_q[stream][plane] <= (done_seen_q[stream][plane] && stream_hold[stream]) ||
              (tunnel_valid[plane] && tunnel_done_i[plane]);
        end
        lost_seen_q[stream] <= (lost_seen_q[stream] && stream_hold[stream]) || peer_lost_i;
        empty_seen_q[stream] <= (empty_seen_q[stream] && stream_hold[stream]) ||
            !state_kept_i || peer_seq_valid_i != 2'b11;

        // release onto a new plane only after its handoff
        if (!stream_hold[stream] && hold_past_q[stream] && rel_valid_q[stream] &&
            stream_plane[stream] != rel_plane_q[stream]) begin
          assert (done_seen_q[stream][rel_plane_q[stream]] || lost_seen_q[stream] ||
                  empty_seen_q[stream] ||
                  (stream_plane[stream] == 1'(stream) && idle_past_q[1-stream]));
        end

        // a stream never runs on a plane that is reported down
        for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
          if (pdown_valid[plane] && !stream_hold[stream]) begin
            assert (stream_plane[stream] != pdown[plane].plane);
          end
        end
      end

      // epoch steps by one at each map change and only then
      if (stream_plane != plane_past_q) begin
        epoch_on_move : assert (epoch == epoch_t'(epoch_past_q + 1'b1));
      end else begin
        epoch_only_on_move : assert (epoch == epoch_past_q);
      end

      // reports name another plane, frozen here
      for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
        if (pdown_valid[plane]) begin
          assert (pdown[plane].plane != 1'(plane) && !pdown[plane].tunnel &&
                                 rx_freeze[pdown[plane].plane]);
        end
        // bound after an accepted tunnel with the carrier staying up (a tunnel
        // kept across the carrier's outage ends with its carrier back)
        if (done_past_q[plane]) begin
          assert (stream_hold == '0);
        end
      end

      // With both planes up, nothing frozen and no events, a hold is a drain
      // and ends within 2 * DrainLimit + 3 cycles, idle survivor or not.
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (quiet && stream_hold[stream]) begin
          if (quiet_hold_q[stream] != '1) quiet_hold_q[stream] <= quiet_hold_q[stream] + 1'b1;
        end else begin
          quiet_hold_q[stream] <= '0;
        end
        assert (quiet_hold_q[stream] <= 5'(2 * DrainLimit + 3));
      end

      // a stale report never forces a plane down
      for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
        if (force_down[plane]) begin
          assert (fresh_q[plane]);
        end
      end

      cover_failover : cover (done_past_q[0] && stream_plane == 2'b11);
      // plane 0 trains before its tunnel request and takes stream 0 back
      cover_train_end :
      cover (freeze_past_q[0] && !rx_freeze[0] && !tunnel_past_q[0] && hold_past_q[0] &&
             !stream_hold[0] && stream_plane == 2'b10);
      cover_restore :
      cover (hold_past_q[0] && !stream_hold[0] && stream_plane == 2'b10 && epoch == 4'd3);
      cover_outage : cover (tunnel_valid[1] && stream_plane == 2'b00 && stream_hold == 2'b11);
      cover_timeout : cover (err_recovery_tmo);
      cover_forced : cover (err_link_down && force_down != '0);
    end
  end
`endif

endmodule
