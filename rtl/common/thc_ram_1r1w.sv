// =============================================================================
// thc_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

`include "thc_assert.svh"

// Read data one cycle after the read address. A read of the address written
// in the same cycle returns the old word.
module thc_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

`ifdef THC_ASAP7_MACROS
  thc_ram_1r1w_asap7 #(
      .Depth(Depth),
      .Width(Width)
  ) u_macro (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
  );
`else
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;
`endif

  `THC_ASSERT_INIT(ram_1r1w_depth_pow2, (Depth & (Depth - 1)) == 0)

endmodule
