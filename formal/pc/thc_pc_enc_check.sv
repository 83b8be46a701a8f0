// =============================================================================
// thc_pc_enc_check.sv : encoder check harness, code word against its rules
// =============================================================================

`include "thc_assert.svh"

module thc_pc_enc_check
  import thc_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  payload_t payload_i,
    output logic     check_o,
    output logic     ok_o
);

  localparam int unsigned Stages = 2;

  logic      valid;
  phy_word_t lane;

  /* verilator lint_off PINCONNECTEMPTY */
  thc_lane_enc u_enc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (1'b1),
      .payload_i(payload_i),
      .map_i    (LaneMapStraight),
      .shift_i  ('0),
      .release_i('0),
      .ready_o  (),
      .valid_o  (valid),
      .lane_o   (lane)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  payload_t [Stages-1:0] payload_q;

  always_ff @(posedge clk_i) begin
    payload_q[0] <= payload_i;
    for (int unsigned s = 1; s < Stages; s++) begin
      payload_q[s] <= payload_q[s-1];
    end
  end

  // ===========================================================================
  // Expected code word from the flit format
  // ===========================================================================

  payload_t   sent;
  code_word_t expected;

  assign sent = payload_q[Stages-1];

  always_comb begin
    expected = '0;
    for (int unsigned k = 0; k < PayloadBits; k++) begin
      expected[k%PayCols][k/PayCols] = sent[k];
    end
    for (int unsigned r = 0; r < PayRows; r++) begin
      expected[RowParCol][r] = ^sent[r*PayCols+:PayCols];
    end
    for (int unsigned c = 0; c < PayCols; c++) begin
      logic par;
      par = 1'b0;
      for (int unsigned r = 0; r < PayRows; r++) begin
        par ^= sent[r*PayCols+c];
      end
      expected[c][ColParRow] = par;
    end
    expected[RowParCol][ColParRow] = ^sent;
  end

  logic match;

  always_comb begin
    match = 1'b1;
    for (int unsigned c = 0; c < NumCols; c++) begin
      match &= (lane[c] == expected[c]);
    end
  end

  assign check_o = valid;
  assign ok_o    = !valid || match;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      pc_enc_code_word : assert (!valid || match);
    end
  end
`else
  `THC_ASSERT(pc_enc_code_word, valid |-> match, clk_i, rst_ni)
`endif

endmodule
