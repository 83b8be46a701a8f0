// =============================================================================
// thc_ram_1p.sv : single-port RAM wrapper
// =============================================================================

`include "thc_assert.svh"

// One read or one write per cycle, read data one cycle after the address.
// THC_ASAP7_MACROS maps large arrays onto the PDK's fakeram tiles.
module thc_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef THC_ASAP7_MACROS
  thc_ram_1p_asap7 #(
      .Depth(Depth),
      .Width(Width)
  ) u_macro (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );
`else
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
    if (req_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;
`endif

  `THC_ASSERT_INIT(ram_1p_depth_pow2, (Depth & (Depth - 1)) == 0)

endmodule
