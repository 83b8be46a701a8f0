// =============================================================================
// tb_tsrc.sv : tunnel source of both planes, header and items
// =============================================================================

`include "thc_assert.svh"

module tb_tsrc;
  import thc_pkg::*;

  localparam int unsigned Tunnels = 40;
  localparam longint unsigned CycleLimit = 400_000;
  localparam int unsigned WordsPerSlot = (SlotBits + 31) / 32;

  typedef logic [SlotBits-1:0] slot_bits_t;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned finished = 0;
  int unsigned abandoned = 0;
  int unsigned items_seen = 0;
  int unsigned copies_seen = 0;

  always #1.04 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > CycleLimit) begin
      $display("FAIL test-tsrc: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // ===========================================================================
  // Tunnel sources and their replay RAMs
  // ===========================================================================

  logic       tunnel_valid[2];
  seq_t       tunnel_from [2];
  seq_t       next_seq    [2];
  logic       ram_free    [2];
  logic       busy        [2];
  logic       ram_read    [2];
  seq_t       ram_addr    [2];
  slot_bits_t ram_rdata   [2];
  logic       out_valid   [2];
  slot_bits_t out_slots   [2];
  logic       out_ready   [2];
  logic       done        [2];
  seq_t       high        [2];

  slot_bits_t ram         [2] [ReplayDepth];

  for (genvar p = 0; p < 2; p++) begin : g_plane
    thc_llr_tsrc #(
        .SeqW       (SeqW),
        .SlotW      (SlotBits),
        .ReplayDepth(ReplayDepth),
        .Plane      (p)
    ) u_tsrc (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .tunnel_valid_i(tunnel_valid[p]),
        .tunnel_from_i (tunnel_from[p]),
        .next_seq_i    (next_seq[p]),
        .ram_free_i    (ram_free[p]),
        .busy_o        (busy[p]),
        .ram_read_o    (ram_read[p]),
        .ram_addr_o    (ram_addr[p]),
        .ram_rdata_i   (ram_rdata[p]),
        .out_valid_o   (out_valid[p]),
        .out_slots_o   (out_slots[p]),
        .out_ready_i   (out_ready[p]),
        .done_o        (done[p]),
        .high_o        (high[p])
    );

    // replay RAM, one cycle from address to data
    always @(posedge clk) begin
      if (ram_read[p]) begin
        ram_rdata[p] <= ram[p][ram_addr[p]];
      end
    end

    // the transmitter's use of the RAM and the carrier's take, at random
    always @(negedge clk) begin
      ram_free[p]  <= $urandom_range(99) < 80;
      out_ready[p] <= $urandom_range(99) < 70;
    end
  end

  // ===========================================================================
  // Expected items
  // ===========================================================================

  // Tunnel header as the plane-down message of the interface specification
  // (sections 4.5 and 5.6): alone in header slot 0 of its flit, every other
  // slot bit zero.
  function automatic slot_bits_t tunnel_header(input int unsigned plane, input seq_t good,
                                               input seq_t last);
    slot_bits_t word;
    word        = '0;
    word[4:0]   = 5'd2;
    word[7]     = 1'(plane);
    word[15:8]  = good;
    word[16]    = 1'b1;
    word[24:17] = last;
    return word;
  endfunction

  // A tunnel header of the source's own plane in the RAM is a copy of an
  // item carried for the other plane, and goes as an empty item of that
  // plane (interface specification, section 5.8).
  function automatic slot_bits_t expected_item(input int unsigned plane, input slot_bits_t word);
    if (word[4:0] == 5'd2 && word[16] && word[7] == 1'(plane)) begin
      slot_bits_t empty;
      empty = tunnel_header(1 - plane, '0, '0);
      empty[32:25] = 8'hFE;
      return empty;
    end
    return word;
  endfunction

  function automatic slot_bits_t random_slots();
    slot_bits_t word;
    for (int unsigned w = 0; w < WordsPerSlot; w++) begin
      word[w*32+:32] = $urandom();
    end
    return word;
  endfunction

  // ===========================================================================
  // Checks on every cycle
  // ===========================================================================

  // item count of the tunnel in progress per plane, and whether it is watched
  int unsigned taken       [2];
  int unsigned items       [2];
  bit          watched     [2];
  bit          closed      [2];
  seq_t        from_of     [2];
  slot_bits_t  header_want;
  int unsigned other_bits;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned p = 0; p < 2; p++) begin
        if (busy[p] !== tunnel_valid[p]) begin
          fail($sformatf("plane %0d: busy %b with tunnel request %b", p, busy[p], tunnel_valid[p]));
        end
        if (ram_read[p] && !ram_free[p]) begin
          fail($sformatf("plane %0d: RAM read while the transmitter holds it", p));
        end
        if (out_valid[p] && !tunnel_valid[p]) begin
          fail($sformatf("plane %0d: item offered without a tunnel request", p));
        end
        if (watched[p] && out_valid[p] && out_ready[p]) begin
          if (closed[p] || taken[p] > items[p]) begin
            fail($sformatf("plane %0d: item past tunnel_last", p));
          end else if (taken[p] == 0) begin
            header_want = tunnel_header(p, from_of[p], from_of[p] + seq_t'(items[p]));
            if (out_slots[p] !== header_want) begin
              other_bits = $countones(out_slots[p] >> 110);
              fail($sformatf(
                   "plane %0d: header slot 0 %h, expected %h, %0d bits set above",
                   p,
                   out_slots[p][109:0],
                   header_want[109:0],
                   other_bits
                   ));
            end
          end else if (out_slots[p] !== expected_item(p, ram[p][from_of[p]+seq_t'(taken[p])])) begin
            fail($sformatf(
                 "plane %0d: tunnel item %0d is not flit %0d",
                 p,
                 taken[p],
                 from_of[p] + seq_t'(taken[p])
                 ));
          end
          if (taken[p] != 0 && out_slots[p] !== ram[p][from_of[p]+seq_t'(taken[p])]) begin
            copies_seen++;
          end
          taken[p]++;
          items_seen++;
        end
        if (watched[p] && done[p]) begin
          if (closed[p]) begin
            fail($sformatf("plane %0d: second done", p));
          end else if (taken[p] != items[p] + 1) begin
            fail($sformatf("plane %0d: done after %0d items of %0d", p, taken[p], items[p] + 1));
          end
          closed[p] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Tunnels
  // ===========================================================================

  // One tunnel of plane p from g to next - 1. An abandoned one drops the
  // request before done, as route does when the carrier is lost.
  task automatic run_tunnel(input int unsigned p, input bit abandon);
    seq_t        good;
    int unsigned count;
    int unsigned wait_limit;

    good  = seq_t'($urandom());
    count = ($urandom_range(9) == 0) ? $urandom_range(255, 180) : $urandom_range(24);
    for (int unsigned entry = 0; entry < ReplayDepth; entry++) begin
      ram[p][entry] = random_slots();
      // tunnel headers of either plane, as a carrier's RAM holds them
      if ($urandom_range(15) == 0) begin
        ram[p][entry] = tunnel_header($urandom_range(1), seq_t'($urandom()), seq_t'($urandom()));
      end
    end

    @(negedge clk);
    tunnel_from[p]  = good;
    next_seq[p]     = good + seq_t'(count) + seq_t'(1);
    from_of[p]      = good;
    items[p]        = count;
    taken[p]        = 0;
    closed[p]       = 1'b0;
    watched[p]      = !abandon;
    tunnel_valid[p] = 1'b1;

    if (abandon) begin
      repeat (1 + $urandom_range(2 * count + 4)) @(negedge clk);
      abandoned++;
    end else begin
      wait_limit = 40 * (count + 4);
      while (!closed[p] && wait_limit != 0) begin
        @(negedge clk);
        wait_limit--;
      end
      if (!closed[p]) begin
        fail($sformatf("plane %0d: no done for a tunnel of %0d items", p, count + 1));
      end
      finished++;
      repeat ($urandom_range(3)) @(negedge clk);
    end
    tunnel_valid[p] = 1'b0;
    watched[p]      = 1'b0;
    repeat (1 + $urandom_range(4)) @(negedge clk);
  endtask

  initial begin
    for (int unsigned p = 0; p < 2; p++) begin
      tunnel_valid[p] = 1'b0;
      tunnel_from[p]  = '0;
      next_seq[p]     = '0;
      ram_free[p]     = 1'b0;
      out_ready[p]    = 1'b0;
      watched[p]      = 1'b0;
      closed[p]       = 1'b0;
      taken[p]        = 0;
      items[p]        = 0;
      from_of[p]      = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    fork
      for (int unsigned round = 0; round < Tunnels; round++) begin
        run_tunnel(0, $urandom_range(4) == 0);
      end
      for (int unsigned round = 0; round < Tunnels; round++) begin
        run_tunnel(1, $urandom_range(4) == 0);
      end
    join

    $display(
        "tunnels %0d finished, %0d abandoned, %0d items checked, %0d of them own-plane headers, %0d cycles",
        finished, abandoned, items_seen, copies_seen, cycle);
    if (copies_seen == 0) begin
      fail("no RAM word was a tunnel header of its own plane");
    end
    if (errors == 0 && finished != 0) begin
      $display("PASS test-tsrc");
    end else begin
      $display("FAIL test-tsrc: %0d errors", errors);
    end
    $finish;
  end

endmodule
