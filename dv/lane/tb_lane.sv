// =============================================================================
// tb_lane.sv : unit testbench for the lane unit
// =============================================================================

`timescale 1ns / 1ps

module tb_lane;

  import thc_pkg::*;
  import tb_lane_model_pkg::*;

  localparam int WatchdogFlits = 400000;
  localparam int StallMargin = 2048;
  localparam int SpareFlits = 65536;
  localparam int CheckSettle = 16;
  localparam int CodeDelay = 8;
  localparam int AckDelay = 24;
  localparam int SentDepth = 256;

  typedef enum int {
    FAULT_NONE,
    FAULT_ONES,
    FAULT_TRANS
  } fault_e;

  // one flit taken by the encoder
  typedef struct {
    pay_t      payload;
    int        flip_col[$];
    int        flip_row[$];
    lane_map_t map;
    bit        corrupt;
    matrix_t   seen;
  } flit_rec_t;

  typedef struct packed {
    logic                 valid;
    seq_t                 seq;
    logic [LaneCodeW-1:0] code;
  } dlv_rec_t;

  typedef struct {
    fault_e kind;
    int     lane;
    int     pct;
    bit     stops;
    bit     ended;
  } fault_t;

  typedef enum int {
    END_CONFIRM,
    END_RETURN
  } end_e;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      tx_valid = 1'b0;
  payload_t                  tx_payload;
  phy_word_t                 lane_tx;
  phy_word_t                 lane_rx;
  logic                      lane_rx_valid = 1'b0;
  logic                      rx_valid;
  payload_t                  rx_payload;
  logic                      rx_corrected;
  logic                      rx_uncorrectable;
  logic                      dlv_valid = 1'b0;
  seq_t                      dlv_seq = '0;
  seq_t                      exp_seq = '0;
  logic      [LaneCodeW-1:0] lc_tx;
  logic                      lc_rx_valid = 1'b0;
  logic      [LaneCodeW-1:0] lc_rx = '0;
  lane_map_t                 tx_map_init = LaneMapStraight;
  lane_map_t                 rx_map_init = LaneMapStraight;
  lane_map_t                 rx_map;
  lane_map_t                 tx_map;
  logic      [         15:0] cfg_window = '0;
  logic      [          7:0] cfg_threshold = 8'd4;
  logic      [         15:0] cfg_check_len = 16'd2048;
  col_vec_t                  col_err;
  logic                      tx_ready;
  logic                      lane_fault;
  logic      [ LaneIdxW-1:0] lane_fault_idx;

  always #1.041 clk = !clk;

  thc_lane u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .tx_valid_i        (tx_valid),
      .tx_payload_i      (tx_payload),
      .tx_ready_o        (tx_ready),
      .lane_tx_o         (lane_tx),
      .lane_rx_i         (lane_rx),
      .lane_rx_valid_i   (lane_rx_valid),
      .rx_valid_o        (rx_valid),
      .rx_payload_o      (rx_payload),
      .rx_corrected_o    (rx_corrected),
      .rx_uncorrectable_o(rx_uncorrectable),
      .dlv_valid_i       (dlv_valid),
      .dlv_seq_i         (dlv_seq),
      .exp_seq_i         (exp_seq),
      .lc_tx_o           (lc_tx),
      .lc_rx_valid_i     (lc_rx_valid),
      .lc_rx_i           (lc_rx),
      .tx_map_init_i     (tx_map_init),
      .rx_map_init_i     (rx_map_init),
      .rx_map_o          (rx_map),
      .tx_map_o          (tx_map),
      .cfg_window_i      (cfg_window),
      .cfg_threshold_i   (cfg_threshold),
      .cfg_check_len_i   (cfg_check_len),
      .col_err_o         (col_err),
      .lane_fault_o      (lane_fault),
      .lane_fault_idx_o  (lane_fault_idx)
  );

  // ===========================================================================
  // Product-code properties, random flits with zero, one or two flips
  // ===========================================================================

  payload_t                pc_payload;
  logic     [         1:0] pc_flips = '0;
  logic     [LaneIdxW-1:0] pc_col_a = '0;
  logic     [         5:0] pc_row_a = '0;
  logic     [LaneIdxW-1:0] pc_col_b = '0;
  logic     [         5:0] pc_row_b = '0;
  logic                    pc_check;
  logic                    pc_ok;
  int                      pc_checks = 0;

  thc_pc_check u_pc_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .payload_i(pc_payload),
      .flips_i  (pc_flips),
      .col_a_i  (pc_col_a),
      .row_a_i  (pc_row_a),
      .col_b_i  (pc_col_b),
      .row_b_i  (pc_row_b),
      .check_o  (pc_check),
      .ok_o     (pc_ok)
  );

  code_word_t pc_code;
  logic       pc_even;
  logic       pc_enc_check;
  logic       pc_enc_ok;
  logic       pc_dec_check;
  logic       pc_dec_ok;

  thc_pc_enc_check u_pc_enc_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .payload_i(pc_payload),
      .check_o  (pc_enc_check),
      .ok_o     (pc_enc_ok)
  );

  thc_pc_dec_check u_pc_dec_check (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .code_i (pc_code),
      .flips_i(pc_flips),
      .col_a_i(pc_col_a),
      .row_a_i(pc_row_a),
      .col_b_i(pc_col_b),
      .row_b_i(pc_row_b),
      .even_o (pc_even),
      .check_o(pc_dec_check),
      .ok_o   (pc_dec_ok)
  );

  // the decoder harness takes code words from the reference encoder
  always @(pc_payload) begin
    matrix_t m;
    encode(pay_t'(pc_payload), m);
    for (int c = 0; c < Cols; c++) begin
      for (int r = 0; r < Rows; r++) pc_code[c][r] = m[c][r];
    end
  end

  always @(negedge clk) begin
    automatic int col_a = $urandom_range(Cols - 1);
    automatic int row_a = $urandom_range(Rows - 1);
    automatic int col_b = $urandom_range(Cols - 1);
    automatic int row_b = $urandom_range(Rows - 1);
    if (col_a == col_b && row_a == row_b) row_b = (row_a + 1) % Rows;
    pc_payload <= payload_t'(random_payload());
    pc_flips   <= 2'($urandom_range(2));
    pc_col_a   <= LaneIdxW'(col_a);
    pc_row_a   <= 6'(row_a);
    pc_col_b   <= LaneIdxW'(col_b);
    pc_row_b   <= 6'(row_b);
    if (rst_n && pc_check) begin
      pc_checks++;
      if (!pc_ok) fail("end-to-end product-code check failed");
      if (!pc_enc_check || !pc_enc_ok) fail("encoder harness check failed");
      if (!pc_dec_check || !pc_dec_ok) fail("decoder harness check failed");
      if (!pc_even) fail("reference code word not even");
    end
  end

  // ===========================================================================
  // Bench state
  // ===========================================================================

  int                        errors = 0;
  bit                        link_mode = 0;
  bit                        send = 0;
  int                        inject_weight = 0;
  lane_map_t                 code_map = LaneMapStraight;
  fault_t                    faults                     [    $];
  bit                        strict = 1;
  bit                        repetitive = 0;
  int                        corrupt_pct = 0;
  int                        slip_every = 0;
  bit                        dr8_armed = 0;
  int                        dr8_seq = -1;
  int                        dr8_naks = -1;
  int                        dr8_delivered = -1;
  int                        dr8_cycle = -1;
  int                        dr8_nak_cycle = -1;
  localparam int Dr8Tries = 4;
  dlv_rec_t                  dlv_pipe                   [    2];
  flit_rec_t                 txq                        [    $];
  flit_rec_t                 rxq                        [    $];
  int                        chan_cycle = 0;
  phy_word_t                 chan_last;
  bit                        chan_late = 0;
  int                        chan_count = 0;
  bit        [         63:0] last_bit;
  int                        stat_flits                 [    9];
  int                        stat_bad                   [    9];
  int                        stat_fixed_wrong           [    9];
  int                        stat_clean_wrong           [    9];
  int                        half_flits = 0;
  int                        col_err_seen               [Lanes];
  int                        faults_seen = 0;
  int                        fault_idx_list             [    $];
  int                        delivered = 0;
  int                        miscorrected = 0;
  int                        naks = 0;
  lane_map_t                 final_map;
  pay_t                      slots_by_seq               [  256];
  int                        sent_count                 [pay_t];
  pay_t                      sent_hist                  [    $];
  logic      [LaneCodeW-1:0] code_hist                  [    $];
  int                        next_new = 0;
  int                        tx_ptr = 0;
  int                        exp = 0;
  int                        acked = 0;
  int                        exp_hist                   [    $];
  bit                        nak_armed = 1;
  int                        idle_cycles = 0;

  // the encoder's lane valid has no port, so the bench reads it inside the unit
  logic                      tx_lane_valid;

  assign tx_lane_valid = u_dut.tx_lane_valid;

  // handshake and framing events inside the unit
  int cancels = 0;
  int late_acks = 0;
  int realigns = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_ctl.tx_state_q == 2 && u_dut.u_ctl.tx_state_d == 1) cancels++;
    if (rst_n && u_dut.u_ctl.tx_state_q == 1 && u_dut.u_ctl.peer_ack) late_acks++;
    if (rst_n && u_dut.u_dec.valid_i && u_dut.u_dec.map_q.half && !u_dut.u_dec.second_q &&
        u_dut.u_dec.frame_seen) begin
      realigns++;
    end
  end

  // ===========================================================================
  // Progress watchdog
  // ===========================================================================

  // The longest legitimate pause is a lane that fails every flit until the
  // detector names it at the end of a window and the spare change decodes,
  // one window plus a lane-code round trip. A window counts decoded flits,
  // so the limit doubles for half width.
  int quiet_cycles = 0;
  int longest_quiet = 0;
  int last_delivered = 0;

  function automatic int stall_limit();
    return 2 * int'(cfg_window) + StallMargin;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !link_mode || !send || delivered != last_delivered) quiet_cycles = 0;
    else quiet_cycles++;
    last_delivered = delivered;
    if (quiet_cycles > longest_quiet) longest_quiet = quiet_cycles;
    if (quiet_cycles > stall_limit())
      stop_run($sformatf("no flit delivered for %0d cycles", quiet_cycles));
  end

  // ===========================================================================
  // Functions
  // ===========================================================================

  function automatic pay_t random_payload();
    pay_t p;
    for (int w = 0; w < PayBits; w += 32) begin
      bit [31:0] v = $urandom();
      for (int b = 0; b < 32 && w + b < PayBits; b++) p[w+b] = v[b];
    end
    return p;
  endfunction

  // the same 16-bit word in every row of the slot area
  function automatic pay_t repeated_slots(pay_t p);
    for (int k = 56; k < PayBits; k++) p[k] = k[2] ^ k[3];
    return p;
  endfunction

  function automatic bit [63:0] column(matrix_t m, int c);
    bit [63:0] w;
    for (int r = 0; r < Rows; r++) w[r] = m[c][r];
    return w;
  endfunction

  // i-th lane left after the map's exclusions, as the interface defines it
  function automatic int good_lane(lane_map_t map, int pos);
    int n = 0;
    for (int l = 0; l < Lanes; l++) begin
      if (l == int'(map.half_bad)) continue;
      if (map.spare_used && l == int'(map.spare_col)) continue;
      if (n == pos) return l;
      n++;
    end
    return -1;
  endfunction

  // lane and cycle of a column as the receiver reads it
  function automatic int lane_of(lane_map_t map, int col);
    if (map.half) return good_lane(map, col % 9);
    if (map.spare_used && col == int'(map.spare_col)) return Spare;
    return col;
  endfunction

  function automatic int cycle_of(lane_map_t map, int col);
    return (map.half && col >= 9) ? 1 : 0;
  endfunction

  function automatic bit isolated(lane_map_t map, int lane);
    if (map.half && lane == int'(map.half_bad)) return 1;
    return map.spare_used && lane == int'(map.spare_col);
  endfunction

  function automatic phy_word_t expected_lanes(matrix_t m, lane_map_t map, int k);
    phy_word_t w;
    for (int l = 0; l < Lanes; l++) w[l] = pattern_of(l);
    if (!map.half) begin
      for (int c = 0; c < Cols; c++) w[c] = column(m, c);
      if (map.spare_used) w[Spare] = column(m, map.spare_col);
    end else begin
      for (int i = 0; i < 9; i++) begin
        if (k == 0) w[good_lane(map, i)] = column(m, i);
        else if (i < 8) w[good_lane(map, i)] = column(m, 9 + i);
        else w[good_lane(map, i)] = HalfFrameWord;
      end
    end
    return w;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  // A watchdog ends the run at once, because every later case would only
  // wait for its own watchdog as well.
  task automatic stop_run(string msg);
    fail(msg);
    $display("FAIL test-lane: %0d errors, stopped by the watchdog", errors);
    $finish;
  endtask

  // ===========================================================================
  // Transmit, channel and receive
  // ===========================================================================

  // Inputs change and outputs are read at the falling edge, half a cycle
  // away from the edge the unit samples on.
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlv_pipe[0] = '{valid: 0, seq: 0, code: 0};
      dlv_pipe[1] = '{valid: 0, seq: 0, code: 0};
      lane_rx_valid <= 1'b0;
      tx_valid      <= 1'b0;
      dlv_valid     <= 1'b0;
      lc_rx_valid   <= 1'b0;
      txq.delete();
      rxq.delete();
      code_hist.delete();
      exp_hist.delete();
      chan_cycle = 0;
      chan_late  = 0;
    end else begin
      // Delivery two cycles after acceptance, as behind a CRC pipeline. In
      // other cycles the codes of a clean reverse direction arrive with the
      // same delay as the loopback.
      code_hist.push_back(lc_tx);
      if (code_hist.size() > CodeDelay) void'(code_hist.pop_front());
      dlv_valid <= dlv_pipe[1].valid;
      dlv_seq   <= dlv_pipe[1].seq;
      if (dlv_pipe[1].valid) begin
        lc_rx_valid <= 1'b1;
        lc_rx       <= dlv_pipe[1].code;
      end else begin
        lc_rx_valid <= link_mode && code_hist.size() == CodeDelay;
        lc_rx       <= code_hist[0];
      end
      dlv_pipe[1] = dlv_pipe[0];
      dlv_pipe[0] = '{valid: 0, seq: 0, code: 0};

      // acks come back a round trip after delivery
      exp_hist.push_back(exp);
      if (exp_hist.size() > AckDelay) acked = exp_hist.pop_front();

      // receive check
      if (rx_valid) begin
        if (link_mode) begin
          link_receive();
        end else if (rxq.size() == 0) begin
          fail("rx_valid_o without a flit in flight");
        end else begin
          check_decode(rxq.pop_front());
        end
      end

      channel();

      // transmit, holding the flit while the encoder is busy
      if (send && tx_ready) begin
        automatic flit_rec_t rec;
        automatic payload_t  p;
        if (link_mode) begin
          link_transmit(p);
          rec.map = u_dut.u_ctl.tx_flit_map_o;
        end else begin
          p = random_payload();
          rec.map = code_map;
          pick_flips(rec);
        end
        rec.payload = p;
        txq.push_back(rec);
        tx_payload <= p;
        tx_valid   <= 1'b1;
      end else if (!send) begin
        tx_valid <= 1'b0;
      end
    end
  end

  // The map of a link flit is only known once the control field is on the
  // unit's input, so it is read again there.
  always @(posedge clk) begin
    if (rst_n && link_mode && tx_valid && tx_ready && txq.size() > 0) begin
      txq[$].map = u_dut.u_ctl.tx_flit_map_o;
      if (dr8_armed && u_dut.u_ctl.tx_state_q == 2 && tx_payload.ctrl.seqd &&
          tx_payload.ctrl.seq == seq_t'(u_dut.u_ctl.go_seq_q + 1) && txq[$].map.half) begin
        txq[$].corrupt = 1;
        dr8_armed      = 0;
        dr8_seq        = tx_payload.ctrl.seq;
      end
    end
  end

  task automatic channel();
    phy_word_t phys;
    phys = lane_tx;
    if (tx_lane_valid) begin
      if (txq.size() == 0) begin
        fail("lane cycle without a flit");
      end else begin
        automatic matrix_t m;
        automatic int k = chan_cycle;
        encode(txq[0].payload, m);
        if (!link_mode) check_encode(phys, expected_lanes(m, txq[0].map, k));
        for (int i = 0; i < txq[0].flip_col.size(); i++) begin
          if (cycle_of(txq[0].map, txq[0].flip_col[i]) == k) begin
            phys[lane_of(txq[0].map, txq[0].flip_col[i])][txq[0].flip_row[i]] ^= 1'b1;
          end
        end
        if (txq[0].corrupt && k == 0) begin
          for (int i = 0; i < 3; i++) phys[lane_of(txq[0].map, i)][10+10*i] ^= 1'b1;
        end
        if (corrupt_pct > 0 && $urandom_range(99) < corrupt_pct) begin
          for (int i = 0; i < 3; i++) phys[$urandom_range(10)][10*i+$urandom_range(9)] ^= 1'b1;
        end
        apply_faults(phys);
        for (int c = 0; c < Cols; c++) begin
          if (cycle_of(txq[0].map, c) == k) begin
            for (int r = 0; r < Rows; r++) txq[0].seen[c][r] = phys[lane_of(txq[0].map, c)][r];
          end
        end
        if (k + 1 == (txq[0].map.half ? 2 : 1)) begin
          if (!link_mode) rxq.push_back(txq[0]);
          void'(txq.pop_front());
          chan_cycle = 0;
        end else begin
          chan_cycle = k + 1;
        end
      end
    end

    // a slip repeats or drops one cycle, as a lane-to-lane clock slip would
    chan_count++;
    if (slip_every > 0 && chan_count % slip_every == 0) chan_late = !chan_late;
    lane_rx       <= chan_late ? chan_last : phys;
    lane_rx_valid <= tx_lane_valid;
    chan_last = phys;
  endtask

  always @(negedge clk) begin
    if (rst_n && lane_fault) begin
      faults_seen++;
      fault_idx_list.push_back(lane_fault_idx);
    end
    if (rst_n && rx_valid) begin
      for (int c = 0; c < Cols; c++) begin
        if (col_err[c]) col_err_seen[lane_of(rx_map, c)]++;
      end
    end
  end

  // ===========================================================================
  // Code checks
  // ===========================================================================

  task automatic pick_flips(ref flit_rec_t rec);
    int n = inject_weight;
    if (n < 0) n = $urandom_range(8, 3);
    while (rec.flip_col.size() < n) begin
      int c = $urandom_range(Cols - 1);
      int r = $urandom_range(Rows - 1);
      bit dup = 0;
      for (int i = 0; i < rec.flip_col.size(); i++) begin
        if (rec.flip_col[i] == c && rec.flip_row[i] == r) dup = 1;
      end
      if (!dup) begin
        rec.flip_col.push_back(c);
        rec.flip_row.push_back(r);
      end
    end
  endtask

  task automatic check_encode(phy_word_t phys, phy_word_t expected);
    for (int l = 0; l < Lanes; l++) begin
      if (phys[l] !== expected[l]) begin
        fail($sformatf("encoder: lane %0d carries %016h, expected %016h", l, phys[l], expected[l]));
        return;
      end
    end
  endtask

  task automatic check_decode(flit_rec_t rec);
    dec_result_t exp_res;
    int w = rec.flip_col.size();
    bit wrong;
    exp_res = decode(rec.seen);
    if (rx_uncorrectable !== (exp_res.kind == DEC_BAD) ||
        rx_corrected !== (exp_res.kind == DEC_CORRECTED)) begin
      fail($sformatf(
           "flags: weight %0d model %s dut corr %0b bad %0b",
           w,
           exp_res.kind.name(),
           rx_corrected,
           rx_uncorrectable
           ));
    end
    if (exp_res.kind != DEC_BAD && pay_t'(rx_payload) !== exp_res.payload) begin
      fail($sformatf("payload differs from the model, weight %0d", w));
    end
    if (col_err !== exp_res.col_syn) begin
      fail($sformatf("col_err_o %05h model %05h", col_err, exp_res.col_syn));
    end
    if (w <= 1 && (exp_res.kind == DEC_BAD || pay_t'(rx_payload) !== rec.payload)) begin
      fail($sformatf(
           "weight %0d flit not delivered intact: xor %h", w, exp_res.payload ^ rec.payload));
    end
    if (w == 2 && exp_res.kind != DEC_BAD) begin
      fail("double flip not flagged");
    end
    if (w == 3 && exp_res.kind == DEC_CLEAN) begin
      fail("triple flip passed as clean");
    end
    if (rec.map.half) half_flits++;
    wrong = (exp_res.payload != rec.payload);
    if (w > 8) w = 8;
    stat_flits[w]++;
    if (exp_res.kind == DEC_BAD) stat_bad[w]++;
    if (exp_res.kind == DEC_CORRECTED && wrong) stat_fixed_wrong[w]++;
    if (exp_res.kind == DEC_CLEAN && wrong) stat_clean_wrong[w]++;
  endtask

  // ===========================================================================
  // Lane faults
  // ===========================================================================

  task automatic apply_faults(ref phy_word_t phys);
    foreach (faults[f]) begin
      bit active;
      bit [63:0] sent;
      int l = faults[f].lane;
      if (faults[f].stops && isolated(rx_map, l)) faults[f].ended = 1;
      if (faults[f].ended) continue;
      active = ($urandom_range(99) < faults[f].pct);
      sent   = phys[l];
      if (active && faults[f].kind == FAULT_ONES) begin
        phys[l] = '0;
      end
      if (active && faults[f].kind == FAULT_TRANS) begin
        for (int i = 0; i < 64; i++) begin
          bit prev = (i == 0) ? last_bit[l] : sent[i-1];
          if (sent[i] != prev) phys[l][i] = !sent[i];
        end
      end
      last_bit[l] = sent[63];
    end
  endtask

  // ===========================================================================
  // Link retry stand-in
  // ===========================================================================

  // Go-back-N from the oldest unacknowledged flit, with acks a round trip
  // late, and a perfect CRC: a flit counts as good only if it equals a flit
  // that was sent.
  task automatic link_transmit(output payload_t p);
    pay_t bits;
    ctrl_t ctrl;
    bit seqd = 1;
    int seq;
    if (tx_ptr != next_new) begin
      seq = tx_ptr;
      tx_ptr = (tx_ptr + 1) % 256;
    end else if (((next_new - acked + 256) % 256) < 100) begin
      bits = random_payload();
      if (repetitive) bits = repeated_slots(bits);
      slots_by_seq[next_new] = bits;
      seq = next_new;
      next_new = (next_new + 1) % 256;
      tx_ptr = next_new;
    end else begin
      seqd = 0;
      seq  = next_new;
    end
    if (seqd) begin
      bits = slots_by_seq[seq];
    end else begin
      bits = random_payload();
    end
    ctrl.seq       = seq_t'(seq);
    ctrl.ack       = '0;
    ctrl.seqd      = seqd;
    ctrl.nak       = 1'b0;
    ctrl.lane_code = lc_tx;
    bits[23:0]     = ctrl;
    p              = payload_t'(bits);
    sent_count[bits]++;
    sent_hist.push_back(bits);
    if (sent_hist.size() > SentDepth) begin
      pay_t old = sent_hist.pop_front();
      if (--sent_count[old] == 0) sent_count.delete(old);
    end
  endtask

  task automatic link_receive();
    payload_t got;
    bit good;
    got  = rx_payload;
    good = !rx_uncorrectable && sent_count.exists(pay_t'(got));
    if (!rx_uncorrectable && !good) begin
      miscorrected++;
      if (strict) fail("code check passed a corrupted flit under a one-lane fault");
    end
    if (good && got.ctrl.seqd && int'(got.ctrl.seq) == exp) begin
      dlv_pipe[0] = '{valid: 1, seq: got.ctrl.seq, code: got.ctrl.lane_code};
      exp = (exp + 1) % 256;
      exp_seq <= seq_t'(exp);
      nak_armed   = 1;
      idle_cycles = 0;
      delivered++;
    end else if (!good && nak_armed) begin
      tx_ptr = acked;
      nak_armed = 0;
      naks++;
    end else begin
      idle_cycles++;
      if (idle_cycles > 64) begin
        tx_ptr = acked;
        idle_cycles = 0;
      end
    end
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic idle_until_drained();
    send = 0;
    repeat (12) @(posedge clk);
  endtask

  function automatic lane_map_t spare_map(int col);
    lane_map_t m;
    m = LaneMapStraight;
    if (col >= 0) begin
      m.spare_used = 1'b1;
      m.spare_col  = LaneIdxW'(col);
    end
    return m;
  endfunction

  function automatic lane_map_t half_map(int bad, int col);
    lane_map_t m;
    m          = spare_map(col);
    m.half     = 1'b1;
    m.half_bad = LaneIdxW'(bad);
    return m;
  endfunction

  task automatic code_phase(lane_map_t map, int flits);
    idle_until_drained();
    code_map    = map;
    tx_map_init = map;
    rx_map_init = map;
    repeat (2) @(posedge clk);
    send = 1;
    for (int i = 0; i < flits; i++) begin
      int pick = $urandom_range(9);
      inject_weight = (pick < 2) ? 0 : (pick < 5) ? 1 : (pick < 7) ? 2 : (pick < 8) ? 3 : -1;
      @(posedge clk);
    end
    idle_until_drained();
    if (tx_map !== tx_map_init || rx_map !== rx_map_init) fail("maps did not follow the init maps");
    if (txq.size() != 0 || rxq.size() != 0) fail("flits lost in the loopback");
  endtask

  // four corners of a rectangle: zero syndrome, so the code cannot see it
  task automatic rectangle_case();
    idle_until_drained();
    code_map    = LaneMapStraight;
    tx_map_init = LaneMapStraight;
    rx_map_init = LaneMapStraight;
    @(posedge clk);
    inject_weight = 0;
    send = 1;
    @(posedge clk);
    send = 0;
    txq[$].flip_col = '{3, 3, 11, 11};
    txq[$].flip_row = '{5, 40, 5, 40};
    repeat (12) @(posedge clk);
  endtask

  task automatic reset_in_traffic();
    code_map    = LaneMapStraight;
    tx_map_init = LaneMapStraight;
    rx_map_init = LaneMapStraight;
    send = 1;
    inject_weight = 1;
    repeat (37) @(posedge clk);
    @(posedge clk);
    #0.3;
    rst_n = 1'b0;
    send  = 0;
    repeat (3) begin
      @(posedge clk);
      if (rx_valid !== 1'b0 || rx_corrected !== 1'b0 || rx_uncorrectable !== 1'b0 || lane_fault) begin
        fail("outputs active in reset");
      end
    end
    send = 1;
    @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    repeat (200) @(posedge clk);
    idle_until_drained();
  endtask

  task automatic link_reset_state();
    next_new  = 0;
    tx_ptr    = 0;
    exp       = 0;
    acked     = 0;
    exp_seq   = '0;
    nak_armed = 1;
    for (int l = 0; l < Lanes; l++) col_err_seen[l] = 0;
    faults_seen = 0;
    fault_idx_list.delete();
    delivered     = 0;
    miscorrected  = 0;
    naks          = 0;
    dr8_seq       = -1;
    dr8_naks      = -1;
    dr8_delivered = -1;
    dr8_cycle     = -1;
    dr8_nak_cycle = -1;
    sent_count.delete();
    sent_hist.delete();
    longest_quiet = 0;
  endtask

  // Lane faults from the start until the expected lanes are confirmed, or
  // until an isolated lane has come back. Returns the cycles run.
  task automatic fault_phase(string name, lane_map_t init, end_e how, int lanes[$],
                             output int cycles);
    bit changed = 0;
    int start_delivered;
    bit one_lane;
    bit spared = 0;
    bit on_spare;
    int wire_flits = 0;
    int check_cycles = 0;
    cycles = 0;

    // one faulty lane with the spare free must be on it within SpareFlits
    one_lane = how == END_CONFIRM && lanes.size() == 1 && !init.spare_used && !init.half;
    idle_until_drained();
    @(posedge clk);
    #0.3;
    rst_n = 1'b0;
    link_reset_state();
    tx_map_init   = init;
    rx_map_init   = init;
    link_mode     = 1;
    cfg_window    = 16'd1024;
    cfg_threshold = 8'd4;
    cfg_check_len = 16'd512;
    @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    send = 1;
    while (cycles < WatchdogFlits) begin
      @(posedge clk);
      cycles++;
      if (rx_map !== init) changed = 1;
      if (dr8_seq >= 0 && dr8_naks < 0) begin
        dr8_naks      = naks;
        dr8_delivered = delivered;
        dr8_cycle     = cycles;
      end
      if (dr8_naks >= 0 && dr8_nak_cycle < 0 && naks > dr8_naks) dr8_nak_cycle = cycles;
      if (lane_rx_valid) wire_flits++;
      on_spare = one_lane && rx_map.spare_used && int'(rx_map.spare_col) == lanes[0];
      if (on_spare) spared = 1;
      if (one_lane && !spared && wire_flits > SpareFlits)
        stop_run($sformatf("%s: lane %0d not on the spare within %0d flits", name, lanes[0],
                           SpareFlits));

      // The isolation check decides within its length once the change ends.
      // A lane returned by the check may be spared again later.
      if (on_spare && faults_seen == 0) check_cycles++;
      else check_cycles = 0;
      if (check_cycles > int'(cfg_check_len) + CheckSettle + StallMargin)
        stop_run($sformatf("%s: lane %0d spared, check undecided after %0d cycles", name,
                           lanes[0], check_cycles));
      if (how == END_CONFIRM && faults_seen >= lanes.size() && tx_map === rx_map) break;
      if (how == END_RETURN && changed && rx_map === init && tx_map === init) break;
    end
    if (cycles >= WatchdogFlits) stop_run($sformatf("%s: watchdog after %0d cycles", name, cycles));
    if (how == END_CONFIRM) begin
      foreach (lanes[i]) begin
        bit found = 0;
        foreach (fault_idx_list[j]) if (fault_idx_list[j] == lanes[i]) found = 1;
        if (!found) fail($sformatf("%s: lane %0d not confirmed", name, lanes[i]));
        if (!isolated(rx_map, lanes[i]) || !isolated(tx_map, lanes[i]))
          fail($sformatf("%s: lane %0d not isolated in both maps", name, lanes[i]));
      end
      if (fault_idx_list.size() != lanes.size())
        fail($sformatf("%s: %0d lanes confirmed", name, fault_idx_list.size()));
    end else if (faults_seen != 0) begin
      fail($sformatf("%s: lane confirmed after a clean check", name));
    end

    // the plane keeps delivering in its final map
    start_delivered = delivered;
    repeat (2000) @(posedge clk);
    if (delivered - start_delivered < (rx_map.half ? 400 : 800))
      fail($sformatf(
           "%s: %0d flits delivered in 2000 cycles after the end", name, delivered - start_delivered
           ));
    if (delivered < cycles / 8)
      fail($sformatf("%s: only %0d flits delivered in %0d cycles", name, delivered, cycles));
    final_map = rx_map;
    if (tx_map !== rx_map) fail($sformatf("%s: transmit and receive maps differ", name));
    $display(
        "%s: %0d cycles, %0d delivered, %0d NAKs, confirmed %p, half %0b bad %0d spare %0b col %0d, miscorrected %0d, longest pause %0d",
        name, cycles, delivered, naks, fault_idx_list, rx_map.half, rx_map.half_bad,
        rx_map.spare_used, rx_map.spare_col, miscorrected, longest_quiet);
    faults.delete();
    corrupt_pct = 0;
    slip_every  = 0;
    strict      = 1;
    repetitive  = 0;
    idle_until_drained();
    link_mode = 0;
  endtask

  task automatic add_fault(fault_e kind, int lane, int pct, bit stops);
    faults.push_back('{kind: kind, lane: lane, pct: pct, stops: stops, ended: 0});
  endtask

  // Half width from training, with replays from random corruption and
  // cycle slips that the framing word must recover from.
  task automatic framing_phase(string name, lane_map_t init, int cycles_to_run);
    idle_until_drained();
    @(posedge clk);
    #0.3;
    rst_n = 1'b0;
    link_reset_state();
    tx_map_init = init;
    rx_map_init = init;
    link_mode   = 1;
    cfg_window  = '0;
    strict      = 0;
    corrupt_pct = 1;
    slip_every  = 397;
    @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    send = 1;
    repeat (cycles_to_run) @(posedge clk);
    if (naks < 5) fail($sformatf("%s: only %0d replays", name, naks));
    if (delivered < cycles_to_run / 3)
      fail($sformatf("%s: %0d flits delivered in %0d cycles", name, delivered, cycles_to_run));
    $display("%s: %0d cycles, %0d delivered, %0d NAKs, %0d slips, miscorrected %0d, longest pause %0d",
             name, cycles_to_run, delivered, naks, cycles_to_run / slip_every, miscorrected,
             longest_quiet);
    corrupt_pct = 0;
    slip_every  = 0;
    strict      = 1;
    idle_until_drained();
    link_mode = 0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int cycles;
    last_bit = '0;
    repeat (3) @(posedge clk);
    #0.3;
    rst_n = 1'b1;

    code_phase(LaneMapStraight, 4000);
    code_phase(spare_map(0), 1500);
    code_phase(spare_map(7), 1500);
    code_phase(spare_map(16), 1500);
    code_phase(half_map(3, 1), 1500);
    code_phase(half_map(17, 5), 1500);
    code_phase(half_map(8, -1), 1500);
    code_phase(half_map(0, 16), 1500);
    rectangle_case();
    if (stat_clean_wrong[4] == 0) fail("rectangle of four flips not passed as clean");
    reset_in_traffic();
    code_phase(LaneMapStraight, 500);
    if (half_flits < 2800) fail($sformatf("only %0d half-width flits checked", half_flits));

    add_fault(FAULT_ONES, 5, 1, 0);
    fault_phase("flip-ones lane 5", LaneMapStraight, END_CONFIRM, '{5}, cycles);
    if (col_err_seen[5] != 0) fail("flip-ones lane 5: column check saw the lane");

    add_fault(FAULT_TRANS, 12, 1, 0);
    repetitive = 1;
    fault_phase("transition lane 12, repeated data", LaneMapStraight, END_CONFIRM, '{12}, cycles);

    add_fault(FAULT_ONES, 9, 5, 1);
    fault_phase("transient flip-ones lane 9", LaneMapStraight, END_RETURN, '{}, cycles);

    add_fault(FAULT_ONES, 3, 1, 0);
    add_fault(FAULT_TRANS, 11, 1, 0);
    strict = 0;
    fault_phase("two lanes 3 and 11", LaneMapStraight, END_CONFIRM, '{3, 11}, cycles);
    if (!final_map.half) fail("two lanes 3 and 11: not in half width");

    add_fault(FAULT_ONES, 17, 2, 0);
    strict = 0;
    fault_phase("spare lane 17 carrying column 4", spare_map(4), END_CONFIRM, '{17}, cycles);
    if (!final_map.half || final_map.half_bad != 17) fail("lane 17: not left out in half width");

    add_fault(FAULT_ONES, 7, 5, 1);
    strict = 0;
    fault_phase("half width and back, lane 7", spare_map(2), END_RETURN, '{}, cycles);

    // An early switch on a replayed GO flit drops the switch point, and the
    // flit after S-1 is then never sent in TX_SWITCH. The case is run again
    // until the corruption lands, at most Dr8Tries times.
    for (int attempt = 0; attempt < Dr8Tries && dr8_seq < 0; attempt++) begin
      add_fault(FAULT_ONES, 7, 2, 0);
      strict    = 0;
      dr8_armed = 1;
      fault_phase("half-width entry, flit after S-1 corrupted", spare_map(2), END_CONFIRM, '{7},
                  cycles);
    end
    if (dr8_seq < 0) fail("DR-8 case: the flit after the switch point was not corrupted");
    else if (dr8_nak_cycle < 0 || dr8_nak_cycle - dr8_cycle > 40)
      fail($sformatf(
           "DR-8 case: no replay within 40 cycles (NAK at %0d, corrupted at %0d)",
           dr8_nak_cycle,
           dr8_cycle
           ));
    else if (delivered - dr8_delivered < 500)
      fail($sformatf("DR-8 case: %0d flits delivered after the switch", delivered - dr8_delivered));
    dr8_armed = 0;

    cycles = realigns;
    framing_phase("half-width framing after replays and slips", half_map(5, 12), 12000);
    if (realigns - cycles < 12000 / 397)
      fail($sformatf("framing: %0d realignments for %0d slips", realigns - cycles, 12000 / 397));
    $display("switch points dropped %0d, ACKs while waiting for GO %0d, frame realignments %0d",
             cancels, late_acks, realigns);

    $display("weight  flits  uncorrectable  corrected-wrong  clean-wrong");
    for (int w = 0; w <= 8; w++) begin
      $display("%6d %6d %14d %16d %12d", w, stat_flits[w], stat_bad[w], stat_fixed_wrong[w],
               stat_clean_wrong[w]);
    end
    if (stat_flits[1] == 0 || stat_flits[2] == 0 || stat_flits[3] == 0) fail("weights not covered");
    if (pc_checks < 1000) fail($sformatf("only %0d product-code harness checks", pc_checks));
    $display("product-code harness: %0d flits checked", pc_checks);
    if (errors == 0) $display("PASS test-lane");
    else $display("FAIL test-lane: %0d errors", errors);
    $finish;
  end

endmodule
