// =============================================================================
// thc_llr_formal.sv : two retry cores over abstract lossy channels
// =============================================================================

module thc_llr_formal #(
    parameter  int unsigned SeqW           = 3,
    parameter  int unsigned TagW           = 3,
    parameter  int unsigned ReplayDepth    = 4,
    parameter  int unsigned MaxOutstanding = 4,
    parameter  int unsigned TimerW         = 4,
    parameter  int unsigned LimitW         = 3,
    parameter  int unsigned LaneCodeW      = 1,
    localparam int unsigned CtrlW          = 2 * SeqW + 2 + LaneCodeW,
    localparam int unsigned PayloadW       = TagW + 32 + CtrlW
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 a_offer_i,
    input logic                 b_offer_i,
    input logic                 a_hold_i,
    input logic                 b_hold_i,
    input logic                 ab_drop_i,
    input logic                 ab_bad_i,
    input logic [ PayloadW-1:0] ab_garbage_i,
    input logic                 ba_drop_i,
    input logic                 ba_bad_i,
    input logic [ PayloadW-1:0] ba_garbage_i,
    input logic [LaneCodeW-1:0] a_lc_i,
    input logic [LaneCodeW-1:0] b_lc_i,
    input logic                 a_corr_i,
    input logic                 b_corr_i,
    input logic                 drop_up_i
);

  localparam logic [TimerW-1:0] AckTimeout = TimerW'(6);
  localparam logic [LimitW-1:0] ReplayLimit = LimitW'(3);
  localparam logic [LimitW-1:0] UndecLimit = LimitW'(3);

  // ===========================================================================
  // Sources and checkers
  // ===========================================================================

  logic            a_ready;
  logic            b_ready;
  logic [TagW-1:0] a_tag;
  logic [TagW-1:0] b_tag;
  logic            a_dlv_valid;
  logic            a_replay;
  logic            b_dlv_valid;
  logic [TagW-1:0] a_dlv_tag;
  logic [TagW-1:0] b_dlv_tag;

  thc_llr_order_check #(
      .TagW      (TagW),
      .MaxPending(MaxOutstanding)
  ) u_check_ab (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .restart_i    (1'b0),
      .accept_i     (a_offer_i && a_ready),
      .deliver_i    (b_dlv_valid),
      .deliver_tag_i(b_dlv_tag),
      .tag_o        (a_tag)
  );

  thc_llr_order_check #(
      .TagW      (TagW),
      .MaxPending(MaxOutstanding)
  ) u_check_ba (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .restart_i    (1'b0),
      .accept_i     (b_offer_i && b_ready),
      .deliver_i    (a_dlv_valid),
      .deliver_tag_i(a_dlv_tag),
      .tag_o        (b_tag)
  );

  // ===========================================================================
  // Abstract channels
  // ===========================================================================

  // A flit is delivered intact, dropped, or replaced by anything at all and
  // flagged, which stands for a failed code or CRC check. The lane unit takes
  // the output flit only in cycles without a hold, and holds come at random.
  logic                a_tx_valid;
  logic                b_tx_valid;
  logic [PayloadW-1:0] a_tx_payload;
  logic [PayloadW-1:0] b_tx_payload;
  logic                ab_valid;
  logic                ba_valid;
  logic [PayloadW-1:0] ab_payload;
  logic [PayloadW-1:0] ba_payload;

  assign ab_valid   = a_tx_valid && !a_hold_i && !ab_drop_i;
  assign ab_payload = ab_bad_i ? ab_garbage_i : a_tx_payload;
  assign ba_valid   = b_tx_valid && !b_hold_i && !ba_drop_i;
  assign ba_payload = ba_bad_i ? ba_garbage_i : b_tx_payload;

  // ===========================================================================
  // Retry cores
  // ===========================================================================

  // Training can drop the plane in any cycle and bring it back in the next.
  // The first link starts empty, and every later one resumes with both sides
  // kept, taking the peer's last good sequence number as training would.
  logic            up;
  logic            up_q;
  logic            kept;
  logic [SeqW-1:0] a_last_good;
  logic [SeqW-1:0] b_last_good;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up   <= 1'b0;
      up_q <= 1'b0;
      kept <= 1'b0;
    end else begin
      up   <= !drop_up_i;
      up_q <= up;
      if (up) begin
        kept <= 1'b1;
      end
    end
  end

  thc_llr_core #(
      .SeqW          (SeqW),
      .SlotW         (TagW),
      .ReplayDepth   (ReplayDepth),
      .MaxOutstanding(MaxOutstanding),
      .TimerW        (TimerW),
      .LimitW        (LimitW),
      .LaneCodeW     (LaneCodeW),
      .CrcChunks     (1)
  ) u_a (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tx_valid_i        (a_offer_i),
      .tx_slots_i        (a_tag),
      .tx_ready_o        (a_ready),
      .tx_valid_o        (a_tx_valid),
      .tx_payload_o      (a_tx_payload),
      .tx_ready_i        (!a_hold_i),
      .lc_tx_i           (a_lc_i),
      .rx_valid_i        (ba_valid),
      .rx_payload_i      (ba_payload),
      .rx_corrected_i    (a_corr_i && !ba_bad_i),
      .rx_uncorrectable_i(ba_bad_i),
      .dlv_valid_o       (a_dlv_valid),
      .dlv_wire_o        (),
      .dlv_slots_o       (a_dlv_tag),
      .dlv_seq_o         (),
      .exp_seq_o         (),
      .lc_rx_valid_o     (),
      .lc_rx_o           (),
      .up_i              (up),
      .resume_i          (kept),
      .peer_last_good_i  (b_last_good),
      .link_down_o       (),
      .down_cause_o      (),
      .retrain_o         (),
      .last_good_o       (a_last_good),
      .cfg_ack_timeout_i (AckTimeout),
      .cfg_replay_limit_i(ReplayLimit),
      .cfg_undec_limit_i (UndecLimit),
      .cnt_tx_flit_o     (),
      .cnt_rx_flit_o     (),
      .cnt_replay_o      (a_replay),
      .cnt_nak_o         (),
      .cnt_corrected_o   (),
      .idle_o            (),
      .freeze_i          (1'b0),
      .tunnel_valid_i    (1'b0),
      .tunnel_from_i     ('0),
      .tunnel_done_o     (),
      .tunnel_high_o     (),
      .tunnel_out_valid_o(),
      .tunnel_out_slots_o(),
      .tunnel_out_ready_i(1'b0),
      .tunnel_in_hold_i  (1'b0),
      .tunnel_in_valid_i (1'b0),
      .tunnel_in_slots_i ('0),
      .tunnel_in_ready_o (),
      .sink_valid_o      (),
      .sink_seq_o        (),
      .sink_header_o     (),
      .sink_count_o      (),
      .sink_end_o        (),
      .tunnel_rx_valid_i (1'b0),
      .tunnel_rx_slots_i ('0),
      .tunnel_rx_seq_i   ('0),
      .tunnel_rx_header_i(1'b0),
      .tunnel_rx_count_i ('0),
      .tunnel_rx_end_i   (1'b0)
  );

  thc_llr_core #(
      .SeqW          (SeqW),
      .SlotW         (TagW),
      .ReplayDepth   (ReplayDepth),
      .MaxOutstanding(MaxOutstanding),
      .TimerW        (TimerW),
      .LimitW        (LimitW),
      .LaneCodeW     (LaneCodeW),
      .CrcChunks     (1)
  ) u_b (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tx_valid_i        (b_offer_i),
      .tx_slots_i        (b_tag),
      .tx_ready_o        (b_ready),
      .tx_valid_o        (b_tx_valid),
      .tx_payload_o      (b_tx_payload),
      .tx_ready_i        (!b_hold_i),
      .lc_tx_i           (b_lc_i),
      .rx_valid_i        (ab_valid),
      .rx_payload_i      (ab_payload),
      .rx_corrected_i    (b_corr_i && !ab_bad_i),
      .rx_uncorrectable_i(ab_bad_i),
      .dlv_valid_o       (b_dlv_valid),
      .dlv_wire_o        (),
      .dlv_slots_o       (b_dlv_tag),
      .dlv_seq_o         (),
      .exp_seq_o         (),
      .lc_rx_valid_o     (),
      .lc_rx_o           (),
      .up_i              (up),
      .resume_i          (kept),
      .peer_last_good_i  (a_last_good),
      .link_down_o       (),
      .down_cause_o      (),
      .retrain_o         (),
      .last_good_o       (b_last_good),
      .cfg_ack_timeout_i (AckTimeout),
      .cfg_replay_limit_i(ReplayLimit),
      .cfg_undec_limit_i (UndecLimit),
      .cnt_tx_flit_o     (),
      .cnt_rx_flit_o     (),
      .cnt_replay_o      (),
      .cnt_nak_o         (),
      .cnt_corrected_o   (),
      .idle_o            (),
      .freeze_i          (1'b0),
      .tunnel_valid_i    (1'b0),
      .tunnel_from_i     ('0),
      .tunnel_done_o     (),
      .tunnel_high_o     (),
      .tunnel_out_valid_o(),
      .tunnel_out_slots_o(),
      .tunnel_out_ready_i(1'b0),
      .tunnel_in_hold_i  (1'b0),
      .tunnel_in_valid_i (1'b0),
      .tunnel_in_slots_i ('0),
      .tunnel_in_ready_o (),
      .sink_valid_o      (),
      .sink_seq_o        (),
      .sink_header_o     (),
      .sink_count_o      (),
      .sink_end_o        (),
      .tunnel_rx_valid_i (1'b0),
      .tunnel_rx_slots_i ('0),
      .tunnel_rx_seq_i   ('0),
      .tunnel_rx_header_i(1'b0),
      .tunnel_rx_count_i ('0),
      .tunnel_rx_end_i   (1'b0)
  );

`ifdef FORMAL
  // reset once at the start, then never again
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    assume (rst_ni == !init_q);
  end

  // deliveries past a wrap of the sequence space, and after a replay
  logic [3:0] b_delivered_q = '0;
  logic       a_replayed_q = 1'b0;
  logic       resumed_q = 1'b0;
  logic [2:0] a_taken_q = '0;
  logic [2:0] b_got_q = '0;
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (a_offer_i && a_ready) begin
        a_taken_q <= a_taken_q + 1'b1;
      end
      if (b_dlv_valid) begin
        b_got_q <= b_got_q + 1'b1;
      end
      if (kept && up && !up_q && a_taken_q != b_got_q) begin
        resumed_q <= 1'b1;
      end
      if (b_dlv_valid && b_delivered_q != 4'hF) begin
        b_delivered_q <= b_delivered_q + 1'b1;
      end
      if (a_replay) begin
        a_replayed_q <= 1'b1;
      end
      cover_wrap : cover (b_delivered_q == 4'd9);
      cover_replay : cover (a_replayed_q && b_dlv_valid);
      cover_resume : cover (resumed_q && b_dlv_valid && a_taken_q == b_got_q + 1'b1);
    end
  end
`endif

endmodule
