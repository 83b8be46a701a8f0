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
    input logic                                  clk_i,
    input logic                                  rst_ni,
    // the one tag the checker follows, any value, held
    input fab_tag_t                              watch_i,
    // die
    input logic     [  ReqLanes-1:0]             req_valid_i,
    input logic     [  ReqLanes-1:0][       1:0] req_op_i,
    input logic     [  ReqLanes-1:0][ AddrW-1:0] req_addr_i,
    input logic     [  ReqLanes-1:0][  TagW-1:0] req_tag_i,
    input logic     [  ReqLanes-1:0]             req_dirty_i,
    input logic     [  ReqLanes-1:0]             lookup_plane_i,
    input logic     [  DatLanes-1:0]             wb_valid_i,
    input logic     [  DatLanes-1:0][OutIdW-1:0] wb_index_i,
    input logic     [  RspLanes-1:0]             b2d_rsp_ready_i,
    input logic     [  DatLanes-1:0]             b2d_dat_ready_i,
    // link
    input logic     [NumStreams-1:0]             pack_req_ready_i,
    input logic     [NumStreams-1:0]             pack_rsp_ready_i,
    input logic     [NumStreams-1:0]             pack_wdat_ready_i,
    input logic     [NumStreams-1:0]             rsp_valid_i,
    input logic     [NumStreams-1:0]             rsp_error_i,
    input logic     [NumStreams-1:0][OutIdW-1:0] rsp_index_i,
    input logic     [NumStreams-1:0]             rdat_valid_i,
    input logic     [NumStreams-1:0][OutIdW-1:0] rdat_index_i,
    // route and peer lost
    input epoch_t                                epoch_i,
    input logic                                  peer_lost_i,
    input logic                                  reject_i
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
  logic     [NumStreams-1:0][TxLanes-1:0] pack_req_valid;
  txn_msg_t [NumStreams-1:0][TxLanes-1:0] pack_req;
  logic     [NumStreams-1:0][TxLanes-1:0] pack_rsp_valid;
  txn_msg_t [NumStreams-1:0][TxLanes-1:0] pack_rsp;
  logic     [NumStreams-1:0][TxLanes-1:0] pack_wdat_valid;
  txn_dat_t [NumStreams-1:0][TxLanes-1:0] pack_wdat;
  logic     [NumStreams-1:0][RxLanes-1:0] unpack_rsp_ready;
  logic     [NumStreams-1:0]              unpack_rdat_ready;
  logic     [  RspLanes-1:0]              ack_ready;
  logic                                   old_open;
  logic     [  OpenCntW-1:0]              old_count;
  logic     [  OpenCntW-1:0]              open_count;
  logic                                   cleanup;
  logic                                   err_unknown_id;
  logic                                   err_bad_msg;
  fab_tag_t                               err_id;
  logic                                   err_die;
  /* verilator lint_on UNUSEDSIGNAL */

  thc_out_trk u_out_trk (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (req_valid_i),
      .req_i              (req),
      .req_ready_o        (req_ready),
      .ack_valid_i        ('0),
      .ack_i              ('0),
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
      .err_bad_msg_o      (err_bad_msg),
      .err_id_o           (err_id),
      .err_die_o          (err_die)
  );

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
