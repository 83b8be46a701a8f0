// =============================================================================
// thc_fab_port_tx.sv : one bridge-to-die channel, arbiter and credits
// =============================================================================

`include "thc_assert.svh"

module thc_fab_port_tx
  import thc_pkg::*;
#(
    parameter int unsigned Lanes   = 2,
    parameter int unsigned Width   = $bits(fab_msg_t),
    parameter int unsigned Sources = 3
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // trackers
    input  logic [Sources-1:0][Lanes-1:0]            src_valid_i,
    input  logic [Sources-1:0][Lanes-1:0][Width-1:0] src_i,
    output logic [Sources-1:0][Lanes-1:0]            src_ready_o,
    // die
    output logic [  Lanes-1:0]                       valid_o,
    output logic [  Lanes-1:0][Width-1:0]            msg_o,
    input  logic [   CrdW-1:0]                       crd_i,
    // status
    output logic [        7:0]                       credit_o,
    output logic                                     err_crd_ovf_o
);

  localparam int unsigned CrdCntW = 8;
  localparam int unsigned CrdMax = 255;
  localparam int unsigned SrcW = (Sources > 1) ? $clog2(Sources) : 1;
  localparam int unsigned SrcPad = 2 ** SrcW;
  localparam int unsigned SumW = $clog2(Sources * Lanes + 1);
  localparam int unsigned SentW = $clog2(Lanes + 1);

  logic [ SrcPad-1:0][  Lanes-1:0]            valid_pad;
  logic [ SrcPad-1:0][  Lanes-1:0][Width-1:0] msg_pad;
  logic [ SrcPad-1:0][  Lanes-1:0]            ready_pad;
  logic [CrdCntW-1:0]                         credit_q;
  logic [    Lanes:0][CrdCntW-1:0]            credit_next;
  logic [    Lanes:0]                         credit_over;
  logic [   SrcW-1:0]                         first_q;
  logic [   SumW-1:0]                         avail;
  logic [   SumW-1:0]                         sent;
  logic [ SrcPad-1:0][   SumW-1:0]            lane_count;
  logic [  Sources:0][   SumW-1:0]            offset;
  logic [Sources-1:0][   SrcW-1:0]            order;
  logic                                       err_crd_ovf_q;
  logic [  Lanes-1:0]                         valid_d;
  logic [  Lanes-1:0][  Width-1:0]            msg_d;
  logic [  Lanes-1:0]                         valid_q;
  logic [  Lanes-1:0][  Width-1:0]            msg_q;

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  // Sources take turns at the first place. Each fills the free output lanes
  // from its lane 0, so a source keeps its own order.
  assign avail = (credit_q < CrdCntW'(Lanes)) ? SumW'(credit_q) : SumW'(Lanes);

  // sources padded to a power of two so the rotating index stays in range
  always_comb begin
    valid_pad = '0;
    msg_pad   = '0;
    for (int unsigned src = 0; src < Sources; src++) begin
      valid_pad[src] = src_valid_i[src];
      msg_pad[src]   = src_i[src];
    end
  end

  // Each source's lanes are contiguous, so its place in the output is the sum
  // of the lane counts of the sources ahead of it. This keeps the grant logic
  // to one short add per source instead of a chain through every lane.
  always_comb begin
    logic [SumW-1:0] running;
    for (int unsigned src = 0; src < SrcPad; src++) begin
      lane_count[src] = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        lane_count[src] = lane_count[src] + SumW'(valid_pad[src][lane]);
      end
    end
    running = '0;
    for (int unsigned turn = 0; turn < Sources; turn++) begin
      order[turn]  = (32'(first_q) + turn >= Sources) ? SrcW'(32'(first_q) + turn - Sources)
                                                      : SrcW'(32'(first_q) + turn);
      offset[turn] = running;
      running = running + lane_count[order[turn]];
    end
    offset[Sources] = running;
    sent = (offset[Sources] < avail) ? offset[Sources] : avail;
  end

  // Ready is worked out for each possible first source at once and picked by
  // first_q, so a source sees only two short adds from the valids to ready.
  always_comb begin
    ready_pad = '0;
    for (int unsigned src = 0; src < Sources; src++) begin
      for (int unsigned first = 0; first < Sources; first++) begin
        int unsigned            distance;
        logic        [SumW-1:0] ahead;
        distance = (src >= first) ? src - first : src + Sources - first;
        ahead    = '0;
        for (int unsigned step = 0; step < Sources; step++) begin
          int unsigned other;
          other = (first + step >= Sources) ? first + step - Sources : first + step;
          if (step < distance) begin
            ahead = ahead + lane_count[other];
          end
        end
        if (32'(first_q) == first) begin
          for (int unsigned lane = 0; lane < Lanes; lane++) begin
            ready_pad[src][lane] = valid_pad[src][lane] && (ahead + SumW'(lane) < avail);
          end
        end
      end
    end
  end

  always_comb begin
    valid_d = '0;
    msg_d   = msg_q;
    for (int unsigned slot = 0; slot < Lanes; slot++) begin
      valid_d[slot] = SumW'(slot) < sent;
      for (int unsigned turn = 0; turn < Sources; turn++) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (offset[turn] + SumW'(lane) == SumW'(slot) && SumW'(lane) < lane_count[order[turn]]) begin
            msg_d[slot] = msg_pad[order[turn]][lane];
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned src = 0; src < Sources; src++) begin
      src_ready_o[src] = ready_pad[src];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
      if (sent != '0) begin
        first_q <= (first_q == SrcW'(Sources - 1)) ? '0 : first_q + 1'b1;
      end
    end
  end

  // payload needs no reset, valid_q guards it
  always_ff @(posedge clk_i) begin
    msg_q <= msg_d;
  end

  assign valid_o = valid_q;
  assign msg_o   = msg_q;

  // ===========================================================================
  // Credits held for the die
  // ===========================================================================

  // A return that would pass 255 saturates and is flagged. The count sent
  // comes late, so the outcome for each possible count is formed ahead.
  always_comb begin
    for (int unsigned count = 0; count <= Lanes; count++) begin
      logic [CrdCntW:0] sum;
      sum = (CrdCntW + 1)'(credit_q) - (CrdCntW + 1)'(count) + (CrdCntW + 1)'(crd_i);
      credit_over[count] = sum > (CrdCntW + 1)'(CrdMax);
      credit_next[count] = credit_over[count] ? CrdCntW'(CrdMax) : CrdCntW'(sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q      <= '0;
      err_crd_ovf_q <= 1'b0;
    end else begin
      credit_q      <= credit_next[sent[SentW-1:0]];
      err_crd_ovf_q <= credit_over[sent[SentW-1:0]];
    end
  end

  assign credit_o      = credit_q;
  assign err_crd_ovf_o = err_crd_ovf_q;

  `THC_ASSERT_INIT(tx_lanes_pow2, (Lanes & (Lanes - 1)) == 0)
  `THC_ASSERT(tx_sent_within_credit, CrdCntW'(sent) <= credit_q, clk_i, rst_ni)
  `THC_ASSERT(tx_lanes_contiguous, (valid_q & (valid_q + 1'b1)) == '0, clk_i, rst_ni)
  for (genvar src = 0; src < Sources; src++) begin : g_check
    `THC_ASSERT(tx_source_contiguous, (src_valid_i[src] & (src_valid_i[src] + 1'b1)) == '0, clk_i,
                rst_ni)
  end
  `THC_ASSERT_KNOWN(tx_valid_known, {src_valid_i, valid_q, crd_i}, clk_i, rst_ni)

endmodule
