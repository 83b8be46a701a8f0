// =============================================================================
// thc_ram_1r1w_check.sv : random check of one 1R1W RAM
// =============================================================================

module thc_ram_1r1w_check #(
    parameter  int unsigned Depth  = 64,
    parameter  int unsigned Width  = 64,
    parameter  int unsigned Cycles = 2000,
    parameter  string       Name   = "ram_1r1w",
    localparam int unsigned AddrW  = $clog2(Depth)
) (
    input  logic clk,
    input  int   trace,
    output logic done,
    output int   errors,
    output int   checks
);

  logic             we;
  logic [AddrW-1:0] waddr;
  logic [Width-1:0] wdata;
  logic             re;
  logic [AddrW-1:0] raddr;
  logic [Width-1:0] rdata;

  thc_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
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
    we             = 1'b0;
    re             = 1'b0;
    waddr          = '0;
    raddr          = '0;
    wdata          = '0;

    for (int unsigned cycle = 0; cycle < Depth + Cycles; cycle++) begin
      @(posedge clk);

      // a read on the edge of a write to the same word returns the old word
      if (re) begin
        expected       = model_mem[raddr];
        expected_valid = model_written[raddr];
      end
      if (we) begin
        model_mem[waddr]     = wdata;
        model_written[waddr] = 1'b1;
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

      // fill every word first, then random traffic with some reads of the
      // word being written
      if (cycle < Depth) begin
        we    = 1'b1;
        waddr = AddrW'(cycle);
        re    = 1'b0;
      end else begin
        we    = ($urandom_range(0, 1) == 0);
        waddr = AddrW'($urandom_range(0, Depth - 1));
        re    = ($urandom_range(0, 3) != 0);
        raddr = ($urandom_range(0, 7) == 0) ? waddr : AddrW'($urandom_range(0, Depth - 1));
      end
      wdata = random_word();
    end

    done = 1'b1;
  end

endmodule
