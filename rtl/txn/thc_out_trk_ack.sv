// =============================================================================
// thc_out_trk_ack.sv : COMP_ACK handle generations of out_trk
// =============================================================================

`include "thc_assert.svh"

module thc_out_trk_ack
  import thc_pkg::*;
  import thc_out_trk_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      lost_i,
    // handles pushed toward the die
    input  logic     [NumStreams-1:0] give_i,
    // COMP_ACKs taken from fab_port
    input  logic     [  RspLanes-1:0] take_i,
    input  ack_gen_t [  RspLanes-1:0] take_gen_i,
    output ack_gen_t                  gen_o,
    output logic     [  RspLanes-1:0] keep_o,
    output logic                      hold_o
);

  logic                                 advance_q;
  ack_gen_t                             gen_q;
  logic                                 stale_q;
  logic                                 full_q;

  logic     [         1:0]              give_count_q;
  ack_gen_t                             give_gen_q;
  logic     [RspLanes-1:0]              take_q;
  ack_gen_t [RspLanes-1:0]              take_gen_q;
  logic     [ AckGens-1:0][AckCntW-1:0] count_q;

  // ===========================================================================
  // Generation
  // ===========================================================================

  // The generation moves two cycles after lost_i, once the last answer that
  // the banks took before the loss has been stamped with the old one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_q <= 1'b0;
      gen_q     <= '0;
    end else begin
      advance_q <= lost_i;
      gen_q     <= gen_q + AckGenW'(advance_q);
    end
  end

  // The new value may still be held by the die from eight losses earlier.
  // Until every such handle is back, a COMP_ACK of this value is old and the
  // banks take no answer, so no new handle of it is given.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
      full_q  <= 1'b0;
    end else begin
      stale_q <= advance_q || (stale_q && count_q[gen_q] != '0);
      full_q  <= count_q[gen_q][AckCntW-1];
    end
  end

  assign gen_o  = gen_q;
  assign hold_o = stale_q || full_q;

  always_comb begin
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      keep_o[lane] = (take_gen_i[lane] == gen_q) && !stale_q;
    end
  end

  // ===========================================================================
  // Handles held by the die
  // ===========================================================================

  // Both sides are counted a cycle late, from registers. A COMP_ACK with no
  // handle given for it leaves its count at zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      give_count_q <= '0;
      give_gen_q   <= '0;
      take_q       <= '0;
      take_gen_q   <= '0;
    end else begin
      give_count_q <= 2'(give_i[0]) + 2'(give_i[1]);
      give_gen_q   <= gen_q;
      take_q       <= take_i;
      take_gen_q   <= take_gen_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned gen = 0; gen < AckGens; gen++) begin
        logic [AckCntW-1:0] held;
        logic [AckCntW-1:0] back;
        held = count_q[gen];
        back = '0;
        if (give_gen_q == ack_gen_t'(gen)) begin
          held = held + AckCntW'(give_count_q);
        end
        for (int unsigned lane = 0; lane < RspLanes; lane++) begin
          if (take_q[lane] && take_gen_q[lane] == ack_gen_t'(gen)) begin
            back = back + 1'b1;
          end
        end
        count_q[gen] <= (held > back) ? held - back : '0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT_INIT(ack_gen_bits, AckGenW >= 1 && NumStreams == 2)
  `THC_ASSERT(ack_no_give_stale, stale_q |-> give_i == '0, clk_i, rst_ni)
  for (genvar gen = 0; gen < AckGens; gen++) begin : g_check
    `THC_ASSERT(ack_count_room, count_q[gen] != '1, clk_i, rst_ni)
  end
  `THC_ASSERT_KNOWN(ack_control_known, {lost_i, give_i, take_i}, clk_i, rst_ni)

endmodule
