// =============================================================================
// thc_in_trk_link.sv : link queues and acknowledgement lanes of a half
// =============================================================================

`include "thc_assert.svh"

module thc_in_trk_link
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
#(
    parameter int unsigned Stream = 0
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       live_i,
    input  logic                                                       cleanup_start_i,
    input  logic                                                       cleanup_i,
    // from unpack
    input  logic      [                  RxLanes-1:0]                  unpack_req_valid_i,
    input  txn_msg_t  [                  RxLanes-1:0]                  unpack_req_i,
    output logic      [                  RxLanes-1:0]                  unpack_req_ready_o,
    input  logic      [                  RxLanes-1:0]                  unpack_snp_valid_i,
    input  txn_msg_t  [                  RxLanes-1:0]                  unpack_snp_i,
    output logic      [                  RxLanes-1:0]                  unpack_snp_ready_o,
    input  logic      [                  RxLanes-1:0]                  unpack_rsp_valid_i,
    input  txn_msg_t  [                  RxLanes-1:0]                  unpack_rsp_i,
    output logic      [                  RxLanes-1:0]                  unpack_rsp_ready_o,
    // request and snoop queue heads
    output logic      [                  RxLanes-1:0]                  req_valid_o,
    output txn_msg_t  [                  RxLanes-1:0]                  req_o,
    input  logic      [                  RxLanes-1:0]                  req_take_i,
    output logic      [                  RxLanes-1:0]                  snp_valid_o,
    output txn_msg_t  [                  RxLanes-1:0]                  snp_o,
    input  logic      [                  RxLanes-1:0]                  snp_take_i,
    // acknowledgements, registered for the lookups
    input  logic                                                       ack_room_i,
    output logic      [                 NumBanks-1:0]                  ack_go_o,
    output logic      [                 NumBanks-1:0][HalfAckRowW-1:0] ack_row_o,
    output logic                                                       snp_ack_valid_o,
    output txn_msg_t                                                   snp_ack_o,
    output logic                                                       link_bad_o,
    output err_info_t                                                  link_bad_info_o,
    // answers of the request section and of the snoop table
    input  logic      [                 AnsLanes-1:0]                  rsp_push_i,
    input  txn_msg_t  [                 AnsLanes-1:0]                  rsp_i,
    output logic      [$clog2(LinkMsgOutDepth+1)-1:0]                  rsp_count_o,
    input  logic      [                 AnsLanes-1:0]                  rdat_push_i,
    input  txn_dat_t  [                 AnsLanes-1:0]                  rdat_i,
    output logic      [$clog2(LinkDatOutDepth+1)-1:0]                  rdat_count_o,
    output logic                                                       idle_o,
    input  logic      [                  TxLanes-1:0]                  snp_rsp_valid_i,
    input  txn_msg_t  [                  TxLanes-1:0]                  snp_rsp_i,
    output logic      [                          1:0]                  snp_rsp_pop_o,
    input  logic      [                  TxLanes-1:0]                  snp_rdat_valid_i,
    input  txn_dat_t  [                  TxLanes-1:0]                  snp_rdat_i,
    output logic      [                          1:0]                  snp_rdat_pop_o,
    // to pack
    output logic      [                  TxLanes-1:0]                  pack_rsp_valid_o,
    output txn_msg_t  [                  TxLanes-1:0]                  pack_rsp_o,
    input  logic                                                       pack_rsp_ready_i,
    output logic      [                  TxLanes-1:0]                  pack_rdat_valid_o,
    output txn_dat_t  [                  TxLanes-1:0]                  pack_rdat_o,
    input  logic                                                       pack_rdat_ready_i
);

  localparam int unsigned LinkInDepth = 4;
  localparam int unsigned LinkInCntW = $clog2(LinkInDepth + 1);
  localparam int unsigned NumPaths = 2;
  localparam int unsigned PathRsp = 0;
  localparam int unsigned PathRdat = 1;
  localparam int unsigned SnpWaitW = $clog2(SnpAnswerWait + 1);

  logic      [LinkInCntW-1:0]                  req_in_count;
  logic      [LinkInCntW-1:0]                  snp_in_count;
  logic      [   RxLanes-1:0]                  snp_push;
  logic      [   RxLanes-1:0]                  snp_head_valid;
  txn_msg_t  [   RxLanes-1:0]                  snp_head;
  logic      [   RxLanes-1:0]                  ack_head_valid;
  txn_msg_t  [   RxLanes-1:0]                  ack_head;
  logic      [   RxLanes-1:0]                  ack_take;
  logic      [LinkInCntW-1:0]                  ack_in_count;
  logic      [  NumBanks-1:0]                  ack_go;
  logic      [  NumBanks-1:0][HalfAckRowW-1:0] ack_row;
  logic                                        snp_ack_valid;
  txn_msg_t                                    snp_ack_msg;
  logic                                        link_bad;
  err_info_t                                   link_bad_info;
  logic      [  NumBanks-1:0]                  ack_go_q;
  logic      [  NumBanks-1:0][HalfAckRowW-1:0] ack_row_q;
  logic                                        snp_ack_valid_q;
  txn_msg_t                                    snp_ack_msg_q;
  logic                                        link_bad_q;
  err_info_t                                   link_bad_info_q;
  logic      [   TxLanes-1:0]                  rsp_out_valid;
  txn_msg_t  [   TxLanes-1:0]                  rsp_out_head;
  logic      [   TxLanes-1:0]                  rdat_out_valid;
  txn_dat_t  [   TxLanes-1:0]                  rdat_out_head;
  logic      [   TxLanes-1:0]                  rsp_out_ready;
  logic      [           1:0]                  rdat_out_pop;
  logic      [  NumPaths-1:0][    TxLanes-1:0] req_valid;
  logic      [  NumPaths-1:0][    TxLanes-1:0] snp_valid;
  logic      [  NumPaths-1:0]                  path_ready;
  logic      [  NumPaths-1:0][            1:0] req_lanes;
  logic      [  NumPaths-1:0][            1:0] snp_lanes;
  logic      [  NumPaths-1:0]                  snp_first;
  logic      [  NumPaths-1:0][   SnpWaitW-1:0] snp_wait_q;
  logic      [  NumPaths-1:0][   SnpWaitW-1:0] snp_wait_d;

  // ===========================================================================
  // Link inputs
  // ===========================================================================

  // Ready for lane k means room for k+1 messages, so it never looks at valid.
  always_comb begin
    for (int unsigned lane = 0; lane < RxLanes; lane++) begin
      unpack_req_ready_o[lane] = live_i && !cleanup_i && 32'(req_in_count) + lane < LinkInDepth;
      unpack_snp_ready_o[lane] = live_i && !cleanup_i && 32'(snp_in_count) + lane < LinkInDepth;
      unpack_rsp_ready_o[lane] = live_i && 32'(ack_in_count) + lane < LinkInDepth;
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
      .flush_i     (cleanup_start_i),
      .push_i      (unpack_req_valid_i & unpack_req_ready_o),
      .push_data_i (unpack_req_i),
      .head_valid_o(req_valid_o),
      .head_o      (req_o),
      .pop_i       (2'($countones(req_take_i))),
      .count_o     (req_in_count)
  );

  thc_in_trk_queue #(
      .Depth   (LinkInDepth),
      .Width   ($bits(txn_msg_t)),
      .InLanes (RxLanes),
      .OutLanes(RxLanes)
  ) u_snp_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cleanup_start_i),
      .push_i      (snp_push),
      .push_data_i (unpack_snp_i),
      .head_valid_o(snp_head_valid),
      .head_o      (snp_head),
      .pop_i       (2'($countones(snp_take_i))),
      .count_o     (snp_in_count)
  );

  // A snoop into an empty queue is shown to the snoop table in its push
  // cycle. The table takes a snoop from the queue only in its stage 3, by
  // which time the snoop has been written.
  assign snp_push = unpack_snp_valid_i & unpack_snp_ready_o;

  always_comb begin
    snp_valid_o = snp_head_valid;
    snp_o       = snp_head;
    if (snp_in_count == '0) begin
      for (int lane = RxLanes - 1; lane >= 0; lane--) begin
        if (snp_push[lane]) begin
          snp_valid_o[0] = 1'b1;
          snp_o[0]       = unpack_snp_i[lane];
        end
      end
    end
  end

  thc_in_trk_queue #(
      .Depth   (LinkInDepth),
      .Width   ($bits(txn_msg_t)),
      .InLanes (RxLanes),
      .OutLanes(RxLanes)
  ) u_ack_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cleanup_start_i),
      .push_i      (unpack_rsp_valid_i & unpack_rsp_ready_o),
      .push_data_i (unpack_rsp_i),
      .head_valid_o(ack_head_valid),
      .head_o      (ack_head),
      .pop_i       (2'($countones(ack_take))),
      .count_o     (ack_in_count)
  );

  // ===========================================================================
  // Link acknowledgements: COMP_ACK and SNP_ACK
  // ===========================================================================

  // Lane 1 waits when both name one bank of the acknowledgement slice or
  // both are SNP_ACK.
  always_comb begin
    logic go;
    logic lane0_ack;
    go            = live_i && ack_room_i && !cleanup_start_i;
    ack_take      = '0;
    lane0_ack     = 1'b0;
    ack_go        = '0;
    ack_row       = '0;
    snp_ack_valid = 1'b0;
    snp_ack_msg   = '0;
    link_bad      = 1'b0;
    link_bad_info = '0;
    for (int unsigned lane = 0; lane < RxLanes; lane++) begin
      txn_msg_t msg;
      logic     bank;
      logic     clash;
      msg   = ack_head[lane];
      bank  = msg.body.id_a[0];
      clash = 1'b0;
      if (lane == 1) begin
        clash = (lane0_ack && msg.mtype == MSG_COMP_ACK && bank == ack_head[0].body.id_a[0]) ||
                (snp_ack_valid && msg.mtype == MSG_SNP_ACK);
      end
      if (ack_head_valid[lane] && go && !clash) begin
        ack_take[lane] = 1'b1;
        if (cleanup_i) begin
          // dropped, the peer is gone
        end else if (msg.mtype == MSG_COMP_ACK && msg.body.id_a[IdW-1:AckIdW] == '0 &&
                     msg.body.id_a[AckIdW-1] == 1'(Stream)) begin
          lane0_ack     = lane == 0;
          ack_go[bank]  = 1'b1;
          ack_row[bank] = msg.body.id_a[HalfAckRowW:1];
        end else if (msg.mtype == MSG_SNP_ACK) begin
          snp_ack_valid = 1'b1;
          snp_ack_msg   = msg;
        end else begin
          link_bad                = 1'b1;
          link_bad_info.stream    = 1'(Stream);
          link_bad_info.mtype     = msg.mtype;
          link_bad_info.ctx[11:0] = 12'(msg.body.id_a);
        end
      end
      go = ack_take[lane];
    end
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

  assign ack_go_o        = ack_go_q;
  assign ack_row_o       = ack_row_q;
  assign snp_ack_valid_o = snp_ack_valid_q;
  assign snp_ack_o       = snp_ack_msg_q;
  assign link_bad_o      = link_bad_q;
  assign link_bad_info_o = link_bad_info_q;

  // ===========================================================================
  // Link outputs
  // ===========================================================================

  // a completion into an empty queue goes to pack in its push cycle
  thc_in_trk_b2d #(
      .Depth  (LinkMsgOutDepth),
      .Width  ($bits(txn_msg_t)),
      .InLanes(AnsLanes),
      .Lanes  (TxLanes),
      .Through(1'b1)
  ) u_rsp_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (cleanup_start_i),
      .push_i     (rsp_push_i),
      .push_data_i(rsp_i),
      .valid_o    (rsp_out_valid),
      .data_o     (rsp_out_head),
      .ready_i    (rsp_out_ready),
      .count_o    (rsp_count_o)
  );

  thc_in_trk_queue #(
      .Depth   (LinkDatOutDepth),
      .Width   ($bits(txn_dat_t)),
      .InLanes (AnsLanes),
      .OutLanes(TxLanes)
  ) u_rdat_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cleanup_start_i),
      .push_i      (rdat_push_i),
      .push_data_i (rdat_i),
      .head_valid_o(rdat_out_valid),
      .head_o      (rdat_out_head),
      .pop_i       (rdat_out_pop),
      .count_o     (rdat_count_o)
  );

  // ===========================================================================
  // Answer order toward pack
  // ===========================================================================

  // Request answers take the lanes from lane 0 and snoop answers the lanes
  // left, because a waiting request answer holds an in_trk entry and a
  // snoop answer does not. A snoop answer left without a lane in
  // SnpAnswerWait cycles with pack ready on its path goes first in the next
  // such cycle, so neither class waits without bound.
  always_comb begin
    for (int unsigned path = 0; path < NumPaths; path++) begin
      int unsigned req_count;
      int unsigned snp_count;
      req_count = $countones(req_valid[path]);
      snp_count = $countones(snp_valid[path]);
      if (snp_first[path]) begin
        req_count = req_count < TxLanes - snp_count ? req_count : TxLanes - snp_count;
      end else begin
        snp_count = snp_count < TxLanes - req_count ? snp_count : TxLanes - req_count;
      end
      req_lanes[path] = 2'(req_count);
      snp_lanes[path] = 2'(snp_count);
    end
  end

  // Ready depends on valid in the response merge, so the count is formed
  // apart from the lanes.
  always_comb begin
    for (int unsigned path = 0; path < NumPaths; path++) begin
      snp_first[path]  = snp_wait_q[path] == SnpWaitW'(SnpAnswerWait);
      snp_wait_d[path] = snp_wait_q[path];
      if (path_ready[path]) begin
        if (!snp_valid[path][0] || snp_lanes[path] != '0) begin
          snp_wait_d[path] = '0;
        end else if (!snp_first[path]) begin
          snp_wait_d[path] = snp_wait_q[path] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_wait_q <= '0;
    end else if (cleanup_start_i) begin
      snp_wait_q <= '0;
    end else begin
      snp_wait_q <= snp_wait_d;
    end
  end

  assign req_valid[PathRsp]  = rsp_out_valid;
  assign req_valid[PathRdat] = rdat_out_valid;
  assign snp_valid[PathRsp]  = snp_rsp_valid_i;
  assign snp_valid[PathRdat] = snp_rdat_valid_i;
  assign path_ready          = {pack_rdat_ready_i, pack_rsp_ready_i};

  // Lane 1 carries the second answer of the class on lane 0, or else the
  // head of the other class.
  always_comb begin
    pack_rsp_valid_o[0] = rsp_out_valid[0] || snp_rsp_valid_i[0];
    pack_rsp_valid_o[1] = req_lanes[PathRsp] + snp_lanes[PathRsp] == 2'd2;
    if (snp_first[PathRsp] ? snp_rsp_valid_i[0] : !rsp_out_valid[0]) begin
      pack_rsp_o[0] = snp_rsp_i[0];
      pack_rsp_o[1] = snp_rsp_valid_i[1] ? snp_rsp_i[1] : rsp_out_head[0];
    end else begin
      pack_rsp_o[0] = rsp_out_head[0];
      pack_rsp_o[1] = rsp_out_valid[1] ? rsp_out_head[1] : snp_rsp_i[0];
    end

    pack_rdat_valid_o[0] = rdat_out_valid[0] || snp_rdat_valid_i[0];
    pack_rdat_valid_o[1] = req_lanes[PathRdat] + snp_lanes[PathRdat] == 2'd2;
    if (snp_first[PathRdat] ? snp_rdat_valid_i[0] : !rdat_out_valid[0]) begin
      pack_rdat_o[0] = snp_rdat_i[0];
      pack_rdat_o[1] = snp_rdat_valid_i[1] ? snp_rdat_i[1] : rdat_out_head[0];
    end else begin
      pack_rdat_o[0] = rdat_out_head[0];
      pack_rdat_o[1] = rdat_out_valid[1] ? rdat_out_head[1] : snp_rdat_i[0];
    end
  end

  // pops of the lanes given
  always_comb begin
    for (int unsigned lane = 0; lane < TxLanes; lane++) begin
      rsp_out_ready[lane] = pack_rsp_ready_i && 32'(req_lanes[PathRsp]) > lane;
    end
  end

  assign rdat_out_pop = pack_rdat_ready_i ? req_lanes[PathRdat] : 2'd0;
  assign snp_rsp_pop_o = pack_rsp_ready_i ? snp_lanes[PathRsp] : 2'd0;
  assign snp_rdat_pop_o = pack_rdat_ready_i ? snp_lanes[PathRdat] : 2'd0;

  // nothing in a link queue or in the acknowledgement lanes
  assign idle_o = req_in_count == '0 && snp_in_count == '0 && ack_in_count == '0 &&
      rsp_count_o == '0 && rdat_count_o == '0 && ack_go_q == '0 && !snp_ack_valid_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `THC_ASSERT(link_no_traffic_in_cleanup,
              cleanup_i |-> unpack_req_ready_o == '0 && unpack_snp_ready_o == '0, clk_i, rst_ni)
  `THC_ASSERT(link_no_push_in_cleanup, cleanup_i |-> rsp_push_i == '0 && rdat_push_i == '0, clk_i,
              rst_ni)
  `THC_ASSERT(link_flush_empties_out, cleanup_start_i |=> rsp_count_o == '0 && rdat_count_o == '0,
              clk_i, rst_ni)
  `THC_ASSERT(link_flush_empties_in, cleanup_start_i |=> req_in_count == '0 && snp_in_count == '0,
              clk_i, rst_ni)
  // An acknowledgement taken in the pulse cycle is looked up in the flush
  // cycle, and none follows it, so the walk never meets a lookup.
  `THC_ASSERT(link_no_ack_after_flush, cleanup_i |=> ack_go_q == '0 && !snp_ack_valid_q, clk_i,
              rst_ni)
  `THC_ASSERT(link_rsp_fits, 32'(rsp_count_o) + $countones(rsp_push_i) <= LinkMsgOutDepth, clk_i,
              rst_ni)
  `THC_ASSERT(link_rdat_fits, 32'(rdat_count_o) + $countones(rdat_push_i) <= LinkDatOutDepth,
              clk_i, rst_ni)
  `THC_ASSERT_KNOWN(link_valid_known, {pack_rsp_ready_i, pack_rdat_ready_i}, clk_i, rst_ni)
  `THC_ASSERT_INIT(link_two_pack_lanes, TxLanes == 2)

