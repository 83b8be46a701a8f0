// =============================================================================
// thc_ram_tb.sv : RAM wrapper testbench, flops or ASAP7 tiles
// =============================================================================

module thc_ram_tb;

  localparam int unsigned Checkers = 8;

  logic                 clk;
  int                   trace;
  logic  [Checkers-1:0] done;
  int                   errors       [Checkers];
  int                   checks       [Checkers];
  string                trace_file;
  int                   total_errors;
  int                   total_checks;

  initial begin
    clk = 1'b0;
    forever #1.041 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("trace=%s", trace_file)) begin
      trace_file = "ram_trace.txt";
    end
    trace = $fopen(trace_file, "w");
  end

  // single port: two tile columns, two banks, a part tile and flops
  thc_ram_1p_check #(
      .Depth(256),
      .Width(300),
      .Name ("1p_256x300")
  ) u_1p_columns (
      .clk(clk),
      .trace(trace),
      .done(done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );
  thc_ram_1p_check #(
      .Depth(512),
      .Width(40),
      .Name ("1p_512x40")
  ) u_1p_banks (
      .clk(clk),
      .trace(trace),
      .done(done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );
  thc_ram_1p_check #(
      .Depth(32),
      .Width(256),
      .Name ("1p_32x256")
  ) u_1p_part (
      .clk(clk),
      .trace(trace),
      .done(done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );
  thc_ram_1p_check #(
      .Depth(16),
      .Width(8),
      .Name ("1p_16x8")
  ) u_1p_flops (
      .clk(clk),
      .trace(trace),
      .done(done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  // 1R1W: each fakeregfile shape, banks and flops
  thc_ram_1r1w_check #(
      .Depth(32),
      .Width(200),
      .Name ("1r1w_32x200")
  ) u_1r1w_32 (
      .clk(clk),
      .trace(trace),
      .done(done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );
  thc_ram_1r1w_check #(
      .Depth(64),
      .Width(80),
      .Name ("1r1w_64x80")
  ) u_1r1w_64 (
      .clk(clk),
      .trace(trace),
      .done(done[5]),
      .errors(errors[5]),
      .checks(checks[5])
  );
  thc_ram_1r1w_check #(
      .Depth(512),
      .Width(70),
      .Name ("1r1w_512x70")
  ) u_1r1w_banks (
      .clk(clk),
      .trace(trace),
      .done(done[6]),
      .errors(errors[6]),
      .checks(checks[6])
  );
  thc_ram_1r1w_check #(
      .Depth(16),
      .Width(8),
      .Name ("1r1w_16x8")
  ) u_1r1w_flops (
      .clk(clk),
      .trace(trace),
      .done(done[7]),
      .errors(errors[7]),
      .checks(checks[7])
  );

  // summary
  initial begin
    wait (&done);
    total_errors = 0;
    total_checks = 0;
    for (int index = 0; index < Checkers; index++) begin
      total_errors += errors[index];
      total_checks += checks[index];
      if (checks[index] < 1000) begin
        total_errors++;
        $display("checker %0d made only %0d checks", index, checks[index]);
      end
    end
    $fclose(trace);
`ifdef THC_ASAP7_MACROS
    $display("tiles: ASAP7 macro models");
`else
    $display("tiles: none, flops only");
`endif
    $display("%0d read checks, %0d mismatches", total_checks, total_errors);
    if (total_errors == 0) begin
      $display("PASS test-ram");
    end else begin
      $error("FAIL test-ram: %0d mismatches", total_errors);
    end
    $finish;
  end

  // watchdog
  initial begin
    #100us;
    $error("FAIL test-ram: watchdog expired");
    $finish;
  end

endmodule
