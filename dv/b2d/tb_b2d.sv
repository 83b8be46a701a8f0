// =============================================================================
// tb_b2d.sv : in_trk half merge and one b2d channel under die credits
// =============================================================================

module tb_b2d;

  import thc_pkg::*;

  localparam int unsigned Lanes = 2;
  localparam int unsigned Width = 32;
  localparam int unsigned HalfDepth = 8;
  localparam int unsigned MaxReturn = 4;
  localparam int unsigned LoadCycles = 2000;
  localparam int unsigned DrainLimit = 2000;
  localparam int unsigned PassedLimit = 1;  // take cycles a waiting head may be passed over

  // ===========================================================================
  // Clock, reset and controls
  // ===========================================================================

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  int unsigned offer_pct[2];  // chance a half queues a new message in a cycle
  int unsigned ret_delay;  // cycles from a message on the port to its credit
  logic ret_random;  // each credit 0 to 3 cycles late instead
  int unsigned init_left;
  logic offering;
  logic inject[2];  // one message at the next edge

  // ===========================================================================
  // Design
  // ===========================================================================

  logic [1:0][Lanes-1:0] half_valid;
  logic [1:0][Lanes-1:0][Width-1:0] half_data;
  logic [1:0][$clog2(Lanes+1)-1:0] pop;
  logic [Lanes-1:0] merge_valid;
  logic [Lanes-1:0][Width-1:0] merge_data;
  logic [Lanes-1:0] merge_ready;
  logic [Lanes-1:0] die_valid;
  logic [Lanes-1:0][Width-1:0] die_msg;
  logic [CrdW-1:0] die_crd;
  logic [7:0] credit;
  logic crd_ovf;

  // in_trk's turn between its halves, which changes every cycle
  logic first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first <= 1'b0;
    end else begin
      first <= !first;
    end
  end

  thc_in_trk_merge #(
      .Width(Width),
      .Lanes(Lanes)
  ) u_merge (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .first_i(first),
      .valid_i(half_valid),
      .data_i (half_data),
      .valid_o(merge_valid),
      .data_o (merge_data),
      .ready_i(merge_ready),
      .pop_o  (pop)
  );

  thc_fab_port_tx #(
      .Lanes  (Lanes),
      .Width  (Width),
      .Sources(1)
  ) u_tx (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .src_valid_i  (merge_valid),
      .src_i        (merge_data),
      .src_ready_o  (merge_ready),
      .valid_o      (die_valid),
      .msg_o        (die_msg),
      .crd_i        (die_crd),
      .credit_o     (credit),
      .err_crd_ovf_o(crd_ovf)
  );

  // ===========================================================================
  // Half queues
  // ===========================================================================

  // A message is {half, sequence number}.
  int unsigned queue     [2] [$];
  int unsigned next_seq  [2];
  int unsigned pop_seen  [2];
  int unsigned rx_seq    [2];
  int unsigned rx_count  [2];
  int unsigned wait_now  [2];
  int unsigned wait_max  [2];
  int unsigned passed_now[2];
  int unsigned passed_max[2];

  function automatic logic [Width-1:0] msg_of(int unsigned half, int unsigned seq);
    return {1'(half), (Width - 1)'(seq)};
  endfunction

  // Pops seen in a cycle are applied at its closing edge, and the new heads
  // are driven after the design has sampled the old ones.
  always @(posedge clk) begin
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned count = 0; count < pop_seen[half]; count++) begin
        void'(queue[half].pop_front());
      end
      if (inject[half] || (offering && queue[half].size() < HalfDepth && $urandom_range(
              99
          ) < offer_pct[half])) begin
        queue[half].push_back(next_seq[half]);
        next_seq[half]++;
        inject[half] = 1'b0;
      end
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        half_valid[half][lane] <= lane < queue[half].size();
        half_data[half][lane]  <= lane < queue[half].size() ? msg_of(half, queue[half][lane]) : '0;
      end
    end
  end

  // ===========================================================================
  // Die
  // ===========================================================================

  int unsigned due  [int unsigned];
  int unsigned owed;

  // Credits of the messages on the port in this cycle may return in this
  // cycle, so they are worked out after the port has settled.
  always @(negedge clk) begin
    int unsigned taken;
    int unsigned give;
    if (!rst_n) begin
      pop_seen = '{0, 0};
      owed     = 0;
      due.delete();
      die_crd = '0;
    end else begin
      cycle++;
      taken = 0;
      for (int unsigned half = 0; half < 2; half++) begin
        pop_seen[half] = pop[half];
        taken += pop[half];
      end

      // waits of the heads
      for (int unsigned half = 0; half < 2; half++) begin
        if (half_valid[half][0]) begin
          if (pop[half] != 0) begin
            wait_now[half]   = 0;
            passed_now[half] = 0;
          end else begin
            wait_now[half]++;
            if (taken != 0) begin
              passed_now[half]++;
            end
            if (wait_now[half] > wait_max[half]) wait_max[half] = wait_now[half];
            if (passed_now[half] > passed_max[half]) passed_max[half] = passed_now[half];
          end
        end
      end

      // messages on the die port, in order per half
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (die_valid[lane]) begin
          int unsigned half;
          int unsigned seq;
          int unsigned delay;
          half = die_msg[lane][Width-1];
          seq  = die_msg[lane][Width-2:0];
          if (seq != rx_seq[half]) begin
            $error("half %0d: message %0d arrived, %0d expected", half, seq, rx_seq[half]);
            errors++;
          end
          rx_seq[half] = seq + 1;
          rx_count[half]++;
          delay = ret_random ? $urandom_range(3) : ret_delay;
          if (due.exists(cycle + delay)) due[cycle+delay]++;
          else due[cycle+delay] = 1;
        end
      end

      // credit return, initial credits first
      if (due.exists(cycle)) begin
        owed += due[cycle];
        due.delete(cycle);
      end
      give = (init_left > MaxReturn) ? MaxReturn : init_left;
      init_left -= give;
      if (owed > MaxReturn - give) begin
        owed -= MaxReturn - give;
        give = MaxReturn;
      end else begin
        give += owed;
        owed = 0;
      end
      die_crd = CrdW'(give);
      if (crd_ovf) begin
        $error("credit overflow at the channel");
        errors++;
      end
    end
  end

  // ===========================================================================
  // Cases
  // ===========================================================================

  task automatic start_case(int unsigned credits, int unsigned delay, logic random,
                            int unsigned pct0, int unsigned pct1);
    offering = 1'b0;
    rst_n    = 1'b0;
    repeat (2) @(posedge clk);
    for (int unsigned half = 0; half < 2; half++) begin
      queue[half].delete();
      next_seq[half]   = 0;
      rx_seq[half]     = 0;
      rx_count[half]   = 0;
      wait_now[half]   = 0;
      wait_max[half]   = 0;
      passed_now[half] = 0;
      passed_max[half] = 0;
    end
    offer_pct  = '{pct0, pct1};
    ret_delay  = delay;
    ret_random = random;
    init_left  = credits;
    @(negedge clk);
    rst_n = 1'b1;
    repeat ((credits + MaxReturn - 1) / MaxReturn + 2) @(posedge clk);
    offering = 1'b1;
  endtask

  task automatic finish_case(string name, logic both_busy);
    int unsigned limit;
    offering = 1'b0;
    limit    = 0;
    while ((queue[0].size() != 0 || queue[1].size() != 0) && limit < DrainLimit) begin
      @(posedge clk);
      limit++;
    end
    repeat (8) @(posedge clk);
    for (int unsigned half = 0; half < 2; half++) begin
      if (rx_count[half] != next_seq[half]) begin
        $error("%s: half %0d delivered %0d of %0d", name, half, rx_count[half], next_seq[half]);
        errors++;
      end
      if (passed_max[half] > PassedLimit) begin
        $error("%s: half %0d passed over in %0d take cycles in a row, limit %0d", name, half,
               passed_max[half], PassedLimit);
        errors++;
      end
    end
    if (both_busy && (rx_count[0] == 0 || rx_count[1] == 0)) begin
      $error("%s: a busy half delivered nothing", name);
      errors++;
    end
    $display(
        "case %s: delivered %0d and %0d, longest head wait %0d and %0d cycles, passed over %0d and %0d",
        name, rx_count[0], rx_count[1], wait_max[0], wait_max[1], passed_max[0], passed_max[1]);
  endtask

  // A lone message with credit leaves in the cycle it is offered.
  task automatic lone_message(int unsigned half);
    start_case(16, 0, 1'b0, 0, 0);
    repeat (4) @(negedge clk);
    inject[half] = 1'b1;
    repeat (6) @(posedge clk);
    if (wait_max[half] != 0 || rx_count[half] != 1) begin
      $error("lone message of half %0d: waited %0d cycles, delivered %0d", half, wait_max[half],
             rx_count[half]);
      errors++;
    end
    finish_case($sformatf("lone message, half %0d", half), 1'b0);
  endtask

  initial begin
    errors     = 0;
    cycle      = 0;
    offering   = 1'b0;
    rst_n      = 1'b0;
    half_valid = '0;
    half_data  = '0;
    pop_seen   = '{0, 0};
    inject     = '{1'b0, 1'b0};
    die_crd    = '0;

    start_case(1, 0, 1'b0, 100, 100);
    repeat (LoadCycles) @(posedge clk);
    finish_case("one credit, returned in the cycle of its message", 1'b1);

    start_case(2, 0, 1'b0, 100, 100);
    repeat (LoadCycles) @(posedge clk);
    finish_case("two credits, returned in the cycle of their messages", 1'b1);

    start_case(1, 2, 1'b0, 100, 100);
    repeat (LoadCycles) @(posedge clk);
    finish_case("one credit, returned two cycles late", 1'b1);

    start_case(3, 1, 1'b0, 100, 100);
    repeat (LoadCycles) @(posedge clk);
    finish_case("three credits, returned a cycle late", 1'b1);

    start_case(16, 0, 1'b1, 80, 50);
    repeat (LoadCycles) @(posedge clk);
    finish_case("sixteen credits, returned 0 to 3 cycles late", 1'b1);

    lone_message(0);
    lone_message(1);

    if (errors == 0) begin
      $display("PASS b2d");
    end else begin
      $display("FAIL b2d: %0d errors", errors);
    end
    $finish;
  end

endmodule
