// =============================================================================
// thc_unpack.sv : slot demux, receive queues and credit return
// =============================================================================

`include "thc_assert.svh"

module thc_unpack
  import thc_pkg::*;
  import thc_txn_pkg::*;
#(
    parameter crd_vec_t CrdSize = CrdMax  // receive queue sizes
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      flush_i,
    // link retry
    input  logic        [ NumPlanes-1:0]              dlv_valid_i,
    input  slots_t      [ NumPlanes-1:0]              dlv_slots_i,
    // trackers
    output logic        [NumStreams-1:0][RxLanes-1:0] req_valid_o,
    output txn_msg_t    [NumStreams-1:0][RxLanes-1:0] req_o,
    input  logic        [NumStreams-1:0][RxLanes-1:0] req_ready_i,
    output logic        [NumStreams-1:0][RxLanes-1:0] snp_valid_o,
    output txn_msg_t    [NumStreams-1:0][RxLanes-1:0] snp_o,
    input  logic        [NumStreams-1:0][RxLanes-1:0] snp_ready_i,
    output logic        [NumStreams-1:0][RxLanes-1:0] rsp_valid_o,
    output txn_msg_t    [NumStreams-1:0][RxLanes-1:0] rsp_o,
    input  logic        [NumStreams-1:0][RxLanes-1:0] rsp_ready_i,
    output logic        [NumStreams-1:0]              rdat_valid_o,
    output txn_dat_t    [NumStreams-1:0]              rdat_o,
    input  logic        [NumStreams-1:0]              rdat_ready_i,
    output logic        [NumStreams-1:0]              wdat_valid_o,
    output txn_dat_t    [NumStreams-1:0]              wdat_o,
    input  logic        [NumStreams-1:0]              wdat_ready_i,
    // pack
    output logic        [NumStreams-1:0]              crd_rx_valid_o,
    output crd_rx_vec_t [NumStreams-1:0]              crd_rx_o,
    output crd_free_t   [NumStreams-1:0]              crd_free_o,
    // route
    output logic        [ NumPlanes-1:0]              pdown_valid_o,
    output pdown_body_t [ NumPlanes-1:0]              pdown_o,
    // status
    output crd_vec_t    [NumStreams-1:0]              count_o,
    output logic                                      err_crd_ovf_o,
    output err_info_t                                 err_crd_info_o,
    output logic                                      err_bad_opcode_o,
    output msg_type_e                                 err_bad_mtype_o,
    output logic                                      err_clash_o,
    output msg_type_e                                 err_clash_mtype_o
);

  logic        [ NumPlanes-1:0][NumStreams-1:0] part_valid;
  rx_part_t    [ NumPlanes-1:0][NumStreams-1:0] part;
  logic        [ NumPlanes-1:0][NumStreams-1:0] crd_valid;
  crd_rx_vec_t [ NumPlanes-1:0][NumStreams-1:0] crd;
  logic        [ NumPlanes-1:0]                 plane_bad;
  msg_type_e   [ NumPlanes-1:0]                 plane_bad_mtype;
  logic        [NumStreams-1:0]                 stream_ovf;
  logic        [NumStreams-1:0][           3:0] stream_ovf_ctx;
  logic        [NumStreams-1:0]                 stream_clash;
  msg_type_e   [NumStreams-1:0]                 stream_clash_mtype;
  err_info_t                                    crd_info;
  msg_type_e                                    clash_mtype;

  // ===========================================================================
  // Plane demux
  // ===========================================================================

  for (genvar plane = 0; plane < NumPlanes; plane++) begin : g_plane
    thc_unpack_flit u_flit (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .flush_i      (flush_i),
        .dlv_valid_i  (dlv_valid_i[plane]),
        .dlv_slots_i  (dlv_slots_i[plane]),
        .part_valid_o (part_valid[plane]),
        .part_o       (part[plane]),
        .crd_valid_o  (crd_valid[plane]),
        .crd_o        (crd[plane]),
        .pdown_valid_o(pdown_valid_o[plane]),
        .pdown_o      (pdown_o[plane]),
        .err_bad_o    (plane_bad[plane]),
        .err_mtype_o  (plane_bad_mtype[plane])
    );
  end

  // ===========================================================================
  // Streams
  // ===========================================================================

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_stream
    logic     [NumHdrQc-1:0][RxLanes-1:0] hdr_valid;
    txn_msg_t [NumHdrQc-1:0][RxLanes-1:0] hdr_msg;
    logic     [NumHdrQc-1:0][RxLanes-1:0] hdr_ready;
    logic     [         1:0]              dat_valid;
    txn_dat_t [         1:0]              dat_msg;
    logic     [         1:0]              dat_ready;

    thc_unpack_stream #(
        .CrdSize(CrdSize)
    ) u_stream (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .flush_i          (flush_i),
        .part_valid_i     ({part_valid[1][stream], part_valid[0][stream]}),
        .part_i           ({part[1][stream], part[0][stream]}),
        .hdr_valid_o      (hdr_valid),
        .hdr_o            (hdr_msg),
        .hdr_ready_i      (hdr_ready),
        .dat_valid_o      (dat_valid),
        .dat_o            (dat_msg),
        .dat_ready_i      (dat_ready),
        .crd_free_o       (crd_free_o[stream]),
        .count_o          (count_o[stream]),
        .err_ovf_o        (stream_ovf[stream]),
        .err_ovf_ctx_o    (stream_ovf_ctx[stream]),
        .err_clash_o      (stream_clash[stream]),
        .err_clash_mtype_o(stream_clash_mtype[stream])
    );

    assign req_valid_o[stream]  = hdr_valid[QcReq];
    assign snp_valid_o[stream]  = hdr_valid[QcSnp];
    assign rsp_valid_o[stream]  = hdr_valid[QcRsp];
    assign req_o[stream]        = hdr_msg[QcReq];
    assign snp_o[stream]        = hdr_msg[QcSnp];
    assign rsp_o[stream]        = hdr_msg[QcRsp];
    assign hdr_ready[QcReq]     = req_ready_i[stream];
    assign hdr_ready[QcSnp]     = snp_ready_i[stream];
    assign hdr_ready[QcRsp]     = rsp_ready_i[stream];
    assign rdat_valid_o[stream] = dat_valid[0];
    assign wdat_valid_o[stream] = dat_valid[1];
    assign rdat_o[stream]       = dat_msg[0];
    assign wdat_o[stream]       = dat_msg[1];
    assign dat_ready[0]         = rdat_ready_i[stream];
    assign dat_ready[1]         = wdat_ready_i[stream];

    // credits returned by the peer, on either plane
    always_comb begin
      crd_rx_valid_o[stream] = crd_valid[0][stream] || crd_valid[1][stream];
      for (int unsigned qc = 0; qc < NumQc; qc++) begin
        crd_rx_o[stream][qc] = (crd_valid[0][stream] ? crd[0][stream][qc] : '0) +
            (crd_valid[1][stream] ? crd[1][stream][qc] : '0);
      end
    end
  end

  // ===========================================================================
  // Errors
  // ===========================================================================

  // context of the lowest stream in error
  always_comb begin
    crd_info    = '0;
    clash_mtype = MSG_NONE;
    for (int stream = NumStreams - 1; stream >= 0; stream--) begin
      if (stream_ovf[stream]) begin
        crd_info.stream   = 1'(stream);
        crd_info.ctx[3:0] = stream_ovf_ctx[stream];
      end
      if (stream_clash[stream]) begin
        clash_mtype = stream_clash_mtype[stream];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_crd_ovf_o     <= 1'b0;
      err_crd_info_o    <= '0;
      err_clash_o       <= 1'b0;
      err_clash_mtype_o <= MSG_NONE;
    end else begin
      err_crd_ovf_o     <= (stream_ovf != '0);
      err_crd_info_o    <= crd_info;
      err_clash_o       <= (stream_clash != '0);
      err_clash_mtype_o <= clash_mtype;
    end
  end

  assign err_bad_opcode_o = (plane_bad != '0);
  assign err_bad_mtype_o  = plane_bad[0] ? plane_bad_mtype[0] : plane_bad_mtype[1];

  `THC_ASSERT_KNOWN(unpack_err_known, {err_crd_ovf_o, err_bad_opcode_o, err_clash_o}, clk_i, rst_ni)

endmodule
