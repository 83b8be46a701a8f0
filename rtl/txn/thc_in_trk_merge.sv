// =============================================================================
// thc_in_trk_merge.sv : two halves' queue heads onto one fab_port channel
// =============================================================================

`include "thc_assert.svh"

// The first half fills the lanes from lane 0 with its head window and the
// other half the lanes above. Both windows are contiguous, so the valid lanes
// are too.
module thc_in_trk_merge #(
    parameter  int unsigned Width = 8,
    parameter  int unsigned Lanes = 2,
    localparam int unsigned PopW  = $clog2(Lanes + 1)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   first_i,
    input  logic [      1:0][Lanes-1:0]            valid_i,
    input  logic [      1:0][Lanes-1:0][Width-1:0] data_i,
    output logic [Lanes-1:0]                       valid_o,
    output logic [Lanes-1:0][Width-1:0]            data_o,
    input  logic [Lanes-1:0]                       ready_i,
    output logic [      1:0][ PopW-1:0]            pop_o
);

  logic passed_q;
  logic passed_half_q;
  logic lead;
  logic [PopW-1:0] lead_count;
  logic [PopW-1:0] taken;

  // the valid lanes never look at ready
  always_comb begin
    if (passed_q && valid_i[passed_half_q][0]) begin
      lead = passed_half_q;
    end else begin
      lead = valid_i[first_i][0] ? first_i : !first_i;
    end
    lead_count = PopW'($countones(valid_i[lead]));
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (lane < 32'(lead_count)) begin
        valid_o[lane] = valid_i[lead][lane];
        data_o[lane]  = data_i[lead][lane];
      end else begin
        valid_o[lane] = valid_i[!lead][lane-32'(lead_count)];
        data_o[lane]  = data_i[!lead][lane-32'(lead_count)];
      end
    end
  end

  always_comb begin
    taken        = PopW'($countones(valid_o & ready_i));
    pop_o        = '0;
    pop_o[lead]  = (taken < lead_count) ? taken : lead_count;
    pop_o[!lead] = taken - pop_o[lead];
  end

  // A half passed over in a cycle that takes a message leads in the next
  // one. The turn changes every cycle, so without this it could fall in step
  // with credits that come back every other cycle and favour one half.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q      <= 1'b0;
      passed_half_q <= 1'b0;
    end else if (taken != '0) begin
      passed_q      <= valid_i[!lead][0] && pop_o[!lead] == '0;
      passed_half_q <= !lead;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `THC_ASSERT(merge_valid_prefix, (valid_o & (valid_o + 1'b1)) == '0, clk_i, rst_ni)
  `THC_ASSERT(merge_ready_prefix, ((valid_o & ready_i) & ((valid_o & ready_i) + 1'b1)) == '0,
              clk_i, rst_ni)
  for (genvar half = 0; half < 2; half++) begin : g_check
    `THC_ASSERT(merge_wait_one_take,
                valid_i[half][0] && taken != '0 && pop_o[half] == '0 |=>
                lead == 1'(half) || !valid_i[half][0],
                clk_i, rst_ni)
  end

endmodule