`ifdef THC_ASSERTS_ON
  // request answers left without a lane in the last cycle pack was ready,
  // and the cycles with pack ready that a snoop answer has gone without one
  logic        [NumPaths-1:0] req_waited_q;
  int unsigned                snp_starved_q[NumPaths];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_waited_q <= '0;
      for (int unsigned path = 0; path < NumPaths; path++) begin
        snp_starved_q[path] <= 0;
      end
    end else begin
      for (int unsigned path = 0; path < NumPaths; path++) begin
        if (cleanup_start_i) begin
          req_waited_q[path]  <= 1'b0;
          snp_starved_q[path] <= 0;
        end else if (path_ready[path]) begin
          req_waited_q[path] <= req_valid[path][0] && req_lanes[path] == '0;
          snp_starved_q[path] <= (snp_valid[path][0] && snp_lanes[path] == '0) ?
              snp_starved_q[path] + 1 : 0;
        end
      end
    end
  end

  for (genvar path = 0; path < NumPaths; path++) begin : g_order_check
    `THC_ASSERT(link_lanes_fit, 32'(req_lanes[path]) + 32'(snp_lanes[path]) <= TxLanes, clk_i,
                rst_ni)
    `THC_ASSERT(
        link_req_answer_bound,
        path_ready[path] && req_waited_q[path] && req_valid[path][0] |-> req_lanes[path] != '0,
        clk_i, rst_ni)
    `THC_ASSERT(link_snp_answer_bound, snp_starved_q[path] <= SnpAnswerWait, clk_i, rst_ni)
  end
`endif

endmodule
