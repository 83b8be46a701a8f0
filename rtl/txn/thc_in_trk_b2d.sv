// =============================================================================
// thc_in_trk_b2d.sv : queue with a head window, optional fall-through
// =============================================================================

`include "thc_assert.svh"

// Valid lanes are the head window, so they are contiguous from lane 0 and do
// not depend on ready. The consumer raises ready on a prefix of them.
//
// With Through set, the pushes into an empty queue are shown on the lanes
// from lane 0 in the cycle they are pushed. They are written all the same,
// and those taken in their push cycle are popped in the next cycle under a
// shift of the head window. The select uses only the registered count and
// ready reaches only the pointers, so no path runs from ready into the write
// enables.
module thc_in_trk_b2d #(
    parameter  int unsigned Depth   = 8,
    parameter  int unsigned Width   = 8,
    parameter  int unsigned InLanes = 2,
    parameter  int unsigned Lanes   = 2,
    parameter  bit          Through = 1'b0,
    localparam int unsigned CntW    = $clog2(Depth + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    input  logic [InLanes-1:0]            push_i,
    input  logic [InLanes-1:0][Width-1:0] push_data_i,
    output logic [  Lanes-1:0]            valid_o,
    output logic [  Lanes-1:0][Width-1:0] data_o,
    input  logic [  Lanes-1:0]            ready_i,
    output logic [   CntW-1:0]            count_o
);

  localparam int unsigned Window = Through ? 2 * Lanes : Lanes;
  localparam int unsigned PopW = $clog2(Window + 1);
  localparam int unsigned SkipW = $clog2(Lanes + 1);

  logic [Window-1:0]            head_valid;
  logic [Window-1:0][Width-1:0] head;
  logic [  PopW-1:0]            pop;
  logic [ SkipW-1:0]            skip_q;

  thc_in_trk_queue #(
      .Depth   (Depth),
      .Width   (Width),
      .InLanes (InLanes),
      .OutLanes(Window)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_i      (push_i),
      .push_data_i (push_data_i),
      .head_valid_o(head_valid),
      .head_o      (head),
      .pop_i       (pop),
      .count_o     (count_o)
  );

  // ===========================================================================
  // Head window
  // ===========================================================================

  if (Through) begin : g_through
    logic                        bypass;
    logic [Lanes-1:0]            slot_valid;
    logic [Lanes-1:0][Width-1:0] slot_data;
    logic [ PopW-1:0]            taken;

    // pushes in lane order, slot k taking the lane with k pushes below it
    always_comb begin
      int unsigned below;
      below      = 0;
      slot_valid = '0;
      slot_data  = '0;
      for (int unsigned lane = 0; lane < InLanes; lane++) begin
        for (int unsigned slot = 0; slot < Lanes; slot++) begin
          if (push_i[lane] && below == slot) begin
            slot_valid[slot] = 1'b1;
            slot_data[slot]  = push_data_i[lane];
          end
        end
        below += 32'(push_i[lane]);
      end
    end

    assign bypass = !flush_i && 32'(count_o) == 32'(skip_q);

    always_comb begin
      valid_o = '0;
      data_o  = '0;
      for (int unsigned skip = 0; skip <= Lanes; skip++) begin
        if (32'(skip_q) == skip) begin
          for (int unsigned lane = 0; lane < Lanes; lane++) begin
            valid_o[lane] = head_valid[lane+skip];
            data_o[lane]  = head[lane+skip];
          end
        end
      end
      if (bypass) begin
        valid_o = slot_valid;
        data_o  = slot_data;
      end
    end

    assign taken = PopW'($countones(valid_o & ready_i));
    assign pop   = PopW'(skip_q) + (bypass ? PopW'(0) : taken);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        skip_q <= '0;
      end else begin
        skip_q <= bypass ? SkipW'(taken) : '0;
      end
    end
  end else begin : g_plain
    assign valid_o = head_valid;
    assign data_o  = head;
    assign pop     = PopW'($countones(valid_o & ready_i));
    assign skip_q  = '0;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `THC_ASSERT(b2d_ready_prefix, ((valid_o & ready_i) & ((valid_o & ready_i) + 1'b1)) == '0, clk_i,
              rst_ni)
  `THC_ASSERT(b2d_skip_written, 32'(skip_q) <= 32'(count_o), clk_i, rst_ni)

endmodule
