// =============================================================================
// thc_train_cover.sv : test plan cover points at thc_train's ports
// =============================================================================

module thc_train_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic train_err
);

  `include "thc_cover_link.svh"

  cg_link_events link_events = new;

  always @(posedge clk_i) begin
    if (rst_ni && train_err) link_events.sample(1'b0, 1'b0, LINK_TRAIN_ERROR);
  end

endmodule
