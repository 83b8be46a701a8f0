// =============================================================================
// thc_once_formal.sv : out_trk between an abstract die and peer
// =============================================================================

// Every input of out_trk is free within the rules of its neighbours. The die
// sends reads, upgrades and writebacks on tags of TagW bits over addresses of
// AddrW bits, which reach both streams. The peer may answer any owed entry in
// any order and after any time, and the epoch may change in any cycle, which
// covers every failover and restore. The exactly-once checker is bound into
// out_trk and holds the rules of the die and the peer as assumptions.
module thc_once_formal
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_out_trk_pkg::*;
#(
    parameter int unsigned TagW  = 3,
    parameter int unsigned AddrW = 2
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    // the one tag the checker follows, any value, held
    input fab_tag_t                                 watch_i,
    // die
    input logic     [     ReqLanes-1:0]             req_valid_i,
    input logic     [     ReqLanes-1:0][       1:0] req_op_i,
    input logic     [     ReqLanes-1:0][ AddrW-1:0] req_addr_i,
    input logic     [     ReqLanes-1:0][  TagW-1:0] req_tag_i,
    input logic     [     ReqLanes-1:0]             req_dirty_i,
    input logic     [     ReqLanes-1:0]             lookup_plane_i,
    input logic     [     DatLanes-1:0]             wb_valid_i,
    input logic     [     DatLanes-1:0][OutIdW-1:0] wb_index_i,
    input logic     [     RspLanes-1:0]             b2d_rsp_ready_i,
    input logic     [     DatLanes-1:0]             b2d_dat_ready_i,
    // COMP_ACK lanes the die offers in the timed environment
    input logic     [     RspLanes-1:0]             ack_valid_i,
    // link
    input logic     [   NumStreams-1:0]             pack_req_ready_i,
    input logic     [   NumStreams-1:0]             pack_rsp_ready_i,
    input logic     [   NumStreams-1:0]             pack_wdat_ready_i,
    input logic     [   NumStreams-1:0]             rsp_valid_i,
    input logic     [   NumStreams-1:0]             rsp_error_i,
    input logic     [   NumStreams-1:0][OutIdW-1:0] rsp_index_i,
    input logic     [   NumStreams-1:0]             rdat_valid_i,
    input logic     [   NumStreams-1:0][OutIdW-1:0] rdat_index_i,
    // the peer's choices in the timed environment
    input logic     [OutTrkEntries-1:0]             peer_push_i,
    input logic     [OutTrkEntries-1:0]             peer_data_i,
    input logic     [OutTrkEntries-1:0]             peer_error_i,
    // route and peer lost
    input epoch_t                                   epoch_i,
    input logic                                     peer_lost_i,
    input logic                                     reject_i
);

  // ===========================================================================
  // Die messages
  // ===========================================================================

  fab_msg_t   [ReqLanes-1:0] req;
  logic       [ReqLanes-1:0] req_ready;
  line_addr_t [ReqLanes-1:0] lookup_addr;
  logic       [ReqLanes-1:0] lookup_stream;
  fab_dat_t   [DatLanes-1:0] wb;
  logic       [DatLanes-1:0] wb_ready;
  logic       [RspLanes-1:0] b2d_rsp_valid;
  fab_msg_t   [RspLanes-1:0] b2d_rsp;
  logic       [DatLanes-1:0] b2d_dat_valid;
  fab_dat_t   [DatLanes-1:0] b2d_dat;
  logic       [RspLanes-1:0] ack_valid;
  fab_msg_t   [RspLanes-1:0] ack;
  logic       [RspLanes-1:0] ack_ready;

  always_comb begin
    for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
      req[lane] = '0;
      req[lane].op = fab_op_e'({2'b00, req_op_i[lane]});
      req[lane].addr = line_addr_t'(req_addr_i[lane]);
      req[lane].tag = fab_tag_t'(req_tag_i[lane]);
      req[lane].state = (req_op_i[lane] == 2'(FOP_WB)) ? (req_dirty_i[lane] ? ST_M : ST_O) : ST_I;
      lookup_stream[lane] = stream_of(lookup_addr[lane]);
    end
    for (int unsigned lane = 0; lane < DatLanes; lane++) begin
      wb[lane]         = '0;
      wb[lane].hdr.op  = FOP_WB_DATA;
      wb[lane].hdr.tag = fab_tag_t'(wb_index_i[lane]);
    end
  end

  // ===========================================================================
  // Peer answers
  // ===========================================================================

  logic     [NumStreams-1:0][RxLanes-1:0] unpack_rsp_valid;
  txn_msg_t [NumStreams-1:0][RxLanes-1:0] unpack_rsp;
  txn_dat_t [NumStreams-1:0]              unpack_rdat;

  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      unpack_rsp_valid[stream]          = '0;
      unpack_rsp_valid[stream][0]       = rsp_valid_i[stream];
      unpack_rsp[stream]                = '0;
      unpack_rsp[stream][0].mtype       = rsp_error_i[stream] ? MSG_ERR_RSP : MSG_COMP;
      unpack_rsp[stream][0].body.id_a   = msg_id_t'(rsp_index_i[stream]);
      unpack_rdat[stream]               = '0;
      unpack_rdat[stream].msg.mtype     = MSG_COMP_DATA;
      unpack_rdat[stream].msg.body.id_a = msg_id_t'(rdat_index_i[stream]);
    end
  end

  // ===========================================================================
  // Tracker
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NumStreams-1:0][TxLanes-1:0] pack_req_valid;
  txn_msg_t  [NumStreams-1:0][TxLanes-1:0] pack_req;
  logic      [NumStreams-1:0][TxLanes-1:0] pack_rsp_valid;
  txn_msg_t  [NumStreams-1:0][TxLanes-1:0] pack_rsp;
  logic      [NumStreams-1:0][TxLanes-1:0] pack_wdat_valid;
  txn_dat_t  [NumStreams-1:0][TxLanes-1:0] pack_wdat;
  logic      [NumStreams-1:0][RxLanes-1:0] unpack_rsp_ready;
  logic      [NumStreams-1:0]              unpack_rdat_ready;
  logic                                    old_open;
  logic      [  OpenCntW-1:0]              old_count;
  logic      [  OpenCntW-1:0]              open_count;
  logic                                    cleanup;
  logic                                    err_unknown_id;
  logic                                    err_bad_msg;
  err_info_t                               err_unknown_info;
  msg_type_e                               err_bad_mtype;
  /* verilator lint_on UNUSEDSIGNAL */

  thc_out_trk u_out_trk (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (req_valid_i),
      .req_i              (req),
      .req_stream_i       (lookup_stream),
      .req_ready_o        (req_ready),
      .ack_valid_i        (ack_valid),
      .ack_i              (ack),
      .ack_ready_o        (ack_ready),
      .wb_valid_i         (wb_valid_i),
      .wb_i               (wb),
      .wb_ready_o         (wb_ready),
      .b2d_rsp_valid_o    (b2d_rsp_valid),
      .b2d_rsp_o          (b2d_rsp),
      .b2d_rsp_ready_i    (b2d_rsp_ready_i),
      .b2d_dat_valid_o    (b2d_dat_valid),
      .b2d_dat_o          (b2d_dat),
      .b2d_dat_ready_i    (b2d_dat_ready_i),
      .pack_req_valid_o   (pack_req_valid),
      .pack_req_o         (pack_req),
      .pack_req_ready_i   (pack_req_ready_i),
      .pack_rsp_valid_o   (pack_rsp_valid),
      .pack_rsp_o         (pack_rsp),
      .pack_rsp_ready_i   (pack_rsp_ready_i),
      .pack_wdat_valid_o  (pack_wdat_valid),
      .pack_wdat_o        (pack_wdat),
      .pack_wdat_ready_i  (pack_wdat_ready_i),
      .unpack_rsp_valid_i (unpack_rsp_valid),
      .unpack_rsp_i       (unpack_rsp),
      .unpack_rsp_ready_o (unpack_rsp_ready),
      .unpack_rdat_valid_i(rdat_valid_i),
      .unpack_rdat_i      (unpack_rdat),
      .unpack_rdat_ready_o(unpack_rdat_ready),
      .lookup_addr_o      (lookup_addr),
      .lookup_stream_i    (lookup_stream),
      .lookup_plane_i     (lookup_plane_i),
      .epoch_i            (epoch_i),
      .old_open_o         (old_open),
      .old_count_o        (old_count),
      .open_count_o       (open_count),
      .peer_lost_i        (peer_lost_i),
      .reject_i           (reject_i),
      .cleanup_o          (cleanup),
      .err_unknown_id_o   (err_unknown_id),
      .err_unknown_info_o (err_unknown_info),
      .err_bad_msg_o      (err_bad_msg),
      .err_bad_mtype_o    (err_bad_mtype)
  );

