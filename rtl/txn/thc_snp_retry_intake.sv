// =============================================================================
// thc_snp_retry_intake.sv : die snoops, ID allocation per stream
// =============================================================================

`include "thc_assert.svh"

// Each stream has its own input queue and allocates from its own two banks,
// so both streams can allocate an ID in the same cycle. The allocation takes
// the ID from its free list at once and writes the ID's state and records in
// the next cycle, the commit cycle, from registers.
module thc_snp_retry_intake
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
  import thc_snp_retry_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       live_i,
    input  logic                                       reject_i,
    input  epoch_t                                     epoch_i,
    // die snoops
    input  logic     [  SnpLanes-1:0]                  snp_valid_i,
    input  fab_msg_t [  SnpLanes-1:0]                  snp_i,
    output logic     [  SnpLanes-1:0]                  snp_ready_o,
    // free IDs and their state
    input  logic     [  SnpBanks-1:0]                  id_avail_i,
    input  logic     [  SnpBanks-1:0][SnpBankRowW-1:0] id_row_i,
    input  logic     [  SnpBanks-1:0][SnpBankRows-1:0] gen_i,
    input  logic     [  SnpBanks-1:0]                  retry_next_i,
    input  logic     [NumStreams-1:0]                  snp_room_i,
    input  logic                                       die_rsp_room_i,
    // allocation
    output logic     [  SnpBanks-1:0]                  bank_alloc_o,
    // one cycle later
    output logic     [  SnpBanks-1:0]                  commit_o,
    output logic     [  SnpBanks-1:0][SnpBankRowW-1:0] commit_row_o,
    output fab_msg_t [NumStreams-1:0]                  commit_head_o,
    output epoch_t                                     commit_epoch_o,
    output logic     [NumStreams-1:0]                  new_valid_o,
    output txn_msg_t [NumStreams-1:0]                  new_msg_o,
    output logic     [NumStreams-1:0]                  refuse_valid_o,
    output fab_msg_t [NumStreams-1:0]                  refuse_msg_o
);

  localparam int unsigned InCntW = $clog2(DieSnpInDepth + 1);

  logic     [  SnpLanes-1:0]                  lane_stream;
  logic     [NumStreams-1:0][   SnpLanes-1:0] in_push;
  logic     [NumStreams-1:0][     InCntW-1:0] in_count;
  logic     [NumStreams-1:0]                  in_head_valid;
  fab_msg_t [NumStreams-1:0]                  in_head;
  logic     [NumStreams-1:0]                  in_half;
  logic     [NumStreams-1:0]                  in_alloc;
  logic     [NumStreams-1:0]                  in_refuse;

  logic     [NumStreams-1:0]                  alloc_q;
  logic     [NumStreams-1:0]                  refuse_q;
  logic     [NumStreams-1:0]                  alloc_half_q;
  logic     [NumStreams-1:0][SnpBankRowW-1:0] alloc_row_q;
  logic     [NumStreams-1:0]                  in_gen_q;
  fab_msg_t [NumStreams-1:0]                  in_msg_q;
  epoch_t                                     in_epoch_q;

  // ===========================================================================
  // Input queues
  // ===========================================================================

  // Ready needs room in both queues, because it must not look at the line.
  always_comb begin
    for (int unsigned lane = 0; lane < SnpLanes; lane++) begin
      snp_ready_o[lane] = live_i;
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (32'(in_count[stream]) + lane >= DieSnpInDepth) begin
          snp_ready_o[lane] = 1'b0;
        end
      end
      lane_stream[lane] = ^snp_i[lane].addr;
    end
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned lane = 0; lane < SnpLanes; lane++) begin
        in_push[stream][lane] = snp_valid_i[lane] && snp_ready_o[lane] &&
                                lane_stream[lane] == 1'(stream);
      end
    end
  end

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_in
    // a snoop into an empty queue can take its ID in its push cycle
    thc_in_trk_b2d #(
        .Depth  (DieSnpInDepth),
        .Width  ($bits(fab_msg_t)),
        .InLanes(SnpLanes),
        .Lanes  (1),
        .Through(1'b1)
    ) u_snp_in (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (in_push[stream]),
        .push_data_i(snp_i),
        .valid_o    (in_head_valid[stream]),
        .data_o     (in_head[stream]),
        .ready_i    (in_alloc[stream] || in_refuse[stream]),
        .count_o    (in_count[stream])
    );
  end

  // ===========================================================================
  // Allocation
  // ===========================================================================

  // A stream allocates in its even bank unless that bank is empty or its
  // sweep record is rewritten by a retry in the commit cycle, and else in its
  // odd bank.
  always_comb begin
    bank_alloc_o = '0;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      logic [SnpBankW-1:0] bank;
      in_half[stream] = !(id_avail_i[2*stream] && !retry_next_i[2*stream]);
      bank = {1'(stream), in_half[stream]};
      in_alloc[stream] = in_head_valid[stream] && !reject_i && id_avail_i[bank] &&
                         !retry_next_i[bank] && snp_room_i[stream];
      in_refuse[stream] = in_head_valid[stream] && reject_i && die_rsp_room_i;
      if (in_alloc[stream]) begin
        bank_alloc_o[bank] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q  <= '0;
      refuse_q <= '0;
    end else begin
      alloc_q  <= in_alloc;
      refuse_q <= in_refuse;
    end
  end

  always_ff @(posedge clk_i) begin
    in_epoch_q <= epoch_i;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      logic [SnpBankW-1:0] bank;
      bank = {1'(stream), in_half[stream]};
      alloc_half_q[stream] <= in_half[stream];
      alloc_row_q[stream]  <= id_row_i[bank];
      in_gen_q[stream]     <= !gen_i[bank][id_row_i[bank]];
      in_msg_q[stream]     <= in_head[stream];
    end
  end

  // ===========================================================================
  // Commit cycle
  // ===========================================================================

  always_comb begin
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      commit_o[bank]     = alloc_q[bank/2] && alloc_half_q[bank/2] == 1'(bank % 2);
      commit_row_o[bank] = alloc_row_q[bank/2];
    end
  end

  assign commit_head_o  = in_msg_q;
  assign commit_epoch_o = in_epoch_q;

  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      logic [SnpBankW-1:0] bank;
      bank = {1'(stream), alloc_half_q[stream]};
      new_valid_o[stream] = alloc_q[stream];
      new_msg_o[stream] = '0;
      new_msg_o[stream].mtype = in_msg_q[stream].op == FOP_SNP_INV ? MSG_SNP_INV : MSG_SNP_SHARED;
      new_msg_o[stream].body.id_a = IdW'(snp_id(bank, alloc_row_q[stream]));
      new_msg_o[stream].body.gen = in_gen_q[stream];
      new_msg_o[stream].body.epoch = in_epoch_q;
      new_msg_o[stream].body.addr = in_msg_q[stream].addr;

      // snoop refused at once
      refuse_valid_o[stream] = refuse_q[stream];
      refuse_msg_o[stream] = '0;
      refuse_msg_o[stream].op = FOP_ERR;
      refuse_msg_o[stream].addr = in_msg_q[stream].addr;
      refuse_msg_o[stream].tag = in_msg_q[stream].tag;
      refuse_msg_o[stream].state = ST_I;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `THC_ASSERT(snp_intake_one_alloc_per_stream,
              !(bank_alloc_o[0] && bank_alloc_o[1]) && !(bank_alloc_o[2] && bank_alloc_o[3]),
              clk_i, rst_ni)
  `THC_ASSERT(snp_intake_head_stream, in_alloc[0] |-> !(^in_head[0].addr), clk_i, rst_ni)
  `THC_ASSERT(snp_intake_head_stream_1, in_alloc[1] |-> ^in_head[1].addr, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(snp_intake_valid_known, {snp_valid_i, reject_i}, clk_i, rst_ni)

endmodule
