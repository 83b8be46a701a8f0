// =============================================================================
// thc_out_trk_open.sv : open out_trk entries per epoch
// =============================================================================

`include "thc_assert.svh"

module thc_out_trk_open
  import thc_pkg::*;
  import thc_out_trk_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  epoch_t                       epoch_i,
    input  logic   [           2:0]      alloc_count_i,
    input  logic   [NumStreams-1:0][1:0] free_valid_i,
    input  epoch_t [NumStreams-1:0][1:0] free_epoch_i,
    output logic                         old_open_o,
    output logic   [  OpenCntW-1:0]      old_count_o,
    output logic   [  OpenCntW-1:0]      open_count_o
);

  logic   [          2:0]               added_q;
  epoch_t                               added_epoch_q;
  logic   [NumEpochs-1:0][OpenCntW-1:0] epoch_open_q;
  logic   [ OpenCntW-1:0]               open_q;
  logic   [ OpenCntW-1:0]               old_q;

  // ===========================================================================
  // Counters
  // ===========================================================================

  // Allocations are counted a cycle late, which keeps the counters off the
  // allocation path. No entry can be freed that soon after it is allocated.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      added_q       <= '0;
      added_epoch_q <= '0;
    end else begin
      added_q       <= alloc_count_i;
      added_epoch_q <= epoch_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_open_q <= '0;
      open_q       <= '0;
      old_q        <= '0;
    end else begin
      logic [OpenCntW-1:0] freed;
      freed = '0;
      for (int unsigned epoch = 0; epoch < NumEpochs; epoch++) begin
        logic [OpenCntW-1:0] count;
        count = epoch_open_q[epoch];
        if (epoch_t'(epoch) == added_epoch_q) begin
          count = count + OpenCntW'(added_q);
        end
        for (int unsigned stream = 0; stream < NumStreams; stream++) begin
          for (int unsigned port = 0; port < 2; port++) begin
            if (free_valid_i[stream][port] && free_epoch_i[stream][port] == epoch_t'(epoch)) begin
              count = count - 1'b1;
            end
          end
        end
        epoch_open_q[epoch] <= count;
      end
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        for (int unsigned port = 0; port < 2; port++) begin
          if (free_valid_i[stream][port]) begin
            freed = freed + 1'b1;
          end
        end
      end
      open_q <= open_q + OpenCntW'(added_q) - freed;
      old_q  <= open_q - epoch_open_q[epoch_i];
    end
  end

  assign old_open_o   = (old_q != '0);
  assign old_count_o  = old_q;
  assign open_count_o = open_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT(open_bound, open_q <= OpenCntW'(OutTrkEntries), clk_i, rst_ni)
  `THC_ASSERT(open_epoch_bound, epoch_open_q[epoch_i] <= open_q, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(open_inputs_known, {alloc_count_i, free_valid_i}, clk_i, rst_ni)

endmodule
