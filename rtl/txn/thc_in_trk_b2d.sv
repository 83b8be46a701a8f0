// =============================================================================
// thc_in_trk_b2d.sv : output queue toward a fab_port source
// =============================================================================

`include "thc_assert.svh"

// Valid lanes are the head window, so they are contiguous from lane 0 and do
// not depend on ready. fab_port raises ready on a prefix of them.
module thc_in_trk_b2d #(
    parameter  int unsigned Depth   = 8,
    parameter  int unsigned Width   = 8,
    parameter  int unsigned InLanes = 2,
    parameter  int unsigned Lanes   = 2,
    localparam int unsigned CntW    = $clog2(Depth + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [InLanes-1:0]            push_i,
    input  logic [InLanes-1:0][Width-1:0] push_data_i,
    output logic [  Lanes-1:0]            valid_o,
    output logic [  Lanes-1:0][Width-1:0] data_o,
    input  logic [  Lanes-1:0]            ready_i,
    output logic [   CntW-1:0]            count_o
);

  localparam int unsigned PopW = $clog2(Lanes + 1);

  thc_in_trk_queue #(
      .Depth   (Depth),
      .Width   (Width),
      .InLanes (InLanes),
      .OutLanes(Lanes)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (push_i),
      .push_data_i (push_data_i),
      .head_valid_o(valid_o),
      .head_o      (data_o),
      .pop_i       (PopW'($countones(valid_o & ready_i))),
      .count_o     (count_o)
  );

  `THC_ASSERT(b2d_ready_prefix, ((valid_o & ready_i) & ((valid_o & ready_i) + 1'b1)) == '0, clk_i,
              rst_ni)

endmodule
