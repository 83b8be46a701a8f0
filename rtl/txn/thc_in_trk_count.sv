// =============================================================================
// thc_in_trk_count.sv : pipelined count of set bits
// =============================================================================

`include "thc_assert.svh"

// Groups of 16 bits are counted in the first cycle and the group counts are
// summed in the second, so the count lags its input by two cycles.
module thc_in_trk_count #(
    parameter  int unsigned Bits = 64,
    localparam int unsigned CntW = $clog2(Bits + 1)
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [Bits-1:0] bits_i,
    output logic [CntW-1:0] count_o
);

  localparam int unsigned GroupBits = 16;
  localparam int unsigned Groups = (Bits + GroupBits - 1) / GroupBits;
  localparam int unsigned GroupW = $clog2(GroupBits + 1);

  logic [Groups*GroupBits-1:0]             padded;
  logic [          Groups-1:0][GroupW-1:0] group_q;
  logic [            CntW-1:0]             count_q;

  if (Groups * GroupBits > Bits) begin : g_pad
    assign padded = {{(Groups * GroupBits - Bits) {1'b0}}, bits_i};
  end else begin : g_no_pad
    assign padded = bits_i;
  end

  function automatic logic [CntW-1:0] sum_groups(logic [Groups-1:0][GroupW-1:0] groups);
    logic [CntW-1:0] sum;
    sum = '0;
    for (int unsigned group = 0; group < Groups; group++) begin
      sum = sum + CntW'(groups[group]);
    end
    return sum;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
      count_q <= '0;
    end else begin
      for (int unsigned group = 0; group < Groups; group++) begin
        group_q[group] <= GroupW'($countones(padded[group*GroupBits+:GroupBits]));
      end
      count_q <= sum_groups(group_q);
    end
  end

  assign count_o = count_q;

  `THC_ASSERT(count_range, 32'(count_q) <= Bits, clk_i, rst_ni)

endmodule
