// =============================================================================
// thc_lane_ctl.sv : lane maps, lane-code handshake and isolation check
// =============================================================================

`include "thc_assert.svh"

module thc_lane_ctl
  import thc_pkg::*;
  import thc_lane_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // transmit flit, for the switch point
    input  logic                        tx_valid_i,
    input  logic                        tx_ready_i,
    // only the control field is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  payload_t                    tx_payload_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output lane_map_t                   tx_flit_map_o,
    output half_shift_t                 tx_flit_shift_o,
    output lane_vec_t                   tx_release_o,
    // receive side
    input  logic                        rx_up_i,
    input  logic                        dec_valid_i,
    input  logic                        dec_bad_i,
    input  lane_vec_t                   pattern_err_i,
    input  logic                        suspect_valid_i,
    input  logic        [ LaneIdxW-1:0] suspect_lane_i,
    output logic                        pause_o,
    output logic                        rx_drop_o,
    // lane codes
    output logic        [LaneCodeW-1:0] lc_tx_o,
    input  logic                        dlv_valid_i,
    input  logic                        lc_rx_valid_i,
    input  logic        [LaneCodeW-1:0] lc_rx_i,
    // maps
    input  lane_map_t                   tx_map_init_i,
    input  lane_map_t                   rx_map_init_i,
    output lane_map_t                   rx_map_o,
    output lane_map_t                   dec_map_o,
    output lane_map_t                   tx_map_o,
    input  logic        [         15:0] cfg_check_len_i,
    output logic                        lane_fault_o,
    output logic        [ LaneIdxW-1:0] lane_fault_idx_o
);

  localparam int unsigned SettleW = $clog2(CheckSettle + 1);
  localparam int unsigned HitW = 16 - CheckHitShift;
  localparam int unsigned RunW = $clog2(DropRun);
  localparam int unsigned HuntW = $clog2(HuntRun);

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_REQ,
    RX_SETTLE,
    RX_CHECK
  } rx_state_e;

  typedef enum logic [1:0] {
    TX_IDLE,
    TX_WAIT_GO,
    TX_SWITCH
  } tx_state_e;

  // ===========================================================================
  // Codes from the peer
  // ===========================================================================

  logic peer_go;
  logic peer_go_delivered;
  logic peer_ack;
  logic peer_quiet;
  logic peer_spare;
  logic peer_unspare;
  logic peer_half;
  logic peer_full;

  assign peer_go = lc_rx_valid_i && (lc_rx_i == LC_GO);
  assign peer_go_delivered = peer_go && dlv_valid_i;
  assign peer_ack = lc_rx_valid_i && (lc_rx_i == LC_ACK);
  assign peer_spare = lc_rx_valid_i && (lc_rx_i >= LaneCodeW'(LC_SPARE_BASE)) &&
      (lc_rx_i <= LaneCodeW'(LcSpareLast));
  assign peer_unspare = lc_rx_valid_i && (lc_rx_i == LC_UNSPARE);
  assign peer_half = lc_rx_valid_i && (lc_rx_i >= LaneCodeW'(LC_HALF_BASE)) &&
      (lc_rx_i <= LaneCodeW'(LcHalfLast));
  assign peer_full = lc_rx_valid_i && (lc_rx_i == LC_FULL);

  // The peer sends neither GO nor ACK only while its transmit side is idle,
  // which it reaches after releasing the lane.
  assign peer_quiet = lc_rx_valid_i && (lc_rx_i != LC_GO) && (lc_rx_i != LC_ACK);

  // ===========================================================================
  // Receive side: request, acknowledge, check
  // ===========================================================================

  rx_state_e rx_state_q, rx_state_d;
  lane_map_t rx_map_q, rx_map_d;
  lane_map_t rx_next_q, rx_next_d;
  logic [LaneCodeW-1:0] rx_code_q, rx_code_d;
  logic [LaneIdxW-1:0] check_lane_q, check_lane_d;
  logic [15:0] check_count_q, check_count_d;
  logic [HitW-1:0] check_hits_q, check_hits_d;
  logic [HitW-1:0] check_need;
  logic check_fail;
  logic width_q, width_d;
  lane_map_t rx_prev_q, rx_prev_d;
  logic hunt_q, hunt_d;
  logic [RunW-1:0] fail_run_q;
  logic isolate_q, isolate_d;
  logic ack_owed_q, ack_owed_d;
  logic [SettleW-1:0] settle_q, settle_d;
  logic fault_d;
  logic tx_busy;

  always_comb begin
    rx_state_d    = rx_state_q;
    rx_map_d      = rx_map_q;
    rx_next_d     = rx_next_q;
    rx_code_d     = rx_code_q;
    check_lane_d  = check_lane_q;
    check_count_d = check_count_q;
    check_hits_d  = check_hits_q;
    check_fail    = 1'b0;
    width_d       = width_q;
    rx_prev_d     = rx_prev_q;
    hunt_d        = 1'b0;
    isolate_d     = isolate_q;
    ack_owed_d    = ack_owed_q;
    settle_d      = settle_q;
    fault_d       = 1'b0;

    // A GO outside a request means the peer has not seen an ACK yet.
    if (peer_go && (rx_state_q != RX_REQ)) begin
      ack_owed_d = 1'b1;
    end else if (lc_rx_valid_i && !peer_go) begin
      ack_owed_d = 1'b0;
    end

    unique case (rx_state_q)
      // first suspect to the spare, a second one to half width
      RX_IDLE: begin
        if (suspect_valid_i && !tx_busy && !ack_owed_q && !peer_go && !rx_map_q.half) begin
          if (!rx_map_q.spare_used && (suspect_lane_i < LaneIdxW'(NumCols))) begin
            rx_next_d            = rx_map_q;
            rx_next_d.spare_used = 1'b1;
            rx_next_d.spare_col  = suspect_lane_i;
            rx_code_d            = LaneCodeW'(LC_SPARE_BASE) + LaneCodeW'(suspect_lane_i);
            check_lane_d         = suspect_lane_i;
            isolate_d            = 1'b1;
            width_d              = 1'b0;
            rx_state_d           = RX_REQ;
          end else if (rx_map_q.spare_used && (suspect_lane_i != rx_map_q.spare_col)) begin
            rx_next_d          = rx_map_q;
            rx_next_d.half     = 1'b1;
            rx_next_d.half_bad = suspect_lane_i;
            rx_code_d          = LaneCodeW'(LC_HALF_BASE) + LaneCodeW'(suspect_lane_i);
            check_lane_d       = suspect_lane_i;
            isolate_d          = 1'b1;
            width_d            = 1'b1;
            rx_state_d         = RX_REQ;
          end
        end
      end

      // New map from the delivered flit that carries GO. A spare change
      // drives the column on both lanes once the peer has the request, so the
      // decoder may try the new map while every flit fails on the old lane.
      RX_REQ: begin
        hunt_d = hunt_q;
        if (!width_q && dec_valid_i && dec_bad_i && (fail_run_q[HuntW-1:0] == '1)) begin
          hunt_d = !hunt_q;
        end
        if (peer_go_delivered) begin
          hunt_d     = 1'b0;
          rx_map_d   = rx_next_q;
          rx_prev_d  = rx_map_q;
          ack_owed_d = 1'b1;
          rx_state_d = RX_SETTLE;
        end
      end

      // A switch on a replayed GO flit older than S-1 leaves the flits that
      // follow under the old map until the peer has the ACK, and the ACK
      // cannot get through if the peer has done the same in the other
      // direction. After a change of width the decoder therefore turns to the
      // other map at every HuntRun failing flits in a row until the peer is
      // quiet. The code check and the CRC keep a flit taken under the wrong
      // map from being delivered.
      RX_SETTLE: begin
        hunt_d = hunt_q;
        if (width_q && dec_valid_i && dec_bad_i && (fail_run_q[HuntW-1:0] == '1)) begin
          hunt_d = !hunt_q;
        end
        if (peer_quiet) begin
          hunt_d        = 1'b0;
          check_count_d = '0;
          check_hits_d  = '0;
          width_d       = 1'b0;
          settle_d      = SettleW'(CheckSettle);
          rx_state_d    = isolate_q ? RX_CHECK : RX_IDLE;
        end
      end

      RX_CHECK: begin
        if (dec_valid_i && (settle_q != '0)) begin
          settle_d = settle_q - 1'b1;
        end else if (dec_valid_i) begin
          check_count_d = check_count_q + 1'b1;
          if (pattern_err_i[check_lane_q] && (check_hits_q != '1)) begin
            check_hits_d = check_hits_q + 1'b1;
          end
        end
        check_fail = (check_hits_d >= check_need);
        if (check_fail) begin
          fault_d    = 1'b1;
          rx_state_d = RX_IDLE;
        end else if (check_count_d >= cfg_check_len_i) begin
          rx_next_d = rx_map_q;
          if (rx_map_q.half) begin
            rx_next_d.half     = 1'b0;
            rx_next_d.half_bad = '0;
            rx_code_d          = LaneCodeW'(LC_FULL);
            width_d            = 1'b1;
          end else begin
            rx_next_d.spare_used = 1'b0;
            rx_next_d.spare_col  = '0;
            rx_code_d            = LaneCodeW'(LC_UNSPARE);
          end
          isolate_d  = 1'b0;
          rx_state_d = RX_REQ;
        end
      end

      default: rx_state_d = RX_IDLE;
    endcase

    // follow training while the plane is down
    if (!rx_up_i) begin
      rx_state_d = RX_IDLE;
      rx_map_d   = rx_map_init_i;
      ack_owed_d = 1'b0;
      width_d    = 1'b0;
      hunt_d     = 1'b0;
    end
  end

  // pattern errors that confirm the isolated lane
  assign check_need = ((cfg_check_len_i >> CheckHitShift) == '0) ? HitW'(1) :
      HitW'(cfg_check_len_i >> CheckHitShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_state_q       <= RX_IDLE;
      rx_map_q         <= LaneMapStraight;
      rx_next_q        <= LaneMapStraight;
      rx_code_q        <= LC_NOP;
      check_lane_q     <= '0;
      check_count_q    <= '0;
      check_hits_q     <= '0;
      width_q          <= 1'b0;
      rx_prev_q        <= LaneMapStraight;
      hunt_q           <= 1'b0;
      isolate_q        <= 1'b0;
      ack_owed_q       <= 1'b0;
      settle_q         <= '0;
      lane_fault_o     <= 1'b0;
      lane_fault_idx_o <= '0;
    end else begin
      rx_state_q    <= rx_state_d;
      rx_map_q      <= rx_map_d;
      rx_next_q     <= rx_next_d;
      rx_code_q     <= rx_code_d;
      check_lane_q  <= check_lane_d;
      check_count_q <= check_count_d;
      check_hits_q  <= check_hits_d;
      width_q       <= width_d;
      rx_prev_q     <= rx_prev_d;
      hunt_q        <= hunt_d;
      isolate_q     <= isolate_d;
      ack_owed_q    <= ack_owed_d;
      settle_q      <= settle_d;
      lane_fault_o  <= fault_d;
      if (fault_d) begin
        lane_fault_idx_o <= check_lane_q;
      end
    end
  end

  assign pause_o  = (rx_state_q == RX_REQ) || (rx_state_q == RX_SETTLE);
  assign rx_map_o = rx_map_q;

  // decoder map, the other one during a map hunt
  always_comb begin
    dec_map_o = rx_map_q;
    if (hunt_q) begin
      dec_map_o = (rx_state_q == RX_REQ) ? rx_next_q : rx_prev_q;
    end
  end

  // ===========================================================================
  // Failing flits held back during a change of width
  // ===========================================================================

  // From the request of a change of width until the peer sends a code other
  // than GO, flits can arrive under either map: flits after S-1 while the
  // old map is in use, and replays up to S-1 once the new one is. They fail
  // decode in long runs that would reach UNDEC_LIMIT. Only the first flit of
  // a failing run and then one in DropRun reach link retry, which keeps the
  // NAK and still ends a dead link, DropRun times later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_run_q <= '0;
    end else if (dec_valid_i) begin
      fail_run_q <= dec_bad_i ? fail_run_q + 1'b1 : '0;
    end
  end

  assign rx_drop_o = width_q && pause_o && dec_valid_i && dec_bad_i && (fail_run_q != '0);

  // ===========================================================================
  // Transmit side: answer the peer with GO, switch after S-1
  // ===========================================================================

  tx_state_e tx_state_q, tx_state_d;
  lane_map_t tx_map_q, tx_map_d;
  lane_map_t tx_next_q, tx_next_d;
  lane_vec_t release_q, release_d;
  seq_t go_seq_q, go_seq_d;
  seq_t new_seq_q, new_seq_d;
  half_shift_t tx_shift_q;
  half_shift_t tx_next_shift_q;
  logic tx_take;
  logic tx_seqd;
  logic tx_go;
  logic tx_new;
  seq_t tx_after;
  seq_t go_span;
  logic tx_later;

  assign tx_take  = tx_valid_i && tx_ready_i;
  assign tx_seqd  = tx_take && tx_payload_i.ctrl.seqd;
  assign tx_go    = tx_payload_i.ctrl.lane_code == LC_GO;
  assign tx_after = tx_payload_i.ctrl.seq - go_seq_q;
  assign go_span  = new_seq_q - go_seq_q;
  assign tx_new   = tx_seqd && (tx_payload_i.ctrl.seq == new_seq_q);

  // Up to 255 flits can be outstanding, so a flit is after S-1 only if it
  // lies between S-1 and the next new number, not by the sign of the gap.
  assign tx_later = !tx_payload_i.ctrl.seqd || ((tx_after != '0) && (tx_after <= go_span));

  // Next number never sent, from first transmissions and from the first flit
  // of a link, which restarts the count after a cleared start. Later idle
  // flits are not used because an idle flit can leave ahead of sequenced
  // flits numbered below its seq field.
  logic tx_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_first_q <= 1'b1;
    end else if (!tx_valid_i) begin
      tx_first_q <= 1'b1;
    end else if (tx_take) begin
      tx_first_q <= 1'b0;
    end
  end

  always_comb begin
    new_seq_d = new_seq_q;
    if (tx_take && tx_first_q) begin
      new_seq_d = tx_payload_i.ctrl.seq + seq_t'(tx_payload_i.ctrl.seqd);
    end else if (tx_new) begin
      new_seq_d = tx_payload_i.ctrl.seq + 1'b1;
    end
  end

  // S-1 is the first new flit sent with GO, because the peer may have
  // delivered an older flit from a copy sent without GO. A copy of S-1 that
  // goes out without GO (an ACK was due) can be the one the peer delivers, so
  // the switch point is dropped and taken again from the next new flit.
  always_comb begin
    tx_state_d = tx_state_q;
    tx_map_d   = tx_map_q;
    tx_next_d  = tx_next_q;
    release_d  = release_q;
    go_seq_d   = go_seq_q;

    unique case (tx_state_q)
      TX_IDLE: begin
        tx_next_d = tx_map_q;
        if (peer_spare && !tx_map_q.spare_used && !tx_map_q.half) begin
          tx_next_d.spare_used = 1'b1;
          tx_next_d.spare_col  = LaneIdxW'(lc_rx_i - LaneCodeW'(LC_SPARE_BASE));
          tx_state_d           = TX_WAIT_GO;
        end else if (peer_unspare && tx_map_q.spare_used && !tx_map_q.half) begin
          tx_next_d.spare_used = 1'b0;
          tx_next_d.spare_col  = '0;
          tx_state_d           = TX_WAIT_GO;
        end else if (peer_half && !tx_map_q.half) begin
          tx_next_d.half     = 1'b1;
          tx_next_d.half_bad = LaneIdxW'(lc_rx_i - LaneCodeW'(LC_HALF_BASE));
          tx_state_d         = TX_WAIT_GO;
        end else if (peer_full && tx_map_q.half) begin
          tx_next_d.half     = 1'b0;
          tx_next_d.half_bad = '0;
          tx_state_d         = TX_WAIT_GO;
        end
      end

      TX_WAIT_GO: begin
        if (tx_new && tx_go) begin
          go_seq_d   = tx_payload_i.ctrl.seq;
          tx_state_d = TX_SWITCH;
        end
      end

      TX_SWITCH: begin
        if (tx_seqd && !tx_go && (tx_after == '0)) begin
          tx_state_d = TX_WAIT_GO;
        end
      end

      default: tx_state_d = TX_IDLE;
    endcase

    // An ACK can come while waiting for GO when the peer delivered a replayed
    // GO flit before the switch point was dropped.
    if ((tx_state_q != TX_IDLE) && peer_ack) begin
      tx_map_d  = tx_next_q;
      release_d = '0;
      if (tx_next_q.spare_used && !tx_next_q.half) begin
        release_d[tx_next_q.spare_col] = 1'b1;
      end
      tx_state_d = TX_IDLE;
    end

    if (!tx_valid_i) begin
      tx_state_d = TX_IDLE;
      tx_map_d   = tx_map_init_i;
      release_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_state_q      <= TX_IDLE;
      tx_map_q        <= LaneMapStraight;
      tx_next_q       <= LaneMapStraight;
      release_q       <= '0;
      go_seq_q        <= '0;
      new_seq_q       <= '0;
      tx_shift_q      <= '0;
      tx_next_shift_q <= '0;
    end else begin
      tx_state_q      <= tx_state_d;
      tx_map_q        <= tx_map_d;
      tx_next_q       <= tx_next_d;
      release_q       <= release_d;
      go_seq_q        <= go_seq_d;
      new_seq_q       <= new_seq_d;
      tx_shift_q      <= half_shift(tx_map_d);
      tx_next_shift_q <= half_shift(tx_next_d);
    end
  end

  // A spare change sends the spared column on both its lanes in every flit
  // until the ACK, so either map decodes every flit, replays included. A
  // change of width cannot, and flits after S-1 take the new map. The lane
  // shifts of both maps are kept in registers to keep the sequence compare
  // off the shift logic.
  logic spare_change;

  assign spare_change = (tx_state_q != TX_IDLE) && !tx_map_q.half && !tx_next_q.half;

  always_comb begin
    tx_flit_map_o   = tx_map_q;
    tx_flit_shift_o = tx_shift_q;
    tx_release_o    = release_q;
    if (spare_change) begin
      tx_flit_map_o = tx_next_q.spare_used ? tx_next_q : tx_map_q;
      tx_release_o  = '0;
    end else if ((tx_state_q == TX_SWITCH) && tx_later) begin
      tx_flit_map_o   = tx_next_q;
      tx_flit_shift_o = tx_next_shift_q;
      tx_release_o    = '0;
    end
  end

  assign tx_map_o = tx_map_q;
  assign tx_busy  = (tx_state_q != TX_IDLE);

  // ===========================================================================
  // Lane code out
  // ===========================================================================

  always_comb begin
    lc_tx_o = LC_NOP;
    if (ack_owed_q) begin
      lc_tx_o = LC_ACK;
    end else if (tx_state_q != TX_IDLE) begin
      lc_tx_o = LC_GO;
    end else if (rx_state_q == RX_REQ) begin
      lc_tx_o = rx_code_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT(ctl_release_spared, tx_release_o != '0 |-> tx_map_o.spare_used, clk_i, rst_ni)
  `THC_ASSERT(ctl_fault_in_range, lane_fault_o |-> lane_fault_idx_o < LaneIdxW'(NumLanes), clk_i,
              rst_ni)
  `THC_ASSERT(ctl_rx_spare_range, rx_map_o.spare_used |-> rx_map_o.spare_col < LaneIdxW'(NumCols),
              clk_i, rst_ni)
  `THC_ASSERT(ctl_no_ack_in_request, rx_state_q == RX_REQ |-> !ack_owed_q, clk_i, rst_ni)
  `THC_ASSERT(ctl_hunt_in_change,
              hunt_q |-> (rx_state_q == RX_SETTLE && width_q) || (rx_state_q == RX_REQ && !width_q),
              clk_i, rst_ni)
  `THC_ASSERT(ctl_switch_changes_map, tx_state_q == TX_SWITCH |-> tx_next_q != tx_map_q, clk_i,
              rst_ni)
  `THC_ASSERT_KNOWN(ctl_lc_known, lc_tx_o, clk_i, rst_ni)

endmodule
