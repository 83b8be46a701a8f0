// =============================================================================
// thc_llr.sv : link-level retry for one plane
// =============================================================================

`include "thc_assert.svh"

module thc_llr
  import thc_pkg::*;
#(
    parameter int unsigned Plane = 0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         tx_valid_i,
    input  slots_t                       tx_slots_i,
    output logic                         tx_ready_o,
    output logic                         tx_valid_o,
    output payload_t                     tx_payload_o,
    input  logic                         tx_ready_i,
    input  logic         [LaneCodeW-1:0] lc_tx_i,
    input  logic                         rx_valid_i,
    input  payload_t                     rx_payload_i,
    input  logic                         rx_corrected_i,
    input  logic                         rx_uncorrectable_i,
    output logic                         dlv_valid_o,
    output logic                         dlv_wire_o,
    output slots_t                       dlv_slots_o,
    output seq_t                         dlv_seq_o,
    output seq_t                         exp_seq_o,
    output logic                         lc_rx_valid_o,
    output logic         [LaneCodeW-1:0] lc_rx_o,
    input  logic                         up_i,
    input  logic                         resume_i,
    // peer lost, low when left open
    input  logic                         clear_i = 1'b0,
    input  seq_t                         peer_last_good_i,
    output logic                         link_down_o,
    output down_cause_e                  down_cause_o,
    output logic                         retrain_o,
    output seq_t                         last_good_o,
    input  logic         [         15:0] cfg_ack_timeout_i,
    input  logic         [          7:0] cfg_replay_limit_i,
    input  logic         [          7:0] cfg_undec_limit_i,
    output logic                         cnt_tx_flit_o,
    output logic                         cnt_rx_flit_o,
    output logic                         cnt_replay_o,
    output logic                         cnt_nak_o,
    output logic                         cnt_corrected_o,
    output logic                         idle_o,
    // handoff, inactive when left open on a unit without a second plane
    input  logic                         freeze_i = 1'b0,
    input  logic                         park_i = 1'b0,
    input  logic                         tunnel_valid_i = 1'b0,
    input  seq_t                         tunnel_from_i = '0,
    output logic                         tunnel_done_o,
    output seq_t                         tunnel_high_o,
    output logic                         tunnel_out_valid_o,
    output slots_t                       tunnel_out_slots_o,
    input  logic                         tunnel_out_ready_i = 1'b0,
    input  logic                         tunnel_in_hold_i = 1'b0,
    input  logic                         tunnel_in_valid_i = 1'b0,
    input  slots_t                       tunnel_in_slots_i = '0,
    output logic                         tunnel_in_ready_o,
    output logic                         tunnel_in_open_o,
    input  logic                         tunnel_out_open_i = 1'b0,
    output tunnel_flit_t                 sink_o,
    input  tunnel_flit_t                 tunnel_rx_i = '0
);

  thc_llr_core #(
      .SeqW          (SeqW),
      .SlotW         (SlotBits),
      .ReplayDepth   (ReplayDepth),
      .MaxOutstanding(MaxOutstanding),
      .TimerW        (16),
      .LimitW        (8),
      .LaneCodeW     (LaneCodeW),
      .CrcChunks     (14),
      .Plane         (Plane)
  ) u_core (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tx_valid_i        (tx_valid_i),
      .tx_slots_i        (tx_slots_i),
      .tx_ready_o        (tx_ready_o),
      .tx_valid_o        (tx_valid_o),
      .tx_payload_o      (tx_payload_o),
      .tx_ready_i        (tx_ready_i),
      .lc_tx_i           (lc_tx_i),
      .rx_valid_i        (rx_valid_i),
      .rx_payload_i      (rx_payload_i),
      .rx_corrected_i    (rx_corrected_i),
      .rx_uncorrectable_i(rx_uncorrectable_i),
      .dlv_valid_o       (dlv_valid_o),
      .dlv_wire_o        (dlv_wire_o),
      .dlv_slots_o       (dlv_slots_o),
      .dlv_seq_o         (dlv_seq_o),
      .exp_seq_o         (exp_seq_o),
      .lc_rx_valid_o     (lc_rx_valid_o),
      .lc_rx_o           (lc_rx_o),
      .up_i              (up_i),
      .resume_i          (resume_i),
      .clear_i           (clear_i),
      .peer_last_good_i  (peer_last_good_i),
      .link_down_o       (link_down_o),
      .down_cause_o      (down_cause_o),
      .retrain_o         (retrain_o),
      .last_good_o       (last_good_o),
      .cfg_ack_timeout_i (cfg_ack_timeout_i),
      .cfg_replay_limit_i(cfg_replay_limit_i),
      .cfg_undec_limit_i (cfg_undec_limit_i),
      .cnt_tx_flit_o     (cnt_tx_flit_o),
      .cnt_rx_flit_o     (cnt_rx_flit_o),
      .cnt_replay_o      (cnt_replay_o),
      .cnt_nak_o         (cnt_nak_o),
      .cnt_corrected_o   (cnt_corrected_o),
      .idle_o            (idle_o),
      .freeze_i          (freeze_i),
      .park_i            (park_i),
      .tunnel_valid_i    (tunnel_valid_i),
      .tunnel_from_i     (tunnel_from_i),
      .tunnel_done_o     (tunnel_done_o),
      .tunnel_high_o     (tunnel_high_o),
      .tunnel_out_valid_o(tunnel_out_valid_o),
      .tunnel_out_slots_o(tunnel_out_slots_o),
      .tunnel_out_ready_i(tunnel_out_ready_i),
      .tunnel_in_hold_i  (tunnel_in_hold_i),
      .tunnel_in_valid_i (tunnel_in_valid_i),
      .tunnel_in_slots_i (tunnel_in_slots_i),
      .tunnel_in_ready_o (tunnel_in_ready_o),
      .tunnel_in_open_o  (tunnel_in_open_o),
      .tunnel_out_open_i (tunnel_out_open_i),
      .tunnel_cover_o    (sink_o.covered),
      .tunnel_in_cover_i (tunnel_rx_i.covered),
      .sink_valid_o      (sink_o.valid),
      .sink_seq_o        (sink_o.seq),
      .sink_header_o     (sink_o.header),
      .sink_count_o      (sink_o.count),
      .sink_end_o        (sink_o.last),
      .tunnel_rx_valid_i (tunnel_rx_i.valid),
      .tunnel_rx_slots_i (tunnel_rx_i.slots),
      .tunnel_rx_seq_i   (tunnel_rx_i.seq),
      .tunnel_rx_header_i(tunnel_rx_i.header),
      .tunnel_rx_count_i (tunnel_rx_i.count),
      .tunnel_rx_end_i   (tunnel_rx_i.last)
  );

  // a forwarded flit leaves in the delivery register
  assign sink_o.slots = dlv_slots_o;

  `THC_ASSERT_INIT(llr_plane_index, Plane < NumPlanes)
  `THC_ASSERT_INIT(llr_ctrl_width, $bits(ctrl_t) == 2 * SeqW + 2 + LaneCodeW)
  `THC_ASSERT_KNOWN(llr_ready_known, tx_ready_o, clk_i, rst_ni)
  `THC_ASSERT(llr_hold_keeps_flit, !tx_ready_i && up_i |=> $stable(tx_payload_o), clk_i, rst_ni)

endmodule
