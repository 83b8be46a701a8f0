// =============================================================================
// thc_handoff_formal.sv : two sides, two planes, failover over a tunnel
// =============================================================================

module thc_handoff_formal #(
    parameter  int unsigned SeqW           = 3,
    parameter  int unsigned TagW           = 3,
    parameter  int unsigned SlotW          = 15,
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
    input logic                          kill_i,
    input logic                          report_i,
    input logic                          back_i
);

  localparam logic [TimerW-1:0] AckTimeout = TimerW'(6);
  localparam logic [LimitW-1:0] ReplayLimit = LimitW'(3);
  localparam logic [LimitW-1:0] UndecLimit = LimitW'(3);

  typedef logic [SeqW-1:0] seq_t;

  // ===========================================================================
  // Planes and the stand-in for route
  // ===========================================================================

  // Both planes link empty after reset and run in full width, without lane
  // holds, which the retry proof covers. Plane 0 can die in any cycle, while
  // plane 1 stays up. The report of side B reaches side A any number of
  // cycles later, with B's frozen last good number of plane 0, and A then
  // tunnels plane 0 over plane 1 until done. Plane 0 may train again in any
  // cycle from the request on, during the tunnel or after it, and then
  // resumes with its receivers open. The request falls at done in either
  // case, so only the link's own wait for plane 1's acknowledgement of the
  // copies keeps plane 0's numbers off them.
  logic       up_q;
  logic       dead_q;
  logic       back_q;
  logic       report_q;
  logic       done_q;
  seq_t       from_q;
  logic [1:0] up;
  logic       tunnel_valid;
  logic       tunnel_done;
  seq_t       b0_last_good;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q     <= 1'b0;
      dead_q   <= 1'b0;
      back_q   <= 1'b0;
      report_q <= 1'b0;
      done_q   <= 1'b0;
      from_q   <= '0;
    end else begin
      up_q <= 1'b1;
      if (up_q && kill_i) begin
        dead_q <= 1'b1;
      end
      if (dead_q && report_i && !report_q) begin
        report_q <= 1'b1;
        from_q   <= b0_last_good;
      end
      if (tunnel_done) begin
        done_q <= 1'b1;
      end
      if (report_q && back_i) begin
        back_q <= 1'b1;
      end
    end
  end

  assign up           = {up_q, up_q && (!dead_q || back_q)};
  assign tunnel_valid = report_q && !done_q;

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
          .resume_i          (p == 0 && dead_q),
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
          .freeze_i          (p == 0 && dead_q && !back_q),
          .tunnel_valid_i    (s == 0 && p == 0 && tunnel_valid),
          .tunnel_from_i     (from_q),
          .tunnel_done_o     (done[s][p]),
          .tunnel_high_o     (),
          .tunnel_out_valid_o(out_valid[s][p]),
          .tunnel_out_slots_o(out_slots[s][p]),
          .tunnel_out_ready_i(in_ready[s][1-p]),
          .tunnel_in_hold_i  (s == 0 && p == 1 && tunnel_valid),
          .tunnel_in_valid_i (out_valid[s][1-p]),
          .tunnel_in_slots_i (out_slots[s][1-p]),
          .tunnel_in_ready_o (in_ready[s][p]),
          .tunnel_in_open_o  (copies_open[s][p]),
          .tunnel_out_open_i (copy_wait[s][1-p]),
          .sink_valid_o      (sink_valid[s][p]),
          .sink_seq_o        (sink_seq[s][p]),
          .sink_header_o     (sink_header[s][p]),
          .sink_count_o      (sink_count[s][p]),
          .sink_end_o        (sink_end[s][p]),
          .tunnel_rx_valid_i (sink_valid[s][1-p]),
          .tunnel_rx_slots_i (dlv_slots[s][1-p]),
          .tunnel_rx_seq_i   (sink_seq[s][1-p]),
          .tunnel_rx_header_i(sink_header[s][1-p]),
          .tunnel_rx_count_i (sink_count[s][1-p]),
          .tunnel_rx_end_i   (sink_end[s][1-p])
      );
    end
  end

  assign a_ready      = tx_ready[0];
  assign tunnel_done  = done[0][0];
  assign b0_last_good = last_good[1][0];
  assign b_dlv_valid  = dlv_valid[1];
  assign b_dlv_slots  = dlv_slots[1];

`ifdef FORMAL
  // reset once at the start, then never again
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    assume (rst_ni == !init_q);
  end

  // a tunnel that carries flits delivers one of them, and plane 0 finishes
  logic [2:0] tunneled_q = '0;
  logic       back_early_q = 1'b0;
  logic       back_open_q = 1'b0;
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (back_q && tunnel_valid && tunneled_q != '0) begin
        back_early_q <= 1'b1;
      end
      if (back_q && done_q && copies_open[0][1]) begin
        back_open_q <= 1'b1;
      end
      if (sink_valid[1][1] && tunneled_q != 3'd7) begin
        tunneled_q <= tunneled_q + 1'b1;
      end
      cover_tunneled : cover (tunneled_q == 3'd2 && done_q && b_dlv_valid[0]);
      cover_plane1_after : cover (done_q && tunneled_q != '0 && b_dlv_valid[1]);
      cover_empty_tunnel : cover (done_q && tunneled_q == '0 && dead_q);
      cover_back_in_tunnel : cover (back_early_q && done_q && b_dlv_valid[0]);
      cover_back_copies_open : cover (back_open_q && !copies_open[0][1] && b_dlv_valid[0]);
    end
  end
`endif

endmodule
