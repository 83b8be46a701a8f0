// =============================================================================
// tb_train.sv : two training units back to back through lane channels
// =============================================================================

module tb_train;
  import thc_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned UpBound = 200;  // cycles to up, no failed lane
  localparam int unsigned UpBoundFail = 280;  // cycles to up, failed lanes
  localparam int unsigned UndecLimit = 32;  // llr stand-in, undecodable run
  localparam int unsigned NoRxLimit = 256;  // llr stand-in, up without flits
  localparam int unsigned TrafficLen = 300;
  localparam int unsigned PhaseLimit = 4000;
  localparam int unsigned LaneTxLatency = 2;  // lane unit stand-in, offer to lane_tx_i
  localparam int unsigned GoWait = thc_train_pkg::GoWait;
  localparam int unsigned AckBit = 21;  // block fields, from the specification
  localparam int unsigned ReadyBit = 22;
  localparam int unsigned KeptBit = 23;

  // ===========================================================================
  // Clock, resets and units
  // ===========================================================================

  logic                                          clk;
  logic        [1:0]                             rst_n;
  phy_word_t   [1:0]                             phy_tx;
  phy_word_t   [1:0]                             phy_rx;
  phy_word_t   [1:0]                             lane_tx;
  phy_word_t   [1:0]                             lane_rx;
  logic        [1:0]                             lane_rx_valid;
  logic        [1:0]                             enable;
  phy_word_t                                     offer           [2];
  phy_word_t                                     lane_pipe       [2] [LaneTxLatency];
  logic        [1:0]                             retrain;
  lane_map_t   [1:0]                             rx_map;
  lane_map_t   [1:0]                             peer_rx_map;
  lane_vec_t   [1:0]                             lock_fail;
  logic        [1:0]                             kept;
  logic        [1:0]                             link_kept;
  logic        [1:0]                             peer_kept;
  logic        [1:0]                             peer_valid;
  logic        [1:0]                             hold;
  logic        [1:0]                             seq_valid;
  seq_t        [1:0][         1:0]               last_good;
  logic        [1:0]                             peer_seq_valid;
  seq_t        [1:0][         1:0]               peer_last_good;
  logic        [1:0]                             up;
  logic        [1:0]                             train_err;
  logic        [1:0]                             train_unaligned;
  logic        [1:0]                             train_no_go;
  logic        [1:0]                             reversed;
  lane_vec_t   [1:0]                             lane_en;
  logic        [1:0]                             fault;
  logic        [1:0][LaneIdxW-1:0]               fault_lane;
  logic        [1:0]                             fault_half;

  // channel c carries side c to side 1-c
  logic        [1:0][NumLanes-1:0][         5:0] offset;
  logic        [1:0][NumLanes-1:0][         2:0] skew;
  logic        [1:0][NumLanes-1:0][LaneIdxW-1:0] source;
  lane_vec_t   [1:0]                             stuck;
  int unsigned                                   delay           [2];
  phy_word_t   [1:0]                             chan_out;

  // bit flips per 1024 words on each wire, only while both sides are down
  int unsigned                                   noise_level;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  for (genvar side = 0; side < 2; side++) begin : g_side
    thc_train #(
        .TxLead(LaneTxLatency)
    ) u_train (
        .clk_i            (clk),
        .rst_ni           (rst_n[side]),
        .phy_rx_i         (phy_rx[side]),
        .phy_tx_o         (phy_tx[side]),
        .lane_tx_i        (lane_tx[side]),
        .lane_rx_o        (lane_rx[side]),
        .lane_rx_valid_o  (lane_rx_valid[side]),
        .enable_i         (enable[side]),
        .retrain_i        (retrain[side]),
        .rx_map_i         (rx_map[side]),
        .lane_en_i        (lane_en[side]),
        .peer_rx_map_o    (peer_rx_map[side]),
        .lock_fail_o      (lock_fail[side]),
        .fault_o          (fault[side]),
        .fault_lane_o     (fault_lane[side]),
        .fault_half_o     (fault_half[side]),
        .state_kept_i     (kept[side]),
        .link_kept_o      (link_kept[side]),
        .peer_state_kept_o(peer_kept[side]),
        .peer_valid_o     (peer_valid[side]),
        .hold_i           (hold[side]),
        .seq_valid_i      (seq_valid[side]),
        .last_good_i      (last_good[side]),
        .peer_seq_valid_o (peer_seq_valid[side]),
        .peer_last_good_o (peer_last_good[side]),
        .up_o             (up[side]),
        .train_err_o      (train_err[side]),
        .train_unaligned_o(train_unaligned[side]),
        .train_no_go_o    (train_no_go[side]),
        .reversed_o       (reversed[side])
    );

    tb_train_chan u_chan (
        .clk_i   (clk),
        .in_i    (phy_tx[side]),
        .offset_i(offset[side]),
        .skew_i  (skew[side]),
        .source_i(source[side]),
        .stuck_i (stuck[side]),
        .noise_i ((up == 2'b00) ? noise_level : 0),
        .delay_i (delay[side]),
        .out_o   (chan_out[1-side])
    );
  end

  // ===========================================================================
  // Peer model
  // ===========================================================================

  // In place of side 1, the model sends side 0 straight, aligned blocks with
  // the fields below and never a go block.
  logic            model_on;
  logic            model_ready;
  logic            model_ack;
  logic            model_kept;
  logic      [3:0] model_frame_q = '0;
  phy_word_t       model_tx_q;

  always_ff @(posedge clk) begin
    model_frame_q <= model_frame_q + 1'b1;
    for (int lane = 0; lane < NumLanes; lane++) begin
      logic [63:0] word;
      word           = '0;
      word[15:0]     = 16'hC5A3;
      word[20:16]    = 5'(lane);
      word[AckBit]   = model_ack;
      word[ReadyBit] = model_ready;
      word[KeptBit]  = model_kept;
      word[37:26]    = LaneMapStraight;
      word[45:38]    = last_good[1][0];
      word[53:46]    = last_good[1][1];
      word[54]       = seq_valid[1];
      word[55]       = (model_frame_q == '0);
      word[63:56]    = ref_crc8(72'(word[55:0]), 56);
      model_tx_q[lane] <= word;
    end
  end

  assign phy_rx[0] = model_on ? model_tx_q : chan_out[0];
  assign phy_rx[1] = chan_out[1];

  // ===========================================================================
  // Reference functions
  // ===========================================================================

  // bit-serial CRC-8, polynomial 0x07, zero start, most significant bit first
  function automatic logic [7:0] ref_crc8(logic [71:0] data, int unsigned bits);
    logic [7:0] crc;
    crc = 8'h00;
    for (int i = bits - 1; i >= 0; i--) begin
      if (crc[7] ^ data[i]) begin
        crc = (crc << 1) ^ 8'h07;
      end else begin
        crc = crc << 1;
      end
    end
    return crc;
  endfunction

  // map rule of "Plane training", section 6, written from its text
  function automatic lane_map_t ref_map(lane_map_t map, lane_vec_t fail);
    int        out_list [$];
    lane_vec_t kept_out;
    lane_map_t result;
    kept_out = '0;
    if (map.spare_used) kept_out[map.spare_col] = 1'b1;
    if (map.half) kept_out[map.half_bad] = 1'b1;
    if ((fail & ~kept_out) == '0) return map;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (fail[lane] || kept_out[lane]) out_list.push_back(lane);
    end
    result = LaneMapStraight;
    if (out_list.size() == 1) begin
      if (out_list[0] != SpareLane) begin
        result.spare_used = 1'b1;
        result.spare_col  = out_list[0];
      end
    end else if (out_list.size() == 2) begin
      if (out_list[1] == SpareLane) begin
        result.half     = 1'b1;
        result.half_bad = out_list[0];
      end else begin
        result.spare_used = 1'b1;
        result.spare_col  = out_list[0];
        result.half       = 1'b1;
        result.half_bad   = out_list[1];
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Channel settings
  // ===========================================================================

  lane_vec_t [1:0] exp_fail;
  lane_vec_t [1:0] zero_lanes;
  logic      [1:0] exp_reversed;
  logic      [1:0] exp_error;

  // order: 0 straight, 1 reversed, 2 two lanes swapped, 3 rotated
  task automatic set_channel(int side, int order, int num_stuck);
    int        rev;
    lane_vec_t wires;
    int        a;
    int        b;
    rev = (order == 1) || ($urandom_range(1) == 1 && order != 3);
    for (int wire_idx = 0; wire_idx < NumLanes; wire_idx++) begin
      offset[side][wire_idx] = 6'($urandom_range(63));
      skew[side][wire_idx]   = 3'($urandom_range(4));
      source[side][wire_idx] = rev ? LaneIdxW'(SpareLane - wire_idx) : LaneIdxW'(wire_idx);
      if (order == 3) source[side][wire_idx] = LaneIdxW'((wire_idx + 1) % NumLanes);
    end
    if (order == 2) begin
      a = $urandom_range(NumLanes - 1);
      b = (a + 1 + $urandom_range(NumLanes - 2)) % NumLanes;
      source[side][a] = rev ? LaneIdxW'(SpareLane - b) : LaneIdxW'(b);
      source[side][b] = rev ? LaneIdxW'(SpareLane - a) : LaneIdxW'(a);
    end
    wires = '0;
    while (num_stuck > 0) begin
      a = $urandom_range(NumLanes - 1);
      if (!wires[a]) begin
        wires[a] = 1'b1;
        num_stuck--;
      end
    end
    if (order == 2) begin
      wires[a] = 1'b1;
      wires[b] = 1'b1;
    end
    stuck[side] = (order == 2) ? '0 : wires;
    if (order == 2) begin
      stuck[side] = '0;
    end
    // failed wires seen by the receiver, in transmit lane numbering
    exp_fail[1-side] = '0;
    for (int wire_idx = 0; wire_idx < NumLanes; wire_idx++) begin
      if (wires[wire_idx]) begin
        exp_fail[1-side][rev?SpareLane-wire_idx : wire_idx] = 1'b1;
      end
    end
    zero_lanes[1-side] = (order == 2) ? '0 : exp_fail[1-side];
    exp_reversed[1-side] = rev[0];
    exp_error[1-side]    = (order == 3) || ($countones(exp_fail[1-side]) > 2);
  endtask

  // ===========================================================================
  // Top-level stand-ins: state kept, cleanup and the retry unit
  // ===========================================================================

  int unsigned       cleanup_left  [2];
  int unsigned       cleanups      [2];
  int unsigned       undec_run     [2];
  int unsigned       no_rx_run     [2];
  int unsigned       llr_retrains  [2];
  logic        [1:0] up_q;
  logic        [1:0] hold_q;
  logic        [1:0] llr_retrain;
  logic        [1:0] tb_retrain;
  logic        [1:0] cleanup_hold;
  logic        [1:0] tb_hold;
  logic        [1:0] no_rx_retrain;

  // A side whose other plane is up is kept and sees no peer report empty.
  logic        [1:0] other_up;

  assign retrain = llr_retrain | tb_retrain;
  assign hold    = cleanup_hold | tb_hold;

  always_ff @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      up_q[side]   <= up[side];
      hold_q[side] <= hold[side];
      if (!rst_n[side]) begin
        kept[side]         <= 1'b0;
        cleanup_hold[side] <= 1'b0;
        cleanup_left[side] <= 0;
      end else if (cleanup_hold[side]) begin
        if (cleanup_left[side] == 0) begin
          cleanup_hold[side] <= 1'b0;
          kept[side] <= 1'b0;
        end else begin
          cleanup_left[side] <= cleanup_left[side] - 1;
        end
      end else if (kept[side] && peer_valid[side] && !peer_kept[side] && !up[side] &&
                   !other_up[side]) begin
        cleanup_hold[side] <= 1'b1;
        cleanup_left[side] <= $urandom_range(5, 40);
        cleanups[side]++;
      end else if ((up[side] && !up_q[side]) || other_up[side]) begin
        kept[side] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  phy_word_t   sent   [2] [$];
  int unsigned checked[2];
  int unsigned errors;
  string       phase;

  // The retry stand-in offers a word every cycle, and the lane stand-in
  // passes it to lane_tx_i after the encoder latency.
  always_ff @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        offer[side][lane] <= {$urandom, $urandom};
      end
      lane_pipe[side][0] <= offer[side];
      for (int stage = 1; stage < LaneTxLatency; stage++) begin
        lane_pipe[side][stage] <= lane_pipe[side][stage-1];
      end
    end
  end

  always_comb begin
    for (int side = 0; side < 2; side++) begin
      lane_tx[side] = lane_pipe[side][LaneTxLatency-1];
    end
  end

  always @(posedge clk) begin
    llr_retrain <= '0;
    for (int side = 0; side < 2; side++) begin
      int peer;
      peer = 1 - side;

      // transmit side: a new flit 0 starts a new queue, and a reset loses
      // what was still in the transmit register
      if ((up[side] && !up_q[side]) || !rst_n[side]) sent[side].delete();
      if (up[side]) sent[side].push_back(offer[side]);

      // the words offered in the last cycles of up never reach the mux
      if (!up[side] && up_q[side]) begin
        for (int stage = 0; stage < LaneTxLatency && sent[side].size() != 0; stage++) begin
          void'(sent[side].pop_back());
        end
      end

      // receive side
      if (lane_rx_valid[side] && sent[peer].size() != 0) begin
        phy_word_t expect_word;
        expect_word = sent[peer].pop_front();
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (lock_fail[side][lane]) begin
            if (zero_lanes[side][lane] && lane_rx[side][lane] != '0) begin
              $error("%s: side %0d failed lane %0d not zero", phase, side, lane);
              errors++;
            end
          end else if (lane_rx[side][lane] !== expect_word[lane]) begin
            $error("%s: side %0d lane %0d got %h expected %h", phase, side, lane,
                   lane_rx[side][lane], expect_word[lane]);
            errors++;
          end
        end
        checked[side]++;
        undec_run[side] = 0;
      end else if (lane_rx_valid[side]) begin
        undec_run[side]++;
      end else begin
        undec_run[side] = 0;
      end

      // retry unit stand-in: a run of flits that cannot be decoded, or no
      // flits at all while up, takes the plane down
      if (up[side] && !lane_rx_valid[side]) no_rx_run[side]++;
      else no_rx_run[side] = 0;
      if (undec_run[side] == UndecLimit || (no_rx_retrain[side] && no_rx_run[side] == NoRxLimit)) begin
        llr_retrain[side] <= 1'b1;
        llr_retrains[side]++;
        undec_run[side] = 0;
        no_rx_run[side] = 0;
      end
    end
  end

  // ===========================================================================
  // Link-up checks
  // ===========================================================================

  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      if (up[side] && !up_q[side]) begin
        if (hold_q[side]) begin
          $error("%s: side %0d went up during cleanup", phase, side);
          errors++;
        end
        if (peer_kept[side] !== link_kept[side]) begin
          $error("%s: side %0d went up with state %0b, peer %0b", phase, side, link_kept[side],
                 peer_kept[side]);
          errors++;
        end
        if (peer_rx_map[side] !== ref_map(rx_map[1-side], exp_fail[1-side])) begin
          $error("%s: side %0d peer map %h expected %h", phase, side, peer_rx_map[side], ref_map(
                 rx_map[1-side], exp_fail[1-side]));
          errors++;
        end
        if (peer_last_good[side] !== last_good[1-side] ||
            peer_seq_valid[side] !== seq_valid[1-side]) begin
          $error("%s: side %0d peer sequence fields wrong", phase, side);
          errors++;
        end
        if (lock_fail[side] !== exp_fail[side] || reversed[side] !== exp_reversed[side]) begin
          $error("%s: side %0d lock_fail %h reversed %0b expected %h %0b", phase, side,
                 lock_fail[side], reversed[side], exp_fail[side], exp_reversed[side]);
          errors++;
        end
      end
    end
  end

  // ===========================================================================
  // Lane faults reported at training
  // ===========================================================================

  // The reports of the latest lane evaluation are kept and compared at
  // link-up with the enabled failed lanes that the held map did not leave out.
  lane_vec_t   [1:0] reported;
  int unsigned       reports  [2];

  function automatic lane_vec_t held_out(lane_map_t map);
    lane_vec_t lanes;
    lanes = '0;
    if (map.spare_used) lanes[map.spare_col] = 1'b1;
    if (map.half) lanes[map.half_bad] = 1'b1;
    return lanes;
  endfunction

  for (genvar side = 0; side < 2; side++) begin : g_report
    always @(posedge clk) begin
      if (g_side[side].u_train.state_q == 4'd5) begin
        reported[side] = '0;
      end else if (fault[side]) begin
        if (reported[side][fault_lane[side]]) begin
          $error("%s: side %0d lane %0d reported twice", phase, side, fault_lane[side]);
          errors++;
        end
        if (fault_half[side] !== ref_map(rx_map[side], exp_fail[side]).half) begin
          $error("%s: side %0d lane %0d reported with half %0b", phase, side, fault_lane[side],
                 fault_half[side]);
          errors++;
        end
        reported[side][fault_lane[side]] = 1'b1;
        reports[side]++;
      end
      if (up[side] && !up_q[side]) begin
        lane_vec_t expected;
        expected = exp_fail[side] & ~held_out(rx_map[side]) & lane_en[side];
        if (reported[side] !== expected) begin
          $error("%s: side %0d reported lanes %h at training, %h expected", phase, side,
                 reported[side], expected);
          errors++;
        end
      end
    end
  end

  // transmitted training blocks, checked against the reference CRC
  logic [1:0] live_q;

  always_ff @(posedge clk) begin
    live_q <= rst_n & enable;
  end

  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      if (rst_n[side] && enable[side] && !up[side] && live_q[side] && !up_q[side]) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          logic [63:0] word;
          word = phy_tx[side][lane];
          if (word == '0) continue;
          if (word[15:0] != 16'hC5A3 && word[15:0] != 16'h3A5C) begin
            $error("%s: side %0d lane %0d bad marker %h", phase, side, lane, word[15:0]);
            errors++;
          end
          if (word[20:16] != lane || word[63:56] != ref_crc8(72'(word[55:0]), 56)) begin
            $error("%s: side %0d lane %0d bad lane field or check %h", phase, side, lane, word);
            errors++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic wait_up(int bound, string what);
    int cycles;
    cycles = 0;
    while (!(lane_rx_valid == 2'b11 && up == 2'b11)) begin
      @(posedge clk);
      cycles++;
      if (cycles > bound) begin
        $error("%s: %s not up within %0d cycles", phase, what, bound);
        errors++;
        return;
      end
    end
    $display("%s: %s up after %0d cycles", phase, what, cycles);
  endtask

  task automatic traffic(int cycles);
    int start[2];
    start[0] = checked[0];
    start[1] = checked[1];
    repeat (cycles) @(posedge clk);
    if (checked[0] - start[0] < cycles - 20 || checked[1] - start[1] < cycles - 20) begin
      $error("%s: too few words checked (%0d, %0d)", phase, checked[0] - start[0],
             checked[1] - start[1]);
      errors++;
    end
  endtask

  task automatic fresh_start(int order0, int stuck0, int order1, int stuck1);
    @(negedge clk);
    rst_n  = 2'b00;
    enable = 2'b00;
    set_channel(0, order0, stuck0);
    set_channel(1, order1, stuck1);
    lane_en = '1;
    for (int side = 0; side < 2; side++) begin
      rx_map[side] = LaneMapStraight;
      // a kept spare plus two failed lanes is a training error, which only
      // the error phases want
      if ($urandom_range(3) == 0 && $countones(exp_fail[side]) < 2) begin
        rx_map[side].spare_used = 1'b1;
        rx_map[side].spare_col  = LaneIdxW'($urandom_range(16));
      end
      seq_valid[side]    = 1'($urandom);
      last_good[side][0] = seq_t'($urandom);
      last_good[side][1] = seq_t'($urandom);
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 2'b11;
    @(negedge clk);
    enable = 2'b11;
  endtask

  // side's transmitted block, lane 0: a training block with ack_seen
  function automatic logic acking(int side);
    return phy_tx[side][0][15:0] == 16'hC5A3 && phy_tx[side][0][AckBit];
  endfunction

  // side 0 against the peer model, with side 1 off
  task automatic model_start(logic ready, logic ack, logic state);
    model_ready = ready;
    model_ack   = ack;
    model_kept  = state;
    model_on    = 1'b1;
    fresh_start(0, 0, 0, 0);
    enable[1]       = 1'b0;
    rx_map[1]       = LaneMapStraight;
    exp_reversed[0] = 1'b0;
  endtask

  task automatic wait_side_up(int side, int bound, string what);
    int cycles;
    cycles = 0;
    while (!up[side]) begin
      @(posedge clk);
      cycles++;
      if (cycles > bound) begin
        $error("%s: side %0d not up within %0d cycles %s", phase, side, bound, what);
        errors++;
        return;
      end
    end
  endtask

  int unsigned err_seen[2];
  int unsigned unaligned_seen[2];
  int unsigned no_go_seen[2];
  int unsigned rejected;

  // offsets that failed their check, read from the lock units for the log
  for (genvar side = 0; side < 2; side++) begin : g_peek
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      always @(posedge clk) begin
        if (g_side[side].u_train.g_lock[lane].u_lock.state_q == 2'd2 &&
            !g_side[side].u_train.g_lock[lane].u_lock.good_q) begin
          rejected++;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      if (train_err[side]) err_seen[side]++;
      if (train_unaligned[side]) unaligned_seen[side]++;
      if (train_no_go[side]) no_go_seen[side]++;
      if ((train_unaligned[side] || train_no_go[side]) && !train_err[side]) begin
        $error("side %0d: error context without a training error", side);
        errors++;
      end
    end
  end

  initial begin
    int side;
    errors        = 0;
    reported      = '0;
    reports       = '{0, 0};
    lane_en       = '1;
    tb_retrain    = '0;
    tb_hold       = '0;
    noise_level   = 0;
    rst_n         = 2'b00;
    enable        = 2'b00;
    stuck         = '0;
    delay         = '{0, 0};
    model_on      = 1'b0;
    model_ready   = 1'b0;
    model_ack     = 1'b0;
    model_kept    = 1'b0;
    other_up      = '0;
    no_rx_retrain = '1;

    if (ref_crc8(72'h31_32_33_34_35_36_37_38_39, 72) != 8'hF4) begin
      $error("reference CRC-8 fails its check value");
      errors++;
    end

    phase = "clean";
    fresh_start(0, 0, 0, 0);
    wait_up(UpBound, "both sides");
    traffic(TrafficLen);

    phase = "noisy training";
    noise_level = 16;
    fresh_start(0, 0, 0, 0);
    wait_up(UpBound, "both sides");
    noise_level = 0;
    traffic(TrafficLen);

    phase = "retrain";
    side  = $urandom_range(1);
    @(posedge clk);
    tb_retrain[side] <= 1'b1;
    @(posedge clk);
    tb_retrain[side] <= 1'b0;
    repeat (4) @(posedge clk);
    wait_up(UpBound + UndecLimit + 40, "after retrain");
    traffic(TrafficLen);
    if (llr_retrains[1-side] == 0) begin
      $error("%s: the far side never retrained", phase);
      errors++;
    end

    phase = "reset";
    side  = $urandom_range(1);
    @(negedge clk);
    rst_n[side] = 1'b0;
    repeat (3) @(negedge clk);
    rst_n[side] = 1'b1;
    repeat (4) @(posedge clk);
    wait_up(UpBound + UndecLimit + 80, "after one-side reset");
    traffic(TrafficLen);
    if (cleanups[1-side] == 0) begin
      $error("%s: the kept side ran no cleanup", phase);
      errors++;
    end

    phase = "one stuck lane";
    fresh_start(0, 1, 0, 0);
    wait_up(UpBoundFail, "both sides");
    traffic(TrafficLen);

    phase = "disabled lane";
    fresh_start(0, 1, 0, 1);
    lane_en[1] = ~exp_fail[1];
    wait_up(UpBoundFail, "both sides");
    traffic(TrafficLen);
    if (reports[0] == 0) begin
      $error("%s: the enabled failed lane was not reported", phase);
      errors++;
    end

    phase = "two stuck lanes";
    fresh_start(0, 2, 0, 1);
    tb_retrain = '0;
    wait_up(UpBoundFail, "both sides");
    traffic(TrafficLen);

    phase = "swapped pair";
    fresh_start(2, 0, 0, 0);
    wait_up(UpBoundFail, "both sides");
    traffic(TrafficLen);

    phase = "lane lost in training";
    fresh_start(0, 0, 0, 0);
    wait (g_side[1].u_train.state_q == 4'd6);
    @(negedge clk);
    begin
      int wire_idx;
      wire_idx = $urandom_range(NumLanes - 1);
      stuck[0][wire_idx] = 1'b1;
      exp_fail[1][exp_reversed[1]?SpareLane-wire_idx : wire_idx] = 1'b1;
      zero_lanes[1] = exp_fail[1];
      rx_map[1] = LaneMapStraight;
    end
    wait_up(UpBoundFail, "both sides");
    traffic(TrafficLen);

    phase = "false markers";
    fresh_start(0, 0, 0, 0);
    for (int side = 0; side < 2; side++) begin
      last_good[side] = {8'hC5, 8'hA3};
    end
    // side 1 starts its hunt with the marker copy already in every window
    enable[1] = 1'b0;
    rejected  = 0;
    repeat (20) @(negedge clk);
    enable[1] = 1'b1;
    wait_up(UpBound, "both sides");
    if (rejected == 0) begin
      $error("%s: no offset was rejected", phase);
      errors++;
    end
    traffic(TrafficLen);
    $display("%s: %0d offsets rejected", phase, rejected);

    phase = "hold";
    fresh_start(0, 0, 0, 0);
    side = $urandom_range(1);
    tb_hold[side] = 1'b1;
    repeat (UpBound) @(posedge clk);
    if (up != 2'b00) begin
      $error("%s: up while side %0d holds", phase, side);
      errors++;
    end
    tb_hold[side] = 1'b0;
    wait_up(UpBound, "both sides");
    traffic(TrafficLen);

    // The side whose receive channel is slow decides last. Its other plane
    // comes up and makes it kept after the peer has gone up on its ack. The
    // llr stand-in's retrain without flits is off, as link retry has none.
    phase = "kept during ack";
    no_rx_retrain = '0;
    for (int wiring = 0; wiring < 4; wiring++) begin
      int late;
      int cycles;
      int retrains;
      late          = $urandom_range(1);
      delay[late]   = $urandom_range(3);
      delay[1-late] = $urandom_range(12, 30);
      retrains      = llr_retrains[0] + llr_retrains[1];
      err_seen      = '{0, 0};
      fresh_start(0, 0, 0, 0);
      cycles = 0;
      while (!(up[1-late] && !up[late] && acking(
          late
      )) && cycles <= UpBound) begin
        @(posedge clk);
        cycles++;
      end
      if (cycles > UpBound) begin
        $error("%s: wiring %0d, side %0d was not acking after the peer went up", phase, wiring,
               late);
        errors++;
      end
      @(negedge clk);
      other_up[late] = 1'b1;
      $display("%s: delays %0d and %0d, side %0d kept after %0d cycles", phase, delay[0], delay[1],
               late, cycles);
      wait_up(UpBound, "both sides");
      if (link_kept[late] !== 1'b0 || kept[late] !== 1'b1) begin
        $error("%s: side %0d linked with state %0b, kept %0b", phase, late, link_kept[late],
               kept[late]);
        errors++;
      end
      traffic(TrafficLen);
      if (llr_retrains[0] + llr_retrains[1] != retrains || err_seen[0] + err_seen[1] != 0) begin
        $error("%s: retrains or training errors on the way up", phase);
        errors++;
      end
      @(negedge clk);
      other_up = '0;
    end
    delay = '{0, 0};

    // A peer that acks and never sends its go block
    phase = "no go from peer";
    err_seen = '{0, 0};
    no_go_seen = '{0, 0};
    model_start(1'b1, 1'b1, 1'b0);
    wait_side_up(0, UpBound, "on the model's ack");
    begin
      int cycles;
      cycles = 0;
      while (up[0] && cycles <= GoWait + 40) begin
        @(posedge clk);
        cycles++;
      end
      if (up[0] || cycles < GoWait) begin
        $error("%s: side 0 up for %0d cycles without the peer's go block", phase, cycles);
        errors++;
      end else begin
        $display("%s: side 0 trained again after %0d cycles up", phase, cycles);
      end
      repeat (2) @(posedge clk);
      if (no_go_seen[0] != 1 || err_seen[0] != 1) begin
        $error("%s: %0d training errors, %0d for a missing go block, 1 expected", phase,
               err_seen[0], no_go_seen[0]);
        errors++;
      end
    end
    // up again once the cleanup has made it empty like the model
    wait_side_up(0, UpBound + 80, "after the go wait");
    @(negedge clk);
    enable[0] = 1'b0;
    model_on = 1'b0;

    // A held ack stays while the model shows the state it matched and falls
    // when the model shows another.
    phase = "peer shows other state";
    model_start(1'b0, 1'b0, 1'b0);
    repeat (UpBound) @(posedge clk);
    if (acking(0)) begin
      $error("%s: ack without the peer ready", phase);
      errors++;
    end
    model_ready = 1'b1;
    repeat (20) @(posedge clk);
    if (!acking(0) || phy_tx[0][0][KeptBit]) begin
      $error("%s: no ack with state 0 on the model's ready blocks", phase);
      errors++;
    end
    @(negedge clk);
    other_up[0] = 1'b1;
    repeat (40) begin
      @(posedge clk);
      if (!acking(0) || phy_tx[0][0][KeptBit] || up[0]) begin
        $error("%s: held ack not kept with state 0 (ack %0b, state %0b, up %0b)", phase, acking(0),
               phy_tx[0][0][KeptBit], up[0]);
        errors++;
        break;
      end
    end
    @(negedge clk);
    model_kept = 1'b1;
    begin
      int cycles;
      cycles = 0;
      while (acking(
          0
      ) && cycles <= 20) begin
        @(posedge clk);
        cycles++;
      end
      if (cycles > 20) begin
        $error("%s: ack not withdrawn on the model's other state", phase);
        errors++;
      end
      cycles = 0;
      while (!(acking(
          0
      ) && phy_tx[0][0][KeptBit]) && cycles <= 20) begin
        @(posedge clk);
        cycles++;
      end
      if (cycles > 20) begin
        $error("%s: no new ack with state 1", phase);
        errors++;
      end
    end
    model_ack = 1'b1;
    wait_side_up(0, 40, "on the model's ack with state 1");
    if (link_kept[0] !== 1'b1) begin
      $error("%s: side 0 linked with state %0b, 1 expected", phase, link_kept[0]);
      errors++;
    end
    $display("%s: ack held with state 0, withdrawn, up with state %0b", phase, link_kept[0]);
    @(negedge clk);
    enable[0]      = 1'b0;
    model_on       = 1'b0;
    other_up       = '0;
    no_rx_retrain  = '1;

    phase          = "three stuck lanes";
    err_seen       = '{0, 0};
    unaligned_seen = '{0, 0};
    fresh_start(0, 3, 0, 0);
    repeat (PhaseLimit / 4) @(posedge clk);
    if (err_seen[1] == 0 || up != 2'b00 || unaligned_seen[1] != 0) begin
      $error(
          "%s: expected training errors, none unaligned, and no link (errors %0d, unaligned %0d, up %b)",
          phase, err_seen[1], unaligned_seen[1], up);
      errors++;
    end

    phase = "rotated order";
    err_seen = '{0, 0};
    fresh_start(0, 0, 3, 0);
    repeat (PhaseLimit / 4) @(posedge clk);
    if (err_seen[0] == 0 || up != 2'b00) begin
      $error("%s: expected training errors and no link (errors %0d, up %b)", phase, err_seen[0],
             up);
      errors++;
    end

    if (errors == 0) $display("PASS train");
    else $display("FAIL train: %0d errors", errors);
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (40 * PhaseLimit) @(posedge clk);
    $error("watchdog expired in phase %s", phase);
    $display("FAIL train: watchdog in phase %s", phase);
    $finish;
  end

endmodule