`ifndef THC_ONCE_TIMED
  // the die sends no COMP_ACK
  assign ack_valid = '0;
  assign ack       = '0;
`endif

  // ===========================================================================
  // Environment
  // ===========================================================================

`ifdef FORMAL
  // reset once at the start, then never again
  logic     init_q = 1'b1;
  logic     lost_q;
  logic     reject_q;
  fab_tag_t watch_q;

  always_ff @(posedge clk_i) begin
    init_q   <= 1'b0;
    lost_q   <= peer_lost_i;
    reject_q <= reject_i;
    watch_q  <= watch_i;
  end

  always_comb begin
    assume (rst_ni == !init_q);
    if (!init_q) begin
      assume (watch_i == watch_q);
    end
    // valid lanes from lane 0, ready lanes a prefix
    assume (req_valid_i[0] || !req_valid_i[1]);
    assume (wb_valid_i[0] || !wb_valid_i[1]);
    for (int unsigned lane = 1; lane < RspLanes; lane++) begin
      assume (b2d_rsp_ready_i[lane-1] || !b2d_rsp_ready_i[lane]);
    end
    assume (b2d_dat_ready_i[0] || !b2d_dat_ready_i[1]);
    // the die sends no WB_GRANT, snoop or answer on the request channel
    for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
      assume (req_op_i[lane] <= 2'(FOP_WB));
    end
    // A peer loss comes while new requests are refused and no walk runs.
    // Requests stay refused until the walk and its discards are done.
    if (rst_ni && !init_q) begin
      if (peer_lost_i) begin
        assume (reject_i && !lost_q && !cleanup);
      end
      if (reject_q && !reject_i) begin
        assume (!lost_q && !cleanup);
      end
    end
  end

`ifdef THC_ONCE_TIMED
  // ===========================================================================
  // Timed neighbours
  // ===========================================================================

  // The peer puts the answer of every message into its stream's response or
  // data queue within PeerBound cycles of the send, in any order, and the
  // link delivers each queue in order. The die takes each head of a die
  // queue within DieBound cycles and sends the lines in grant order, each
  // within DieBound cycles of its grant. It sends the COMP_ACK of every
  // completion that needs one, in completion order, each within DieBound
  // cycles of taking the completion. Pack takes each head within LinkBound
  // cycles. A request is refused only from a peer loss on.
  localparam int unsigned Entries = OutTrkEntries;
  localparam int unsigned LinkBound = `THC_ONCE_LINK_BOUND;
  localparam int unsigned PeerBound = `THC_ONCE_PEER_BOUND;
  localparam int unsigned DieBound = `THC_ONCE_DIE_BOUND;
  localparam int unsigned PeerCntW = $clog2(BankEntries + 1);
  localparam int unsigned LineCntW = $clog2(Entries + 1);
  localparam int unsigned HeldAcks = DieRspDepth + DieDatDepth;
  localparam int unsigned HeldCntW = $clog2(HeldAcks + 1);
  localparam int unsigned HeldAgeW = $clog2(DieBound + 1);
  localparam int unsigned PackWaitW = $clog2(LinkBound + 1);

  typedef logic [BankIdxW-1:0] local_t;
  typedef logic [OutIdW-1:0] index_t;

  logic     [NumStreams-1:0][          1:0][BankEntries-1:0] peer_slot_q;
  local_t   [NumStreams-1:0][          1:0][BankEntries-1:0] peer_index_q;
  logic     [NumStreams-1:0][          1:0][BankEntries-1:0] peer_err_q;
  logic     [NumStreams-1:0][          1:0][   PeerCntW-1:0] peer_count_q;
  logic     [   Entries-1:0]                                 queued_q;
  index_t   [   Entries-1:0]                                 line_q;
  logic     [  LineCntW-1:0]                                 line_count_q;
  fab_tag_t [  HeldAcks-1:0]                                 held_handle_q;
  logic     [  HeldAcks-1:0][    AddrW-1:0]                  held_addr_q;
  logic     [  HeldAcks-1:0][ HeldAgeW-1:0]                  held_age_q;
  logic     [  HeldCntW-1:0]                                 held_count_q;
  logic                                                      held_over_q;
  logic     [NumStreams-1:0][PackWaitW-1:0]                  ack_wait_q;

  // peer queues, one per stream for responses (0) and one for data (1)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_slot_q  <= '0;
      peer_index_q <= '0;
      peer_err_q   <= '0;
      peer_count_q <= '0;
      queued_q     <= '0;
    end else if (peer_lost_i) begin
      peer_count_q <= '0;
      queued_q     <= '0;
    end else begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        for (int unsigned port = 0; port < 2; port++) begin
          logic   [   PeerCntW-1:0] count;
          local_t [BankEntries-1:0] index;
          logic   [BankEntries-1:0] err;
          logic                     taken;
          taken = (port == 0) ? (rsp_valid_i[stream] && unpack_rsp_ready[stream][0])
                              : (rdat_valid_i[stream] && unpack_rdat_ready[stream]);
          count = peer_count_q[stream][port];
          index = peer_index_q[stream][port];
          err = peer_err_q[stream][port];
          if (taken) begin
            queued_q[{1'(stream), index[0]}] <= 1'b0;
            for (int unsigned slot = 0; slot + 1 < BankEntries; slot++) begin
              index[slot] = index[slot+1];
              err[slot]   = err[slot+1];
            end
            count = count - 1'b1;
          end
          for (int unsigned entry = 0; entry < BankEntries; entry++) begin
            if (peer_push_i[stream*BankEntries+entry] && peer_data_i[stream*BankEntries+entry] == 1'(port)) begin
              index[count[BankIdxW-1:0]] = local_t'(entry);
              err[count[BankIdxW-1:0]]   = peer_error_i[stream*BankEntries+entry];
              queued_q[stream*BankEntries+entry] <= 1'b1;
              count = count + 1'b1;
            end
          end
          peer_count_q[stream][port] <= count;
          peer_index_q[stream][port] <= index;
          peer_err_q[stream][port]   <= err;
        end
      end
    end
  end

  // lines in grant order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q       <= '0;
      line_count_q <= '0;
    end else begin
      logic   [LineCntW-1:0] count;
      index_t [ Entries-1:0] index;
      count = line_count_q;
      index = line_q;
      for (int unsigned lane = 0; lane < DatLanes; lane++) begin
        if (wb_valid_i[lane] && wb_ready[lane]) begin
          for (int unsigned slot = 0; slot + 1 < Entries; slot++) begin
            index[slot] = index[slot+1];
          end
          count = count - 1'b1;
        end
      end
      for (int unsigned lane = 0; lane < RspLanes; lane++) begin
        if (b2d_rsp_valid[lane] && b2d_rsp_ready_i[lane] && b2d_rsp[lane].op == FOP_WB_GRANT) begin
          index[count[OutIdW-1:0]] = index_t'(b2d_rsp[lane].ack_id);
          count = count + 1'b1;
        end
      end
      line_q       <= index;
      line_count_q <= count;
    end
  end

  // COMP_ACKs the die holds, oldest first. A COMP needs one only for an
  // upgrade, which the die knows from its own tag, so in this environment an
  // upgrade always has the top tag bit set and no other request has. The
  // queue has the room of both die queues, and die_acks_room checks that it
  // never runs over.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_handle_q <= '0;
      held_addr_q   <= '0;
      held_age_q    <= '0;
      held_count_q  <= '0;
      held_over_q   <= 1'b0;
    end else begin
      fab_tag_t [         HeldAcks-1:0]               handle;
      logic     [         HeldAcks-1:0][   AddrW-1:0] addr;
      logic     [         HeldAcks-1:0][HeldAgeW-1:0] age;
      logic     [         HeldCntW-1:0]               count;
      logic                                           over;
      logic     [RspLanes+DatLanes-1:0]               needs;
      fab_msg_t [RspLanes+DatLanes-1:0]               done;
      handle = held_handle_q;
      addr   = held_addr_q;
      count  = held_count_q;
      over   = held_over_q;
      for (int unsigned slot = 0; slot < HeldAcks; slot++) begin
        age[slot] = (held_age_q[slot] == HeldAgeW'(DieBound)) ? held_age_q[slot]
                                                              : held_age_q[slot] + 1'b1;
      end

      // sent and taken, from the head
      for (int unsigned lane = 0; lane < RspLanes; lane++) begin
        if (ack_valid[lane] && ack_ready[lane]) begin
          for (int unsigned slot = 0; slot + 1 < HeldAcks; slot++) begin
            handle[slot] = handle[slot+1];
            addr[slot]   = addr[slot+1];
            age[slot]    = age[slot+1];
          end
          count = count - 1'b1;
        end
      end

      // completions that carry a handle
      for (int unsigned lane = 0; lane < RspLanes; lane++) begin
        needs[lane] = b2d_rsp_valid[lane] && b2d_rsp_ready_i[lane] && b2d_rsp[lane].op == FOP_COMP
            && b2d_rsp[lane].tag[TagW-1];
        done[lane] = b2d_rsp[lane];
      end
      for (int unsigned lane = 0; lane < DatLanes; lane++) begin
        needs[RspLanes+lane] = b2d_dat_valid[lane] && b2d_dat_ready_i[lane]
            && b2d_dat[lane].hdr.op == FOP_COMP_DATA;
        done[RspLanes+lane] = b2d_dat[lane].hdr;
      end
      for (int unsigned lane = 0; lane < RspLanes + DatLanes; lane++) begin
        if (needs[lane]) begin
          if (count >= HeldCntW'(HeldAcks)) begin
            over = 1'b1;
          end else begin
            handle[count] = done[lane].ack_id;
            addr[count]   = AddrW'(done[lane].addr);
            age[count]    = '0;
            count         = count + 1'b1;
          end
        end
      end

      held_handle_q <= handle;
      held_addr_q   <= addr;
      held_age_q    <= age;
      held_count_q  <= count;
      held_over_q   <= over;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      ack_valid[lane] = ack_valid_i[lane] && rst_ni && !init_q;
      ack[lane]       = '0;
      ack[lane].op    = FOP_COMP_ACK;
      ack[lane].tag   = held_handle_q[lane];
      ack[lane].addr  = line_addr_t'(held_addr_q[lane]);
    end
  end

  // cycles a COMP_ACK has waited at the head of each link queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_wait_q <= '0;
    end else begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (!pack_rsp_valid[stream][0] || pack_rsp_ready_i[stream]) begin
          ack_wait_q[stream] <= '0;
        end else if (ack_wait_q[stream] != PackWaitW'(LinkBound)) begin
          ack_wait_q[stream] <= ack_wait_q[stream] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        // what the peer may queue and when it must
        if (peer_push_i[entry]) begin
          assume (u_out_trk.u_once_check.owed_q[entry] && !queued_q[entry]);
          unique case (u_out_trk.u_once_check.owed_kind_q[entry])
            2'd0:    assume (peer_data_i[entry] || peer_error_i[entry]);
            2'd2:    assume (!peer_data_i[entry]);
            default: ;
          endcase
        end
        if (u_out_trk.u_once_check.owed_q[entry] && !queued_q[entry]
            && u_out_trk.u_once_check.owed_age_q[entry] >= PeerBound) begin
          assume (peer_push_i[entry]);
        end
      end
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        assume (rsp_valid_i[stream] == (peer_count_q[stream][0] != '0));
        assume (rsp_index_i[stream] == {1'(stream), peer_index_q[stream][0][0]});
        assume (rsp_error_i[stream] == peer_err_q[stream][0][0]);
        assume (rdat_valid_i[stream] == (peer_count_q[stream][1] != '0));
        assume (rdat_index_i[stream] == {1'(stream), peer_index_q[stream][1][0]});
        // pack
        if (u_out_trk.u_once_check.pack_wait_q[stream][0] >= LinkBound) begin
          assume (pack_req_ready_i[stream]);
        end
        if (u_out_trk.u_once_check.pack_wait_q[stream][1] >= LinkBound) begin
          assume (pack_wdat_ready_i[stream]);
        end
      end
      // die
      if (u_out_trk.u_once_check.die_wait_q[0] >= DieBound) begin
        assume (b2d_rsp_ready_i[0]);
      end
      if (u_out_trk.u_once_check.die_wait_q[1] >= DieBound) begin
        assume (b2d_dat_ready_i[0]);
      end
      for (int unsigned lane = 0; lane < DatLanes; lane++) begin
        if (wb_valid_i[lane]) begin
          assume (line_count_q > LineCntW'(lane) && wb_index_i[lane] == line_q[lane]);
        end
      end
      if (line_count_q != '0 && u_out_trk.u_once_check.grant_age_q[line_q[0]] >= DieBound) begin
        assume (wb_valid_i[0]);
      end
      // a request is refused only from a peer loss on
      if (reject_i && !reject_q) begin
        assume (peer_lost_i);
      end
      // die COMP_ACKs, lanes from lane 0, each lane the next held one
      for (int unsigned lane = 0; lane < RspLanes; lane++) begin
        if (ack_valid_i[lane]) begin
          assume (held_count_q > HeldCntW'(lane));
        end
        if (held_count_q > HeldCntW'(lane) && held_age_q[lane] >= HeldAgeW'(DieBound)) begin
          assume (ack_valid_i[lane]);
        end
      end
      for (int unsigned lane = 1; lane < RspLanes; lane++) begin
        assume (ack_valid_i[lane-1] || !ack_valid_i[lane]);
      end
      for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
        if (req_valid_i[lane]) begin
          assume (req_tag_i[lane][TagW-1] == (req_op_i[lane] == 2'(FOP_UPGRADE)));
        end
      end
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (ack_wait_q[stream] >= PackWaitW'(LinkBound)) begin
          assume (pack_rsp_ready_i[stream]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      die_acks_room : assert (!held_over_q);
    end
  end

  // A writeback of the watched tag completes after a wait of eight cycles,
  // which shows the timed rules leave room for a whole round trip.
  logic long_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      long_q <= 1'b0;
    end else begin
      long_q <= u_out_trk.u_once_check.tag_open_q[0] && u_out_trk.u_once_check.tag_kind_q[0] == 2'd2
          && (long_q || u_out_trk.u_once_check.tag_wait_q[0] >= 8);
    end
    if (rst_ni) begin
`ifdef THC_ONCE_REACH
      // The reach task runs this as an assertion, and its counterexample is
      // the trace of the cover.
      reach_timed_done : assert (!(long_q && !u_out_trk.u_once_check.tag_open_q[0]));
