// =============================================================================
// thc_out_trk_free.sv : free rows of one bank half
// =============================================================================

`include "thc_assert.svh"

// Rows never used since reset are handed out from a counter first, so the
// list needs no fill after reset. Freed rows go through a queue.
module thc_out_trk_free
  import thc_out_trk_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    output logic                      avail_o,
    output logic [RowW-1:0]           row_o,
    input  logic                      take_i,
    input  logic [     1:0]           free_i,
    input  logic [     1:0][RowW-1:0] free_row_i
);

  localparam int unsigned CntW = $clog2(Rows + 1);

  logic [  RowW:0] fresh_q;
  logic            fresh;
  logic            queued;
  logic [RowW-1:0] queue_row;
  logic [CntW-1:0] count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CntW-1:0] space;
  /* verilator lint_on UNUSEDSIGNAL */

  thc_fab_port_queue #(
      .Depth   (Rows),
      .Width   (RowW),
      .InLanes (2),
      .OutLanes(1)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (free_i),
      .push_data_i (free_row_i),
      .head_valid_o(queued),
      .head_o      (queue_row),
      .pop_i       (take_i && !fresh),
      .count_o     (count),
      .space_o     (space)
  );

  assign fresh   = (fresh_q != (RowW + 1)'(Rows));
  assign avail_o = fresh || queued;
  assign row_o   = fresh ? fresh_q[RowW-1:0] : queue_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (take_i && fresh) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  `THC_ASSERT(free_take_avail, take_i |-> avail_o, clk_i, rst_ni)
  `THC_ASSERT(free_rows_bounded, (RowW + 1)'(count) <= fresh_q, clk_i, rst_ni)
  `THC_ASSERT(free_row_exists, avail_o |-> 32'(row_o) < Rows, clk_i, rst_ni)

endmodule
