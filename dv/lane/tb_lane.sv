// =============================================================================
// tb_lane.sv : unit testbench for the lane unit
// =============================================================================

`timescale 1ns / 1ps

module tb_lane;

  import thc_pkg::*;
  import tb_lane_model_pkg::*;

  localparam int WatchdogFlits = 400000;

  typedef enum int {
    FAULT_NONE,
    FAULT_ONES,
    FAULT_TRANS
  } fault_e;

  // one transmission through the loopback
  typedef struct {
    pay_t    payload;
    int      flip_col[$];
    int      flip_row[$];
    int      spare_col;
    matrix_t seen;
  } flit_rec_t;

  typedef struct packed {
    logic                 valid;
    seq_t                 seq;
    logic [LaneCodeW-1:0] code;
  } dlv_rec_t;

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
  logic                      lane_fault;
  logic      [ LaneIdxW-1:0] lane_fault_idx;

  always #1.041 clk = !clk;

  thc_lane u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .tx_valid_i        (tx_valid),
      .tx_payload_i      (tx_payload),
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

  int               errors = 0;
  bit               link_mode = 0;
  bit               send = 0;
  int               inject_weight = 0;
  int               spare_col = -1;
  fault_e           fault_kind = FAULT_NONE;
  int               fault_lane = 0;
  int               fault_pct = 0;
  bit               fault_stop_at_spare = 0;
  bit               repetitive = 0;
  bit               tx_pipe                 [    2];
  dlv_rec_t         dlv_pipe                [    2];
  flit_rec_t        txq                     [    $];
  flit_rec_t        rxq                     [    $];
  bit        [63:0] last_bit;
  int               stat_flits              [    9];
  int               stat_bad                [    9];
  int               stat_fixed_wrong        [    9];
  int               stat_clean_wrong        [    9];
  int               col_err_seen            [Lanes];
  int               faults_seen = 0;
  int               fault_idx_seen = -1;
  int               delivered = 0;
  int               wrong_pass = 0;
  pay_t             slots_by_seq            [  256];
  int               next_new = 0;
  int               tx_ptr = 0;
  int               exp = 0;
  bit               nak_armed = 1;
  int               idle_cycles = 0;

  // ===========================================================================
  // Functions
  // ===========================================================================

  function automatic int phys_of(int col, int spare);
    return (col == spare) ? Spare : col;
  endfunction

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

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  // ===========================================================================
  // Transmit, channel and receive
  // ===========================================================================

  // Inputs change and outputs are read at the falling edge, half a cycle
  // away from the edge the unit samples on.
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_pipe     = '{0, 0};
      dlv_pipe[0] = '{valid: 0, seq: 0, code: 0};
      dlv_pipe[1] = '{valid: 0, seq: 0, code: 0};
      lane_rx_valid <= 1'b0;
      tx_valid      <= 1'b0;
      dlv_valid     <= 1'b0;
      lc_rx_valid   <= 1'b0;
      txq.delete();
      rxq.delete();
    end else begin
      // delivery two cycles after acceptance, as behind a CRC pipeline
      dlv_valid   <= dlv_pipe[1].valid;
      dlv_seq     <= dlv_pipe[1].seq;
      lc_rx_valid <= dlv_pipe[1].valid;
      lc_rx       <= dlv_pipe[1].code;
      dlv_pipe[1] = dlv_pipe[0];
      dlv_pipe[0] = '{valid: 0, seq: 0, code: 0};

      // receive check
      if (rx_valid) begin
        automatic flit_rec_t rec;
        if (rxq.size() == 0) begin
          fail("rx_valid_o without a flit in flight");
        end else begin
          rec = rxq.pop_front();
          if (!link_mode) begin
            check_decode(rec);
          end else begin
            link_receive(rec);
          end
        end
      end

      // channel: the flit now on lane_tx_o
      if (tx_pipe[1]) begin
        automatic flit_rec_t rec;
        automatic phy_word_t phys;
        rec  = txq.pop_front();
        phys = lane_tx;
        if (!link_mode) begin
          check_encode(rec, phys);
        end
        for (int i = 0; i < rec.flip_col.size(); i++) begin
          phys[phys_of(rec.flip_col[i], rec.spare_col)][rec.flip_row[i]] ^= 1'b1;
        end
        apply_fault(phys);
        for (int c = 0; c < Cols; c++) begin
          for (int r = 0; r < Rows; r++) rec.seen[c][r] = phys[phys_of(c, rec.spare_col)][r];
        end
        rxq.push_back(rec);
        lane_rx       <= phys;
        lane_rx_valid <= 1'b1;
      end else begin
        lane_rx_valid <= 1'b0;
      end
      tx_pipe[1] = tx_pipe[0];

      // transmit
      if (send) begin
        automatic flit_rec_t rec;
        automatic payload_t  p;
        rec.spare_col = spare_col;
        if (link_mode) begin
          link_transmit(p);
        end else begin
          p = random_payload();
          pick_flips(rec);
        end
        rec.payload = p;
        txq.push_back(rec);
        tx_payload <= p;
        tx_valid   <= 1'b1;
        tx_pipe[0] = 1'b1;
      end else begin
        tx_valid <= 1'b0;
        tx_pipe[0] = 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && lane_fault) begin
      faults_seen++;
      fault_idx_seen = lane_fault_idx;
    end
    if (rst_n && rx_valid) begin
      for (int c = 0; c < Cols; c++) begin
        if (col_err[c]) col_err_seen[c]++;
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

  task automatic check_encode(flit_rec_t rec, phy_word_t phys);
    matrix_t m;
    encode(rec.payload, m);
    for (int c = 0; c < Cols; c++) begin
      for (int r = 0; r < Rows; r++) begin
        if (phys[phys_of(c, rec.spare_col)][r] !== m[c][r]) begin
          fail($sformatf(
               "encoder: column %0d row %0d on lane %0d: %016h, payload %h",
               c,
               r,
               phys_of(
                   c, rec.spare_col
               ),
               phys[phys_of(
                   c, rec.spare_col
               )],
               rec.payload[63:0]
               ));
          return;
        end
      end
    end
    if (rec.spare_col >= 0 && phys[rec.spare_col] !== phys[Spare]) begin
      fail("spared column not kept on its own lane");
    end
    if (rec.spare_col < 0 && phys[Spare] !== pattern_of(Spare)) begin
      fail("idle spare lane does not carry its check pattern");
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

  task automatic apply_fault(ref phy_word_t phys);
    bit active;
    bit [63:0] sent;
    int l = fault_lane;
    if (fault_kind == FAULT_NONE) return;
    if (fault_stop_at_spare && rx_map.spare_used) return;
    active = ($urandom_range(99) < fault_pct);
    sent   = phys[l];
    if (active && fault_kind == FAULT_ONES) begin
      phys[l] = '0;
    end
    if (active && fault_kind == FAULT_TRANS) begin
      for (int i = 0; i < 64; i++) begin
        bit prev = (i == 0) ? last_bit[l] : sent[i-1];
        if (sent[i] != prev) phys[l][i] = !sent[i];
      end
    end
    last_bit[l] = sent[63];
  endtask

  // ===========================================================================
  // Link retry stand-in
  // ===========================================================================

  // Go-back-N with a perfect CRC: a flit counts as good only if it equals
  // what was sent.
  task automatic link_transmit(output payload_t p);
    pay_t bits;
    ctrl_t ctrl;
    bit seqd = 1;
    int seq;
    if (tx_ptr != next_new) begin
      seq = tx_ptr;
      tx_ptr = (tx_ptr + 1) % 256;
    end else if (((next_new - exp + 256) % 256) < 100) begin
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
  endtask

  task automatic link_receive(flit_rec_t rec);
    payload_t got;
    bit good;
    got  = rx_payload;
    good = !rx_uncorrectable && (pay_t'(got) == rec.payload);
    if (!rx_uncorrectable && !good) begin
      wrong_pass++;
      fail("code check passed a corrupted flit under a one-lane fault");
    end
    if (good && got.ctrl.seqd && int'(got.ctrl.seq) == exp) begin
      dlv_pipe[0] = '{valid: 1, seq: got.ctrl.seq, code: got.ctrl.lane_code};
      exp = (exp + 1) % 256;
      exp_seq <= seq_t'(exp);
      nak_armed   = 1;
      idle_cycles = 0;
      delivered++;
    end else if (!good && nak_armed) begin
      tx_ptr = exp;
      nak_armed = 0;
    end else begin
      idle_cycles++;
      if (idle_cycles > 64) begin
        tx_ptr = exp;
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

  task automatic set_maps(int col);
    lane_map_t m;
    m = LaneMapStraight;
    if (col >= 0) begin
      m.spare_used = 1'b1;
      m.spare_col  = LaneIdxW'(col);
    end
    spare_col   = col;
    tx_map_init = m;
    rx_map_init = m;
  endtask

  task automatic code_phase(int col, int flits);
    idle_until_drained();
    set_maps(col);
    repeat (2) @(posedge clk);
    send = 1;
    for (int i = 0; i < flits; i++) begin
      int pick = $urandom_range(9);
      inject_weight = (pick < 2) ? 0 : (pick < 5) ? 1 : (pick < 7) ? 2 : (pick < 8) ? 3 : -1;
      @(posedge clk);
    end
    idle_until_drained();
    if (tx_map !== tx_map_init || rx_map !== rx_map_init) fail("maps did not follow the init maps");
  endtask

  // four corners of a rectangle: zero syndrome, so the code cannot see it
  task automatic rectangle_case();
    idle_until_drained();
    set_maps(-1);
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
    set_maps(-1);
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
    exp_seq   = '0;
    nak_armed = 1;
    for (int l = 0; l < Lanes; l++) col_err_seen[l] = 0;
    faults_seen    = 0;
    fault_idx_seen = -1;
    delivered      = 0;
  endtask

  // one lane fault from the start until the lane is confirmed or returned
  task automatic fault_phase(string name, fault_e kind, int lane, int pct, bit stops, bit rep);
    int flits = 0;
    idle_until_drained();
    @(posedge clk);
    #0.3;
    rst_n = 1'b0;
    link_reset_state();
    set_maps(-1);
    link_mode           = 1;
    fault_kind          = kind;
    fault_lane          = lane;
    fault_pct           = pct;
    fault_stop_at_spare = stops;
    repetitive          = rep;
    cfg_window          = 16'd1024;
    cfg_threshold       = 8'd4;
    cfg_check_len       = 16'd512;
    @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    send  = 1;
    while (flits < WatchdogFlits) begin
      @(posedge clk);
      flits++;
      if (spare_col < 0 && rx_map.spare_used) spare_col = rx_map.spare_col;
      if (!stops && faults_seen > 0) break;
      if (stops && spare_col >= 0 && !rx_map.spare_used && !tx_map.spare_used) break;
    end
    if (flits >= WatchdogFlits) fail($sformatf("%s: watchdog after %0d flits", name, flits));
    if (stops) begin
      if (faults_seen != 0) fail($sformatf("%s: lane confirmed after a clean check", name));
      if (spare_col != lane)
        fail($sformatf("%s: spared column %0d, fault on %0d", name, spare_col, lane));
    end else begin
      if (fault_idx_seen != lane)
        fail($sformatf("%s: confirmed lane %0d, fault on %0d", name, fault_idx_seen, lane));
      if (!rx_map.spare_used || rx_map.spare_col != lane || !tx_map.spare_used ||
          tx_map.spare_col != lane) begin
        fail($sformatf("%s: lane not steered onto the spare", name));
      end
    end
    if (kind == FAULT_ONES && col_err_seen[lane] != 0) begin
      fail($sformatf("%s: column check saw the lane, expected only rows to fail", name));
    end
    if (delivered < flits / 4)
      fail($sformatf("%s: only %0d of %0d flits delivered", name, delivered, flits));
    $display(
        "%s: %0d flits, %0d delivered, spared column %0d, confirmed %0d, column check hits %0d",
        name, flits, delivered, spare_col, fault_idx_seen, col_err_seen[lane]);
    fault_kind = FAULT_NONE;
    idle_until_drained();
    link_mode = 0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    last_bit = '0;
    repeat (3) @(posedge clk);
    #0.3;
    rst_n = 1'b1;

    code_phase(-1, 4000);
    code_phase(0, 1500);
    code_phase(7, 1500);
    code_phase(16, 1500);
    rectangle_case();
    if (stat_clean_wrong[4] == 0) fail("rectangle of four flips not passed as clean");
    reset_in_traffic();
    code_phase(-1, 500);

    fault_phase("flip-ones lane 5", FAULT_ONES, 5, 1, 0, 0);
    fault_phase("transition lane 12, repeated data", FAULT_TRANS, 12, 1, 0, 1);
    fault_phase("transient flip-ones lane 9", FAULT_ONES, 9, 5, 1, 0);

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
