// =============================================================================
// thc_handoff_formal.sv : two sides, two planes, failover over a tunnel
// =============================================================================

module thc_handoff_formal #(
    parameter  int unsigned SeqW           = 3,
    parameter  int unsigned TagW           = 3,
    parameter  int unsigned SlotW          = 23,
    parameter  int unsigned ReplayDepth    = 4,
    parameter  int unsigned MaxOutstanding = 4,
    parameter  int unsigned TimerW         = 4,
    parameter  int unsigned LimitW         = 3,
    parameter  int unsigned LaneCodeW      = 1,
    localparam int unsigned CtrlW          = 2 * SeqW + 2 + LaneCodeW,
    localparam int unsigned PayloadW       = SlotW + 32 + CtrlW
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [1:0]                    offer_i,
    input logic [1:0][1:0]               drop_i,
    input logic [1:0][1:0]               bad_i,
    input logic [1:0][1:0][PayloadW-1:0] garbage_i,
    input logic [1:0]                    kill_i,
    input logic [1:0]                    report_i,
    input logic [1:0]                    back_i
);

  localparam logic [TimerW-1:0] AckTimeout = TimerW'(6);
  localparam logic [LimitW-1:0] ReplayLimit = LimitW'(3);
  localparam logic [LimitW-1:0] UndecLimit = LimitW'(3);

  typedef logic [SeqW-1:0] seq_t;

  // ===========================================================================
  // Planes and the stand-in for route
  // ===========================================================================

  // Both planes link empty after reset and run in full width, without lane
  // holds, which the retry proof covers. Each plane can go down once, in
  // any cycle in which the other plane is up and its tunnel is not
  // requested. A carrier therefore never dies during a tunnel request, but
  // it can die while it still holds copies of the other plane's tunnel (a
  // nested copy). The report of side B reaches side A any number
  // of cycles later, with B's frozen last good number of the plane, and A
  // then tunnels the plane over the other one until done. A plane may train
  // again in any cycle after it went down. Before the report, that ends its
  // handoff without a tunnel. From the request on, the tunnel is still sent
  // in full while the plane runs, and the request falls at done, so only the
  // link's own copy wait keeps a plane's numbers off its copies.
  logic       up_q;
  logic [1:0] dead_q;
  logic [1:0] back_q;
  logic [1:0] report_q;
  logic [1:0] done_q;
  seq_t [1:0] from_q;
  logic [1:0] up;
  logic [1:0] settled;
  logic [1:0] kill;
  logic [1:0] tunnel_valid;
  logic [1:0] tunnel_done;
  seq_t [1:0] b_last_good;

  assign up           = {up_q && (!dead_q[1] || back_q[1]), up_q && (!dead_q[0] || back_q[0])};
  assign tunnel_valid = report_q & ~done_q;
  assign settled      = up & ~tunnel_valid;

  // one plane down at a time, plane 0 first when both are asked in one cycle
  assign kill[0]      = kill_i[0] && up_q && !dead_q[0] && settled[1];
  assign kill[1]      = kill_i[1] && up_q && !dead_q[1] && settled[0] && !kill[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q     <= 1'b0;
      dead_q   <= '0;
      back_q   <= '0;
      report_q <= '0;
      done_q   <= '0;
      from_q   <= '0;
    end else begin
      up_q <= 1'b1;
      for (int unsigned p = 0; p < 2; p++) begin
        if (kill[p]) begin
          dead_q[p] <= 1'b1;
        end
        if (dead_q[p] && !back_q[p] && report_i[p] && !report_q[p]) begin
          report_q[p] <= 1'b1;
          from_q[p]   <= b_last_good[p];
        end
        if (tunnel_done[p]) begin
          done_q[p] <= 1'b1;
        end
        if (dead_q[p] && back_i[p]) begin
          back_q[p] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Sources and checker
  // ===========================================================================

  logic [1:0]            a_ready;
  logic [1:0][ TagW-1:0] tag;
  logic [1:0]            b_dlv_valid;
  logic [1:0][SlotW-1:0] b_dlv_slots;

  thc_handoff_check #(
      .SeqW      (SeqW),
      .SlotW     (SlotW),
      .TagW      (TagW),
      .MaxPending(MaxOutstanding)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .restart_i      (1'b0),
      .accept_i       (offer_i & a_ready),
      .deliver_i      (b_dlv_valid),
      .deliver_slots_i(b_dlv_slots),
      .tag_o          (tag)
  );

  // ===========================================================================
  // Retry cores, side A (s = 0) sends, side B (s = 1) acknowledges
  // ===========================================================================

  logic [1:0][1:0]               tx_ready;
  logic [1:0][1:0]               tx_valid;
  logic [1:0][1:0][PayloadW-1:0] tx_payload;
  logic [1:0][1:0]               dlv_valid;
  logic [1:0][1:0][   SlotW-1:0] dlv_slots;
  logic [1:0][1:0]               out_valid;
  logic [1:0][1:0][   SlotW-1:0] out_slots;
  logic [1:0][1:0]               in_ready;
  logic [1:0][1:0]               sink_valid;
  logic [1:0][1:0]               copies_open;
  logic [1:0][1:0]               sink_header;
  logic [1:0][1:0]               sink_end;
  seq_t [1:0][1:0]               sink_seq;
  seq_t [1:0][1:0]               sink_count;
  seq_t [1:0][1:0]               last_good;
  seq_t [1:0][1:0]               covered;
  logic [1:0][1:0]               done;
  logic [1:0][1:0]               idle;

  // A deliberate test bug: THC_HANDOFF_NO_COPY_WAIT cuts the copy wait. The
  // bounded proof of that copy shows whether its depth reaches a stale copy.
  logic [1:0][1:0]               copy_wait;
`ifdef THC_HANDOFF_NO_COPY_WAIT
  assign copy_wait = '0;
`else
  assign copy_wait = copies_open;
`endif

  // A deliberate test bug: THC_HANDOFF_HEADER_LOST hides from each receiver
  // that a tunneled copy is itself a tunnel header, so a nested copy is
  // delivered as a flit of its plane.
  logic [1:0][1:0] header_in;
`ifdef THC_HANDOFF_HEADER_LOST
  assign header_in = '0;
`else
  assign header_in = sink_header;
`endif

  for (genvar s = 0; s < 2; s++) begin : g_side
    for (genvar p = 0; p < 2; p++) begin : g_plane
      logic                rx_valid;
      logic [PayloadW-1:0] rx_payload;

      // a flit arrives intact, is dropped, or is replaced by anything at all
      // and flagged, which stands for a failed code or CRC check
      assign rx_valid   = tx_valid[1-s][p] && !drop_i[1-s][p];
      assign rx_payload = bad_i[1-s][p] ? garbage_i[1-s][p] : tx_payload[1-s][p];

      thc_llr_core #(
          .SeqW          (SeqW),
          .SlotW         (SlotW),
          .ReplayDepth   (ReplayDepth),
          .MaxOutstanding(MaxOutstanding),
          .TimerW        (TimerW),
          .LimitW        (LimitW),
          .LaneCodeW     (LaneCodeW),
          .CrcChunks     (1),
          .Plane         (p)
      ) u_core (
          .clk_i             (clk_i),
          .rst_ni            (rst_ni),
          .tx_valid_i        (s == 0 && offer_i[p]),
          .tx_slots_i        ({tag[p], (SlotW - TagW)'(0)}),
          .tx_ready_o        (tx_ready[s][p]),
          .tx_valid_o        (tx_valid[s][p]),
          .tx_payload_o      (tx_payload[s][p]),
          .tx_ready_i        (1'b1),
          .lc_tx_i           ('0),
          .rx_valid_i        (rx_valid),
          .rx_payload_i      (rx_payload),
          .rx_corrected_i    (1'b0),
          .rx_uncorrectable_i(bad_i[1-s][p]),
          .dlv_valid_o       (dlv_valid[s][p]),
          .dlv_wire_o        (),
          .dlv_slots_o       (dlv_slots[s][p]),
          .dlv_seq_o         (),
          .exp_seq_o         (),
          .lc_rx_valid_o     (),
          .lc_rx_o           (),
          .up_i              (up[p]),
          .resume_i          (dead_q[p]),
          .peer_last_good_i  (last_good[1-s][p]),
          .link_down_o       (),
          .down_cause_o      (),
          .retrain_o         (),
          .last_good_o       (last_good[s][p]),
          .cfg_ack_timeout_i (AckTimeout),
          .cfg_replay_limit_i(ReplayLimit),
          .cfg_undec_limit_i (UndecLimit),
          .cnt_tx_flit_o     (),
          .cnt_rx_flit_o     (),
          .cnt_replay_o      (),
          .cnt_nak_o         (),
          .cnt_corrected_o   (),
          .idle_o            (idle[s][p]),
          .freeze_i          (dead_q[p] && !back_q[p]),
          .tunnel_valid_i    (s == 0 && tunnel_valid[p]),
          .tunnel_from_i     (from_q[p]),
          .tunnel_done_o     (done[s][p]),
          .tunnel_high_o     (),
          .tunnel_out_valid_o(out_valid[s][p]),
          .tunnel_out_slots_o(out_slots[s][p]),
          .tunnel_out_ready_i(in_ready[s][1-p]),
          .tunnel_in_hold_i  (s == 0 && tunnel_valid[1-p]),
          .tunnel_in_valid_i (out_valid[s][1-p]),
          .tunnel_in_slots_i (out_slots[s][1-p]),
          .tunnel_in_ready_o (in_ready[s][p]),
          .tunnel_in_open_o  (copies_open[s][p]),
          .tunnel_out_open_i (copy_wait[s][1-p]),
          .tunnel_cover_o    (covered[s][p]),
          .tunnel_in_cover_i (covered[s][1-p]),
          .sink_valid_o      (sink_valid[s][p]),
          .sink_seq_o        (sink_seq[s][p]),
          .sink_header_o     (sink_header[s][p]),
          .sink_count_o      (sink_count[s][p]),
          .sink_end_o        (sink_end[s][p]),
          .tunnel_rx_valid_i (sink_valid[s][1-p]),
          .tunnel_rx_slots_i (dlv_slots[s][1-p]),
          .tunnel_rx_seq_i   (sink_seq[s][1-p]),
          .tunnel_rx_header_i(header_in[s][1-p]),
          .tunnel_rx_count_i (sink_count[s][1-p]),
          .tunnel_rx_end_i   (sink_end[s][1-p])
      );
    end
  end

  assign a_ready     = tx_ready[0];
  assign tunnel_done = done[0];
  assign b_last_good = last_good[1];
  assign b_dlv_valid = dlv_valid[1];
  assign b_dlv_slots = dlv_slots[1];

`ifdef FORMAL
  // reset once at the start, then never again
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    assume (rst_ni == !init_q);
  end

  // The deep covers run one trace of the full environment each. No flit is
  // dropped or corrupted, plane 1's source always offers, and every report
  // and every training comes in the first cycle the rules allow. In the
  // first trace plane 1 goes down as soon as allowed, which is at once, and
  // plane 0 once it has taken 3 flits. In the nested trace plane 0's source
  // stops at 3 flits and the plane goes down once they are acknowledged, so
  // that its tunnel is the header alone, and plane 1 goes down in the cycle
  // after that tunnel is done, with the header still on its way.
`ifdef THC_HANDOFF_DEEP
  always_ff @(posedge clk_i) begin
    assume (offer_i[1]);
    assume (drop_i == '0);
    assume (bad_i == '0);
    assume (report_i == 2'b11);
    assume (back_i == 2'b11);
`ifdef THC_HANDOFF_NESTED
    assume (offer_i[0] == !(tag[0] == TagW'(3) && !dead_q[0]));
    assume (kill_i[0] == (tag[0] == TagW'(3) && idle[0][0]));
    assume (kill_i[1] == done_q[0]);
`else
    assume (offer_i[0]);
    assume (kill_i[0] == (tag[0] == TagW'(3)));
    assume (kill_i[1]);
`endif
  end
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  // tunnel header fields in the slots, as on the wire
  localparam int unsigned TypeW = 5;
  localparam logic [TypeW-1:0] TypePlaneDown = TypeW'(2);
  localparam int unsigned TunnelBit = 8 + SeqW;
  localparam int unsigned VoidLo = TunnelBit + 1 + SeqW;
  localparam int unsigned OutageW = 8;
  localparam int unsigned SeqdBit = 2 * SeqW;

  logic [1:0]           void_seen;
  logic [1:0]           nested_seen;
  logic [1:0]           accept;
  logic [1:0][TagW-1:0] dlv_tag;
  logic [2:0]           tunneled_q = '0;
  logic                 back_early_q = 1'b0;
  logic                 back_open_q = 1'b0;
  logic [1:0]           waited_q = '0;
  logic [1:0]           void_q = '0;
  logic [1:0]           nested_q = '0;
  logic [1:0]           wrap_q = '0;
  logic [1:0][TagW-1:0] req_tag_q = '0;
  logic [1:0][     3:0] fresh_q = '0;

  assign accept = offer_i & a_ready;

  for (genvar p = 0; p < 2; p++) begin : g_cover
    logic [SlotW-1:0] wire_slots;

    // A void item on plane p reaches B intact, and a copy of the other plane
    // that is itself a tunnel header leaves B's plane-p tunnel sink.
    assign wire_slots = tx_payload[0][p][PayloadW-1-:SlotW];
    assign void_seen[p] = tx_valid[0][p] && !drop_i[0][p] && !bad_i[0][p]
                          && tx_payload[0][p][SeqdBit] && (wire_slots[TypeW-1:0] == TypePlaneDown)
                          && wire_slots[TunnelBit] && (wire_slots[VoidLo+:OutageW] != '0);
    assign nested_seen[p] = sink_valid[1][p] && sink_header[1][p];
    assign dlv_tag[p] = b_dlv_slots[p][SlotW-1-:TagW];
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (back_q[0] && tunnel_valid[0] && tunneled_q != '0) begin
        back_early_q <= 1'b1;
      end
      if (back_q[0] && done_q[0] && copies_open[0][1]) begin
        back_open_q <= 1'b1;
      end
      if (sink_valid[1][1] && tunneled_q != 3'd7) begin
        tunneled_q <= tunneled_q + 1'b1;
      end
      for (int unsigned p = 0; p < 2; p++) begin
        // A wrap: from its tunnel request on, plane p takes 8 new flits, so
        // its numbers pass every copy, and B delivers the eighth.
        if (dead_q[p] && !back_q[p] && report_i[p] && !report_q[p]) begin
          req_tag_q[p] <= tag[p];
        end
        if (report_q[p] && accept[p] && fresh_q[p] != 4'd15) begin
          fresh_q[p] <= fresh_q[p] + 1'b1;
        end
        if (fresh_q[p] >= 4'd8 && b_dlv_valid[p] && dlv_tag[p] == req_tag_q[p] + TagW'(7)) begin
          wrap_q[p] <= 1'b1;
        end
        if (back_q[p] && up[p] && copies_open[0][1-p]) begin
          waited_q[p] <= 1'b1;
        end
        if (void_seen[p]) begin
          void_q[p] <= 1'b1;
        end
        if (nested_seen[p]) begin
          nested_q[p] <= 1'b1;
        end
      end

`ifndef THC_HANDOFF_DEEP
      cover_tunneled : cover (tunneled_q == 3'd2 && done_q[0] && b_dlv_valid[0]);
      cover_plane1_after : cover (done_q[0] && tunneled_q != '0 && b_dlv_valid[1]);
      cover_empty_tunnel : cover (done_q[0] && tunneled_q == '0 && dead_q[0]);
      cover_back_in_tunnel : cover (back_early_q && done_q[0] && b_dlv_valid[0]);
      cover_back_copies_open : cover (back_open_q && !copies_open[0][1] && b_dlv_valid[0]);
      cover_no_tunnel : cover (dead_q[0] && back_q[0] && !report_q[0] && b_dlv_valid[0]);
      cover_void : cover (void_q != '0 && (b_dlv_valid[0] || b_dlv_valid[1]));
      cover_nested : cover ((nested_q[0] && b_dlv_valid[0]) || (nested_q[1] && b_dlv_valid[1]));
`elsif THC_HANDOFF_NESTED
      cover_nested : cover ((nested_q[0] && b_dlv_valid[0]) || (nested_q[1] && b_dlv_valid[1]));
      cover_wrap_both_nested : cover (wrap_q == 2'b11 && nested_q != '0);
`else
      cover_void : cover (void_q != '0 && (b_dlv_valid[0] || b_dlv_valid[1]));
      cover_wrap_0 : cover (wrap_q[0] && waited_q[0]);
      cover_wrap_1 : cover (wrap_q[1] && waited_q[1]);
`endif
    end
  end
`endif

endmodule
