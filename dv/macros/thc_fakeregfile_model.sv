// =============================================================================
// thc_fakeregfile_model.sv : behavioural 1R1W fakeregfile core
// =============================================================================

// A read of the word written on the same edge returns the old word. Without a
// read the output is x, as in the single-port model.
module thc_fakeregfile_model #(
    parameter  int unsigned Words = 64,
    parameter  int unsigned Bits  = 64,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             rclk,
    input  logic             wclk,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [ Bits-1:0] rdata_out,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [ Bits-1:0] wdata_in,
    input  logic [ Bits-1:0] wmask_in
);

  logic [Bits-1:0] mem[Words];

  // write port, wmask_in bit 1 writes that bit
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      $error("%m: unknown write control or address at the clock edge");
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // read port
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      $error("%m: unknown read control or address at the clock edge");
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
