// =============================================================================
// thc_in_trk_ack.sv : acknowledgement table of the home tags
// =============================================================================

`include "thc_assert.svh"

// Entry k is {row, bank}. Every port is per bank, so each bank RAM sees at
// most one write and one read a cycle.
module thc_in_trk_ack
  import thc_pkg::*;
  import thc_in_trk_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // reservation by a new read
    output logic     [NumBanks-1:0]              reserve_avail_o,
    output logic     [NumBanks-1:0][AckRowW-1:0] reserve_row_o,
    input  logic     [NumBanks-1:0]              reserve_i,
    // completion sent, home tag stored
    input  logic     [NumBanks-1:0]              own_i,
    input  logic     [NumBanks-1:0][AckRowW-1:0] own_row_i,
    input  ack_rec_t [NumBanks-1:0]              own_rec_i,
    // reservation given back without a completion
    input  logic     [NumBanks-1:0]              release_i,
    input  logic     [NumBanks-1:0][AckRowW-1:0] release_row_i,
    // COMP_ACK from the peer
    input  logic     [NumBanks-1:0]              ack_i,
    input  logic     [NumBanks-1:0][AckRowW-1:0] ack_row_i,
    output logic     [NumBanks-1:0]              ack_unknown_o,
    // peer-lost walk
    input  logic                                 walk_start_i,
    input  logic                                 walk_room_i,
    output logic                                 walking_o,
    // COMP_ACK to the home, one cycle after the lookup
    output logic     [NumBanks-1:0]              out_valid_o,
    output ack_rec_t [NumBanks-1:0]              out_rec_o,
    // status
    output logic                                 empty_o
);

  ack_state_e [NumBanks-1:0][AckRows-1:0] state_q;
  logic       [NumBanks-1:0][AckRows-1:0] free_mask;
  logic       [NumBanks-1:0]              bank_empty;
  logic       [NumBanks-1:0]              read;
  logic       [NumBanks-1:0][AckRowW-1:0] read_row;
  logic       [NumBanks-1:0]              hit;
  logic       [NumBanks-1:0]              out_q;
  logic                                   walking_q;
  logic       [ AckRowW-1:0]              walk_row_q;
  logic                                   walk_step;

  // ===========================================================================
  // Lookup by COMP_ACK or by the walk
  // ===========================================================================

  assign walk_step = walking_q && walk_room_i;

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      read[bank]          = walk_step || ack_i[bank];
      read_row[bank]      = walking_q ? walk_row_q : ack_row_i[bank];
      hit[bank]           = read[bank] && state_q[bank][read_row[bank]] == ACK_OWED;
      ack_unknown_o[bank] = ack_i[bank] && !walking_q && !hit[bank];
    end
  end

  // ===========================================================================
  // Entry state
  // ===========================================================================

  always_comb begin
    free_mask = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (hit[bank]) begin
        free_mask[bank][read_row[bank]] = 1'b1;
      end
      if (release_i[bank]) begin
        free_mask[bank][release_row_i[bank]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: '{default: ACK_FREE}};
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (reserve_i[bank]) begin
          state_q[bank][reserve_row_o[bank]] <= ACK_RESERVED;
        end
        if (own_i[bank]) begin
          state_q[bank][own_row_i[bank]] <= ACK_OWED;
        end
        for (int unsigned row = 0; row < AckRows; row++) begin
          if (free_mask[bank][row]) begin
            state_q[bank][row] <= ACK_FREE;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Walk
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q  <= 1'b0;
      walk_row_q <= '0;
    end else if (walk_start_i) begin
      walking_q  <= 1'b1;
      walk_row_q <= '0;
    end else if (walk_step) begin
      walk_row_q <= walk_row_q + 1'b1;
      if (walk_row_q == AckRowW'(AckRows - 1)) begin
        walking_q <= 1'b0;
      end
    end
  end

  assign walking_o = walking_q;

  // ===========================================================================
  // Banks
  // ===========================================================================

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    thc_in_trk_free #(
        .Entries(AckRows)
    ) u_free (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(1'b0),
        .avail_o(reserve_avail_o[bank]),
        .index_o(reserve_row_o[bank]),
        .take_i (reserve_i[bank]),
        .free_i (free_mask[bank]),
        .empty_o(bank_empty[bank])
    );

    thc_ram_1r1w #(
        .Depth(AckRows),
        .Width($bits(ack_rec_t))
    ) u_tags (
        .clk_i  (clk_i),
        .we_i   (own_i[bank]),
        .waddr_i(own_row_i[bank]),
        .wdata_i(own_rec_i[bank]),
        .re_i   (hit[bank]),
        .raddr_i(read_row[bank]),
        .rdata_o(out_rec_o[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      out_q <= hit;
    end
  end

  assign out_valid_o = out_q;
  assign empty_o     = &bank_empty;

  // ===========================================================================
  // Checks
  // ===========================================================================

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_check
    `THC_ASSERT(ack_reserve_free,
                reserve_i[bank] |-> state_q[bank][reserve_row_o[bank]] == ACK_FREE, clk_i, rst_ni)
    `THC_ASSERT(ack_own_reserved, own_i[bank] |-> state_q[bank][own_row_i[bank]] == ACK_RESERVED,
                clk_i, rst_ni)
    `THC_ASSERT(ack_release_reserved,
                release_i[bank] |-> state_q[bank][release_row_i[bank]] == ACK_RESERVED, clk_i,
                rst_ni)
    `THC_ASSERT(ack_no_lookup_in_walk, walking_q |-> !ack_i[bank], clk_i, rst_ni)
  end

endmodule
