// =============================================================================
// tb_link_side.sv : one side of the link bench, one plane
// =============================================================================

module tb_link_side
  import thc_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  phy_word_t phy_rx_i,
    output phy_word_t phy_tx_o
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned CleanupCycles = 16;
  localparam int unsigned PatternRandom = 0;
  localparam int unsigned PatternRows   = 1;
  localparam int unsigned PatternRepeat = 2;

  // written only by the functions below
  bit          src_enable   = 1'b0;
  int unsigned src_percent  = 70;
  int unsigned src_pattern  = PatternRandom;
  bit          first_offer  = 1'b0;
  slots_t      repeat_slots = '0;

  function automatic void set_source(bit enable, int unsigned percent, int unsigned pattern);
    if (pattern == PatternRepeat && src_pattern != PatternRepeat) repeat_slots = random_slots();
    src_enable  = enable;
    src_percent = percent;
    src_pattern = pattern;
  endfunction

  // offer a flit from reset on, so that one is waiting in the first cycle after it
  function automatic void set_first_offer(bit on);
    first_offer = on;
  endfunction

  // ===========================================================================
  // Unit interconnect
  // ===========================================================================

  logic                 llr_rst_n;

  phy_word_t            lane_tx;
  phy_word_t            lane_rx;
  logic                 lane_rx_valid;
  lane_map_t            peer_rx_map;
  lane_vec_t            lock_fail;
  logic                 peer_state_kept;
  logic                 peer_valid;
  logic                 peer_seq_valid;
  seq_t [1:0]           peer_last_good;
  logic                 up;
  logic                 train_err;
  logic                 reversed;

  logic                 llr_tx_valid;
  payload_t             llr_tx_payload;
  logic                 lane_tx_ready;
  logic                 lane_rx_valid_out;
  payload_t             lane_rx_payload;
  logic                 rx_corrected;
  logic                 rx_uncorrectable;
  logic [LaneCodeW-1:0] lc_tx;
  logic                 lc_rx_valid;
  logic [LaneCodeW-1:0] lc_rx;
  lane_map_t            rx_map;
  lane_map_t            tx_map;
  col_vec_t             col_err;
  logic                 lane_fault;
  logic [LaneIdxW-1:0]  lane_fault_idx;

  logic                 src_valid;
  slots_t               src_slots;
  logic                 src_ready;
  logic                 dlv_valid;
  slots_t               dlv_slots;
  seq_t                 dlv_seq;
  seq_t                 exp_seq;
  logic                 link_down;
  logic                 retrain;
  seq_t                 last_good;
  logic                 cnt_tx_flit;
  logic                 cnt_rx_flit;
  logic                 cnt_replay;
  logic                 cnt_nak;
  logic                 cnt_corrected;
  logic                 idle;

  logic                 kept_q;
  logic                 up_q;
  logic [7:0]           cleanup_q;
  lane_map_t            map_q;

  // ===========================================================================
  // Units
  // ===========================================================================

  thc_train u_train (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .phy_rx_i         (phy_rx_i),
      .phy_tx_o         (phy_tx_o),
      .lane_tx_i        (lane_tx),
      .lane_rx_o        (lane_rx),
      .lane_rx_valid_o  (lane_rx_valid),
      .enable_i         (1'b1),
      .retrain_i        (retrain),
      .rx_map_i         (map_q),
      .lane_en_i        ('1),
      .peer_rx_map_o    (peer_rx_map),
      .lock_fail_o      (lock_fail),
      .fault_o          (),
      .fault_lane_o     (),
      .fault_half_o     (),
      .state_kept_i     (kept_q),
      .peer_state_kept_o(peer_state_kept),
      .peer_valid_o     (peer_valid),
      .hold_i           (cleanup_q != 0),
      .seq_valid_i      (kept_q),
      .last_good_i      ({8'h00, last_good}),
      .peer_seq_valid_o (peer_seq_valid),
      .peer_last_good_o (peer_last_good),
      .up_o             (up),
      .train_err_o      (train_err),
      .reversed_o       (reversed)
  );

  thc_lane u_lane (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tx_valid_i        (llr_tx_valid),
      .tx_payload_i      (llr_tx_payload),
      .tx_ready_o        (lane_tx_ready),
      .lane_tx_o         (lane_tx),
      .lane_rx_i         (lane_rx),
      .lane_rx_valid_i   (lane_rx_valid),
      .rx_valid_o        (lane_rx_valid_out),
      .rx_payload_o      (lane_rx_payload),
      .rx_corrected_o    (rx_corrected),
      .rx_uncorrectable_o(rx_uncorrectable),
      .dlv_valid_i       (dlv_valid),
      .dlv_seq_i         (dlv_seq),
      .exp_seq_i         (exp_seq),
      .lc_tx_o           (lc_tx),
      .lc_rx_valid_i     (lc_rx_valid),
      .lc_rx_i           (lc_rx),
      .tx_map_init_i     (peer_rx_map),
      .rx_map_init_i     (map_q),
      .rx_map_o          (rx_map),
      .tx_map_o          (tx_map),
      .cfg_window_i      (16'd4096),
      .cfg_threshold_i   (8'd4),
      .cfg_check_len_i   (16'd2048),
      .col_err_o         (col_err),
      .lane_fault_o      (lane_fault),
      .lane_fault_idx_o  (lane_fault_idx)
  );

  thc_llr u_llr (
      .clk_i             (clk_i),
      .rst_ni            (llr_rst_n),
      .tx_valid_i        (src_valid),
      .tx_slots_i        (src_slots),
      .tx_ready_o        (src_ready),
      .tx_valid_o        (llr_tx_valid),
      .tx_payload_o      (llr_tx_payload),
      .tx_ready_i        (lane_tx_ready),
      .lc_tx_i           (lc_tx),
      .rx_valid_i        (lane_rx_valid_out),
      .rx_payload_i      (lane_rx_payload),
      .rx_uncorrectable_i(rx_uncorrectable),
      .rx_corrected_i    (rx_corrected),
      .resume_i          (kept_q),
      .peer_last_good_i  (peer_last_good[0]),
      .down_cause_o      (),
      .dlv_valid_o       (dlv_valid),
      .dlv_slots_o       (dlv_slots),
      .dlv_seq_o         (dlv_seq),
      .exp_seq_o         (exp_seq),
      .lc_rx_valid_o     (lc_rx_valid),
      .lc_rx_o           (lc_rx),
      .up_i              (up),
      .link_down_o       (link_down),
      .retrain_o         (retrain),
      .last_good_o       (last_good),
      .cfg_ack_timeout_i (16'd512),
      .cfg_replay_limit_i(8'd8),
      .cfg_undec_limit_i (8'd64),
      .cnt_tx_flit_o     (cnt_tx_flit),
      .cnt_rx_flit_o     (cnt_rx_flit),
      .cnt_replay_o      (cnt_replay),
      .cnt_nak_o         (cnt_nak),
      .cnt_corrected_o   (cnt_corrected),
      .idle_o            (idle)
  );

  // ===========================================================================
  // Transaction state owner
  // ===========================================================================

  // Stands in for route's peer-lost cleanup. The llr has no flush input, so
  // the cleanup clears its sequence state with its reset while training holds.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q    <= 1'b0;
      up_q      <= 1'b0;
      cleanup_q <= '0;
    end else begin
      up_q <= up;
      if (cleanup_q != 0) begin
        cleanup_q <= cleanup_q - 8'd1;
        if (cleanup_q == 8'd1) kept_q <= 1'b0;
      end else if (kept_q && !up && peer_valid && !peer_state_kept) begin
        cleanup_q <= 8'(CleanupCycles);
      end else if (up && !up_q) begin
        kept_q <= 1'b1;
      end
    end
  end

  assign llr_rst_n = rst_ni && !(cleanup_q > 8'd4);

  // ===========================================================================
  // Receive lane map register
  // ===========================================================================

  function automatic int unsigned failed_lanes(lane_vec_t lanes);
    int unsigned count = 0;
    for (int i = 0; i < NumCols; i++) count += int'(lanes[i]);
    return count;
  endfunction

  function automatic int unsigned first_failed(lane_vec_t lanes);
    for (int i = 0; i < NumCols; i++) if (lanes[i]) return i;
    return 0;
  endfunction

  // Follows the lane unit while up and is advertised in training. A single
  // lane that failed training is put on the spare here, because neither unit
  // has a port that carries the training lane map to the lane unit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_q <= LaneMapStraight;
    end else if (lane_rx_valid) begin
      map_q <= rx_map;
    end else if (!up && !map_q.spare_used && failed_lanes(lock_fail) == 1) begin
      map_q.spare_used <= 1'b1;
      map_q.spare_col  <= LaneIdxW'(first_failed(lock_fail));
    end
  end

  // ===========================================================================
  // Event counts and port checks
  // ===========================================================================

  longint unsigned      cycle            = 0;
  int unsigned          n_accepted       = 0;
  int unsigned          n_delivered      = 0;
  int unsigned          n_rx_flit        = 0;
  int unsigned          n_flits_in       = 0;
  int unsigned          n_link_down      = 0;
  int unsigned          n_replay         = 0;
  int unsigned          n_nak            = 0;
  int unsigned          n_corrected_llr  = 0;
  int unsigned          n_corrected_lane = 0;
  int unsigned          n_uncorrectable  = 0;
  int unsigned          n_up             = 0;
  int unsigned          n_train_err      = 0;
  int unsigned          n_lane_fault     = 0;
  int unsigned          n_cleanup        = 0;
  int unsigned          last_fault_idx   = 0;
  lane_vec_t            lock_fail_seen   = '0;
  longint unsigned      last_down_cycle  = 0;
  longint unsigned      last_up_cycle    = 0;
  int unsigned          errors           = 0;
  string                first_error      = "";
  longint unsigned      first_error_cycle = 0;

  // event trace
  bit                   trace            = $test$plusargs("trace");
  lane_map_t            trace_rx_map     = LaneMapStraight;
  lane_map_t            trace_tx_map     = LaneMapStraight;
  logic [LaneCodeW-1:0] trace_lc_tx      = '0;
  logic [LaneCodeW-1:0] trace_lc_rx      = '0;

  function automatic void port_error(string message);
    errors++;
    if (errors == 1) begin
      first_error       = $sformatf("%m: %s", message);
      first_error_cycle = cycle;
    end
    if (errors <= 10) $display("ERROR %m: %s", message);
  endfunction

  always @(posedge clk_i) begin
    cycle++;

    // nothing is taken or delivered while the logic behind the port is in reset
    if (!rst_ni || !llr_rst_n) begin
      if (src_ready === 1'b1) port_error("tx_ready_o high in reset");
      if (dlv_valid === 1'b1) port_error("dlv_valid_o high in reset");
    end
    if (!rst_ni && up === 1'b1) port_error("up_o high in reset");

    if (rst_ni && llr_rst_n) begin
      if ($isunknown(src_ready) || $isunknown(dlv_valid) || $isunknown(llr_tx_valid) ||
          $isunknown(link_down) || $isunknown(retrain)) begin
        port_error("llr handshake or status unknown after reset");
      end
      if ($isunknown(up) || $isunknown(lane_rx_valid)) port_error("train status unknown after reset");
      if (src_valid && src_ready) n_accepted++;
      if (dlv_valid) n_delivered++;
      if (cnt_rx_flit) n_rx_flit++;
      if (cnt_replay) begin
        n_replay++;
        if (trace && n_replay <= 40) $display("%0d %m: replay", cycle);
      end
      if (cnt_nak) begin
        n_nak++;
        if (trace && n_nak <= 40) $display("%0d %m: NAK sent", cycle);
      end
      if (cnt_corrected) n_corrected_llr++;
      if (link_down) begin
        n_link_down++;
        if (trace) $display("%0d %m: link down", cycle);
        last_down_cycle = cycle;
      end
    end

    if (rst_ni) begin
      if (lane_rx_valid) n_flits_in++;
      if (lane_rx_valid_out && rx_corrected) begin
        n_corrected_lane++;
        if (trace) $display("%0d %m: corrected, col_err %05h", cycle, col_err);
      end
      if (lane_rx_valid_out && rx_uncorrectable) begin
        n_uncorrectable++;
        if (trace && n_uncorrectable <= 40) $display("%0d %m: uncorrectable flit, col_err %05h", cycle, col_err);
      end
      if (up && !up_q) begin
        n_up++;
        if (trace) $display("%0d %m: up, lock_fail %05h peer map %p", cycle, lock_fail, peer_rx_map);
        last_up_cycle = cycle;
        lock_fail_seen |= lock_fail;
        if (kept_q !== peer_state_kept) port_error("plane up with state_kept differing from the peer's");
      end
      if (train_err) n_train_err++;
      if (trace && rx_map != trace_rx_map) $display("%0d %m: rx_map %p", cycle, rx_map);
      if (trace && tx_map != trace_tx_map) $display("%0d %m: tx_map %p", cycle, tx_map);
      if (trace && lc_tx != trace_lc_tx) $display("%0d %m: lc_tx %02h", cycle, lc_tx);
      if (trace && lc_rx_valid && lc_rx != trace_lc_rx) $display("%0d %m: lc_rx %02h", cycle, lc_rx);
      trace_rx_map = rx_map;
      trace_tx_map = tx_map;
      trace_lc_tx  = lc_tx;
      if (lc_rx_valid) trace_lc_rx = lc_rx;
      if (lane_fault) begin
        n_lane_fault++;
        last_fault_idx = int'(lane_fault_idx);
      end
      if (cleanup_q == 8'(CleanupCycles)) n_cleanup++;
    end
  end

  // ===========================================================================
  // Traffic source
  // ===========================================================================

  function automatic slots_t draw_slots();
    slots_t      slots;
    logic [15:0] row;
    if (src_pattern == PatternRows) begin
      // Every slot row carries the same 16 bits, so no lane toggles in rows 4
      // to 62. Slot bit i is payload bit i + 56, in column (i + 56) % 16.
      row = 16'($urandom);
      for (int i = 0; i < SlotBits; i++) slots[i] = row[(i + 8) % PayCols];
      return slots;
    end
    if (src_pattern == PatternRepeat) return repeat_slots;
    return random_slots();
  endfunction

  function automatic slots_t random_slots();
    slots_t      slots;
    int unsigned data_hdr;
    msg_type_e   types[8] = '{MSG_NONE, MSG_RD_SHARED, MSG_RD_UNIQUE, MSG_WB_REQ,
                              MSG_SNP_SHARED, MSG_COMP, MSG_COMP_DATA, MSG_CREDIT};
    for (int i = 0; i < DataBits / 32; i++) slots.data[i*32+:32] = $urandom;
    data_hdr = $urandom % (NumHdrSlots + 1);
    for (int h = 0; h < NumHdrSlots; h++) begin
      slots.hdr[h] = {$urandom, $urandom, $urandom, $urandom};
      slots.hdr[h].mtype    = types[$urandom % 8];
      slots.hdr[h].has_data = (h == data_hdr);
      if (h == data_hdr) slots.hdr[h].mtype = MSG_COMP_DATA;
    end
    return slots;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_valid <= first_offer;
      src_slots <= draw_slots();
    end else if (!src_valid || src_ready) begin
      if (src_enable && ($urandom % 100) < src_percent) begin
        src_valid <= 1'b1;
        src_slots <= draw_slots();
      end else begin
        src_valid <= 1'b0;
      end
    end
  end

endmodule
