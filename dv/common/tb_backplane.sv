// =============================================================================
// tb_backplane.sv : self-check of the backplane model
// =============================================================================

module tb_backplane;

  import thc_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned Delay   = 16;
  localparam int unsigned MaxSkew = 4;
  localparam int unsigned Span    = 200;
  localparam int unsigned Million = 1_000_000;

  localparam int unsigned PhaseIdle  = 0;
  localparam int unsigned PhaseClean = 1;
  localparam int unsigned PhaseOnes  = 2;
  localparam int unsigned PhaseTrans = 3;
  localparam int unsigned PhaseFlip  = 4;
  localparam int unsigned PhaseDrop  = 5;

  logic      clk   = 1'b0;
  logic      rst_n = 1'b0;
  phy_word_t tx    = '0;
  phy_word_t rx;

  always #1 clk = ~clk;

  thc_backplane #(
      .Delay  (Delay),
      .MaxSkew(MaxSkew),
      .Salt   (3)
  ) u_bp (
      .clk_i (clk),
      .rst_ni(rst_n),
      .tx_i  (tx),
      .rx_o  (rx)
  );

  // ===========================================================================
  // Record
  // ===========================================================================

  phy_word_t   sent[$];
  phy_word_t   seen[$];
  int unsigned phase_of[$];
  int unsigned phase = PhaseIdle;
  int unsigned errors = 0;
  string       first_error = "";

  always @(posedge clk) begin
    if (rst_n) begin
      sent.push_back(tx);
      seen.push_back(rx);
      phase_of.push_back(phase);
    end
    for (int i = 0; i < NumLanes; i++) tx[i] <= {$urandom, $urandom};
  end

  function automatic void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 20) $display("ERROR %0d: %s", sent.size(), message);
  endfunction

  // ===========================================================================
  // Alignment recovery
  // ===========================================================================

  int unsigned latency[NumLanes];
  int unsigned offset[NumLanes];

  // input word k of a lane as it reappears on output lane lane_out
  function automatic logic [UiPerFlit-1:0] recovered(int unsigned lane_out, int unsigned k);
    logic [2*UiPerFlit-1:0] pair;
    pair = {seen[k+latency[lane_out]+1][lane_out], seen[k+latency[lane_out]][lane_out]};
    return pair[offset[lane_out]+:UiPerFlit];
  endfunction

  function automatic bit find_alignment(int unsigned lane_out, int unsigned lane_in,
                                        int unsigned first, int unsigned last);
    bit match;
    for (int unsigned lat = 0; lat <= Delay + MaxSkew + 2; lat++) begin
      for (int unsigned off = 0; off < UiPerFlit; off++) begin
        latency[lane_out] = lat;
        offset[lane_out]  = off;
        match = 1'b1;
        for (int unsigned k = first; k < last && match; k++) begin
          if (recovered(lane_out, k) != sent[k][lane_in]) match = 1'b0;
        end
        if (match) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // every output lane must carry its input lane, delayed, skewed and shifted
  function automatic void align(bit reversed, int unsigned first, int unsigned last);
    int unsigned lane_in;
    int unsigned low;
    int unsigned high;
    bit          shifted;
    low     = '1;
    high    = 0;
    shifted = 1'b0;
    for (int unsigned lane_out = 0; lane_out < NumLanes; lane_out++) begin
      lane_in = reversed ? NumLanes - 1 - lane_out : lane_out;
      if (!find_alignment(lane_out, lane_in, first, last)) begin
        fail($sformatf("output lane %0d does not carry input lane %0d", lane_out, lane_in));
      end
      if (latency[lane_out] < low) low = latency[lane_out];
      if (latency[lane_out] > high) high = latency[lane_out];
      if (offset[lane_out] != 0) shifted = 1'b1;
    end
    if (high - low != MaxSkew) fail($sformatf("lane skew spread %0d, %0d set", high - low, MaxSkew));
    if (low < Delay - 1 || low > Delay + 1) fail($sformatf("delay %0d cycles, %0d set", low, Delay));
    if (!shifted) fail("no lane has a bit offset");
  endfunction

  // ===========================================================================
  // Checks per phase
  // ===========================================================================

  function automatic int unsigned popcount(logic [UiPerFlit-1:0] word);
    int unsigned count = 0;
    for (int i = 0; i < UiPerFlit; i++) count += int'(word[i]);
    return count;
  endfunction

  function automatic void check_phases(bit reversed, int unsigned fault_lane, int unsigned first,
                                       int unsigned last);
    logic [UiPerFlit-1:0] word;
    logic [UiPerFlit-1:0] expected;
    int unsigned          lane_out;
    int unsigned          flipped;
    int unsigned          differing;
    int unsigned          checked[6];
    for (int i = 0; i < 6; i++) checked[i] = 0;

    for (int unsigned k = first; k < last; k++) begin
      flipped   = 0;
      differing = 0;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        lane_out = reversed ? NumLanes - 1 - lane : lane;
        word     = recovered(lane_out, k);
        expected = sent[k][lane];
        if (lane == fault_lane && phase_of[k] == PhaseOnes) expected = '0;
        if (lane == fault_lane && phase_of[k] == PhaseTrans) begin
          expected = {sent[k][lane][UiPerFlit-2:0], sent[k-1][lane][UiPerFlit-1]};
        end
        flipped += popcount(word ^ expected);
        if (word != expected) differing++;
      end
      case (phase_of[k])
        PhaseClean, PhaseOnes, PhaseTrans: begin
          if (flipped != 0) fail($sformatf("word %0d: %0d bits differ in phase %0d", k, flipped, phase_of[k]));
        end
        PhaseFlip: begin
          if (flipped != 1) fail($sformatf("word %0d: %0d bits flipped, 1 set", k, flipped));
        end
        PhaseDrop: begin
          if (differing < NumLanes - 1) fail($sformatf("word %0d: dropped flit keeps %0d lanes", k, NumLanes - differing));
        end
        default: ;
      endcase
      checked[phase_of[k]]++;
    end
    for (int i = PhaseClean; i <= PhaseDrop; i++) begin
      if (checked[i] == 0) fail($sformatf("phase %0d never checked", i));
    end
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // called at a falling edge, with the knobs of the phase already set
  task automatic run_phase(int unsigned next_phase, int unsigned cycles);
    phase = next_phase;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic round(bit reversed);
    int unsigned     lane;
    longint unsigned reseats;
    int unsigned     start;
    int unsigned     stop;
    longint unsigned faults;
    longint unsigned drops;
    longint unsigned bits;

    lane = $urandom % NumLanes;
    @(negedge clk);
    u_bp.set_reversed(reversed);
    u_bp.set_skew_max(MaxSkew);
    u_bp.reseat();
    repeat (3 * Delay) @(negedge clk);
    start = sent.size();

    run_phase(PhaseClean, Span);

    faults = u_bp.cnt_fault_flits;
    u_bp.set_fault(1, lane, Million);
    run_phase(PhaseOnes, Span);
    u_bp.set_fault(2, lane, Million);
    run_phase(PhaseTrans, Span);
    u_bp.set_fault(0, lane, 0);
    if (u_bp.cnt_fault_flits - faults != 2 * Span) fail("fault flits miscounted");

    bits = u_bp.cnt_flip_bits;
    u_bp.set_flips(Million, 1, NumLanes);
    run_phase(PhaseFlip, Span);
    u_bp.set_flips(0, 1, NumLanes);
    if (u_bp.cnt_flip_bits - bits != Span) fail("flipped bits miscounted");

    drops = u_bp.cnt_drops;
    u_bp.set_drops(Million);
    run_phase(PhaseDrop, Span);
    u_bp.set_drops(0);
    if (u_bp.cnt_drops - drops != Span) fail("drops miscounted");

    run_phase(PhaseClean, Span);
    stop = sent.size();
    repeat (Delay + MaxSkew + 4) @(negedge clk);
    align(reversed, start + 2, start + Span);
    check_phases(reversed, lane, start + 2, stop);

    // kill forces the output, revive draws new offsets
    run_phase(PhaseIdle, 1);
    u_bp.kill(0);
    repeat (4) @(negedge clk);
    if (rx != '0) fail("killed plane not zero");
    u_bp.kill(1);
    repeat (4) @(negedge clk);
    if (rx == '0) fail("killed plane gives no noise");
    reseats = u_bp.cnt_reseats;
    u_bp.revive();
    repeat (2) @(negedge clk);
    if (u_bp.cnt_reseats != reseats + 1) fail("no new offsets after revive");
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    round(1'b0);
    round(1'b1);
    if (errors == 0) $display("PASS backplane");
    else begin
      $display("FAIL backplane: %s", first_error);
      $error("backplane model check failed");
    end
    $finish;
  end

endmodule
