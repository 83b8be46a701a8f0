// =============================================================================
// thc_report_hold.sv : training hold for plane-down reports still in flight
// =============================================================================

`include "thc_assert.svh"

module thc_report_hold
  import thc_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [NumPlanes-1:0] plane_up_i,
    input  logic [NumPlanes-1:0] report_valid_i,
    input  logic [NumPlanes-1:0] report_ready_i,
    input  logic [NumPlanes-1:0] offer_i,
    input  logic [NumPlanes-1:0] idle_i,
    input  logic                 peer_lost_i,
    output logic [NumPlanes-1:0] train_hold_o
);

  // A report of plane p goes out on the other plane, its carrier, and is
  // matched at the peer by the outage count of p, which wraps after 256
  // link-ups. While a report may still be on its way, p links at most 255
  // times, so the count it carries can only match on the link-up it was
  // made for. A report is on its way from its handoff to pack until the
  // carrier has pack's report slot and flit register empty and every
  // numbered flit acknowledged, or until the peer is lost.
  localparam int unsigned LinkUpsW = 8;
  localparam logic [LinkUpsW-1:0] LinkUpsMax = '1;

  logic [NumPlanes-1:0] up_q;
  logic [NumPlanes-1:0] pending_q;
  logic [NumPlanes-1:0][LinkUpsW-1:0] link_ups_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q       <= '0;
      pending_q  <= '0;
      link_ups_q <= '0;
    end else begin
      up_q <= plane_up_i;
      for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
        logic carrier;
        carrier = 1'(NumPlanes - 1 - plane);

        // link-ups of the plane since its oldest report in flight
        if (pending_q[plane] && plane_up_i[plane] && !up_q[plane] &&
            link_ups_q[plane] != LinkUpsMax) begin
          link_ups_q[plane] <= link_ups_q[plane] + 1'b1;
        end

        // Handoff first, because in its cycle pack still shows the report
        // slot empty and the carrier can be idle.
        if (peer_lost_i) begin
          pending_q[plane]  <= 1'b0;
          link_ups_q[plane] <= '0;
        end else if (report_valid_i[carrier] && report_ready_i[carrier]) begin
          pending_q[plane] <= 1'b1;
          if (!pending_q[plane]) begin
            link_ups_q[plane] <= '0;
          end
        end else if (report_ready_i[carrier] && !offer_i[carrier] && idle_i[carrier]) begin
          pending_q[plane] <= 1'b0;
        end
      end
    end
  end

  for (genvar plane = 0; plane < NumPlanes; plane++) begin : g_hold
    assign train_hold_o[plane] = pending_q[plane] && link_ups_q[plane] == LinkUpsMax;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar plane = 0; plane < NumPlanes; plane++) begin : g_check
    // the 256th link-up after a report in flight never happens
    `THC_ASSERT(report_hold_no_wrap,
                pending_q[plane] && link_ups_q[plane] == LinkUpsMax && !peer_lost_i |->
                !(plane_up_i[plane] && !up_q[plane]),
                clk_i, rst_ni)
  end

endmodule
