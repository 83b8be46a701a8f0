// =============================================================================
// thc_out_trk.sv : tracker for local requests to peer homes
// =============================================================================

`include "thc_assert.svh"

module thc_out_trk
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_out_trk_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // die side, from fab_port
    input  logic       [  ReqLanes-1:0]              req_valid_i,
    input  fab_msg_t   [  ReqLanes-1:0]              req_i,
    input  logic       [  ReqLanes-1:0]              req_stream_i,
    output logic       [  ReqLanes-1:0]              req_ready_o,
    input  logic       [  RspLanes-1:0]              ack_valid_i,
    input  fab_msg_t   [  RspLanes-1:0]              ack_i,
    output logic       [  RspLanes-1:0]              ack_ready_o,
    input  logic       [  DatLanes-1:0]              wb_valid_i,
    input  fab_dat_t   [  DatLanes-1:0]              wb_i,
    output logic       [  DatLanes-1:0]              wb_ready_o,
    // die side, to fab_port
    output logic       [  RspLanes-1:0]              b2d_rsp_valid_o,
    output fab_msg_t   [  RspLanes-1:0]              b2d_rsp_o,
    input  logic       [  RspLanes-1:0]              b2d_rsp_ready_i,
    output logic       [  DatLanes-1:0]              b2d_dat_valid_o,
    output fab_dat_t   [  DatLanes-1:0]              b2d_dat_o,
    input  logic       [  DatLanes-1:0]              b2d_dat_ready_i,
    // link, to pack
    output logic       [NumStreams-1:0][TxLanes-1:0] pack_req_valid_o,
    output txn_msg_t   [NumStreams-1:0][TxLanes-1:0] pack_req_o,
    input  logic       [NumStreams-1:0]              pack_req_ready_i,
    output logic       [NumStreams-1:0][TxLanes-1:0] pack_rsp_valid_o,
    output txn_msg_t   [NumStreams-1:0][TxLanes-1:0] pack_rsp_o,
    input  logic       [NumStreams-1:0]              pack_rsp_ready_i,
    output logic       [NumStreams-1:0][TxLanes-1:0] pack_wdat_valid_o,
    output txn_dat_t   [NumStreams-1:0][TxLanes-1:0] pack_wdat_o,
    input  logic       [NumStreams-1:0]              pack_wdat_ready_i,
    // link, from unpack
    input  logic       [NumStreams-1:0][RxLanes-1:0] unpack_rsp_valid_i,
    input  txn_msg_t   [NumStreams-1:0][RxLanes-1:0] unpack_rsp_i,
    output logic       [NumStreams-1:0][RxLanes-1:0] unpack_rsp_ready_o,
    input  logic       [NumStreams-1:0]              unpack_rdat_valid_i,
    input  txn_dat_t   [NumStreams-1:0]              unpack_rdat_i,
    output logic       [NumStreams-1:0]              unpack_rdat_ready_o,
    // route
    output line_addr_t [  ReqLanes-1:0]              lookup_addr_o,
    input  logic       [  ReqLanes-1:0]              lookup_stream_i,
    input  logic       [  ReqLanes-1:0]              lookup_plane_i,
    input  epoch_t                                   epoch_i,
    output logic                                     old_open_o,
    output logic       [  OpenCntW-1:0]              old_count_o,
    output logic       [  OpenCntW-1:0]              open_count_o,
    // peer lost
    input  logic                                     peer_lost_i,
    input  logic                                     reject_i,
    output logic                                     cleanup_o,
    // errors
    output logic                                     err_unknown_id_o,
    output err_info_t                                err_unknown_info_o,
    output logic                                     err_bad_msg_o,
    output msg_type_e                                err_bad_mtype_o
);

  localparam int unsigned DieRspIn = 2 * NumStreams + NumStreams * ReqLanes;
  localparam int unsigned InReqCntW = $clog2(InReqDepth + 1);
  localparam int unsigned InWbCntW = $clog2(InWbDepth + 1);
  localparam int unsigned InAckCntW = $clog2(InAckDepth + 1);
  localparam int unsigned LinkReqCntW = $clog2(LinkReqDepth + 1);
  localparam int unsigned LinkAckCntW = $clog2(LinkAckDepth + 1);
  localparam int unsigned LinkWbCntW = $clog2(LinkWbDepth + 1);
  localparam int unsigned GrantW = 2;
  localparam int unsigned DieRspCntW = $clog2(DieRspDepth + 1);
  localparam int unsigned DieDatCntW = $clog2(DieDatDepth + 1);

  // input queues
  req_in_t      [  ReqLanes-1:0]                            req_entry;
  logic         [NumStreams-1:0][   ReqLanes-1:0]           req_push;
  logic         [NumStreams-1:0][  InReqCntW-1:0]           req_space;
  logic         [  DatLanes-1:0]                            wb_head_valid;
  fab_dat_t     [  DatLanes-1:0]                            wb_head;
  logic         [  InWbCntW-1:0]                            wb_space;
  logic         [           1:0]                            wb_pop;

  logic         [   TxLanes-1:0]                            ack_head_valid;
  ack_t         [  RspLanes-1:0]                            ack_entry;
  ack_t         [   TxLanes-1:0]                            ack_head;
  logic         [ InAckCntW-1:0]                            ack_space;
  logic         [           1:0]                            ack_pop;
  logic         [  RspLanes-1:0]                            ack_take;
  logic         [  RspLanes-1:0]                            ack_keep;
  ack_gen_t     [  RspLanes-1:0]                            ack_tag_gen;
  ack_gen_t                                                 ack_gen;
  logic                                                     ack_hold;

  // allocation
  logic         [NumStreams-1:0][            1:0]           avail;
  logic         [NumStreams-1:0][            1:0][RowW-1:0] free_row;
  logic         [NumStreams-1:0][            1:0]           alloc;
  entry_state_e [NumStreams-1:0][            1:0]           alloc_state;
  entry_t       [NumStreams-1:0][            1:0]           alloc_entry;
  logic         [NumStreams-1:0][            1:0]           stream_alloc_count;
  logic         [NumStreams-1:0][ LinkWbCntW-1:0]           wb_pending_q;
  logic         [NumStreams-1:0][     GrantW-1:0]           wb_granted;
  logic         [NumStreams-1:0][    WbOpenW-1:0]           wb_open_q;
  logic         [NumStreams-1:0][            1:0]           grant_room;
  logic         [           2:0]                            alloc_count;
  logic                                                     blocked;
  logic                                                     die_rsp_room;
  logic         [NumStreams-1:0][   ReqLanes-1:0]           intake_rsp_push;
  fab_msg_t     [NumStreams-1:0][   ReqLanes-1:0]           intake_rsp_msg;

  // output queues
  logic         [NumStreams-1:0][   ReqLanes-1:0]           link_req_push;
  txn_msg_t     [NumStreams-1:0][   ReqLanes-1:0]           link_req_msg;
  logic         [NumStreams-1:0][LinkReqCntW-1:0]           link_req_count;
  logic         [NumStreams-1:0][    TxLanes-1:0]           link_ack_push;
  txn_msg_t     [   TxLanes-1:0]                            link_ack_msg;
  logic         [NumStreams-1:0][LinkAckCntW-1:0]           link_ack_space;
  logic         [NumStreams-1:0][ LinkWbCntW-1:0]           link_wb_count;
  logic         [  DieRspIn-1:0]                            die_rsp_push;
  fab_msg_t     [  DieRspIn-1:0]                            die_rsp_msg;
  logic         [DieRspCntW-1:0]                            die_rsp_count;
  logic         [NumStreams-1:0]                            die_dat_push;
  fab_dat_t     [NumStreams-1:0]                            die_dat_msg;
  logic         [DieDatCntW-1:0]                            die_dat_count;
  logic                                                     die_room;

  // counts that no issue rule reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [ InAckCntW-1:0]                            ack_count;
  logic         [  InWbCntW-1:0]                            wb_count;
  logic         [DieRspCntW-1:0]                            die_rsp_space;
  logic         [DieDatCntW-1:0]                            die_dat_space;
  logic         [NumStreams-1:0][LinkReqCntW-1:0]           link_req_space;
  logic         [NumStreams-1:0][LinkAckCntW-1:0]           link_ack_count;
  logic         [NumStreams-1:0][ LinkWbCntW-1:0]           link_wb_space;
  /* verilator lint_on UNUSEDSIGNAL */

  // banks
  logic         [NumStreams-1:0]                            bank_wb_valid;
  logic         [NumStreams-1:0]                            bank_wb_ready;
  fab_dat_t     [NumStreams-1:0]                            bank_wb;
  logic         [NumStreams-1:0][            1:0]           bank_rsp_valid;
  fab_msg_t     [NumStreams-1:0][            1:0]           bank_rsp;
  logic         [NumStreams-1:0]                            bank_link_wb_valid;
  txn_dat_t     [NumStreams-1:0]                            bank_link_wb;
  logic         [NumStreams-1:0][            1:0]           free_valid;
  logic         [NumStreams-1:0][            1:0]           free_wb;
  epoch_t       [NumStreams-1:0][            1:0]           free_epoch;
  logic         [NumStreams-1:0]                            bank_lost;
  logic         [NumStreams-1:0]                            bank_ack;
  logic         [NumStreams-1:0][    RxLanes-1:0]           bank_rsp_ready;
  logic         [NumStreams-1:0]                            bank_rdat_ready;
  logic         [NumStreams-1:0]                            bank_unknown;
  logic         [NumStreams-1:0]                            bank_bad;
  err_info_t    [NumStreams-1:0]                            bank_unknown_info;
  msg_type_e    [NumStreams-1:0]                            bank_bad_mtype;

  // peer-lost walk
  logic                                                     lost_q;
  logic                                                     reject_q;
  logic                                                     ack_drop_q;
  logic                                                     walk_q;
  logic         [  BankIdxW-1:0]                            walk_index_q;


  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Taken lanes always start at lane 0, so the count is the highest one set.
  function automatic logic [2:0] count_lanes4(logic [3:0] lanes);
    return lanes[3] ? 3'd4 : lanes[2] ? 3'd3 : lanes[1] ? 3'd2 : lanes[0] ? 3'd1 : 3'd0;
  endfunction

  function automatic logic [1:0] count_lanes2(logic [1:0] lanes);
    return lanes[1] ? 2'd2 : lanes[0] ? 2'd1 : 2'd0;
  endfunction

  // ===========================================================================
  // Room in the output queues
  // ===========================================================================

  // Each stage issues only while its queue has room for everything already
  // in flight behind it, so no queue needs a ready.
  assign die_room = (die_rsp_count <= DieRspCntW'(DieRspIssueMax))
      && (die_dat_count <= DieDatCntW'(DieDatIssueMax));

  // ===========================================================================
  // Requests from the die
  // ===========================================================================

  // The stream of a request comes with it from fab_port's buffer, and its
  // plane is looked up on the way in, so the allocation starts from
  // registers. Each stream has its own queue, and a lane is ready while its
  // stream's queue has room for it and for the older lanes of the stream.
  always_comb begin
    for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
      logic [InReqCntW-1:0] ahead;
      ahead = '0;
      for (int unsigned older = 0; older < lane; older++) begin
        if (req_stream_i[older] == req_stream_i[lane]) begin
          ahead = ahead + 1'b1;
        end
      end
      req_ready_o[lane] = req_space[req_stream_i[lane]] > ahead;
      lookup_addr_o[lane] = req_i[lane].addr;
      req_entry[lane] = '{
          stream: req_stream_i[lane],
          plane: lookup_plane_i[lane],
          msg: req_i[lane]
      };
    end
  end

  always_comb begin
    req_push = '0;
    for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
      req_push[req_stream_i[lane]][lane] = req_valid_i[lane] && req_ready_o[lane];
    end
  end

  // ===========================================================================
  // Allocation, per stream
  // ===========================================================================

  assign blocked      = reject_q || lost_q || walk_q;
  assign die_rsp_room = die_rsp_count <= DieRspCntW'(DieRspIssueMax);

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_intake
    thc_out_trk_intake #(
        .Stream(1'(stream))
    ) u_intake (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .push_i       (req_push[stream]),
        .push_data_i  (req_entry),
        .space_o      (req_space[stream]),
        .blocked_i    (blocked),
        .die_room_i   (die_rsp_room),
        .link_room_i  (link_req_count[stream] <= LinkReqCntW'(LinkReqIssueMax)),
        .grant_room_i (grant_room[stream]),
        .epoch_i      (epoch_i),
        .avail_i      (avail[stream]),
        .free_row_i   (free_row[stream]),
        .alloc_o      (alloc[stream]),
        .alloc_state_o(alloc_state[stream]),
        .alloc_entry_o(alloc_entry[stream]),
        .link_push_o  (link_req_push[stream]),
        .link_msg_o   (link_req_msg[stream]),
        .die_push_o   (intake_rsp_push[stream]),
        .die_msg_o    (intake_rsp_msg[stream]),
        .grant_count_o(wb_granted[stream]),
        .alloc_count_o(stream_alloc_count[stream])
    );
  end

  always_comb begin
    alloc_count = '0;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      alloc_count = alloc_count + 3'(stream_alloc_count[stream]);
    end
  end

  // The two result ports of each bank share the die response queue with the
  // grants and refusals of both streams.
  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned port = 0; port < 2; port++) begin
        die_rsp_push[2*stream+port] = bank_rsp_valid[stream][port];
        die_rsp_msg[2*stream+port]  = bank_rsp[stream][port];
      end
      for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
        die_rsp_push[2*NumStreams+stream*ReqLanes+lane] = intake_rsp_push[stream][lane];
        die_rsp_msg[2*NumStreams+stream*ReqLanes+lane]  = intake_rsp_msg[stream][lane];
      end
    end
  end

  // ===========================================================================
  // Places for granted writeback lines
  // ===========================================================================

  // A line holds its place from the grant until the bank passes it to the
  // link queue or discards it, and then while it sits in the link queue. The
  // die's WB_DATA therefore never waits for link credits, which would hold up
  // snoop data behind it on the die data channel.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_pending_q <= '0;
    end else begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        wb_pending_q[stream] <= wb_pending_q[stream] + LinkWbCntW'(wb_granted[stream])
            - LinkWbCntW'(bank_link_wb_valid[stream] || bank_rsp_valid[stream][1]);
      end
    end
  end

  // ===========================================================================
  // Open writebacks
  // ===========================================================================

  // Grants a stream may make in a cycle, up to two, each with a free line
  // place and room under WbOpenMax. Both come from registers as counts, so
  // the allocation only counts them down.
  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      logic [LinkWbCntW:0] used;
      logic [         1:0] places;
      logic [         1:0] opens;
      used = (LinkWbCntW + 1)'(link_wb_count[stream]) + (LinkWbCntW + 1)'(wb_pending_q[stream]);
      if (32'(used) + 2 <= LinkWbDepth) begin
        places = 2'd2;
      end else if (32'(used) + 1 <= LinkWbDepth) begin
        places = 2'd1;
      end else begin
        places = 2'd0;
      end
      if (32'(wb_open_q[stream]) + 2 <= WbOpenMax) begin
        opens = 2'd2;
      end else if (32'(wb_open_q[stream]) + 1 <= WbOpenMax) begin
        opens = 2'd1;
      end else begin
        opens = 2'd0;
      end
      grant_room[stream] = (places < opens) ? places : opens;
    end
  end

  // Entries of granted writebacks, per stream, from the grant until the
  // entry is freed. A free counts a cycle after the entry's state, which errs
  // on the safe side.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_open_q <= '0;
    end else begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        wb_open_q[stream] <= wb_open_q[stream] + WbOpenW'(wb_granted[stream])
            - WbOpenW'(free_wb[stream][0]) - WbOpenW'(free_wb[stream][1]);
      end
    end
  end

  // ===========================================================================
  // Writeback data from the die
  // ===========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < DatLanes; lane++) begin
      wb_ready_o[lane] = wb_space > InWbCntW'(lane);
    end
  end

  thc_fab_port_queue #(
      .Depth   (InWbDepth),
      .Width   ($bits(fab_dat_t)),
      .InLanes (DatLanes),
      .OutLanes(DatLanes),
      .Packed  (1'b1)
  ) u_wb_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (wb_valid_i & wb_ready_o),
      .push_data_i (wb_i),
      .head_valid_o(wb_head_valid),
      .head_o      (wb_head),
      .pop_i       (wb_pop),
      .count_o     (wb_count),
      .space_o     (wb_space)
  );

  // one writeback per bank and cycle, in order
  always_comb begin
    logic [NumStreams-1:0] used;
    logic                  older;
    used          = '0;
    older         = 1'b1;
    wb_pop        = '0;
    bank_wb_valid = '0;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      bank_wb[stream] = wb_head[0];
    end
    for (int unsigned lane = 0; lane < DatLanes; lane++) begin
      logic bank;
      bank = wb_head[lane].hdr.tag[OutIdW-1];
      if (wb_head_valid[lane] && older && !used[bank] && bank_wb_ready[bank]) begin
        bank_wb_valid[bank] = 1'b1;
        bank_wb[bank]       = wb_head[lane];
        used[bank]          = 1'b1;
        wb_pop              = wb_pop + 1'b1;
      end else begin
        older = 1'b0;
      end
    end
  end

  // ===========================================================================
  // COMP_ACK from the die
  // ===========================================================================

  // The tag is the handle {generation, k} of the completion, and k, the
  // peer's table entry, goes on to the link. Its stream is worked out on the
  // way into the queue, which keeps the hash off the path from the queue to
  // the link queues. From the peer-lost pulse until reject_i falls, the input
  // queue and the link queues are held empty, so every COMP_ACK is taken and
  // dropped and fab_port returns its credit. A kept one would hold a die rsp
  // credit that in_trk's cleanup needs for the homes' answers. Later, a
  // COMP_ACK of an older generation is taken and dropped in the same way.
  always_comb begin
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      ack_ready_o[lane] = ack_space > InAckCntW'(lane);
      ack_entry[lane] = '{
          stream: stream_of(ack_i[lane].addr),
          addr: ack_i[lane].addr,
          id: msg_id_t'(ack_i[lane].tag[AckIdW-1:0])
      };
      ack_tag_gen[lane] = ack_i[lane].tag[FabTagW-1:AckIdW];
    end
  end

  assign ack_take = ack_valid_i & ack_ready_o;

  thc_out_trk_ack u_ack (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .lost_i    (lost_q),
      .give_i    (bank_ack),
      .take_i    (ack_take),
      .take_gen_i(ack_tag_gen),
      .gen_o     (ack_gen),
      .keep_o    (ack_keep),
      .hold_o    (ack_hold)
  );

  // Dropped lanes leave gaps, so the queue places each pushed lane itself.
  thc_fab_port_queue #(
      .Depth   (InAckDepth),
      .Width   ($bits(ack_t)),
      .InLanes (RspLanes),
      .OutLanes(TxLanes),
      .Packed  (1'b0)
  ) u_ack_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (ack_drop_q),
      .push_i      (ack_take & ack_keep),
      .push_data_i (ack_entry),
      .head_valid_o(ack_head_valid),
      .head_o      (ack_head),
      .pop_i       (ack_pop),
      .count_o     (ack_count),
      .space_o     (ack_space)
  );

  always_comb begin
    logic [NumStreams-1:0][LinkAckCntW-1:0] used;
    logic                                   older;
    used          = '0;
    older         = 1'b1;
    ack_pop       = '0;
    link_ack_push = '0;
    link_ack_msg  = '0;
    for (int unsigned lane = 0; lane < TxLanes; lane++) begin
      logic stream;
      stream                       = ack_head[lane].stream;
      link_ack_msg[lane].mtype     = MSG_COMP_ACK;
      link_ack_msg[lane].body.addr = ack_head[lane].addr;
      link_ack_msg[lane].body.id_a = ack_head[lane].id;
      if (ack_head_valid[lane] && older && used[stream] < link_ack_space[stream]) begin
        link_ack_push[stream][lane] = 1'b1;
        used[stream]                = used[stream] + 1'b1;
        ack_pop                     = ack_pop + 1'b1;
      end else begin
        older = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  // A writeback line already holds its place in the link queue of its
  // stream, so the writeback stage waits only for the die queues and never
  // holds up the lines of the other stream. While ack_hold is up the banks
  // take no answer from the peer.
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_bank
    assign unpack_rsp_ready_o[stream]  = ack_hold ? '0 : bank_rsp_ready[stream];
    assign unpack_rdat_ready_o[stream] = bank_rdat_ready[stream] && !ack_hold;

    thc_out_trk_bank #(
        .Bank(1'(stream))
    ) u_bank (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .flush_i           (lost_q),
        .alloc_avail_o     (avail[stream]),
        .alloc_row_o       (free_row[stream]),
        .alloc_i           (alloc[stream]),
        .alloc_state_i     (alloc_state[stream]),
        .alloc_entry_i     (alloc_entry[stream]),
        .rsp_valid_i       (ack_hold ? '0 : unpack_rsp_valid_i[stream]),
        .rsp_i             (unpack_rsp_i[stream]),
        .rsp_ready_o       (bank_rsp_ready[stream]),
        .rdat_valid_i      (unpack_rdat_valid_i[stream] && !ack_hold),
        .rdat_i            (unpack_rdat_i[stream]),
        .rdat_ready_o      (bank_rdat_ready[stream]),
        .wb_valid_i        (bank_wb_valid[stream]),
        .wb_i              (bank_wb[stream]),
        .wb_ready_o        (bank_wb_ready[stream]),
        .wb_room_i         (die_room),
        .cleanup_i         (walk_q || lost_q),
        .walk_valid_i      (walk_q),
        .walk_index_i      (walk_index_q),
        .die_room_i        (die_room),
        .ack_gen_i         (ack_gen),
        .die_rsp_valid_o   (bank_rsp_valid[stream]),
        .die_rsp_o         (bank_rsp[stream]),
        .die_dat_valid_o   (die_dat_push[stream]),
        .die_dat_o         (die_dat_msg[stream]),
        .die_ack_o         (bank_ack[stream]),
        .link_wb_valid_o   (bank_link_wb_valid[stream]),
        .link_wb_o         (bank_link_wb[stream]),
        .free_valid_o      (free_valid[stream]),
        .free_wb_o         (free_wb[stream]),
        .free_epoch_o      (free_epoch[stream]),
        .lost_o            (bank_lost[stream]),
        .err_unknown_id_o  (bank_unknown[stream]),
        .err_unknown_info_o(bank_unknown_info[stream]),
        .err_bad_msg_o     (bank_bad[stream]),
        .err_bad_mtype_o   (bank_bad_mtype[stream])
    );

  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_unknown_id_o   <= 1'b0;
      err_unknown_info_o <= '0;
      err_bad_msg_o      <= 1'b0;
      err_bad_mtype_o    <= MSG_NONE;
    end else begin
      err_unknown_id_o   <= (bank_unknown != '0);
      err_unknown_info_o <= bank_unknown[0] ? bank_unknown_info[0] : bank_unknown_info[1];
      err_bad_msg_o      <= (bank_bad != '0);
      err_bad_mtype_o    <= bank_bad[0] ? bank_bad_mtype[0] : bank_bad_mtype[1];
    end
  end

  // ===========================================================================
  // Messages for the die
  // ===========================================================================

  thc_fab_port_queue #(
      .Depth   (DieRspDepth),
      .Width   ($bits(fab_msg_t)),
      .InLanes (DieRspIn),
      .OutLanes(RspLanes)
  ) u_die_rsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (die_rsp_push),
      .push_data_i (die_rsp_msg),
      .head_valid_o(b2d_rsp_valid_o),
      .head_o      (b2d_rsp_o),
      .pop_i       (count_lanes4(b2d_rsp_valid_o & b2d_rsp_ready_i)),
      .count_o     (die_rsp_count),
      .space_o     (die_rsp_space)
  );

  thc_fab_port_lines #(
      .Depth(DieDatDepth),
      .Width($bits(fab_dat_t)),
      .Lanes(DatLanes)
  ) u_die_dat (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (die_dat_push),
      .push_data_i (die_dat_msg),
      .head_valid_o(b2d_dat_valid_o),
      .head_o      (b2d_dat_o),
      .pop_i       (count_lanes2(b2d_dat_valid_o & b2d_dat_ready_i)),
      .count_o     (die_dat_count),
      .space_o     (die_dat_space)
  );

  // ===========================================================================
  // Messages for the link, per stream
  // ===========================================================================

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_link
    thc_fab_port_queue #(
        .Depth   (LinkReqDepth),
        .Width   ($bits(txn_msg_t)),
        .InLanes (ReqLanes),
        .OutLanes(TxLanes)
    ) u_link_req (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (lost_q),
        .push_i      (link_req_push[stream]),
        .push_data_i (link_req_msg[stream]),
        .head_valid_o(pack_req_valid_o[stream]),
        .head_o      (pack_req_o[stream]),
        .pop_i       (pack_req_ready_i[stream] ? count_lanes2(pack_req_valid_o[stream]) : '0),
        .count_o     (link_req_count[stream]),
        .space_o     (link_req_space[stream])
    );

    thc_fab_port_queue #(
        .Depth   (LinkAckDepth),
        .Width   ($bits(txn_msg_t)),
        .InLanes (TxLanes),
        .OutLanes(TxLanes)
    ) u_link_ack (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (ack_drop_q),
        .push_i      (link_ack_push[stream]),
        .push_data_i (link_ack_msg),
        .head_valid_o(pack_rsp_valid_o[stream]),
        .head_o      (pack_rsp_o[stream]),
        .pop_i       (pack_rsp_ready_i[stream] ? count_lanes2(pack_rsp_valid_o[stream]) : '0),
        .count_o     (link_ack_count[stream]),
        .space_o     (link_ack_space[stream])
    );

    thc_fab_port_queue #(
        .Depth   (LinkWbDepth),
        .Width   ($bits(txn_dat_t)),
        .InLanes (1),
        .OutLanes(TxLanes)
    ) u_link_wb (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (lost_q),
        .push_i      (bank_link_wb_valid[stream]),
        .push_data_i (bank_link_wb[stream]),
        .head_valid_o(pack_wdat_valid_o[stream]),
        .head_o      (pack_wdat_o[stream]),
        .pop_i       (pack_wdat_ready_i[stream] ? count_lanes2(pack_wdat_valid_o[stream]) : '0),
        .count_o     (link_wb_count[stream]),
        .space_o     (link_wb_space[stream])
    );
  end

  // ===========================================================================
  // Peer-lost walk
  // ===========================================================================

  // Both inputs act a cycle late, which keeps them off the allocation path.
  // The COMP_ACK drop covers both, in a flop of its own.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q     <= 1'b0;
      reject_q   <= 1'b0;
      ack_drop_q <= 1'b0;
    end else begin
      lost_q     <= peer_lost_i;
      reject_q   <= reject_i;
      ack_drop_q <= peer_lost_i || reject_i;
    end
  end

  // Both banks visit one entry each per cycle. A writeback that waits for its
  // data keeps cleanup_o up until the data has come and been discarded.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q       <= 1'b0;
      walk_index_q <= '0;
    end else if (lost_q) begin
      walk_q       <= 1'b1;
      walk_index_q <= '0;
    end else if (walk_q && die_room) begin
      walk_index_q <= walk_index_q + 1'b1;
      if (walk_index_q == BankIdxW'(BankEntries - 1)) begin
        walk_q <= 1'b0;
      end
    end
  end

  assign cleanup_o = walk_q || (bank_lost != '0);

  // ===========================================================================
  // Open entries per epoch
  // ===========================================================================

  thc_out_trk_open u_open (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .epoch_i      (epoch_i),
      .alloc_count_i(alloc_count),
      .free_valid_i (free_valid),
      .free_epoch_i (free_epoch),
      .old_open_o   (old_open_o),
      .old_count_o  (old_count_o),
      .open_count_o (open_count_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar lane = 0; lane < ReqLanes; lane++) begin : g_lane_check
    `THC_ASSERT(out_trk_stream_carried,
                req_valid_i[lane] |-> req_stream_i[lane] == lookup_stream_i[lane], clk_i, rst_ni)
    `THC_ASSERT(out_trk_stream_hash,
                req_valid_i[lane] |-> req_stream_i[lane] == stream_of(req_i[lane].addr), clk_i,
                rst_ni)
  end
  `THC_ASSERT(
      out_trk_b2d_in_order,
      (b2d_rsp_ready_i & (b2d_rsp_ready_i + 1'b1)) == '0 && (b2d_dat_ready_i & (b2d_dat_ready_i + 1'b1)) == '0,
      clk_i, rst_ni)
  `THC_ASSERT(out_trk_peer_lost_once, lost_q |-> !walk_q, clk_i, rst_ni)
  `THC_ASSERT(out_trk_ack_drop_window, ack_drop_q == (lost_q || reject_q), clk_i, rst_ni)
  `THC_ASSERT(out_trk_ack_drop_taken, ack_drop_q && $past(ack_drop_q) |-> ack_ready_o == '1, clk_i,
              rst_ni)
  `THC_ASSERT(out_trk_ack_drop_silent, ack_drop_q && $past(ack_drop_q) |-> pack_rsp_valid_o == '0,
              clk_i, rst_ni)
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_check
    `THC_ASSERT(out_trk_wb_places,
                (LinkWbCntW + 1)'(link_wb_count[stream]) + (LinkWbCntW + 1)'(wb_pending_q[stream])
                <= (LinkWbCntW + 1)'(LinkWbDepth),
                clk_i, rst_ni)
    `THC_ASSERT(out_trk_wb_line_placed, bank_link_wb_valid[stream] |-> wb_pending_q[stream] != '0,
                clk_i, rst_ni)
    `THC_ASSERT(out_trk_wb_open_bound, 32'(wb_open_q[stream]) <= WbOpenMax, clk_i, rst_ni)
    `THC_ASSERT(out_trk_wb_open_freed,
                wb_open_q[stream] >= WbOpenW'(free_wb[stream][0]) + WbOpenW'(free_wb[stream][1]),
                clk_i, rst_ni)
  end
  `THC_ASSERT_KNOWN(out_trk_outputs_known, {b2d_rsp_valid_o, b2d_dat_valid_o, pack_req_valid_o,
                                            pack_rsp_valid_o, pack_wdat_valid_o, cleanup_o}, clk_i,
                    rst_ni)

endmodule
