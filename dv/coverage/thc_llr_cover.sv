// =============================================================================
// thc_llr_cover.sv : test plan cover points at thc_llr's ports
// =============================================================================

module thc_llr_cover
  import thc_pkg::*;
#(
    parameter int unsigned Plane = 0
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         cnt_nak,
    input logic         cnt_replay,
    input logic         cnt_corrected,
    input logic         link_down,
    input down_cause_e  down_cause,
    input logic         freeze,
    input logic         tunnel_valid,
    input logic         tunnel_done,
    input logic         tunnel_out_valid,
    input tunnel_flit_t sink
);

  `include "thc_cover_link.svh"

  cg_link_events     link_events = new;
  cg_failover_events failover_events = new;

  // ===========================================================================
  // Sampling
  // ===========================================================================

  localparam logic PlaneBit = 1'(Plane);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // link events
      if (cnt_nak) link_events.sample(1'b1, PlaneBit, LINK_NAK);
      if (cnt_replay) link_events.sample(1'b1, PlaneBit, LINK_REPLAY);
      if (cnt_corrected) link_events.sample(1'b1, PlaneBit, LINK_CORRECTED);
      if (link_down) begin
        case (down_cause)
          DOWN_TRAINING:    link_events.sample(1'b1, PlaneBit, LINK_DOWN_TRAINING);
          DOWN_REPLAY:      link_events.sample(1'b1, PlaneBit, LINK_DOWN_REPLAY);
          DOWN_UNDECODABLE: link_events.sample(1'b1, PlaneBit, LINK_DOWN_UNDECODABLE);
          default:          ;
        endcase
      end

      // handoff
      if (freeze) failover_events.sample(PlaneBit, FAILOVER_FREEZE);
      if (tunnel_valid) failover_events.sample(PlaneBit, FAILOVER_TUNNEL);
      if (tunnel_done) failover_events.sample(PlaneBit, FAILOVER_TUNNEL_DONE);
      if (tunnel_out_valid) failover_events.sample(PlaneBit, FAILOVER_TUNNEL_OUT);
      if (sink.valid && sink.header) failover_events.sample(PlaneBit, FAILOVER_TUNNEL_HEADER);
      if (sink.valid && sink.last) failover_events.sample(PlaneBit, FAILOVER_TUNNEL_LAST);
    end
  end

endmodule
