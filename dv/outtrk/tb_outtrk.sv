// =============================================================================
// tb_outtrk.sv : fab_port and out_trk between die and peer models
// =============================================================================

module tb_outtrk;

  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_out_trk_pkg::*;

  localparam int unsigned Watchdog = 600000;
  localparam int unsigned DrainLimit = 20000;
  localparam int unsigned DieTags = 2048;
  localparam int unsigned PeerAcks = 512;
  localparam logic [7:0] ToDieMark = 8'hA5;  // addr[39:32] of tracker stand-in traffic
  localparam logic [7:0] FromDieMark = 8'h5A;

  localparam int unsigned ChReq = 0;
  localparam int unsigned ChSnp = 1;
  localparam int unsigned ChRsp = 2;
  localparam int unsigned ChDat = 3;
  localparam int unsigned D2bCredits[4] = '{16, 16, 32, 16};

  // stand-in sources for the die: in_trk req, snp, rsp, dat and snp_retry rsp, dat
  localparam int unsigned NumStubs = 6;
  localparam int unsigned StubLanes[NumStubs] = '{2, 2, 4, 2, 4, 2};
  localparam int unsigned StubChannel[NumStubs] = '{ChReq, ChSnp, ChRsp, ChDat, ChRsp, ChDat};
  localparam fab_op_e StubOp[NumStubs] = '{
      FOP_RD_SHARED,
      FOP_SNP_INV,
      FOP_COMP_ACK,
      FOP_WB_DATA,
      FOP_SNP_RSP,
      FOP_SNP_DATA
  };

  // final answers of the peer
  typedef enum int unsigned {
    FIN_NONE,
    FIN_COMP_DATA,
    FIN_COMP,
    FIN_ERR
  } final_e;

  typedef enum int unsigned {
    EV_FINAL,
    EV_UNKNOWN,
    EV_BAD
  } event_e;

  // ===========================================================================
  // Clock, reset and knobs
  // ===========================================================================

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic ready;
  logic [1:0] plane_up;
  logic peer_lost;
  logic reject;
  int unsigned cycle;
  int unsigned errors;

  int unsigned gen_pct;  // new die request per cycle
  int unsigned stub_pct;  // stand-in traffic per cycle and channel
  int unsigned pack_pct;  // pack ready
  int unsigned sink_pct;  // stand-in ready
  int unsigned max_delay;  // peer service time
  int unsigned die_credit_max;  // b2d credits the die hands out
  bit peer_hold;
  bit peer_gone;
  bit inject_on;
  bit alternate;  // new requests take the streams in turn
  bit next_stream;
  logic [NumStreams-1:0] held;  // streams pack does not take
  bit rsp_held;  // pack takes no response
  bit link_down;  // pack takes nothing
  bit ack_hold;  // the die keeps its COMP_ACKs back
  logic [NumStreams-1:0] lines_held;  // streams whose lines pack does not take
  int only_stream;  // stream of new requests, or -1
  bit only_wb;  // new requests are writebacks
  bit no_wb;  // new requests are no writebacks
  int unsigned grants_seen[NumStreams];
  int unsigned sends_seen[NumStreams];
  int unsigned die_sent_req[NumStreams];

  // ===========================================================================
  // Design
  // ===========================================================================

  logic [ReqLanes-1:0] d2b_req_valid;
  fab_msg_t [ReqLanes-1:0] d2b_req;
  logic [CrdW-1:0] d2b_req_crd;
  logic [SnpLanes-1:0] d2b_snp_valid;
  fab_msg_t [SnpLanes-1:0] d2b_snp;
  logic [CrdW-1:0] d2b_snp_crd;
  logic [RspLanes-1:0] d2b_rsp_valid;
  fab_msg_t [RspLanes-1:0] d2b_rsp;
  logic [CrdW-1:0] d2b_rsp_crd;
  logic [DatLanes-1:0] d2b_dat_valid;
  fab_dat_t [DatLanes-1:0] d2b_dat;
  logic [CrdW-1:0] d2b_dat_crd;
  logic [ReqLanes-1:0] b2d_req_valid;
  fab_msg_t [ReqLanes-1:0] b2d_req;
  logic [CrdW-1:0] b2d_req_crd;
  logic [SnpLanes-1:0] b2d_snp_valid;
  fab_msg_t [SnpLanes-1:0] b2d_snp;
  logic [CrdW-1:0] b2d_snp_crd;
  logic [RspLanes-1:0] b2d_rsp_valid;
  fab_msg_t [RspLanes-1:0] b2d_rsp;
  logic [CrdW-1:0] b2d_rsp_crd;
  logic [DatLanes-1:0] b2d_dat_valid;
  fab_dat_t [DatLanes-1:0] b2d_dat;
  logic [CrdW-1:0] b2d_dat_crd;

  logic [ReqLanes-1:0] ot_req_valid;
  fab_msg_t [ReqLanes-1:0] ot_req;
  logic [ReqLanes-1:0] ot_req_stream;
  logic [ReqLanes-1:0] ot_req_ready;
  logic [RspLanes-1:0] ot_ack_valid;
  fab_msg_t [RspLanes-1:0] ot_ack;
  logic [RspLanes-1:0] ot_ack_ready;
  logic [DatLanes-1:0] ot_wb_valid;
  fab_dat_t [DatLanes-1:0] ot_wb;
  logic [DatLanes-1:0] ot_wb_ready;
  logic [RspLanes-1:0] ot_b2d_rsp_valid;
  fab_msg_t [RspLanes-1:0] ot_b2d_rsp;
  logic [RspLanes-1:0] ot_b2d_rsp_ready;
  logic [DatLanes-1:0] ot_b2d_dat_valid;
  fab_dat_t [DatLanes-1:0] ot_b2d_dat;
  logic [DatLanes-1:0] ot_b2d_dat_ready;

  logic [RspLanes-1:0] it_rsp_valid;
  fab_msg_t [RspLanes-1:0] it_rsp;
  logic [RspLanes-1:0] it_rsp_ready;
  logic [DatLanes-1:0] it_dat_valid;
  fab_dat_t [DatLanes-1:0] it_dat;
  logic [DatLanes-1:0] it_dat_ready;
  logic [SnpLanes-1:0] sr_snp_valid;
  fab_msg_t [SnpLanes-1:0] sr_snp;
  logic [SnpLanes-1:0] sr_snp_ready;

  // stand-in sources, lanes padded to four
  logic [NumStubs-1:0][RspLanes-1:0] stub_valid;
  fab_dat_t [NumStubs-1:0][RspLanes-1:0] stub_msg;
  logic [NumStubs-1:0][RspLanes-1:0] stub_ready;
  fab_msg_t [NumStubs-1:0][RspLanes-1:0] stub_hdr;

  logic [3:0][7:0] b2d_credit;
  logic [3:0] err_bad_op;
  logic [3:0][3:0] err_op;
  logic [3:0] err_d2b_ovf;
  logic [3:0] err_b2d_ovf;

  logic [NumStreams-1:0][TxLanes-1:0] pack_req_valid;
  txn_msg_t [NumStreams-1:0][TxLanes-1:0] pack_req;
  logic [NumStreams-1:0] pack_req_ready;
  logic [NumStreams-1:0][TxLanes-1:0] pack_rsp_valid;
  txn_msg_t [NumStreams-1:0][TxLanes-1:0] pack_rsp;
  logic [NumStreams-1:0] pack_rsp_ready;
  logic [NumStreams-1:0][TxLanes-1:0] pack_wdat_valid;
  txn_dat_t [NumStreams-1:0][TxLanes-1:0] pack_wdat;
  logic [NumStreams-1:0] pack_wdat_ready;
  logic [NumStreams-1:0][RxLanes-1:0] unpack_rsp_valid;
  txn_msg_t [NumStreams-1:0][RxLanes-1:0] unpack_rsp;
  logic [NumStreams-1:0][RxLanes-1:0] unpack_rsp_ready;
  logic [NumStreams-1:0] unpack_rdat_valid;
  txn_dat_t [NumStreams-1:0] unpack_rdat;
  logic [NumStreams-1:0] unpack_rdat_ready;

  line_addr_t [ReqLanes-1:0] lookup_addr;
  logic [ReqLanes-1:0] lookup_stream;
  logic [ReqLanes-1:0] lookup_plane;
  epoch_t epoch;
  logic old_open;
  logic [OpenCntW-1:0] old_count;
  logic [OpenCntW-1:0] open_count;
  logic cleanup;
  logic err_unknown_id;
  logic err_bad_msg;
  err_info_t err_unknown_info;
  msg_type_e err_bad_mtype;
  fab_tag_t err_id;
  logic err_die;

  thc_fab_port u_fab_port (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .ready_i                  (ready),
      .d2b_req_valid_i          (d2b_req_valid),
      .d2b_req_i                (d2b_req),
      .d2b_req_crd_o            (d2b_req_crd),
      .d2b_snp_valid_i          (d2b_snp_valid),
      .d2b_snp_i                (d2b_snp),
      .d2b_snp_crd_o            (d2b_snp_crd),
      .d2b_rsp_valid_i          (d2b_rsp_valid),
      .d2b_rsp_i                (d2b_rsp),
      .d2b_rsp_crd_o            (d2b_rsp_crd),
      .d2b_dat_valid_i          (d2b_dat_valid),
      .d2b_dat_i                (d2b_dat),
      .d2b_dat_crd_o            (d2b_dat_crd),
      .b2d_req_valid_o          (b2d_req_valid),
      .b2d_req_o                (b2d_req),
      .b2d_req_crd_i            (b2d_req_crd),
      .b2d_snp_valid_o          (b2d_snp_valid),
      .b2d_snp_o                (b2d_snp),
      .b2d_snp_crd_i            (b2d_snp_crd),
      .b2d_rsp_valid_o          (b2d_rsp_valid),
      .b2d_rsp_o                (b2d_rsp),
      .b2d_rsp_crd_i            (b2d_rsp_crd),
      .b2d_dat_valid_o          (b2d_dat_valid),
      .b2d_dat_o                (b2d_dat),
      .b2d_dat_crd_i            (b2d_dat_crd),
      .out_trk_req_valid_o      (ot_req_valid),
      .out_trk_req_o            (ot_req),
      .out_trk_req_stream_o     (ot_req_stream),
      .out_trk_req_ready_i      (ot_req_ready),
      .out_trk_ack_valid_o      (ot_ack_valid),
      .out_trk_ack_o            (ot_ack),
      .out_trk_ack_ready_i      (ot_ack_ready),
      .out_trk_wb_valid_o       (ot_wb_valid),
      .out_trk_wb_o             (ot_wb),
      .out_trk_wb_ready_i       (ot_wb_ready),
      .in_trk_rsp_valid_o       (it_rsp_valid),
      .in_trk_rsp_o             (it_rsp),
      .in_trk_rsp_ready_i       (it_rsp_ready),
      .in_trk_dat_valid_o       (it_dat_valid),
      .in_trk_dat_o             (it_dat),
      .in_trk_dat_ready_i       (it_dat_ready),
      .snp_retry_snp_valid_o    (sr_snp_valid),
      .snp_retry_snp_o          (sr_snp),
      .snp_retry_snp_ready_i    (sr_snp_ready),
      .out_trk_b2d_rsp_valid_i  (ot_b2d_rsp_valid),
      .out_trk_b2d_rsp_i        (ot_b2d_rsp),
      .out_trk_b2d_rsp_ready_o  (ot_b2d_rsp_ready),
      .out_trk_b2d_dat_valid_i  (ot_b2d_dat_valid),
      .out_trk_b2d_dat_i        (ot_b2d_dat),
      .out_trk_b2d_dat_ready_o  (ot_b2d_dat_ready),
      .in_trk_b2d_req_valid_i   (stub_valid[0][ReqLanes-1:0]),
      .in_trk_b2d_req_i         (stub_hdr[0][ReqLanes-1:0]),
      .in_trk_b2d_req_ready_o   (stub_ready[0][ReqLanes-1:0]),
      .in_trk_b2d_snp_valid_i   (stub_valid[1][SnpLanes-1:0]),
      .in_trk_b2d_snp_i         (stub_hdr[1][SnpLanes-1:0]),
      .in_trk_b2d_snp_ready_o   (stub_ready[1][SnpLanes-1:0]),
      .in_trk_b2d_rsp_valid_i   (stub_valid[2]),
      .in_trk_b2d_rsp_i         (stub_hdr[2]),
      .in_trk_b2d_rsp_ready_o   (stub_ready[2]),
      .in_trk_b2d_dat_valid_i   (stub_valid[3][DatLanes-1:0]),
      .in_trk_b2d_dat_i         (stub_msg[3][DatLanes-1:0]),
      .in_trk_b2d_dat_ready_o   (stub_ready[3][DatLanes-1:0]),
      .snp_retry_b2d_rsp_valid_i(stub_valid[4]),
      .snp_retry_b2d_rsp_i      (stub_hdr[4]),
      .snp_retry_b2d_rsp_ready_o(stub_ready[4]),
      .snp_retry_b2d_dat_valid_i(stub_valid[5][DatLanes-1:0]),
      .snp_retry_b2d_dat_i      (stub_msg[5][DatLanes-1:0]),
      .snp_retry_b2d_dat_ready_o(stub_ready[5][DatLanes-1:0]),
      .b2d_credit_o             (b2d_credit),
      .err_bad_op_o             (err_bad_op),
      .err_op_o                 (err_op),
      .err_d2b_ovf_o            (err_d2b_ovf),
      .err_b2d_ovf_o            (err_b2d_ovf)
  );

  thc_out_trk u_out_trk (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .req_valid_i        (ot_req_valid),
      .req_i              (ot_req),
      .req_stream_i       (ot_req_stream),
      .req_ready_o        (ot_req_ready),
      .ack_valid_i        (ot_ack_valid),
      .ack_i              (ot_ack),
      .ack_ready_o        (ot_ack_ready),
      .wb_valid_i         (ot_wb_valid),
      .wb_i               (ot_wb),
      .wb_ready_o         (ot_wb_ready),
      .b2d_rsp_valid_o    (ot_b2d_rsp_valid),
      .b2d_rsp_o          (ot_b2d_rsp),
      .b2d_rsp_ready_i    (ot_b2d_rsp_ready),
      .b2d_dat_valid_o    (ot_b2d_dat_valid),
      .b2d_dat_o          (ot_b2d_dat),
      .b2d_dat_ready_i    (ot_b2d_dat_ready),
      .pack_req_valid_o   (pack_req_valid),
      .pack_req_o         (pack_req),
      .pack_req_ready_i   (pack_req_ready),
      .pack_rsp_valid_o   (pack_rsp_valid),
      .pack_rsp_o         (pack_rsp),
      .pack_rsp_ready_i   (pack_rsp_ready),
      .pack_wdat_valid_o  (pack_wdat_valid),
      .pack_wdat_o        (pack_wdat),
      .pack_wdat_ready_i  (pack_wdat_ready),
      .unpack_rsp_valid_i (unpack_rsp_valid),
      .unpack_rsp_i       (unpack_rsp),
      .unpack_rsp_ready_o (unpack_rsp_ready),
      .unpack_rdat_valid_i(unpack_rdat_valid),
      .unpack_rdat_i      (unpack_rdat),
      .unpack_rdat_ready_o(unpack_rdat_ready),
      .lookup_addr_o      (lookup_addr),
      .lookup_stream_i    (lookup_stream),
      .lookup_plane_i     (lookup_plane),
      .epoch_i            (epoch),
      .old_open_o         (old_open),
      .old_count_o        (old_count),
      .open_count_o       (open_count),
      .peer_lost_i        (peer_lost),
      .reject_i           (reject),
      .cleanup_o          (cleanup),
      .err_unknown_id_o   (err_unknown_id),
      .err_unknown_info_o (err_unknown_info),
      .err_bad_msg_o      (err_bad_msg),
      .err_bad_mtype_o    (err_bad_mtype)
  );

  assign err_id  = err_unknown_info.ctx[FabTagW-1:0];
  assign err_die = err_unknown_info.ctx[31];

  // Route stand-in: stream hash, map and epoch. Streams move as soon as a
  // plane goes down or comes back, and each move advances the epoch.
  logic [NumStreams-1:0] route_map;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_map <= 2'b10;
      epoch     <= '0;
    end else begin
      logic [NumStreams-1:0] next_map;
      unique case (plane_up)
        2'b11:   next_map = 2'b10;
        2'b01:   next_map = 2'b00;
        2'b10:   next_map = 2'b11;
        default: next_map = route_map;
      endcase
      route_map <= next_map;
      if (next_map != route_map) epoch <= epoch + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
      lookup_stream[lane] = stream_of(lookup_addr[lane]);
      lookup_plane[lane]  = route_map[lookup_stream[lane]];
    end
  end

  always_comb begin
    for (int unsigned stub = 0; stub < NumStubs; stub++) begin
      for (int unsigned lane = 0; lane < RspLanes; lane++) begin
        stub_hdr[stub][lane] = stub_msg[stub][lane].hdr;
      end
    end
  end

  // ===========================================================================
  // Model state
  // ===========================================================================

  typedef struct {
    fab_op_e     op;
    line_addr_t  addr;
    moesi_e      wb_state;
    line_data_t  wb_data;
    int unsigned phase;       // 0 sent, 1 granted, 2 data sent
    int unsigned i;           // entry named by the WB_GRANT
    epoch_t      epoch;
    bit          lost_ok;     // ERR is a valid answer after the peer loss
    bit          reject;      // ERR is the only valid answer
    int unsigned data_cycle;  // cycle the WB_DATA was sent
  } die_req_t;

  typedef struct {
    int unsigned i;
    msg_type_e   mtype;
    final_e      final_kind;
    bit          final_sent;
    bit          data_seen;
    line_data_t  data;
    moesi_e      state;
    int unsigned k;
    int unsigned gen;         // loss generation when the bridge took the answer
  } peer_rec_t;

  typedef struct {
    int unsigned due;
    int unsigned stream;
    bit          rdat;
    event_e      what;
    txn_dat_t    msg;
    line_addr_t  addr;
  } peer_event_t;

  typedef struct {
    int unsigned due;
    fab_dat_t    msg;
  } die_msg_t;

  // die caches
  die_req_t die_req[int unsigned];
  int unsigned tag_of[line_addr_t];
  int unsigned die_pend_q[$];
  int unsigned die_held[4];
  int unsigned die_given[4];
  int unsigned die_return[4];
  die_msg_t die_out_q[4][$];
  die_msg_t die_ack_held_q[$];
  int unsigned next_tag;

  // peer
  peer_rec_t peer_rec[line_addr_t];
  bit peer_open[int unsigned];
  line_addr_t peer_ack[int unsigned];
  bit peer_stale[int unsigned];
  int unsigned old_ack[line_addr_t];  // k owed at a loss since reset, by line
  bit old_k[int unsigned];  // k owed at the last loss
  int unsigned granted_wb[int unsigned];  // entry i of a granted writeback, to its tag
  peer_event_t peer_event_q[$];
  peer_event_t peer_rsp_q[NumStreams][$];
  peer_event_t peer_rdat_q[NumStreams][$];
  int unsigned next_ack;

  // stand-ins
  fab_dat_t stub_q[NumStubs][$];
  int unsigned stub_seq[NumStubs];
  int unsigned stub_expect[NumStubs];
  int unsigned die_stub_seq[3];
  int unsigned die_stub_expect[3];

  // counts
  int unsigned issued;
  int unsigned completed;
  int unsigned done_read;
  int unsigned done_upgrade;
  int unsigned done_wb;
  int unsigned done_err;
  int unsigned done_lost;
  int unsigned done_discard;  // writeback data sent after the loss, answered with ERR
  int unsigned lost_cycle;
  int unsigned acks_in_cleanup;  // COMP_ACKs the die sent while the peer is lost
  int unsigned acks_after_cleanup;
  int unsigned losses;  // peer losses since reset
  int unsigned old_sent;  // COMP_ACKs from before a loss that the die sent
  int unsigned old_unsent;  // held COMP_ACKs from eight losses back not yet sent
  int unsigned k_reused;  // new completions with a k owed at the loss
  bit wrap_wait;  // no completion with a handle may reach the die
  int unsigned wb_delay;
  int unsigned wb_lines;
  int unsigned acks_seen;
  int unsigned stub_rx;
  int unsigned unknown_expect;
  msg_id_t unknown_ids[$];
  peer_event_t unknown_events[$];
  msg_type_e bad_types[$];
  int unsigned unknown_seen;
  int unsigned bad_msg_expect;
  int unsigned bad_msg_seen;
  int unsigned bad_op_expect;
  int unsigned bad_op_seen;
  int unsigned max_open;

  // reset-exit check
  int unsigned first_tag;
  bit first_armed;
  bit first_sent;
  bit first_done;
  bit ready_q;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    for (int unsigned word = 0; word < DataBits / 32; word++) begin
      line[word*32+:32] = $urandom;
    end
    return line;
  endfunction

  function automatic line_addr_t random_addr();
    line_addr_t addr;
    do begin
      addr = {$urandom, $urandom};
    end while (addr[39:32] == ToDieMark || addr[39:32] == FromDieMark || tag_of.exists(
        addr
    ) || tag_of.exists(
        addr ^ 40'h1
    ) || old_ack.exists(
        addr
    ));
    return addr;
  endfunction

  // free writeback line places of a stream, from the tracker's counts
  function automatic int unsigned places_free(int unsigned stream);
    return LinkWbDepth - u_out_trk.link_wb_count[stream] - u_out_trk.wb_pending_q[stream];
  endfunction

  function automatic int unsigned die_outstanding();
    return die_req.num();
  endfunction

  function automatic int unsigned lanes_of(int unsigned channel);
    return (channel == ChRsp) ? RspLanes : 2;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // ===========================================================================
  // Die model: new requests
  // ===========================================================================

  function automatic void new_request();
    die_req_t    req;
    int unsigned tag;
    int unsigned pick;
    if (die_req.num() >= DieTags - 8) begin
      return;
    end
    do begin
      tag      = next_tag;
      next_tag = (next_tag + 1) % DieTags;
    end while (die_req.exists(
        tag
    ));
    pick = $urandom % 100;
    req.op = (pick < 35) ? FOP_RD_SHARED : (pick < 55) ? FOP_RD_UNIQUE
           : (pick < 70) ? FOP_UPGRADE : FOP_WB;
    if (only_wb) begin
      req.op = FOP_WB;
    end
    if (no_wb && req.op == FOP_WB) begin
      req.op = FOP_RD_SHARED;
    end
    req.addr = random_addr();
    if (only_stream >= 0 && stream_of(req.addr) != 1'(only_stream)) begin
      req.addr[0] = !req.addr[0];
    end
    if (alternate) begin
      if (stream_of(req.addr) != next_stream) begin
        req.addr[0] = !req.addr[0];
      end
      next_stream = !next_stream;
    end
    req.wb_state = chance(50) ? ST_M : ST_O;
    req.wb_data  = random_line();
    req.phase    = 0;
    req.epoch    = '0;
    req.lost_ok  = peer_gone;
    req.reject   = peer_gone;
    die_req[tag] = req;
    tag_of[req.addr] = tag;
    die_pend_q.push_back(tag);
  endfunction

  function automatic void complete(int unsigned tag);
    line_addr_t addr;
    addr = die_req[tag].addr;
    if (peer_rec.exists(addr)) begin
      peer_open.delete(peer_rec[addr].i);
      peer_rec.delete(addr);
    end
    tag_of.delete(addr);
    die_req.delete(tag);
    completed++;
    if (first_armed && first_sent && tag == first_tag) begin
      first_done = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Die model: messages from the bridge
  // ===========================================================================

  function automatic void die_receive(int unsigned channel, fab_dat_t msg);
    int unsigned tag;
    line_addr_t  addr;
    die_req_t    req;
    peer_rec_t   rec;
    die_msg_t    out;
    bit          have_rec;

    if (msg.hdr.addr[39:32] == ToDieMark) begin
      int unsigned stub;
      stub = msg.hdr.addr[31:28];
      if (stub >= NumStubs || StubChannel[stub] != channel || msg.hdr.op != StubOp[stub]) begin
        fail($sformatf("stand-in message on the wrong channel %0d: %p", channel, msg.hdr));
      end else if (msg.hdr.addr[27:0] != 28'(stub_expect[stub])) begin
        fail($sformatf(
             "stand-in %0d: sequence %0d, expected %0d", stub, msg.hdr.addr[27:0], stub_expect[stub]
             ));
      end else if (channel == ChDat && msg.data != {16{msg.hdr.addr[31:0]}}) begin
        fail($sformatf("stand-in %0d: data corrupted", stub));
      end
      stub_expect[stub]++;
      stub_rx++;
      return;
    end

    tag = msg.hdr.tag;
    if (channel != ChRsp && channel != ChDat) begin
      fail($sformatf("out_trk message on channel %0d", channel));
      return;
    end
    if (!die_req.exists(tag)) begin
      fail($sformatf("answer for tag %0d, which has no request open: %p", tag, msg.hdr));
      return;
    end
    req = die_req[tag];
    addr = req.addr;
    have_rec = peer_rec.exists(addr);
    if (have_rec) begin
      rec = peer_rec[addr];
    end
    if (msg.hdr.addr != addr) begin
      fail($sformatf("tag %0d: address %h, expected %h", tag, msg.hdr.addr, addr));
    end

    unique case (msg.hdr.op)
      // The bridge grants a writeback itself, naming an entry of the
      // line's bank that no other open transaction holds.
      FOP_WB_GRANT: begin
        int unsigned i;
        i = msg.hdr.ack_id;
        if (req.op != FOP_WB || req.phase != 0 || have_rec || channel != ChRsp) begin
          fail($sformatf("tag %0d: unexpected WB_GRANT", tag));
        end else if (i >= OutTrkEntries || i[OutIdW-1] != stream_of(
                addr
            ) || msg.hdr.state != ST_I) begin
          fail($sformatf("tag %0d: WB_GRANT ack_id %0d outside the bank of %h", tag, i, addr));
        end else if (peer_open.exists(i) || granted_wb.exists(i)) begin
          fail($sformatf("tag %0d: WB_GRANT names entry %0d, which is open", tag, i));
        end else begin
          grants_seen[stream_of(addr)]++;
          die_req[tag].phase = 1;
          die_req[tag].i     = i;
          granted_wb[i]      = tag;
          out.due            = cycle + $urandom % wb_delay;
          out.msg            = '0;
          out.msg.hdr.op     = FOP_WB_DATA;
          out.msg.hdr.addr   = addr;
          out.msg.hdr.tag    = msg.hdr.ack_id;
          out.msg.data       = req.wb_data;
          die_out_q[ChDat].push_back(out);
        end
      end
      FOP_COMP_DATA, FOP_COMP: begin
        bit is_wb;
        is_wb = (req.op == FOP_WB);
        if (channel != (msg.hdr.op == FOP_COMP ? ChRsp : ChDat)) begin
          fail($sformatf("tag %0d: %s on channel %0d", tag, msg.hdr.op.name(), channel));
        end
        if (!have_rec || !rec.final_sent
            || rec.final_kind != (msg.hdr.op == FOP_COMP ? FIN_COMP : FIN_COMP_DATA)) begin
          fail($sformatf("tag %0d: %s that the peer did not send", tag, msg.hdr.op.name()));
        end else if (is_wb) begin
          if (msg.hdr.op != FOP_COMP || req.phase != 2 || !rec.data_seen
              || msg.hdr.ack_id != '0 || msg.hdr.state != ST_I) begin
            fail($sformatf("tag %0d: bad writeback completion %p", tag, msg.hdr));
          end else begin
            done_wb++;
            complete(tag);
          end
        end else begin
          if (req.op == FOP_UPGRADE ? 1'b0 : (msg.hdr.op == FOP_COMP)) begin
            fail($sformatf("tag %0d: COMP for a read", tag));
          end
          if (msg.hdr.ack_id != {ack_gen_t'(rec.gen), AckIdW'(rec.k)}
              || msg.hdr.state != rec.state) begin
            fail($sformatf(
                 "tag %0d: ack_id %h state %0d, expected generation %0d, k %0d, state %0d",
                 tag,
                 msg.hdr.ack_id,
                 msg.hdr.state,
                 rec.gen % AckGens,
                 rec.k,
                 rec.state
                 ));
          end
          if (wrap_wait) begin
            fail($sformatf(
                 "tag %0d: %s given while the die holds handles from eight losses back",
                 tag,
                 msg.hdr.op.name()
                 ));
          end
          if (msg.hdr.op == FOP_COMP_DATA && msg.data != rec.data) begin
            fail($sformatf("tag %0d: read data differ", tag));
          end
          out.due          = cycle + $urandom % 20;
          out.msg          = '0;
          out.msg.hdr.op   = FOP_COMP_ACK;
          out.msg.hdr.addr = addr;
          out.msg.hdr.tag  = msg.hdr.ack_id;
          if (ack_hold) begin
            die_ack_held_q.push_back(out);
          end else begin
            die_out_q[ChRsp].push_back(out);
          end
          if (req.op == FOP_UPGRADE) begin
            done_upgrade++;
          end else begin
            done_read++;
          end
          complete(tag);
        end
      end
      FOP_ERR: begin
        if (channel != ChRsp || msg.hdr.ack_id != '0 || msg.hdr.state != ST_I) begin
          fail($sformatf("tag %0d: bad ERR %p", tag, msg.hdr));
        end else if (req.op == FOP_WB && req.phase == 1) begin
          fail($sformatf("tag %0d: ERR before the granted WB_DATA was sent", tag));
        end else if (req.reject || req.lost_ok) begin
          // a grant seen after the loss leaves its entry named here
          if (req.op == FOP_WB && req.phase != 0 && granted_wb.exists(
                  req.i
              ) && granted_wb[req.i] == tag) begin
            granted_wb.delete(req.i);
          end
          done_lost++;
          if (req.op == FOP_WB && req.phase == 2 && req.data_cycle > lost_cycle) begin
            done_discard++;
          end
          complete(tag);
        end else if (!have_rec || !rec.final_sent || rec.final_kind != FIN_ERR) begin
          fail($sformatf("tag %0d: ERR that the peer did not send", tag));
        end else begin
          done_err++;
          complete(tag);
        end
      end
      default: fail($sformatf("tag %0d: unexpected opcode %p", tag, msg.hdr));
    endcase
  endfunction

  // messages for the stand-in in_trk and snp_retry ports, in order per channel
  function automatic void stub_receive(int unsigned dest, fab_msg_t hdr);
    if (hdr.addr[39:32] != FromDieMark || hdr.addr[31:28] != 4'(dest)) begin
      fail($sformatf("stand-in port %0d got %p", dest, hdr));
    end else if (hdr.addr[27:0] != 28'(die_stub_expect[dest])) begin
      fail($sformatf(
           "stand-in port %0d: sequence %0d, expected %0d",
           dest,
           hdr.addr[27:0],
           die_stub_expect[dest]
           ));
    end
    die_stub_expect[dest]++;
  endfunction

  function automatic void die_stub_message(int unsigned dest);
    die_msg_t out;
    fab_op_e ops[3][3] = '{
        '{FOP_COMP, FOP_WB_GRANT, FOP_SNP_RSP},
        '{FOP_COMP_DATA, FOP_SNP_DATA, FOP_COMP_DATA},
        '{FOP_SNP_SHARED, FOP_SNP_INV, FOP_SNP_SHARED}
    };
    int unsigned channel;
    channel          = (dest == 0) ? ChRsp : (dest == 1) ? ChDat : ChSnp;
    out.due          = cycle;
    out.msg          = '0;
    out.msg.hdr.op   = ops[dest][$urandom%3];
    out.msg.hdr.addr = {FromDieMark, 4'(dest), 28'(die_stub_seq[dest])};
    out.msg.hdr.tag  = fab_tag_t'($urandom);
    out.msg.data     = random_line();
    die_stub_seq[dest]++;
    die_out_q[channel].push_back(out);
  endfunction

  // ===========================================================================
  // Peer model
  // ===========================================================================

  function automatic int unsigned alloc_ack();
    for (int unsigned tries = 0; tries < PeerAcks; tries++) begin
      int unsigned k;
      k        = next_ack;
      next_ack = (next_ack + 1) % PeerAcks;
      if (!peer_ack.exists(k) && !peer_stale.exists(k)) begin
        return k;
      end
    end
    return PeerAcks;
  endfunction

  function automatic void schedule(line_addr_t addr, event_e what, msg_type_e mtype,
                                   int unsigned id_a, int unsigned id_b, moesi_e state,
                                   line_data_t data);
    peer_event_t answer;
    answer.due                = cycle + 4 + $urandom % max_delay;
    answer.stream             = stream_of(addr);
    answer.rdat               = (mtype == MSG_COMP_DATA);
    answer.what               = what;
    answer.addr               = addr;
    answer.msg                = '0;
    answer.msg.msg.mtype      = mtype;
    answer.msg.msg.body.addr  = addr;
    answer.msg.msg.body.id_a  = msg_id_t'(id_a);
    answer.msg.msg.body.id_b  = msg_id_t'(id_b);
    answer.msg.msg.body.state = state;
    answer.msg.data           = data;
    peer_event_q.push_back(answer);
  endfunction

  function automatic void peer_request(int unsigned stream, txn_msg_t msg);
    line_addr_t  addr;
    int unsigned tag;
    int unsigned id;
    peer_rec_t   rec;
    epoch_t      sent_epoch;
    addr = msg.body.addr;
    id   = msg.body.id_a;
    if (peer_gone) begin
      fail($sformatf("request %p reached the link after the peer loss", msg));
      return;
    end
    if (stream_of(addr) != 1'(stream)) begin
      fail($sformatf("request for %h on stream %0d", addr, stream));
    end
    if (!tag_of.exists(addr)) begin
      fail($sformatf("request for %h, which the die did not send", addr));
      return;
    end
    tag = tag_of[addr];
    if (id >= OutTrkEntries || id[OutIdW-1] != stream[0]) begin
      fail($sformatf("request id_a %0d outside the bank of stream %0d", id, stream));
    end
    if (peer_open.exists(id) || granted_wb.exists(id)) begin
      fail($sformatf("entry %0d allocated twice", id));
    end
    if (peer_rec.exists(addr)) begin
      fail($sformatf("second request for %h", addr));
    end
    sent_epoch = die_req[tag].epoch;
    if (epoch_t'(msg.body.epoch - sent_epoch) > epoch_t'(epoch - sent_epoch)) begin
      fail($sformatf("request epoch %0d, sent in %0d, now %0d", msg.body.epoch, sent_epoch, epoch));
    end
    unique case (die_req[tag].op)
      FOP_RD_SHARED: if (msg.mtype != MSG_RD_SHARED) fail("RD_SHARED type changed");
      FOP_RD_UNIQUE: if (msg.mtype != MSG_RD_UNIQUE) fail("RD_UNIQUE type changed");
      FOP_UPGRADE:   if (msg.mtype != MSG_UPGRADE) fail("UPGRADE type changed");
      default: begin
        fail($sformatf("writeback for %h on the request class: %p", addr, msg));
        return;
      end
    endcase
    peer_open[id] = 1'b1;

    rec = '{
        i: 0,
        mtype: MSG_NONE,
        final_kind: FIN_NONE,
        final_sent: 1'b0,
        data_seen: 1'b0,
        data: '0,
        state: ST_I,
        k: 0,
        gen: 0
    };
    rec.i = id;
    rec.mtype = msg.mtype;
    rec.final_kind = FIN_NONE;
    rec.data = random_line();
    begin
      rec.k = alloc_ack();
      if (old_k.exists(rec.k)) begin
        k_reused++;
      end
      if (chance(3) || rec.k == PeerAcks) begin
        rec.final_kind = FIN_ERR;
        schedule(addr, EV_FINAL, MSG_ERR_RSP, id, 0, ST_I, '0);
      end else begin
        peer_ack[rec.k] = addr;
        rec.state = (msg.mtype == MSG_RD_SHARED) ?
            (chance(50) ? ST_S : ST_E) : (chance(50) ? ST_E : ST_M);
        if (msg.mtype == MSG_UPGRADE && chance(50)) begin
          rec.final_kind = FIN_COMP;
          schedule(addr, EV_FINAL, MSG_COMP, id, rec.k, rec.state, '0);
        end else begin
          rec.final_kind = FIN_COMP_DATA;
          schedule(addr, EV_FINAL, MSG_COMP_DATA, id, rec.k, rec.state, rec.data);
        end
      end
    end
    peer_rec[addr] = rec;
  endfunction

  // The whole writeback arrives in one data message naming the granted entry.
  function automatic void peer_wb_data(int unsigned stream, txn_dat_t dat);
    int unsigned i;
    line_addr_t  addr;
    int unsigned tag;
    epoch_t      sent_epoch;
    peer_rec_t   rec;
    i = dat.msg.body.id_a;
    if (peer_gone) begin
      fail("WB_DATA reached the link after the peer loss");
      return;
    end
    if (dat.msg.mtype != MSG_WB_DATA || !granted_wb.exists(i)) begin
      fail($sformatf("WB_DATA for an entry %0d that was not granted: %p", i, dat.msg));
      return;
    end
    tag = granted_wb[i];
    granted_wb.delete(i);
    addr = die_req[tag].addr;
    if (die_req[tag].phase != 2) begin
      fail($sformatf("WB_DATA for %h before the die sent it", addr));
    end
    if (dat.msg.body.addr != addr || stream_of(addr) != 1'(stream)) begin
      fail($sformatf(
           "WB_DATA address %h, expected %h on stream %0d", dat.msg.body.addr, addr, stream));
    end
    if (dat.data != die_req[tag].wb_data || dat.msg.body.state != die_req[tag].wb_state) begin
      fail($sformatf("WB_DATA for %h: line or state differ", addr));
    end
    sent_epoch = die_req[tag].epoch;
    if (epoch_t'(dat.msg.body.epoch - sent_epoch) > epoch_t'(epoch - sent_epoch)) begin
      fail($sformatf(
           "WB_DATA epoch %0d, sent in %0d, now %0d", dat.msg.body.epoch, sent_epoch, epoch));
    end
    if (peer_rec.exists(addr)) begin
      fail($sformatf("second transaction for %h on the link", addr));
    end
    wb_lines++;
    peer_open[i] = 1'b1;
    rec = '{
        i: i,
        mtype: MSG_WB_DATA,
        final_kind: FIN_NONE,
        final_sent: 1'b0,
        data_seen: 1'b1,
        data: '0,
        state: ST_I,
        k: 0,
        gen: 0
    };
    if (chance(5)) begin
      rec.final_kind = FIN_ERR;
      schedule(addr, EV_FINAL, MSG_ERR_RSP, i, 0, ST_I, '0);
    end else begin
      rec.final_kind = FIN_COMP;
      schedule(addr, EV_FINAL, MSG_COMP, i, 0, ST_I, '0);
    end
    peer_rec[addr] = rec;
  endfunction

  function automatic void peer_comp_ack(int unsigned stream, txn_msg_t msg);
    int unsigned k;
    k = msg.body.id_a;
    if (msg.mtype != MSG_COMP_ACK) begin
      fail($sformatf("unexpected message on the response class: %p", msg));
    end else if (old_ack.exists(msg.body.addr)) begin
      fail($sformatf("COMP_ACK %0d of line %h from before a loss reached the link", k, msg.body.addr
           ));
    end else if (peer_gone) begin
      fail($sformatf("COMP_ACK %0d reached the link while the peer is lost", k));
    end else if (peer_stale.exists(k)) begin
      fail($sformatf("COMP_ACK %0d from before the loss reached the link after the relink", k));
    end else if (peer_ack.exists(k)) begin
      if (peer_ack[k] != msg.body.addr || stream_of(msg.body.addr) != 1'(stream)) begin
        fail($sformatf("COMP_ACK %0d: address %h on stream %0d", k, msg.body.addr, stream));
      end
      peer_ack.delete(k);
      acks_seen++;
    end else begin
      fail($sformatf("COMP_ACK for unknown entry %0d", k));
    end
  endfunction

  // an answer that the bridge took from the link
  function automatic void peer_sent(peer_event_t answer);
    unique case (answer.what)
      EV_FINAL: begin
        if (peer_rec.exists(answer.addr)) begin
          peer_rec[answer.addr].final_sent = 1'b1;
          peer_rec[answer.addr].gen        = losses;
          peer_open.delete(peer_rec[answer.addr].i);
        end
      end
      EV_UNKNOWN: begin
        unknown_expect++;
        unknown_ids.push_back(answer.msg.msg.body.id_a);
        unknown_events.push_back(answer);
      end
      default: begin
        bad_msg_expect++;
        bad_types.push_back(answer.msg.msg.mtype);
      end
    endcase
  endfunction

  // responses that name no open entry, on stream 0 only
  function automatic void inject_unknown();
    peer_event_t answer;
    answer.due = cycle;
    answer.stream = 0;
    answer.rdat = chance(30);
    answer.addr = '0;
    answer.msg = '0;
    answer.msg.msg.mtype = answer.rdat ? MSG_COMP_DATA : (chance(50) ? MSG_COMP : MSG_ERR_RSP);
    answer.msg.msg.body.id_a = chance(50) ? msg_id_t'(OutTrkEntries + $urandom % 64) :
        msg_id_t'((BankEntries + $urandom % BankEntries) % OutTrkEntries);
    if (answer.msg.msg.body.id_a < OutTrkEntries && answer.msg.msg.body.id_a[OutIdW-1] == 1'b0) begin
      answer.msg.msg.body.id_a[OutIdW-1] = 1'b1;
    end
    answer.what = EV_UNKNOWN;
    if (!answer.rdat && chance(20)) begin
      answer.msg.msg.mtype = MSG_SNP_RSP;
      answer.what          = EV_BAD;
    end
    if (answer.rdat) begin
      peer_rdat_q[0].push_back(answer);
    end else begin
      peer_rsp_q[0].push_back(answer);
    end
  endfunction

  // ===========================================================================
  // Reset of the models
  // ===========================================================================

  function automatic void clear_models();
    die_req.delete();
    tag_of.delete();
    die_pend_q.delete();
    die_ack_held_q.delete();
    peer_rec.delete();
    peer_open.delete();
    peer_ack.delete();
    peer_stale.delete();
    old_ack.delete();
    old_k.delete();
    losses     = 0;
    wrap_wait  = 1'b0;
    old_unsent = 0;
    granted_wb.delete();
    peer_event_q.delete();
    for (int unsigned channel = 0; channel < 4; channel++) begin
      die_out_q[channel].delete();
      die_held[channel]   = 0;
      die_given[channel]  = 0;
      die_return[channel] = 1 + $urandom % die_credit_max;
    end
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      peer_rsp_q[stream].delete();
      peer_rdat_q[stream].delete();
    end
    for (int unsigned stub = 0; stub < NumStubs; stub++) begin
      stub_q[stub].delete();
      stub_seq[stub]    = 0;
      stub_expect[stub] = 0;
    end
    for (int unsigned dest = 0; dest < 3; dest++) begin
      die_stub_seq[dest]    = 0;
      die_stub_expect[dest] = 0;
    end
    unknown_ids.delete();
    unknown_events.delete();
    bad_types.delete();
    unknown_expect = unknown_seen;
    bad_msg_expect = bad_msg_seen;
    bad_op_expect  = bad_op_seen;
    peer_gone      = 1'b0;
  endfunction

  // ===========================================================================
  // Peer loss
  // ===========================================================================

  bit          lose_request;
  bit          lose_now;
  bit          lose_hold;
  int unsigned lose_settle;

  // Answers not yet taken by the bridge are dropped, the owed
  // acknowledgements become stale, and every open request may end in ERR.
  // The acknowledgements owed at an earlier loss were all sent by the die
  // before the relink, so only the last loss keeps stale entries.
  function automatic void lose_peer();
    peer_gone  = 1'b1;
    lost_cycle = cycle;
    foreach (die_req[tag]) begin
      die_req[tag].lost_ok = 1'b1;
    end
    peer_stale.delete();
    old_k.delete();
    foreach (peer_ack[k]) begin
      peer_stale[k] = 1'b1;
      old_ack[peer_ack[k]] = k;
      old_k[k] = 1'b1;
    end
    losses++;
    peer_ack.delete();
    granted_wb.delete();
    peer_open.delete();
    peer_event_q.delete();
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      peer_rsp_q[stream].delete();
      peer_rdat_q[stream].delete();
    end
  endfunction

  // ===========================================================================
  // Models, once a cycle
  // ===========================================================================

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $display("FAIL outtrk: watchdog at cycle %0d", cycle);
      $finish;
    end

    if (!rst_n) begin
      clear_models();
      if (b2d_req_valid != '0 || b2d_snp_valid != '0 || b2d_rsp_valid != '0
          || b2d_dat_valid != '0) begin
        fail("bridge sends to the die in reset");
      end
      if ({d2b_req_crd, d2b_snp_crd, d2b_rsp_crd, d2b_dat_crd} != '0) begin
        fail("credits returned in reset");
      end
      d2b_req_valid     <= '0;
      d2b_snp_valid     <= '0;
      d2b_rsp_valid     <= '0;
      d2b_dat_valid     <= '0;
      b2d_req_crd       <= '0;
      b2d_snp_crd       <= '0;
      b2d_rsp_crd       <= '0;
      b2d_dat_crd       <= '0;
      unpack_rsp_valid  <= '0;
      unpack_rdat_valid <= '0;
      stub_valid        <= '0;
      pack_req_ready    <= '0;
      pack_rsp_ready    <= '0;
      pack_wdat_ready   <= '0;
      it_rsp_ready      <= '0;
      it_dat_ready      <= '0;
      sr_snp_ready      <= '0;
      peer_lost         <= 1'b0;
    end else begin
      logic     [3:0][CrdW-1:0] crd;
      logic     [3:0][     3:0] rx_valid;
      fab_dat_t [3:0][     3:0] rx_msg;

      // -----------------------------------------------------------------------
      // Credits and messages from the bridge
      // -----------------------------------------------------------------------

      crd = {d2b_dat_crd, d2b_rsp_crd, d2b_snp_crd, d2b_req_crd};
      if (!ready_q && crd != '0) begin
        fail("credits returned before the bridge is ready");
      end
      for (int unsigned channel = 0; channel < 4; channel++) begin
        die_held[channel] += crd[channel];
      end

      rx_valid = '0;
      rx_msg   = '0;
      for (int unsigned lane = 0; lane < 2; lane++) begin
        rx_valid[ChReq][lane]   = b2d_req_valid[lane];
        rx_msg[ChReq][lane].hdr = b2d_req[lane];
        rx_valid[ChSnp][lane]   = b2d_snp_valid[lane];
        rx_msg[ChSnp][lane].hdr = b2d_snp[lane];
        rx_valid[ChDat][lane]   = b2d_dat_valid[lane];
        rx_msg[ChDat][lane]     = b2d_dat[lane];
      end
      for (int unsigned lane = 0; lane < 4; lane++) begin
        rx_valid[ChRsp][lane]   = b2d_rsp_valid[lane];
        rx_msg[ChRsp][lane].hdr = b2d_rsp[lane];
      end
      for (int unsigned channel = 0; channel < 4; channel++) begin
        int unsigned count;
        count = 0;
        for (int unsigned lane = 0; lane < 4; lane++) begin
          if (rx_valid[channel][lane]) begin
            if (lane != count) begin
              fail($sformatf("channel %0d: lane %0d valid after a gap", channel, lane));
            end
            count++;
            die_receive(channel, rx_msg[channel][lane]);
          end
        end
        if (count > die_given[channel]) begin
          fail($sformatf(
               "channel %0d: %0d messages on %0d credits", channel, count, die_given[channel]));
          die_given[channel] = 0;
        end else begin
          die_given[channel] -= count;
        end
        die_return[channel] += count;
      end

      // stand-in trackers on the die-to-bridge side
      for (int unsigned lane = 0; lane < RspLanes; lane++) begin
        if (it_rsp_valid[lane] && it_rsp_ready[lane]) stub_receive(0, it_rsp[lane]);
      end
      for (int unsigned lane = 0; lane < DatLanes; lane++) begin
        if (it_dat_valid[lane] && it_dat_ready[lane]) stub_receive(1, it_dat[lane].hdr);
      end
      for (int unsigned lane = 0; lane < SnpLanes; lane++) begin
        if (sr_snp_valid[lane] && sr_snp_ready[lane]) stub_receive(2, sr_snp[lane]);
      end

      // -----------------------------------------------------------------------
      // Link side
      // -----------------------------------------------------------------------

      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        for (int unsigned lane = 0; lane < TxLanes; lane++) begin
          if (pack_req_ready[stream] && pack_req_valid[stream][lane]) begin
            sends_seen[stream]++;
            peer_request(stream, pack_req[stream][lane]);
          end
          if (pack_rsp_ready[stream] && pack_rsp_valid[stream][lane]) begin
            peer_comp_ack(stream, pack_rsp[stream][lane]);
          end
          if (pack_wdat_ready[stream] && pack_wdat_valid[stream][lane]) begin
            peer_wb_data(stream, pack_wdat[stream][lane]);
          end
        end
        if (unpack_rsp_valid[stream][0] && unpack_rsp_ready[stream][0]) begin
          peer_sent(peer_rsp_q[stream].pop_front());
          if (unpack_rsp_valid[stream][1] && unpack_rsp_ready[stream][1]) begin
            peer_sent(peer_rsp_q[stream].pop_front());
          end
        end else if (unpack_rsp_valid[stream][1] && unpack_rsp_ready[stream][1]) begin
          fail("lane 1 of a response taken before lane 0");
        end
        if (unpack_rdat_valid[stream] && unpack_rdat_ready[stream]) begin
          peer_sent(peer_rdat_q[stream].pop_front());
        end
      end

      // stand-in sources on the bridge-to-die side
      for (int unsigned stub = 0; stub < NumStubs; stub++) begin
        for (int unsigned lane = 0; lane < StubLanes[stub]; lane++) begin
          if (stub_valid[stub][lane] && stub_ready[stub][lane]) begin
            void'(stub_q[stub].pop_front());
          end
        end
      end

      // -----------------------------------------------------------------------
      // Error outputs
      // -----------------------------------------------------------------------

      unknown_seen += err_unknown_id;
      if (err_unknown_id) begin
        if (unknown_ids.size() == 0) begin
          fail("unknown-ID flag without an injected ID");
        end else if (err_die || err_id != fab_tag_t'(unknown_ids[0])) begin
          fail($sformatf(
               "unknown-ID flag names %0d (die %0d), expected link ID %0d",
               err_id,
               err_die,
               unknown_ids[0]
               ));
          void'(unknown_ids.pop_front());
        end else if (err_unknown_info.mtype != unknown_events[0].msg.msg.mtype ||
                     err_unknown_info.stream != 1'(unknown_events[0].stream) ||
                     err_unknown_info.plane != 1'b0) begin
          fail($sformatf(
               "unknown-ID log of ID %0d: type %0d stream %0d plane %0d, expected type %0d stream %0d",
               err_id,
               err_unknown_info.mtype,
               err_unknown_info.stream,
               err_unknown_info.plane,
               unknown_events[0].msg.msg.mtype,
               unknown_events[0].stream
               ));
          void'(unknown_ids.pop_front());
        end else begin
          void'(unknown_ids.pop_front());
        end
        if (unknown_events.size() != 0) void'(unknown_events.pop_front());
      end
      if (err_bad_msg) begin
        if (bad_types.size() == 0) begin
          fail("bad-message flag without an injected message");
        end else begin
          if (err_bad_mtype != bad_types[0]) begin
            fail($sformatf(
                 "bad message logged as type %0d, sent as %0d", err_bad_mtype, bad_types[0]));
          end
          void'(bad_types.pop_front());
        end
      end
      bad_msg_seen += err_bad_msg;
      bad_op_seen += err_bad_op[ChReq];
      if (err_bad_op[ChReq] && err_op[ChReq] != FOP_COMP) begin
        fail($sformatf("bad opcode flagged with opcode %0d, sent as %0d", err_op[ChReq], FOP_COMP));
      end
      if (err_bad_op[3:1] != '0 || err_d2b_ovf != '0 || err_b2d_ovf != '0) begin
        fail($sformatf(
             "error output: bad op %b, d2b overflow %b, b2d overflow %b",
             err_bad_op,
             err_d2b_ovf,
             err_b2d_ovf
             ));
      end
      if (open_count > max_open) begin
        max_open = open_count;
      end

      // -----------------------------------------------------------------------
      // Peer answers and new traffic
      // -----------------------------------------------------------------------

      // The tracker flushes its link queues two cycles after the loss, so
      // pack is held off until then. A response held in the tracker's input
      // register can be dropped without a flag, so the error counts restart
      // once the flush is over.
      if (lose_request) begin
        lose_request = 1'b0;
        lose_now     = 1'b1;
        lose_settle  = 5;
        lose_peer();
      end else begin
        lose_now = 1'b0;
      end
      lose_hold = lose_now || lose_settle == 4;
      if (lose_settle != 0) begin
        lose_settle--;
        if (lose_settle == 0) begin
          unknown_ids.delete();
          unknown_events.delete();
          bad_types.delete();
          unknown_expect = unknown_seen;
          bad_msg_expect = bad_msg_seen;
        end
      end

      if (!peer_hold) begin
        for (int index = peer_event_q.size() - 1; index >= 0; index--) begin
          if (peer_event_q[index].due <= cycle) begin
            if (peer_event_q[index].rdat) begin
              peer_rdat_q[peer_event_q[index].stream].push_back(peer_event_q[index]);
            end else begin
              peer_rsp_q[peer_event_q[index].stream].push_back(peer_event_q[index]);
            end
            peer_event_q.delete(index);
          end
        end
      end
      if (inject_on && !peer_gone && chance(1)) begin
        inject_unknown();
      end

      if (first_armed && !first_sent && die_pend_q.size() == 0) begin
        new_request();
      end
      if (chance(gen_pct)) begin
        new_request();
      end
      for (int unsigned stub = 0; stub < NumStubs; stub++) begin
        if (chance(stub_pct)) begin
          fab_dat_t msg;
          msg          = '0;
          msg.hdr.op   = StubOp[stub];
          msg.hdr.addr = {ToDieMark, 4'(stub), 28'(stub_seq[stub])};
          msg.hdr.tag  = fab_tag_t'($urandom);
          msg.data     = {16{msg.hdr.addr[31:0]}};
          stub_seq[stub]++;
          stub_q[stub].push_back(msg);
        end
      end
      for (int unsigned dest = 0; dest < 3; dest++) begin
        if (chance(stub_pct)) begin
          die_stub_message(dest);
        end
      end

      // -----------------------------------------------------------------------
      // Die to bridge
      // -----------------------------------------------------------------------

      begin
        logic     [ReqLanes-1:0] req_valid;
        fab_msg_t [ReqLanes-1:0] req_msg;
        req_valid = '0;
        req_msg   = '0;
        if (first_armed && !first_sent && die_held[ChReq] > 0) begin
          first_tag  = die_pend_q[0];
          first_sent = 1'b1;
        end
        if (chance(85) || (first_armed && first_sent && first_tag == die_pend_q[0])) begin
          for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
            if (die_held[ChReq] > 0 && die_pend_q.size() > 0) begin
              int unsigned tag;
              if (inject_on && lane == 0 && !(first_armed && tag_is_first()) && chance(1)) begin
                req_msg[lane]    = '0;
                req_msg[lane].op = FOP_COMP;
                bad_op_expect++;
              end else begin
                tag                  = die_pend_q.pop_front();
                req_msg[lane].op     = die_req[tag].op;
                req_msg[lane].addr   = die_req[tag].addr;
                req_msg[lane].tag    = fab_tag_t'(tag);
                req_msg[lane].ack_id = '0;
                req_msg[lane].state  = (die_req[tag].op == FOP_WB) ? die_req[tag].wb_state : ST_I;
                die_req[tag].epoch   = epoch;
                if (reject) begin
                  die_req[tag].reject = 1'b1;
                end
                issued++;
                die_sent_req[stream_of(die_req[tag].addr)]++;
              end
              req_valid[lane] = 1'b1;
              die_held[ChReq]--;
            end
          end
        end
        d2b_req_valid <= req_valid;
        d2b_req       <= req_msg;
      end

      begin
        logic     [3:0][3:0] out_valid;
        fab_dat_t [3:0][3:0] out_msg;
        out_valid = '0;
        out_msg   = '0;
        for (int unsigned channel = 1; channel < 4; channel++) begin
          for (int unsigned lane = 0; lane < lanes_of(channel); lane++) begin
            if (die_held[channel] > 0 && die_out_q[channel].size() > 0
                && die_out_q[channel][0].due <= cycle) begin
              die_msg_t out;
              out = die_out_q[channel].pop_front();
              if (out.msg.hdr.op == FOP_WB_DATA) begin
                die_req[tag_of[out.msg.hdr.addr]].phase      = 2;
                die_req[tag_of[out.msg.hdr.addr]].data_cycle = cycle;
              end
              if (out.msg.hdr.op == FOP_COMP_ACK && peer_gone) begin
                if (cleanup) begin
                  acks_in_cleanup++;
                end else begin
                  acks_after_cleanup++;
                end
              end
              if (out.msg.hdr.op == FOP_COMP_ACK && old_ack.exists(out.msg.hdr.addr)) begin
                old_sent++;
                if (old_unsent != 0) begin
                  old_unsent--;
                  wrap_wait = (old_unsent != 0);
                end
              end
              out_valid[channel][lane] = 1'b1;
              out_msg[channel][lane]   = out.msg;
              die_held[channel]--;
            end
          end
        end
        d2b_snp_valid <= out_valid[ChSnp][SnpLanes-1:0];
        d2b_rsp_valid <= out_valid[ChRsp];
        d2b_dat_valid <= out_valid[ChDat][DatLanes-1:0];
        for (int unsigned lane = 0; lane < 4; lane++) begin
          d2b_rsp[lane] <= out_msg[ChRsp][lane].hdr;
        end
        for (int unsigned lane = 0; lane < 2; lane++) begin
          d2b_snp[lane] <= out_msg[ChSnp][lane].hdr;
          d2b_dat[lane] <= out_msg[ChDat][lane];
        end
      end

      // credits the die hands back to the bridge
      begin
        logic [3:0][CrdW-1:0] give;
        for (int unsigned channel = 0; channel < 4; channel++) begin
          int unsigned count;
          count = chance(60) ? $urandom % 5 : 0;
          if (count > die_return[channel]) begin
            count = die_return[channel];
          end
          die_return[channel] -= count;
          die_given[channel] += count;
          give[channel] = CrdW'(count);
        end
        b2d_req_crd <= give[ChReq];
        b2d_snp_crd <= give[ChSnp];
        b2d_rsp_crd <= give[ChRsp];
        b2d_dat_crd <= give[ChDat];
      end

      // -----------------------------------------------------------------------
      // Stand-ins, link ports and the peer's answers
      // -----------------------------------------------------------------------

      it_rsp_ready <= RspLanes'((1 << (chance(sink_pct) ? $urandom % (RspLanes + 1) : 0)) - 1);
      it_dat_ready <= DatLanes'((1 << (chance(sink_pct) ? $urandom % (DatLanes + 1) : 0)) - 1);
      sr_snp_ready <= SnpLanes'((1 << (chance(sink_pct) ? $urandom % (SnpLanes + 1) : 0)) - 1);

      for (int unsigned stub = 0; stub < NumStubs; stub++) begin
        for (int unsigned lane = 0; lane < RspLanes; lane++) begin
          stub_valid[stub][lane] <= (lane < StubLanes[stub]) && (lane < stub_q[stub].size());
          stub_msg[stub][lane]   <= (lane < stub_q[stub].size()) ? stub_q[stub][lane] : '0;
        end
      end

      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        pack_req_ready[stream] <= !lose_hold && !link_down && !held[stream] && chance(pack_pct);
        pack_rsp_ready[stream] <= !lose_hold && !link_down && !rsp_held && chance(pack_pct);
        pack_wdat_ready[stream] <= !lose_hold && !link_down && !held[stream] && !lines_held[stream]
            && chance(
            pack_pct
        );
        for (int unsigned lane = 0; lane < RxLanes; lane++) begin
          unpack_rsp_valid[stream][lane] <= lane < peer_rsp_q[stream].size();
          unpack_rsp[stream][lane] <= (lane < peer_rsp_q[stream].size())
              ? peer_rsp_q[stream][lane].msg.msg : '0;
        end
        unpack_rdat_valid[stream] <= peer_rdat_q[stream].size() > 0;
        unpack_rdat[stream] <= (peer_rdat_q[stream].size() > 0) ? peer_rdat_q[stream][0].msg : '0;
      end
      peer_lost <= lose_now;
    end
    ready_q <= ready;
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic leave_reset();
    rst_n <= 1'b1;
    wait_cycles(2 + $urandom % 10);
    first_armed = 1'b1;
    first_sent  = 1'b0;
    first_done  = 1'b0;
    ready <= 1'b1;
  endtask

  task automatic drain(string name);
    int unsigned waited;
    gen_pct   = 0;
    stub_pct  = 0;
    inject_on = 1'b0;
    peer_hold = 1'b0;
    waited    = 0;
    while (die_req.num() != 0 || die_pend_q.size() != 0 || peer_ack.num() != 0
           || die_out_q[ChRsp].size() != 0 || die_out_q[ChDat].size() != 0
           || die_out_q[ChSnp].size() != 0 || stub_pending() || cleanup) begin
      @(posedge clk);
      waited++;
      if (waited > DrainLimit) begin
        fail($sformatf(
             "%s: drain timed out, %0d requests open, %0d at the peer, open count %0d",
             name,
             die_req.num(),
             peer_rec.num(),
             open_count
             ));
        foreach (die_req[tag]) begin
          $display("  open tag %0d op %s addr %h phase %0d", tag, die_req[tag].op.name(),
                   die_req[tag].addr, die_req[tag].phase);
        end
        break;
      end
    end
    wait_cycles(20);
    if (open_count != '0 || old_count != '0 || cleanup) begin
      fail($sformatf(
           "%s: tracker not empty after drain (open %0d, old %0d)", name, open_count, old_count));
    end
    for (int unsigned channel = 0; channel < 4; channel++) begin
      if (die_held[channel] != D2bCredits[channel]) begin
        fail($sformatf(
             "%s: die holds %0d credits on channel %0d, expected %0d",
             name,
             die_held[channel],
             channel,
             D2bCredits[channel]
             ));
      end
      if (b2d_credit[channel] != 8'(die_given[channel])) begin
        fail($sformatf(
             "%s: bridge holds %0d credits on channel %0d, the die gave %0d",
             name,
             b2d_credit[channel],
             channel,
             die_given[channel]
             ));
      end
    end
    if (unknown_seen != unknown_expect || bad_msg_seen != bad_msg_expect
        || bad_op_seen != bad_op_expect) begin
      fail($sformatf(
           "%s: errors flagged unknown %0d/%0d, bad message %0d/%0d, bad opcode %0d/%0d",
           name,
           unknown_seen,
           unknown_expect,
           bad_msg_seen,
           bad_msg_expect,
           bad_op_seen,
           bad_op_expect
           ));
    end
    $display("%s: drained after %0d cycles, %0d issued, %0d completed", name, waited, issued,
             completed);
  endtask

  function automatic bit stub_pending();
    for (int unsigned stub = 0; stub < NumStubs; stub++) begin
      if (stub_q[stub].size() != 0 || stub_expect[stub] != stub_seq[stub]) begin
        return 1'b1;
      end
    end
    for (int unsigned dest = 0; dest < 3; dest++) begin
      if (die_stub_expect[dest] != die_stub_seq[dest]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit tag_is_first();
    return first_sent && die_pend_q.size() > 0 && die_pend_q[0] == first_tag;
  endfunction

  task automatic check_first(string name);
    if (!first_sent || !first_done) begin
      fail($sformatf(
           "%s: the first request after reset was not sent at the first credit or did not complete",
           name
           ));
    end
    first_armed = 1'b0;
  endtask

  task automatic random_traffic(int unsigned cycles);
    gen_pct   = 40;
    stub_pct  = 15;
    inject_on = 1'b1;
    wait_cycles(cycles);
  endtask

  // every entry busy: the die gets no request credit
  task automatic full_tracker();
    int unsigned waited;
    int unsigned filled;
    peer_hold = 1'b1;
    alternate = 1'b1;
    gen_pct   = 90;
    waited    = 0;
    while (open_count != OpenCntW'(OutTrkEntries)) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        fail($sformatf("full: tracker reached only %0d entries", open_count));
        break;
      end
    end
    // the stream queues in front of the banks fill up behind the tracker
    filled = 0;
    for (int unsigned quiet = 0; quiet < 40; quiet++) begin
      @(posedge clk);
      filled++;
      if (d2b_req_crd != '0 || die_held[ChReq] != 0) quiet = 0;
      if (filled > 5000) begin
        fail("full: the die still gets request credits 5,000 cycles after the tracker filled");
        break;
      end
    end
    for (int unsigned count = 0; count < 300; count++) begin
      @(posedge clk);
      if (d2b_req_crd != '0) begin
        fail("full: request credit returned while every entry is busy");
        break;
      end
      if (open_count != OpenCntW'(OutTrkEntries)) begin
        fail($sformatf("full: open count fell to %0d while the peer holds its answers", open_count
             ));
        break;
      end
    end
    if (die_held[ChReq] != 0 || die_pend_q.size() == 0) begin
      fail($sformatf(
           "full: die holds %0d request credits with %0d requests waiting",
           die_held[ChReq],
           die_pend_q.size()
           ));
    end

    // one failover and one restore advance the epoch twice
    plane_up <= 2'b01;
    wait_cycles(10);
    if (old_count != OpenCntW'(OutTrkEntries) || !old_open) begin
      fail($sformatf(
           "full: %0d entries counted old after the epoch advanced, expected %0d",
           old_count,
           OutTrkEntries
           ));
    end
    plane_up <= 2'b11;
    wait_cycles(10);
    gen_pct   = 40;
    peer_hold = 1'b0;
    alternate = 1'b0;
    $display("full: %0d entries busy after %0d cycles, die held off", OutTrkEntries, waited);
  endtask

  // Stream 0 is held at pack, as in a failover, with writebacks waiting for
  // line places and reads waiting for the link behind them. Stream 1 then
  // runs at one request a cycle and must keep its entries flowing.
  task automatic held_stream();
    int unsigned sent_before;
    int unsigned taken_before;
    int unsigned offered;
    int unsigned taken;
    int unsigned held_taken;
    int unsigned held_before;
    int unsigned space_max;
    held        = 2'b01;
    only_stream = 0;
    only_wb     = 1'b1;
    gen_pct     = 100;
    wait_cycles(LinkWbDepth + 8);
    only_wb = 1'b0;
    no_wb   = 1'b1;
    gen_pct = 0;
    for (int unsigned count = 0; count < LinkReqDepth + 8; count++) begin
      new_request();
    end
    no_wb = 1'b0;
    wait_cycles(2 * wb_delay + 100);
    held_before  = sends_seen[0] + grants_seen[0];

    only_stream  = 1;
    gen_pct      = 100;
    sent_before  = die_sent_req[1];
    taken_before = sends_seen[1] + grants_seen[1];
    space_max    = 0;
    if (places_free(0) != 0) begin
      fail($sformatf("held stream: %0d line places of stream 0 still free", places_free(0)));
    end
    for (int unsigned count = 0; count < 2000; count++) begin
      @(posedge clk);
      if (u_out_trk.req_space[0] > space_max) space_max = u_out_trk.req_space[0];
    end
    gen_pct    = 0;
    offered    = die_sent_req[1] - sent_before;
    taken      = sends_seen[1] + grants_seen[1] - taken_before;
    held_taken = sends_seen[0] + grants_seen[0] - held_before;
    $display("held stream: stream 1 took %0d of %0d requests in 2,000 cycles, stream 0 took %0d",
             taken, offered, held_taken);
    // A stream-1 request taken within the window needs only room in bank 1,
    // which holds 32 entries in the reduced build against a peer of up to
    // 200 cycles, so 400 is well below the rate of either build.
    if (taken < 400) begin
      fail($sformatf(
           "held stream: stream 1 took %0d of %0d requests while stream 0 was held", taken, offered
           ));
    end
    if (held_taken != 0) begin
      fail($sformatf("held stream: stream 0 sent or granted %0d requests while held", held_taken));
    end
    if (space_max >= InReqDepth) begin
      fail("held stream: stream 0 queue ran empty while held");
    end
    held        = '0;
    only_stream = -1;
    gen_pct     = 40;
  endtask

  // Pack takes no writeback line of stream 0, so its writebacks take all
  // line places and wait for their grants. The reads of stream 0 behind them
  // must still be allocated and sent. The peer answers within 40 cycles, so
  // the entries the writebacks leave in a reduced bank carry 400 easily.
  task automatic held_lines();
    int unsigned sent_before;
    int unsigned offered_before;
    int unsigned grants_before;
    int unsigned sent;
    int unsigned offered;
    lines_held  = 2'b01;
    max_delay   = 40;
    only_stream = 0;
    only_wb     = 1'b1;
    gen_pct     = 100;
    wait_cycles(LinkWbDepth + 4);
    only_wb = 1'b0;
    no_wb   = 1'b1;
    wait_cycles(2 * wb_delay + 100);
    if (places_free(0) != 0) begin
      fail($sformatf("held lines: %0d line places of stream 0 still free", places_free(0)));
    end

    sent_before    = sends_seen[0];
    offered_before = die_sent_req[0];
    grants_before  = grants_seen[0];
    wait_cycles(2000);
    gen_pct = 0;
    sent    = sends_seen[0] - sent_before;
    offered = die_sent_req[0] - offered_before;
    $display("held lines: stream 0 sent %0d of %0d requests in 2,000 cycles", sent, offered);
    if (sent < 400) begin
      fail($sformatf(
           "held lines: stream 0 sent %0d of %0d requests behind its writebacks", sent, offered));
    end
    if (grants_seen[0] != grants_before) begin
      fail($sformatf(
           "held lines: %0d writebacks granted without a line place", grants_seen[0] - grants_before
           ));
    end
    lines_held  = '0;
    max_delay   = 200;
    no_wb       = 1'b0;
    only_stream = -1;
    gen_pct     = 40;
  endtask

  // The peer holds every answer, as a peer whose write-data buffers are all
  // taken. Writebacks of stream 0 take the entries they may and wait for
  // their grants beyond that. The reads of stream 0 offered behind them must
  // still take the rest of the bank.
  task automatic held_writebacks();
    int unsigned writebacks;
    int unsigned grants_before;
    int unsigned sent_before;
    int unsigned granted;
    int unsigned sent;
    peer_hold     = 1'b1;
    only_stream   = 0;
    only_wb       = 1'b1;
    writebacks    = WbOpenMax + WbWaitDepth / 2;
    grants_before = grants_seen[0];
    for (int unsigned count = 0; count < writebacks; count++) begin
      new_request();
    end
    wait_cycles(2 * wb_delay + 4 * writebacks + 200);

    only_wb     = 1'b0;
    no_wb       = 1'b1;
    sent_before = sends_seen[0];
    gen_pct     = 100;
    wait_cycles(2000);
    gen_pct = 0;
    granted = grants_seen[0] - grants_before;
    sent    = sends_seen[0] - sent_before;
    $display("held writebacks: %0d of %0d writebacks granted, then %0d reads sent of stream 0",
             granted, writebacks, sent);
    if (granted > WbOpenMax) begin
      fail($sformatf(
           "held writebacks: %0d writebacks granted, at most %0d may be open", granted, WbOpenMax));
    end
    if (sent < BankEntries - WbOpenMax) begin
      fail($sformatf(
           "held writebacks: %0d reads of stream 0 took entries, expected %0d",
           sent,
           BankEntries - WbOpenMax
           ));
    end
    peer_hold   = 1'b0;
    no_wb       = 1'b0;
    only_stream = -1;
    gen_pct     = 40;
  endtask

  // Slow writeback data leaves granted entries waiting for it at the loss.
  task automatic lose_the_peer();
    int unsigned lost_before;
    int unsigned discard_before;
    int unsigned grants_before;
    int unsigned waited;
    int unsigned waiting;
    // Pack takes no writeback line until shortly before the loss. The peer is
    // lost once writebacks are granted again, so some are granted with their
    // data still to come and others still wait for their grants.
    wb_delay   = 400;
    lines_held = 2'b11;
    random_traffic(1500);
    lines_held    = '0;
    grants_before = grants_seen[0] + grants_seen[1];
    waited        = 0;
    while (grants_seen[0] + grants_seen[1] < grants_before + 2 && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    waiting = u_out_trk.g_intake[0].u_intake.wait_count + u_out_trk.g_intake[1].u_intake.wait_count;
    if (waiting == 0) begin
      fail("peer lost: no writeback waits for its grant at the loss");
    end
    wb_delay       = 40;
    lost_before    = done_lost;
    discard_before = done_discard;
    lose_request   = 1'b1;
    @(posedge clk);
    reject <= 1'b1;
    wait_cycles(300);
    drain("peer lost");
    if (done_lost == lost_before) begin
      fail("peer lost: no request completed with ERR");
    end
    if (done_discard == discard_before) begin
      fail("peer lost: no writeback data arrived after the loss");
    end
    reject <= 1'b0;
    peer_gone = 1'b0;
    wait_cycles(4);
    $display(
        "peer lost: %0d requests ended with ERR, %0d after their data was discarded, %0d writebacks waited for a grant",
        done_lost - lost_before, done_discard - discard_before, waiting);
  endtask

  // wait until the die has sent every rsp message and holds all its rsp
  // credits again, with the tracker's cleanup over
  task automatic settle_rsp(string name);
    int unsigned waited;
    waited = 0;
    while (die_out_q[ChRsp].size() != 0 || die_held[ChRsp] != D2bCredits[ChRsp] || cleanup
           || stub_pending()) begin
      @(posedge clk);
      waited++;
      if (waited > DrainLimit) begin
        fail($sformatf(
             "%s: die holds %0d rsp credits with %0d rsp messages waiting, cleanup %0d",
             name,
             die_held[ChRsp],
             die_out_q[ChRsp].size(),
             cleanup
             ));
        break;
      end
    end
  endtask

  // held COMP_ACKs to the die's rsp queue, then stand-in answers for in_trk
  function automatic void release_held_acks(int unsigned count);
    repeat (count) begin
      die_msg_t out;
      out     = die_ack_held_q.pop_front();
      out.due = cycle;
      die_out_q[ChRsp].push_back(out);
    end
    repeat (4) die_stub_message(0);
  endfunction

  // Pack takes no response until the die has no rsp credit left, and the die
  // keeps the last COMP_ACKs back. The peer is then lost and pack takes
  // nothing until the relink. The queued COMP_ACKs and those the die sends
  // during the cleanup, half of the held ones among them, must be dropped and
  // their credits returned, so the stand-in answers for in_trk queued behind
  // them get through. The other held COMP_ACKs are sent after the cleanup and
  // must be dropped too, and none may reach the link after the relink.
  task automatic acks_across_loss();
    int unsigned waited;
    int unsigned held_acks;
    int unsigned queued_acks;
    int unsigned during_before;
    int unsigned after_before;
    gen_pct     = 40;
    stub_pct    = 15;
    inject_on   = 1'b0;
    only_stream = -1;
    rsp_held    = 1'b1;
    waited      = 0;
    while (die_held[ChRsp] != 0 || die_out_q[ChRsp].size() < 8) begin
      @(posedge clk);
      waited++;
      if (waited > DrainLimit) begin
        fail("COMP_ACK loss: the die's rsp credits did not run out while pack held responses");
        break;
      end
    end
    ack_hold = 1'b1;
    wait_cycles(300);
    ack_hold  = 1'b0;
    held_acks = die_ack_held_q.size();
    if (held_acks == 0) begin
      fail("COMP_ACK loss: the die kept no COMP_ACK back");
    end

    during_before = acks_in_cleanup;
    after_before  = acks_after_cleanup;
    gen_pct       = 0;
    stub_pct      = 0;
    link_down     = 1'b1;
    lose_request  = 1'b1;
    queued_acks   = u_out_trk.ack_count + u_out_trk.link_ack_count[0] + u_out_trk.link_ack_count[1];
    if (queued_acks == 0) begin
      fail("COMP_ACK loss: no COMP_ACK waits in the tracker at the loss");
    end
    @(posedge clk);
    reject <= 1'b1;
    release_held_acks(held_acks / 2);
    settle_rsp("COMP_ACK loss, cleanup");

    // the rest, after the cleanup and before the relink
    release_held_acks(die_ack_held_q.size());
    settle_rsp("COMP_ACK loss, after the cleanup");
    wait_cycles(50);
    if (acks_in_cleanup == during_before || acks_after_cleanup == after_before) begin
      fail($sformatf(
           "COMP_ACK loss: the die sent %0d COMP_ACKs in the cleanup and %0d after it, %0d held",
           acks_in_cleanup - during_before,
           acks_after_cleanup - after_before,
           held_acks
           ));
    end
    drain("COMP_ACK loss");

    reject <= 1'b0;
    peer_gone = 1'b0;
    link_down = 1'b0;
    rsp_held  = 1'b0;
    wait_cycles(4);
    $display("COMP_ACK loss: %0d waited in the tracker, %0d came in the cleanup and %0d after it",
             queued_acks, acks_in_cleanup - during_before, acks_after_cleanup - after_before);
  endtask

  // held COMP_ACKs to the die's rsp queue, one a cycle from start cycles on
  function automatic void release_spread(int unsigned count, int unsigned start);
    for (int unsigned index = 0; index < count; index++) begin
      die_msg_t out;
      out     = die_ack_held_q.pop_front();
      out.due = cycle + start + index;
      die_out_q[ChRsp].push_back(out);
    end
  endfunction

  task automatic wait_rsp_sent(string name);
    int unsigned waited;
    waited = 0;
    while (die_out_q[ChRsp].size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > DrainLimit) begin
        fail($sformatf("%s: %0d rsp messages not sent", name, die_out_q[ChRsp].size()));
        break;
      end
    end
  endtask

  // reads and upgrades whose COMP_ACKs the die keeps back, until all are done
  task automatic collect_handles(string name, int unsigned cycles);
    int unsigned waited;
    no_wb       = 1'b1;
    only_stream = -1;
    inject_on   = 1'b0;
    stub_pct    = 15;
    gen_pct     = 40;
    ack_hold    = 1'b1;
    wait_cycles(cycles);
    gen_pct = 0;
    waited  = 0;
    while (die_req.num() != 0 || die_pend_q.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > DrainLimit) begin
        fail($sformatf("%s: %0d requests still open", name, die_req.num()));
        break;
      end
    end
    ack_hold = 1'b0;
    no_wb    = 1'b0;
    if (die_ack_held_q.size() < 16) begin
      fail($sformatf("%s: the die kept only %0d COMP_ACKs back", name, die_ack_held_q.size()));
    end
  endtask

  // The peer is lost and the link is down until the relink, which is left
  // to the caller.
  task automatic lose_and_clean(string name);
    int unsigned waited;
    link_down    = 1'b1;
    lose_request = 1'b1;
    @(posedge clk);
    reject <= 1'b1;
    wait_cycles(10);
    waited = 0;
    while (cleanup) begin
      @(posedge clk);
      waited++;
      if (waited > DrainLimit) begin
        fail($sformatf("%s: cleanup not done", name));
        break;
      end
    end
    wait_cycles(20);
  endtask

  task automatic relink();
    reject <= 1'b0;
    peer_gone = 1'b0;
    link_down = 1'b0;
  endtask

  // Completions with handles reach the die before the loss and it keeps
  // their COMP_ACKs. A third of them is sent one a cycle across the relink,
  // a third long after it, and the last third while the new peer completes
  // new reads with the same k. None may reach the link, and every new one
  // must, with its own k.
  task automatic handles_across_loss();
    int unsigned held;
    int unsigned part;
    int unsigned min_k;
    int unsigned sent_before;
    int unsigned sent_at_relink;
    int unsigned reused_before;
    collect_handles("handles across a loss", 600);
    held        = die_ack_held_q.size();
    part        = held / 3;
    sent_before = old_sent;
    lose_and_clean("handles across a loss");

    release_spread(part, 0);
    wait_cycles(part / 2);
    sent_at_relink = old_sent;
    relink();
    wait_rsp_sent("handles across a loss, relink");
    if (sent_at_relink == sent_before || old_sent == sent_at_relink) begin
      fail($sformatf("handles across a loss: %0d held COMP_ACKs sent before the relink, %0d after",
                     sent_at_relink - sent_before, old_sent - sent_at_relink));
    end

    wait_cycles(500);
    release_spread(part, 0);
    wait_rsp_sent("handles across a loss, later");

    // The new peer hands out the k of the held COMP_ACKs again.
    min_k = PeerAcks;
    foreach (die_ack_held_q[index]) begin
      int unsigned k;
      k = old_ack[die_ack_held_q[index].msg.hdr.addr];
      if (k < min_k) min_k = k;
    end
    peer_stale.delete();
    next_ack      = min_k % PeerAcks;
    reused_before = k_reused;
    gen_pct       = 40;
    stub_pct      = 15;
    no_wb         = 1'b1;
    wait_cycles(200);
    release_spread(die_ack_held_q.size(), 0);
    wait_cycles(300);
    no_wb = 1'b0;
    drain("handles across a loss");
    if (old_sent - sent_before != held) begin
      fail($sformatf(
           "handles across a loss: %0d of %0d held COMP_ACKs sent after the relink",
           old_sent - sent_before,
           held
           ));
    end
    if (k_reused == reused_before) begin
      fail("handles across a loss: the new peer gave no k of a held COMP_ACK again");
    end
    $display(
        "handles across a loss: %0d old COMP_ACKs dropped, %0d sent before the relink, %0d new reads reused their k",
        held, sent_at_relink - sent_before, k_reused - reused_before);
  endtask

  // The die keeps handles across eight losses, so the generation comes back
  // to theirs. No completion with a handle may reach the die until the die
  // has sent them all, although the requests go out, and the held ones must
  // not reach the link.
  task automatic handles_across_eight_losses();
    int unsigned held;
    int unsigned sends_before;
    int unsigned sent_before;
    collect_handles("eight losses", 300);
    held        = die_ack_held_q.size();
    sent_before = old_sent;
    for (int unsigned loss = 1; loss < 8; loss++) begin
      lose_and_clean($sformatf("eight losses, loss %0d", loss));
      relink();
      wait_cycles(4);
      random_traffic(200);
      drain($sformatf("eight losses, loss %0d", loss));
    end
    lose_and_clean("eight losses, loss 8");
    relink();
    wrap_wait  = 1'b1;
    old_unsent = held;
    wait_cycles(4);

    sends_before = sends_seen[0] + sends_seen[1];
    no_wb        = 1'b1;
    gen_pct      = 40;
    wait_cycles(300);
    gen_pct = 0;
    wait_cycles(300);
    if (sends_seen[0] + sends_seen[1] == sends_before) begin
      fail("eight losses: no request reached the link after the last relink");
    end
    if (die_req.num() == 0) begin
      fail("eight losses: every request completed while the die held old handles");
    end

    release_spread(held, 0);
    drain("eight losses");
    no_wb = 1'b0;
    if (wrap_wait || old_sent - sent_before != held) begin
      fail($sformatf("eight losses: %0d of %0d held COMP_ACKs sent", old_sent - sent_before, held));
    end
    wrap_wait = 1'b0;
    $display("eight losses: %0d handles held across eight losses, %0d requests waited for them",
             held, sends_seen[0] + sends_seen[1] - sends_before);
  endtask

  task automatic reset_in_traffic();
    random_traffic(1000 + $urandom % 1000);
    rst_n <= 1'b0;
    ready <= 1'b0;
    wait_cycles(2 + $urandom % 8);
    leave_reset();
  endtask

  initial begin
    rst_n = 1'b0;
    ready = 1'b0;
    plane_up = 2'b11;
    reject = 1'b0;
    peer_lost = 1'b0;
    cycle = 0;
    errors = 0;
    gen_pct = 0;
    stub_pct = 0;
    pack_pct = 70;
    sink_pct = 70;
    max_delay = 200;
    die_credit_max = 8;
    peer_hold = 1'b0;
    peer_gone = 1'b0;
    inject_on = 1'b0;
    alternate = 1'b0;
    next_stream = 1'b0;
    held = '0;
    lines_held = '0;
    only_stream = -1;
    only_wb = 1'b0;
    no_wb = 1'b0;
    grants_seen = '{default: 0};
    sends_seen = '{default: 0};
    die_sent_req = '{default: 0};
    rsp_held = 1'b0;
    link_down = 1'b0;
    ack_hold = 1'b0;
    {acks_in_cleanup, acks_after_cleanup} = '0;
    {old_sent, k_reused} = '0;
    lose_request = 1'b0;
    lose_now = 1'b0;
    lose_settle = 0;
    next_tag = 0;
    next_ack = 0;
    first_armed = 1'b0;
    ready_q = 1'b0;
    {issued, completed, done_read, done_upgrade, done_wb, done_err, done_lost, done_discard} = '0;
    lost_cycle = 0;
    wb_delay = 40;
    {wb_lines, acks_seen, stub_rx, max_open} = '0;
    {unknown_expect, unknown_seen, bad_msg_expect, bad_msg_seen, bad_op_expect, bad_op_seen} = '0;

    wait_cycles(5);
    leave_reset();
    random_traffic(3000);
    drain("random");
    check_first("reset");

    full_tracker();
    random_traffic(500);
    drain("full");

    held_stream();
    random_traffic(500);
    drain("held stream");

    held_lines();
    random_traffic(500);
    drain("held lines");

    held_writebacks();
    random_traffic(500);
    drain("held writebacks");

    lose_the_peer();
    random_traffic(1000);
    drain("after peer lost");

    acks_across_loss();
    random_traffic(1000);
    drain("after COMP_ACK loss");

    handles_across_loss();
    random_traffic(1000);
    drain("after handles across a loss");

    handles_across_eight_losses();
    random_traffic(1000);
    drain("after eight losses");

    reset_in_traffic();
    random_traffic(2000);
    drain("reset in traffic");
    check_first("reset in traffic");

    $display(
        "issued %0d, completed %0d: read %0d, upgrade %0d, writeback %0d, error %0d, peer lost %0d",
        issued, completed, done_read, done_upgrade, done_wb, done_err, done_lost);
    $display("writeback lines %0d, COMP_ACK %0d, stand-in messages %0d, most open %0d", wb_lines,
             acks_seen, stub_rx, max_open);
    $display("flagged: unknown id %0d, bad message %0d, bad opcode %0d", unknown_seen,
             bad_msg_seen, bad_op_seen);
    if (errors == 0 && completed > 0) begin
      $display("PASS outtrk");
    end else begin
      $display("FAIL outtrk: %0d errors", errors);
    end
    $finish;
  end

endmodule
