// =============================================================================
// tb_lane_pair.sv : two lane units back to back, changes in both directions
// =============================================================================

`timescale 1ns / 1ps

module tb_lane_pair;

  import thc_pkg::*;
  import tb_lane_model_pkg::*;

  localparam int Watchdog = 200000;
  localparam int StallMargin = 2048;
  localparam int AckDelay = 24;
  localparam int SentDepth = 256;
  localparam int SweepFlits = 65536;

  typedef enum int {
    FAULT_ONES,
    FAULT_TRANS
  } fault_e;

  typedef struct {
    fault_e kind;
    int     lane;
    int     pct;
    bit     stops;
    bit     ended;
  } fault_t;

  typedef struct packed {
    logic                 valid;
    logic                 dlv;
    seq_t                 seq;
    logic [LaneCodeW-1:0] code;
  } code_rec_t;

  // ===========================================================================
  // Units A and B, direction 0 from A to B and direction 1 from B to A
  // ===========================================================================

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic      [          1:0] tx_valid = '0;
  payload_t  [          1:0] tx_payload;
  phy_word_t [          1:0] lane_tx;
  phy_word_t [          1:0] lane_rx;
  logic      [          1:0] lane_rx_valid = '0;
  logic      [          1:0] rx_valid;
  payload_t  [          1:0] rx_payload;
  logic      [          1:0] rx_corrected;
  logic      [          1:0] rx_uncorrectable;
  logic      [          1:0] dlv_valid = '0;
  seq_t      [          1:0] dlv_seq = '0;
  seq_t      [          1:0] exp_seq = '0;
  logic      [LaneCodeW-1:0] lc_tx                      [2];
  logic      [          1:0] lc_rx_valid = '0;
  logic      [LaneCodeW-1:0] lc_rx                      [2];
  lane_map_t [          1:0] rx_map;
  lane_map_t [          1:0] tx_map;
  col_vec_t  [          1:0] col_err;
  logic      [          1:0] lane_fault;
  logic      [ LaneIdxW-1:0] lane_fault_idx             [2];
  logic      [          1:0] tx_ready;
  logic      [          1:0] tx_lane_valid;
  lane_map_t                 init_map = LaneMapStraight;
  logic      [         15:0] cfg_window = 16'd1024;
  logic      [         15:0] cfg_check_len = 16'd512;

  always #1.041 clk = !clk;

  // Unit u transmits direction u and receives direction 1 - u.
  for (genvar u = 0; u < 2; u++) begin : g_unit
    thc_lane u_dut (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .tx_valid_i        (tx_valid[u]),
        .tx_payload_i      (tx_payload[u]),
        .tx_ready_o        (tx_ready[u]),
        .lane_tx_o         (lane_tx[u]),
        .lane_rx_i         (lane_rx[1-u]),
        .lane_rx_valid_i   (lane_rx_valid[1-u]),
        .rx_valid_o        (rx_valid[1-u]),
        .rx_payload_o      (rx_payload[1-u]),
        .rx_corrected_o    (rx_corrected[1-u]),
        .rx_uncorrectable_o(rx_uncorrectable[1-u]),
        .dlv_valid_i       (dlv_valid[1-u]),
        .dlv_seq_i         (dlv_seq[1-u]),
        .exp_seq_i         (exp_seq[1-u]),
        .lc_tx_o           (lc_tx[u]),
        .lc_rx_valid_i     (lc_rx_valid[u]),
        .lc_rx_i           (lc_rx[u]),
        .tx_map_init_i     (init_map),
        .rx_map_init_i     (init_map),
        .rx_map_o          (rx_map[1-u]),
        .tx_map_o          (tx_map[u]),
        .cfg_window_i      (cfg_window),
        .cfg_threshold_i   (8'd4),
        .cfg_check_len_i   (cfg_check_len),
        .col_err_o         (col_err[1-u]),
        .lane_fault_o      (lane_fault[1-u]),
        .lane_fault_idx_o  (lane_fault_idx[1-u])
    );

    // the encoder's lane valid has no port
    assign tx_lane_valid[u] = u_dut.tx_lane_valid;
  end

  // ===========================================================================
  // Bench state, one set per direction
  // ===========================================================================

  int               errors = 0;
  bit               send = 0;
  fault_t           faults            [2] [    $];
  bit        [63:0] last_bit          [2];
  int               next_new          [2];
  int               tx_ptr            [2];
  int               exp               [2];
  int               acked             [2];
  int               exp_hist          [2] [    $];
  bit               nak_armed         [2];
  int               idle_cycles       [2];
  pay_t             slots_by_seq      [2] [  256];
  int               sent_count        [2] [pay_t];
  pay_t             sent_hist         [2] [    $];
  code_rec_t        code_pipe         [2] [    2];
  int               delivered         [2];
  int               naks              [2];
  int               miscorrected      [2];
  int               confirmed         [2] [    $];
  bit               hold_s1 = 0;
  int               held_s1 = 0;
  int               starved = 0;
  int               s1_without_go = 0;
  int               chan_delay = 0;
  phy_word_t        chan_word         [2] [    $];
  bit               chan_valid        [2] [    $];
  bit               corrupt_q         [2] [    $];
  int               cancels = 0;
  int               late_acks = 0;
  int               both_due = 0;
  string            test_name = "test-lane-pair";

  function automatic bit isolated(lane_map_t map, int lane);
    if (map.half && lane == int'(map.half_bad)) return 1;
    return map.spare_used && lane == int'(map.spare_col);
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  // A watchdog ends the run at once, because every later case would only
  // wait for its own watchdog as well.
  task automatic stop_run(string msg);
    fail(msg);
    $display("FAIL %s: %0d errors, stopped by the watchdog", test_name, errors);
    $finish;
  endtask

  function automatic pay_t random_payload();
    pay_t p;
    for (int w = 0; w < PayBits; w += 32) begin
      bit [31:0] v = $urandom();
      for (int b = 0; b < 32 && w + b < PayBits; b++) p[w+b] = v[b];
    end
    return p;
  endfunction

  // ===========================================================================
  // Link retry stand-ins, channels and lane codes
  // ===========================================================================

  task automatic link_transmit(int d, output payload_t p);
    pay_t bits;
    ctrl_t ctrl;
    bit seqd = 1;
    int seq;
    if (tx_ptr[d] != next_new[d]) begin
      seq = tx_ptr[d];
      tx_ptr[d] = (tx_ptr[d] + 1) % 256;
    end else if (((next_new[d] - acked[d] + 256) % 256) < 250) begin
      slots_by_seq[d][next_new[d]] = random_payload();
      seq = next_new[d];
      next_new[d] = (next_new[d] + 1) % 256;
      tx_ptr[d] = next_new[d];
    end else begin
      seqd = 0;
      seq  = next_new[d];
    end
    bits           = seqd ? slots_by_seq[d][seq] : random_payload();
    ctrl.seq       = seq_t'(seq);
    ctrl.ack       = '0;
    ctrl.seqd      = seqd;
    ctrl.nak       = 1'b0;
    ctrl.lane_code = lc_tx[d];
    bits[23:0]     = ctrl;
    p              = payload_t'(bits);
    sent_count[d][bits]++;
    sent_hist[d].push_back(bits);
    if (sent_hist[d].size() > SentDepth) begin
      pay_t old = sent_hist[d].pop_front();
      if (--sent_count[d][old] == 0) sent_count[d].delete(old);
    end
  endtask

  task automatic link_receive(int d);
    payload_t got;
    bit good;
    got  = rx_payload[d];
    good = !rx_uncorrectable[d] && sent_count[d].exists(pay_t'(got));
    if (!rx_uncorrectable[d] && !good) miscorrected[d]++;
    if (good) begin
      code_pipe[d][0] = '{valid: 1, dlv: 0, seq: got.ctrl.seq, code: got.ctrl.lane_code};
    end
    if (good && got.ctrl.seqd && int'(got.ctrl.seq) == exp[d]) begin
      code_pipe[d][0].dlv = 1;
      exp[d] = (exp[d] + 1) % 256;
      exp_seq[d] <= seq_t'(exp[d]);
      nak_armed[d]   = 1;
      idle_cycles[d] = 0;
      delivered[d]++;
    end else if (!good && nak_armed[d]) begin
      tx_ptr[d] = acked[d];
      nak_armed[d] = 0;
      naks[d]++;
    end else begin
      idle_cycles[d]++;
      if (idle_cycles[d] > 64) begin
        tx_ptr[d] = acked[d];
        idle_cycles[d] = 0;
      end
    end
  endtask

  task automatic apply_faults(int d, ref phy_word_t phys);
    for (int f = 0; f < faults[d].size(); f++) begin
      bit [63:0] sent;
      int l = faults[d][f].lane;
      sent = phys[l];
      if (faults[d][f].stops && isolated(rx_map[d], l)) faults[d][f].ended = 1;
      if (!faults[d][f].ended && $urandom_range(99) < faults[d][f].pct) begin
        if (faults[d][f].kind == FAULT_ONES) phys[l] = '0;
        else begin
          for (int i = 0; i < 64; i++) begin
            bit prev = (i == 0) ? last_bit[d][l] : sent[i-1];
            if (sent[i] != prev) phys[l][i] = !sent[i];
          end
        end
      end
      last_bit[d][l] = sent[63];
    end
  endtask

  // Codes reach the unit that receives the direction two cycles after the
  // flit, as behind a CRC pipeline.
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid      <= '0;
      lane_rx_valid <= '0;
      dlv_valid     <= '0;
      lc_rx_valid   <= '0;
      for (int d = 0; d < 2; d++) begin
        code_pipe[d][0] = '0;
        code_pipe[d][1] = '0;
        exp_hist[d].delete();
        corrupt_q[d].delete();
        chan_word[d].delete();
        chan_valid[d].delete();
      end
    end else begin
      for (int d = 0; d < 2; d++) begin
        dlv_valid[d]     <= code_pipe[d][1].valid && code_pipe[d][1].dlv;
        dlv_seq[d]       <= code_pipe[d][1].seq;
        lc_rx_valid[1-d] <= code_pipe[d][1].valid;
        lc_rx[1-d]       <= code_pipe[d][1].code;
        code_pipe[d][1] = code_pipe[d][0];
        code_pipe[d][0] = '0;

        exp_hist[d].push_back(exp[d]);
        if (exp_hist[d].size() > AckDelay) acked[d] = exp_hist[d].pop_front();

        if (rx_valid[d]) link_receive(d);

        begin
          automatic phy_word_t phys = lane_tx[d];
          if (tx_lane_valid[d]) apply_faults(d, phys);
          if (tx_lane_valid[d] && corrupt_q[d].size() > 0 && corrupt_q[d].pop_front()) begin
            phys[0][10] ^= 1'b1;
            phys[1][20] ^= 1'b1;
          end
          chan_word[d].push_back(phys);
          chan_valid[d].push_back(tx_lane_valid[d]);
          if (chan_word[d].size() > chan_delay) begin
            lane_rx[d]       <= chan_word[d].pop_front();
            lane_rx_valid[d] <= chan_valid[d].pop_front();
          end else begin
            lane_rx_valid[d] <= 1'b0;
          end
        end

        if (send && tx_ready[d]) begin
          automatic payload_t p;
          link_transmit(d, p);
          tx_payload[d] <= p;
          tx_valid[d]   <= 1'b1;
        end else if (!send) begin
          tx_valid[d] <= 1'b0;
        end
      end
    end
  end

  // Every transmission of S-1 from unit A is lost until A owes B an ACK, and
  // the flits from B are then lost for a while so that A keeps owing it. The
  // copy of S-1 that gets through carries ACK in place of GO.
  for (genvar u = 0; u < 2; u++) begin : g_hold
    always @(posedge clk) begin
      if (rst_n && tx_valid[u] && tx_ready[u]) begin
        automatic
        bit
        first_go = g_unit[u].u_dut.u_ctl.tx_state_q == 1 && g_unit[u].u_dut.u_ctl.tx_state_d == 2;
        automatic
        bit
        again_go = g_unit[u].u_dut.u_ctl.tx_state_q == 2 &&
            tx_payload[u].ctrl.seqd && tx_payload[u].ctrl.seq == g_unit[u].u_dut.u_ctl.go_seq_q;
        automatic bit owed = g_unit[0].u_dut.u_ctl.ack_owed_q;
        automatic bit lose = hold_s1 && u == 0 && (first_go || again_go) && !owed && starved == 0;
        if (lose) held_s1++;
        if (again_go && tx_payload[u].ctrl.lane_code != LC_GO) s1_without_go++;
        if (hold_s1 && u == 1 && owed && starved < 150) begin
          lose = 1;
          starved++;
        end
        corrupt_q[u].push_back(lose);
        if (g_unit[u].u_dut.u_ctl.tx_flit_map_o.half) corrupt_q[u].push_back(lose);
      end
    end
  end

  // handshake events inside the units
  always @(posedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < 2; d++) begin
        if (lane_fault[d]) confirmed[d].push_back(lane_fault_idx[d]);
      end
      if (g_unit[0].u_dut.u_ctl.tx_state_q == 2 && g_unit[0].u_dut.u_ctl.tx_state_d == 1) cancels++;
      if (g_unit[1].u_dut.u_ctl.tx_state_q == 2 && g_unit[1].u_dut.u_ctl.tx_state_d == 1) cancels++;
      if (g_unit[0].u_dut.u_ctl.tx_state_q == 1 && g_unit[0].u_dut.u_ctl.peer_ack) late_acks++;
      if (g_unit[1].u_dut.u_ctl.tx_state_q == 1 && g_unit[1].u_dut.u_ctl.peer_ack) late_acks++;
      if (g_unit[0].u_dut.u_ctl.ack_owed_q && g_unit[0].u_dut.u_ctl.tx_state_q != 0) both_due++;
      if (g_unit[1].u_dut.u_ctl.ack_owed_q && g_unit[1].u_dut.u_ctl.tx_state_q != 0) both_due++;
    end
  end

  // ===========================================================================
  // Progress watchdog, one per direction
  // ===========================================================================

  // The longest legitimate pause is a lane that fails every flit until the
  // detector names it at the end of a window and the spare change decodes,
  // one window plus a lane-code round trip. A window counts decoded flits,
  // so the limit doubles for half width.
  int quiet_cycles[2] = '{0, 0};
  int longest_quiet[2] = '{0, 0};
  int last_delivered[2] = '{0, 0};

  function automatic int stall_limit();
    return 2 * int'(cfg_window) + StallMargin;
  endfunction

  always @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      if (!rst_n || !send || delivered[d] != last_delivered[d]) quiet_cycles[d] = 0;
      else quiet_cycles[d]++;
      last_delivered[d] = delivered[d];
      if (quiet_cycles[d] > longest_quiet[d]) longest_quiet[d] = quiet_cycles[d];
      if (quiet_cycles[d] > stall_limit())
        stop_run($sformatf("direction %0d: no flit delivered for %0d cycles", d, quiet_cycles[d]));
    end
  end

  // ===========================================================================
  // Cases
  // ===========================================================================

  // Faults on both directions from the start until every faulty lane of
  // both is confirmed, then the plane must keep delivering both ways.
  task automatic pair_case(string name, int lanes_ab[$], int lanes_ba[$], bit half,
                           bit returns = 0);
    bit [1:0] changed = '0;
    int cycles = 0;
    int start[2];
    repeat (2) @(posedge clk);
    #0.3;
    rst_n = 1'b0;
    for (int d = 0; d < 2; d++) begin
      next_new[d]     = 0;
      tx_ptr[d]       = 0;
      exp[d]          = 0;
      acked[d]        = 0;
      nak_armed[d]    = 1;
      idle_cycles[d]  = 0;
      delivered[d]    = 0;
      naks[d]         = 0;
      miscorrected[d] = 0;
      exp_seq[d]      = '0;
      last_bit[d]     = '0;
      confirmed[d].delete();
      longest_quiet[d] = 0;
      faults[d].delete();
      sent_count[d].delete();
      sent_hist[d].delete();
    end
    foreach (lanes_ab[i])
      faults[0].push_back('{kind: fault_e'(i % 2), lane: lanes_ab[i], pct: 1, stops: returns,
                          ended: 0});
    foreach (lanes_ba[i])
      faults[1].push_back('{kind: fault_e'(i % 2), lane: lanes_ba[i], pct: 1, stops: returns,
                          ended: 0});
    @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    send = 1;
    while (cycles < Watchdog) begin
      @(posedge clk);
      cycles++;
      if (rx_map[0] !== LaneMapStraight) changed[0] = 1;
      if (rx_map[1] !== LaneMapStraight) changed[1] = 1;
      if (returns && changed == 2'b11 && rx_map[0] === LaneMapStraight && rx_map[1] === LaneMapStraight &&
          tx_map[0] === LaneMapStraight && tx_map[1] === LaneMapStraight) begin
        break;
      end
      if (!returns && confirmed[0].size() >= lanes_ab.size() &&
          confirmed[1].size() >= lanes_ba.size() && tx_map[0] === rx_map[0] &&
          tx_map[1] === rx_map[1]) begin
        break;
      end
    end
    if (cycles >= Watchdog) stop_run($sformatf("%s: watchdog after %0d cycles", name, cycles));
    for (int d = 0; d < 2; d++) begin
      automatic int lanes[$] = (d == 0) ? lanes_ab : lanes_ba;
      foreach (lanes[i]) begin
        if (!returns && (!isolated(rx_map[d], lanes[i]) || !isolated(tx_map[d], lanes[i])))
          fail($sformatf("%s: direction %0d lane %0d not isolated", name, d, lanes[i]));
      end
      if (confirmed[d].size() != (returns ? 0 : lanes.size()))
        fail($sformatf("%s: direction %0d confirmed %p", name, d, confirmed[d]));
      if (rx_map[d].half != half)
        fail($sformatf("%s: direction %0d half %0b", name, d, rx_map[d].half));
      start[d] = delivered[d];
    end
    repeat (2000) @(posedge clk);
    for (int d = 0; d < 2; d++) begin
      if (delivered[d] - start[d] < (half ? 400 : 800))
        fail(
            $sformatf(
            "%s: direction %0d delivered %0d flits in 2000 cycles", name, d, delivered[d] - start[d]
            ));
      $display(
          "%s, direction %0d: %0d cycles, %0d delivered, %0d NAKs, confirmed %p, miscorrected %0d, longest pause %0d",
          name, d, cycles, delivered[d], naks[d], confirmed[d], miscorrected[d], longest_quiet[d]);
    end
    send = 0;
    repeat (12) @(posedge clk);
  endtask

  // With column 2 on the spare, both detectors name lane 4 in the same
  // cycle, so the two changes to half width run at once.
  task automatic forced_case();
    int cycles = 0;
    int start_cancels = cancels;
    lane_map_t spared;
    bit changed = 0;
    spared            = LaneMapStraight;
    spared.spare_used = 1'b1;
    spared.spare_col  = LaneIdxW'(2);
    repeat (2) @(posedge clk);
    #0.3;
    rst_n = 1'b0;
    for (int d = 0; d < 2; d++) begin
      next_new[d]    = 0;
      tx_ptr[d]      = 0;
      exp[d]         = 0;
      acked[d]       = 0;
      nak_armed[d]   = 1;
      idle_cycles[d] = 0;
      delivered[d]   = 0;
      naks[d]        = 0;
      exp_seq[d]     = '0;
      confirmed[d].delete();
      longest_quiet[d] = 0;
      faults[d].delete();
      sent_count[d].delete();
      sent_hist[d].delete();
    end
    init_map = spared;
    @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    send = 1;
    repeat (300) @(posedge clk);
    hold_s1 = 1;
    starved = 0;
    #0.3;
    force g_unit[0].u_dut.u_health.suspect_valid_o = 1'b1;
    force g_unit[0].u_dut.u_health.suspect_lane_o = LaneIdxW'(4);
    force g_unit[0].u_dut.u_health.suspect_vec_o = lane_vec_t'(1 << 4);
    force g_unit[1].u_dut.u_health.suspect_vec_o = lane_vec_t'(1 << 4);
    force g_unit[1].u_dut.u_health.suspect_valid_o = 1'b1;
    force g_unit[1].u_dut.u_health.suspect_lane_o = LaneIdxW'(4);
    @(posedge clk);
    #0.3;
    release g_unit[0].u_dut.u_health.suspect_valid_o;
    release g_unit[0].u_dut.u_health.suspect_lane_o;
    release g_unit[0].u_dut.u_health.suspect_vec_o;
    release g_unit[1].u_dut.u_health.suspect_vec_o;
    release g_unit[1].u_dut.u_health.suspect_valid_o;
    release g_unit[1].u_dut.u_health.suspect_lane_o;
    while (cycles < Watchdog) begin
      @(posedge clk);
      cycles++;
      if (rx_map[0].half && rx_map[1].half) changed = 1;
      if (changed && rx_map[0] === spared && rx_map[1] === spared && tx_map[0] === spared &&
          tx_map[1] === spared) begin
        break;
      end
    end
    hold_s1 = 0;
    if (cycles >= Watchdog) stop_run($sformatf("forced case: watchdog after %0d cycles", cycles));
    if (confirmed[0].size() != 0 || confirmed[1].size() != 0) fail("forced case: lane confirmed");
    $display("forced case: %0d cycles, delivered %0d and %0d, S-1 lost %0d, sent without GO %0d, longest pauses %0d and %0d",
             cycles, delivered[0], delivered[1], held_s1, s1_without_go, longest_quiet[0],
             longest_quiet[1]);
    if (held_s1 == 0) fail("forced case: S-1 was never lost");
    if (s1_without_go == 0) fail("forced case: S-1 never went out with ACK in place of GO");
    send = 0;
    init_map = LaneMapStraight;
    repeat (12) @(posedge clk);
  endtask

  // One faulty lane from A to B at the interface defaults of the detector.
  // The lane must be on the spare within SweepFlits flits on the wire and be
  // confirmed, and no flit that passes the code check may differ from one
  // that was sent.
  task automatic sweep_case(fault_e kind, int lane, int pct);
    int flits = 0;
    int cycles = 0;
    bit spared = 0;
    int start;
    repeat (2) @(posedge clk);
    #0.3;
    rst_n = 1'b0;
    for (int d = 0; d < 2; d++) begin
      next_new[d]     = 0;
      tx_ptr[d]       = 0;
      exp[d]          = 0;
      acked[d]        = 0;
      nak_armed[d]    = 1;
      idle_cycles[d]  = 0;
      delivered[d]    = 0;
      naks[d]         = 0;
      miscorrected[d] = 0;
      exp_seq[d]      = '0;
      last_bit[d]     = '0;
      confirmed[d].delete();
      longest_quiet[d] = 0;
      faults[d].delete();
      sent_count[d].delete();
      sent_hist[d].delete();
    end
    faults[0].push_back('{kind: kind, lane: lane, pct: pct, stops: 0, ended: 0});
    @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    send = 1;
    while (!spared && flits <= SweepFlits) begin
      @(posedge clk);
      if (lane_rx_valid[0]) flits++;
      spared = rx_map[0].spare_used && int'(rx_map[0].spare_col) == lane;
    end
    while (spared && confirmed[0].size() == 0 && cycles < 4 * int'(cfg_check_len) + 2000) begin
      @(posedge clk);
      cycles++;
    end
    start = delivered[0];
    repeat (2000) @(posedge clk);
    $display("sweep %s lane %0d at %0d%%: %s after %0d flits, confirmed %p, %0d NAKs, miscorrected %0d, longest pause %0d",
             kind.name(), lane, pct, spared ? "spared" : "not spared", flits, confirmed[0], naks[0],
             miscorrected[0], longest_quiet[0]);
    if (!spared) fail($sformatf("sweep %s lane %0d: not on the spare within %0d flits", kind.name(),
                                lane, SweepFlits));
    else if (confirmed[0].size() != 1 || confirmed[0][0] != lane)
      fail($sformatf("sweep %s lane %0d: confirmed %p", kind.name(), lane, confirmed[0]));
    if (miscorrected[0] != 0)
      fail($sformatf("sweep %s lane %0d: %0d flits passed the code check with wrong contents",
                     kind.name(), lane, miscorrected[0]));
    if (delivered[0] - start < 800)
      fail($sformatf("sweep %s lane %0d: %0d flits delivered in 2000 cycles", kind.name(), lane,
                     delivered[0] - start));
    if (confirmed[1].size() != 0) fail($sformatf("sweep: clean direction confirmed %p", confirmed[1]));
    send = 0;
    repeat (12) @(posedge clk);
  endtask

  // +sweep=KIND:PCT runs every code lane with that fault, for example ones:1
  task automatic sweep(string spec);
    fault_e kind;
    int     pct;
    int     colon;
    colon = -1;
    for (int i = 0; i < spec.len(); i++) if (spec[i] == ":") colon = i;
    if (colon < 0) begin
      fail($sformatf("sweep %s: KIND:PCT expected", spec));
      return;
    end
    pct = spec.substr(colon + 1, spec.len() - 1).atoi();
    case (spec.substr(0, colon - 1))
      "ones":  kind = FAULT_ONES;
      "trans": kind = FAULT_TRANS;
      default: begin
        fail($sformatf("sweep %s: unknown fault kind", spec));
        return;
      end
    endcase
    cfg_window    = 16'd4096;
    cfg_check_len = 16'd2048;
    for (int lane = 0; lane < NumCols; lane++) sweep_case(kind, lane, pct);
  endtask

  initial begin
    string spec;
    repeat (3) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    if ($value$plusargs("sweep=%s", spec)) begin
      test_name = "test-lane-sweep";
      sweep(spec);
      if (errors == 0) $display("PASS test-lane-sweep");
      else $display("FAIL test-lane-sweep: %0d errors", errors);
      $finish;
    end
    pair_case("one lane each way", '{4}, '{9}, 0);
    pair_case("two lanes each way", '{2, 13}, '{6, 16}, 1);
    pair_case("same lanes each way", '{5, 10}, '{5, 10}, 1);
    forced_case();
    chan_delay = 96;
    pair_case("transient lane 7 each way, 96-cycle channels", '{7}, '{7}, 0, 1);
    chan_delay = 0;
    $display(
        "switch points dropped %0d, ACKs while waiting for GO %0d, cycles with ACK and GO due %0d",
        cancels, late_acks, both_due);
    if (both_due == 0) fail("no cycle had ACK and GO due at once");
    if (errors == 0) $display("PASS test-lane-pair");
    else $display("FAIL test-lane-pair: %0d errors", errors);
    $finish;
  end

endmodule
