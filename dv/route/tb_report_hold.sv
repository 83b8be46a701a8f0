// =============================================================================
// tb_report_hold.sv : plane-down reports held across many link-ups
// =============================================================================

`include "thc_assert.svh"

module tb_report_hold;
  import thc_pkg::*;

  localparam longint unsigned RunCycles = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle++;

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic [NumPlanes-1:0] plane_up;
  logic [NumPlanes-1:0] report_valid;
  logic [NumPlanes-1:0] report_ready;
  logic [NumPlanes-1:0] offer;
  logic [NumPlanes-1:0] idle;
  logic                 peer_lost;
  logic [NumPlanes-1:0] train_hold;

  thc_report_hold u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .plane_up_i    (plane_up),
      .report_valid_i(report_valid),
      .report_ready_i(report_ready),
      .offer_i       (offer),
      .idle_i        (idle),
      .peer_lost_i   (peer_lost),
      .train_hold_o  (train_hold)
  );

  // ===========================================================================
  // Carrier model
  // ===========================================================================

  // Plane 0 flaps. Each time it goes down a report of it, stamped with its
  // outage count, is handed to the carrier, plane 1, which keeps it in
  // pack's report slot, then in the flit register, then numbered and
  // unacknowledged, each for a drawn time. In long holds the carrier keeps
  // it for far longer than 256 trainings of plane 0. On delivery the
  // report's count is compared with the current outage count of plane 0,
  // as the peer does.
  typedef enum int {
    AT_NONE,
    AT_SLOT,
    AT_FLIT,
    AT_LINK
  } where_e;

  where_e          where_q = AT_NONE;
  longint unsigned leave_at;
  logic [7:0]      report_count;
  logic [7:0]      outage_count = '0;
  int unsigned     link_ups_since = 0;
  bit              report_wanted = 1'b0;
  bit              long_hold = 1'b0;
  int unsigned     delivered = 0;
  int unsigned     held_starts = 0;
  int unsigned     max_link_ups = 0;
  bit              busy_other = 1'b0;

  assign report_ready[1] = (where_q != AT_SLOT);
  assign offer[1]        = (where_q == AT_FLIT);
  assign idle[1]         = (where_q != AT_LINK) && !busy_other;
  assign report_valid[1] = report_wanted && where_q == AT_NONE;
  assign report_valid[0] = 1'b0;
  assign report_ready[0] = 1'b1;
  assign offer[0]        = 1'b0;
  assign idle[0]         = 1'b1;

  // other traffic on the carrier, which leaves it busy at random
  always @(posedge clk) busy_other <= ($urandom_range(99) < 30);

  function automatic longint unsigned stay();
    if (long_hold) return 30_000 + $urandom_range(10_000);
    return 1 + $urandom_range(40);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (report_valid[1] && report_ready[1]) begin
        where_q      <= AT_SLOT;
        leave_at     <= cycle + stay();
        report_count <= outage_count;
        link_ups_since = 0;
        report_wanted <= 1'b0;
      end else if (where_q != AT_NONE && cycle >= leave_at) begin
        case (where_q)
          AT_SLOT: where_q <= AT_FLIT;
          AT_FLIT: where_q <= AT_LINK;
          default: begin
            where_q <= AT_NONE;
            delivered++;
            if (link_ups_since > max_link_ups) max_link_ups = link_ups_since;
            if (link_ups_since > 0 && report_count == outage_count) begin
              $error("report of count %0d matched after %0d link-ups", report_count,
                     link_ups_since);
              errors++;
            end
            if (link_ups_since == 0 && report_count != outage_count) begin
              $error("report of count %0d missed the current count %0d", report_count,
                     outage_count);
              errors++;
            end
          end
        endcase
        if (where_q != AT_LINK) leave_at <= cycle + stay();
      end
    end
  end

  // ===========================================================================
  // Plane 0 training model
  // ===========================================================================

  // Plane 0 trains in 20 to 60 cycles unless held, stays up 10 to 40 and
  // goes down, which asks for a report. Plane 1 stays up.
  longint unsigned next_event = 0;
  longint unsigned hold_since = 0;
  bit              hold_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      plane_up   <= 2'b10;
      next_event = 40;
    end else begin
      if (train_hold[0] && !hold_seen) begin
        hold_seen = 1'b1;
        hold_since = cycle;
        held_starts++;
      end
      if (!train_hold[0]) hold_seen = 1'b0;
      if (cycle >= next_event) begin
        if (plane_up[0]) begin
          plane_up[0]  <= 1'b0;
          report_wanted <= 1'b1;
          next_event = cycle + 20 + $urandom_range(40);
        end else if (!train_hold[0]) begin
          plane_up[0]  <= 1'b1;
          outage_count <= outage_count + 1'b1;
          link_ups_since++;
          next_event = cycle + 10 + $urandom_range(30);
        end
      end
      if (train_hold[1]) begin
        $error("plane 1 held with no report of it");
        errors++;
      end
    end
  end

  assign peer_lost = 1'b0;

  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (cycle < RunCycles) begin
      // long holds in turns with short ones
      long_hold = ((cycle / 100_000) % 2) == 1;
      @(posedge clk);
    end
    $display("%0d reports delivered, most link-ups while one was in flight %0d, hold engaged %0d times",
             delivered, max_link_ups, held_starts);
    if (delivered < 100) begin
      $error("only %0d reports delivered", delivered);
      errors++;
    end
    // The unit counts from its oldest report in flight, which can be older
    // than the one the model follows, so the hold may come a little early.
    if (max_link_ups > 255 || max_link_ups < 128) begin
      $error("most link-ups while a report was in flight %0d, wanted 128 to 255", max_link_ups);
      errors++;
    end
    if (held_starts == 0) begin
      $error("the training hold never engaged");
      errors++;
    end
    if (errors == 0) $display("PASS report_hold");
    else $display("FAIL report_hold: %0d errors", errors);
    $finish;
  end

endmodule
