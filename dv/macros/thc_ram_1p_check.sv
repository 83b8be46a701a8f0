// =============================================================================
// thc_ram_1p_check.sv : random check of one single-port RAM
// =============================================================================

module thc_ram_1p_check #(
    parameter  int unsigned Depth  = 256,
    parameter  int unsigned Width  = 64,
    parameter  int unsigned Cycles = 2000,
    parameter  string       Name   = "ram_1p",
    localparam int unsigned AddrW  = $clog2(Depth)
) (
    input  logic clk,
    input  int   trace,
    output logic done,
    output int   errors,
    output int   checks
);

  logic             req;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  thc_ram_1p #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // reference
  logic [Width-1:0] model_mem      [Depth];
  bit               model_written  [Depth];
  logic [Width-1:0] expected;
  bit               expected_valid;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  initial begin
    done           = 1'b0;
    errors         = 0;
    checks         = 0;
    expected_valid = 1'b0;
    req            = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;

    for (int unsigned cycle = 0; cycle < Depth + Cycles; cycle++) begin
      @(posedge clk);

      // model the operation taken at this edge
      if (req && !we) begin
        expected       = model_mem[addr];
        expected_valid = model_written[addr];
      end
      if (req && we) begin
        model_mem[addr]     = wdata;
        model_written[addr] = 1'b1;
      end

      #1;
      if (expected_valid) begin
        checks++;
        $fdisplay(trace, "%s %0d %h", Name, cycle, rdata);
        if (rdata !== expected) begin
          errors++;
          $display("%s: cycle %0d read %h, expected %h", Name, cycle, rdata, expected);
        end
      end

      // fill every word first, then mix reads, writes and idle cycles
      if (cycle < Depth) begin
        req  = 1'b1;
        we   = 1'b1;
        addr = AddrW'(cycle);
      end else begin
        req  = ($urandom_range(0, 3) != 0);
        we   = ($urandom_range(0, 2) == 0);
        addr = AddrW'($urandom_range(0, Depth - 1));
      end
      wdata = random_word();
    end

    done = 1'b1;
  end

endmodule
