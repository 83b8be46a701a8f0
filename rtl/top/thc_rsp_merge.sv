// =============================================================================
// thc_rsp_merge.sv : response producers onto pack's response class
// =============================================================================

`include "thc_assert.svh"

// One producer is granted per stream per cycle and passes both of its lanes
// to pack. The grant rotates over the producers that have a message, so a
// steady producer cannot starve the others.
module thc_rsp_merge
  import thc_pkg::*;
  import thc_txn_pkg::*;
#(
    parameter int unsigned Producers = 3
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic     [ Producers-1:0][NumStreams-1:0][TxLanes-1:0] in_valid_i,
    input  txn_msg_t [ Producers-1:0][NumStreams-1:0][TxLanes-1:0] in_i,
    output logic     [ Producers-1:0][NumStreams-1:0]              in_ready_o,
    output logic     [NumStreams-1:0][   TxLanes-1:0]              out_valid_o,
    output txn_msg_t [NumStreams-1:0][   TxLanes-1:0]              out_o,
    input  logic     [NumStreams-1:0]                              out_ready_i
);

  localparam int unsigned SelW = $clog2(Producers);

  logic [NumStreams-1:0][SelW-1:0] last_q;
  logic [NumStreams-1:0][SelW-1:0] grant;
  logic [NumStreams-1:0]           any;

  // round-robin pick after the last grant
  always_comb begin
    int unsigned cand;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      grant[s] = last_q[s];
      any[s]   = 1'b0;
      for (int unsigned step = 1; step <= Producers; step++) begin
        cand = int'(last_q[s]) + step;
        if (cand >= Producers) begin
          cand = cand - Producers;
        end
        if (!any[s] && in_valid_i[cand][s][0]) begin
          grant[s] = SelW'(cand);
          any[s]   = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumStreams; s++) begin
      out_valid_o[s] = any[s] ? in_valid_i[grant[s]][s] : '0;
      out_o[s]       = in_i[grant[s]][s];
      for (int unsigned p = 0; p < Producers; p++) begin
        in_ready_o[p][s] = out_ready_i[s] && any[s] && (grant[s] == SelW'(p));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        if (any[s] && out_ready_i[s]) begin
          last_q[s] <= grant[s];
        end
      end
    end
  end

  for (genvar s = 0; s < NumStreams; s++) begin : g_check
    logic [Producers-1:0] ready_of;
    for (genvar p = 0; p < Producers; p++) begin : g_producer
      assign ready_of[p] = in_ready_o[p][s];
      `THC_ASSERT(merge_lane1_with_lane0, in_valid_i[p][s][1] |-> in_valid_i[p][s][0], clk_i,
                  rst_ni)
    end
    `THC_ASSERT(merge_one_grant, $onehot0(ready_of), clk_i, rst_ni)
    `THC_ASSERT(merge_ready_needs_valid, |ready_of |-> out_valid_o[s][0], clk_i, rst_ni)
  end

endmodule
