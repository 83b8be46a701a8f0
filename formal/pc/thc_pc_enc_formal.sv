// =============================================================================
// thc_pc_enc_formal.sv : encoder proof top
// =============================================================================

module thc_pc_enc_formal
  import thc_pkg::*;
(
    input logic     clk_i,
    input payload_t payload_i
);

  logic started_q = 1'b0;
  logic check;
  logic ok;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  thc_pc_enc_check u_check (
      .clk_i    (clk_i),
      .rst_ni   (started_q),
      .payload_i(payload_i),
      .check_o  (check),
      .ok_o     (ok)
  );

  always_comb begin
    if (started_q) begin
      cover (check);
    end
  end

endmodule
