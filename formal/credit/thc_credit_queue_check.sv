// =============================================================================
// thc_credit_queue_check.sv : entry count of one receive queue
// =============================================================================

`include "thc_assert.svh"

// Every entry of a receive queue is free, taken in the last cycle and not yet
// added back, in the RAM, on its way out of the RAM or in the output buffer.
// The credit proof needs this as an invariant of the queue, because a wrong
// split could later free more entries than exist.
module thc_credit_queue_check #(
    parameter int unsigned Depth   = 4,
    parameter int unsigned CntW    = 3,
    parameter int unsigned TakeW   = 2,
    parameter int unsigned BufCntW = 4
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [   CntW-1:0] free_i,
    input logic [  TakeW-1:0] taken_i,
    input logic [   CntW-1:0] ram_count_i,
    input logic [  TakeW-1:0] inflight_i,
    input logic [BufCntW-1:0] buf_count_i
);

  localparam int unsigned SumW = 16;

  logic whole;

  assign whole = SumW'(free_i) + SumW'(taken_i) + SumW'(ram_count_i) + SumW'(inflight_i) +
      SumW'(buf_count_i) == SumW'(Depth);

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      queue_entries_whole : assert (whole);
    end
  end
`else
  `THC_ASSERT(queue_entries_whole, whole, clk_i, rst_ni)
`endif

endmodule
