// =============================================================================
// thc_llr_core.sv : sized link retry core with link-down control
// =============================================================================

`include "thc_assert.svh"

module thc_llr_core #(
    parameter  int unsigned SeqW           = 8,
    parameter  int unsigned SlotW          = 952,
    parameter  int unsigned ReplayDepth    = 256,
    parameter  int unsigned MaxOutstanding = 255,
    parameter  int unsigned TimerW         = 16,
    parameter  int unsigned LimitW         = 8,
    parameter  int unsigned LaneCodeW      = 6,
    parameter  int unsigned CrcChunks      = 14,
    parameter  int unsigned Plane          = 0,
    localparam int unsigned CtrlW          = 2 * SeqW + 2 + LaneCodeW,
    localparam int unsigned PayloadW       = SlotW + 32 + CtrlW
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 tx_valid_i,
    input  logic                 [    SlotW-1:0] tx_slots_i,
    output logic                                 tx_ready_o,
    output logic                                 tx_valid_o,
    output logic                 [ PayloadW-1:0] tx_payload_o,
    input  logic                                 tx_ready_i,
    input  logic                 [LaneCodeW-1:0] lc_tx_i,
    input  logic                                 rx_valid_i,
    input  logic                 [ PayloadW-1:0] rx_payload_i,
    input  logic                                 rx_corrected_i,
    input  logic                                 rx_uncorrectable_i,
    output logic                                 dlv_valid_o,
    output logic                                 dlv_wire_o,
    output logic                 [    SlotW-1:0] dlv_slots_o,
    output logic                 [     SeqW-1:0] dlv_seq_o,
    output logic                 [     SeqW-1:0] exp_seq_o,
    output logic                                 lc_rx_valid_o,
    output logic                 [LaneCodeW-1:0] lc_rx_o,
    input  logic                                 up_i,
    input  logic                                 resume_i,
    input  logic                                 clear_i = 1'b0,
    input  logic                 [     SeqW-1:0] peer_last_good_i,
    output logic                                 link_down_o,
    output thc_pkg::down_cause_e                 down_cause_o,
    output logic                                 retrain_o,
    output logic                 [     SeqW-1:0] last_good_o,
    input  logic                 [   TimerW-1:0] cfg_ack_timeout_i,
    input  logic                 [   LimitW-1:0] cfg_replay_limit_i,
    input  logic                 [   LimitW-1:0] cfg_undec_limit_i,
    output logic                                 cnt_tx_flit_o,
    output logic                                 cnt_rx_flit_o,
    output logic                                 cnt_replay_o,
    output logic                                 cnt_nak_o,
    output logic                                 cnt_corrected_o,
    output logic                                 idle_o,
    input  logic                                 freeze_i,
    input  logic                                 park_i = 1'b0,
    input  logic                                 tunnel_valid_i,
    input  logic                 [     SeqW-1:0] tunnel_from_i,
    output logic                                 tunnel_done_o,
    output logic                 [     SeqW-1:0] tunnel_high_o,
    output logic                                 tunnel_out_valid_o,
    output logic                 [    SlotW-1:0] tunnel_out_slots_o,
    input  logic                                 tunnel_out_ready_i,
    input  logic                                 tunnel_in_hold_i,
    input  logic                                 tunnel_in_valid_i,
    input  logic                 [    SlotW-1:0] tunnel_in_slots_i,
    output logic                                 tunnel_in_ready_o,
    output logic                                 tunnel_in_open_o,
    input  logic                                 tunnel_out_open_i = 1'b0,
    output logic                 [     SeqW-1:0] tunnel_cover_o,
    input  logic                 [     SeqW-1:0] tunnel_in_cover_i = '0,
    output logic                                 sink_valid_o,
    output logic                 [     SeqW-1:0] sink_seq_o,
    output logic                                 sink_header_o,
    output logic                 [     SeqW-1:0] sink_count_o,
    output logic                                 sink_end_o,
    input  logic                                 tunnel_rx_valid_i,
    input  logic                 [    SlotW-1:0] tunnel_rx_slots_i,
    input  logic                 [     SeqW-1:0] tunnel_rx_seq_i,
    input  logic                                 tunnel_rx_header_i,
    input  logic                 [     SeqW-1:0] tunnel_rx_count_i,
    input  logic                                 tunnel_rx_end_i
);

  // ===========================================================================
  // Link state
  // ===========================================================================

  logic up_q;
  logic active_q;
  logic start_link;
  logic replay_limit;
  logic undec_limit;
  logic down_event;
  logic retrain_event;
  logic link_down_q;
  logic retrain_q;
  thc_pkg::down_cause_e down_cause_q;
  thc_pkg::down_cause_e down_cause_d;

  assign start_link    = up_i && !up_q;
  assign retrain_event = active_q && up_i && (replay_limit || undec_limit);
  assign down_event    = active_q && (!up_i || replay_limit || undec_limit);

  always_comb begin
    if (!up_i) begin
      down_cause_d = thc_pkg::DOWN_TRAINING;
    end else if (replay_limit) begin
      down_cause_d = thc_pkg::DOWN_REPLAY;
    end else begin
      down_cause_d = thc_pkg::DOWN_UNDECODABLE;
    end
  end

  // a link that went down stays stopped until training drops and returns
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q         <= 1'b0;
      active_q     <= 1'b0;
      link_down_q  <= 1'b0;
      retrain_q    <= 1'b0;
      down_cause_q <= thc_pkg::DOWN_TRAINING;
    end else begin
      up_q        <= up_i;
      link_down_q <= down_event;
      retrain_q   <= retrain_event;
      if (down_event) begin
        down_cause_q <= down_cause_d;
      end
      if (start_link) begin
        active_q <= 1'b1;
      end else if (down_event) begin
        active_q <= 1'b0;
      end
    end
  end

  assign link_down_o  = link_down_q;
  assign down_cause_o = down_cause_q;
  assign retrain_o    = retrain_q;

  // ===========================================================================
  // Transmitter and receiver
  // ===========================================================================

  logic            ack_valid;
  logic [SeqW-1:0] ack_seq;
  logic            nak_rcvd;
  logic            nak_send;
  logic [SeqW-1:0] last_good;

  thc_llr_tx #(
      .SeqW          (SeqW),
      .SlotW         (SlotW),
      .ReplayDepth   (ReplayDepth),
      .MaxOutstanding(MaxOutstanding),
      .TimerW        (TimerW),
      .LimitW        (LimitW),
      .LaneCodeW     (LaneCodeW),
      .CrcChunks     (CrcChunks),
      .Plane         (Plane)
  ) u_tx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start_link),
      .resume_i          (resume_i),
      .clear_i           (clear_i),
      .peer_last_good_i  (peer_last_good_i),
      .run_i             (active_q),
      .up_i              (up_i),
      .tx_valid_i        (tx_valid_i),
      .tx_slots_i        (tx_slots_i),
      .tx_ready_o        (tx_ready_o),
      .tx_valid_o        (tx_valid_o),
      .tx_payload_o      (tx_payload_o),
      .tx_ready_i        (tx_ready_i),
      .lc_tx_i           (lc_tx_i),
      .ack_valid_i       (ack_valid),
      .ack_seq_i         (ack_seq),
      .nak_i             (nak_rcvd),
      .last_good_i       (last_good),
      .nak_send_i        (nak_send),
      .cfg_ack_timeout_i (cfg_ack_timeout_i),
      .cfg_replay_limit_i(cfg_replay_limit_i),
      .replay_limit_o    (replay_limit),
      .cnt_tx_flit_o     (cnt_tx_flit_o),
      .cnt_replay_o      (cnt_replay_o),
      .idle_o            (idle_o),
      .park_i            (park_i),
      .tunnel_valid_i    (tunnel_valid_i),
      .tunnel_from_i     (tunnel_from_i),
      .tunnel_out_valid_o(tunnel_out_valid_o),
      .tunnel_out_slots_o(tunnel_out_slots_o),
      .tunnel_out_ready_i(tunnel_out_ready_i),
      .tunnel_done_o     (tunnel_done_o),
      .tunnel_high_o     (tunnel_high_o),
      .tunnel_in_hold_i  (tunnel_in_hold_i),
      .tunnel_in_valid_i (tunnel_in_valid_i),
      .tunnel_in_slots_i (tunnel_in_slots_i),
      .tunnel_in_ready_o (tunnel_in_ready_o),
      .tunnel_in_open_o  (tunnel_in_open_o),
      .tunnel_out_open_i (tunnel_out_open_i),
      .tunnel_cover_o    (tunnel_cover_o),
      .tunnel_in_cover_i (tunnel_in_cover_i)
  );

  thc_llr_rx #(
      .SeqW     (SeqW),
      .SlotW    (SlotW),
      .LimitW   (LimitW),
      .LaneCodeW(LaneCodeW),
      .CrcChunks(CrcChunks),
      .Plane    (Plane)
  ) u_rx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start_link),
      .resume_i          (resume_i),
      .clear_i           (clear_i),
      .run_i             (active_q),
      .rx_valid_i        (rx_valid_i),
      .rx_payload_i      (rx_payload_i),
      .rx_corrected_i    (rx_corrected_i),
      .rx_uncorrectable_i(rx_uncorrectable_i),
      .dlv_valid_o       (dlv_valid_o),
      .dlv_wire_o        (dlv_wire_o),
      .dlv_slots_o       (dlv_slots_o),
      .dlv_seq_o         (dlv_seq_o),
      .exp_seq_o         (exp_seq_o),
      .last_good_o       (last_good),
      .lc_rx_valid_o     (lc_rx_valid_o),
      .lc_rx_o           (lc_rx_o),
      .ack_valid_o       (ack_valid),
      .ack_seq_o         (ack_seq),
      .nak_rcvd_o        (nak_rcvd),
      .nak_send_o        (nak_send),
      .cfg_undec_limit_i (cfg_undec_limit_i),
      .undec_limit_o     (undec_limit),
      .cnt_rx_flit_o     (cnt_rx_flit_o),
      .cnt_nak_o         (cnt_nak_o),
      .cnt_corrected_o   (cnt_corrected_o),
      .freeze_i          (freeze_i),
      .sink_valid_o      (sink_valid_o),
      .sink_seq_o        (sink_seq_o),
      .sink_header_o     (sink_header_o),
      .sink_count_o      (sink_count_o),
      .sink_end_o        (sink_end_o),
      .tunnel_rx_valid_i (tunnel_rx_valid_i),
      .tunnel_rx_slots_i (tunnel_rx_slots_i),
      .tunnel_rx_seq_i   (tunnel_rx_seq_i),
      .tunnel_rx_header_i(tunnel_rx_header_i),
      .tunnel_rx_count_i (tunnel_rx_count_i),
      .tunnel_rx_end_i   (tunnel_rx_end_i)
  );

  assign last_good_o = last_good;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // a down link only parks the flit offered to it
  `THC_ASSERT(llr_no_accept_when_down,
              tx_ready_o && !(active_q && up_i) |-> park_i && !active_q && tx_valid_i, clk_i,
              rst_ni)
  // pack offers nothing more to a down link once it has parked
  `THC_ASSERT(llr_park_last, tx_ready_o && !active_q |=> !tx_valid_i || active_q, clk_i, rst_ni)
  `THC_ASSERT(llr_no_delivery_when_down, dlv_wire_o |-> $past(active_q), clk_i, rst_ni)
  `THC_ASSERT(llr_retrain_is_down, retrain_o |-> link_down_o, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(llr_link_down_known, link_down_o, clk_i, rst_ni)
  `THC_ASSERT(llr_resume_stable, $rose(up_i) |-> $stable(resume_i), clk_i, rst_ni)
  // link retry is cleared only while the link is stopped and not starting
  `THC_ASSERT(llr_clear_stopped, clear_i |-> !up_i && !active_q, clk_i, rst_ni)

endmodule
