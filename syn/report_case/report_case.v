// =============================================================================
// report_case.v : three path groups, one failing, for pnr_report.py
// =============================================================================

module report_case (
    clk_i,
    rst_ni,
    in_i,
    out_o
);
  input clk_i;
  input rst_ni;
  input in_i;
  output out_o;

  wire high;
  wire [2:0] clear;
  wire data;
  wire r1_qn;
  wire r3_qn;
  wire chain0;

  TIEHIx1_ASAP7_75t_R tie (.H(high));

  // reset synchronizer to the clear pin of r3
  DFFHQNx1_ASAP7_75t_R rsync (.CLK(clk_i), .D(rst_ni), .QN(clear[0]));
  BUFx2_ASAP7_75t_R clear_buf0 (.A(clear[0]), .Y(clear[1]));
  BUFx2_ASAP7_75t_R clear_buf1 (.A(clear[1]), .Y(clear[2]));

  // input to register
  BUFx2_ASAP7_75t_R in_buf (.A(in_i), .Y(data));
  DFFHQNx1_ASAP7_75t_R r1 (.CLK(clk_i), .D(data), .QN(r1_qn));
  DFFASRHQNx1_ASAP7_75t_R r3 (.CLK(clk_i), .D(r1_qn), .RESETN(clear[2]), .SETN(high), .QN(r3_qn));

  // register to output, through the 80 buffers that the case script adds
  DFFHQNx1_ASAP7_75t_R r2 (.CLK(clk_i), .D(r3_qn), .QN(chain0));

endmodule
