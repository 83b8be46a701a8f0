// =============================================================================
// thc_snp_retry_out.sv : snp_retry queues toward pack and the homes
// =============================================================================

`include "thc_assert.svh"

module thc_snp_retry_out
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
  import thc_snp_retry_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     flush_i,
    input  logic                                     cleanup_i,
    output logic                                     link_empty_o,
    // snoops to the peer
    input  logic       [NumStreams-1:0]              new_valid_i,
    input  txn_msg_t   [NumStreams-1:0]              new_msg_i,
    input  logic       [NumStreams-1:0]              retry_valid_i,
    input  txn_msg_t   [NumStreams-1:0]              retry_msg_i,
    // answers in their check cycle
    input  logic       [           1:0]              held_i,
    input  txn_msg_t   [           1:0]              held_msg_i,
    input  line_data_t                               held_line_i,
    input  logic       [           1:0]              accept_i,
    // SNP_ACK of a data answer accepted a cycle earlier
    input  logic                                     ack_i,
    input  txn_msg_t                                 ack_msg_i,
    input  logic                                     ack_stream_i,
    // refusals and walk closures
    input  logic       [NumStreams-1:0]              refuse_valid_i,
    input  fab_msg_t   [NumStreams-1:0]              refuse_msg_i,
    input  logic       [  SnpBanks-1:0]              walk_i,
    input  home_rec_t  [  SnpBanks-1:0]              home_i,
    // room for the next cycle
    output logic       [NumStreams-1:0]              snp_room_o,
    output logic                                     die_rsp_room_o,
    output logic                                     die_dat_room_o,
    // link, to pack
    output logic       [NumStreams-1:0][TxLanes-1:0] pack_snp_valid_o,
    output txn_msg_t   [NumStreams-1:0][TxLanes-1:0] pack_snp_o,
    input  logic       [NumStreams-1:0]              pack_snp_ready_i,
    output logic       [NumStreams-1:0][TxLanes-1:0] pack_rsp_valid_o,
    output txn_msg_t   [NumStreams-1:0][TxLanes-1:0] pack_rsp_o,
    input  logic       [NumStreams-1:0]              pack_rsp_ready_i,
    // die answers, to fab_port
    output logic       [  RspLanes-1:0]              b2d_rsp_valid_o,
    output fab_msg_t   [  RspLanes-1:0]              b2d_rsp_o,
    input  logic       [  RspLanes-1:0]              b2d_rsp_ready_i,
    output logic       [  DatLanes-1:0]              b2d_dat_valid_o,
    output fab_dat_t   [  DatLanes-1:0]              b2d_dat_o,
    input  logic       [  DatLanes-1:0]              b2d_dat_ready_i
);

  logic     [              NumStreams-1:0][SnpOutCntW-1:0] snp_count;
  logic     [              NumStreams-1:0][AckOutCntW-1:0] ack_count;
  logic     [              NumStreams-1:0][   SnpPush-1:0] snp_push;
  txn_msg_t [              NumStreams-1:0][   SnpPush-1:0] snp_msg;
  logic     [              NumStreams-1:0]                 ack_push;
  txn_msg_t                                                ack_msg;
  logic     [              DieRspPush-1:0]                 die_rsp_push;
  fab_msg_t [              DieRspPush-1:0]                 die_rsp_msg;
  logic     [$clog2(DieRspOutDepth+1)-1:0]                 die_rsp_count;
  logic     [$clog2(DieDatOutDepth+1)-1:0]                 die_dat_count;
  fab_dat_t                                                die_dat_msg;
  logic     [                SnpBankW-1:0]                 rsp_bank;
  logic     [                SnpBankW-1:0]                 dat_bank;

  // ===========================================================================
  // Snoops and SNP_ACK to the peer
  // ===========================================================================

  // new snoops from stage 1 of the intake, retries from the cycle after the
  // fire
  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      snp_msg[stream][0] = new_msg_i[stream];
      snp_msg[stream][1] = retry_msg_i[stream];
      snp_push[stream][0] = new_valid_i[stream] && !cleanup_i && !flush_i;
      snp_push[stream][1] = retry_valid_i[stream] && !cleanup_i && !flush_i;
      snp_room_o[stream] =
          room_for(32'(snp_count[stream]), $countones(snp_push[stream]), SnpOutDepth, SnpPush);
    end
  end

  // SNP_ACK for a data answer
  always_comb begin
    ack_msg = ack_msg_i;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      ack_push[stream] = ack_i && ack_stream_i == 1'(stream) && !cleanup_i && !flush_i;
    end
  end

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_link
    logic [TxLanes-1:0] snp_valid;
    logic [TxLanes-1:0] ack_valid;

    // a new snoop into an empty queue goes to pack in its push cycle
    thc_in_trk_b2d #(
        .Depth  (SnpOutDepth),
        .Width  ($bits(txn_msg_t)),
        .InLanes(SnpPush),
        .Lanes  (TxLanes),
        .Through(1'b1)
    ) u_snp_out (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .push_i     (snp_push[stream]),
        .push_data_i(snp_msg[stream]),
        .valid_o    (snp_valid),
        .data_o     (pack_snp_o[stream]),
        .ready_i    ({TxLanes{pack_snp_ready_i[stream]}}),
        .count_o    (snp_count[stream])
    );

    thc_in_trk_queue #(
        .Depth   (AckOutDepth),
        .Width   ($bits(txn_msg_t)),
        .InLanes (1),
        .OutLanes(TxLanes)
    ) u_ack_out (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (flush_i),
        .push_i      (ack_push[stream]),
        .push_data_i (ack_msg),
        .head_valid_o(ack_valid),
        .head_o      (pack_rsp_o[stream]),
        .pop_i       (pack_rsp_ready_i[stream] ? 2'($countones(ack_valid)) : 2'd0),
        .count_o     (ack_count[stream])
    );

    assign pack_snp_valid_o[stream] = snp_valid;
    assign pack_rsp_valid_o[stream] = ack_valid;
  end

  assign link_empty_o = snp_count == '0 && ack_count == '0;

  // ===========================================================================
  // Answers to the homes
  // ===========================================================================

  // The home record of an answer was read in its take cycle, and an accepted
  // answer is queued in its check cycle.
  assign dat_bank = snp_bank(held_msg_i[0].body.id_a[SnpIdW-1:0]);
  assign rsp_bank = snp_bank(held_msg_i[1].body.id_a[SnpIdW-1:0]);

  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      die_rsp_push[stream] = refuse_valid_i[stream];
      die_rsp_msg[stream]  = refuse_msg_i[stream];
    end

    // open snoop closed by the walk
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      die_rsp_push[NumStreams+bank]      = walk_i[bank];
      die_rsp_msg[NumStreams+bank]       = '0;
      die_rsp_msg[NumStreams+bank].op    = FOP_ERR;
      die_rsp_msg[NumStreams+bank].addr  = home_i[bank].addr;
      die_rsp_msg[NumStreams+bank].tag   = home_i[bank].tag;
      die_rsp_msg[NumStreams+bank].state = ST_I;
    end

    die_rsp_push[DieRspPush-1]      = accept_i[1];
    die_rsp_msg[DieRspPush-1]       = '0;
    die_rsp_msg[DieRspPush-1].op    = FOP_SNP_RSP;
    die_rsp_msg[DieRspPush-1].addr  = held_msg_i[1].body.addr;
    die_rsp_msg[DieRspPush-1].tag   = home_i[rsp_bank].tag;
    die_rsp_msg[DieRspPush-1].state = held_msg_i[1].body.state;
  end

  always_comb begin
    die_dat_msg           = '0;
    die_dat_msg.hdr.op    = FOP_SNP_DATA;
    die_dat_msg.hdr.addr  = held_msg_i[0].body.addr;
    die_dat_msg.hdr.tag   = home_i[dat_bank].tag;
    die_dat_msg.hdr.state = held_msg_i[0].body.state;
    die_dat_msg.data      = held_line_i;
  end

  // A held answer counts whether or not it is accepted, which keeps the room
  // off the accept.
  always_comb begin
    int unsigned pushes;
    pushes = 32'(held_i[1]);
    for (int unsigned lane = 0; lane < DieRspPush - 1; lane++) begin
      pushes += 32'(die_rsp_push[lane]);
    end
    die_rsp_room_o = room_for(32'(die_rsp_count), pushes, DieRspOutDepth, DieRspPush);
  end

  assign die_dat_room_o = room_for(32'(die_dat_count), 32'(held_i[0]), DieDatOutDepth, 1);

  thc_in_trk_b2d #(
      .Depth  (DieRspOutDepth),
      .Width  ($bits(fab_msg_t)),
      .InLanes(DieRspPush),
      .Lanes  (RspLanes),
      .Through(1'b1)
  ) u_b2d_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (die_rsp_push),
      .push_data_i(die_rsp_msg),
      .valid_o    (b2d_rsp_valid_o),
      .data_o     (b2d_rsp_o),
      .ready_i    (b2d_rsp_ready_i),
      .count_o    (die_rsp_count)
  );

  thc_in_trk_b2d #(
      .Depth  (DieDatOutDepth),
      .Width  ($bits(fab_dat_t)),
      .InLanes(1),
      .Lanes  (DatLanes),
      .Through(1'b1)
  ) u_b2d_dat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (accept_i[0]),
      .push_data_i(die_dat_msg),
      .valid_o    (b2d_dat_valid_o),
      .data_o     (b2d_dat_o),
      .ready_i    (b2d_dat_ready_i),
      .count_o    (die_dat_count)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_check
    `THC_ASSERT(snp_out_snp_fits, 32'(snp_count[stream]) + $countones(snp_push[stream]
                ) <= SnpOutDepth, clk_i, rst_ni)
    `THC_ASSERT(snp_out_no_push_in_cleanup,
                flush_i || cleanup_i |-> snp_push[stream] == '0 && !ack_push[stream], clk_i, rst_ni)
    `THC_ASSERT(snp_out_flush_empties,
                flush_i |=> snp_count[stream] == '0 && ack_count[stream] == '0, clk_i, rst_ni)
    `THC_ASSERT(snp_out_ack_fits, 32'(ack_count[stream]) + 32'(ack_push[stream]) <= AckOutDepth,
                clk_i, rst_ni)
  end
  `THC_ASSERT(snp_out_rsp_fits, 32'(die_rsp_count) + $countones(die_rsp_push) <= DieRspOutDepth,
              clk_i, rst_ni)
  `THC_ASSERT(snp_out_dat_fits, 32'(die_dat_count) + 32'(accept_i[0]) <= DieDatOutDepth, clk_i,
              rst_ni)
  `THC_ASSERT(snp_out_accept_held, (accept_i & ~held_i) == '0, clk_i, rst_ni)

endmodule
