// =============================================================================
// thc_pc_dec_check.sv : decoder check harness, any code word and flips
// =============================================================================

`include "thc_assert.svh"

module thc_pc_dec_check
  import thc_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  code_word_t                code_i,
    input  logic       [         1:0] flips_i,
    input  logic       [LaneIdxW-1:0] col_a_i,
    input  logic       [         5:0] row_a_i,
    input  logic       [LaneIdxW-1:0] col_b_i,
    input  logic       [         5:0] row_b_i,
    output logic                      even_o,
    output logic                      check_o,
    output logic                      ok_o
);

  localparam int unsigned Stages = 3;

  // ===========================================================================
  // Code word rules: every row and every column even
  // ===========================================================================

  always_comb begin
    even_o = 1'b1;
    for (int unsigned r = 0; r < UiPerFlit; r++) begin
      logic par;
      par = 1'b0;
      for (int unsigned c = 0; c < NumCols; c++) begin
        par ^= code_i[c][r];
      end
      even_o &= !par;
    end
    for (int unsigned c = 0; c < NumCols; c++) begin
      even_o &= !(^code_i[c]);
    end
  end

  // ===========================================================================
  // Flips on the straight map and the decoder
  // ===========================================================================

  phy_word_t lane;

  always_comb begin
    lane = '0;
    for (int unsigned c = 0; c < NumCols; c++) begin
      lane[c] = code_i[c];
      for (int unsigned r = 0; r < UiPerFlit; r++) begin
        if ((flips_i != '0) && (col_a_i == LaneIdxW'(c)) && (row_a_i == 6'(r))) begin
          lane[c][r] = !lane[c][r];
        end
        if ((flips_i == 2'd2) && (col_b_i == LaneIdxW'(c)) && (row_b_i == 6'(r))) begin
          lane[c][r] = !lane[c][r];
        end
      end
    end
  end

  logic       valid;
  code_word_t fixed;
  logic       corrected;
  logic       uncorrectable;

  /* verilator lint_off PINCONNECTEMPTY */
  thc_lane_dec u_dec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (1'b1),
      .lane_i         (lane),
      .map_i          (LaneMapStraight),
      .raw_valid_o    (),
      .raw_bad_o      (),
      .raw_code_o     (),
      .valid_o        (valid),
      .code_o         (fixed),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable),
      .col_err_o      (),
      .pattern_err_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Expected values
  // ===========================================================================

  code_word_t [Stages-1:0] code_q;
  logic [Stages-1:0][1:0] flips_q;

  always_ff @(posedge clk_i) begin
    code_q[0]  <= code_i;
    flips_q[0] <= flips_i;
    for (int unsigned s = 1; s < Stages; s++) begin
      code_q[s]  <= code_q[s-1];
      flips_q[s] <= flips_q[s-1];
    end
  end

  logic is_clean;
  logic is_single;
  logic is_double;
  logic clean_ok;
  logic single_ok;
  logic double_ok;

  assign is_clean = valid && (flips_q[Stages-1] == 2'd0);
  assign is_single = valid && (flips_q[Stages-1] == 2'd1);
  assign is_double = valid && (flips_q[Stages-1] == 2'd2);
  assign clean_ok = !corrected && !uncorrectable && (fixed == code_q[Stages-1]);
  assign single_ok = corrected && !uncorrectable && (fixed == code_q[Stages-1]);
  assign double_ok = uncorrectable && !corrected;

  assign check_o = valid;
  assign ok_o = (!is_clean || clean_ok) && (!is_single || single_ok) && (!is_double || double_ok);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      pc_dec_clean : assert (!is_clean || clean_ok);
      pc_dec_single : assert (!is_single || single_ok);
      pc_dec_double : assert (!is_double || double_ok);
    end
  end
`else
  `THC_ASSERT(pc_dec_clean, is_clean |-> clean_ok, clk_i, rst_ni)
  `THC_ASSERT(pc_dec_single, is_single |-> single_ok, clk_i, rst_ni)
  `THC_ASSERT(pc_dec_double, is_double |-> double_ok, clk_i, rst_ni)
`endif

endmodule
