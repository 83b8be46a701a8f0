// =============================================================================
// thc_llr_rx.sv : link retry receiver, CRC check and delivery
// =============================================================================

`include "thc_assert.svh"

module thc_llr_rx #(
    parameter  int unsigned SeqW      = 8,
    parameter  int unsigned SlotW     = 952,
    parameter  int unsigned LimitW    = 8,
    parameter  int unsigned LaneCodeW = 6,
    parameter  int unsigned CrcChunks = 14,
    parameter  int unsigned Plane     = 0,
    localparam int unsigned CtrlW     = 2 * SeqW + 2 + LaneCodeW,
    localparam int unsigned CrcW      = 32,
    localparam int unsigned PayloadW  = SlotW + CrcW + CtrlW
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  logic                 resume_i,
    input  logic                 clear_i,
    input  logic                 run_i,
    input  logic                 rx_valid_i,
    input  logic [ PayloadW-1:0] rx_payload_i,
    input  logic                 rx_corrected_i,
    input  logic                 rx_uncorrectable_i,
    output logic                 dlv_valid_o,
    output logic                 dlv_wire_o,
    output logic [    SlotW-1:0] dlv_slots_o,
    output logic [     SeqW-1:0] dlv_seq_o,
    output logic [     SeqW-1:0] exp_seq_o,
    output logic [     SeqW-1:0] last_good_o,
    output logic                 lc_rx_valid_o,
    output logic [LaneCodeW-1:0] lc_rx_o,
    output logic                 ack_valid_o,
    output logic [     SeqW-1:0] ack_seq_o,
    output logic                 nak_rcvd_o,
    output logic                 nak_send_o,
    input  logic [   LimitW-1:0] cfg_undec_limit_i,
    output logic                 undec_limit_o,
    output logic                 cnt_rx_flit_o,
    output logic                 cnt_nak_o,
    output logic                 cnt_corrected_o,
    input  logic                 freeze_i,
    output logic                 sink_valid_o,
    output logic [     SeqW-1:0] sink_seq_o,
    output logic                 sink_header_o,
    output logic [     SeqW-1:0] sink_count_o,
    output logic                 sink_end_o,
    input  logic                 tunnel_rx_valid_i,
    input  logic [    SlotW-1:0] tunnel_rx_slots_i,
    input  logic [     SeqW-1:0] tunnel_rx_seq_i,
    input  logic                 tunnel_rx_header_i,
    input  logic [     SeqW-1:0] tunnel_rx_count_i,
    input  logic                 tunnel_rx_end_i
);

  typedef logic [SeqW-1:0] seq_t;

  typedef struct packed {
    logic [LaneCodeW-1:0] lane_code;
    logic                 nak;
    logic                 seqd;
    seq_t                 ack;
    seq_t                 seq;
  } ctrl_t;

  typedef struct packed {
    logic [SlotW-1:0] slots;
    logic [CrcW-1:0]  crc;
    ctrl_t            ctrl;
  } payload_t;

  localparam seq_t SeqOne = seq_t'(1);

  // tunnel header fields, at the positions of the plane-down body
  localparam int unsigned TypeW = 5;
  localparam logic [TypeW-1:0] TypePlaneDown = TypeW'(2);
  localparam int unsigned PlaneBit = 7;
  localparam int unsigned GoodLo = 8;
  localparam int unsigned TunnelBit = GoodLo + SeqW;
  localparam int unsigned LastLo = TunnelBit + 1;
  localparam int unsigned VoidLo = LastLo + SeqW;
  localparam int unsigned OutageW = 8;
  localparam int unsigned VoidW = VoidLo + OutageW;
  // outage field of a tunnel header: zero, void item or empty item
  localparam logic [OutageW-1:0] OutageVoid = 8'hFF;
  localparam logic [OutageW-1:0] OutageEmpty = 8'hFE;
  // Slots narrower than a void item only occur in the proofs, whose carrier
  // is never told of a cover and so sends none.
  localparam int unsigned WideW = (SlotW > VoidW) ? SlotW : VoidW;

  // A link that starts empty, or a clear while the link is stopped (peer
  // lost), sets the receive count back to its reset value. Flits from the
  // wire before and in the cycle of the link start are never used.
  logic clear;

  assign clear = (start_i && !resume_i) || clear_i;

  // ===========================================================================
  // Stage 1: slot CRC partials
  // ===========================================================================

  payload_t rx_payload;
  logic     r1_valid_q;
  logic     r1_uncorr_q;
  logic     r1_corr_q;
  payload_t r1_payload_q;

  assign rx_payload = rx_payload_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q  <= 1'b0;
      r1_uncorr_q <= 1'b0;
      r1_corr_q   <= 1'b0;
    end else begin
      r1_valid_q  <= rx_valid_i && !start_i;
      r1_uncorr_q <= rx_uncorrectable_i;
      r1_corr_q   <= rx_corrected_i;
    end
  end

  always_ff @(posedge clk_i) begin
    r1_payload_q <= rx_payload;
  end

  // ===========================================================================
  // Stage 2: CRC compare
  // ===========================================================================

  logic  [ CrcW-1:0] crc;
  logic              crc_valid;
  logic              crc_match;
  logic              r2_valid_q;
  logic              r2_good_q;
  logic              r2_uncorr_q;
  logic              r2_corr_q;
  ctrl_t             r2_ctrl_q;
  logic  [SlotW-1:0] r2_slots_q;
  logic              r2_header_q;
  logic              r2_void_q;
  logic              r2_empty_q;
  logic              r2_cut_q;
  logic              r2_renew_q;
  seq_t              r2_count_q;
  seq_t              r2_first_q;
  logic  [SlotW-1:0] r1_slots;
  logic  [WideW-1:0] r1_word;

  assign r1_slots = r1_payload_q.slots;
  assign r1_word  = WideW'(r1_slots);

  // tunnel header kinds in slot 0
  logic r1_tunnel;
  logic r1_void;
  logic r1_empty;
  logic r1_other;

  assign r1_tunnel = (r1_word[TypeW-1:0] == TypePlaneDown) && r1_word[TunnelBit];
  assign r1_void   = r1_tunnel && (r1_word[VoidLo+:OutageW] == OutageVoid);
  assign r1_empty  = r1_tunnel && (r1_word[VoidLo+:OutageW] == OutageEmpty);
  assign r1_other  = r1_word[PlaneBit] != 1'(Plane);

  thc_crc32 #(
      .EarlyBits(SlotW),
      .LateBits (CtrlW),
      .Chunks   (CrcChunks)
  ) u_crc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (rx_valid_i),
      .early_i  (rx_payload.slots),
      .late_i   (r1_payload_q.ctrl),
      .fill_en_i(1'b0),
      .fill_i   ('0),
      .valid_o  (crc_valid),
      .crc_o    (crc)
  );

  assign crc_match = (crc == r1_payload_q.crc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q  <= 1'b0;
      r2_good_q   <= 1'b0;
      r2_uncorr_q <= 1'b0;
      r2_corr_q   <= 1'b0;
    end else begin
      r2_valid_q  <= r1_valid_q && !start_i;
      r2_good_q   <= !r1_uncorr_q && crc_match;
      r2_uncorr_q <= r1_uncorr_q;
      r2_corr_q   <= r1_corr_q;
    end
  end

  // tunnel header decode, ahead of the delivery decision
  always_ff @(posedge clk_i) begin
    r2_ctrl_q <= r1_payload_q.ctrl;
    r2_slots_q <= r1_slots;
    r2_header_q <= r1_tunnel;
    r2_void_q   <= r1_void;
    r2_empty_q  <= r1_empty;
    r2_cut_q    <= r1_empty && r1_other;
    r2_renew_q  <= r1_tunnel && !r1_void && !r1_empty && r1_other;
    r2_count_q <= r1_word[LastLo+:SeqW] - r1_word[GoodLo+:SeqW];
    r2_first_q <= r1_word[GoodLo+:SeqW] + SeqOne;
  end

  // ===========================================================================
  // Stage 3: delivery and NAK
  // ===========================================================================

  logic good;
  logic bad;
  logic deliver;
  logic in_tunnel;
  logic in_tunnel_q;
  logic forward;
  logic void_take;
  logic cut_take;
  seq_t tunnel_first;
  logic item_take;
  logic header;
  logic tunnel_take;
  logic nested_header;
  logic local_direct;
  logic local_tunnel;
  logic count_up;
  seq_t count_seq;
  seq_t sink_left_q, sink_left_d;
  seq_t sink_seq_q, sink_seq_d;
  logic nak_send;
  seq_t exp_q;
  seq_t last_good_q;
  logic nak_armed_q;
  logic [LimitW-1:0] undec_q, undec_d;
  logic undec_hit;

  assign good          = run_i && r2_valid_q && r2_good_q;
  assign bad           = run_i && r2_valid_q && !r2_good_q;
  assign deliver       = good && !freeze_i && r2_ctrl_q.seqd && (r2_ctrl_q.seq == exp_q);

  // Tunnel sink. A tunnel header in the in-order stream announces that the
  // next sink_left flits belong to the other plane, numbered from sink_seq.
  // Header and flits are withheld from this plane's delivery.
  assign in_tunnel     = in_tunnel_q;
  assign forward       = deliver && in_tunnel && !r2_void_q && !r2_cut_q && !r2_renew_q;
  // A void item stands for a copy already delivered on its own plane. It is
  // counted as the next item and not passed on.
  assign void_take     = deliver && in_tunnel && r2_void_q;
  // An empty item of the tunneled plane among its items is a held item that
  // the carrier sent again after its own tunnel had started. It is counted,
  // not passed on, and ends the count, because every held item left goes
  // the same way and the flits after them are this plane's own. A copy is
  // never such a header, because a tunnel source sends a header of its own
  // plane read from its replay RAM as an empty item of the other plane.
  assign cut_take      = deliver && in_tunnel && r2_cut_q;
  assign item_take     = forward || void_take || cut_take;
  // Any other header of the tunneled plane among its items starts a new
  // tunnel. The carrier takes it only once every item it carried of the
  // last tunnel is acknowledged, so the rest of the count are items of an
  // abandoned tunnel that it never carried, and the new count replaces it.
  assign header        = deliver && (!in_tunnel || r2_renew_q) && r2_header_q;
  assign local_direct  = deliver && !in_tunnel && !r2_header_q;

  // A tunneled flit of this plane counts only as the next expected one. One
  // that is itself a tunnel header, and the flits it announces, belong to the
  // other plane, which has replayed them directly since, so they are counted
  // and dropped. Inside such a nested run every tunneled flit is one item of
  // it, whatever it holds, since a copy may itself be a header of either
  // plane. Only the run's own length or the end of the enclosing tunnel ends
  // it. The run keeps the other plane's numbers of its items, so a part of it
  // that this plane later sends again on its own link is forwarded by number.
  assign tunnel_take   = tunnel_rx_valid_i && !deliver && (tunnel_rx_seq_i == exp_q);
  assign nested_header = tunnel_take && !in_tunnel && tunnel_rx_header_i;
  assign tunnel_first  = seq_t'(WideW'(tunnel_rx_slots_i) >> GoodLo) + SeqOne;
  assign local_tunnel  = tunnel_take && !in_tunnel && !tunnel_rx_header_i;
  assign count_up      = deliver || tunnel_take;
  assign count_seq     = deliver ? r2_ctrl_q.seq : tunnel_rx_seq_i;

  always_comb begin
    sink_left_d = sink_left_q;
    sink_seq_d  = sink_seq_q;
    if (header) begin
      sink_left_d = r2_count_q;
      sink_seq_d  = r2_first_q;
    end else if (cut_take) begin
      sink_left_d = '0;
    end else if (item_take) begin
      sink_left_d = sink_left_q - SeqOne;
      sink_seq_d  = sink_seq_q + SeqOne;
    end else if (nested_header) begin
      sink_left_d = tunnel_rx_count_i;
      sink_seq_d  = tunnel_first;
    end else if (tunnel_take && in_tunnel) begin
      sink_left_d = sink_left_q - SeqOne;
      sink_seq_d  = sink_seq_q + SeqOne;
    end
    if (tunnel_rx_end_i) begin
      sink_left_d = '0;
    end
  end

  // one NAK per error episode, re-armed by the next in-order delivery
  assign nak_send = bad && nak_armed_q;

  // undecodable run, saturating
  assign undec_hit = run_i && r2_valid_q && r2_uncorr_q
                     && ((undec_q == '1) || (undec_q + 1'b1 >= cfg_undec_limit_i));

  always_comb begin
    undec_d = undec_q;
    if (r2_valid_q) begin
      undec_d = r2_uncorr_q ? ((undec_q == '1) ? undec_q : undec_q + 1'b1) : '0;
    end
    if (start_i) begin
      undec_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_q       <= '0;
      last_good_q <= '1;
      nak_armed_q <= 1'b1;
      undec_q     <= '0;
      sink_left_q <= '0;
      in_tunnel_q <= 1'b0;
      sink_seq_q  <= '0;
    end else if (clear) begin
      exp_q       <= '0;
      last_good_q <= '1;
      nak_armed_q <= 1'b1;
      undec_q     <= '0;
      sink_left_q <= '0;
      in_tunnel_q <= 1'b0;
      sink_seq_q  <= '0;
    end else begin
      // A resumed start arms the NAK and ends the undecodable run. It
      // delivers nothing from the wire, because the link is not yet
      // running, but a tunneled flit of this plane is taken and counted in
      // that cycle as in any other.
      undec_q     <= undec_d;
      sink_left_q <= sink_left_d;
      in_tunnel_q <= (sink_left_d != '0);
      sink_seq_q  <= sink_seq_d;
      if (count_up) begin
        exp_q       <= exp_q + SeqOne;
        last_good_q <= count_seq;
      end
      if (deliver || start_i) begin
        nak_armed_q <= 1'b1;
      end else if (nak_send) begin
        nak_armed_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic                 dlv_valid_q;
  logic [    SlotW-1:0] dlv_slots_q;
  seq_t                 dlv_seq_q;
  logic                 lc_valid_q;
  logic [LaneCodeW-1:0] lc_q;
  logic                 ack_valid_q;
  seq_t                 ack_seq_q;
  logic                 nak_rcvd_q;
  logic                 nak_send_q;
  logic                 undec_limit_q;
  logic                 corrected_q;
  logic                 wire_valid_q;
  logic                 sink_last;
  logic                 header_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dlv_valid_q   <= 1'b0;
      dlv_seq_q     <= '0;
      lc_valid_q    <= 1'b0;
      lc_q          <= '0;
      ack_valid_q   <= 1'b0;
      ack_seq_q     <= '0;
      nak_rcvd_q    <= 1'b0;
      nak_send_q    <= 1'b0;
      undec_limit_q <= 1'b0;
      corrected_q   <= 1'b0;
      wire_valid_q  <= 1'b0;
    end else begin
      wire_valid_q  <= deliver && !start_i;
      dlv_valid_q   <= (local_direct || local_tunnel) && !clear;
      lc_valid_q    <= good && !start_i;
      ack_valid_q   <= good && !start_i;
      nak_rcvd_q    <= good && !start_i && r2_ctrl_q.nak;
      nak_send_q    <= nak_send && !start_i;
      undec_limit_q <= undec_hit && !start_i;
      corrected_q   <= good && r2_corr_q && !start_i;
      if (count_up) begin
        dlv_seq_q <= count_seq;
      end
      if (good) begin
        lc_q      <= r2_ctrl_q.lane_code;
        ack_seq_q <= r2_ctrl_q.ack;
      end
    end
  end

  // A plane that trains while the peer's tunnel of it is still arriving
  // can meet a tunneled flit and a wire delivery in one cycle. The wire flit
  // wins, and the tunneled one is dropped, because it is either the same
  // flit or one that the wire delivers later. The select is decided from
  // registers through the 8-bit compares of both planes.
  always_ff @(posedge clk_i) begin
    if (deliver) begin
      dlv_slots_q <= r2_slots_q;
    end else if (tunnel_rx_valid_i) begin
      dlv_slots_q <= tunnel_rx_slots_i;
    end
  end

  // an empty item outside a count is no tunnel start
  assign header_end      = header && !r2_empty_q;

  // A forwarded flit leaves from the decision stage, its slots on
  // dlv_slots_o in the same cycle, so the other plane delivers the copy a
  // cycle before this plane can deliver the flit that followed it. A copy
  // taken a cycle later would meet that flit in the same stream. The output
  // holds no delivery of this plane while the tunnel count is open, so the
  // slot select comes straight from a register.
  // Every tunnel header taken ends the other plane's count of items that
  // this plane's carrier held, as the end of a tunnel does. An empty item
  // outside a count is a held item that the carrier sends again on its own
  // link, not the start of a tunnel, and the other plane may still be
  // carrying the rest of this plane's tunnel, so it ends nothing there.
  assign sink_last       = (item_take && sink_left_q == SeqOne) || cut_take || header_end;
  assign dlv_slots_o     = in_tunnel_q ? r2_slots_q : dlv_slots_q;
  assign sink_valid_o    = forward && !start_i;
  assign sink_seq_o      = sink_seq_q;
  assign sink_header_o   = r2_header_q;
  assign sink_count_o    = r2_count_q;
  assign sink_end_o      = sink_last && !start_i;

  assign dlv_valid_o     = dlv_valid_q;
  assign dlv_wire_o      = wire_valid_q;
  assign dlv_seq_o       = dlv_seq_q;
  assign exp_seq_o       = exp_q;
  assign last_good_o     = last_good_q;
  assign lc_rx_valid_o   = lc_valid_q;
  assign lc_rx_o         = lc_q;
  assign ack_valid_o     = ack_valid_q;
  assign ack_seq_o       = ack_seq_q;
  assign nak_rcvd_o      = nak_rcvd_q;
  assign nak_send_o      = nak_send_q;
  assign undec_limit_o   = undec_limit_q;
  assign cnt_rx_flit_o   = dlv_valid_q;
  assign cnt_nak_o       = nak_send_q;
  assign cnt_corrected_o = corrected_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT(llr_rx_crc_aligned, r1_valid_q |-> crc_valid, clk_i, rst_ni)
  // a delivery off the wire passed its checks, any other came through the tunnel
  `THC_ASSERT(llr_rx_deliver_good, dlv_wire_o |-> $past(r2_good_q), clk_i, rst_ni)
  `THC_ASSERT(llr_rx_deliver_source, dlv_valid_o |-> dlv_wire_o || $past(tunnel_rx_valid_i), clk_i,
              rst_ni)
  `THC_ASSERT(llr_rx_in_order, dlv_valid_o |-> (dlv_seq_o == last_good_o), clk_i, rst_ni)
  `THC_ASSERT(llr_rx_corr_excl, rx_valid_i |-> !(rx_corrected_i && rx_uncorrectable_i), clk_i,
              rst_ni)
  `THC_ASSERT(llr_rx_one_nak, nak_send_o |-> !nak_armed_q, clk_i, rst_ni)
  `THC_ASSERT(llr_rx_dlv_known, dlv_valid_o |-> !$isunknown(dlv_slots_o), clk_i, rst_ni)
  // a wire delivery beside a tunneled flit passes the wire flit's slots
  `THC_ASSERT(llr_rx_wire_first, $past(deliver) |-> dlv_slots_q == $past(r2_slots_q), clk_i, rst_ni)
  `THC_ASSERT(llr_rx_frozen_count,
              freeze_i && !tunnel_rx_valid_i && !start_i && !clear_i |=> $stable(last_good_o),
              clk_i, rst_ni)
  // a link starts stopped, so a start delivers nothing from the wire
  `THC_ASSERT(llr_rx_start_stopped, start_i |-> !run_i, clk_i, rst_ni)
  // a tunneled flit of this plane is counted in every cycle but a clear
  `THC_ASSERT(llr_rx_tunnel_counted,
              tunnel_take && !clear |=> last_good_o == $past(tunnel_rx_seq_i), clk_i, rst_ni)
  `THC_ASSERT(llr_rx_sink_not_local, in_tunnel_q |-> !dlv_valid_o, clk_i, rst_ni)
  `THC_ASSERT(llr_rx_tunnel_flag, in_tunnel_q == (sink_left_q != '0), clk_i, rst_ni)
  // a void item comes only inside a tunnel and is never passed on
  `THC_ASSERT(llr_rx_void_in_tunnel, deliver && r2_void_q |-> in_tunnel, clk_i, rst_ni)
  `THC_ASSERT(llr_rx_void_kept, sink_valid_o |-> !r2_void_q, clk_i, rst_ni)
  // an empty item outside a count starts none and ends none on the other plane
  `THC_ASSERT(llr_rx_empty_alone, header && r2_empty_q && !clear |=> !in_tunnel_q && !$past
                                  (sink_end_o), clk_i, rst_ni)
  // a new tunnel header replaces the count it meets
  `THC_ASSERT(
      llr_rx_renew_counts,
      deliver && in_tunnel && r2_renew_q && !tunnel_rx_end_i && !clear |=> sink_left_q == $past
      (r2_count_q), clk_i, rst_ni)
  // a held item sent again ends the count it meets
  `THC_ASSERT(llr_rx_cut_ends, cut_take && !clear |=> !in_tunnel_q, clk_i, rst_ni)
  // every tunneled flit inside a nested run is one item of it
  `THC_ASSERT(llr_rx_nested_counted,
              tunnel_take && in_tunnel && !tunnel_rx_end_i && !clear |=> sink_left_q == $past
              (sink_left_q) - SeqOne, clk_i, rst_ni)

endmodule
