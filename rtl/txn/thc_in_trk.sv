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


  localparam int unsigned RspCntW = $clog2(DieRspInDepth + 1);
  localparam int unsigned DatCntW = $clog2(DieDatInDepth + 1);
  localparam int unsigned HalfOldW = HalfReqEntries + HalfSnpEntries;

  // peer lost
  logic                                                live_q;
  logic                                                peer_lost_q;
  logic                                                cleanup_q;
  logic                                                cleanup_start;
  logic                                                cleanup;
  logic       [           2:0]                         drain_q;
  logic       [NumStreams-1:0]                         walking;
  logic       [NumStreams-1:0]                         empty;

  // die inputs, sorted by the stream bit of the tag
  logic       [NumStreams-1:0][           RspCntW-1:0] rsp_count;
  logic       [NumStreams-1:0][           DatCntW-1:0] dat_count;
  logic       [NumStreams-1:0][          RspLanes-1:0] rsp_push;
  logic       [NumStreams-1:0][          DatLanes-1:0] dat_push;

  // die outputs of the halves
  logic       [NumStreams-1:0][          ReqLanes-1:0] req_valid;
  fab_msg_t   [NumStreams-1:0][          ReqLanes-1:0] req_head;
  logic       [NumStreams-1:0][$clog2(ReqLanes+1)-1:0] req_pop;
  logic       [NumStreams-1:0][          SnpLanes-1:0] snp_valid;
  fab_msg_t   [NumStreams-1:0][          SnpLanes-1:0] snp_head;
  logic       [NumStreams-1:0][$clog2(SnpLanes+1)-1:0] snp_pop;
  logic       [NumStreams-1:0][          RspLanes-1:0] rsp_valid;
  fab_msg_t   [NumStreams-1:0][          RspLanes-1:0] rsp_head;
  logic       [NumStreams-1:0][$clog2(RspLanes+1)-1:0] rsp_pop;
  logic       [NumStreams-1:0][          DatLanes-1:0] dat_valid;
  fab_dat_t   [NumStreams-1:0][          DatLanes-1:0] dat_head;
  logic       [NumStreams-1:0][$clog2(DatLanes+1)-1:0] dat_pop;
  logic                                                first_q;

  // retained lines
  logic       [NumStreams-1:0][                   2:0] keep_need;
  logic       [NumStreams-1:0]                         keep_hold;
  logic       [NumStreams-1:0]                         keep_write;
  logic       [NumStreams-1:0][             KeepW-1:0] keep_write_line;
  keep_line_t [NumStreams-1:0]                         keep_write_data;
  logic       [NumStreams-1:0]                         keep_read;
  logic       [NumStreams-1:0][             KeepW-1:0] keep_read_line;
  logic       [NumStreams-1:0]                         keep_release;
  logic       [NumStreams-1:0][             KeepW-1:0] keep_release_line;

  // status and errors
  logic       [NumStreams-1:0][          HalfOldW-1:0] old;
  logic       [NumStreams-1:0]                         err_dup;
  err_info_t  [NumStreams-1:0]                         err_dup_info;
  logic       [NumStreams-1:0]                         err_unknown;
  err_info_t  [NumStreams-1:0]                         err_unknown_info;

  // the half a die answer names: the top bit of j or of n
  function automatic logic half_of(fab_op_e op, fab_tag_t tag);
    if (op inside {FOP_SNP_RSP, FOP_SNP_DATA}) begin
      return tag[HalfSnpEntW];
    end
    return tag[HalfReqIdxW];
  endfunction

  // ===========================================================================
  // Peer lost
  // ===========================================================================

  // The loss is registered first, because it fans out to every table. The
  // cleanup ends when both walks are done, every entry is free and the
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
      drain_q <= {drain_q[1:0], walking == '0 && empty == '1};
      if (cleanup_start) begin
        cleanup_q <= 1'b1;
      end else if (cleanup_q && &drain_q && walking == '0) begin
        cleanup_q <= 1'b0;
      end
    end
  end

  assign cleanup_o    = cleanup_q;
  assign keep_flush_o = cleanup_start;

  // ===========================================================================
  // Die inputs
  // ===========================================================================

  // Ready for lane k means room for k+1 messages in both halves, so it looks
  // neither at valid nor at the tags.
  always_comb begin
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      rsp_ready_o[lane] = live_q && 32'(rsp_count[0]) + lane < DieRspInDepth &&
                          32'(rsp_count[1]) + lane < DieRspInDepth;
    end
    for (int unsigned lane = 0; lane < DatLanes; lane++) begin
      dat_ready_o[lane] = live_q && 32'(dat_count[0]) + lane < DieDatInDepth &&
                          32'(dat_count[1]) + lane < DieDatInDepth;
    end
  end

  always_comb begin
    for (int unsigned half = 0; half < NumStreams; half++) begin
      for (int unsigned lane = 0; lane < RspLanes; lane++) begin
        rsp_push[half][lane] = rsp_valid_i[lane] && rsp_ready_o[lane] &&
            half_of(rsp_i[lane].op, rsp_i[lane].tag) == 1'(half);
      end
      for (int unsigned lane = 0; lane < DatLanes; lane++) begin
        dat_push[half][lane] = dat_valid_i[lane] && dat_ready_o[lane] &&
            half_of(dat_i[lane].hdr.op, dat_i[lane].hdr.tag) == 1'(half);
      end
    end
  end

  // ===========================================================================
  // Halves
  // ===========================================================================

  for (genvar half = 0; half < NumStreams; half++) begin : g_half
    thc_in_trk_half #(
        .Stream(half)
    ) u_half (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .live_i             (live_q),
        .epoch_i            (epoch_i),
        .cleanup_start_i    (cleanup_start),
        .cleanup_i          (cleanup),
        .unpack_req_valid_i (unpack_req_valid_i[half]),
        .unpack_req_i       (unpack_req_i[half]),
        .unpack_req_ready_o (unpack_req_ready_o[half]),
        .unpack_snp_valid_i (unpack_snp_valid_i[half]),
        .unpack_snp_i       (unpack_snp_i[half]),
        .unpack_snp_ready_o (unpack_snp_ready_o[half]),
        .unpack_rsp_valid_i (unpack_rsp_valid_i[half]),
        .unpack_rsp_i       (unpack_rsp_i[half]),
        .unpack_rsp_ready_o (unpack_rsp_ready_o[half]),
        .unpack_wdat_valid_i(unpack_wdat_valid_i[half]),
        .unpack_wdat_i      (unpack_wdat_i[half]),
        .unpack_wdat_ready_o(unpack_wdat_ready_o[half]),
        .pack_rsp_valid_o   (pack_rsp_valid_o[half]),
        .pack_rsp_o         (pack_rsp_o[half]),
        .pack_rsp_ready_i   (pack_rsp_ready_i[half]),
        .pack_rdat_valid_o  (pack_rdat_valid_o[half]),
        .pack_rdat_o        (pack_rdat_o[half]),
        .pack_rdat_ready_i  (pack_rdat_ready_i[half]),
        .rsp_push_i         (rsp_push[half]),
        .rsp_i              (rsp_i),
        .rsp_count_o        (rsp_count[half]),
        .dat_push_i         (dat_push[half]),
        .dat_i              (dat_i),
        .dat_count_o        (dat_count[half]),
        .b2d_req_valid_o    (req_valid[half]),
        .b2d_req_o          (req_head[half]),
        .b2d_req_pop_i      (req_pop[half]),
        .b2d_snp_valid_o    (snp_valid[half]),
        .b2d_snp_o          (snp_head[half]),
        .b2d_snp_pop_i      (snp_pop[half]),
        .b2d_rsp_valid_o    (rsp_valid[half]),
        .b2d_rsp_o          (rsp_head[half]),
        .b2d_rsp_pop_i      (rsp_pop[half]),
        .b2d_dat_valid_o    (dat_valid[half]),
        .b2d_dat_o          (dat_head[half]),
        .b2d_dat_pop_i      (dat_pop[half]),
        .keep_avail_i       (keep_avail_i[half]),
        .keep_line_i        (keep_line_i[half]),
        .keep_take_o        (keep_take_o[half]),
        .keep_need_o        (keep_need[half]),
        .keep_hold_i        (keep_hold[half]),
        .keep_write_o       (keep_write[half]),
        .keep_write_line_o  (keep_write_line[half]),
        .keep_write_data_o  (keep_write_data[half]),
        .keep_read_o        (keep_read[half]),
        .keep_read_line_o   (keep_read_line[half]),
        .keep_read_data_i   (keep_read_data_i),
        .keep_release_o     (keep_release[half]),
        .keep_release_line_o(keep_release_line[half]),
        .old_o              (old[half]),
        .walking_o          (walking[half]),
        .empty_o            (empty[half]),
        .err_dup_o          (err_dup[half]),
        .err_dup_info_o     (err_dup_info[half]),
        .err_unknown_o      (err_unknown[half]),
        .err_unknown_info_o (err_unknown_info[half])
    );
  end

  // ===========================================================================
  // Retained-line ports
  // ===========================================================================

  // The halves share one write, one read and one release a cycle. When both
  // need one port, the half whose turn it is goes first and the other holds
  // its snoop table for the cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
    end else begin
      first_q <= !first_q;
    end
  end

  always_comb begin
    logic clash;
    clash        = (keep_need[0] & keep_need[1]) != '0;
    keep_hold[0] = clash && first_q;
    keep_hold[1] = clash && !first_q;
  end

  always_comb begin
    logic read_half;
    logic write_half;
    logic release_half;
    write_half          = keep_write[1];
    read_half           = keep_read[1];
    release_half        = keep_release[1];
    keep_write_o        = |keep_write;
    keep_write_line_o   = keep_write_line[write_half];
    keep_write_data_o   = keep_write_data[write_half];
    keep_read_o         = |keep_read;
    keep_read_line_o    = keep_read_line[read_half];
    keep_release_o      = |keep_release;
    keep_release_line_o = keep_release_line[release_half];
  end

  // ===========================================================================
  // Die outputs
  // ===========================================================================

  // Each b2d channel takes the halves' queues in turn at lane 0, and the
  // lanes above take the rest of that half and then the other, so the valid
  // lanes stay contiguous. fab_port raises ready on a prefix of them.
  thc_in_trk_merge #(
      .Width($bits(fab_msg_t)),
      .Lanes(ReqLanes)
  ) u_merge_req (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .first_i(first_q),
      .valid_i(req_valid),
      .data_i (req_head),
      .valid_o(b2d_req_valid_o),
      .data_o (b2d_req_o),
      .ready_i(b2d_req_ready_i),
      .pop_o  (req_pop)
  );

  thc_in_trk_merge #(
      .Width($bits(fab_msg_t)),
      .Lanes(SnpLanes)
  ) u_merge_snp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .first_i(first_q),
      .valid_i(snp_valid),
      .data_i (snp_head),
      .valid_o(b2d_snp_valid_o),
      .data_o (b2d_snp_o),
      .ready_i(b2d_snp_ready_i),
      .pop_o  (snp_pop)
  );

  thc_in_trk_merge #(
      .Width($bits(fab_msg_t)),
      .Lanes(RspLanes)
  ) u_merge_rsp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .first_i(first_q),
      .valid_i(rsp_valid),
      .data_i (rsp_head),
      .valid_o(b2d_rsp_valid_o),
      .data_o (b2d_rsp_o),
      .ready_i(b2d_rsp_ready_i),
      .pop_o  (rsp_pop)
  );

  thc_in_trk_merge #(
      .Width($bits(fab_dat_t)),
      .Lanes(DatLanes)
  ) u_merge_dat (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .first_i(first_q),
      .valid_i(dat_valid),
      .data_i (dat_head),
      .valid_o(b2d_dat_valid_o),
      .data_o (b2d_dat_o),
      .ready_i(b2d_dat_ready_i),
      .pop_o  (dat_pop)
  );

  // ===========================================================================
  // Status and errors
  // ===========================================================================

  thc_in_trk_count #(
      .Bits(InTrkEntries)
  ) u_old (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (old),
      .count_o(old_count_o)
  );

  assign old_open_o = old_count_o != '0;

  // errors leave through registers, one of a kind a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_dup_req_o    <= 1'b0;
      err_unknown_id_o <= 1'b0;
    end else begin
      err_dup_req_o    <= |err_dup;
      err_unknown_id_o <= |err_unknown;
    end
  end

  always_ff @(posedge clk_i) begin
    err_dup_info_o     <= err_dup[0] ? err_dup_info[0] : err_dup_info[1];
    err_unknown_info_o <= err_unknown[0] ? err_unknown_info[0] : err_unknown_info[1];
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `THC_ASSERT(in_trk_cleanup_ends_empty, $fell(cleanup_q) |-> empty == '1 && walking == '0, clk_i,
              rst_ni)
  `THC_ASSERT(in_trk_keep_one_write, !(keep_write[0] && keep_write[1]), clk_i, rst_ni)
  `THC_ASSERT(in_trk_keep_one_read, !(keep_read[0] && keep_read[1]), clk_i, rst_ni)
  `THC_ASSERT(in_trk_keep_one_release, !(keep_release[0] && keep_release[1]), clk_i, rst_ni)
  `THC_ASSERT_KNOWN(in_trk_valid_known, {
                    rsp_valid_i, dat_valid_i, pack_rsp_ready_i, pack_rdat_ready_i, b2d_req_ready_i,
                    b2d_snp_ready_i, b2d_rsp_ready_i, b2d_dat_ready_i, peer_lost_i}, clk_i, rst_ni)

endmodule
