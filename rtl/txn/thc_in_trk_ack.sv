// =============================================================================
// thc_in_trk_ack.sv : acknowledgement table slice of the home tags
// =============================================================================

`include "thc_assert.svh"

// Entry k of a half is {row, bank}. The home tags reach each bank RAM through
// an own queue, so three completions in one cycle never meet in one write
// port. An entry is owed from the cycle its record is written.
module thc_in_trk_ack
  import thc_pkg::*;
  import thc_in_trk_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // reservation by a new read
    output logic     [NumBanks-1:0]                         reserve_avail_o,
    output logic     [NumBanks-1:0][       HalfAckRowW-1:0] reserve_row_o,
    input  logic     [NumBanks-1:0]                         reserve_i,
    // completion sent, home tag to store
    input  logic     [AnsLanes-1:0]                         own_i,
    input  logic     [AnsLanes-1:0]                         own_bank_i,
    input  ack_own_t [AnsLanes-1:0]                         own_rec_i,
    output logic     [NumBanks-1:0][$clog2(OwnDepth+1)-1:0] own_count_o,
    // reservation given back without a completion
    input  logic     [AnsLanes-1:0]                         release_i,
    input  logic     [AnsLanes-1:0]                         release_bank_i,
    input  logic     [AnsLanes-1:0][       HalfAckRowW-1:0] release_row_i,
    // COMP_ACK from the peer
    input  logic     [NumBanks-1:0]                         ack_i,
    input  logic     [NumBanks-1:0][       HalfAckRowW-1:0] ack_row_i,
    output logic     [NumBanks-1:0]                         ack_unknown_o,
    // peer-lost walk
    input  logic                                            walk_start_i,
    input  logic                                            walk_room_i,
    output logic                                            walking_o,
    // COMP_ACK to the home, one cycle after the lookup
    output logic     [NumBanks-1:0]                         out_valid_o,
    output ack_rec_t [NumBanks-1:0]                         out_rec_o,
    // status
    output logic                                            empty_o
);

  localparam int unsigned OwnCntW = $clog2(OwnDepth + 1);

  ack_state_e [   NumBanks-1:0][HalfAckRows-1:0] state_q;
  logic       [   NumBanks-1:0][HalfAckRows-1:0] free_mask;
  logic       [   NumBanks-1:0]                  bank_empty;
  logic       [   NumBanks-1:0]                  read;
  logic       [   NumBanks-1:0][HalfAckRowW-1:0] read_row;
  logic       [   NumBanks-1:0]                  hit;
  logic       [   NumBanks-1:0]                  out_q;
  logic                                          walking_q;
  logic       [HalfAckRowW-1:0]                  walk_row_q;
  logic                                          walk_step;
  logic       [   NumBanks-1:0]                  own_write;
  ack_own_t   [   NumBanks-1:0]                  own_head;
  logic       [   NumBanks-1:0][    OwnCntW-1:0] own_count;

  // ===========================================================================
  // Own queues
  // ===========================================================================

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_own
    logic [AnsLanes-1:0] push;

    always_comb begin
      for (int unsigned lane = 0; lane < AnsLanes; lane++) begin
        push[lane] = own_i[lane] && own_bank_i[lane] == 1'(bank);
      end
    end

    thc_in_trk_queue #(
        .Depth   (OwnDepth),
        .Width   ($bits(ack_own_t)),
        .InLanes (AnsLanes),
        .OutLanes(1)
    ) u_own (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_i      (push),
        .push_data_i (own_rec_i),
        .head_valid_o(own_write[bank]),
        .head_o      (own_head[bank]),
        .pop_i       (own_write[bank]),
        .count_o     (own_count[bank])
    );

    `THC_ASSERT(ack_own_fits, 32'(own_count[bank]) + $countones(push) <= OwnDepth, clk_i, rst_ni)
  end

  assign own_count_o = own_count;

  // ===========================================================================
  // Lookup by COMP_ACK or by the walk
  // ===========================================================================

  // The walk starts once the own queues have written every record.
  assign walk_step   = walking_q && walk_room_i && own_write == '0;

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
    end
    for (int unsigned lane = 0; lane < AnsLanes; lane++) begin
      if (release_i[lane]) begin
        free_mask[release_bank_i[lane]][release_row_i[lane]] = 1'b1;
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
        if (own_write[bank]) begin
          state_q[bank][own_head[bank].row] <= ACK_OWED;
        end
        for (int unsigned row = 0; row < HalfAckRows; row++) begin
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
      if (walk_row_q == HalfAckRowW'(HalfAckRows - 1)) begin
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
        .Entries(HalfAckRows)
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
        .Depth(HalfAckRows),
        .Width($bits(ack_rec_t))
    ) u_tags (
        .clk_i  (clk_i),
        .we_i   (own_write[bank]),
        .waddr_i(own_head[bank].row),
        .wdata_i(ack_rec_t'{addr: own_head[bank].addr, tag: own_head[bank].tag}),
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
  assign empty_o     = &bank_empty && own_write == '0;

  // ===========================================================================
  // Checks
  // ===========================================================================

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_check
    `THC_ASSERT(ack_reserve_free,
                reserve_i[bank] |-> state_q[bank][reserve_row_o[bank]] == ACK_FREE, clk_i, rst_ni)
    `THC_ASSERT(ack_own_reserved,
                own_write[bank] |-> state_q[bank][own_head[bank].row] == ACK_RESERVED, clk_i,
                rst_ni)
    `THC_ASSERT(ack_no_lookup_in_walk, walking_q |-> !ack_i[bank], clk_i, rst_ni)
  end

  for (genvar lane = 0; lane < AnsLanes; lane++) begin : g_check_lane
    `THC_ASSERT(
        ack_release_reserved,
        release_i[lane] |-> state_q[release_bank_i[lane]][release_row_i[lane]] == ACK_RESERVED,
        clk_i, rst_ni)
  end

endmodule
