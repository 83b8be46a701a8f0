// =============================================================================
// thc_fakeram_model.sv : behavioural single-port fakeram core
// =============================================================================

// Read data is known only in the cycle after a read. A write or an idle cycle
// drives x so that no wrapper can come to rely on the output holding.
module thc_fakeram_model #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Bits  = 256,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [ Bits-1:0] wd_in,
    output logic [ Bits-1:0] rd_out
);

  logic [Bits-1:0] mem[Words];

  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && ($isunknown(we_in) || $isunknown(addr_in)))) begin
      $error("%m: unknown control or address at the clock edge");
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out       <= 'x;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
