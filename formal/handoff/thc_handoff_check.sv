// =============================================================================
// thc_handoff_check.sv : per-plane order and header checks across a tunnel
// =============================================================================

`include "thc_assert.svh"

// Each plane's source stamps its flits with a running count in the top TagW
// slot bits. A delivery on plane p, direct or tunneled, must carry the count
// of plane-p flits delivered before it, so every plane-p flit arrives once
// and in order. A tunnel header must never be delivered.
module thc_handoff_check #(
    parameter int unsigned SeqW       = 3,
    parameter int unsigned SlotW      = 15,
    parameter int unsigned TagW       = 3,
    parameter int unsigned MaxPending = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  restart_i,
    input  logic [1:0]            accept_i,
    input  logic [1:0]            deliver_i,
    input  logic [1:0][SlotW-1:0] deliver_slots_i,
    output logic [1:0][ TagW-1:0] tag_o
);

  localparam int unsigned TypeW = 5;
  localparam logic [TypeW-1:0] TypePlaneDown = TypeW'(2);
  localparam int unsigned TunnelBit = 8 + SeqW;

  for (genvar p = 0; p < 2; p++) begin : g_plane
    logic header_delivered;

    thc_llr_order_check #(
        .TagW      (TagW),
        .MaxPending(MaxPending)
    ) u_order (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .restart_i    (restart_i),
        .accept_i     (accept_i[p]),
        .deliver_i    (deliver_i[p]),
        .deliver_tag_i(deliver_slots_i[p][SlotW-1-:TagW]),
        .tag_o        (tag_o[p])
    );

    assign header_delivered = deliver_i[p] && (deliver_slots_i[p][TypeW-1:0] == TypePlaneDown)
                              && deliver_slots_i[p][TunnelBit];

`ifdef FORMAL
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        no_header : assert (!header_delivered);
      end
    end
`else
    `THC_ASSERT(no_header, !header_delivered, clk_i, rst_ni)
`endif
  end

endmodule
