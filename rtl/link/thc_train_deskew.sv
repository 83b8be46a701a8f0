// =============================================================================
// thc_train_deskew.sv : lane-to-lane deskew on the frame bit
// =============================================================================

`include "thc_assert.svh"

module thc_train_deskew
  import thc_pkg::*;
  import thc_train_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      restart_i,
    input  logic      capture_i,
    input  lane_vec_t used_i,
    input  phy_word_t word_i,
    input  lane_vec_t good_i,
    input  lane_vec_t go_i,
    output logic      aligned_o,
    output phy_word_t word_o,
    output lane_vec_t good_o,
    output lane_vec_t go_o
);

  logic      [DeskewPtrW-1:0]                 wr_ptr_q;
  logic      [  NumLanes-1:0][      AgeW-1:0] age_q;
  lane_vec_t                                  seen_q;
  logic      [  NumLanes-1:0][DeskewPtrW-1:0] delay_q;
  logic                                       aligned_q;
  logic      [           1:0]                 settle_q;
  lane_vec_t                                  frame;
  lane_vec_t                                  in_range;
  lane_vec_t                                  newest;
  logic                                       capture;

  // ===========================================================================
  // Frame age per lane
  // ===========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      frame[lane]    = good_i[lane] && !go_i[lane] && word_i[lane][CheckBits-1];
      in_range[lane] = !used_i[lane] || (seen_q[lane] && age_q[lane] <= AgeW'(MaxSkew));
      newest[lane]   = used_i[lane] && seen_q[lane] && (age_q[lane] == '0);
    end
  end

  // Every used lane saw its frame within MaxSkew cycles and one lane saw it
  // just now. The frame period is more than twice MaxSkew, so all those frames
  // left the peer together and the ages are the lane delays.
  assign capture = capture_i && !aligned_q && (used_i != '0) && (&in_range) && (|newest);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      age_q     <= '0;
      seen_q    <= '0;
      delay_q   <= '0;
      aligned_q <= 1'b0;
      settle_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        // The age wraps with the frame period, so a frame block lost to a bit
        // error leaves the count right and alignment needs no clean period.
        if (restart_i) begin
          seen_q[lane] <= 1'b0;
        end else if (frame[lane]) begin
          seen_q[lane] <= 1'b1;
        end
        if (frame[lane]) begin
          age_q[lane] <= '0;
        end else begin
          age_q[lane] <= age_q[lane] + 1'b1;
        end
        if (capture) begin
          delay_q[lane] <= used_i[lane] ? DeskewPtrW'(age_q[lane]) : '0;
        end
      end
      if (restart_i) begin
        aligned_q <= 1'b0;
      end else if (capture) begin
        aligned_q <= 1'b1;
      end
      settle_q <= restart_i ? 2'b00 : {settle_q[0], aligned_q};
    end
  end

  // ===========================================================================
  // Deskew buffers
  // ===========================================================================

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    logic [DeskewPtrW-1:0] raddr;
    logic [DeskewW-1:0]    rdata;

    // A delay of d reads the word written d+1 cycles ago, never the address
    // being written, because MaxSkew is below DeskewDepth - 1.
    assign raddr = wr_ptr_q - DeskewPtrW'(1) - delay_q[lane];

    thc_ram_1r1w #(
        .Depth(DeskewDepth),
        .Width(DeskewW)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (1'b1),
        .waddr_i(wr_ptr_q),
        .wdata_i({go_i[lane], good_i[lane], word_i[lane]}),
        .re_i   (1'b1),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );

    assign word_o[lane] = rdata[BlockBits-1:0];
    assign good_o[lane] = rdata[BlockBits];
    assign go_o[lane]   = rdata[BlockBits+1];
  end

  // The buffer read and the output register still hold words from before the
  // capture, so the aligned flag waits for them to pass.
  assign aligned_o = settle_q[1];

  `THC_ASSERT_INIT(deskew_skew_fits, MaxSkew + 2 <= DeskewDepth)
  `THC_ASSERT_INIT(deskew_frame_period, FramePeriod > 2 * MaxSkew)
  `THC_ASSERT_INIT(deskew_age_wraps, FramePeriod == 2 ** AgeW)
  `THC_ASSERT(deskew_delay_range, aligned_q |-> delay_q[0] <= DeskewPtrW'(MaxSkew), clk_i, rst_ni)

endmodule
