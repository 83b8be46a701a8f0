// =============================================================================
// thc_pc_dec_formal.sv : decoder proof top
// =============================================================================

module thc_pc_dec_formal
  import thc_pkg::*;
(
    input logic                      clk_i,
    input code_word_t                code_i,
    input logic       [         1:0] flips_i,
    input logic       [LaneIdxW-1:0] col_a_i,
    input logic       [         5:0] row_a_i,
    input logic       [LaneIdxW-1:0] col_b_i,
    input logic       [         5:0] row_b_i
);

  logic started_q = 1'b0;
  logic even;
  logic check;
  logic ok;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // a code word and one or two distinct bits of the 64 by 17 matrix
  always_comb begin
    assume (even);
    assume (flips_i != 2'd3);
    assume (col_a_i < LaneIdxW'(NumCols));
    assume (col_b_i < LaneIdxW'(NumCols));
    assume ((flips_i != 2'd2) || (col_a_i != col_b_i) || (row_a_i != row_b_i));
  end

  thc_pc_dec_check u_check (
      .clk_i  (clk_i),
      .rst_ni (started_q),
      .code_i (code_i),
      .flips_i(flips_i),
      .col_a_i(col_a_i),
      .row_a_i(row_a_i),
      .col_b_i(col_b_i),
      .row_b_i(row_b_i),
      .even_o (even),
      .check_o(check),
      .ok_o   (ok)
  );

  always_comb begin
    if (started_q) begin
      cover (check);
    end
  end

endmodule
