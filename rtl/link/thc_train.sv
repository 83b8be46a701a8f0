// =============================================================================
// thc_train.sv : plane training, lane order, deskew and handshake
// =============================================================================

`include "thc_assert.svh"

module thc_train
  import thc_pkg::*;
  import thc_train_pkg::*;
#(
    parameter int unsigned TxLead = 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  phy_word_t                phy_rx_i,
    output phy_word_t                phy_tx_o,
    input  phy_word_t                lane_tx_i,
    output phy_word_t                lane_rx_o,
    output logic                     lane_rx_valid_o,
    input  logic                     enable_i,
    input  logic                     retrain_i,
    input  lane_map_t                rx_map_i,
    input  lane_vec_t                lane_en_i,
    output lane_map_t                peer_rx_map_o,
    output lane_vec_t                lock_fail_o,
    output logic                     fault_o,
    output logic      [LaneIdxW-1:0] fault_lane_o,
    output logic                     fault_half_o,
    input  logic                     state_kept_i,
    output logic                     link_kept_o,
    output logic                     peer_state_kept_o,
    output logic                     peer_valid_o,
    input  logic                     hold_i,
    input  logic                     seq_valid_i,
    input  seq_t      [         1:0] last_good_i,
    output logic                     peer_seq_valid_o,
    output seq_t      [         1:0] peer_last_good_o,
    output logic                     up_o,
    output logic                     train_err_o,
    output logic                     train_unaligned_o,
    output logic                     train_no_go_o,
    output logic                     reversed_o
);

  typedef enum logic [3:0] {
    TR_OFF,
    TR_RESET,
    TR_LOCK,
    TR_ORDER,
    TR_SELECT,
    TR_MAP,
    TR_ALIGN,
    TR_READY,
    TR_LEAD,
    TR_GO,
    TR_UP
  } train_state_e;

  localparam int unsigned WaitW = $clog2(((GoWait > LockWait) ? GoWait : LockWait) + 1);
  localparam int unsigned AckCntW = $clog2(AckLead + 1);
  localparam int unsigned CountW = $clog2(NumLanes + 1);
  localparam int unsigned MissW = $clog2(LockBad);

  train_state_e state_q, state_d;
  logic lane_restart;
  logic lane_freeze;
  logic [WaitW-1:0] wait_q, wait_d;

  phy_word_t                                lock_word;
  lane_vec_t                                lock_good;
  lane_vec_t                                lock_go;
  lane_vec_t                                locked;
  logic        [NumLanes-1:0][LaneIdxW-1:0] lane_num;

  lane_vec_t                                straight_q;
  lane_vec_t                                crossed_q;
  logic        [  CountW-1:0]               straight_count;
  logic        [  CountW-1:0]               crossed_count;
  logic                                     reversed_q;
  lane_vec_t                                used_rx_q;
  lane_vec_t                                fail_q;
  lane_vec_t                                lock_fail_q;
  lane_map_t                                adv_map_q;
  lane_map_t                                new_map;
  logic                                     too_many;
  logic                                     train_err_q;
  logic                                     train_unaligned_q;
  logic                                     train_no_go_q;

  logic                                     aligned;
  phy_word_t                                skew_word;
  lane_vec_t                                skew_good;
  lane_vec_t                                skew_go;
  phy_word_t                                out_word_q;
  lane_vec_t                                out_good_q;
  lane_vec_t                                out_go_q;
  lane_vec_t                                out_frame;
  logic                                     frame_slip;
  logic                                     peer_go;
  logic                                     lock_lost;

  // only the state fields of the peer's block are read
  /* verilator lint_off UNUSEDSIGNAL */
  train_word_t                              ref_block;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     ref_good;
  logic                                     peer_valid_q;
  logic        [   MissW-1:0]               peer_miss_q;
  logic                                     peer_ready_q;
  logic                                     peer_ack_q;
  logic                                     peer_kept_q;
  lane_map_t                                peer_map_q;
  logic                                     peer_seq_valid_q;
  seq_t        [         1:0]               peer_last_good_q;

  logic                                     link_held;
  logic                                     link_kept;
  logic                                     link_kept_q;
  logic                                     peer_other;
  logic                                     ack_ok;
  logic                                     ack_q;
  logic        [ AckCntW-1:0]               ack_cnt_q;
  logic                                     rx_data_q;
  logic                                     go_late;
  logic                                     seq_valid_sent_q;
  seq_t        [         1:0]               last_good_sent_q;

  // ===========================================================================
  // Lane lock
  // ===========================================================================

  assign lane_restart = (state_q == TR_OFF) || (state_q == TR_RESET);
  assign lane_freeze  = state_q inside {TR_LEAD, TR_GO, TR_UP};

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lock
    thc_train_lock u_lock (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .restart_i (lane_restart),
        .freeze_i  (lane_freeze),
        .rx_i      (phy_rx_i[lane]),
        .word_o    (lock_word[lane]),
        .good_o    (lock_good[lane]),
        .go_o      (lock_go[lane]),
        .locked_o  (locked[lane]),
        .lane_num_o(lane_num[lane])
    );
  end

  // ===========================================================================
  // Lane order and failed lanes
  // ===========================================================================

  always_comb begin
    straight_count = '0;
    crossed_count  = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      straight_count += CountW'(straight_q[lane]);
      crossed_count += CountW'(crossed_q[lane]);
    end
  end

  assign new_map  = train_rx_map(rx_map_i, fail_q);
  assign too_many = lane_count(fail_q | map_isolated(rx_map_i)) > MaxFailLanes;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      straight_q  <= '0;
      crossed_q   <= '0;
      reversed_q  <= 1'b0;
      used_rx_q   <= '0;
      fail_q      <= '0;
      lock_fail_q <= '0;
      adv_map_q   <= LaneMapStraight;
    end else begin
      if (state_q == TR_ORDER) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          straight_q[lane] <= locked[lane] && (lane_num[lane] == LaneIdxW'(lane));
          crossed_q[lane]  <= locked[lane] && (lane_num[lane] == LaneIdxW'(SpareLane - lane));
        end
      end
      if (state_q == TR_SELECT) begin
        reversed_q <= (crossed_count > straight_count);
        used_rx_q  <= (crossed_count > straight_count) ? crossed_q : straight_q;
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          fail_q[lane] <= (crossed_count > straight_count) ? !crossed_q[SpareLane-lane]
                                                           : !straight_q[lane];
        end
      end
      if (state_q == TR_MAP) begin
        lock_fail_q <= fail_q;
        adv_map_q   <= new_map;
      end else if (state_q inside {TR_OFF, TR_RESET, TR_LOCK}) begin
        adv_map_q <= rx_map_i;
      end
    end
  end

  // ===========================================================================
  // Lanes newly failed at training
  // ===========================================================================

  // Every enabled lane that fails a training the plane can come up from, and
  // that the held map did not leave out, is reported once. Two such lanes
  // are reported in consecutive cycles, the lower first.
  lane_vec_t                report_q;
  logic                     report_half_q;
  logic      [LaneIdxW-1:0] report_lane;
  logic                     fault_q;
  logic      [LaneIdxW-1:0] fault_lane_q;
  logic                     fault_half_q;

  always_comb begin
    report_lane = '0;
    for (int lane = NumLanes - 1; lane >= 0; lane--) begin
      if (report_q[lane]) begin
        report_lane = LaneIdxW'(lane);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q      <= '0;
      report_half_q <= 1'b0;
      fault_q       <= 1'b0;
      fault_lane_q  <= '0;
      fault_half_q  <= 1'b0;
    end else begin
      fault_q <= 1'b0;
      if (state_q == TR_MAP) begin
        report_q      <= too_many ? '0 : fail_q & ~map_isolated(rx_map_i) & lane_en_i;
        report_half_q <= new_map.half;
      end else if (report_q != '0) begin
        report_q[report_lane] <= 1'b0;
        fault_q               <= 1'b1;
        fault_lane_q          <= report_lane;
        fault_half_q          <= report_half_q;
      end
    end
  end

  // ===========================================================================
  // Deskew and output order
  // ===========================================================================

  thc_train_deskew u_deskew (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .restart_i(lane_restart),
      .capture_i(state_q == TR_ALIGN),
      .used_i   (used_rx_q),
      .word_i   (lock_word),
      .good_i   (lock_good),
      .go_i     (lock_go),
      .aligned_o(aligned),
      .word_o   (skew_word),
      .good_o   (skew_good),
      .go_o     (skew_go)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_word_q <= '0;
      out_good_q <= '0;
      out_go_q   <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (reversed_q) begin
          out_word_q[lane] <= skew_word[SpareLane-lane];
          out_good_q[lane] <= skew_good[SpareLane-lane];
          out_go_q[lane]   <= skew_go[SpareLane-lane];
        end else begin
          out_word_q[lane] <= skew_word[lane];
          out_good_q[lane] <= skew_good[lane];
          out_go_q[lane]   <= skew_go[lane];
        end
      end
    end
  end

  // frames must line up on every used lane once aligned
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      out_frame[lane] = out_good_q[lane] && !out_go_q[lane] && out_word_q[lane][CheckBits-1];
    end
  end

  assign frame_slip = |(out_frame & ~fail_q) && |(out_good_q & ~out_go_q & ~out_frame & ~fail_q);
  assign peer_go    = |(out_go_q & ~fail_q);
  assign lock_lost  = |(used_rx_q & ~locked);

  // ===========================================================================
  // Peer fields
  // ===========================================================================

  // All used lanes carry the same fields, so any good one will do. The fields
  // hold through short runs of bad blocks to keep one bit error from
  // dropping the ack just before the exit.
  always_comb begin
    ref_block = '0;
    ref_good  = 1'b0;
    for (int lane = NumLanes - 1; lane >= 0; lane--) begin
      if (out_good_q[lane] && !fail_q[lane]) begin
        ref_block = train_word_t'(out_word_q[lane]);
        ref_good  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_valid_q     <= 1'b0;
      peer_miss_q      <= '0;
      peer_ready_q     <= 1'b0;
      peer_ack_q       <= 1'b0;
      peer_kept_q      <= 1'b0;
      peer_map_q       <= LaneMapStraight;
      peer_seq_valid_q <= 1'b0;
      peer_last_good_q <= '0;
    end else if (!(state_q inside {TR_READY, TR_LEAD, TR_GO, TR_UP}) || rx_data_q) begin
      peer_valid_q <= 1'b0;
      peer_miss_q  <= '0;
      peer_ready_q <= 1'b0;
      peer_ack_q   <= 1'b0;
    end else if (ref_good) begin
      peer_valid_q     <= 1'b1;
      peer_miss_q      <= '0;
      peer_ready_q     <= ref_block.ready;
      peer_ack_q       <= ref_block.ack_seen;
      peer_kept_q      <= ref_block.state_kept;
      peer_map_q       <= ref_block.rx_map;
      peer_seq_valid_q <= ref_block.seq_valid;
      peer_last_good_q <= {ref_block.last_good_1, ref_block.last_good_0};
    end else if (peer_miss_q == MissW'(LockBad - 1)) begin
      peer_valid_q <= 1'b0;
      peer_ready_q <= 1'b0;
      peer_ack_q   <= 1'b0;
    end else begin
      peer_miss_q <= peer_miss_q + 1'b1;
    end
  end

  // ===========================================================================
  // Handshake
  // ===========================================================================

  // The ack is a promise to go up once the peer's ack is seen, so it needs
  // every condition that this side checks before going up. The peer may go
  // up on it at once, so the state it matched is held from the first ack
  // until the plane trains again, and the other plane's link-up cannot
  // withdraw it. Ready blocks of the peer with another state withdraw a
  // held ack, because a peer that sent its own ack shows the same state. A
  // peer-lost hold withdraws it too, and the go wait of a peer that went up
  // on it takes that peer down.
  assign link_held = ack_q || (state_q inside {TR_LEAD, TR_GO, TR_UP});
  assign link_kept = link_held ? link_kept_q : state_kept_i;
  assign peer_other = peer_valid_q && peer_ready_q && (peer_kept_q != link_kept);
  assign ack_ok     = (state_q == TR_READY) && !hold_i &&
      (ack_q ? !peer_other : peer_valid_q && peer_ready_q && (peer_kept_q == link_kept));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_kept_q <= 1'b0;
      ack_q       <= 1'b0;
      ack_cnt_q   <= '0;
      rx_data_q   <= 1'b0;
    end else begin
      link_kept_q <= link_kept;
      if (state_q inside {TR_LEAD, TR_GO}) begin
        ack_q <= 1'b1;
      end else begin
        ack_q <= ack_ok;
      end
      if (!ack_q || !ack_ok) begin
        ack_cnt_q <= '0;
      end else if (ack_cnt_q != AckCntW'(AckLead)) begin
        ack_cnt_q <= ack_cnt_q + 1'b1;
      end
      if (!lane_freeze) begin
        rx_data_q <= 1'b0;
      end else if (peer_go) begin
        rx_data_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Training state
  // ===========================================================================

  always_comb begin
    state_d = state_q;
    wait_d  = wait_q;

    unique case (state_q)
      TR_OFF: state_d = TR_RESET;

      TR_RESET: begin
        wait_d  = '0;
        state_d = TR_LOCK;
      end

      TR_LOCK: begin
        if (locked != '0) begin
          wait_d = wait_q + 1'b1;
          if (&locked || wait_q == WaitW'(LockWait - 1)) begin
            state_d = TR_ORDER;
          end
        end
      end

      TR_ORDER:  state_d = TR_SELECT;
      TR_SELECT: state_d = TR_MAP;

      TR_MAP: begin
        wait_d  = '0;
        state_d = too_many ? TR_RESET : TR_ALIGN;
      end

      TR_ALIGN: begin
        wait_d = wait_q + 1'b1;
        if (lock_lost || wait_q == WaitW'(AlignWait - 1)) begin
          state_d = TR_RESET;
        end else if (aligned) begin
          state_d = TR_READY;
        end
      end

      // a go from the peer before this side's own go means the two sides
      // disagree, so training starts over
      TR_READY: begin
        if (lock_lost || frame_slip || peer_go) begin
          state_d = TR_RESET;
        end else if (ack_q && ack_ok && peer_ack_q && (peer_kept_q == link_kept) &&
                     ack_cnt_q == AckCntW'(AckLead)) begin
          wait_d  = '0;
          state_d = (TxLead > 1) ? TR_LEAD : TR_GO;
        end
      end

      // up is raised here, ahead of the go block, so that the first flit
      // has passed the lane unit's encoder when the transmit mux switches
      TR_LEAD: begin
        wait_d = wait_q + 1'b1;
        if (wait_q == WaitW'(TxLead - 2)) begin
          state_d = TR_GO;
        end
      end

      TR_GO: begin
        wait_d  = '0;
        state_d = TR_UP;
      end

      // A peer that does not follow with its go block leaves this side up
      // with no flits, which link retry never notices, so training restarts.
      TR_UP: begin
        if (!rx_data_q) begin
          wait_d = wait_q + 1'b1;
          if (go_late) begin
            state_d = TR_RESET;
          end
        end
      end

      default: state_d = TR_RESET;
    endcase

    if (retrain_i && state_q != TR_OFF) begin
      state_d = TR_RESET;
    end
    if (!enable_i) begin
      state_d = TR_OFF;
    end
  end

  assign go_late = (state_q == TR_UP) && !rx_data_q && (wait_q == WaitW'(GoWait - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= TR_OFF;
      wait_q            <= '0;
      train_err_q       <= 1'b0;
      train_unaligned_q <= 1'b0;
      train_no_go_q     <= 1'b0;
    end else begin
      state_q <= state_d;
      wait_q <= wait_d;
      train_err_q <= ((state_q == TR_MAP) && too_many) ||
          ((state_q == TR_ALIGN) && !aligned && wait_q == WaitW'(AlignWait - 1)) || go_late;
      train_unaligned_q <= (state_q == TR_ALIGN) && !aligned && wait_q == WaitW'(AlignWait - 1);
      train_no_go_q <= go_late;
    end
  end

  // up through the lead and the go block
  assign up_o = (state_q == TR_LEAD) || (state_q == TR_UP) || ((state_q == TR_GO) && (TxLead > 0));

  // ===========================================================================
  // Transmit
  // ===========================================================================

  // sequence fields of the blocks hold from the lead to the go block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_valid_sent_q <= 1'b0;
      last_good_sent_q <= '0;
    end else if (!(state_q inside {TR_LEAD, TR_GO})) begin
      seq_valid_sent_q <= seq_valid_i;
      last_good_sent_q <= last_good_i;
    end
  end

  thc_train_tx u_tx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (state_q != TR_OFF),
      .up_i        (state_q == TR_UP),
      .go_i        (state_q == TR_GO),
      .ready_i     (state_q inside {TR_READY, TR_LEAD, TR_GO}),
      .ack_seen_i  (ack_q),
      .state_kept_i(link_kept_q),
      .rx_map_i    (adv_map_q),
      .seq_valid_i (seq_valid_sent_q),
      .last_good_i (last_good_sent_q),
      .lane_tx_i   (lane_tx_i),
      .phy_tx_o    (phy_tx_o)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign lane_rx_o         = out_word_q;
  assign lane_rx_valid_o   = rx_data_q && up_o;
  assign peer_rx_map_o     = peer_map_q;
  assign lock_fail_o       = lock_fail_q;
  assign fault_o           = fault_q;
  assign fault_lane_o      = fault_lane_q;
  assign fault_half_o      = fault_half_q;
  assign link_kept_o       = link_kept;
  assign peer_state_kept_o = peer_kept_q;
  assign peer_valid_o      = peer_valid_q;
  assign peer_seq_valid_o  = peer_seq_valid_q;
  assign peer_last_good_o  = peer_last_good_q;
  assign train_err_o       = train_err_q;
  assign train_unaligned_o = train_unaligned_q;
  assign train_no_go_o     = train_no_go_q;
  assign reversed_o        = reversed_q;

  // handshake rule for the go block
  logic go_start;
  logic go_allowed;
  logic ack_stays;
  assign go_start = (state_q == TR_READY) && (state_d inside {TR_LEAD, TR_GO});
  assign go_allowed = !hold_i && (peer_kept_q == link_kept) && peer_ack_q;
  assign ack_stays  = ack_q && (state_q == TR_READY) && !(state_d inside {TR_RESET, TR_OFF}) &&
      !hold_i && !peer_other;

  `THC_ASSERT_KNOWN(train_state_known, state_q, clk_i, rst_ni)
  `THC_ASSERT(train_rx_valid_up, lane_rx_valid_o |-> up_o, clk_i, rst_ni)
  `THC_ASSERT(train_go_one_cycle, (state_q == TR_GO) |=> (state_q != TR_GO), clk_i, rst_ni)
  `THC_ASSERT_INIT(train_lead_fits, TxLead <= LockWait)
  `THC_ASSERT(train_up_after_go, $rose(state_q == TR_UP) |-> $past(state_q == TR_GO), clk_i, rst_ni)
  if (TxLead > 0) begin : g_lead_check
    `THC_ASSERT(train_up_lead, $rose(state_q == TR_UP) |-> $past(up_o, TxLead), clk_i, rst_ni)
  end
  `THC_ASSERT(train_go_matched, go_start |-> go_allowed, clk_i, rst_ni)
  // a held ack falls only on the peer's other state, a hold or a restart
  `THC_ASSERT(train_ack_held, ack_stays |=> ack_q, clk_i, rst_ni)
  `THC_ASSERT(train_kept_held, ack_q ##1 ack_q |-> $stable(link_kept_q), clk_i, rst_ni)
  `THC_ASSERT(train_kept_linked, (state_q inside {TR_LEAD, TR_GO, TR_UP}) |-> $stable(link_kept),
              clk_i, rst_ni)
  `THC_ASSERT(train_go_wait, (state_q == TR_UP) && !rx_data_q |-> wait_q < WaitW'(GoWait), clk_i,
              rst_ni)
  `THC_ASSERT(train_go_late_restarts, go_late |=> state_q inside {TR_RESET, TR_OFF}, clk_i, rst_ni)
  `THC_ASSERT(train_no_go_error, train_no_go_o |-> train_err_o, clk_i, rst_ni)
  `THC_ASSERT(train_fail_limit, (state_q == TR_ALIGN) |-> lane_count(lock_fail_q) <= MaxFailLanes,
              clk_i, rst_ni)
  `THC_ASSERT(train_err_pulse, train_err_o |=> !train_err_o, clk_i, rst_ni)
  `THC_ASSERT(train_fault_failed, fault_o |-> lock_fail_q[fault_lane_o], clk_i, rst_ni)
  `THC_ASSERT(train_fault_no_error, (state_q == TR_MAP) && too_many |=> !fault_o, clk_i, rst_ni)

endmodule
