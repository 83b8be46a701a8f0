// =============================================================================
// thc_in_trk_snp.sv : in_trk snoop table, two halves by snoop ID
// =============================================================================

`include "thc_assert.svh"

// The table is split by the low bit of the peer's snoop ID. Each half holds
// the snoop entries and retained lines of its own bank, so a cache answer
// (tag n) goes to half n[0] and every operation on one ID stays in one
// pipeline. The halves share the link snoop heads and the answer queues.
module thc_in_trk_snp
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  epoch_t                                      epoch_i,
    input  logic                                        cleanup_start_i,
    input  logic                                        cleanup_i,
    // link snoops, taken from lane 0 when decided
    input  logic       [   NumStreams-1:0][RxLanes-1:0] link_snp_valid_i,
    input  txn_msg_t   [   NumStreams-1:0][RxLanes-1:0] link_snp_i,
    output logic       [   NumStreams-1:0][RxLanes-1:0] link_snp_ready_o,
    // cache answers and SNP_ACK, into their input queues
    input  logic       [CacheAnsLanes-1:0]              die_valid_i,
    input  fab_dat_t   [CacheAnsLanes-1:0]              die_i,
    output logic       [    SnpInCntW-1:0]              die_count_o,
    input  logic                                        ack_valid_i,
    input  txn_msg_t                                    ack_i,
    output logic       [    SnpInCntW-1:0]              ack_count_o,
    // room for die snoops
    input  logic                                        die_snp_room_i,
    // retained lines, one bank per half
    input  logic       [     NumBanks-1:0]              keep_avail_i,
    input  logic       [     NumBanks-1:0][  KeepW-1:0] keep_line_i,
    output logic       [     NumBanks-1:0]              keep_take_o,
    output logic       [     NumBanks-1:0]              keep_write_o,
    output logic       [     NumBanks-1:0][  KeepW-1:0] keep_write_line_o,
    output keep_line_t [     NumBanks-1:0]              keep_write_data_o,
    output logic       [     NumBanks-1:0]              keep_read_o,
    output logic       [     NumBanks-1:0][  KeepW-1:0] keep_read_line_o,
    input  keep_line_t [     NumBanks-1:0]              keep_read_data_i,
    output logic       [     NumBanks-1:0]              keep_release_o,
    output logic       [     NumBanks-1:0][  KeepW-1:0] keep_release_line_o,
    // die snoops, one cycle after the decision
    output logic       [     NumBanks-1:0]              die_snp_push_o,
    output fab_msg_t   [     NumBanks-1:0]              die_snp_o,
    // answers to the peer, per stream
    output logic       [   NumStreams-1:0][TxLanes-1:0] rsp_valid_o,
    output txn_msg_t   [   NumStreams-1:0][TxLanes-1:0] rsp_o,
    input  logic       [   NumStreams-1:0][        1:0] rsp_pop_i,
    output logic       [   NumStreams-1:0][TxLanes-1:0] rdat_valid_o,
    output txn_dat_t   [   NumStreams-1:0][TxLanes-1:0] rdat_o,
    input  logic       [   NumStreams-1:0][        1:0] rdat_pop_i,
    // status
    output logic       [   SnpEntries-1:0]              old_o,
    output logic                                        empty_o,
    output logic                                        err_unknown_o,
    output err_info_t                                   err_unknown_info_o
);

  localparam int unsigned AnsDepth = 8;
  localparam int unsigned AnsCntW = $clog2(AnsDepth + 1);

  // input queues, one per half
  logic      [  NumBanks-1:0][CacheAnsLanes-1:0]      resp_push;
  logic      [  NumBanks-1:0]                         resp_head_valid;
  fab_dat_t  [  NumBanks-1:0]                         resp_head;
  logic      [  NumBanks-1:0]                         resp_pop;
  logic      [  NumBanks-1:0][    SnpInCntW-1:0]      resp_count;
  logic      [  NumBanks-1:0]                         ack_push;
  logic      [  NumBanks-1:0]                         ack_head_valid;
  txn_msg_t  [  NumBanks-1:0]                         ack_head;
  logic      [  NumBanks-1:0]                         ack_pop;
  logic      [  NumBanks-1:0][    SnpInCntW-1:0]      ack_count;

  // link snoop heads
  logic      [NumStreams-1:0]                         snoop_pop;
  logic      [NumStreams-1:0]                         head_valid;
  txn_msg_t  [NumStreams-1:0]                         head_msg;
  logic      [  NumBanks-1:0][   NumStreams-1:0]      half_snp_valid;
  logic      [  NumBanks-1:0][   NumStreams-1:0]      half_pop;
  logic      [  NumBanks-1:0][   NumStreams-1:0]      half_flight;
  logic      [NumStreams-1:0]                         busy;

  // answers
  logic      [  NumBanks-1:0][   NumStreams-1:0][2:0] owed;
  logic      [NumStreams-1:0]                         ans_room;
  logic      [  NumBanks-1:0]                         ans_push;
  logic      [  NumBanks-1:0]                         ans_stream;
  txn_dat_t  [  NumBanks-1:0]                         ans;
  logic      [NumStreams-1:0][     NumBanks-1:0]      rsp_push;
  logic      [NumStreams-1:0][     NumBanks-1:0]      rdat_push;
  txn_msg_t  [  NumBanks-1:0]                         ans_msg;
  logic      [NumStreams-1:0][      AnsCntW-1:0]      rsp_count;
  logic      [NumStreams-1:0][      AnsCntW-1:0]      rdat_count;

  // status
  logic      [  NumBanks-1:0][   SnpEntRows-1:0]      half_old;
  logic      [  NumBanks-1:0]                         half_empty;
  logic      [  NumBanks-1:0]                         half_unknown;
  err_info_t [  NumBanks-1:0]                         half_unknown_info;

  // ===========================================================================
  // Input queues
  // ===========================================================================

  // A cache answer goes to the half of its entry's bank, a SNP_ACK to the
  // half of its ID. The larger count stands for both, which keeps the room
  // check in front of the die answer lanes unchanged.
  always_comb begin
    for (int unsigned half = 0; half < NumBanks; half++) begin
      for (int unsigned lane = 0; lane < CacheAnsLanes; lane++) begin
        resp_push[half][lane] = die_valid_i[lane] && die_i[lane].hdr.tag[0] == 1'(half);
      end
      ack_push[half] = ack_valid_i && ack_i.body.id_a[0] == 1'(half);
    end
  end

  assign die_count_o = (resp_count[0] > resp_count[1]) ? resp_count[0] : resp_count[1];
  assign ack_count_o = (ack_count[0] > ack_count[1]) ? ack_count[0] : ack_count[1];

  for (genvar half = 0; half < NumBanks; half++) begin : g_in
    thc_in_trk_queue #(
        .Depth   (SnpInDepth),
        .Width   ($bits(fab_dat_t)),
        .InLanes (CacheAnsLanes),
        .OutLanes(1)
    ) u_resp_in (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_i      (resp_push[half]),
        .push_data_i (die_i),
        .head_valid_o(resp_head_valid[half]),
        .head_o      (resp_head[half]),
        .pop_i       (resp_pop[half]),
        .count_o     (resp_count[half])
    );

    thc_in_trk_queue #(
        .Depth   (SnpInDepth),
        .Width   ($bits(txn_msg_t)),
        .InLanes (1),
        .OutLanes(1)
    ) u_ack_in (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (cleanup_start_i),
        .push_i      (ack_push[half]),
        .push_data_i (ack_i),
        .head_valid_o(ack_head_valid[half]),
        .head_o      (ack_head[half]),
        .pop_i       (ack_pop[half]),
        .count_o     (ack_count[half])
    );
  end

  // ===========================================================================
  // Link snoop heads
  // ===========================================================================

  // A snoop leaves its queue in stage 3 of its half, and the next snoop of
  // that stream may enter either half in the same cycle.
  always_comb begin
    snoop_pop        = half_pop[0] | half_pop[1];
    busy             = half_flight[0] | half_flight[1];
    link_snp_ready_o = '0;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      link_snp_ready_o[stream][0] = snoop_pop[stream];
      head_valid[stream] = snoop_pop[stream] ? link_snp_valid_i[stream][1] :
          link_snp_valid_i[stream][0];
      head_msg[stream] = snoop_pop[stream] ? link_snp_i[stream][1] : link_snp_i[stream][0];
      for (int unsigned half = 0; half < NumBanks; half++) begin
        half_snp_valid[half][stream] = head_valid[stream] &&
            head_msg[stream].body.id_a[0] == 1'(half);
      end
    end
  end

  // ===========================================================================
  // Halves
  // ===========================================================================

  for (genvar half = 0; half < NumBanks; half++) begin : g_half
    thc_in_trk_snp_half #(
        .Half(1'(half))
    ) u_half (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .epoch_i            (epoch_i),
        .cleanup_start_i    (cleanup_start_i),
        .cleanup_i          (cleanup_i),
        .resp_valid_i       (resp_head_valid[half]),
        .resp_i             (resp_head[half]),
        .resp_pop_o         (resp_pop[half]),
        .ack_valid_i        (ack_head_valid[half]),
        .ack_i              (ack_head[half]),
        .ack_pop_o          (ack_pop[half]),
        .snp_valid_i        (half_snp_valid[half]),
        .snp_i              (head_msg),
        .snp_busy_i         (busy),
        .snp_pop_o          (half_pop[half]),
        .snp_flight_o       (half_flight[half]),
        .owed_o             (owed[half]),
        .ans_room_i         (ans_room),
        .die_snp_room_i     (die_snp_room_i),
        .keep_avail_i       (keep_avail_i[half]),
        .keep_line_i        (keep_line_i[half]),
        .keep_take_o        (keep_take_o[half]),
        .keep_write_o       (keep_write_o[half]),
        .keep_write_line_o  (keep_write_line_o[half]),
        .keep_write_data_o  (keep_write_data_o[half]),
        .keep_read_o        (keep_read_o[half]),
        .keep_read_line_o   (keep_read_line_o[half]),
        .keep_read_data_i   (keep_read_data_i[half]),
        .keep_release_o     (keep_release_o[half]),
        .keep_release_line_o(keep_release_line_o[half]),
        .die_snp_push_o     (die_snp_push_o[half]),
        .die_snp_o          (die_snp_o[half]),
        .ans_push_o         (ans_push[half]),
        .ans_stream_o       (ans_stream[half]),
        .ans_o              (ans[half]),
        .old_o              (half_old[half]),
        .empty_o            (half_empty[half]),
        .unknown_o          (half_unknown[half]),
        .unknown_info_o     (half_unknown_info[half])
    );
  end

  // ===========================================================================
  // Answer queues
  // ===========================================================================

  // An operation is picked only while its stream's answer queues have room
  // for every operation already in flight in both halves, so stage 3 never
  // waits for them.
  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      int unsigned owed_all;
      owed_all = 32'(owed[0][stream]) + 32'(owed[1][stream]);
      ans_room[stream] = 32'(rsp_count[stream]) + owed_all + NumBanks <= AnsDepth &&
          32'(rdat_count[stream]) + owed_all + NumBanks <= AnsDepth;
    end
  end

  always_comb begin
    for (int unsigned half = 0; half < NumBanks; half++) begin
      ans_msg[half] = ans[half].msg;
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        rsp_push[stream][half] = ans_push[half] && ans_stream[half] == 1'(stream) &&
            ans[half].msg.mtype == MSG_SNP_RSP;
        rdat_push[stream][half] = ans_push[half] && ans_stream[half] == 1'(stream) &&
            ans[half].msg.mtype == MSG_SNP_DATA;
      end
    end
  end

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_answer
    thc_in_trk_queue #(
        .Depth   (AnsDepth),
        .Width   ($bits(txn_msg_t)),
        .InLanes (NumBanks),
        .OutLanes(TxLanes)
    ) u_rsp (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (cleanup_start_i),
        .push_i      (rsp_push[stream]),
        .push_data_i (ans_msg),
        .head_valid_o(rsp_valid_o[stream]),
        .head_o      (rsp_o[stream]),
        .pop_i       (rsp_pop_i[stream]),
        .count_o     (rsp_count[stream])
    );

    thc_in_trk_queue #(
        .Depth   (AnsDepth),
        .Width   ($bits(txn_dat_t)),
        .InLanes (NumBanks),
        .OutLanes(TxLanes)
    ) u_rdat (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (cleanup_start_i),
        .push_i      (rdat_push[stream]),
        .push_data_i (ans),
        .head_valid_o(rdat_valid_o[stream]),
        .head_o      (rdat_o[stream]),
        .pop_i       (rdat_pop_i[stream]),
        .count_o     (rdat_count[stream])
    );
  end

  // ===========================================================================
  // Status and errors
  // ===========================================================================

  always_comb begin
    for (int unsigned row = 0; row < SnpEntRows; row++) begin
      for (int unsigned half = 0; half < NumBanks; half++) begin
        old_o[row*NumBanks+half] = half_old[half][row];
      end
    end
  end

  assign empty_o = &half_empty && resp_head_valid == '0;
  assign err_unknown_o = |half_unknown;
  assign err_unknown_info_o = half_unknown[0] ? half_unknown_info[0] : half_unknown_info[1];

  // ===========================================================================
  // Checks
  // ===========================================================================

  `THC_ASSERT(snp_one_stream_in_flight, (half_flight[0] & half_flight[1]) == '0, clk_i, rst_ni)
  `THC_ASSERT(snp_one_pop_per_stream, (half_pop[0] & half_pop[1]) == '0, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(snp_valid_known, {link_snp_valid_i, die_valid_i, ack_valid_i}, clk_i, rst_ni)

endmodule