`else
      cover_timed_done : cover (long_q && !u_out_trk.u_once_check.tag_open_q[0]);
`endif
    end
  end

  // A handle of generation 0 given to the die comes back with no peer loss:
  // its COMP_ACK is taken, the count of the generation falls back to zero
  // and pack takes the COMP_ACK on to the link.
  logic given_q;
  logic lost_seen_q;
  logic ack_out;

  always_comb begin
    ack_out = 1'b0;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      if (pack_rsp_valid[stream][0] && pack_rsp_ready_i[stream]) begin
        ack_out = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      given_q     <= 1'b0;
      lost_seen_q <= 1'b0;
    end else begin
      given_q     <= given_q || u_out_trk.u_ack.count_q[0] != '0;
      lost_seen_q <= lost_seen_q || peer_lost_i;
    end
    if (rst_ni) begin
`ifdef THC_ONCE_REACH_ACK
      reach_ack_back :
      assert (!(given_q && !lost_seen_q && !peer_lost_i && u_out_trk.u_ack.count_q[0] == '0 && ack_out));
`else
      cover_ack_back :
      cover (given_q && !lost_seen_q && !peer_lost_i && u_out_trk.u_ack.count_q[0] == '0 && ack_out);
`endif
    end
  end
`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  // A read sent, the epoch moved by a failover, the answer taken and the
  // completion given to the die.
  logic sent_q;
  logic moved_q;
  logic answered_q;
  logic lost_sent_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sent_q      <= 1'b0;
      moved_q     <= 1'b0;
      answered_q  <= 1'b0;
      lost_sent_q <= 1'b0;
    end else begin
      sent_q      <= sent_q || (pack_req_valid[0][0] && pack_req_ready_i[0] && !reject_i);
      moved_q     <= moved_q || (sent_q && epoch_i != u_out_trk.u_once_check.epoch_q[0]);
      answered_q  <= answered_q || (moved_q && rdat_valid_i[0] && unpack_rdat_ready[0]);
      lost_sent_q <= lost_sent_q || (sent_q && peer_lost_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_failover : cover (answered_q && b2d_dat_valid[0] && b2d_dat_ready_i[0]);
      cover_peer_lost :
      cover (lost_sent_q && !cleanup && !reject_i && old_count == '0
                               && b2d_rsp_valid[0] && b2d_rsp_ready_i[0]
                               && b2d_rsp[0].op == FOP_ERR);
    end
  end
`endif

endmodule
