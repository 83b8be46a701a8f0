// =============================================================================
// thc_in_trk_half.sv : one stream half of the inbound tracker
// =============================================================================

`include "thc_assert.svh"

module thc_in_trk_half
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
#(
    parameter int unsigned Stream = 0
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           live_i,
    input  epoch_t                                         epoch_i,
    input  logic                                           cleanup_start_i,
    input  logic                                           cleanup_i,
    // link, from unpack
    input  logic       [                      RxLanes-1:0] unpack_req_valid_i,
    input  txn_msg_t   [                      RxLanes-1:0] unpack_req_i,
    output logic       [                      RxLanes-1:0] unpack_req_ready_o,
    input  logic       [                      RxLanes-1:0] unpack_snp_valid_i,
    input  txn_msg_t   [                      RxLanes-1:0] unpack_snp_i,
    output logic       [                      RxLanes-1:0] unpack_snp_ready_o,
    input  logic       [                      RxLanes-1:0] unpack_rsp_valid_i,
    input  txn_msg_t   [                      RxLanes-1:0] unpack_rsp_i,
    output logic       [                      RxLanes-1:0] unpack_rsp_ready_o,
    input  logic                                           unpack_wdat_valid_i,
    input  txn_dat_t                                       unpack_wdat_i,
    output logic                                           unpack_wdat_ready_o,
    // link, to pack
    output logic       [                      TxLanes-1:0] pack_rsp_valid_o,
    output txn_msg_t   [                      TxLanes-1:0] pack_rsp_o,
    input  logic                                           pack_rsp_ready_i,
    output logic       [                      TxLanes-1:0] pack_rdat_valid_o,
    output txn_dat_t   [                      TxLanes-1:0] pack_rdat_o,
    input  logic                                           pack_rdat_ready_i,
    // die answers of this half
    input  logic       [                     RspLanes-1:0] rsp_push_i,
    input  fab_msg_t   [                     RspLanes-1:0] rsp_i,
    output logic       [      $clog2(DieRspInDepth+1)-1:0] rsp_count_o,
    input  logic       [                     DatLanes-1:0] dat_push_i,
    input  fab_dat_t   [                     DatLanes-1:0] dat_i,
    output logic       [      $clog2(DieDatInDepth+1)-1:0] dat_count_o,
    // die output queues, popped by the merge toward fab_port
    output logic       [                     ReqLanes-1:0] b2d_req_valid_o,
    output fab_msg_t   [                     ReqLanes-1:0] b2d_req_o,
    input  logic       [           $clog2(ReqLanes+1)-1:0] b2d_req_pop_i,
    output logic       [                     SnpLanes-1:0] b2d_snp_valid_o,
    output fab_msg_t   [                     SnpLanes-1:0] b2d_snp_o,
    input  logic       [           $clog2(SnpLanes+1)-1:0] b2d_snp_pop_i,
    output logic       [                     RspLanes-1:0] b2d_rsp_valid_o,
    output fab_msg_t   [                     RspLanes-1:0] b2d_rsp_o,
    input  logic       [           $clog2(RspLanes+1)-1:0] b2d_rsp_pop_i,
    output logic       [                     DatLanes-1:0] b2d_dat_valid_o,
    output fab_dat_t   [                     DatLanes-1:0] b2d_dat_o,
    input  logic       [           $clog2(DatLanes+1)-1:0] b2d_dat_pop_i,
    // retained lines of this half's bank
    input  logic                                           keep_avail_i,
    input  logic       [                        KeepW-1:0] keep_line_i,
    output logic                                           keep_take_o,
    output logic       [                              2:0] keep_need_o,
    input  logic                                           keep_hold_i,
    output logic                                           keep_write_o,
    output logic       [                        KeepW-1:0] keep_write_line_o,
    output keep_line_t                                     keep_write_data_o,
    output logic                                           keep_read_o,
    output logic       [                        KeepW-1:0] keep_read_line_o,
    input  keep_line_t                                     keep_read_data_i,
    output logic                                           keep_release_o,
    output logic       [                        KeepW-1:0] keep_release_line_o,
    // status
    output logic       [HalfReqEntries+HalfSnpEntries-1:0] old_o,
    output logic                                           walking_o,
    output logic                                           empty_o,
    output logic                                           err_dup_o,
    output err_info_t                                      err_dup_info_o,
    output logic                                           err_unknown_o,
    output err_info_t                                      err_unknown_info_o
);

  localparam int unsigned DieRspPush = AnsLanes + NumBanks;

  // link queue heads
  logic       [                  RxLanes-1:0]                         req_head_valid;
  txn_msg_t   [                  RxLanes-1:0]                         req_head;
  logic       [                  RxLanes-1:0]                         req_take;
  logic       [                  RxLanes-1:0]                         snp_head_valid;
  txn_msg_t   [                  RxLanes-1:0]                         snp_head;
  logic       [                  RxLanes-1:0]                         snp_take;

  // die answer lanes
  ans_class_t                                                         held;
  ans_class_t                                                         offer;
  logic                                                               lane_room;
  logic       [                 AnsLanes-1:0]                         lane_valid_q;
  fab_dat_t   [                 AnsLanes-1:0]                         lane_msg_q;
  logic       [                 AnsLanes-1:0]                         lane_snoop_q;

  // link acknowledgements
  logic       [                 NumBanks-1:0]                         ack_go_q;
  logic       [                 NumBanks-1:0][       HalfAckRowW-1:0] ack_row_q;
  logic                                                               snp_ack_valid_q;
  txn_msg_t                                                           snp_ack_msg_q;
  logic                                                               link_bad_q;
  err_info_t                                                          link_bad_info_q;
  logic       [                 NumBanks-1:0]                         ack_unknown;

  // sections
  logic       [                 NumBanks-1:0]                         entry_avail;
  logic       [                 NumBanks-1:0][       HalfReqRowW-1:0] entry_row;
  logic                                                               buf_avail;
  logic       [                 NumBanks-1:0]                         alloc;
  req_alloc_t [                 NumBanks-1:0]                         alloc_rec;
  logic                                                               wb_alloc;
  logic                                                               wb_bank;
  wb_line_t                                                           wb_line;
  logic       [                 NumBanks-1:0]                         ack_avail;
  logic       [                 NumBanks-1:0][       HalfAckRowW-1:0] ack_reserve_row;
  logic       [                 NumBanks-1:0]                         ack_reserve;
  logic       [                 AnsLanes-1:0]                         done;
  logic       [                 AnsLanes-1:0][            OutIdW-1:0] done_requester;
  logic       [                 AnsLanes-1:0]                         own;
  logic       [                 AnsLanes-1:0]                         own_bank;
  ack_own_t   [                 AnsLanes-1:0]                         own_rec;
  logic       [                 NumBanks-1:0][$clog2(OwnDepth+1)-1:0] own_count;
  logic       [                 AnsLanes-1:0]                         release_k;
  logic       [                 AnsLanes-1:0]                         release_bank;
  logic       [                 AnsLanes-1:0][       HalfAckRowW-1:0] release_row;
  logic       [                 NumBanks-1:0]                         ack_out_valid;
  ack_rec_t   [                 NumBanks-1:0]                         ack_out_rec;
  logic       [     $clog2(GrantDepth+1)-1:0]                         grant_count;
  logic                                                               req_empty;
  logic                                                               wb_idle;
  logic                                                               link_idle;
  logic                                                               snp_empty;
  logic                                                               ack_empty;
  logic                                                               walking;

  // pushes
  logic       [                          2:0]                         die_req_push;
  fab_msg_t   [                          2:0]                         die_req;
  logic       [                          2:0]                         die_req_alloc;
  logic                                                               die_dat_push;
  fab_dat_t                                                           die_dat;
  logic       [                 AnsLanes-1:0]                         die_ack_push;
  fab_msg_t   [                 AnsLanes-1:0]                         die_ack;
  logic       [                 AnsLanes-1:0]                         link_rsp_push;
  txn_msg_t   [                 AnsLanes-1:0]                         link_rsp;
  logic       [                 AnsLanes-1:0]                         link_rdat_push;
  txn_dat_t   [                 AnsLanes-1:0]                         link_rdat;
  logic                                                               snp_die_push;
  fab_msg_t                                                           snp_die;
  logic       [                  TxLanes-1:0]                         snp_rsp_valid;
  txn_msg_t   [                  TxLanes-1:0]                         snp_rsp;
  logic       [                          1:0]                         snp_rsp_pop;
  logic       [                  TxLanes-1:0]                         snp_rdat_valid;
  txn_dat_t   [                  TxLanes-1:0]                         snp_rdat;
  logic       [                          1:0]                         snp_rdat_pop;
  logic       [              SnpRespCntW-1:0]                         snp_resp_count;
  logic       [                SnpInCntW-1:0]                         snp_ack_count;

  // output queues and room
  logic       [ $clog2(DieReqOutDepth+1)-1:0]                         die_req_count;
  logic       [ $clog2(DieSnpOutDepth+1)-1:0]                         die_snp_count;
  logic       [ $clog2(DieRspOutDepth+1)-1:0]                         die_rsp_count;
  logic       [ $clog2(DieDatOutDepth+1)-1:0]                         die_dat_count;
  logic       [$clog2(LinkMsgOutDepth+1)-1:0]                         link_rsp_count;
  logic       [$clog2(LinkDatOutDepth+1)-1:0]                         link_rdat_count;
  logic       [                          3:0]                         die_req_fits;
  logic                                                               die_req_room_q;
  logic                                                               die_snp_room;
  logic                                                               die_rsp_room;
  logic                                                               die_dat_room;
  logic                                                               snp_ack_room;
  logic       [               DieRspPush-1:0]                         die_rsp_push;
  fab_msg_t   [               DieRspPush-1:0]                         die_rsp_msg;

  // errors
  logic                                                               ans_err_unknown;
  err_info_t                                                          ans_err_unknown_info;
  logic                                                               snp_err_unknown;
  err_info_t                                                          snp_err_unknown_info;
  logic       [           HalfReqEntries-1:0]                         req_old;
  logic       [           HalfSnpEntries-1:0]                         snp_old;

  // ===========================================================================
  // Die answer lanes
  // ===========================================================================

  // The lanes issue while every queue they can push has room for the answers
  // offered now, on top of the pushes of this cycle and the lanes held.
  always_comb begin
    int unsigned complete;
    complete = 32'(held.complete) + 32'(offer.complete);
    lane_room = !cleanup_start_i && room_for(
      32'(link_rsp_count),
      $countones(
          link_rsp_push
      ) + 32'(held.rsp),
      LinkMsgOutDepth,
      32'(offer.rsp)
    ) && room_for(
      32'(link_rdat_count),
      $countones(
          link_rdat_push
      ) + 32'(held.rdat),
      LinkDatOutDepth,
      32'(offer.rdat)
    ) && room_for(
      32'(grant_count), 32'(held.grant), GrantDepth, 32'(offer.grant)
    ) && room_for(
      32'(snp_resp_count), 32'(held.snoop), SnpRespDepth, 32'(offer.snoop)
    ) && room_for(
      32'(own_count[0]), $countones(own), OwnDepth, complete
    ) && room_for(
      32'(own_count[1]), $countones(own), OwnDepth, complete
    ) && die_rsp_room;
  end

  thc_in_trk_lanes u_lanes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rsp_push_i (rsp_push_i),
      .rsp_i      (rsp_i),
      .rsp_count_o(rsp_count_o),
      .dat_push_i (dat_push_i),
      .dat_i      (dat_i),
      .dat_count_o(dat_count_o),
      .held_o     (held),
      .offer_o    (offer),
      .room_i     (lane_room),
      .valid_o    (lane_valid_q),
      .msg_o      (lane_msg_q),
      .snoop_o    (lane_snoop_q)
  );

  // ===========================================================================
  // Sections
  // ===========================================================================

  thc_in_trk_req #(
      .Stream(Stream)
  ) u_req (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cleanup_start_i  (cleanup_start_i),
      .cleanup_i        (cleanup_i),
      .link_req_valid_i (req_head_valid),
      .link_req_i       (req_head),
      .link_req_ready_o (req_take),
      .link_wdat_valid_i(live_i && unpack_wdat_valid_i),
      .link_wdat_i      (unpack_wdat_i),
      .link_wdat_ready_o(unpack_wdat_ready_o),
      .entry_avail_i    (entry_avail),
      .entry_row_i      (entry_row),
      .buf_avail_i      (buf_avail),
      .ack_row_i        (ack_reserve_row),
      .ack_avail_i      (ack_avail),
      .ack_reserve_o    (ack_reserve),
      .alloc_o          (alloc),
      .alloc_rec_o      (alloc_rec),
      .wb_alloc_o       (wb_alloc),
      .wb_bank_o        (wb_bank),
      .wb_line_o        (wb_line),
      .wb_idle_o        (wb_idle),
      .done_i           (done),
      .done_requester_i (done_requester),
      .die_req_room_i   (die_req_room_q),
      .die_req_alloc_o  (die_req_alloc),
      .die_req_push_o   (die_req_push),
      .die_req_o        (die_req),
      .err_dup_o        (err_dup_o),
      .err_dup_info_o   (err_dup_info_o)
  );

  thc_in_trk_ans #(
      .Stream(Stream)
  ) u_ans (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .epoch_i           (epoch_i),
      .cleanup_i         (cleanup_i),
      .entry_avail_o     (entry_avail),
      .entry_row_o       (entry_row),
      .buf_avail_o       (buf_avail),
      .alloc_i           (alloc),
      .alloc_rec_i       (alloc_rec),
      .wb_alloc_i        (wb_alloc),
      .wb_bank_i         (wb_bank),
      .wb_line_i         (wb_line),
      .die_valid_i       (lane_valid_q & ~lane_snoop_q),
      .die_i             (lane_msg_q),
      .grant_count_o     (grant_count),
      .die_dat_room_i    (die_dat_room),
      .die_dat_push_o    (die_dat_push),
      .die_dat_o         (die_dat),
      .done_o            (done),
      .done_requester_o  (done_requester),
      .link_rsp_push_o   (link_rsp_push),
      .link_rsp_o        (link_rsp),
      .link_rdat_push_o  (link_rdat_push),
      .link_rdat_o       (link_rdat),
      .die_ack_push_o    (die_ack_push),
      .die_ack_o         (die_ack),
      .own_o             (own),
      .own_bank_o        (own_bank),
      .own_rec_o         (own_rec),
      .release_o         (release_k),
      .release_bank_o    (release_bank),
      .release_row_o     (release_row),
      .old_o             (req_old),
      .empty_o           (req_empty),
      .err_unknown_o     (ans_err_unknown),
      .err_unknown_info_o(ans_err_unknown_info)
  );

  thc_in_trk_ack u_ack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reserve_avail_o(ack_avail),
      .reserve_row_o  (ack_reserve_row),
      .reserve_i      (ack_reserve),
      .own_i          (own),
      .own_bank_i     (own_bank),
      .own_rec_i      (own_rec),
      .own_count_o    (own_count),
      .release_i      (release_k),
      .release_bank_i (release_bank),
      .release_row_i  (release_row),
      .ack_i          (ack_go_q),
      .ack_row_i      (ack_row_q),
      .ack_unknown_o  (ack_unknown),
      .walk_start_i   (cleanup_start_i),
      .walk_room_i    (die_rsp_room),
      .walking_o      (walking),
      .out_valid_o    (ack_out_valid),
      .out_rec_o      (ack_out_rec),
      .empty_o        (ack_empty)
  );

  thc_in_trk_snp #(
      .Stream(Stream)
  ) u_snp (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .epoch_i            (epoch_i),
      .cleanup_start_i    (cleanup_start_i),
      .cleanup_i          (cleanup_i),
      .link_snp_valid_i   (snp_head_valid),
      .link_snp_i         (snp_head),
      .link_snp_ready_o   (snp_take),
      .die_valid_i        (lane_valid_q & lane_snoop_q),
      .die_i              (lane_msg_q),
      .die_count_o        (snp_resp_count),
      .ack_valid_i        (snp_ack_valid_q),
      .ack_i              (snp_ack_msg_q),
      .ack_count_o        (snp_ack_count),
      .die_snp_room_i     (die_snp_room),
      .keep_avail_i       (keep_avail_i),
      .keep_line_i        (keep_line_i),
      .keep_take_o        (keep_take_o),
      .keep_need_o        (keep_need_o),
      .keep_hold_i        (keep_hold_i),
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

  assign walking_o = walking;
  assign old_o = {snp_old, req_old};

  // A writeback line still in unpack's queue keeps the half busy, since the
  // cleanup completes it with the home.
  assign empty_o = req_empty && snp_empty && ack_empty && wb_idle && link_idle &&
      !unpack_wdat_valid_i;

  // ===========================================================================
  // Link queues
  // ===========================================================================

  assign snp_ack_room = room_for(32'(snp_ack_count), 32'(snp_ack_valid_q), SnpInDepth, 1);

  thc_in_trk_link #(
      .Stream(Stream)
  ) u_link (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .live_i            (live_i),
      .cleanup_start_i   (cleanup_start_i),
      .cleanup_i         (cleanup_i),
      .unpack_req_valid_i(unpack_req_valid_i),
      .unpack_req_i      (unpack_req_i),
      .unpack_req_ready_o(unpack_req_ready_o),
      .unpack_snp_valid_i(unpack_snp_valid_i),
      .unpack_snp_i      (unpack_snp_i),
      .unpack_snp_ready_o(unpack_snp_ready_o),
      .unpack_rsp_valid_i(unpack_rsp_valid_i),
      .unpack_rsp_i      (unpack_rsp_i),
      .unpack_rsp_ready_o(unpack_rsp_ready_o),
      .req_valid_o       (req_head_valid),
      .req_o             (req_head),
      .req_take_i        (req_take),
      .snp_valid_o       (snp_head_valid),
      .snp_o             (snp_head),
      .snp_take_i        (snp_take),
      .ack_room_i        (die_rsp_room && snp_ack_room && !walking),
      .ack_go_o          (ack_go_q),
      .ack_row_o         (ack_row_q),
      .snp_ack_valid_o   (snp_ack_valid_q),
      .snp_ack_o         (snp_ack_msg_q),
      .link_bad_o        (link_bad_q),
      .link_bad_info_o   (link_bad_info_q),
      .rsp_push_i        (link_rsp_push),
      .rsp_i             (link_rsp),
      .rsp_count_o       (link_rsp_count),
      .rdat_push_i       (link_rdat_push),
      .rdat_i            (link_rdat),
      .rdat_count_o      (link_rdat_count),
      .idle_o            (link_idle),
      .snp_rsp_valid_i   (snp_rsp_valid),
      .snp_rsp_i         (snp_rsp),
      .snp_rsp_pop_o     (snp_rsp_pop),
      .snp_rdat_valid_i  (snp_rdat_valid),
      .snp_rdat_i        (snp_rdat),
      .snp_rdat_pop_o    (snp_rdat_pop),
      .pack_rsp_valid_o  (pack_rsp_valid_o),
      .pack_rsp_o        (pack_rsp_o),
      .pack_rsp_ready_i  (pack_rsp_ready_i),
      .pack_rdat_valid_o (pack_rdat_valid_o),
      .pack_rdat_o       (pack_rdat_o),
      .pack_rdat_ready_i (pack_rdat_ready_i)
  );

  // ===========================================================================
  // Die output queues
  // ===========================================================================

  // The die request room is registered. Next cycle's count and pushes are
  // known a cycle early apart from this cycle's allocations, so the room is
  // formed for each number of them and the allocations pick one.
  always_comb begin
    int unsigned next_count;
    next_count = 32'(die_req_count) + $countones(die_req_push) - 32'(b2d_req_pop_i);
    for (int unsigned pushes = 0; pushes < 4; pushes++) begin
      die_req_fits[pushes] = room_for(next_count, pushes, DieReqOutDepth, 3);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      die_req_room_q <= 1'b1;
    end else begin
      die_req_room_q <= die_req_fits[$countones(die_req_alloc)];
    end
  end

  assign die_snp_room = room_for(32'(die_snp_count), 32'(snp_die_push), DieSnpOutDepth, 1);
  assign die_dat_room = room_for(32'(die_dat_count), 32'(die_dat_push), DieDatOutDepth, 1);
  assign die_rsp_push = {ack_out_valid, die_ack_push};

  always_comb begin
    die_rsp_msg = '0;
    for (int unsigned lane = 0; lane < AnsLanes; lane++) begin
      die_rsp_msg[lane] = die_ack[lane];
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      die_rsp_msg[AnsLanes+bank] = '{
          op: FOP_COMP_ACK,
          addr: ack_out_rec[bank].addr,
          tag: ack_out_rec[bank].tag,
          ack_id: '0,
          state: ST_I
      };
    end
  end

  // room for this cycle's pushes, the completions held in the lanes, the
  // COMP_ACK lookups in flight, and the most of either source next cycle
  assign die_rsp_room = room_for(
      32'(die_rsp_count),
      $countones(
          die_rsp_push
      ) + 32'(held.complete) + $countones(
          ack_go_q
      ),
      DieRspOutDepth,
      AnsLanes + NumBanks
  );

  thc_in_trk_queue #(
      .Depth   (DieReqOutDepth),
      .Width   ($bits(fab_msg_t)),
      .InLanes (3),
      .OutLanes(ReqLanes)
  ) u_b2d_req (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (die_req_push),
      .push_data_i (die_req),
      .head_valid_o(b2d_req_valid_o),
      .head_o      (b2d_req_o),
      .pop_i       (b2d_req_pop_i),
      .count_o     (die_req_count)
  );

  thc_in_trk_queue #(
      .Depth   (DieSnpOutDepth),
      .Width   ($bits(fab_msg_t)),
      .InLanes (1),
      .OutLanes(SnpLanes)
  ) u_b2d_snp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (snp_die_push),
      .push_data_i (snp_die),
      .head_valid_o(b2d_snp_valid_o),
      .head_o      (b2d_snp_o),
      .pop_i       (b2d_snp_pop_i),
      .count_o     (die_snp_count)
  );

  thc_in_trk_queue #(
      .Depth   (DieRspOutDepth),
      .Width   ($bits(fab_msg_t)),
      .InLanes (DieRspPush),
      .OutLanes(RspLanes)
  ) u_b2d_rsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (die_rsp_push),
      .push_data_i (die_rsp_msg),
      .head_valid_o(b2d_rsp_valid_o),
      .head_o      (b2d_rsp_o),
      .pop_i       (b2d_rsp_pop_i),
      .count_o     (die_rsp_count)
  );

  thc_in_trk_queue #(
      .Depth   (DieDatOutDepth),
      .Width   ($bits(fab_dat_t)),
      .InLanes (1),
      .OutLanes(DatLanes)
  ) u_b2d_dat (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (die_dat_push),
      .push_data_i (die_dat),
      .head_valid_o(b2d_dat_valid_o),
      .head_o      (b2d_dat_o),
      .pop_i       (b2d_dat_pop_i),
      .count_o     (die_dat_count)
  );

  // ===========================================================================
  // Errors
  // ===========================================================================

  always_comb begin
    err_unknown_o      = 1'b1;
    err_unknown_info_o = '0;
    if (ans_err_unknown) begin
      err_unknown_info_o = ans_err_unknown_info;
    end else if (snp_err_unknown) begin
      err_unknown_info_o = snp_err_unknown_info;
    end else if (ack_unknown != '0) begin
      err_unknown_info_o.stream = 1'(Stream);
      err_unknown_info_o.mtype = MSG_COMP_ACK;
      err_unknown_info_o.ctx[11:0] = ack_unknown[0] ? 12'({1'(Stream), ack_row_q[0], 1'b0}) :
                                                       12'({1'(Stream), ack_row_q[1], 1'b1});
    end else if (link_bad_q) begin
      err_unknown_info_o = link_bad_info_q;
    end else begin
      err_unknown_o = 1'b0;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `THC_ASSERT(half_die_req_room, die_req_room_q == room_for(
              32'(die_req_count), $countones(die_req_push), DieReqOutDepth, 3), clk_i, rst_ni)
  `THC_ASSERT(half_die_rsp_fits, 32'(die_rsp_count) + $countones(die_rsp_push) <= DieRspOutDepth,
              clk_i, rst_ni)
  `THC_ASSERT_KNOWN(half_valid_known, unpack_wdat_valid_i, clk_i, rst_ni)

endmodule
