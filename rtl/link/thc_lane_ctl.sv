// =============================================================================
// thc_lane_ctl.sv : lane maps, lane-code handshake and isolation check
// =============================================================================

`include "thc_assert.svh"

module thc_lane_ctl
  import thc_pkg::*;
  import thc_lane_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // transmit flit, for the switch point
    input  logic                      tx_valid_i,
    // only the control field is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  payload_t                  tx_payload_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output lane_map_t                 tx_flit_map_o,
    output lane_vec_t                 tx_release_o,
    // receive side
    input  logic                      rx_up_i,
    input  logic                      dec_valid_i,
    input  lane_vec_t                 pattern_err_i,
    input  logic                      suspect_valid_i,
    input  logic      [ LaneIdxW-1:0] suspect_lane_i,
    output logic                      pause_o,
    // lane codes
    output logic      [LaneCodeW-1:0] lc_tx_o,
    input  logic                      lc_rx_valid_i,
    input  logic      [LaneCodeW-1:0] lc_rx_i,
    // maps
    input  lane_map_t                 tx_map_init_i,
    input  lane_map_t                 rx_map_init_i,
    output lane_map_t                 rx_map_o,
    output lane_map_t                 tx_map_o,
    input  logic      [         15:0] cfg_check_len_i,
    output logic                      lane_fault_o,
    output logic      [ LaneIdxW-1:0] lane_fault_idx_o
);

  localparam int unsigned SettleW = $clog2(CheckSettle + 1);

  typedef enum logic [2:0] {
    RX_IDLE,
    RX_REQ,
    RX_ACK,
    RX_CHECK
  } rx_state_e;

  typedef enum logic [1:0] {
    TX_IDLE,
    TX_WAIT_GO,
    TX_SWITCH
  } tx_state_e;

  // ===========================================================================
  // Receive side: request, acknowledge, check
  // ===========================================================================

  rx_state_e rx_state_q, rx_state_d;
  lane_map_t rx_map_q, rx_map_d;
  lane_map_t rx_next_q, rx_next_d;
  logic [LaneCodeW-1:0] rx_code_q, rx_code_d;
  logic [LaneIdxW-1:0] check_lane_q, check_lane_d;
  logic [15:0] check_count_q, check_count_d;
  logic check_fail_q, check_fail_d;
  logic [SettleW-1:0] settle_q, settle_d;
  logic fault_d;
  logic tx_busy;
  logic peer_go;
  logic peer_ack;

  assign peer_go  = lc_rx_valid_i && (lc_rx_i == LC_GO);
  assign peer_ack = lc_rx_valid_i && (lc_rx_i == LC_ACK);

  always_comb begin
    rx_state_d    = rx_state_q;
    rx_map_d      = rx_map_q;
    rx_next_d     = rx_next_q;
    rx_code_d     = rx_code_q;
    check_lane_d  = check_lane_q;
    check_count_d = check_count_q;
    check_fail_d  = check_fail_q;
    settle_d      = settle_q;
    fault_d       = 1'b0;

    unique case (rx_state_q)
      RX_IDLE: begin
        // A suspect on a payload lane goes to the spare while it is free.
        // Half width for a second suspect is not built.
        if (suspect_valid_i && !tx_busy && !rx_map_q.spare_used &&
            (suspect_lane_i < LaneIdxW'(NumCols))) begin
          rx_next_d            = rx_map_q;
          rx_next_d.spare_used = 1'b1;
          rx_next_d.spare_col  = suspect_lane_i;
          rx_code_d            = LaneCodeW'(LC_SPARE_BASE) + LaneCodeW'(suspect_lane_i);
          check_lane_d         = suspect_lane_i;
          rx_state_d           = RX_REQ;
        end
      end

      // new map from the flit after the one carrying GO
      RX_REQ: begin
        if (peer_go) begin
          rx_map_d   = rx_next_q;
          rx_state_d = RX_ACK;
        end
      end

      RX_ACK: begin
        if (lc_rx_valid_i && (lc_rx_i != LC_GO)) begin
          check_count_d = '0;
          check_fail_d  = 1'b0;
          settle_d      = SettleW'(CheckSettle);
          rx_state_d    = rx_map_q.spare_used ? RX_CHECK : RX_IDLE;
        end
      end

      // The first flits are skipped because they can have left the
      // transmitter before it released the lane.
      RX_CHECK: begin
        if (dec_valid_i && (settle_q != '0)) begin
          settle_d = settle_q - 1'b1;
        end else if (dec_valid_i) begin
          check_count_d = check_count_q + 1'b1;
          for (int unsigned l = 0; l < NumLanes; l++) begin
            if (check_lane_q == LaneIdxW'(l)) begin
              check_fail_d = check_fail_d || pattern_err_i[l];
            end
          end
        end
        if (check_fail_d) begin
          fault_d    = 1'b1;
          rx_state_d = RX_IDLE;
        end else if (check_count_d >= cfg_check_len_i) begin
          rx_next_d            = rx_map_q;
          rx_next_d.spare_used = 1'b0;
          rx_next_d.spare_col  = '0;
          rx_code_d            = LaneCodeW'(LC_UNSPARE);
          rx_state_d           = RX_REQ;
        end
      end

      default: rx_state_d = RX_IDLE;
    endcase

    // follow training while the plane is down
    if (!rx_up_i) begin
      rx_state_d = RX_IDLE;
      rx_map_d   = rx_map_init_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_state_q       <= RX_IDLE;
      rx_map_q         <= LaneMapStraight;
      rx_next_q        <= LaneMapStraight;
      rx_code_q        <= LC_NOP;
      check_lane_q     <= '0;
      check_count_q    <= '0;
      check_fail_q     <= 1'b0;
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
      check_fail_q  <= check_fail_d;
      settle_q      <= settle_d;
      lane_fault_o  <= fault_d;
      if (fault_d) begin
        lane_fault_idx_o <= check_lane_q;
      end
    end
  end

  assign pause_o  = (rx_state_q == RX_REQ) || (rx_state_q == RX_ACK);
  assign rx_map_o = rx_map_q;

  // ===========================================================================
  // Transmit side: answer the peer with GO, switch after S-1
  // ===========================================================================

  tx_state_e tx_state_q, tx_state_d;
  lane_map_t tx_map_q, tx_map_d;
  lane_map_t tx_next_q, tx_next_d;
  lane_vec_t release_q, release_d;
  seq_t go_seq_q, go_seq_d;
  logic peer_spare;
  logic peer_unspare;
  logic tx_go_flit;
  seq_t tx_after;

  assign peer_spare = lc_rx_valid_i && (lc_rx_i >= LaneCodeW'(LC_SPARE_BASE)) &&
      (lc_rx_i <= LaneCodeW'(LcSpareLast));
  assign peer_unspare = lc_rx_valid_i && (lc_rx_i == LC_UNSPARE);
  assign tx_go_flit = tx_valid_i && tx_payload_i.ctrl.seqd &&
      (tx_payload_i.ctrl.lane_code == LC_GO);
  assign tx_after = tx_payload_i.ctrl.seq - go_seq_q;

  always_comb begin
    tx_state_d = tx_state_q;
    tx_map_d   = tx_map_q;
    tx_next_d  = tx_next_q;
    release_d  = release_q;
    go_seq_d   = go_seq_q;

    unique case (tx_state_q)
      TX_IDLE: begin
        if (peer_spare && !tx_map_q.spare_used) begin
          tx_next_d            = tx_map_q;
          tx_next_d.spare_used = 1'b1;
          tx_next_d.spare_col  = LaneIdxW'(lc_rx_i - LaneCodeW'(LC_SPARE_BASE));
          tx_state_d           = TX_WAIT_GO;
        end else if (peer_unspare && tx_map_q.spare_used) begin
          tx_next_d            = tx_map_q;
          tx_next_d.spare_used = 1'b0;
          tx_next_d.spare_col  = '0;
          tx_state_d           = TX_WAIT_GO;
        end
      end

      // the first sequenced flit that carries GO is S-1
      TX_WAIT_GO: begin
        if (tx_go_flit) begin
          go_seq_d   = tx_payload_i.ctrl.seq;
          tx_state_d = TX_SWITCH;
        end
      end

      // A replay can send an older flit with GO, and the receiver switches
      // on the first one it delivers. S-1 therefore moves back to it.
      TX_SWITCH: begin
        if (tx_go_flit && tx_after[SeqW-1]) begin
          go_seq_d = tx_payload_i.ctrl.seq;
        end
        if (peer_ack) begin
          tx_map_d  = tx_next_q;
          release_d = '0;
          if (tx_next_q.spare_used) begin
            release_d[tx_next_q.spare_col] = 1'b1;
          end
          tx_state_d = TX_IDLE;
        end
      end

      default: tx_state_d = TX_IDLE;
    endcase

    if (!tx_valid_i) begin
      tx_state_d = TX_IDLE;
      tx_map_d   = tx_map_init_i;
      release_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_state_q <= TX_IDLE;
      tx_map_q   <= LaneMapStraight;
      tx_next_q  <= LaneMapStraight;
      release_q  <= '0;
      go_seq_q   <= '0;
    end else begin
      tx_state_q <= tx_state_d;
      tx_map_q   <= tx_map_d;
      tx_next_q  <= tx_next_d;
      release_q  <= release_d;
      go_seq_q   <= go_seq_d;
    end
  end

  // Flits after S-1 (sequenced or idle) take the new map. They release no
  // lane until the acknowledgement, so every column of either map is sent.
  always_comb begin
    tx_flit_map_o = tx_map_q;
    tx_release_o  = release_q;
    if ((tx_state_q == TX_SWITCH) && (tx_after != '0) && !tx_after[SeqW-1]) begin
      tx_flit_map_o = tx_next_q;
      tx_release_o  = '0;
    end
  end

  assign tx_map_o = tx_map_q;
  assign tx_busy  = (tx_state_q != TX_IDLE);

  // ===========================================================================
  // Lane code out
  // ===========================================================================

  // An acknowledgement goes ahead of GO so two changes in opposite
  // directions cannot wait on each other.
  always_comb begin
    lc_tx_o = LC_NOP;
    if (rx_state_q == RX_ACK) begin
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
  `THC_ASSERT(ctl_fault_in_range, lane_fault_o |-> lane_fault_idx_o < LaneIdxW'(NumCols), clk_i,
              rst_ni)
  `THC_ASSERT(ctl_rx_spare_range, rx_map_o.spare_used |-> rx_map_o.spare_col < LaneIdxW'(NumCols),
              clk_i, rst_ni)
  `THC_ASSERT_KNOWN(ctl_lc_known, lc_tx_o, clk_i, rst_ni)

endmodule
