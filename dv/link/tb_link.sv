// =============================================================================
// tb_link.sv : link bench, two sides over one plane
// =============================================================================

module tb_link;

  import thc_pkg::*;
  import tb_link_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned Delay       = 64;
  localparam int unsigned UndecLimit  = 64;
  localparam int unsigned ReplayLimit = 8;
  localparam int unsigned AckTimeout  = 512;
  localparam int unsigned CheckLen    = 2048;
  localparam int unsigned TargetFlits = 65536;
  localparam int unsigned NakWindow   = 4096;

  // random flips of a fault-free plane, per million flits over all 18 lanes
  localparam int unsigned     NoisePpm    = 18_000;
  localparam longint unsigned NoiseCycles = 150_000;

  // change of width with replays under the other map
  localparam int unsigned WidthSpareLane = 3;
  localparam int unsigned WidthHalfLane  = 9;
  localparam int unsigned WidthHitFlits  = 4;

  localparam int unsigned FaultOnes       = 1;
  localparam int unsigned FaultTransition = 2;
  localparam int unsigned KillZero        = 0;
  localparam int unsigned KillNoise       = 1;
  localparam int unsigned PatternRandom   = 0;
  localparam int unsigned PatternRows     = 1;
  localparam int unsigned PatternRepeat   = 2;

  // Bench allowances for pipeline and training time. The specification gives
  // the limits in flits and replays, not the latency around them.
  localparam longint unsigned TrainBound    = 20_000;
  localparam longint unsigned NearDownBound = UndecLimit + 4 * Delay;
  localparam longint unsigned FarDownBound  = (ReplayLimit + 2) * (AckTimeout + 4 * Delay);
  // during a change of width one failing flit in DropRun reaches link retry,
  // and a half-width flit takes two cycles
  localparam int unsigned      DropRun        = 32;
  localparam longint unsigned WidthDownBound = 2 * DropRun * UndecLimit + 4 * Delay;
  localparam longint unsigned StallBound    = 30_000;
  localparam longint unsigned DrainBound    = 40_000;
  localparam longint unsigned CycleLimit    = 400_000;

  // ===========================================================================
  // Clock, resets and the plane
  // ===========================================================================

  logic      clk     = 1'b0;
  logic      por_n   = 1'b0;
  logic      rst_a_n = 1'b0;
  logic      rst_b_n = 1'b0;
  phy_word_t a_tx;
  phy_word_t a_rx;
  phy_word_t b_tx;
  phy_word_t b_rx;

  // bit flips a test adds to what each side sends
  phy_word_t ab_mask = '0;
  phy_word_t ba_mask = '0;

  always #1 clk = ~clk;

  tb_link_side u_a (
      .clk_i   (clk),
      .rst_ni  (rst_a_n),
      .phy_rx_i(a_rx),
      .phy_tx_o(a_tx)
  );

  tb_link_side u_b (
      .clk_i   (clk),
      .rst_ni  (rst_b_n),
      .phy_rx_i(b_rx),
      .phy_tx_o(b_tx)
  );

  thc_backplane #(
      .Delay(Delay),
      .Salt (1)
  ) u_ab (
      .clk_i (clk),
      .rst_ni(por_n),
      .tx_i  (a_tx ^ ab_mask),
      .rx_o  (b_rx)
  );

  thc_backplane #(
      .Delay(Delay),
      .Salt (2)
  ) u_ba (
      .clk_i (clk),
      .rst_ni(por_n),
      .tx_i  (b_tx ^ ba_mask),
      .rx_o  (a_rx)
  );

  // ===========================================================================
  // Scoreboards
  // ===========================================================================

  link_dir_sb      sb_ab         = new("a_to_b");
  link_dir_sb      sb_ba         = new("b_to_a");
  longint unsigned cycle         = 0;
  longint unsigned last_progress = 0;
  int unsigned     errors        = 0;
  string           first_error   = "";
  longint unsigned first_cycle   = 0;
  string           test_name     = "clean";

  function automatic void fail(string message);
    errors++;
    if (errors == 1) begin
      first_error = message;
      first_cycle = cycle;
    end
    $display("ERROR %0d: %s", cycle, message);
  endfunction

  // the final line names the earliest error of any checker
  function automatic void earliest(int unsigned count, longint unsigned when, string message);
    if (count == 0) return;
    if (errors == 0 || when < first_cycle) begin
      first_error = message;
      first_cycle = when;
    end
    errors += count;
  endfunction

  // Set only where the map holds the spare from power-up on. Around a lane
  // change the columns of both maps are driven, so the code is then not read.
  bit spare_code_check = 1'b0;

  function automatic bit code_readable(lane_map_t map);
    if (map == LaneMapStraight) return 1'b1;
    return spare_code_check && map.spare_used && !map.half;
  endfunction

  function automatic code_word_t code_view(phy_word_t lanes, lane_map_t map);
    code_word_t code;
    code = code_word_t'(lanes[NumCols-1:0]);
    if (code_readable(map) && map.spare_used) code[map.spare_col] = lanes[SpareLane];
    return code;
  endfunction

  always @(posedge clk) begin
    cycle++;
    sb_ab.now = cycle;
    sb_ba.now = cycle;

    // transmit side
    if (u_a.llr_rst_n && u_a.src_valid && u_a.src_ready) sb_ab.accept(u_a.src_slots);
    if (u_b.llr_rst_n && u_b.src_valid && u_b.src_ready) sb_ba.accept(u_b.src_slots);
    sb_ab.encode(rst_a_n, u_a.llr_rst_n && u_a.llr_tx_valid && u_a.lane_tx_ready,
                 u_a.llr_tx_payload, u_a.tx_map, u_a.lane_tx, code_view(u_a.lane_tx, u_a.tx_map),
                 code_readable(u_a.tx_map));
    sb_ba.encode(rst_b_n, u_b.llr_rst_n && u_b.llr_tx_valid && u_b.lane_tx_ready,
                 u_b.llr_tx_payload, u_b.tx_map, u_b.lane_tx, code_view(u_b.lane_tx, u_b.tx_map),
                 code_readable(u_b.tx_map));
    if (u_a.llr_rst_n && u_a.llr_tx_valid && u_a.lane_tx_ready) sb_ab.transmit(u_a.llr_tx_payload);
    if (u_b.llr_rst_n && u_b.llr_tx_valid && u_b.lane_tx_ready) sb_ba.transmit(u_b.llr_tx_payload);

    // receive side
    if (u_b.llr_rst_n && u_b.dlv_valid) begin
      sb_ab.deliver(u_b.dlv_slots, u_b.dlv_seq, cycle);
      last_progress = cycle;
    end
    if (u_a.llr_rst_n && u_a.dlv_valid) begin
      sb_ba.deliver(u_a.dlv_slots, u_a.dlv_seq, cycle);
      last_progress = cycle;
    end

    if (sb_ab.outstanding() == 0 && sb_ba.outstanding() == 0) last_progress = cycle;
  end

  // llr resets
  always @(negedge u_a.llr_rst_n) begin
    if (!u_b.llr_rst_n) begin
      sb_ab.restart();
      sb_ba.restart();
    end else begin
      sb_ab.tx_reset();
      sb_ba.rx_reset();
    end
  end

  always @(negedge u_b.llr_rst_n) begin
    if (!u_a.llr_rst_n) begin
      sb_ab.restart();
      sb_ba.restart();
    end else begin
      sb_ba.tx_reset();
      sb_ab.rx_reset();
    end
  end

  // ===========================================================================
  // Training exchange
  // ===========================================================================

  // What a side learns from the peer's training blocks at link-up must match
  // what the peer advertised. Neither side delivers while the plane trains,
  // so the peer's last in-order sequence number is stable then.
  always @(posedge clk) begin
    if (rst_a_n && u_a.up && !u_a.up_q) begin
      if (u_a.peer_rx_map != u_b.map_q) fail("a: peer_rx_map_o differs from the map b advertised");
      if (u_a.peer_seq_valid && u_a.peer_last_good[0] != u_b.last_good) begin
        fail($sformatf("a: peer_last_good_o %0d, b has %0d", u_a.peer_last_good[0], u_b.last_good));
      end
    end
    if (rst_b_n && u_b.up && !u_b.up_q) begin
      if (u_b.peer_rx_map != u_a.map_q) fail("b: peer_rx_map_o differs from the map a advertised");
      if (u_b.peer_seq_valid && u_b.peer_last_good[0] != u_a.last_good) begin
        fail($sformatf("b: peer_last_good_o %0d, a has %0d", u_b.peer_last_good[0], u_a.last_good));
      end
    end
  end

  // ===========================================================================
  // Lane-change codes, a to b direction
  // ===========================================================================

  // b asks and acknowledges, a answers with GO
  int unsigned     watch_col      = 0;
  bit              seen_request   = 1'b0;
  bit              seen_go        = 1'b0;
  bit              seen_ack       = 1'b0;
  longint unsigned request_cycle  = 0;
  bit              seen_half      = 1'b0;
  int unsigned     b_held         = 0;
  int unsigned     half_lane      = 0;

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  always @(posedge clk) begin
    if (cycle > CycleLimit) begin
      fail($sformatf("watchdog: run longer than %0d cycles", CycleLimit));
      finish();
    end
    if (cycle - last_progress > StallBound) begin
      fail($sformatf("watchdog: no delivery for %0d cycles with %0d and %0d flits outstanding",
                     StallBound, sb_ab.outstanding(), sb_ba.outstanding()));
      finish();
    end
  end

  // ===========================================================================
  // Steps
  // ===========================================================================

  task automatic tick(longint unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit both_up();
    return u_a.up === 1'b1 && u_b.up === 1'b1;
  endfunction

  task automatic wait_up(string what);
    longint unsigned start = cycle;
    while (!both_up()) begin
      if (cycle - start > TrainBound) begin
        fail($sformatf("%s: plane not up within %0d cycles", what, TrainBound));
        finish();
      end
      @(posedge clk);
    end
    $display("%0d: plane up (%s) after %0d cycles", cycle, what, cycle - start);
  endtask

  // wait for a new link-down pulse on one side
  task automatic wait_down(string side, int unsigned previous, longint unsigned bound,
                           longint unsigned start);
    int unsigned count;
    count = (side == "a") ? u_a.n_link_down : u_b.n_link_down;
    while (count == previous) begin
      if (cycle - start > bound) begin
        fail($sformatf("side %s: no link_down_o within %0d cycles", side, bound));
        return;
      end
      @(posedge clk);
      count = (side == "a") ? u_a.n_link_down : u_b.n_link_down;
    end
    $display("%0d: side %s link down %0d cycles after the event", cycle, side, cycle - start);
  endtask

  task automatic power_up(bit reversed, int unsigned skew);
    @(negedge clk);
    u_ab.set_reversed(reversed);
    u_ba.set_reversed(reversed);
    u_ab.set_skew_max(skew);
    u_ba.set_skew_max(skew);
    por_n   = 1'b0;
    rst_a_n = 1'b0;
    rst_b_n = 1'b0;
    repeat (8) @(negedge clk);
    por_n   = 1'b1;
    rst_a_n = 1'b1;
    rst_b_n = 1'b1;
    wait_up("power-up");
  endtask

  // let the first flits after link-up pass before errors are counted against a test
  task automatic settle();
    tick(4 * Delay + 100);
    mark_clean_window();
  endtask

  task automatic traffic(int unsigned percent, int unsigned pattern);
    u_a.set_source(1'b1, percent, pattern);
    u_b.set_source(1'b1, percent, pattern);
  endtask

  // stop offering and wait until every accepted flit is delivered
  task automatic drain();
    longint unsigned start = cycle;
    u_a.set_source(1'b0, 0, PatternRandom);
    u_b.set_source(1'b0, 0, PatternRandom);
    while (sb_ab.outstanding() != 0 || sb_ba.outstanding() != 0 || u_a.src_valid || u_b.src_valid)
    begin
      if (cycle - start > DrainBound) begin
        fail($sformatf("not drained after %0d cycles: %0d and %0d flits outstanding", DrainBound,
                       sb_ab.outstanding(), sb_ba.outstanding()));
        return;
      end
      @(posedge clk);
    end

    // every flit delivered, so every flit is acknowledged one round trip later
    tick(4 * Delay);
    if (u_a.idle !== 1'b1 || u_b.idle !== 1'b1) fail("idle_o low after every flit was delivered");
  endtask

  // counts at the start of the window that must be free of errors
  int unsigned base_replay        = 0;
  int unsigned base_nak           = 0;
  int unsigned base_down          = 0;
  int unsigned base_uncorrectable = 0;

  function automatic void mark_clean_window();
    base_replay        = u_a.n_replay + u_b.n_replay;
    base_nak           = u_a.n_nak + u_b.n_nak;
    base_down          = u_a.n_link_down + u_b.n_link_down;
    base_uncorrectable = u_a.n_uncorrectable + u_b.n_uncorrectable;
  endfunction

  function automatic void expect_clean_link(string what);
    int unsigned replays;
    int unsigned naks;
    int unsigned downs;
    int unsigned uncorrectable;
    replays       = u_a.n_replay + u_b.n_replay - base_replay;
    naks          = u_a.n_nak + u_b.n_nak - base_nak;
    downs         = u_a.n_link_down + u_b.n_link_down - base_down;
    uncorrectable = u_a.n_uncorrectable + u_b.n_uncorrectable - base_uncorrectable;
    if (replays != 0) fail($sformatf("%s: %0d replays", what, replays));
    if (naks != 0) fail($sformatf("%s: %0d NAKs", what, naks));
    if (downs != 0) fail($sformatf("%s: %0d link-downs", what, downs));
    if (uncorrectable != 0) fail($sformatf("%s: %0d uncorrectable flits", what, uncorrectable));
  endfunction

  function automatic void expect_delivered(longint unsigned minimum);
    if (sb_ab.delivered < minimum || sb_ba.delivered < minimum) begin
      fail($sformatf("too little traffic: %0d and %0d delivered, %0d wanted", sb_ab.delivered,
                     sb_ba.delivered, minimum));
    end
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_clean();
    power_up(1'b0, 0);
    traffic(70, PatternRandom);
    tick(4000);
    drain();
    expect_clean_link("clean link");
    if (u_a.n_corrected_lane + u_b.n_corrected_lane != 0) fail("corrections on a clean link");
    expect_delivered(1000);
  endtask

  task automatic test_flips();
    int unsigned injected_ab;
    int unsigned injected_ba;
    int unsigned lane_b;
    int unsigned lane_a;
    int unsigned llr_b;
    int unsigned llr_a;
    power_up(1'b0, 4);
    settle();
    traffic(70, PatternRandom);
    tick(500);
    injected_ab = int'(u_ab.cnt_flip_code);
    injected_ba = int'(u_ba.cnt_flip_code);
    lane_b      = u_b.n_corrected_lane;
    lane_a      = u_a.n_corrected_lane;
    llr_b       = u_b.n_corrected_llr;
    llr_a       = u_a.n_corrected_llr;

    // Single flips on code lanes only, so each one must be corrected. Lanes
    // take turns so that none reaches the detector's threshold of 4 per window.
    u_ab.set_flip_spread(1'b1);
    u_ba.set_flip_spread(1'b1);
    u_ab.set_flips(5_000, 1, NumCols);
    u_ba.set_flips(5_000, 1, NumCols);
    tick(16_000);
    u_ab.set_flips(0, 1, NumCols);
    u_ba.set_flips(0, 1, NumCols);
    tick(4 * Delay + 200);

    injected_ab = int'(u_ab.cnt_flip_code) - injected_ab;
    injected_ba = int'(u_ba.cnt_flip_code) - injected_ba;
    lane_b      = u_b.n_corrected_lane - lane_b;
    lane_a      = u_a.n_corrected_lane - lane_a;
    llr_b       = u_b.n_corrected_llr - llr_b;
    llr_a       = u_a.n_corrected_llr - llr_a;
    $display("flips a to b %0d: lane corrected %0d, llr counted %0d", injected_ab, lane_b, llr_b);
    $display("flips b to a %0d: lane corrected %0d, llr counted %0d", injected_ba, lane_a, llr_a);
    if (injected_ab < 40 || injected_ba < 40) fail("too few flips injected");
    if (lane_b != injected_ab || lane_a != injected_ba) fail("corrected flits differ from single flips injected");
    if (u_a.tx_map != LaneMapStraight || u_b.tx_map != LaneMapStraight) fail("lane map changed under spread single flips");
    if (llr_b != injected_ab || llr_a != injected_ba) fail("llr corrected count differs from single flips injected");

    drain();
    expect_clean_link("single flips");
    expect_delivered(1000);
  endtask

  task automatic test_heavy();
    power_up(1'b0, 4);
    traffic(80, PatternRandom);
    tick(300);
    u_ab.set_flips(30_000, 3, NumLanes);
    u_ba.set_flips(30_000, 3, NumLanes);
    u_ab.set_drops(10_000);
    u_ba.set_drops(10_000);
    tick(12_000);
    u_ab.set_flips(0, 1, NumLanes);
    u_ba.set_flips(0, 1, NumLanes);
    u_ab.set_drops(0);
    u_ba.set_drops(0);
    drain();
    if (u_a.n_replay == 0 || u_b.n_replay == 0) fail("no replays under heavy corruption");
    if (u_a.n_nak == 0 || u_b.n_nak == 0) fail("no NAKs under heavy corruption");
    expect_delivered(300);
  endtask

  task automatic test_wrap();
    power_up(1'b0, 0);
    settle();
    traffic(100, PatternRandom);
    tick(3000);
    drain();
    expect_clean_link("sequence wrap");
    expect_delivered(4 * ReplayDepth);
  endtask

  // A lane fault on a to b: the lane must reach the spare within the
  // specification's flit count, and be reported.
  task automatic test_lane_fault(int unsigned kind, int unsigned ppm, int unsigned pattern);
    int unsigned     lane;
    int unsigned     flits_start;
    int unsigned     faults_start;
    longint unsigned spared_at;
    bit              spared;
    bit              reported;

    lane = lane_arg($urandom % NumCols);
    power_up(1'b0, 4);
    traffic(70, pattern);
    tick(300);
    $display("%0d: fault kind %0d on lane %0d, %0d ppm of flits", cycle, kind, lane, ppm);
    flits_start  = u_b.n_flits_in;
    faults_start = u_b.n_lane_fault;
    u_ab.set_fault(kind, lane, ppm);

    spared = 1'b0;
    while (!spared) begin
      spared = u_b.rx_map.spare_used && u_b.rx_map.spare_col == LaneIdxW'(lane) && u_b.up;
      if (u_b.n_flits_in - flits_start > TargetFlits) begin
        fail($sformatf("lane %0d not on the spare within %0d flits", lane, TargetFlits));
        break;
      end
      if (cycle > CycleLimit - DrainBound) begin
        fail($sformatf("lane %0d not on the spare after %0d flits and %0d link-downs", lane,
                       u_b.n_flits_in - flits_start, u_b.n_link_down));
        break;
      end
      @(posedge clk);
    end
    spared_at = cycle;
    if (spared) $display("%0d: lane %0d on the spare after %0d flits", cycle, lane, u_b.n_flits_in - flits_start);

    // the lane is confirmed by its check pattern, or by training
    reported = 1'b0;
    while (spared && !reported && cycle - spared_at < 2 * CheckLen + 8 * Delay) begin
      reported = (u_b.n_lane_fault != faults_start && u_b.last_fault_idx == lane) ||
                 u_b.lock_fail_seen[lane];
      @(posedge clk);
    end
    if (spared && !reported) fail($sformatf("lane %0d never reported faulty", lane));
    if (u_b.n_lane_fault != faults_start && u_b.last_fault_idx != lane) begin
      fail($sformatf("lane %0d reported faulty, fault was on lane %0d", u_b.last_fault_idx, lane));
    end

    tick(3000);
    drain();
    if (u_a.tx_map != u_b.rx_map) fail("a transmit map and b receive map differ");
    $display("fault flits %0d, bits %0d", u_ab.cnt_fault_flits, u_ab.cnt_fault_bits);
    expect_delivered(500);
  endtask

  function automatic int unsigned lane_arg(int unsigned fallback);
    int unsigned lane;
    if ($value$plusargs("lane=%d", lane)) return lane;
    return fallback;
  endfunction

  function automatic string kind_text(int unsigned kind);
    return (kind == FaultOnes) ? "flip-ones" : "transition";
  endfunction

  function automatic string map_text(lane_map_t map);
    return $sformatf("spare_used %0d spare_col %0d half %0d half_bad %0d", map.spare_used,
                     map.spare_col, map.half, map.half_bad);
  endfunction

  // One idle flit lost while flit S is expected must cost one NAK and one
  // replay. The replayed flits that were already delivered are dropped
  // without a NAK, so no second replay follows.
  task automatic test_nak();
    int unsigned     naks_b;
    int unsigned     naks_a;
    int unsigned     replays_a;
    int unsigned     replays_b;
    int unsigned     bad_b;
    longint unsigned again;
    longint unsigned sent;
    longint unsigned delivered;
    longint unsigned start;
    seq_t            expected;

    power_up(1'b0, 4);
    traffic(100, PatternRandom);
    settle();
    tick(2000 + $urandom % 1000);
    mark_clean_window();
    naks_b    = u_b.n_nak;
    naks_a    = u_a.n_nak;
    replays_a = u_a.n_replay;
    replays_b = u_b.n_replay;
    bad_b     = u_b.n_uncorrectable;

    // A saturated source leaves no idle flit, so a holds back for one cycle.
    u_ab.corrupt_idle($urandom % UiPerFlit, 3, 9);
    start = cycle;
    while (u_ab.cnt_idle_hits == 0) begin
      if (cycle - start > 2000) begin
        fail("no idle flit sent a to b after a one-cycle gap in the traffic");
        return;
      end
      if ((cycle - start) % 200 == 0) begin
        u_a.set_source(1'b1, 0, PatternRandom);
        @(posedge clk);
        u_a.set_source(1'b1, 100, PatternRandom);
      end
      @(posedge clk);
    end
    expected  = u_b.exp_seq;
    again     = sb_ab.sent_again;
    sent      = sb_ab.sent_seqd;
    delivered = sb_ab.delivered;
    $display("%0d: idle flit corrupted a to b, b expects seq %0d", cycle, expected);

    tick(NakWindow);
    again     = sb_ab.sent_again - again;
    sent      = sb_ab.sent_seqd - sent;
    delivered = sb_ab.delivered - delivered;
    $display("%0d cycles after the event: sent %0d (%0d again), delivered %0d, duplicates %0.1f%%",
             NakWindow, sent, again, delivered, 100.0 * real'(again) / real'(sent));
    $display("a to b: NAKs %0d, replays %0d, uncorrectable %0d", u_b.n_nak - naks_b,
             u_a.n_replay - replays_a, u_b.n_uncorrectable - bad_b);

    if (u_b.n_uncorrectable - bad_b != 1) begin
      fail($sformatf("%0d uncorrectable flits at b, 1 injected", u_b.n_uncorrectable - bad_b));
    end
    if (u_b.n_nak - naks_b != 1) begin
      fail($sformatf("%0d NAKs from b for one lost idle flit", u_b.n_nak - naks_b));
    end
    if (u_a.n_replay - replays_a != 1) begin
      fail($sformatf("%0d replays at a for one lost idle flit", u_a.n_replay - replays_a));
    end
    if (u_a.n_nak != naks_a || u_b.n_replay != replays_b) begin
      fail("NAK or replay in the clean direction b to a");
    end

    // one replay sends at most the unacknowledged flits again
    if (again > MaxOutstanding) fail($sformatf("%0d flits sent again for one replay", again));
    if (u_a.n_link_down + u_b.n_link_down != base_down) fail("link-down after one lost idle flit");

    drain();
    expect_delivered(1000);
  endtask

  // DR-3 case: a transition fault under repeated slot data, fired only on
  // flits where it leaves its column check even. The column check of the lane
  // must stay quiet until the lane is isolated, so only rows report it. With
  // PatternRows every slot row is equal, so the fault shows in rows 4 to 62
  // only at the row 3 to row 4 boundary, and on columns 8 to 15 not at all.
  task automatic test_masked(int unsigned pattern);
    int unsigned     lane;
    int unsigned     flits_start;
    int unsigned     wire_start;
    longint unsigned col_hits;
    longint unsigned faulted;
    longint unsigned wire_flits;
    bit              spared;

    lane      = lane_arg($urandom % NumCols);
    watch_col = lane;
    power_up(1'b0, 4);
    traffic(70, pattern);
    settle();
    tick(300);
    $display("%0d: masked transition fault on lane %0d", cycle, lane);
    flits_start = u_b.n_flits_in;
    wire_start  = int'(u_ab.cnt_flits);
    u_ab.set_fault_even(1'b1);
    u_ab.set_fault(FaultTransition, lane, 60_000);

    col_hits = 0;
    spared   = 1'b0;
    while (!spared) begin
      @(posedge clk);
      if (!seen_request && u_b.lane_rx_valid_out && u_b.col_err[lane]) col_hits++;
      spared = u_b.rx_map.spare_used && u_b.rx_map.spare_col == LaneIdxW'(lane) && u_b.up;
      if (u_b.n_flits_in - flits_start > TargetFlits) begin
        fail($sformatf("lane %0d not on the spare within %0d flits", lane, TargetFlits));
        break;
      end
      if (cycle > CycleLimit - DrainBound) begin
        fail($sformatf("lane %0d not on the spare after %0d flits", lane, u_b.n_flits_in - flits_start));
        break;
      end
    end

    faulted    = u_ab.cnt_fault_flits;
    wire_flits = u_ab.cnt_flits - wire_start;
    $display("%0d: lane %0d %s after %0d flits, fault on %0d of %0d flits sent (%0.2f%%)", cycle,
             lane, spared ? "on the spare" : "not spared", u_b.n_flits_in - flits_start, faulted,
             wire_flits, 100.0 * real'(faulted) / real'(wire_flits));
    $display("column %0d check failed on %0d flits before the request", lane, col_hits);
    $display("b rx_map (LANE_MAP RX_MAP) %03h: %s", u_b.rx_map, map_text(u_b.rx_map));
    $display("code exchange: request %0b GO %0b", seen_request, seen_go);
    if (faulted * 100 < wire_flits) fail("fault active on less than 1% of flits");
    if (col_hits != 0) begin
      fail($sformatf("column %0d check failed %0d times, data did not mask it", lane, col_hits));
    end

    tick(3000);
    drain();
    if (spared && !(seen_request && seen_go && seen_ack)) begin
      fail($sformatf("lane change without the code exchange: request %0b GO %0b ACK %0b",
                     seen_request, seen_go, seen_ack));
    end
    if (u_a.tx_map != u_b.rx_map) fail("a transmit map and b receive map differ");
    expect_delivered(500);
  endtask

  // A lane that reads as zeros from power-up fails block lock, so training
  // puts its column on the spare. A transition fault on every flit only
  // delays its lane by one UI, which block lock takes as another offset, so
  // that plane must come up with the lane in use and run clean.
  task automatic test_stuck(int unsigned kind);
    int unsigned lane;
    lane = lane_arg($urandom % NumCols);
    spare_code_check = 1'b1;
    u_ab.set_fault(kind, lane, 1_000_000);
    u_ba.set_fault(kind, lane, 1_000_000);
    $display("fault kind %0d on lane %0d both ways from power-up", kind, lane);
    power_up(1'b0, 4);
    tick(2);
    $display("b rx_map %s, lock_fail %05h", map_text(u_b.rx_map), u_b.lock_fail_seen);
    if (kind == FaultOnes) begin
      if (!(u_b.map_q.spare_used && u_b.map_q.spare_col == LaneIdxW'(lane))) begin
        fail($sformatf("plane up without lane %0d on the spare: %s", lane, map_text(u_b.map_q)));
      end
      if (!u_b.lock_fail_seen[lane]) fail($sformatf("lane %0d not in lock_fail_o", lane));
    end
    settle();
    traffic(70, PatternRandom);
    tick(4000);
    drain();
    if (u_a.tx_map != u_b.rx_map) fail("a transmit map and b receive map differ");
    if (u_b.tx_map != u_a.rx_map) fail("b transmit map and a receive map differ");
    expect_clean_link("stuck lane");
    expect_delivered(1000);
  endtask

  // Target 3 with two faulty lanes: both must be localized and the plane in
  // half width. A case that is not there within the flit budget is a miss.
  task automatic test_two_lanes();
    int unsigned     lanes[2];
    int unsigned     kinds[2];
    int unsigned     flits_start;
    longint unsigned slack;
    bit              done;
    lanes[0] = $urandom % NumCols;
    lanes[1] = (lanes[0] + 1 + $urandom % (NumCols - 1)) % NumCols;
    kinds[0] = 1 + $urandom % 2;
    kinds[1] = 1 + $urandom % 2;
    power_up(1'b0, 4);
    traffic(70, PatternRandom);
    tick(300);
    $display("%0d: faults on lane %0d (%s) and lane %0d (%s), 1%% of flits each", cycle, lanes[0],
             kind_text(kinds[0]), lanes[1], kind_text(kinds[1]));
    flits_start = u_b.n_flits_in;
    u_ab.set_fault(kinds[0], lanes[0], 10_000);
    u_ab.set_fault2(kinds[1], lanes[1], 10_000);

    // slack for the last lane change and the retraining that may follow
    slack = 4 * CheckLen;
    done  = 1'b0;
    while (!done) begin
      @(posedge clk);
      done = u_b.up && u_b.rx_map.half && u_a.tx_map == u_b.rx_map &&
             ((u_b.rx_map.spare_used && u_b.rx_map.spare_col == LaneIdxW'(lanes[0]) &&
               u_b.rx_map.half_bad == LaneIdxW'(lanes[1])) ||
              (u_b.rx_map.spare_used && u_b.rx_map.spare_col == LaneIdxW'(lanes[1]) &&
               u_b.rx_map.half_bad == LaneIdxW'(lanes[0])));
      if (u_b.n_flits_in - flits_start > TargetFlits + slack) break;
      if (cycle > CycleLimit - DrainBound) break;
    end
    if (done) begin
      $display("%0d: lanes %0d and %0d localized, half width after %0d flits", cycle, lanes[0],
               lanes[1], u_b.n_flits_in - flits_start);
    end else begin
      fail($sformatf("miss: lanes %0d and %0d, kinds %s and %s, after %0d flits: %s, LC_HALF %s",
                     lanes[0], lanes[1], kind_text(kinds[0]), kind_text(kinds[1]),
                     u_b.n_flits_in - flits_start,
                     map_text(u_b.rx_map),
                     seen_half ? $sformatf("asked for lane %0d", half_lane) : "never asked"));
    end
    u_ab.set_fault(0, 0, 0);
    u_ab.set_fault2(0, 0, 0);

    // every accepted flit still arrives, in the final map
    if (done) begin
      tick(1000);
      drain();
    end
  endtask

  // Random single flips on every lane of a fault-free plane, both ways. A
  // lane isolated on a false suspicion must pass its check and come back,
  // no lane may be confirmed and neither direction may leave full width.
  task automatic test_noise();
    int unsigned     ppm;
    int unsigned     isolated;
    longint unsigned start;
    longint unsigned flits_start;
    bit              spare_a;
    bit              spare_b;
    if (!$value$plusargs("ppm=%d", ppm)) ppm = NoisePpm;
    power_up(1'b0, 4);
    traffic(70, PatternRandom);
    settle();
    $display("%0d: single flips on %0d ppm of flits, spread over %0d lanes, both ways", cycle, ppm,
             NumLanes);
    u_ab.set_flips(ppm, 1, NumLanes);
    u_ba.set_flips(ppm, 1, NumLanes);
    isolated    = 0;
    spare_a     = 1'b0;
    spare_b     = 1'b0;
    start       = cycle;
    flits_start = u_b.n_flits_in;
    while (cycle - start < NoiseCycles) begin
      @(posedge clk);
      if (u_a.rx_map.spare_used && !spare_a) isolated++;
      if (u_b.rx_map.spare_used && !spare_b) isolated++;
      spare_a = u_a.rx_map.spare_used;
      spare_b = u_b.rx_map.spare_used;
      if (u_a.rx_map.half || u_b.rx_map.half) begin
        fail($sformatf("fault-free plane in half width: a %s, b %s", map_text(u_a.rx_map),
                       map_text(u_b.rx_map)));
        break;
      end
    end
    u_ab.set_flips(0, 1, NumLanes);
    u_ba.set_flips(0, 1, NumLanes);
    $display("%0d: %0d flits in, %0d flip events a to b, %0d b to a, %0d lanes isolated", cycle,
             u_b.n_flits_in - flits_start, u_ab.cnt_flip_events, u_ba.cnt_flip_events, isolated);

    // a check still running ends clean once the flips stop
    tick(2 * CheckLen + 8 * Delay);
    drain();
    if (u_a.n_lane_fault + u_b.n_lane_fault != 0) begin
      fail($sformatf("%0d lanes confirmed on a fault-free plane (last a %0d, b %0d)",
                     u_a.n_lane_fault + u_b.n_lane_fault, u_a.last_fault_idx, u_b.last_fault_idx));
    end
    if (u_a.rx_map != LaneMapStraight || u_b.rx_map != LaneMapStraight) begin
      fail($sformatf("lanes not released: a %s, b %s", map_text(u_a.rx_map), map_text(u_b.rx_map)));
    end
    if (u_a.tx_map != u_b.rx_map || u_b.tx_map != u_a.rx_map) fail("transmit and receive maps differ");
    if (isolated == 0) fail("no lane isolated, so the release was not exercised");
    expect_delivered(1000);
  endtask

  // Changes of width with flits under the other map in long runs. Column 3
  // is on the spare both ways from training, and the detector of b is made
  // to name lane 9, which has no fault, so b goes to half width and returns
  // after the check. Mode "s1": on the way to half width the flits from S-1
  // on are corrupted for a few cycles, so b stays on the old map while a
  // sends the flits after S-1 under the new one. Mode "ack": on the way back
  // to full width the flits of b to a fail their CRC from S-1 on for longer
  // than the ack time-out, so a replays the flits up to S-1 in half width
  // after b has switched. Neither may take the plane down or lose a flit.
  task automatic test_width_replay(string mode);
    int unsigned     held;
    int unsigned     downs;
    longint unsigned start;
    spare_code_check = 1'b1;
    u_ab.set_fault(FaultOnes, WidthSpareLane, 1_000_000);
    u_ba.set_fault(FaultOnes, WidthSpareLane, 1_000_000);
    power_up(1'b0, 4);
    traffic(100, PatternRandom);
    settle();
    tick(1000);
    if (!(u_b.rx_map.spare_used && u_b.rx_map.spare_col == LaneIdxW'(WidthSpareLane))) begin
      fail($sformatf("column %0d not on the spare after training: %s", WidthSpareLane,
                     map_text(u_b.rx_map)));
      return;
    end
    downs = u_a.n_link_down + u_b.n_link_down;
    held  = b_held;

    @(negedge clk);
    force u_b.u_lane.u_health.suspect_valid_o = 1'b1;
    force u_b.u_lane.u_health.suspect_lane_o = LaneIdxW'(WidthHalfLane);
    force u_b.u_lane.u_health.suspect_vec_o = lane_vec_t'(1) << WidthHalfLane;
    @(negedge clk);
    release u_b.u_lane.u_health.suspect_valid_o;
    release u_b.u_lane.u_health.suspect_lane_o;
    release u_b.u_lane.u_health.suspect_vec_o;
    $display("%0d: b asks for half width without lane %0d (%s)", cycle, WidthHalfLane, mode);

    // the return to full width is the second change a answers
    if (mode == "ack") begin
      start = cycle;
      while (!(u_b.rx_map.half && u_a.tx_map == u_b.rx_map)) begin
        if (cycle - start > StallBound) begin
          fail("b never reached half width");
          return;
        end
        @(posedge clk);
      end
      $display("%0d: b in half width, waiting for the return", cycle);
    end

    // S-1 is taken in the cycle a leaves TX_WAIT_GO and leaves two cycles later
    start = cycle;
    while (!(u_a.u_lane.u_ctl.tx_state_q == 1 && u_a.u_lane.u_ctl.tx_state_d == 2)) begin
      if (cycle - start > StallBound) begin
        fail("a never sent S-1");
        return;
      end
      @(posedge clk);
    end
    tick(2);
    @(negedge clk);
    if (mode == "s1") begin
      ab_mask[5][10] = 1'b1;
      ab_mask[5][30] = 1'b1;
      repeat (WidthHitFlits) @(negedge clk);
      ab_mask = '0;
    end else begin
      // Four flips on a rectangle pass the code check and fail the CRC, so a
      // sees no ack while b switches, and its ack time-out replays from a
      // flit about one round trip before S-1.
      ba_mask[0][10] = 1'b1;
      ba_mask[0][20] = 1'b1;
      ba_mask[1][10] = 1'b1;
      ba_mask[1][20] = 1'b1;
      repeat (AckTimeout + 200) @(negedge clk);
      ba_mask = '0;
    end

    start = cycle;
    while (!(u_b.rx_map.half == (mode == "s1") && u_a.tx_map == u_b.rx_map &&
             u_b.u_lane.u_ctl.rx_state_q != 1 && u_b.u_lane.u_ctl.rx_state_q != 2)) begin
      if (cycle - start > StallBound) begin
        fail($sformatf("change of width not finished: b %s, a transmits %s",
                       map_text(u_b.rx_map), map_text(u_a.tx_map)));
        break;
      end
      @(posedge clk);
    end
    $display("%0d: b receives %s, %0d failing flits held back from link retry", cycle,
             map_text(u_b.rx_map), b_held - held);
    if (u_a.n_link_down + u_b.n_link_down != downs) begin
      fail($sformatf("%0d link-downs during the change of width",
                     u_a.n_link_down + u_b.n_link_down - downs));
    end
    tick(2000);
    drain();
    if (u_a.tx_map != u_b.rx_map) fail("a transmit map and b receive map differ");
    if (u_b.tx_map != u_a.rx_map) fail("b transmit map and a receive map differ");
    expect_delivered(1000);
  endtask

  // The a to b direction dies while b changes width. During the change b
  // passes one failing flit in DropRun to link retry, so its link-down comes
  // from the undecodable run DropRun times later than on a running link.
  task automatic test_width_kill();
    longint unsigned start;
    int unsigned     held;
    spare_code_check = 1'b1;
    u_ab.set_fault(FaultOnes, WidthSpareLane, 1_000_000);
    u_ba.set_fault(FaultOnes, WidthSpareLane, 1_000_000);
    power_up(1'b0, 4);
    traffic(70, PatternRandom);
    settle();
    tick(1000);
    if (!(u_b.rx_map.spare_used && u_b.rx_map.spare_col == LaneIdxW'(WidthSpareLane))) begin
      fail($sformatf("column %0d not on the spare after training: %s", WidthSpareLane,
                     map_text(u_b.rx_map)));
      return;
    end

    @(negedge clk);
    force u_b.u_lane.u_health.suspect_valid_o = 1'b1;
    force u_b.u_lane.u_health.suspect_lane_o = LaneIdxW'(WidthHalfLane);
    force u_b.u_lane.u_health.suspect_vec_o = lane_vec_t'(1) << WidthHalfLane;
    @(negedge clk);
    release u_b.u_lane.u_health.suspect_valid_o;
    release u_b.u_lane.u_health.suspect_lane_o;
    release u_b.u_lane.u_health.suspect_vec_o;
    $display("%0d: b asks for half width without lane %0d", cycle, WidthHalfLane);

    start = cycle;
    while (!(u_b.u_lane.u_ctl.width_q && u_b.u_lane.u_ctl.pause_o)) begin
      if (cycle - start > StallBound) begin
        fail("b never started the change of width");
        return;
      end
      @(posedge clk);
    end
    held = b_held;
    kill_revive(KillNoise, WidthDownBound);
    $display("%0d: %0d failing flits held back from link retry during the change", cycle,
             b_held - held);
    if (b_held - held < DropRun) fail("the dead plane did not meet the change of width");
    drain();
    if (u_a.tx_map != u_b.rx_map) fail("a transmit map and b receive map differ");
    if (u_b.tx_map != u_a.rx_map) fail("b transmit map and a receive map differ");
    if (u_a.n_cleanup + u_b.n_cleanup != 0) fail("peer-lost cleanup after a plane kill");
  endtask

  `include "tb_link_width_turns.svh"

  task automatic test_reverse();
    power_up(1'b1, 4);
    settle();
    traffic(70, PatternRandom);
    tick(4000);
    drain();
    if (u_a.reversed !== 1'b1 || u_b.reversed !== 1'b1) fail("reversed_o not set for reversed lanes");
    expect_clean_link("reversed lanes with skew");
    expect_delivered(1000);
  endtask

  // reset one side while both carry traffic, with a flit waiting at its port
  task automatic reset_side(string side);
    int unsigned     down_a;
    int unsigned     down_b;
    int unsigned     cleanups;
    longint unsigned start;
    down_a   = u_a.n_link_down;
    down_b   = u_b.n_link_down;
    cleanups = u_a.n_cleanup + u_b.n_cleanup;
    @(negedge clk);
    if (side == "a") begin
      u_a.set_first_offer(1'b1);
      rst_a_n = 1'b0;
    end else begin
      u_b.set_first_offer(1'b1);
      rst_b_n = 1'b0;
    end
    start = cycle;
    repeat (20) @(negedge clk);
    rst_a_n = 1'b1;
    rst_b_n = 1'b1;

    if (side == "a") wait_down("b", down_b, FarDownBound, start);
    else wait_down("a", down_a, FarDownBound, start);
    wait_up($sformatf("after reset of side %s", side));
    if (u_a.n_cleanup + u_b.n_cleanup != cleanups + 1) begin
      fail($sformatf("%0d peer-lost cleanups after the reset, 1 expected",
                     u_a.n_cleanup + u_b.n_cleanup - cleanups));
    end
  endtask

  task automatic test_reset();
    longint unsigned before_ab;
    longint unsigned before_ba;
    power_up(1'b0, 4);
    traffic(80, PatternRandom);
    tick(1500 + $urandom % 500);
    reset_side("b");
    before_ab = sb_ab.delivered;
    before_ba = sb_ba.delivered;
    tick(3000);
    drain();
    if (sb_ab.delivered - before_ab < 500 || sb_ba.delivered - before_ba < 500) begin
      fail("too little traffic after the reset");
    end
    $display("flits lost with the reset: %0d a to b, %0d b to a", sb_ab.flushed, sb_ba.flushed);
  endtask

  // the first flit is offered from reset on and must be the first delivered
  task automatic test_first();
    u_a.set_first_offer(1'b1);
    u_b.set_first_offer(1'b1);
    power_up(1'b0, 4);
    tick(8 * Delay);
    if (sb_ab.delivered != 1 || sb_ba.delivered != 1) begin
      fail($sformatf("first access: %0d and %0d delivered, 1 each expected", sb_ab.delivered,
                     sb_ba.delivered));
    end
    traffic(70, PatternRandom);
    tick(1500);
    reset_side("a");
    tick(2000);
    drain();
    expect_delivered(500);
  endtask

  task automatic kill_revive(int unsigned mode, longint unsigned near_bound);
    int unsigned     down_a;
    int unsigned     down_b;
    longint unsigned start;
    longint unsigned frozen;
    down_a = u_a.n_link_down;
    down_b = u_b.n_link_down;
    u_ab.kill(mode);
    start = cycle;
    $display("%0d: plane a to b killed (%s)", cycle, mode == KillZero ? "zeros" : "noise");
    fork
      wait_down("b", down_b, near_bound, start);
      wait_down("a", down_a, FarDownBound, start);
    join

    // nothing can be delivered across a dead plane
    tick(2 * Delay);
    frozen = sb_ab.delivered;
    tick(2000);
    if (sb_ab.delivered != frozen) fail("b delivered flits while the plane was dead");
    u_ab.revive();
    wait_up("after revive");
    tick(2000);
  endtask

  task automatic test_kill(int unsigned mode);
    longint unsigned previous;
    power_up(1'b0, 4);
    traffic(70, PatternRandom);
    tick(1000);
    previous = sb_ab.delivered;
    kill_revive(mode, mode == KillNoise ? NearDownBound : FarDownBound);
    if (sb_ab.delivered - previous < 500) fail("traffic did not resume after revive");
    drain();
    if (u_a.n_cleanup + u_b.n_cleanup != 0) fail("peer-lost cleanup after a plane kill");
  endtask

  // ===========================================================================
  // Report
  // ===========================================================================

  function automatic void side_check(string side, int unsigned delivered, int unsigned rx_flit,
                                     int unsigned train_err);
    if (rx_flit != delivered) begin
      fail($sformatf("side %s: %0d delivered-flit counts for %0d deliveries", side, rx_flit, delivered));
    end
    if (train_err != 0) fail($sformatf("side %s: %0d training errors", side, train_err));
  endfunction

  function automatic void finish();
    side_check("a", u_a.n_delivered, u_a.n_rx_flit, u_a.n_train_err);
    side_check("b", u_b.n_delivered, u_b.n_rx_flit, u_b.n_train_err);
    if (sb_ab.half_taken > 100 && sb_ab.half_checked == 0) fail("a: half-width lane_tx_o never checked");
    if (sb_ba.half_taken > 100 && sb_ba.half_checked == 0) fail("b: half-width lane_tx_o never checked");
    if (sb_ab.sent_seqd != 0 && sb_ab.code_latency < 0) fail("a: lane_tx_o never carried the code of a payload");
    if (sb_ba.sent_seqd != 0 && sb_ba.code_latency < 0) fail("b: lane_tx_o never carried the code of a payload");
    earliest(u_a.errors, u_a.first_error_cycle, u_a.first_error);
    earliest(u_b.errors, u_b.first_error_cycle, u_b.first_error);
    earliest(sb_ab.errors, sb_ab.first_error_cycle, sb_ab.first_error);
    earliest(sb_ba.errors, sb_ba.first_error_cycle, sb_ba.first_error);
    if (test_name != "reset" && test_name != "first" && sb_ab.flushed + sb_ba.flushed != 0) begin
      fail("flits lost to a reset in a test without one");
    end

    $display("a to b: accepted %0d delivered %0d lost to reset %0d, sent %0d sequenced %0d idle",
             sb_ab.accepted, sb_ab.delivered, sb_ab.flushed, sb_ab.sent_seqd, sb_ab.sent_idle);
    $display("b to a: accepted %0d delivered %0d lost to reset %0d, sent %0d sequenced %0d idle",
             sb_ba.accepted, sb_ba.delivered, sb_ba.flushed, sb_ba.sent_seqd, sb_ba.sent_idle);
    $display("lane code checks: a %0d full-width and %0d half-width cycles, b %0d and %0d",
             sb_ab.code_checked, sb_ab.half_checked, sb_ba.code_checked, sb_ba.half_checked);
    $display("side a: replays %0d naks %0d corrected %0d/%0d uncorrectable %0d link-downs %0d ups %0d cleanups %0d",
             u_a.n_replay, u_a.n_nak, u_a.n_corrected_lane, u_a.n_corrected_llr,
             u_a.n_uncorrectable, u_a.n_link_down, u_a.n_up, u_a.n_cleanup);
    $display("side b: replays %0d naks %0d corrected %0d/%0d uncorrectable %0d link-downs %0d ups %0d cleanups %0d",
             u_b.n_replay, u_b.n_nak, u_b.n_corrected_lane, u_b.n_corrected_llr,
             u_b.n_uncorrectable, u_b.n_link_down, u_b.n_up, u_b.n_cleanup);
    $display("injected a to b: flips %0d drops %0d fault flits %0d; b to a: flips %0d drops %0d",
             u_ab.cnt_flip_events, u_ab.cnt_drops, u_ab.cnt_fault_flits, u_ba.cnt_flip_events,
             u_ba.cnt_drops);

    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %s", test_name, first_error);
      $error("test %s failed", test_name);
    end
    $finish;
  endfunction

  initial begin
    byte unsigned check[9];
    void'($value$plusargs("test=%s", test_name));

    // the reference CRC must be zlib's before anything is compared with it
    for (int i = 0; i < 9; i++) check[i] = 8'(8'h31 + i);
    if (thc_crc32(check) != 32'hCBF4_3926) begin
      fail("reference CRC-32 unavailable or wrong");
      finish();
    end

    case (test_name)
      "clean":   test_clean();
      "flips":   test_flips();
      "heavy":   test_heavy();
      "wrap":    test_wrap();
      "ones1":   test_lane_fault(FaultOnes, 10_000, PatternRandom);
      "ones100": test_lane_fault(FaultOnes, 1_000_000, PatternRandom);
      "trans":   test_lane_fault(FaultTransition, 10_000, PatternRows);
      "trans1":  test_lane_fault(FaultTransition, 10_000, PatternRandom);
      "nak":     test_nak();
      "masked":  test_masked(PatternRepeat);
      "masked_rows": test_masked(PatternRows);
      "stuck":   test_stuck(FaultOnes);
      "trans100": test_stuck(FaultTransition);
      "twolane": test_two_lanes();
      "noise":   test_noise();
      "width_s1":  test_width_replay("s1");
      "width_ack": test_width_replay("ack");
      "width_kill": test_width_kill();
      "width_turns": test_width_turns();
      "width_resume": test_width_resume();
      "reverse": test_reverse();
      "reset":   test_reset();
      "first":   test_first();
      "kill":    test_kill(KillNoise);
      "killzero": test_kill(KillZero);
      default:   fail($sformatf("unknown test %s", test_name));
    endcase
    finish();
  end

  // Kept after the test thread. Processes take their seeds in declaration
  // order, and the fixed-seed runs depend on the seeds of those above.
  always @(posedge clk) begin
    if (rst_b_n && !seen_request && u_b.lc_tx == LaneCodeW'(LC_SPARE_BASE + watch_col)) begin
      seen_request  = 1'b1;
      request_cycle = cycle;
    end
    if (rst_a_n && seen_request && u_a.lc_tx == LC_GO) seen_go = 1'b1;
    if (rst_b_n && seen_go && u_b.lc_tx == LC_ACK) seen_ack = 1'b1;
    if (rst_b_n && !seen_half && u_b.lc_tx >= LC_HALF_BASE && u_b.lc_tx <= LcHalfLast) begin
      seen_half = 1'b1;
      half_lane = int'(u_b.lc_tx) - int'(LC_HALF_BASE);
    end
    if (rst_b_n && u_b.u_lane.rx_drop) b_held++;
  end

  // last, so that the processes above keep their seeds
  `include "tb_link_width_resume.svh"

endmodule
