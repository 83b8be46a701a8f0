// =============================================================================
// thc_in_trk.sv : proxy for the peer's requests and snoops
// =============================================================================

`include "thc_assert.svh"

module thc_in_trk
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // route and peer lost
    input  epoch_t                                   epoch_i,
    input  logic                                     peer_lost_i,
    output logic                                     cleanup_o,
    output logic                                     old_open_o,
    output logic       [       InIdW:0]              old_count_o,
    // link, from unpack
    input  logic       [NumStreams-1:0][RxLanes-1:0] unpack_req_valid_i,
    input  txn_msg_t   [NumStreams-1:0][RxLanes-1:0] unpack_req_i,
    output logic       [NumStreams-1:0][RxLanes-1:0] unpack_req_ready_o,
    input  logic       [NumStreams-1:0][RxLanes-1:0] unpack_snp_valid_i,
    input  txn_msg_t   [NumStreams-1:0][RxLanes-1:0] unpack_snp_i,
    output logic       [NumStreams-1:0][RxLanes-1:0] unpack_snp_ready_o,
    input  logic       [NumStreams-1:0][RxLanes-1:0] unpack_rsp_valid_i,
    input  txn_msg_t   [NumStreams-1:0][RxLanes-1:0] unpack_rsp_i,
    output logic       [NumStreams-1:0][RxLanes-1:0] unpack_rsp_ready_o,
    input  logic       [NumStreams-1:0]              unpack_wdat_valid_i,
    input  txn_dat_t   [NumStreams-1:0]              unpack_wdat_i,
    output logic       [NumStreams-1:0]              unpack_wdat_ready_o,
    // link, to pack
    output logic       [NumStreams-1:0][TxLanes-1:0] pack_rsp_valid_o,
    output txn_msg_t   [NumStreams-1:0][TxLanes-1:0] pack_rsp_o,
    input  logic       [NumStreams-1:0]              pack_rsp_ready_i,
    output logic       [NumStreams-1:0][TxLanes-1:0] pack_rdat_valid_o,
    output txn_dat_t   [NumStreams-1:0][TxLanes-1:0] pack_rdat_o,
    input  logic       [NumStreams-1:0]              pack_rdat_ready_i,
    // die, from fab_port
    input  logic       [  RspLanes-1:0]              rsp_valid_i,
    input  fab_msg_t   [  RspLanes-1:0]              rsp_i,
    output logic       [  RspLanes-1:0]              rsp_ready_o,
    input  logic       [  DatLanes-1:0]              dat_valid_i,
    input  fab_dat_t   [  DatLanes-1:0]              dat_i,
    output logic       [  DatLanes-1:0]              dat_ready_o,
    // die, to fab_port
    output logic       [  ReqLanes-1:0]              b2d_req_valid_o,
    output fab_msg_t   [  ReqLanes-1:0]              b2d_req_o,
    input  logic       [  ReqLanes-1:0]              b2d_req_ready_i,
    output logic       [  SnpLanes-1:0]              b2d_snp_valid_o,
    output fab_msg_t   [  SnpLanes-1:0]              b2d_snp_o,
    input  logic       [  SnpLanes-1:0]              b2d_snp_ready_i,
    output logic       [  RspLanes-1:0]              b2d_rsp_valid_o,
    output fab_msg_t   [  RspLanes-1:0]              b2d_rsp_o,
    input  logic       [  RspLanes-1:0]              b2d_rsp_ready_i,
    output logic       [  DatLanes-1:0]              b2d_dat_valid_o,
    output fab_dat_t   [  DatLanes-1:0]              b2d_dat_o,
    input  logic       [  DatLanes-1:0]              b2d_dat_ready_i,
    // retained lines in snp_retry
    input  logic       [  NumBanks-1:0]              keep_avail_i,
    input  logic       [  NumBanks-1:0][  KeepW-1:0] keep_line_i,
    output logic       [  NumBanks-1:0]              keep_take_o,
    output logic                                     keep_write_o,
    output logic       [     KeepW-1:0]              keep_write_line_o,
    output keep_line_t                               keep_write_data_o,
    output logic                                     keep_read_o,
    output logic       [     KeepW-1:0]              keep_read_line_o,
    input  keep_line_t                               keep_read_data_i,
    output logic                                     keep_release_o,
    output logic       [     KeepW-1:0]              keep_release_line_o,
    output logic                                     keep_flush_o,
    // errors
    output logic                                     err_dup_req_o,
    output err_info_t                                err_dup_info_o,
    output logic                                     err_unknown_id_o,
    output err_info_t                                err_unknown_info_o
);

  localparam int unsigned LinkRspPush = 4;
  localparam int unsigned LinkDatPush = 2;
  localparam int unsigned DieRspPush = 4;
  localparam int unsigned LinkRspCntW = $clog2(LinkMsgOutDepth + 1);
  localparam int unsigned LinkDatCntW = $clog2(LinkDatOutDepth + 1);

  // peer lost
  logic                                      live_q;
  logic                                      peer_lost_q;
  logic                                      cleanup_q;
  logic                                      cleanup_start;
  logic                                      cleanup;
  logic                                      walking;
  logic                                      req_empty;
  logic                                      snp_empty;
  logic                                      ack_empty;
  logic        [                        2:0] drain_q;

  // die inputs
  logic        [               RspLanes-1:0] rsp_push;
  logic        [                        1:0] rsp_head_valid;
  fab_msg_t    [                        1:0] rsp_head;
  logic        [$clog2(DieRspInDepth+1)-1:0] rsp_count;
  logic        [               DatLanes-1:0] dat_push;
  logic        [                        1:0] dat_head_valid;
  fab_dat_t    [                        1:0] dat_head;
  logic        [$clog2(DieDatInDepth+1)-1:0] dat_count;
  logic                                      take_dat_q;
  logic                                      take_dat;
  logic        [                        1:0] lane_valid;
  fab_dat_t    [                        1:0] lane_msg;
  logic        [                        1:0] lane_issue;
  logic        [                        1:0] lane_snoop;
  logic        [                        1:0] die_room;
  logic                                      lane1_other;
  logic        [                        1:0] rsp_pop;
  logic        [                        1:0] dat_pop;
  logic        [                        1:0] lane_valid_q;
  fab_dat_t    [                        1:0] lane_msg_q;
  logic        [                        1:0] lane_snoop_q;
  int unsigned                               lanes_held;

  // link request and snoop inputs
  localparam int unsigned LinkInDepth = 4;
  localparam int unsigned LinkInCntW = $clog2(LinkInDepth + 1);
  logic      [              NumStreams-1:0][    RxLanes-1:0] req_head_valid;
  txn_msg_t  [              NumStreams-1:0][    RxLanes-1:0] req_head;
  logic      [              NumStreams-1:0][    RxLanes-1:0] req_take;
  logic      [              NumStreams-1:0][ LinkInCntW-1:0] req_in_count;
  logic      [              NumStreams-1:0][    RxLanes-1:0] snp_head_valid;
  txn_msg_t  [              NumStreams-1:0][    RxLanes-1:0] snp_head;
  logic      [              NumStreams-1:0][    RxLanes-1:0] snp_take;
  logic      [              NumStreams-1:0][ LinkInCntW-1:0] snp_in_count;
  logic      [              NumStreams-1:0][    RxLanes-1:0] ack_head_valid;
  txn_msg_t  [              NumStreams-1:0][    RxLanes-1:0] ack_head;
  logic      [              NumStreams-1:0][    RxLanes-1:0] ack_take;
  logic      [              NumStreams-1:0][ LinkInCntW-1:0] ack_in_count;

  // link responses
  logic                                                      rsp_pick_q;
  logic                                                      rsp_pick;
  logic      [                 RxLanes-1:0]                  link_take;
  logic                                                      ack_first;
  logic      [                NumBanks-1:0]                  ack_go;
  logic      [                NumBanks-1:0][    AckRowW-1:0] ack_row;
  logic                                                      snp_ack_valid;
  txn_msg_t                                                  snp_ack_msg;
  logic      [                NumBanks-1:0]                  ack_unknown;
  logic                                                      link_bad;
  err_info_t                                                 link_bad_info;
  logic      [                NumBanks-1:0]                  ack_go_q;
  logic      [                NumBanks-1:0][    AckRowW-1:0] ack_row_q;
  logic                                                      snp_ack_valid_q;
  txn_msg_t                                                  snp_ack_msg_q;
  logic                                                      link_bad_q;
  err_info_t                                                 link_bad_info_q;

  // acknowledgement table
  logic      [                NumBanks-1:0]                  ack_avail;
  logic      [                NumBanks-1:0][    AckRowW-1:0] ack_reserve_row;
  logic      [                NumBanks-1:0]                  ack_reserve;
  logic      [                NumBanks-1:0]                  ack_own;
  logic      [                NumBanks-1:0][    AckRowW-1:0] ack_own_row;
  ack_rec_t  [                NumBanks-1:0]                  ack_own_rec;
  logic      [                NumBanks-1:0]                  ack_release;
  logic      [                NumBanks-1:0][    AckRowW-1:0] ack_release_row;
  logic      [                NumBanks-1:0]                  ack_out_valid;
  ack_rec_t  [                NumBanks-1:0]                  ack_out_rec;

  // pushes
  logic      [                         2:0]                  req_die_req_push;
  fab_msg_t  [                         2:0]                  req_die_req;
  logic                                                      req_die_dat_push;
  fab_dat_t                                                  req_die_dat;
  logic      [                NumBanks-1:0]                  req_die_ack_push;
  fab_msg_t  [                NumBanks-1:0]                  req_die_ack;
  logic      [                         3:0]                  req_rsp_push;
  logic      [                         3:0]                  req_rsp_stream;
  txn_msg_t  [                         3:0]                  req_rsp;
  logic      [                NumBanks-1:0]                  req_rdat_push;
  logic      [                NumBanks-1:0]                  req_rdat_stream;
  txn_dat_t  [                NumBanks-1:0]                  req_rdat;
  logic                                                      snp_die_push;
  fab_msg_t                                                  snp_die;
  logic      [              NumStreams-1:0][    TxLanes-1:0] snp_rsp_valid;
  txn_msg_t  [              NumStreams-1:0][    TxLanes-1:0] snp_rsp;
  logic      [              NumStreams-1:0][            1:0] snp_rsp_pop;
  logic      [              NumStreams-1:0][    TxLanes-1:0] snp_rdat_valid;
  txn_dat_t  [              NumStreams-1:0][    TxLanes-1:0] snp_rdat;
  logic      [              NumStreams-1:0][            1:0] snp_rdat_pop;
  logic      [               SnpInCntW-1:0]                  snp_resp_count;
  logic      [               SnpInCntW-1:0]                  snp_ack_count;
  logic                                                      snp_resp_room;
  logic                                                      snp_ack_room;

  // output queues
  logic      [$clog2(DieReqOutDepth+1)-1:0]                  die_req_count;
  logic      [$clog2(DieSnpOutDepth+1)-1:0]                  die_snp_count;
  logic      [$clog2(DieRspOutDepth+1)-1:0]                  die_rsp_count;
  logic      [$clog2(DieDatOutDepth+1)-1:0]                  die_dat_count;
  logic      [              NumStreams-1:0][LinkRspCntW-1:0] link_rsp_count;
  logic      [              NumStreams-1:0][LinkDatCntW-1:0] link_rdat_count;
  logic      [              NumStreams-1:0][LinkRspPush-1:0] link_rsp_push;
  logic      [              NumStreams-1:0][LinkDatPush-1:0] link_rdat_push;
  logic      [              DieRspPush-1:0]                  die_rsp_push;
  fab_msg_t  [              DieRspPush-1:0]                  die_rsp_msg;
  logic                                                      die_req_room;
  logic                                                      die_req_room_q;
  logic      [                         2:0]                  req_die_req_alloc;
  logic      [                         3:0]                  die_req_fits;
  logic                                                      die_snp_room;
  logic                                                      die_rsp_room;
  logic                                                      die_dat_room;
  logic      [              NumStreams-1:0]                  link_rsp_room;
  logic      [              NumStreams-1:0]                  link_rdat_room;

  // errors and status
  logic                                                      req_err_dup;
  err_info_t                                                 req_err_dup_info;
  logic                                                      unknown;
  err_info_t                                                 unknown_info;
  logic                                                      req_err_unknown;
  err_info_t                                                 req_err_unknown_info;
  logic                                                      snp_err_unknown;
  err_info_t                                                 snp_err_unknown_info;
  logic      [            InReqEntries-1:0]                  req_old;
  logic      [              SnpEntries-1:0]                  snp_old;

  // ===========================================================================
  // Peer lost
  // ===========================================================================

  // The loss is registered first, because it fans out to every table. The
  // cleanup ends when the walk is done, every entry is free and the
  // pipelines behind the last free have drained.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_lost_q <= 1'b0;
    end else begin
      peer_lost_q <= peer_lost_i;
    end
  end

  assign cleanup_start = peer_lost_q && !cleanup_q;
  assign cleanup       = cleanup_q || cleanup_start;

  // No port takes a message before the cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleanup_q <= 1'b0;
      drain_q   <= '0;
    end else begin
      drain_q <= {drain_q[1:0], !walking && req_empty && snp_empty && ack_empty};
      if (cleanup_start) begin
        cleanup_q <= 1'b1;
      end else if (cleanup_q && &drain_q && !walking) begin
        cleanup_q <= 1'b0;
      end
    end
  end

  assign cleanup_o    = cleanup_q;
  assign keep_flush_o = cleanup_start;

  // ===========================================================================
  // Die inputs
  // ===========================================================================

  // Ready for lane k means room for k+1 messages, and never looks at valid.
  always_comb begin
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      rsp_ready_o[lane] = live_q && 32'(rsp_count) + lane < DieRspInDepth;
    end
    for (int unsigned lane = 0; lane < DatLanes; lane++) begin
      dat_ready_o[lane] = live_q && 32'(dat_count) + lane < DieDatInDepth;
    end
  end

  assign rsp_push = rsp_valid_i & rsp_ready_o;
  assign dat_push = dat_valid_i & dat_ready_o;

  thc_in_trk_queue #(
      .Depth   (DieRspInDepth),
      .Width   ($bits(fab_msg_t)),
      .InLanes (RspLanes),
      .OutLanes(2)
  ) u_rsp_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (rsp_push),
      .push_data_i (rsp_i),
      .head_valid_o(rsp_head_valid),
      .head_o      (rsp_head),
      .pop_i       (rsp_pop),
      .count_o     (rsp_count)
  );

  thc_in_trk_queue #(
      .Depth   (DieDatInDepth),
      .Width   ($bits(fab_dat_t)),
      .InLanes (DatLanes),
      .OutLanes(2)
  ) u_dat_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (dat_push),
      .push_data_i (dat_i),
      .head_valid_o(dat_head_valid),
      .head_o      (dat_head),
      .pop_i       (dat_pop),
      .count_o     (dat_count)
  );

  // ===========================================================================
  // Die answer lanes
  // ===========================================================================

  // The response and data queues take turns at lane 0. Lane 1 takes the head
  // of the other queue when it can, and otherwise the second message of the
  // same queue, because the two channels have no order between them. Lane 1
  // goes with lane 0 only if the two meet in no RAM: request tags in one bank
  // or two writeback grants (one line buffer read port). Cache answers need
  // room at the snoop table.
  assign take_dat = dat_head_valid[0] && (take_dat_q || !rsp_head_valid[0]);

  always_comb begin
    fab_dat_t [1:0] cand;
    logic     [1:0] cand_valid;
    logic     [1:0] cand_req;
    logic     [1:0] cand_clash;
    logic           lane0_req;
    logic           lane0_grant;
    lane_valid[0] = take_dat ? dat_head_valid[0] : rsp_head_valid[0];
    lane_msg[0]   = take_dat ? dat_head[0] : fab_dat_t'{hdr: rsp_head[0], data: '0};
    lane0_req     = !(lane_msg[0].hdr.op inside {FOP_SNP_RSP, FOP_SNP_DATA});
    lane0_grant   = lane_msg[0].hdr.op == FOP_WB_GRANT;

    // candidate 0: head of the other queue, candidate 1: second of this one
    cand[0]       = take_dat ? fab_dat_t'{hdr: rsp_head[0], data: '0} : dat_head[0];
    cand_valid[0] = take_dat ? rsp_head_valid[0] : dat_head_valid[0];
    cand[1]       = take_dat ? dat_head[1] : fab_dat_t'{hdr: rsp_head[1], data: '0};
    cand_valid[1] = take_dat ? dat_head_valid[1] : rsp_head_valid[1];
    for (int unsigned c = 0; c < 2; c++) begin
      cand_req[c] = !(cand[c].hdr.op inside {FOP_SNP_RSP, FOP_SNP_DATA});
      cand_clash[c] = lane0_req && cand_req[c] &&
          (lane_msg[0].hdr.tag[0] == cand[c].hdr.tag[0] ||
           (lane0_grant && cand[c].hdr.op == FOP_WB_GRANT));
    end
    lane1_other   = cand_valid[0] && !cand_clash[0];
    lane_valid[1] = lane1_other || (cand_valid[1] && !cand_clash[1]);
    lane_msg[1]   = lane1_other ? cand[0] : cand[1];
    for (int unsigned lane = 0; lane < 2; lane++) begin
      lane_snoop[lane] = lane_msg[lane].hdr.op inside {FOP_SNP_RSP, FOP_SNP_DATA};
    end
    die_room[0]   = !cleanup_start && link_rsp_room == '1 && link_rdat_room == '1 &&
                    die_rsp_room && die_dat_room && snp_resp_room;
    die_room[1] = die_room[0];
    lane_issue[0] = lane_valid[0] && die_room[0];
    lane_issue[1] = lane_valid[1] && die_room[1] && lane_issue[0];

    // pops per queue
    rsp_pop = '0;
    dat_pop = '0;
    if (take_dat) begin
      dat_pop = 2'(lane_issue[0]) + 2'(lane_issue[1] && !lane1_other);
      rsp_pop = 2'(lane_issue[1] && lane1_other);
    end else begin
      rsp_pop = 2'(lane_issue[0]) + 2'(lane_issue[1] && !lane1_other);
      dat_pop = 2'(lane_issue[1] && lane1_other);
    end
  end

  // The chosen lanes are registered before the lookups, which keeps the
  // input queue read off the table update paths.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= lane_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_msg_q   <= lane_msg;
    lane_snoop_q <= lane_snoop;
  end

  assign lanes_held = $countones(lane_valid_q);

  // ===========================================================================
  // Link inputs
  // ===========================================================================

  // Ready for lane k means room for k+1 messages, so it never looks at valid.
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_link_in
    always_comb begin
      for (int unsigned lane = 0; lane < RxLanes; lane++) begin
        unpack_req_ready_o[stream][lane] = live_q && !cleanup_q &&
                                           32'(req_in_count[stream]) + lane < LinkInDepth;
        unpack_snp_ready_o[stream][lane] = live_q && !cleanup_q &&
                                           32'(snp_in_count[stream]) + lane < LinkInDepth;
        unpack_rsp_ready_o[stream][lane] = live_q && 32'(ack_in_count[stream]) + lane < LinkInDepth;
      end
    end

    thc_in_trk_queue #(
        .Depth   (LinkInDepth),
        .Width   ($bits(txn_msg_t)),
        .InLanes (RxLanes),
        .OutLanes(RxLanes)
    ) u_req_in (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (cleanup_start),
        .push_i      (unpack_req_valid_i[stream] & unpack_req_ready_o[stream]),
        .push_data_i (unpack_req_i[stream]),
        .head_valid_o(req_head_valid[stream]),
        .head_o      (req_head[stream]),
        .pop_i       (2'($countones(req_take[stream]))),
        .count_o     (req_in_count[stream])
    );

    thc_in_trk_queue #(
        .Depth   (LinkInDepth),
        .Width   ($bits(txn_msg_t)),
        .InLanes (RxLanes),
        .OutLanes(RxLanes)
    ) u_ack_in (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (cleanup_start),
        .push_i      (unpack_rsp_valid_i[stream] & unpack_rsp_ready_o[stream]),
        .push_data_i (unpack_rsp_i[stream]),
        .head_valid_o(ack_head_valid[stream]),
        .head_o      (ack_head[stream]),
        .pop_i       (2'($countones(ack_take[stream]))),
        .count_o     (ack_in_count[stream])
    );

    thc_in_trk_queue #(
        .Depth   (LinkInDepth),
        .Width   ($bits(txn_msg_t)),
        .InLanes (RxLanes),
        .OutLanes(RxLanes)
    ) u_snp_in (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (cleanup_start),
        .push_i      (unpack_snp_valid_i[stream] & unpack_snp_ready_o[stream]),
        .push_data_i (unpack_snp_i[stream]),
        .head_valid_o(snp_head_valid[stream]),
        .head_o      (snp_head[stream]),
        .pop_i       (2'($countones(snp_take[stream]))),
        .count_o     (snp_in_count[stream])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_dat_q <= 1'b0;
    end else if (lane_issue[0]) begin
      take_dat_q <= !take_dat;
    end
  end

  // ===========================================================================
  // Link responses: COMP_ACK and SNP_ACK
  // ===========================================================================

  assign rsp_pick = ack_head_valid[rsp_pick_q][0] ? rsp_pick_q : !rsp_pick_q;

  always_comb begin
    logic go;
    go            = live_q && die_rsp_room && snp_ack_room && !walking && !cleanup_start;
    link_take     = '0;
    ack_first     = 1'b0;
    ack_go        = '0;
    ack_row       = '0;
    snp_ack_valid = '0;
    snp_ack_msg   = '0;
    link_bad      = 1'b0;
    link_bad_info = '0;
    for (int unsigned lane = 0; lane < RxLanes; lane++) begin
      txn_msg_t msg;
      logic     bank;
      logic     clash;
      msg   = ack_head[rsp_pick][lane];
      bank  = msg.body.id_a[0];
      clash = 1'b0;
      if (lane == 1) begin
        clash = (ack_first && msg.mtype == MSG_COMP_ACK && bank == ack_head[rsp_pick][0].body.id_a[0]) ||
                (snp_ack_valid && msg.mtype == MSG_SNP_ACK);
      end
      if (ack_head_valid[rsp_pick][lane] && go && !clash) begin
        link_take[lane] = 1'b1;
        if (cleanup) begin
          // dropped, the peer is gone
        end else if (msg.mtype == MSG_COMP_ACK && msg.body.id_a[IdW-1:AckIdW] == '0) begin
          ack_first     = lane == 0;
          ack_go[bank]  = 1'b1;
          ack_row[bank] = msg.body.id_a[AckIdW-1:1];
        end else if (msg.mtype == MSG_SNP_ACK) begin
          snp_ack_valid = 1'b1;
          snp_ack_msg   = msg;
        end else begin
          link_bad                = 1'b1;
          link_bad_info.stream    = rsp_pick;
          link_bad_info.mtype     = msg.mtype;
          link_bad_info.ctx[11:0] = 12'(msg.body.id_a);
        end
      end
      go = link_take[lane];
    end
  end

  always_comb begin
    ack_take           = '0;
    ack_take[rsp_pick] = link_take;
  end

  // The taken acknowledgements are registered before the table lookups.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_go_q        <= '0;
      snp_ack_valid_q <= 1'b0;
      link_bad_q      <= 1'b0;
    end else begin
      ack_go_q        <= ack_go;
      snp_ack_valid_q <= snp_ack_valid;
      link_bad_q      <= link_bad;
    end
  end

  always_ff @(posedge clk_i) begin
    ack_row_q       <= ack_row;
    snp_ack_msg_q   <= snp_ack_msg;
    link_bad_info_q <= link_bad_info;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_pick_q <= 1'b0;
    end else if (ack_head_valid[rsp_pick][0]) begin
      rsp_pick_q <= !rsp_pick;
    end
  end

  // ===========================================================================
  // Sections
  // ===========================================================================

  thc_in_trk_req u_req (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .epoch_i           (epoch_i),
      .cleanup_start_i   (cleanup_start),
      .cleanup_i         (cleanup),
      .link_req_valid_i  (req_head_valid),
      .link_req_i        (req_head),
      .link_req_ready_o  (req_take),
      .link_wdat_valid_i (live_q ? unpack_wdat_valid_i : '0),
      .link_wdat_i       (unpack_wdat_i),
      .link_wdat_ready_o (unpack_wdat_ready_o),
      .die_valid_i       (lane_valid_q & ~lane_snoop_q),
      .die_i             (lane_msg_q),
      .die_req_room_i    (die_req_room),
      .die_req_alloc_o   (req_die_req_alloc),
      .ack_avail_i       (ack_avail),
      .ack_row_i         (ack_reserve_row),
      .ack_reserve_o     (ack_reserve),
      .ack_own_o         (ack_own),
      .ack_own_row_o     (ack_own_row),
      .ack_own_rec_o     (ack_own_rec),
      .ack_release_o     (ack_release),
      .ack_release_row_o (ack_release_row),
      .die_req_push_o    (req_die_req_push),
      .die_req_o         (req_die_req),
      .die_dat_push_o    (req_die_dat_push),
      .die_dat_o         (req_die_dat),
      .die_ack_push_o    (req_die_ack_push),
      .die_ack_o         (req_die_ack),
      .link_rsp_push_o   (req_rsp_push),
      .link_rsp_stream_o (req_rsp_stream),
      .link_rsp_o        (req_rsp),
      .link_rdat_push_o  (req_rdat_push),
      .link_rdat_stream_o(req_rdat_stream),
      .link_rdat_o       (req_rdat),
      .old_o             (req_old),
      .empty_o           (req_empty),
      .err_dup_o         (req_err_dup),
      .err_dup_info_o    (req_err_dup_info),
      .err_unknown_o     (req_err_unknown),
      .err_unknown_info_o(req_err_unknown_info)
  );

  thc_in_trk_ack u_ack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reserve_avail_o(ack_avail),
      .reserve_row_o  (ack_reserve_row),
      .reserve_i      (ack_reserve),
      .own_i          (ack_own),
      .own_row_i      (ack_own_row),
      .own_rec_i      (ack_own_rec),
      .release_i      (ack_release),
      .release_row_i  (ack_release_row),
      .ack_i          (ack_go_q),
      .ack_row_i      (ack_row_q),
      .ack_unknown_o  (ack_unknown),
      .walk_start_i   (cleanup_start),
      .walk_room_i    (die_rsp_room),
      .walking_o      (walking),
      .out_valid_o    (ack_out_valid),
      .out_rec_o      (ack_out_rec),
      .empty_o        (ack_empty)
  );

  thc_in_trk_snp u_snp (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .epoch_i            (epoch_i),
      .cleanup_start_i    (cleanup_start),
      .cleanup_i          (cleanup),
      .link_snp_valid_i   (snp_head_valid),
      .link_snp_i         (snp_head),
      .link_snp_ready_o   (snp_take),
      .die_valid_i        (lane_valid_q & lane_snoop_q),
      .die_i              (lane_msg_q),
      .ack_valid_i        (snp_ack_valid_q),
      .ack_i              (snp_ack_msg_q),
      .die_count_o        (snp_resp_count),
      .ack_count_o        (snp_ack_count),
      .die_snp_room_i     (die_snp_room),
      .keep_avail_i       (keep_avail_i),
      .keep_line_i        (keep_line_i),
      .keep_take_o        (keep_take_o),
      .keep_write_o       (keep_write_o),
      .keep_write_line_o  (keep_write_line_o),
      .keep_write_data_o  (keep_write_data_o),
      .keep_read_o        (keep_read_o),
      .keep_read_line_o   (keep_read_line_o),
      .keep_read_data_i   (keep_read_data_i),
      .keep_release_o     (keep_release_o),
      .keep_release_line_o(keep_release_line_o),
      .die_snp_push_o     (snp_die_push),
      .die_snp_o          (snp_die),
      .rsp_valid_o        (snp_rsp_valid),
      .rsp_o              (snp_rsp),
      .rsp_pop_i          (snp_rsp_pop),
      .rdat_valid_o       (snp_rdat_valid),
      .rdat_o             (snp_rdat),
      .rdat_pop_i         (snp_rdat_pop),
      .old_o              (snp_old),
      .empty_o            (snp_empty),
      .err_unknown_o      (snp_err_unknown),
      .err_unknown_info_o (snp_err_unknown_info)
  );

  // ===========================================================================
  // Output queues
  // ===========================================================================

  // A stage issues only while its queue has room for the most it can push in
  // the next cycle, on top of the pushes made in this one.
  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned lane = 0; lane < LinkRspPush; lane++) begin
        link_rsp_push[stream][lane] = req_rsp_push[lane] && req_rsp_stream[lane] == 1'(stream);
      end
      for (int unsigned lane = 0; lane < LinkDatPush; lane++) begin
        link_rdat_push[stream][lane] = req_rdat_push[lane] && req_rdat_stream[lane] == 1'(stream);
      end
      link_rsp_room[stream] = room_for(
        32'(link_rsp_count[stream]),
        $countones(
            link_rsp_push[stream]
        ) + lanes_held,
        LinkMsgOutDepth,
        LinkRspPush
      );
      link_rdat_room[stream] = room_for(
        32'(link_rdat_count[stream]),
        $countones(
            link_rdat_push[stream]
        ) + lanes_held,
        LinkDatOutDepth,
        LinkDatPush
      );
    end
  end

  // The snoop section has answer queues of its own. Its messages fill the
  // pack lanes that the request section leaves free.
  assign snp_resp_room = room_for(32'(snp_resp_count), lanes_held, SnpInDepth, 2);
  assign snp_ack_room  = room_for(32'(snp_ack_count), 32'(snp_ack_valid_q), SnpInDepth, 1);

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_link
    logic     [TxLanes-1:0] rsp_valid;
    logic     [TxLanes-1:0] rdat_valid;
    txn_msg_t [TxLanes-1:0] out_rsp_head;
    txn_dat_t [TxLanes-1:0] out_rdat_head;

    thc_in_trk_queue #(
        .Depth   (LinkMsgOutDepth),
        .Width   ($bits(txn_msg_t)),
        .InLanes (LinkRspPush),
        .OutLanes(TxLanes)
    ) u_rsp_out (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (cleanup_start),
        .push_i      (link_rsp_push[stream]),
        .push_data_i (req_rsp),
        .head_valid_o(rsp_valid),
        .head_o      (out_rsp_head),
        .pop_i       (pack_rsp_ready_i[stream] ? 2'($countones(rsp_valid)) : 2'd0),
        .count_o     (link_rsp_count[stream])
    );

    thc_in_trk_queue #(
        .Depth   (LinkDatOutDepth),
        .Width   ($bits(txn_dat_t)),
        .InLanes (LinkDatPush),
        .OutLanes(TxLanes)
    ) u_rdat_out (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (cleanup_start),
        .push_i      (link_rdat_push[stream]),
        .push_data_i (req_rdat),
        .head_valid_o(rdat_valid),
        .head_o      (out_rdat_head),
        .pop_i       (pack_rdat_ready_i[stream] ? 2'($countones(rdat_valid)) : 2'd0),
        .count_o     (link_rdat_count[stream])
    );

    // request answers first, snoop answers in the lanes left
    always_comb begin
      pack_rsp_valid_o[stream] = rsp_valid;
      pack_rsp_o[stream]       = out_rsp_head;
      snp_rsp_pop[stream]      = '0;
      if (!rsp_valid[0]) begin
        pack_rsp_valid_o[stream] = snp_rsp_valid[stream];
        pack_rsp_o[stream]       = snp_rsp[stream];
        snp_rsp_pop[stream]      = 2'($countones(snp_rsp_valid[stream]));
      end else if (!rsp_valid[1]) begin
        pack_rsp_valid_o[stream][1] = snp_rsp_valid[stream][0];
        pack_rsp_o[stream][1]       = snp_rsp[stream][0];
        snp_rsp_pop[stream]         = 2'(snp_rsp_valid[stream][0]);
      end
      if (!pack_rsp_ready_i[stream]) begin
        snp_rsp_pop[stream] = '0;
      end
      pack_rdat_valid_o[stream] = rdat_valid;
      pack_rdat_o[stream]       = out_rdat_head;
      snp_rdat_pop[stream]      = '0;
      if (!rdat_valid[0]) begin
        pack_rdat_valid_o[stream] = snp_rdat_valid[stream];
        pack_rdat_o[stream]       = snp_rdat[stream];
        snp_rdat_pop[stream]      = 2'($countones(snp_rdat_valid[stream]));
      end else if (!rdat_valid[1]) begin
        pack_rdat_valid_o[stream][1] = snp_rdat_valid[stream][0];
        pack_rdat_o[stream][1]       = snp_rdat[stream][0];
        snp_rdat_pop[stream]         = 2'(snp_rdat_valid[stream][0]);
      end
      if (!pack_rdat_ready_i[stream]) begin
        snp_rdat_pop[stream] = '0;
      end
    end
  end

  // The die request room is registered. Next cycle's count and pushes are
  // known a cycle early apart from this cycle's allocations, so the room is
  // formed for each number of them and the allocations pick one.
  always_comb begin
    int unsigned next_count;
    next_count = 32'(die_req_count) + $countones(req_die_req_push) -
        $countones(b2d_req_valid_o & b2d_req_ready_i);
    for (int unsigned pushes = 0; pushes < 4; pushes++) begin
      die_req_fits[pushes] = room_for(next_count, pushes, DieReqOutDepth, 3);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      die_req_room_q <= 1'b1;
    end else begin
      die_req_room_q <= die_req_fits[$countones(req_die_req_alloc)];
    end
  end

  assign die_req_room = die_req_room_q;

  // die queues
  assign die_snp_room = room_for(32'(die_snp_count), 32'(snp_die_push), DieSnpOutDepth, 1);
  assign die_rsp_push = {ack_out_valid, req_die_ack_push};
  assign die_rsp_msg = {
    fab_msg_t
'{
        op: FOP_COMP_ACK,
        addr: ack_out_rec[1].addr,
        tag: ack_out_rec[1].tag,
        ack_id: '0,
        state: ST_I
    },
    fab_msg_t
'{
        op: FOP_COMP_ACK,
        addr: ack_out_rec[0].addr,
        tag: ack_out_rec[0].tag,
        ack_id: '0,
        state: ST_I
    },
    req_die_ack
  };
  assign die_rsp_room = room_for(
      32'(die_rsp_count),
      $countones(
          die_rsp_push
      ) + lanes_held + $countones(
          ack_go_q
      ),
      DieRspOutDepth,
      4
  );
  assign die_dat_room = room_for(
      32'(die_dat_count), 32'(req_die_dat_push) + lanes_held, DieDatOutDepth, 1
  );

  thc_in_trk_b2d #(
      .Depth  (DieReqOutDepth),
      .Width  ($bits(fab_msg_t)),
      .InLanes(3),
      .Lanes  (ReqLanes)
  ) u_b2d_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (req_die_req_push),
      .push_data_i(req_die_req),
      .valid_o    (b2d_req_valid_o),
      .data_o     (b2d_req_o),
      .ready_i    (b2d_req_ready_i),
      .count_o    (die_req_count)
  );

  thc_in_trk_b2d #(
      .Depth  (DieSnpOutDepth),
      .Width  ($bits(fab_msg_t)),
      .InLanes(1),
      .Lanes  (SnpLanes)
  ) u_b2d_snp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (snp_die_push),
      .push_data_i(snp_die),
      .valid_o    (b2d_snp_valid_o),
      .data_o     (b2d_snp_o),
      .ready_i    (b2d_snp_ready_i),
      .count_o    (die_snp_count)
  );

  thc_in_trk_b2d #(
      .Depth  (DieRspOutDepth),
      .Width  ($bits(fab_msg_t)),
      .InLanes(DieRspPush),
      .Lanes  (RspLanes)
  ) u_b2d_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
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
      .Lanes  (DatLanes)
  ) u_b2d_dat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (req_die_dat_push),
      .push_data_i(req_die_dat),
      .valid_o    (b2d_dat_valid_o),
      .data_o     (b2d_dat_o),
      .ready_i    (b2d_dat_ready_i),
      .count_o    (die_dat_count)
  );

  // ===========================================================================
  // Status and errors
  // ===========================================================================

  thc_in_trk_count #(
      .Bits(InTrkEntries)
  ) u_old (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i ({snp_old, req_old}),
      .count_o(old_count_o)
  );

  assign old_open_o = old_count_o != '0;

  always_comb begin
    unknown = 1'b1;
    unknown_info = '0;
    if (req_err_unknown) begin
      unknown_info = req_err_unknown_info;
    end else if (snp_err_unknown) begin
      unknown_info = snp_err_unknown_info;
    end else if (ack_unknown != '0) begin
      unknown_info.mtype = MSG_COMP_ACK;
      unknown_info.ctx[11:0] = ack_unknown[0] ? 12'({ack_row_q[0], 1'b0}) : 12'({ack_row_q[1], 1'b1});
    end else if (link_bad_q) begin
      unknown_info = link_bad_info_q;
    end else begin
      unknown = 1'b0;
    end
  end

  // errors leave through registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_dup_req_o    <= 1'b0;
      err_unknown_id_o <= 1'b0;
    end else begin
      err_dup_req_o    <= req_err_dup;
      err_unknown_id_o <= unknown;
    end
  end

  always_ff @(posedge clk_i) begin
    err_dup_info_o     <= req_err_dup_info;
    err_unknown_info_o <= unknown_info;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `THC_ASSERT(in_trk_no_traffic_in_cleanup,
              cleanup_q |-> unpack_req_ready_o == '0 && unpack_snp_ready_o == '0, clk_i, rst_ni)
  `THC_ASSERT(in_trk_lane1_after_lane0, lane_issue[1] |-> lane_issue[0], clk_i, rst_ni)
  `THC_ASSERT(in_trk_die_req_room, die_req_room_q == room_for(
              32'(die_req_count), $countones(req_die_req_push), DieReqOutDepth, 3), clk_i, rst_ni)
  `THC_ASSERT_KNOWN(in_trk_valid_known, {
                    rsp_valid_i, dat_valid_i, pack_rsp_ready_i, pack_rdat_ready_i, b2d_req_ready_i,
                    b2d_snp_ready_i, b2d_rsp_ready_i, b2d_dat_ready_i, peer_lost_i}, clk_i, rst_ni)

endmodule
