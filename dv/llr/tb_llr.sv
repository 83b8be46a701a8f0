// =============================================================================
// tb_llr.sv : two llr units over lossy channels, self-checking
// =============================================================================

`include "thc_assert.svh"

module tb_llr;
  import thc_pkg::*;

  import "DPI-C" function int unsigned llr_crc32_ref(input bit [CrcMsgBytes*8-1:0] msg);

  localparam int unsigned TagW = 16;
  localparam int unsigned RxLatency = 3;
  localparam longint unsigned Watchdog = 400_000;

  // ===========================================================================
  // Clock, reset and training model
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n_a = 1'b0;
  logic rst_n_b = 1'b0;
  logic up_a = 1'b0;
  bit resume = 1'b0;
  logic up_b = 1'b0;
  logic flush = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always #1.04 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $error("watchdog: %0d cycles", cycle);
      $display("FAIL test-llr: watchdog");
      $finish;
    end
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================

  logic [15:0] ack_timeout = 16'd512;
  logic [7:0] replay_limit = 8'd8;
  logic [7:0] undec_limit = 8'd64;
  int unsigned load_pct = 70;
  int unsigned hold_pct = 0;

  // ===========================================================================
  // Units and channels
  // ===========================================================================

  typedef struct packed {
    logic                 tx_valid;
    slots_t               tx_slots;
    logic                 tx_ready;
    logic                 out_valid;
    payload_t             out_payload;
    logic                 lane_ready;
    logic [LaneCodeW-1:0] lc_tx;
    logic                 rx_valid;
    payload_t             rx_payload;
    logic                 rx_uncorr;
    logic                 rx_corr;
    logic                 dlv_valid;
    slots_t               dlv_slots;
    seq_t                 dlv_seq;
    seq_t                 exp_seq;
    logic                 lc_rx_valid;
    logic [LaneCodeW-1:0] lc_rx;
    logic                 link_down;
    down_cause_e          down_cause;
    logic                 retrain;
    seq_t                 last_good;
    logic                 cnt_tx_flit;
    logic                 cnt_rx_flit;
    logic                 cnt_replay;
    logic                 cnt_nak;
    logic                 cnt_corrected;
    logic                 idle;
  } side_t;

  side_t a;
  side_t b;

  thc_llr u_a (
      .clk_i             (clk),
      .rst_ni            (rst_n_a),
      .tx_valid_i        (a.tx_valid),
      .tx_slots_i        (a.tx_slots),
      .tx_ready_o        (a.tx_ready),
      .tx_valid_o        (a.out_valid),
      .tx_payload_o      (a.out_payload),
      .tx_ready_i        (a.lane_ready),
      .lc_tx_i           (a.lc_tx),
      .rx_valid_i        (a.rx_valid),
      .rx_payload_i      (a.rx_payload),
      .rx_corrected_i    (a.rx_corr),
      .rx_uncorrectable_i(a.rx_uncorr),
      .dlv_valid_o       (a.dlv_valid),
      .dlv_wire_o        (),
      .dlv_slots_o       (a.dlv_slots),
      .dlv_seq_o         (a.dlv_seq),
      .exp_seq_o         (a.exp_seq),
      .lc_rx_valid_o     (a.lc_rx_valid),
      .lc_rx_o           (a.lc_rx),
      .up_i              (up_a),
      .resume_i          (resume),
      .peer_last_good_i  (b.last_good),
      .link_down_o       (a.link_down),
      .down_cause_o      (a.down_cause),
      .retrain_o         (a.retrain),
      .last_good_o       (a.last_good),
      .cfg_ack_timeout_i (ack_timeout),
      .cfg_replay_limit_i(replay_limit),
      .cfg_undec_limit_i (undec_limit),
      .cnt_tx_flit_o     (a.cnt_tx_flit),
      .cnt_rx_flit_o     (a.cnt_rx_flit),
      .cnt_replay_o      (a.cnt_replay),
      .cnt_nak_o         (a.cnt_nak),
      .cnt_corrected_o   (a.cnt_corrected),
      .idle_o            (a.idle),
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
      .sink_o            (),
      .tunnel_rx_i       ('0)
  );

  thc_llr u_b (
      .clk_i             (clk),
      .rst_ni            (rst_n_b),
      .tx_valid_i        (b.tx_valid),
      .tx_slots_i        (b.tx_slots),
      .tx_ready_o        (b.tx_ready),
      .tx_valid_o        (b.out_valid),
      .tx_payload_o      (b.out_payload),
      .tx_ready_i        (b.lane_ready),
      .lc_tx_i           (b.lc_tx),
      .rx_valid_i        (b.rx_valid),
      .rx_payload_i      (b.rx_payload),
      .rx_corrected_i    (b.rx_corr),
      .rx_uncorrectable_i(b.rx_uncorr),
      .dlv_valid_o       (b.dlv_valid),
      .dlv_wire_o        (),
      .dlv_slots_o       (b.dlv_slots),
      .dlv_seq_o         (b.dlv_seq),
      .exp_seq_o         (b.exp_seq),
      .lc_rx_valid_o     (b.lc_rx_valid),
      .lc_rx_o           (b.lc_rx),
      .up_i              (up_b),
      .resume_i          (resume),
      .peer_last_good_i  (a.last_good),
      .link_down_o       (b.link_down),
      .down_cause_o      (b.down_cause),
      .retrain_o         (b.retrain),
      .last_good_o       (b.last_good),
      .cfg_ack_timeout_i (ack_timeout),
      .cfg_replay_limit_i(replay_limit),
      .cfg_undec_limit_i (undec_limit),
      .cnt_tx_flit_o     (b.cnt_tx_flit),
      .cnt_rx_flit_o     (b.cnt_rx_flit),
      .cnt_replay_o      (b.cnt_replay),
      .cnt_nak_o         (b.cnt_nak),
      .cnt_corrected_o   (b.cnt_corrected),
      .idle_o            (b.idle),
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
      .sink_o            (),
      .tunnel_rx_i       ('0)
  );

  tb_llr_channel u_ab (
      .clk_i              (clk),
      .flush_i            (flush),
      .in_valid_i         (a.out_valid && a.lane_ready),
      .in_payload_i       (a.out_payload),
      .out_valid_o        (b.rx_valid),
      .out_payload_o      (b.rx_payload),
      .out_uncorrectable_o(b.rx_uncorr)
  );

  tb_llr_channel u_ba (
      .clk_i              (clk),
      .flush_i            (flush),
      .in_valid_i         (b.out_valid && b.lane_ready),
      .in_payload_i       (b.out_payload),
      .out_valid_o        (a.rx_valid),
      .out_payload_o      (a.rx_payload),
      .out_uncorrectable_o(a.rx_uncorr)
  );

  // ===========================================================================
  // Order checkers
  // ===========================================================================

  logic start_a;
  logic start_b;
  logic restart_a;
  logic restart_b;
  logic [TagW-1:0] tag_a;
  logic [TagW-1:0] tag_b;

  // a link start empties both replay buffers, so both directions restart
  logic up_a_q = 1'b0;
  logic up_b_q = 1'b0;

  always @(posedge clk) begin
    up_a_q <= up_a;
    up_b_q <= up_b;
  end

  // a resumed link keeps both directions
  assign start_a   = up_a && !up_a_q;
  assign start_b   = up_b && !up_b_q;
  assign restart_a = start_a && !resume;
  assign restart_b = start_b && !resume;

  thc_llr_order_check #(
      .TagW      (TagW),
      .MaxPending(MaxOutstanding)
  ) u_check_ab (
      .clk_i        (clk),
      .rst_ni       (rst_n_a && rst_n_b),
      .restart_i    (restart_a || restart_b),
      .accept_i     (a.tx_valid && a.tx_ready),
      .deliver_i    (b.dlv_valid),
      .deliver_tag_i(b.dlv_slots[TagW-1:0]),
      .tag_o        (tag_a)
  );

  thc_llr_order_check #(
      .TagW      (TagW),
      .MaxPending(MaxOutstanding)
  ) u_check_ba (
      .clk_i        (clk),
      .rst_ni       (rst_n_a && rst_n_b),
      .restart_i    (restart_a || restart_b),
      .accept_i     (b.tx_valid && b.tx_ready),
      .deliver_i    (a.dlv_valid),
      .deliver_tag_i(a.dlv_slots[TagW-1:0]),
      .tag_o        (tag_b)
  );

  // ===========================================================================
  // Sources
  // ===========================================================================

  slots_t offer_a;
  slots_t offer_b;
  bit     offering_a = 0;
  bit     offering_b = 0;

  function automatic slots_t random_slots();
    slots_t slots;
    for (int unsigned i = 0; i < SlotBits; i += 32) begin
      slots[i+:32] = $urandom();
    end
    // Pack never sends a tunnel header, which the receiver takes out. The
    // tag below can make header 0 look like a plane-down message, so the
    // tunnel bit is always clear.
    slots.hdr[0].body.pdown.tunnel = 1'b0;
    return slots;
  endfunction

  always_comb begin
    a.tx_valid = offering_a;
    a.tx_slots = {offer_a[SlotBits-1:TagW], tag_a};
    b.tx_valid = offering_b;
    b.tx_slots = {offer_b[SlotBits-1:TagW], tag_b};
  end

  // The lane unit takes the output flit only while lane_ready is high. Low
  // cycles are drawn at random in one phase, where a real lane unit would
  // never leave it low for two cycles in a row.
  initial begin
    a.lane_ready = 1'b1;
    b.lane_ready = 1'b1;
  end

  always @(posedge clk) begin
    a.lane_ready <= ($urandom_range(99) >= hold_pct);
    b.lane_ready <= ($urandom_range(99) >= hold_pct);
  end

  // hold an offer until taken, then draw the next one
  always @(posedge clk) begin
    a.lc_tx <= LaneCodeW'($urandom());
    b.lc_tx <= LaneCodeW'($urandom());
    if (!offering_a || a.tx_ready) begin
      offering_a <= ($urandom_range(99) < load_pct);
      offer_a    <= random_slots();
    end
    if (!offering_b || b.tx_ready) begin
      offering_b <= ($urandom_range(99) < load_pct);
      offer_b    <= random_slots();
    end
  end

  // ===========================================================================
  // Scoreboards
  // ===========================================================================

  slots_t      sent_ab             [$];
  slots_t      sent_ba             [$];
  int unsigned delivered_ab = 0;
  int unsigned delivered_ba = 0;
  int unsigned delivered_total = 0;
  int unsigned crc_checked = 0;
  int unsigned idle_checked = 0;
  int unsigned window_full = 0;
  int unsigned replays = 0;
  int unsigned replays_a = 0;
  int unsigned naks = 0;

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  always @(posedge clk) begin
    if (restart_a || restart_b) begin
      sent_ab.delete();
      sent_ba.delete();
    end else begin
      if (a.tx_valid && a.tx_ready) sent_ab.push_back(a.tx_slots);
      if (b.tx_valid && b.tx_ready) sent_ba.push_back(b.tx_slots);
    end
    if (b.dlv_valid) begin
      if (sent_ab.size() == 0) fail("A to B: delivery with nothing sent");
      else if (sent_ab.pop_front() != b.dlv_slots) fail("A to B: delivered slots differ");
      delivered_ab++;
      delivered_total++;
    end
    if (a.dlv_valid) begin
      if (sent_ba.size() == 0) fail("B to A: delivery with nothing sent");
      else if (sent_ba.pop_front() != a.dlv_slots) fail("B to A: delivered slots differ");
      delivered_ba++;
      delivered_total++;
    end
    if (a.tx_valid && !a.tx_ready && a.lane_ready && up_a && !u_a.u_core.u_tx.replay_q)
      window_full++;
    if (a.cnt_replay) replays++;
    if (a.cnt_replay) replays_a++;
    if (b.cnt_replay) replays++;
    if (a.cnt_nak) naks++;
    if (b.cnt_nak) naks++;
  end

  // ===========================================================================
  // Transmit checks: CRC against zlib, idle fill, lane code
  // ===========================================================================

  logic [31:0] lfsr_a = 32'h1;
  logic [31:0] lfsr_b = 32'h1;
  logic [LaneCodeW-1:0] lc_a_q;
  logic [LaneCodeW-1:0] lc_b_q;

  function automatic logic [31:0] lfsr_next(logic [31:0] lfsr);
    return {lfsr[30:0], 1'b0} ^ (lfsr[31] ? 32'h0040_0007 : 32'h0);
  endfunction

  function automatic logic crc_ok(payload_t payload);
    return llr_crc32_ref(crc_msg_of(payload)) == payload.crc;
  endfunction

  function automatic slots_t fill_of(logic [31:0] lfsr);
    slots_t slots;
    for (int unsigned i = 0; i < SlotBits; i++) slots[i] = lfsr[i%32];
    return slots;
  endfunction

  // A held flit keeps the lane code of the cycle it was composed in. While
  // up is low a flit is composed in every cycle.
  always @(posedge clk) begin
    if (a.lane_ready || !up_a) lc_a_q <= a.lc_tx;
    if (b.lane_ready || !up_b) lc_b_q <= b.lc_tx;
    if (!up_a && !resume) lfsr_a <= 32'h1;
    if (!up_b && !resume) lfsr_b <= 32'h1;
    if (a.out_valid && a.lane_ready) begin
      crc_checked++;
      if (!crc_ok(a.out_payload)) fail("A: transmitted CRC differs from zlib");
      if (a.out_payload.ctrl.lane_code != lc_a_q) fail("A: lane code not inserted");
      if (!a.out_payload.ctrl.seqd) begin
        idle_checked++;
        if (a.out_payload.slots != fill_of(lfsr_a)) fail("A: idle fill differs");
        lfsr_a <= lfsr_next(lfsr_a);
      end
    end
    if (b.out_valid && b.lane_ready) begin
      crc_checked++;
      if (!crc_ok(b.out_payload)) fail("B: transmitted CRC differs from zlib");
      if (b.out_payload.ctrl.lane_code != lc_b_q) fail("B: lane code not inserted");
      if (!b.out_payload.ctrl.seqd) begin
        idle_checked++;
        if (b.out_payload.slots != fill_of(lfsr_b)) fail("B: idle fill differs");
        lfsr_b <= lfsr_next(lfsr_b);
      end
    end
  end

  // ===========================================================================
  // Receive checks against a reference of the delivery rule
  // ===========================================================================

  typedef struct packed {
    logic  valid;
    logic  bad;
    logic  corr;
    ctrl_t ctrl;
  } seen_t;

  // The lane unit's correction flag, drawn at random on flits that are not
  // flagged uncorrectable. Only the ones that pass CRC on a running link count.
  logic corr_draw_a = 1'b0;
  logic corr_draw_b = 1'b0;

  always @(posedge clk) begin
    corr_draw_a <= ($urandom_range(99) < 10);
    corr_draw_b <= ($urandom_range(99) < 10);
  end

  assign a.rx_corr = corr_draw_a && !a.rx_uncorr;
  assign b.rx_corr = corr_draw_b && !b.rx_uncorr;

  seen_t       [RxLatency-1:0] seen_a;
  seen_t       [RxLatency-1:0] seen_b;
  seq_t                        expect_a = '0;
  seq_t                        expect_b = '0;
  int unsigned                 bad_rx_a = 0;
  int unsigned                 bad_rx_b = 0;
  int unsigned                 nak_tx_a = 0;
  int unsigned                 nak_tx_b = 0;
  bit                          active_a = 0;
  bit                          active_b = 0;
  bit                          active_a_q = 0;
  bit                          active_b_q = 0;

  // receive side of one unit: every good flit gives its lane code and ack,
  // exactly the good in-order sequenced flits are delivered
  task automatic check_rx(string name, seen_t seen, bit active, logic dlv_valid, seq_t dlv_seq,
                          logic lc_valid, logic [LaneCodeW-1:0] lc, logic corrected,
                          ref seq_t expected);
    bit good;
    bit in_order;
    good = active && seen.valid && !seen.bad;
    in_order = good && seen.ctrl.seqd && (seen.ctrl.seq == expected);
    if (lc_valid != good)
      fail($sformatf("%s: lane code valid %0b, expected %0b", name, lc_valid, good));
    if (lc_valid && lc != seen.ctrl.lane_code) fail($sformatf("%s: lane code differs", name));
    if (corrected != (good && seen.corr))
      fail($sformatf("%s: corrected count %0b, expected %0b", name, corrected, good && seen.corr));
    if (dlv_valid != in_order)
      fail($sformatf("%s: delivery %0b, expected %0b", name, dlv_valid, in_order));
    if (dlv_valid && dlv_seq != expected)
      fail($sformatf("%s: delivered sequence %0d, expected %0d", name, dlv_seq, expected));
    if (in_order) expected++;
  endtask

  always @(posedge clk) begin
    seen_a <= {
      seen_a[RxLatency-2:0],
      seen_t
'{
          valid: a.rx_valid,
          bad: a.rx_uncorr || !crc_ok(a.rx_payload),
          corr: a.rx_corr,
          ctrl: a.rx_payload.ctrl
      }
    };
    seen_b <= {
      seen_b[RxLatency-2:0],
      seen_t
'{
          valid: b.rx_valid,
          bad: b.rx_uncorr || !crc_ok(b.rx_payload),
          corr: b.rx_corr,
          ctrl: b.rx_payload.ctrl
      }
    };
    if (rst_n_a && rst_n_b) begin
      check_rx("A", seen_a[RxLatency-1], active_a_q, a.dlv_valid, a.dlv_seq, a.lc_rx_valid, a.lc_rx,
               a.cnt_corrected, expect_a);
      check_rx("B", seen_b[RxLatency-1], active_b_q, b.dlv_valid, b.dlv_seq, b.lc_rx_valid, b.lc_rx,
               b.cnt_corrected, expect_b);
      // after this cycle's delivery, in the same block to avoid a race
      if (active_a_q && a.last_good != seq_t'(expect_a - 1'b1))
        fail("A: last_good_o differs from the deliveries");
      if (active_b_q && b.last_good != seq_t'(expect_b - 1'b1))
        fail("B: last_good_o differs from the deliveries");
    end
    // every NAK answers a flit that failed, none answers a good flit
    if (a.rx_valid && (a.rx_uncorr || !crc_ok(a.rx_payload))) bad_rx_a++;
    if (b.rx_valid && (b.rx_uncorr || !crc_ok(b.rx_payload))) bad_rx_b++;
    if (a.out_valid && a.lane_ready && a.out_payload.ctrl.nak) begin
      nak_tx_a++;
      if (nak_tx_a > bad_rx_a) fail("A: more NAKs than failed flits");
    end
    if (b.out_valid && b.lane_ready && b.out_payload.ctrl.nak) begin
      nak_tx_b++;
      if (nak_tx_b > bad_rx_b) fail("B: more NAKs than failed flits");
    end
  end

  // link activity as the specification defines it, one cycle behind up, and
  // the receive decision one cycle ahead of its outputs
  always @(posedge clk) begin
    active_a_q <= active_a && !a.link_down;
    active_b_q <= active_b && !b.link_down;
    if (start_a) active_a <= 1;
    if (start_b) active_b <= 1;
    if (restart_a) expect_a <= '0;
    if (restart_b) expect_b <= '0;
    if (a.link_down || !up_a) active_a <= 0;
    if (b.link_down || !up_b) active_b <= 0;
  end

  // the ack field is the last in-order sequence number of the cycle before,
  // 0xFF on a link just started, and never runs ahead of the deliveries
  seq_t last_good_a_q;
  seq_t last_good_b_q;
  bit   fresh_a_q;
  bit   fresh_b_q;

  always @(posedge clk) begin
    if (a.lane_ready || !up_a) begin
      last_good_a_q <= a.last_good;
      fresh_a_q     <= (!up_a && !resume) || restart_a;
    end
    if (b.lane_ready || !up_b) begin
      last_good_b_q <= b.last_good;
      fresh_b_q     <= (!up_b && !resume) || restart_b;
    end
    if (a.out_valid && a.lane_ready &&
        a.out_payload.ctrl.ack != (fresh_a_q ? 8'hFF : last_good_a_q))
      fail("A: ack field differs from the last in-order sequence");
    if (b.out_valid && b.lane_ready &&
        b.out_payload.ctrl.ack != (fresh_b_q ? 8'hFF : last_good_b_q))
      fail("B: ack field differs from the last in-order sequence");
  end

  // no transfer while a unit is in reset
  `THC_ASSERT(tb_no_accept_in_reset_a, !rst_n_a |-> !a.tx_ready, clk, 1'b1)
  `THC_ASSERT(tb_no_accept_in_reset_b, !rst_n_b |-> !b.tx_ready, clk, 1'b1)
  `THC_ASSERT(tb_counters_match_a, a.cnt_rx_flit == a.dlv_valid, clk, rst_n_a)
  `THC_ASSERT(tb_tx_while_up_a, a.out_valid |-> up_a, clk, rst_n_a)
  `THC_ASSERT(tb_tx_every_cycle_a, up_a |-> a.out_valid, clk, rst_n_a)
  `THC_ASSERT(tb_tx_every_cycle_b, up_b |-> b.out_valid, clk, rst_n_b)

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  int unsigned link_downs_a = 0;
  int unsigned retrains_a = 0;
  int unsigned link_downs_b = 0;
  int unsigned retrains_b = 0;

  down_cause_e cause_a = DOWN_TRAINING;
  down_cause_e cause_b = DOWN_TRAINING;

  always @(posedge clk) begin
    if (a.link_down) cause_a = a.down_cause;
    if (b.link_down) cause_b = b.down_cause;
    if (a.link_down) link_downs_a++;
    if (a.retrain) retrains_a++;
    if (b.link_down) link_downs_b++;
    if (b.retrain) retrains_b++;
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_errors(int unsigned drop, int unsigned uncorr, int unsigned flip);
    u_ab.drop_pct   = drop;
    u_ba.drop_pct   = drop;
    u_ab.uncorr_pct = uncorr;
    u_ba.uncorr_pct = uncorr;
    u_ab.flip_pct   = flip;
    u_ba.flip_pct   = flip;
  endtask

  task automatic set_latency(int unsigned latency);
    u_ab.latency = latency;
    u_ba.latency = latency;
  endtask

  // training model: both sides drop, in-flight flits vanish, both come back
  task automatic restart_link();
    up_a  = 0;
    up_b  = 0;
    flush = 1;
    wait_cycles(16);
    flush = 0;
    wait_cycles(4);
    @(negedge clk);
    up_a = 1;
    up_b = 1;
  endtask

  // stop the sources and wait for every flit to be delivered and acknowledged
  task automatic drain(string phase);
    int unsigned waited = 0;
    int unsigned saved_load = load_pct;
    load_pct = 0;
    wait_cycles(2);
    while (!(a.idle && b.idle && sent_ab.size() == 0 && sent_ba.size() == 0 && !offering_a && !offering_b)) begin
      @(posedge clk);
      waited++;
      if (waited > 60_000) begin
        fail($sformatf(
             "%s: not drained, %0d and %0d flits outstanding", phase, sent_ab.size(), sent_ba.size()
             ));
        break;
      end
    end
    load_pct = saved_load;
  endtask

  task automatic expect_no_link_down(string phase, int unsigned downs_before);
    if (link_downs_a + link_downs_b != downs_before)
      fail($sformatf("%s: unexpected link-down", phase));
  endtask

  initial begin
    int unsigned downs;
    int unsigned replays_before;
    int unsigned delivered_before;
    longint unsigned start;

    // the reference against the two values the specification gives
    if (llr_crc32_ref('0) != 32'h2BCC_01E5) fail("zlib reference: zero message");
    if (llr_crc32_ref({{SlotBits{1'b0}}, 24'h01_052A}) != 32'hCEEA_131C)
      fail("zlib reference: message 2");

    set_latency(6);
    set_errors(0, 0, 0);
    wait_cycles(5);
    rst_n_a = 1;
    rst_n_b = 1;
    wait_cycles(5);
    @(negedge clk);
    up_a = 1;
    up_b = 1;

    // random traffic with drops and corruption, many sequence wraps
    set_errors(2, 2, 2);
    downs = link_downs_a + link_downs_b;
    wait_cycles(30_000);
    drain("random traffic");
    expect_no_link_down("random traffic", downs);
    $display("random traffic: %0d flits delivered, %0d replays, %0d NAKs", delivered_total,
             replays, naks);
    if (delivered_ab < 4 * 256 || delivered_ba < 4 * 256)
      fail("random traffic: too few flits for sequence wrap");

    // long channel: the 254-flit window fills
    set_latency(200);
    ack_timeout = 16'd1500;
    set_errors(1, 1, 1);
    load_pct = 100;
    wait_cycles(12_000);
    drain("long channel");
    expect_no_link_down("long channel", downs);
    if (window_full == 0) fail("long channel: window never full");
    $display("long channel: window full for %0d cycles", window_full);
    load_pct = 70;
    set_latency(6);
    ack_timeout = 16'd512;

    // reset of each unit alone in mid-traffic, the source offering throughout
    for (int unsigned unit = 0; unit < 2; unit++) begin
      wait_cycles(3_000);
      if (unit == 0) rst_n_a = 0;
      else rst_n_b = 0;
      up_a  = 0;
      up_b  = 0;
      flush = 1;
      wait_cycles(5);
      @(negedge clk);
      rst_n_a = 1;
      rst_n_b = 1;
      flush   = 0;
      @(posedge clk);
      if (a.tx_ready || b.tx_ready) fail("reset: ready before the link is up");
      wait_cycles(10);
      @(negedge clk);
      up_a  = 1;
      up_b  = 1;
      downs = link_downs_a + link_downs_b;
      wait_cycles(5_000);
      drain("after reset");
      expect_no_link_down("after reset", downs);
    end

    // undecodable run on A to B
    set_errors(0, 0, 0);
    wait_cycles(200);
    downs = link_downs_b;
    u_ab.uncorr_pct = 100;
    start = cycle;
    while (link_downs_b == downs && cycle - start < 200) @(posedge clk);
    if (link_downs_b == downs) fail("undecodable run: no link-down at B");
    else if (retrains_b == 0) fail("undecodable run: no retrain at B");
    else if (cause_b != DOWN_UNDECODABLE) fail("undecodable run: wrong down cause at B");
    else $display("undecodable run: link-down after %0d cycles", cycle - start);
    u_ab.uncorr_pct = 0;
    // training drops up some time after the retrain request
    wait_cycles(50);
    restart_link();
    wait_cycles(2_000);
    drain("after undecodable run");

    // replays that deliver nothing
    ack_timeout = 16'd100;
    wait_cycles(200);
    downs = link_downs_a;
    replays_before = replays_a;
    u_ab.flip_pct = 100;
    start = cycle;
    while (link_downs_a == downs && cycle - start < 5_000) @(posedge clk);
    if (link_downs_a == downs) fail("replay limit: no link-down at A");
    else if (retrains_a == 0) fail("replay limit: no retrain at A");
    else if (cause_a != DOWN_REPLAY) fail("replay limit: wrong down cause at A");
    else
      $display(
          "replay limit: link-down after %0d cycles, %0d replays",
          cycle - start,
          replays_a - replays_before
      );
    if (replays_a - replays_before != replay_limit)
      fail("replay limit: replay count differs from the limit");
    u_ab.flip_pct = 0;
    ack_timeout   = 16'd512;
    wait_cycles(50);
    restart_link();
    wait_cycles(2_000);
    drain("after replay limit");

    // training loss at A alone
    downs = link_downs_a;
    @(negedge clk);
    up_a = 0;
    wait_cycles(3);
    if (link_downs_a != downs + 1) fail("training loss: no single link-down at A");
    else if (cause_a != DOWN_TRAINING) fail("training loss: wrong down cause at A");
    restart_link();

    // both sides kept: the link resumes with errors on, nothing lost
    set_errors(2, 2, 2);
    delivered_before = delivered_total;
    wait_cycles(2_000);
    $display("resume with %0d and %0d flits undelivered", sent_ab.size(), sent_ba.size());
    if (sent_ab.size() == 0 && sent_ba.size() == 0) fail("resume: no flit outstanding to replay");
    resume = 1;
    restart_link();
    wait_cycles(3_000);
    drain("after resume");
    resume = 0;
    if (delivered_total - delivered_before < 500) fail("resume: too few flits");

    // lane holds at random with errors on, nothing lost or repeated
    set_errors(2, 2, 2);
    hold_pct = 30;
    delivered_before = delivered_total;
    downs = link_downs_a + link_downs_b;
    wait_cycles(10_000);
    drain("lane holds");
    expect_no_link_down("lane holds", downs);
    hold_pct = 0;
    $display("lane holds: %0d flits delivered", delivered_total - delivered_before);
    if (delivered_total - delivered_before < 1000) fail("lane holds: too few flits");

    // traffic again, errors on
    set_errors(3, 3, 3);
    delivered_before = delivered_total;
    downs = link_downs_a + link_downs_b;
    wait_cycles(10_000);
    drain("final traffic");
    expect_no_link_down("final traffic", downs);
    if (delivered_total - delivered_before < 1000) fail("final traffic: too few flits");

    $display("delivered %0d, CRC checks %0d, idle fills %0d, replays %0d, NAKs %0d",
             delivered_total, crc_checked, idle_checked, replays, naks);
    if (errors == 0) $display("PASS test-llr");
    else $display("FAIL test-llr: %0d errors", errors);
    $finish;
  end

endmodule
