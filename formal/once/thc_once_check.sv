// =============================================================================
// thc_once_check.sv : out_trk completes every accepted request once
// =============================================================================

`include "thc_assert.svh"

// The checker follows every die tag from the cycle its request is accepted
// to the cycle its completion is taken by the die, and every entry from the
// send of its link message to the peer's answer. Properties of the die, of
// the link and of the peer are assumed by the proof and asserted in
// simulation, where the real neighbours must keep them.
//
// The wait of an open request counts every cycle from its acceptance. It
// starts again while a peer loss is handled (requests refused or cleanup
// running). Pack takes each message at the head of a link queue within
// LinkBound cycles, the peer answers each message within PeerBound cycles
// of its send, and the die takes each head of a die queue within DieBound
// cycles and offers the line of each grant within DieBound cycles of taking
// it. The proof assumes these of its neighbours. With RestartLate the wait
// also starts again in any cycle in which a neighbour is seen later than its
// bound, which a bench needs, because its neighbours are not held to them.
module thc_once_check
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_out_trk_pkg::*;
#(
    parameter int unsigned TagW = FabTagW,
    parameter int unsigned LinkBound = 1024,
    parameter int unsigned PeerBound = 1024,
    parameter int unsigned DieBound = 1024,
    parameter bit RestartLate = 1'b1,
    parameter bit WatchOne = 1'b0,
    parameter bit CheckOnce = 1'b1,
    parameter bit CheckLink = 1'b1,
    parameter bit CheckEpoch = 1'b1,
    parameter bit CheckWait = 1'b1,
    parameter bit AssumeRest = 1'b0,
    // With AssumeRest, the link group holds in the cycle before only, for the
    // tasks of the link group itself, which read no tag.
    parameter bit HeldRest = 1'b0,
    // tags of the die are limited to TagW bits, so at most Tags are open
    localparam int unsigned Tags = 2 ** TagW,
    localparam int unsigned Kept = WatchOne ? 1 : Tags,
    localparam int unsigned SlotW = WatchOne ? 1 : TagW,
    localparam int unsigned Entries = OutTrkEntries,
    // A die queue over its issue limit stops every issue until it has drained,
    // which takes at most RoomStall cycles. An entry lives at most EntryLife
    // cycles: a grant and the completion each wait behind a full die response
    // queue, the line comes within DieBound of the grant, the message waits
    // behind the other entries at pack, the peer answers, and the line, the
    // answer and the lookup each wait behind the other entries and a stall.
    // The request waits behind the requests of its stream's queue, and each
    // of them for one entry to finish and one stall.
    localparam int unsigned RoomStall = (DieRspDepth - DieRspIssueMax + DieDatDepth - DieDatIssueMax
        + 2 * Entries) * (DieBound + 1),
    localparam int unsigned EntryLife = (2 * DieRspDepth + 1) * (DieBound + 1)
        + Entries * (LinkBound + 1) + PeerBound + 1 + 3 * Entries * (RoomStall + 1) + 8,
    localparam int unsigned WaitBound = (InReqDepth + Entries) * (EntryLife + RoomStall),
    localparam int unsigned AgeW = $clog2(LinkBound + PeerBound + DieBound + 2),
    localparam int unsigned WaitW = $clog2(WaitBound + 2)
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input fab_tag_t                                             watch_i,
    // die side
    input logic         [  ReqLanes-1:0]                        req_valid_i,
    input fab_msg_t     [  ReqLanes-1:0]                        req_i,
    input logic         [  ReqLanes-1:0]                        req_ready_i,
    input logic         [  RspLanes-1:0]                        rsp_valid_i,
    input fab_msg_t     [  RspLanes-1:0]                        rsp_i,
    input logic         [  RspLanes-1:0]                        rsp_ready_i,
    input logic         [  DatLanes-1:0]                        dat_valid_i,
    input fab_msg_t     [  DatLanes-1:0]                        dat_i,
    input logic         [  DatLanes-1:0]                        dat_ready_i,
    input logic         [  DatLanes-1:0]                        wb_valid_i,
    input fab_msg_t     [  DatLanes-1:0]                        wb_i,
    input logic         [  DatLanes-1:0]                        wb_ready_i,
    // link side, lane 0 of the unpack response port only
    input logic         [NumStreams-1:0][TxLanes-1:0]           send_valid_i,
    input txn_msg_t     [NumStreams-1:0][TxLanes-1:0]           send_i,
    input logic         [NumStreams-1:0]                        send_ready_i,
    input logic         [NumStreams-1:0][TxLanes-1:0]           line_valid_i,
    input txn_msg_t     [NumStreams-1:0][TxLanes-1:0]           line_i,
    input logic         [NumStreams-1:0]                        line_ready_i,
    input logic         [NumStreams-1:0]                        answer_valid_i,
    input txn_msg_t     [NumStreams-1:0]                        answer_i,
    input logic         [NumStreams-1:0]                        answer_ready_i,
    input logic         [NumStreams-1:0]                        answer_data_valid_i,
    input txn_msg_t     [NumStreams-1:0]                        answer_data_i,
    input logic         [NumStreams-1:0]                        answer_data_ready_i,
    // epochs and peer loss
    input epoch_t                                               epoch_i,
    input logic                                                 old_open_i,
    input logic         [  OpenCntW-1:0]                        old_count_i,
    input logic                                                 peer_lost_i,
    input logic                                                 reject_i,
    input logic                                                 cleanup_i,
    input logic                                                 err_unknown_id_i,
    input logic                                                 err_bad_msg_i,
    // entries
    input logic         [NumStreams-1:0][        1:0]           alloc_i,
    input logic         [NumStreams-1:0][        1:0][RowW-1:0] alloc_row_i,
    input logic         [NumStreams-1:0][        1:0]           free_valid_i,
    input entry_state_e                                         bank0_state_i      [BankEntries],
    input entry_state_e                                         bank1_state_i      [BankEntries]
);

  typedef enum logic [1:0] {
    KIND_READ    = 2'd0,
    KIND_UPGRADE = 2'd1,
    KIND_WB      = 2'd2
  } kind_e;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [OutIdW-1:0] index_t;

  // die tags
  logic     [      Kept-1:0]                      tag_open_q;
  kind_e    [      Kept-1:0]                      tag_kind_q;
  logic     [      Kept-1:0]                      tag_granted_q;
  logic     [      Kept-1:0]                      tag_line_q;
  logic     [      Kept-1:0][WaitW-1:0]           tag_wait_q;

  // entries
  logic     [   Entries-1:0]                      owed_q;
  kind_e    [   Entries-1:0]                      owed_kind_q;
  logic     [   Entries-1:0][ AgeW-1:0]           owed_age_q;
  logic     [   Entries-1:0]                      grant_q;
  fab_tag_t [   Entries-1:0]                      grant_tag_q;
  logic     [   Entries-1:0][ AgeW-1:0]           grant_age_q;
  epoch_t   [   Entries-1:0]                      entry_epoch_q;

  // history for the epoch count
  logic     [           1:0]                      armed_q;
  epoch_t   [           1:0]                      epoch_q;
  logic                                           freed_q;

  // cycles a head has waited at a port
  logic     [           1:0][ AgeW-1:0]           die_wait_q;
  logic     [NumStreams-1:0][      1:0][AgeW-1:0] pack_wait_q;
  logic                                           late;
  logic                                           recovering;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic in_range(fab_tag_t tag);
    return ({1'b0, tag} >> TagW) == '0;
  endfunction

  function automatic logic id_in_range(msg_id_t id);
    return (id >> OutIdW) == '0;
  endfunction

  function automatic logic index_in_range(fab_tag_t tag);
    return (tag >> OutIdW) == '0;
  endfunction

  // With WatchOne the checker keeps the one tag watch_i, which the proof
  // leaves free and holds.
  // The die's other tags need not be unique then, because out_trk never
  // compares tags.
  function automatic logic tracked_of(fab_tag_t tag, fab_tag_t watch);
    return WatchOne ? (tag == watch) : in_range(tag);
  endfunction

  function automatic slot_t slot(fab_tag_t tag);
    return WatchOne ? '0 : slot_t'(tag);
  endfunction

  function automatic logic [AgeW-1:0] age_up(logic [AgeW-1:0] age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  function automatic kind_e kind_of_op(fab_op_e op);
    unique case (op)
      FOP_UPGRADE: return KIND_UPGRADE;
      FOP_WB:      return KIND_WB;
      default:     return KIND_READ;
    endcase
  endfunction

  function automatic logic is_completion(fab_op_e op);
    return op == FOP_COMP || op == FOP_ERR || op == FOP_COMP_DATA;
  endfunction

  // completions each kind may end with
  function automatic logic completion_fits(kind_e kind, fab_op_e op);
    unique case (kind)
      KIND_READ:    return op == FOP_COMP_DATA || op == FOP_ERR;
      KIND_UPGRADE: return op == FOP_COMP_DATA || op == FOP_COMP || op == FOP_ERR;
      default:      return op == FOP_COMP || op == FOP_ERR;
    endcase
  endfunction

  // answers each kind of link message may get
  function automatic logic answer_fits(kind_e kind, msg_type_e mtype);
    unique case (kind)
      KIND_READ:    return mtype == MSG_COMP_DATA || mtype == MSG_ERR_RSP;
      KIND_UPGRADE: return mtype == MSG_COMP_DATA || mtype == MSG_COMP || mtype == MSG_ERR_RSP;
      default:      return mtype == MSG_COMP || mtype == MSG_ERR_RSP;
    endcase
  endfunction

  function automatic kind_e kind_of_msg(msg_type_e mtype);
    unique case (mtype)
      MSG_UPGRADE: return KIND_UPGRADE;
      MSG_WB_DATA: return KIND_WB;
      default:     return KIND_READ;
    endcase
  endfunction

  // ===========================================================================
  // Events of the cycle
  // ===========================================================================

  // die side, one entry per lane
  logic [  ReqLanes-1:0]              accept;
  logic [  RspLanes-1:0]              rsp_take;
  logic [  DatLanes-1:0]              dat_take;
  logic [  DatLanes-1:0]              line_in;
  logic [  RspLanes-1:0]              rsp_done;
  logic [  RspLanes-1:0]              rsp_grant;
  // link side
  logic [NumStreams-1:0][TxLanes-1:0] sent;
  logic [NumStreams-1:0][TxLanes-1:0] line_sent;
  logic [NumStreams-1:0]              answered;
  logic [NumStreams-1:0]              answered_data;

  always_comb begin
    for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
      accept[lane] = req_valid_i[lane] && req_ready_i[lane];
    end
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      rsp_take[lane]  = rsp_valid_i[lane] && rsp_ready_i[lane];
      rsp_done[lane]  = rsp_take[lane] && is_completion(rsp_i[lane].op);
      rsp_grant[lane] = rsp_take[lane] && rsp_i[lane].op == FOP_WB_GRANT;
    end
    for (int unsigned lane = 0; lane < DatLanes; lane++) begin
      dat_take[lane] = dat_valid_i[lane] && dat_ready_i[lane];
      line_in[lane]  = wb_valid_i[lane] && wb_ready_i[lane];
    end
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned lane = 0; lane < TxLanes; lane++) begin
        sent[stream][lane]      = send_valid_i[stream][lane] && send_ready_i[stream];
        line_sent[stream][lane] = line_valid_i[stream][lane] && line_ready_i[stream];
      end
      answered[stream]      = answer_valid_i[stream] && answer_ready_i[stream];
      answered_data[stream] = answer_data_valid_i[stream] && answer_data_ready_i[stream];
    end
  end

  // ===========================================================================
  // Neighbour bounds
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      die_wait_q  <= '0;
      pack_wait_q <= '0;
    end else begin
      die_wait_q[0] <= (rsp_valid_i[0] && !rsp_ready_i[0]) ? age_up(die_wait_q[0]) : '0;
      die_wait_q[1] <= (dat_valid_i[0] && !dat_ready_i[0]) ? age_up(die_wait_q[1]) : '0;
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        pack_wait_q[stream][0] <= (send_valid_i[stream][0] && !send_ready_i[stream]) ? age_up(
            pack_wait_q[stream][0]
        ) : '0;
        pack_wait_q[stream][1] <= (line_valid_i[stream][0] && !line_ready_i[stream]) ? age_up(
            pack_wait_q[stream][1]
        ) : '0;
      end
    end
  end

  // A neighbour is late once a wait runs past its bound. Answers and lines
  // are seen at the ports of out_trk, so a late one may also be out_trk's
  // own stall, which is why the proof restarts nothing on it.
  always_comb begin
    late = die_wait_q[0] > AgeW'(DieBound) || die_wait_q[1] > AgeW'(DieBound);
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      if (pack_wait_q[stream][0] > AgeW'(LinkBound) || pack_wait_q[stream][1] > AgeW'(LinkBound)) begin
        late = 1'b1;
      end
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if ((owed_q[entry] && owed_age_q[entry] > AgeW'(PeerBound))
          || (grant_q[entry] && grant_age_q[entry] > AgeW'(DieBound))) begin
        late = 1'b1;
      end
    end
    recovering = reject_i || cleanup_i || peer_lost_i;
  end

  // ===========================================================================
  // Die tags
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_open_q    <= '0;
      tag_kind_q    <= '0;
      tag_granted_q <= '0;
      tag_line_q    <= '0;
      for (int unsigned tag = 0; tag < Kept; tag++) begin
        tag_wait_q[tag] <= '0;
      end
    end else begin
      for (int unsigned tag = 0; tag < Kept; tag++) begin
        if (!tag_open_q[tag] || recovering || (RestartLate && late)) begin
          tag_wait_q[tag] <= '0;
        end else if (tag_wait_q[tag] != '1) begin
          tag_wait_q[tag] <= tag_wait_q[tag] + 1'b1;
        end
      end
      for (int unsigned lane = 0; lane < ReqLanes; lane++) begin
        if (accept[lane] && tracked_of(req_i[lane].tag, watch_i)) begin
          tag_open_q[slot(req_i[lane].tag)]    <= 1'b1;
          tag_kind_q[slot(req_i[lane].tag)]    <= kind_of_op(req_i[lane].op);
          tag_granted_q[slot(req_i[lane].tag)] <= 1'b0;
          tag_line_q[slot(req_i[lane].tag)]    <= 1'b0;
          tag_wait_q[slot(req_i[lane].tag)]    <= '0;
        end
      end
      for (int unsigned lane = 0; lane < RspLanes; lane++) begin
        if (rsp_grant[lane] && tracked_of(rsp_i[lane].tag, watch_i)) begin
          tag_granted_q[slot(rsp_i[lane].tag)] <= 1'b1;
        end
        if (rsp_done[lane] && tracked_of(rsp_i[lane].tag, watch_i)) begin
          tag_open_q[slot(rsp_i[lane].tag)] <= 1'b0;
        end
      end
      for (int unsigned lane = 0; lane < DatLanes; lane++) begin
        if (dat_take[lane] && tracked_of(dat_i[lane].tag, watch_i)) begin
          tag_open_q[slot(dat_i[lane].tag)] <= 1'b0;
        end
        if (line_in[lane] && tracked_of(grant_tag_q[index_t'(wb_i[lane].tag)], watch_i)) begin
          tag_line_q[slot(grant_tag_q[index_t'(wb_i[lane].tag)])] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  // A message sent while the peer is lost is dropped with pack's queues and
  // link retry, so the peer owes nothing for it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q      <= '0;
      owed_kind_q <= '0;
      owed_age_q  <= '0;
      grant_q     <= '0;
      grant_tag_q <= '0;
      grant_age_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        owed_age_q[entry]  <= owed_q[entry] ? age_up(owed_age_q[entry]) : '0;
        grant_age_q[entry] <= grant_q[entry] ? age_up(grant_age_q[entry]) : '0;
      end
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        for (int unsigned lane = 0; lane < TxLanes; lane++) begin
          if (sent[stream][lane] && !reject_i) begin
            owed_q[index_t'(send_i[stream][lane].body.id_a)] <= 1'b1;
            owed_kind_q[index_t'(send_i[stream][lane].body.id_a)] <= kind_of_msg(
                send_i[stream][lane].mtype
            );
            owed_age_q[index_t'(send_i[stream][lane].body.id_a)] <= '0;
          end
          if (line_sent[stream][lane] && !reject_i) begin
            owed_q[index_t'(line_i[stream][lane].body.id_a)]      <= 1'b1;
            owed_kind_q[index_t'(line_i[stream][lane].body.id_a)] <= KIND_WB;
            owed_age_q[index_t'(line_i[stream][lane].body.id_a)]  <= '0;
          end
        end
        if (answered[stream]) begin
          owed_q[index_t'(answer_i[stream].body.id_a)] <= 1'b0;
        end
        if (answered_data[stream]) begin
          owed_q[index_t'(answer_data_i[stream].body.id_a)] <= 1'b0;
        end
      end
      if (peer_lost_i) begin
        owed_q <= '0;
      end
      for (int unsigned lane = 0; lane < RspLanes; lane++) begin
        if (rsp_grant[lane]) begin
          grant_q[index_t'(rsp_i[lane].ack_id)]     <= 1'b1;
          grant_tag_q[index_t'(rsp_i[lane].ack_id)] <= rsp_i[lane].tag;
          grant_age_q[index_t'(rsp_i[lane].ack_id)] <= '0;
        end
      end
      for (int unsigned lane = 0; lane < DatLanes; lane++) begin
        if (line_in[lane]) begin
          grant_q[index_t'(wb_i[lane].tag)] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Entries of older epochs
  // ===========================================================================

  // The checker keeps the epoch of every allocation and reads which entries
  // are open from the banks.
  always_ff @(posedge clk_i) begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        if (alloc_i[stream][parity]) begin
          entry_epoch_q[index_t'({
            1'(stream), bank_index(alloc_row_i[stream][parity], 1'(parity))
          })] <= epoch_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
      epoch_q <= '0;
      freed_q <= 1'b0;
    end else begin
      armed_q <= {armed_q[0], 1'b1};
      epoch_q <= {epoch_q[0], epoch_i};
      freed_q <= (free_valid_i != '0);
    end
  end

  logic [OpenCntW-1:0] old_model;
  logic                epoch_steady;
  logic                count_exact;

  always_comb begin
    old_model = '0;
    for (int unsigned entry = 0; entry < BankEntries; entry++) begin
      if (bank0_state_i[entry] != ENT_FREE && entry_epoch_q[entry] != epoch_i) begin
        old_model = old_model + 1'b1;
      end
      if (bank1_state_i[entry] != ENT_FREE && entry_epoch_q[BankEntries+entry] != epoch_i) begin
        old_model = old_model + 1'b1;
      end
    end
  end

  // The count lags the entries by up to three cycles. With the epoch steady
  // for two cycles it is never below the open old entries, and with no entry
  // freed in this cycle or the last it equals them.
  assign epoch_steady = armed_q[1] && epoch_q[0] == epoch_i && epoch_q[1] == epoch_i;
  assign count_exact  = epoch_steady && !freed_q && free_valid_i == '0;

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic     [RspLanes+DatLanes-1:0] done_lane;
  logic     [RspLanes+DatLanes-1:0] done_kept;
  fab_tag_t [RspLanes+DatLanes-1:0] done_tag;
  slot_t    [RspLanes+DatLanes-1:0] done_slot;
  fab_op_e  [RspLanes+DatLanes-1:0] done_op;
  logic                             done_twice;
  logic                             accept_twice;
  logic                             line_twice;
  logic                             wait_over;

  always_comb begin
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      done_lane[lane] = rsp_done[lane];
      done_tag[lane]  = rsp_i[lane].tag;
      done_op[lane]   = rsp_i[lane].op;
    end
    for (int unsigned lane = 0; lane < DatLanes; lane++) begin
      done_lane[RspLanes+lane] = dat_take[lane];
      done_tag[RspLanes+lane]  = dat_i[lane].tag;
      done_op[RspLanes+lane]   = dat_i[lane].op;
    end
    for (int unsigned lane = 0; lane < RspLanes + DatLanes; lane++) begin
      done_kept[lane] = done_lane[lane] && tracked_of(done_tag[lane], watch_i);
      done_slot[lane] = slot(done_tag[lane]);
    end
    done_twice = 1'b0;
    for (int unsigned first = 0; first < RspLanes + DatLanes; first++) begin
      for (int unsigned second = first + 1; second < RspLanes + DatLanes; second++) begin
        if (done_kept[first] && done_kept[second] && done_tag[first] == done_tag[second]) begin
          done_twice = 1'b1;
        end
      end
    end
    accept_twice = accept[0] && accept[1] && req_i[0].tag == req_i[1].tag &&
        tracked_of(req_i[0].tag, watch_i);
    line_twice = line_in[0] && line_in[1] && index_t'(wb_i[0].tag) == index_t'(wb_i[1].tag);
    wait_over = 1'b0;
    for (int unsigned tag = 0; tag < Kept; tag++) begin
      if (tag_wait_q[tag] > WaitW'(WaitBound)) begin
        wait_over = 1'b1;
      end
    end
  end

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Assumed of the die, the link and the peer
  // ---------------------------------------------------------------------------

  // The link and epoch groups never read a tag, so a proof of them alone
  // leaves the die tags free. Dropping the tag rules only adds behaviour, and
  // the tag bits of the die queues then fall out of the model.
  localparam bit TagRules = CheckOnce || CheckWait;

  for (genvar lane = 0; lane < ReqLanes; lane++) begin : g_req
    always_comb begin
      if (TagRules && rst_ni && req_valid_i[lane]) begin
        die_tag_free :
        assume (in_range(
            req_i[lane].tag
        ) && !(tracked_of(
            req_i[lane].tag, watch_i
        ) && tag_open_q[slot(
            req_i[lane].tag
        )]));
      end
    end
  end

  for (genvar lane = 0; lane < DatLanes; lane++) begin : g_line
    always_comb begin
      if (rst_ni && wb_valid_i[lane]) begin
        die_line_granted :
        assume (index_in_range(wb_i[lane].tag) && grant_q[index_t'(wb_i[lane].tag)]);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (TagRules) begin
        die_tags_apart : assume (!accept_twice);
      end
      die_lines_apart : assume (!line_twice);
    end
  end

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_peer
    always_comb begin
      if (rst_ni && answer_valid_i[stream]) begin
        peer_answer_owed :
        assume (id_in_range(
            answer_i[stream].body.id_a
        ) && (answer_i[stream].body.id_a >> (OutIdW - 1)) == msg_id_t'(stream) &&
            owed_q[index_t'(answer_i[stream].body.id_a)] && answer_fits(
            owed_kind_q[index_t'(answer_i[stream].body.id_a)], answer_i[stream].mtype
        ) && answer_i[stream].mtype != MSG_COMP_DATA);
      end
      if (rst_ni && answer_data_valid_i[stream]) begin
        peer_data_owed :
        assume (id_in_range(
            answer_data_i[stream].body.id_a
        ) && (answer_data_i[stream].body.id_a >> (OutIdW - 1)) == msg_id_t'(stream) &&
            owed_q[index_t'(answer_data_i[stream].body.id_a)] &&
            answer_data_i[stream].mtype == MSG_COMP_DATA && answer_fits(
            owed_kind_q[index_t'(answer_data_i[stream].body.id_a)], MSG_COMP_DATA
        ));
      end
      if (rst_ni && answer_valid_i[stream] && answer_data_valid_i[stream]) begin
        peer_answers_apart : assume (answer_i[stream].body.id_a != answer_data_i[stream].body.id_a);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Proved of out_trk
  // ---------------------------------------------------------------------------

  // Each property is evaluated once here. A proof task asserts its own group
  // and, with AssumeRest, assumes the tag and link groups where another task
  // proves them. With HeldRest it assumes them only for the cycle before,
  // which lets the tasks of one group rest on each other. The epoch group is
  // never assumed, because it would pull the epoch counters into every task.
  logic [RspLanes+DatLanes-1:0] ok_open;
  logic [RspLanes+DatLanes-1:0] ok_fits;
  logic [RspLanes+DatLanes-1:0] ok_after_line;
  logic [RspLanes+DatLanes-1:0] ok_wb_sent;
  logic [RspLanes-1:0] ok_op_known;
  logic [RspLanes-1:0] ok_grant_free;
  logic [RspLanes-1:0] ok_grant_open;
  logic [DatLanes-1:0] ok_data_op;
  logic [NumStreams-1:0][TxLanes-1:0] ok_send;
  logic [NumStreams-1:0][TxLanes-1:0] ok_line;
  logic ok_once;
  logic ok_known_id;
  logic ok_good_msg;
  logic ok_counted;
  logic ok_recovery;
  logic ok_exact;
  logic ok_wait;
  logic tags_hold;
  logic link_hold;

  always_comb begin
    for (int unsigned lane = 0; lane < RspLanes + DatLanes; lane++) begin
      ok_open[lane] = !done_kept[lane] || tag_open_q[done_slot[lane]];
      ok_fits[lane] = !done_kept[lane] ||
          completion_fits(tag_kind_q[done_slot[lane]], done_op[lane]);
      ok_after_line[lane] = !done_kept[lane] || tag_kind_q[done_slot[lane]] != KIND_WB
          || !tag_granted_q[done_slot[lane]] || tag_line_q[done_slot[lane]];
      ok_wb_sent[lane] = !done_kept[lane]
          || !(tag_kind_q[done_slot[lane]] == KIND_WB && done_op[lane] == FOP_COMP)
          || tag_line_q[done_slot[lane]];
    end
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      ok_op_known[lane] = !rsp_take[lane] ||
          (rsp_i[lane].op != FOP_COMP_DATA && (is_completion(rsp_i[lane].op) || rsp_grant[lane]));
      ok_grant_free[lane] = !rsp_grant[lane] || !grant_q[index_t'(rsp_i[lane].ack_id)];
      ok_grant_open[lane] = !(rsp_grant[lane] && tracked_of(rsp_i[lane].tag, watch_i)) ||
          (tag_open_q[slot(rsp_i[lane].tag)] && tag_kind_q[slot(rsp_i[lane].tag)] == KIND_WB &&
           !tag_granted_q[slot(rsp_i[lane].tag)]);
    end
    for (int unsigned lane = 0; lane < DatLanes; lane++) begin
      ok_data_op[lane] = !dat_take[lane] || dat_i[lane].op == FOP_COMP_DATA;
    end
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned lane = 0; lane < TxLanes; lane++) begin
        ok_send[stream][lane] = !(sent[stream][lane] && !reject_i)
            || !owed_q[index_t'(send_i[stream][lane].body.id_a)];
        ok_line[stream][lane] = !(line_sent[stream][lane] && !reject_i)
            || !owed_q[index_t'(line_i[stream][lane].body.id_a)];
      end
    end
    ok_once = !done_twice;
    ok_known_id = !err_unknown_id_i;
    ok_good_msg = !err_bad_msg_i;
    ok_counted = !epoch_steady || old_model <= old_count_i;
    ok_recovery = !epoch_steady || old_open_i || old_model == '0;
    ok_exact = !count_exact || old_model == old_count_i;
    ok_wait = !wait_over;
    tags_hold = &{ok_open, ok_fits, ok_after_line, ok_wb_sent, ok_grant_open, ok_once};
    link_hold = &{ok_op_known, ok_grant_free, ok_data_op, ok_send, ok_line, ok_known_id, ok_good_msg};
  end

  logic link_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_held_q <= 1'b1;
    end else begin
      link_held_q <= link_hold;
    end
  end

  always_comb begin
    if (AssumeRest && rst_ni) begin
      if (!CheckOnce && !HeldRest) begin
        tags_given : assume (tags_hold);
      end
      if (!CheckLink) begin
        link_given : assume (HeldRest ? link_held_q : link_hold);
      end
    end
  end

  for (genvar lane = 0; lane < RspLanes + DatLanes; lane++) begin : g_done
    always_ff @(posedge clk_i) begin
      if (CheckOnce && rst_ni) begin
        complete_open : assert (ok_open[lane]);
        complete_fits : assert (ok_fits[lane]);
        complete_after_line : assert (ok_after_line[lane]);
        complete_wb_sent : assert (ok_wb_sent[lane]);
      end
    end
  end

  for (genvar lane = 0; lane < RspLanes; lane++) begin : g_rsp
    always_ff @(posedge clk_i) begin
      if (CheckLink && rst_ni) begin
        die_op_known : assert (ok_op_known[lane]);
        grant_free : assert (ok_grant_free[lane]);
      end
      if (CheckOnce && rst_ni) begin
        grant_open : assert (ok_grant_open[lane]);
      end
    end
  end

  for (genvar lane = 0; lane < DatLanes; lane++) begin : g_dat
    always_ff @(posedge clk_i) begin
      if (CheckLink && rst_ni) begin
        die_data_op : assert (ok_data_op[lane]);
      end
    end
  end

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_send
    for (genvar lane = 0; lane < TxLanes; lane++) begin : g_lane
      always_ff @(posedge clk_i) begin
        if (CheckLink && rst_ni) begin
          send_once : assert (ok_send[stream][lane]);
          line_once : assert (ok_line[stream][lane]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (CheckOnce) begin
        complete_once : assert (ok_once);
      end
      if (CheckLink) begin
        no_unknown_id : assert (ok_known_id);
        no_bad_msg : assert (ok_good_msg);
      end
      if (CheckEpoch) begin
        old_counted : assert (ok_counted);
        recovery_done_empty : assert (ok_recovery);
        old_count_exact : assert (ok_exact);
      end
      if (CheckWait) begin
        wait_bounded : assert (ok_wait);
      end
    end
  end
`else
  // ---------------------------------------------------------------------------
  // Die, link and peer, as the proof assumes them
  // ---------------------------------------------------------------------------

  for (genvar lane = 0; lane < ReqLanes; lane++) begin : g_req
    `THC_ASSERT(die_tag_free,
                accept[lane] |-> in_range(
                    req_i[lane].tag
                ) && !(tracked_of(
                    req_i[lane].tag, watch_i
                ) && tag_open_q[slot(
                    req_i[lane].tag
                )]),
                clk_i, rst_ni)
  end
  `THC_ASSERT(die_tags_apart, !accept_twice, clk_i, rst_ni)
  for (genvar lane = 0; lane < DatLanes; lane++) begin : g_line
    `THC_ASSERT(
        die_line_granted,
        line_in[lane] |-> index_in_range(wb_i[lane].tag) && grant_q[index_t'(wb_i[lane].tag)],
        clk_i, rst_ni)
  end
  `THC_ASSERT(die_lines_apart, !line_twice, clk_i, rst_ni)
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_peer
    `THC_ASSERT(peer_answer_owed,
                answered[stream] |-> id_in_range(
                    answer_i[stream].body.id_a
                ) && owed_q[index_t'(answer_i[stream].body.id_a)] && answer_fits(
                    owed_kind_q[index_t'(answer_i[stream].body.id_a)], answer_i[stream].mtype
                ),
                clk_i, rst_ni)
    `THC_ASSERT(peer_data_owed,
                answered_data[stream] |-> id_in_range(
                    answer_data_i[stream].body.id_a
                ) && owed_q[index_t'(answer_data_i[stream].body.id_a)] && answer_fits(
                    owed_kind_q[index_t'(answer_data_i[stream].body.id_a)],
                    answer_data_i[stream].mtype
                ),
                clk_i, rst_ni)
  end

  // ---------------------------------------------------------------------------
  // out_trk
  // ---------------------------------------------------------------------------

  if (CheckOnce) begin : g_once

    for (genvar lane = 0; lane < RspLanes + DatLanes; lane++) begin : g_done
      `THC_ASSERT(complete_open, done_kept[lane] |-> tag_open_q[done_slot[lane]], clk_i, rst_ni)
      `THC_ASSERT(complete_fits,
                  done_kept[lane] |-> completion_fits(tag_kind_q[done_slot[lane]], done_op[lane]),
                  clk_i, rst_ni)
      `THC_ASSERT(complete_after_line,
                  done_kept[lane] && tag_kind_q[done_slot[lane]] == KIND_WB
                  && tag_granted_q[done_slot[lane]] |-> tag_line_q[done_slot[lane]],
                  clk_i, rst_ni)
      `THC_ASSERT(complete_wb_sent,
                  done_kept[lane] && tag_kind_q[done_slot[lane]] == KIND_WB
                  && done_op[lane] == FOP_COMP |-> tag_line_q[done_slot[lane]],
                  clk_i, rst_ni)
    end
    `THC_ASSERT(complete_once, !done_twice, clk_i, rst_ni)
    for (genvar lane = 0; lane < RspLanes; lane++) begin : g_rsp
      `THC_ASSERT(die_op_known,
                  rsp_take[lane] |-> rsp_i[lane].op != FOP_COMP_DATA && (is_completion(
                      rsp_i[lane].op
                  ) || rsp_grant[lane]),
                  clk_i, rst_ni)
      `THC_ASSERT(grant_free, rsp_grant[lane] |-> !grant_q[index_t'(rsp_i[lane].ack_id)], clk_i,
                  rst_ni)
      `THC_ASSERT(grant_open,
                  rsp_grant[lane] && tracked_of(
                      rsp_i[lane].tag, watch_i
                  ) |-> tag_open_q[slot(
                      rsp_i[lane].tag
                  )] && tag_kind_q[slot(
                      rsp_i[lane].tag
                  )] == KIND_WB && !tag_granted_q[slot(
                      rsp_i[lane].tag
                  )],
                  clk_i, rst_ni)
    end
    for (genvar lane = 0; lane < DatLanes; lane++) begin : g_dat
      `THC_ASSERT(die_data_op, dat_take[lane] |-> dat_i[lane].op == FOP_COMP_DATA, clk_i, rst_ni)
    end
    for (genvar stream = 0; stream < NumStreams; stream++) begin : g_send
      for (genvar lane = 0; lane < TxLanes; lane++) begin : g_lane
        `THC_ASSERT(
            send_once,
            sent[stream][lane] && !reject_i |-> !owed_q[index_t'(send_i[stream][lane].body.id_a)],
            clk_i, rst_ni)
        `THC_ASSERT(line_once,
                    line_sent[stream][lane] && !reject_i
                    |-> !owed_q[index_t'(line_i[stream][lane].body.id_a)],
                    clk_i, rst_ni)
      end
    end
    `THC_ASSERT(no_unknown_id, !err_unknown_id_i, clk_i, rst_ni)
    `THC_ASSERT(no_bad_msg, !err_bad_msg_i, clk_i, rst_ni)
  end

  if (CheckEpoch) begin : g_epoch
    `THC_ASSERT(old_counted, epoch_steady |-> old_model <= old_count_i, clk_i, rst_ni)
    `THC_ASSERT(recovery_done_empty, epoch_steady |-> old_open_i || old_model == '0, clk_i, rst_ni)
    `THC_ASSERT(old_count_exact, count_exact |-> old_model == old_count_i, clk_i, rst_ni)
  end

  if (CheckWait) begin : g_wait
    `THC_ASSERT(wait_bounded, !wait_over, clk_i, rst_ni)
  end
`endif

endmodule
