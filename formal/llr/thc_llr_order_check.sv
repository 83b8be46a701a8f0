// =============================================================================
// thc_llr_order_check.sv : exactly-once in-order delivery checker
// =============================================================================

`include "thc_assert.svh"

// The source stamps every accepted flit with the running count tag_o, so a
// delivery must carry the count of flits delivered so far and can never run
// ahead of the source. The counts wrap, so the flits accepted and not yet
// delivered are also held under MaxPending, which is below the tag space:
// a delivery a whole tag space ahead can then not pass as the next one.
module thc_llr_order_check #(
    parameter int unsigned TagW       = 4,
    parameter int unsigned MaxPending = 4
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            restart_i,
    input  logic            accept_i,
    input  logic            deliver_i,
    input  logic [TagW-1:0] deliver_tag_i,
    output logic [TagW-1:0] tag_o
);

  logic [TagW-1:0] accepted_q;
  logic [TagW-1:0] delivered_q;
  logic [TagW-1:0] pending;

  assign pending = accepted_q - delivered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q  <= '0;
      delivered_q <= '0;
    end else if (restart_i) begin
      accepted_q  <= '0;
      delivered_q <= '0;
    end else begin
      accepted_q  <= accepted_q + TagW'(accept_i);
      delivered_q <= delivered_q + TagW'(deliver_i);
    end
  end

  assign tag_o = accepted_q;

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni && !restart_i) begin
      order_next : assert (!deliver_i || (deliver_tag_i == delivered_q));
      order_ahead : assert (!deliver_i || (accepted_q != delivered_q));
      order_window : assert (pending <= TagW'(MaxPending));
    end
  end
`else
  `THC_ASSERT(order_next, deliver_i && !restart_i |-> deliver_tag_i == delivered_q, clk_i, rst_ni)
  `THC_ASSERT(order_ahead, deliver_i && !restart_i |-> accepted_q != delivered_q, clk_i, rst_ni)
  `THC_ASSERT_INIT(order_tag_space, MaxPending < (1 << TagW))
  `THC_ASSERT(order_window, pending <= TagW'(MaxPending), clk_i, rst_ni)
`endif

endmodule
