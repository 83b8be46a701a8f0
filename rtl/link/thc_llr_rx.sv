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
    localparam int unsigned CtrlW     = 2 * SeqW + 2 + LaneCodeW,
    localparam int unsigned CrcW      = 32,
    localparam int unsigned PayloadW  = SlotW + CrcW + CtrlW
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  logic                 resume_i,
    input  logic                 run_i,
    input  logic                 rx_valid_i,
    input  logic [ PayloadW-1:0] rx_payload_i,
    input  logic                 rx_corrected_i,
    input  logic                 rx_uncorrectable_i,
    output logic                 dlv_valid_o,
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
    output logic                 cnt_corrected_o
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

  // flits before and in the cycle of the link start are never used
  logic clear;

  assign clear = start_i && !resume_i;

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

  always_ff @(posedge clk_i) begin
    r2_ctrl_q  <= r1_payload_q.ctrl;
    r2_slots_q <= r1_payload_q.slots;
  end

  // ===========================================================================
  // Stage 3: delivery and NAK
  // ===========================================================================

  logic good;
  logic bad;
  logic deliver;
  logic nak_send;
  seq_t exp_q;
  seq_t last_good_q;
  logic nak_armed_q;
  logic [LimitW-1:0] undec_q, undec_d;
  logic undec_hit;

  assign good = run_i && r2_valid_q && r2_good_q;
  assign bad = run_i && r2_valid_q && !r2_good_q;
  assign deliver = good && r2_ctrl_q.seqd && (r2_ctrl_q.seq == exp_q);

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
    end else if (clear) begin
      exp_q       <= '0;
      last_good_q <= '1;
      nak_armed_q <= 1'b1;
      undec_q     <= '0;
    end else if (start_i) begin
      nak_armed_q <= 1'b1;
      undec_q     <= '0;
    end else begin
      undec_q <= undec_d;
      if (deliver) begin
        exp_q       <= exp_q + SeqOne;
        last_good_q <= r2_ctrl_q.seq;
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
    end else begin
      dlv_valid_q   <= deliver && !start_i;
      lc_valid_q    <= good && !start_i;
      ack_valid_q   <= good && !start_i;
      nak_rcvd_q    <= good && !start_i && r2_ctrl_q.nak;
      nak_send_q    <= nak_send && !start_i;
      undec_limit_q <= undec_hit && !start_i;
      corrected_q   <= good && r2_corr_q && !start_i;
      if (deliver) begin
        dlv_seq_q <= r2_ctrl_q.seq;
      end
      if (good) begin
        lc_q      <= r2_ctrl_q.lane_code;
        ack_seq_q <= r2_ctrl_q.ack;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (deliver) begin
      dlv_slots_q <= r2_slots_q;
    end
  end

  assign dlv_valid_o     = dlv_valid_q;
  assign dlv_slots_o     = dlv_slots_q;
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
  `THC_ASSERT(llr_rx_deliver_good, dlv_valid_o |-> $past(r2_good_q), clk_i, rst_ni)
  `THC_ASSERT(llr_rx_in_order, dlv_valid_o |-> (dlv_seq_o == last_good_o), clk_i, rst_ni)
  `THC_ASSERT(llr_rx_corr_excl, rx_valid_i |-> !(rx_corrected_i && rx_uncorrectable_i), clk_i,
              rst_ni)
  `THC_ASSERT(llr_rx_one_nak, nak_send_o |-> !nak_armed_q, clk_i, rst_ni)
  `THC_ASSERT(llr_rx_dlv_known, dlv_valid_o |-> !$isunknown(dlv_slots_o), clk_i, rst_ni)

endmodule
