// =============================================================================
// thc_txn.sv : transaction layer, die port to pack and unpack
// =============================================================================

`include "thc_assert.svh"

module thc_txn
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
  import thc_out_trk_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              ready_i,
    // die to bridge
    input  logic        [  ReqLanes-1:0]      d2b_req_valid_i,
    input  fab_msg_t    [  ReqLanes-1:0]      d2b_req_i,
    output logic        [      CrdW-1:0]      d2b_req_crd_o,
    input  logic        [  SnpLanes-1:0]      d2b_snp_valid_i,
    input  fab_msg_t    [  SnpLanes-1:0]      d2b_snp_i,
    output logic        [      CrdW-1:0]      d2b_snp_crd_o,
    input  logic        [  RspLanes-1:0]      d2b_rsp_valid_i,
    input  fab_msg_t    [  RspLanes-1:0]      d2b_rsp_i,
    output logic        [      CrdW-1:0]      d2b_rsp_crd_o,
    input  logic        [  DatLanes-1:0]      d2b_dat_valid_i,
    input  fab_dat_t    [  DatLanes-1:0]      d2b_dat_i,
    output logic        [      CrdW-1:0]      d2b_dat_crd_o,
    // bridge to die
    output logic        [  ReqLanes-1:0]      b2d_req_valid_o,
    output fab_msg_t    [  ReqLanes-1:0]      b2d_req_o,
    input  logic        [      CrdW-1:0]      b2d_req_crd_i,
    output logic        [  SnpLanes-1:0]      b2d_snp_valid_o,
    output fab_msg_t    [  SnpLanes-1:0]      b2d_snp_o,
    input  logic        [      CrdW-1:0]      b2d_snp_crd_i,
    output logic        [  RspLanes-1:0]      b2d_rsp_valid_o,
    output fab_msg_t    [  RspLanes-1:0]      b2d_rsp_o,
    input  logic        [      CrdW-1:0]      b2d_rsp_crd_i,
    output logic        [  DatLanes-1:0]      b2d_dat_valid_o,
    output fab_dat_t    [  DatLanes-1:0]      b2d_dat_o,
    input  logic        [      CrdW-1:0]      b2d_dat_crd_i,
    // planes
    input  logic        [ NumPlanes-1:0]      plane_up_i,
    output logic        [ NumPlanes-1:0]      tx_valid_o,
    output slots_t      [ NumPlanes-1:0]      tx_slots_o,
    input  logic        [ NumPlanes-1:0]      tx_ready_i,
    input  logic        [ NumPlanes-1:0]      dlv_valid_i,
    input  slots_t      [ NumPlanes-1:0]      dlv_slots_i,
    // route
    output line_addr_t  [  ReqLanes-1:0]      lookup_addr_o,
    input  logic        [  ReqLanes-1:0]      lookup_stream_i,
    input  logic        [  ReqLanes-1:0]      lookup_plane_i,
    input  logic        [NumStreams-1:0]      stream_plane_i,
    input  logic        [NumStreams-1:0]      stream_hold_i,
    input  epoch_t                            epoch_i,
    output logic                              old_open_o,
    input  logic        [ NumPlanes-1:0]      pdown_valid_i,
    input  pdown_body_t [ NumPlanes-1:0]      pdown_i,
    output logic        [ NumPlanes-1:0]      pdown_ready_o,
    output logic        [ NumPlanes-1:0]      pdown_rx_valid_o,
    output pdown_body_t [ NumPlanes-1:0]      pdown_rx_o,
    // peer state
    input  logic                              flush_i,
    input  logic                              peer_lost_i,
    input  logic                              reject_i,
    output logic                              cleanup_o,
    // registers
    input  logic        [          19:0]      cfg_snp_timeout_i,
    output logic        [ NumPlanes-1:0][1:0] snp_retry_count_o,
    output logic        [ NumPlanes-1:0][1:0] stale_count_o,
    output logic        [  OpenCntW-1:0]      out_old_count_o,
    output logic        [       InIdW:0]      in_old_count_o,
    output logic        [    IdCntW-1:0]      snp_old_count_o,
    // errors
    output logic                              err_pack_ovf_o,
    output err_info_t                         err_pack_ovf_info_o,
    output logic                              err_unpack_ovf_o,
    output err_info_t                         err_unpack_ovf_info_o,
    output logic                              err_unpack_opcode_o,
    output msg_type_e                         err_unpack_op_mtype_o,
    output logic                              err_unpack_clash_o,
    output msg_type_e                         err_clash_mtype_o,
    output logic                              err_dispatch_o,
    output logic        [           4:0]      err_dispatch_mtype_o,
    output logic        [           3:0]      err_fab_op_o,
    output logic        [           3:0][3:0] err_fab_opcode_o,
    output logic        [           3:0]      err_fab_d2b_ovf_o,
    output logic        [           3:0]      err_fab_d2b_stream_o,
    output logic        [           3:0]      err_fab_b2d_ovf_o,
    output logic                              err_out_unknown_o,
    output err_info_t                         err_out_unknown_info_o,
    output logic                              err_out_bad_o,
    output msg_type_e                         err_out_bad_mtype_o,
    output logic                              err_in_dup_o,
    output err_info_t                         err_in_dup_info_o,
    output logic                              err_in_unknown_o,
    output err_info_t                         err_in_unknown_info_o,
    output logic                              err_snp_stale_o,
    output err_info_t                         err_snp_stale_info_o,
    output logic                              err_snp_timeout_o,
    output err_info_t                         err_snp_timeout_info_o
);

  // ===========================================================================
  // Pack and unpack
  // ===========================================================================

  // tracker side of pack, per stream and class
  logic        [NumStreams-1:0][TxLanes-1:0] pack_req_valid;
  txn_msg_t    [NumStreams-1:0][TxLanes-1:0] pack_req;
  logic        [NumStreams-1:0]              pack_req_ready;
  logic        [NumStreams-1:0][TxLanes-1:0] pack_snp_valid;
  txn_msg_t    [NumStreams-1:0][TxLanes-1:0] pack_snp;
  logic        [NumStreams-1:0]              pack_snp_ready;
  logic        [NumStreams-1:0][TxLanes-1:0] pack_rsp_valid;
  txn_msg_t    [NumStreams-1:0][TxLanes-1:0] pack_rsp;
  logic        [NumStreams-1:0]              pack_rsp_ready;
  logic        [NumStreams-1:0][TxLanes-1:0] pack_rdat_valid;
  txn_dat_t    [NumStreams-1:0][TxLanes-1:0] pack_rdat;
  logic        [NumStreams-1:0]              pack_rdat_ready;
  logic        [NumStreams-1:0][TxLanes-1:0] pack_wdat_valid;
  txn_dat_t    [NumStreams-1:0][TxLanes-1:0] pack_wdat;
  logic        [NumStreams-1:0]              pack_wdat_ready;

  // tracker side of unpack
  logic        [NumStreams-1:0][RxLanes-1:0] unpack_req_valid;
  txn_msg_t    [NumStreams-1:0][RxLanes-1:0] unpack_req;
  logic        [NumStreams-1:0][RxLanes-1:0] unpack_req_ready;
  logic        [NumStreams-1:0][RxLanes-1:0] unpack_snp_valid;
  txn_msg_t    [NumStreams-1:0][RxLanes-1:0] unpack_snp;
  logic        [NumStreams-1:0][RxLanes-1:0] unpack_snp_ready;
  logic        [NumStreams-1:0][RxLanes-1:0] unpack_rsp_valid;
  txn_msg_t    [NumStreams-1:0][RxLanes-1:0] unpack_rsp;
  logic        [NumStreams-1:0][RxLanes-1:0] unpack_rsp_ready;
  logic        [NumStreams-1:0]              unpack_rdat_valid;
  txn_dat_t    [NumStreams-1:0]              unpack_rdat;
  logic        [NumStreams-1:0]              unpack_rdat_ready;
  logic        [NumStreams-1:0]              unpack_wdat_valid;
  txn_dat_t    [NumStreams-1:0]              unpack_wdat;
  logic        [NumStreams-1:0]              unpack_wdat_ready;

  // credit exchange between unpack and pack
  logic        [NumStreams-1:0]              crd_rx_valid;
  crd_rx_vec_t [NumStreams-1:0]              crd_rx;
  crd_free_t   [NumStreams-1:0]              crd_free;
  crd_free_t   [NumStreams-1:0]              crd_free_q;
  crd_vec_t    [NumStreams-1:0]              pack_credit;
  crd_vec_t    [NumStreams-1:0]              pack_pending;
  crd_vec_t    [NumStreams-1:0]              unpack_count;

  thc_pack u_pack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .req_valid_i   (pack_req_valid),
      .req_i         (pack_req),
      .req_ready_o   (pack_req_ready),
      .snp_valid_i   (pack_snp_valid),
      .snp_i         (pack_snp),
      .snp_ready_o   (pack_snp_ready),
      .rsp_valid_i   (pack_rsp_valid),
      .rsp_i         (pack_rsp),
      .rsp_ready_o   (pack_rsp_ready),
      .rdat_valid_i  (pack_rdat_valid),
      .rdat_i        (pack_rdat),
      .rdat_ready_o  (pack_rdat_ready),
      .wdat_valid_i  (pack_wdat_valid),
      .wdat_i        (pack_wdat),
      .wdat_ready_o  (pack_wdat_ready),
      .stream_plane_i(stream_plane_i),
      .stream_hold_i (stream_hold_i),
      .pdown_valid_i (pdown_valid_i),
      .pdown_i       (pdown_i),
      .pdown_ready_o (pdown_ready_o),
      .plane_up_i    (plane_up_i),
      .crd_rx_valid_i(crd_rx_valid),
      .crd_rx_i      (crd_rx),
      .crd_free_i    (crd_free_q),
      .tx_valid_o    (tx_valid_o),
      .tx_slots_o    (tx_slots_o),
      .tx_ready_i    (tx_ready_i),
      .credit_o      (pack_credit),
      .pending_o     (pack_pending),
      .err_crd_ovf_o (err_pack_ovf_o),
      .err_crd_info_o(err_pack_ovf_info_o)
  );

  thc_unpack u_unpack (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .dlv_valid_i      (dlv_valid_i),
      .dlv_slots_i      (dlv_slots_i),
      .req_valid_o      (unpack_req_valid),
      .req_o            (unpack_req),
      .req_ready_i      (unpack_req_ready),
      .snp_valid_o      (unpack_snp_valid),
      .snp_o            (unpack_snp),
      .snp_ready_i      (unpack_snp_ready),
      .rsp_valid_o      (unpack_rsp_valid),
      .rsp_o            (unpack_rsp),
      .rsp_ready_i      (unpack_rsp_ready),
      .rdat_valid_o     (unpack_rdat_valid),
      .rdat_o           (unpack_rdat),
      .rdat_ready_i     (unpack_rdat_ready),
      .wdat_valid_o     (unpack_wdat_valid),
      .wdat_o           (unpack_wdat),
      .wdat_ready_i     (unpack_wdat_ready),
      .crd_rx_valid_o   (crd_rx_valid),
      .crd_rx_o         (crd_rx),
      .crd_free_o       (crd_free),
      .pdown_valid_o    (pdown_rx_valid_o),
      .pdown_o          (pdown_rx_o),
      .count_o          (unpack_count),
      .err_crd_ovf_o    (err_unpack_ovf_o),
      .err_crd_info_o   (err_unpack_ovf_info_o),
      .err_bad_opcode_o (err_unpack_opcode_o),
      .err_bad_mtype_o  (err_unpack_op_mtype_o),
      .err_clash_o      (err_unpack_clash_o),
      .err_clash_mtype_o(err_clash_mtype_o)
  );

  // Freed receive entries reach pack's return counters a cycle later, to
  // keep the unpack queue pop off the path into pack's return arithmetic.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_free_q <= '0;
    end else begin
      crd_free_q <= crd_free;
    end
  end

  // ===========================================================================
  // Response merge and dispatch
  // ===========================================================================

  // producers and consumers: 0 out_trk, 1 in_trk, 2 snp_retry
  logic     [2:0][NumStreams-1:0][TxLanes-1:0] prod_rsp_valid;
  txn_msg_t [2:0][NumStreams-1:0][TxLanes-1:0] prod_rsp;
  logic     [2:0][NumStreams-1:0]              prod_rsp_ready;
  logic     [2:0][NumStreams-1:0][RxLanes-1:0] cons_rsp_valid;
  txn_msg_t [2:0][NumStreams-1:0][RxLanes-1:0] cons_rsp;
  logic     [2:0][NumStreams-1:0][RxLanes-1:0] cons_rsp_ready;
  logic     [1:0][NumStreams-1:0]              cons_rdat_valid;
  txn_dat_t [1:0][NumStreams-1:0]              cons_rdat;
  logic     [1:0][NumStreams-1:0]              cons_rdat_ready;

  thc_rsp_merge #(
      .Producers(3)
  ) u_rsp_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (prod_rsp_valid),
      .in_i       (prod_rsp),
      .in_ready_o (prod_rsp_ready),
      .out_valid_o(pack_rsp_valid),
      .out_o      (pack_rsp),
      .out_ready_i(pack_rsp_ready)
  );

  thc_rsp_dispatch u_rsp_dispatch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rsp_valid_i      (unpack_rsp_valid),
      .rsp_i            (unpack_rsp),
      .rsp_ready_o      (unpack_rsp_ready),
      .rdat_valid_i     (unpack_rdat_valid),
      .rdat_i           (unpack_rdat),
      .rdat_ready_o     (unpack_rdat_ready),
      .cons_rsp_valid_o (cons_rsp_valid),
      .cons_rsp_o       (cons_rsp),
      .cons_rsp_ready_i (cons_rsp_ready),
      .cons_rdat_valid_o(cons_rdat_valid),
      .cons_rdat_o      (cons_rdat),
      .cons_rdat_ready_i(cons_rdat_ready),
      .err_bad_o        (err_dispatch_o),
      .err_mtype_o      (err_dispatch_mtype_o)
  );

  // ===========================================================================
  // Die port
  // ===========================================================================

  logic     [ReqLanes-1:0]      out_req_valid;
  fab_msg_t [ReqLanes-1:0]      out_req;
  logic     [ReqLanes-1:0]      out_req_stream;
  logic     [ReqLanes-1:0]      out_req_ready;
  logic     [RspLanes-1:0]      out_ack_valid;
  fab_msg_t [RspLanes-1:0]      out_ack;
  logic     [RspLanes-1:0]      out_ack_ready;
  logic     [DatLanes-1:0]      out_wb_valid;
  fab_dat_t [DatLanes-1:0]      out_wb;
  logic     [DatLanes-1:0]      out_wb_ready;
  logic     [RspLanes-1:0]      in_rsp_valid;
  fab_msg_t [RspLanes-1:0]      in_rsp;
  logic     [RspLanes-1:0]      in_rsp_ready;
  logic     [DatLanes-1:0]      in_dat_valid;
  fab_dat_t [DatLanes-1:0]      in_dat;
  logic     [DatLanes-1:0]      in_dat_ready;
  logic     [SnpLanes-1:0]      snp_snp_valid;
  fab_msg_t [SnpLanes-1:0]      snp_snp;
  logic     [SnpLanes-1:0]      snp_snp_ready;
  logic     [RspLanes-1:0]      out_b2d_rsp_valid;
  fab_msg_t [RspLanes-1:0]      out_b2d_rsp;
  logic     [RspLanes-1:0]      out_b2d_rsp_ready;
  logic     [DatLanes-1:0]      out_b2d_dat_valid;
  fab_dat_t [DatLanes-1:0]      out_b2d_dat;
  logic     [DatLanes-1:0]      out_b2d_dat_ready;
  logic     [ReqLanes-1:0]      in_b2d_req_valid;
  fab_msg_t [ReqLanes-1:0]      in_b2d_req;
  logic     [ReqLanes-1:0]      in_b2d_req_ready;
  logic     [SnpLanes-1:0]      in_b2d_snp_valid;
  fab_msg_t [SnpLanes-1:0]      in_b2d_snp;
  logic     [SnpLanes-1:0]      in_b2d_snp_ready;
  logic     [RspLanes-1:0]      in_b2d_rsp_valid;
  fab_msg_t [RspLanes-1:0]      in_b2d_rsp;
  logic     [RspLanes-1:0]      in_b2d_rsp_ready;
  logic     [DatLanes-1:0]      in_b2d_dat_valid;
  fab_dat_t [DatLanes-1:0]      in_b2d_dat;
  logic     [DatLanes-1:0]      in_b2d_dat_ready;
  logic     [RspLanes-1:0]      snp_b2d_rsp_valid;
  fab_msg_t [RspLanes-1:0]      snp_b2d_rsp;
  logic     [RspLanes-1:0]      snp_b2d_rsp_ready;
  logic     [DatLanes-1:0]      snp_b2d_dat_valid;
  fab_dat_t [DatLanes-1:0]      snp_b2d_dat;
  logic     [DatLanes-1:0]      snp_b2d_dat_ready;
  logic     [         3:0][7:0] b2d_credit;

  thc_fab_port u_fab_port (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .ready_i                  (ready_i),
      .d2b_req_valid_i          (d2b_req_valid_i),
      .d2b_req_i                (d2b_req_i),
      .d2b_req_crd_o            (d2b_req_crd_o),
      .d2b_snp_valid_i          (d2b_snp_valid_i),
      .d2b_snp_i                (d2b_snp_i),
      .d2b_snp_crd_o            (d2b_snp_crd_o),
      .d2b_rsp_valid_i          (d2b_rsp_valid_i),
      .d2b_rsp_i                (d2b_rsp_i),
      .d2b_rsp_crd_o            (d2b_rsp_crd_o),
      .d2b_dat_valid_i          (d2b_dat_valid_i),
      .d2b_dat_i                (d2b_dat_i),
      .d2b_dat_crd_o            (d2b_dat_crd_o),
      .b2d_req_valid_o          (b2d_req_valid_o),
      .b2d_req_o                (b2d_req_o),
      .b2d_req_crd_i            (b2d_req_crd_i),
      .b2d_snp_valid_o          (b2d_snp_valid_o),
      .b2d_snp_o                (b2d_snp_o),
      .b2d_snp_crd_i            (b2d_snp_crd_i),
      .b2d_rsp_valid_o          (b2d_rsp_valid_o),
      .b2d_rsp_o                (b2d_rsp_o),
      .b2d_rsp_crd_i            (b2d_rsp_crd_i),
      .b2d_dat_valid_o          (b2d_dat_valid_o),
      .b2d_dat_o                (b2d_dat_o),
      .b2d_dat_crd_i            (b2d_dat_crd_i),
      .out_trk_req_valid_o      (out_req_valid),
      .out_trk_req_o            (out_req),
      .out_trk_req_stream_o     (out_req_stream),
      .out_trk_req_ready_i      (out_req_ready),
      .out_trk_ack_valid_o      (out_ack_valid),
      .out_trk_ack_o            (out_ack),
      .out_trk_ack_ready_i      (out_ack_ready),
      .out_trk_wb_valid_o       (out_wb_valid),
      .out_trk_wb_o             (out_wb),
      .out_trk_wb_ready_i       (out_wb_ready),
      .in_trk_rsp_valid_o       (in_rsp_valid),
      .in_trk_rsp_o             (in_rsp),
      .in_trk_rsp_ready_i       (in_rsp_ready),
      .in_trk_dat_valid_o       (in_dat_valid),
      .in_trk_dat_o             (in_dat),
      .in_trk_dat_ready_i       (in_dat_ready),
      .snp_retry_snp_valid_o    (snp_snp_valid),
      .snp_retry_snp_o          (snp_snp),
      .snp_retry_snp_ready_i    (snp_snp_ready),
      .out_trk_b2d_rsp_valid_i  (out_b2d_rsp_valid),
      .out_trk_b2d_rsp_i        (out_b2d_rsp),
      .out_trk_b2d_rsp_ready_o  (out_b2d_rsp_ready),
      .out_trk_b2d_dat_valid_i  (out_b2d_dat_valid),
      .out_trk_b2d_dat_i        (out_b2d_dat),
      .out_trk_b2d_dat_ready_o  (out_b2d_dat_ready),
      .in_trk_b2d_req_valid_i   (in_b2d_req_valid),
      .in_trk_b2d_req_i         (in_b2d_req),
      .in_trk_b2d_req_ready_o   (in_b2d_req_ready),
      .in_trk_b2d_snp_valid_i   (in_b2d_snp_valid),
      .in_trk_b2d_snp_i         (in_b2d_snp),
      .in_trk_b2d_snp_ready_o   (in_b2d_snp_ready),
      .in_trk_b2d_rsp_valid_i   (in_b2d_rsp_valid),
      .in_trk_b2d_rsp_i         (in_b2d_rsp),
      .in_trk_b2d_rsp_ready_o   (in_b2d_rsp_ready),
      .in_trk_b2d_dat_valid_i   (in_b2d_dat_valid),
      .in_trk_b2d_dat_i         (in_b2d_dat),
      .in_trk_b2d_dat_ready_o   (in_b2d_dat_ready),
      .snp_retry_b2d_rsp_valid_i(snp_b2d_rsp_valid),
      .snp_retry_b2d_rsp_i      (snp_b2d_rsp),
      .snp_retry_b2d_rsp_ready_o(snp_b2d_rsp_ready),
      .snp_retry_b2d_dat_valid_i(snp_b2d_dat_valid),
      .snp_retry_b2d_dat_i      (snp_b2d_dat),
      .snp_retry_b2d_dat_ready_o(snp_b2d_dat_ready),
      .b2d_credit_o             (b2d_credit),
      .err_bad_op_o             (err_fab_op_o),
      .err_op_o                 (err_fab_opcode_o),
      .err_d2b_ovf_o            (err_fab_d2b_ovf_o),
      .err_d2b_stream_o         (err_fab_d2b_stream_o),
      .err_b2d_ovf_o            (err_fab_b2d_ovf_o)
  );

  // ===========================================================================
  // Trackers
  // ===========================================================================

  logic                     out_cleanup;
  logic                     out_old_open;
  logic      [OpenCntW-1:0] out_open_count;
  err_info_t                out_unknown_info;
  err_info_t                in_dup_info;
  err_info_t                in_unknown_info;

  thc_out_trk u_out_trk (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (out_req_valid),
      .req_i              (out_req),
      .req_stream_i       (out_req_stream),
      .req_ready_o        (out_req_ready),
      .ack_valid_i        (out_ack_valid),
      .ack_i              (out_ack),
      .ack_ready_o        (out_ack_ready),
      .wb_valid_i         (out_wb_valid),
      .wb_i               (out_wb),
      .wb_ready_o         (out_wb_ready),
      .b2d_rsp_valid_o    (out_b2d_rsp_valid),
      .b2d_rsp_o          (out_b2d_rsp),
      .b2d_rsp_ready_i    (out_b2d_rsp_ready),
      .b2d_dat_valid_o    (out_b2d_dat_valid),
      .b2d_dat_o          (out_b2d_dat),
      .b2d_dat_ready_i    (out_b2d_dat_ready),
      .pack_req_valid_o   (pack_req_valid),
      .pack_req_o         (pack_req),
      .pack_req_ready_i   (pack_req_ready),
      .pack_rsp_valid_o   (prod_rsp_valid[0]),
      .pack_rsp_o         (prod_rsp[0]),
      .pack_rsp_ready_i   (prod_rsp_ready[0]),
      .pack_wdat_valid_o  (pack_wdat_valid),
      .pack_wdat_o        (pack_wdat),
      .pack_wdat_ready_i  (pack_wdat_ready),
      .unpack_rsp_valid_i (cons_rsp_valid[0]),
      .unpack_rsp_i       (cons_rsp[0]),
      .unpack_rsp_ready_o (cons_rsp_ready[0]),
      .unpack_rdat_valid_i(cons_rdat_valid[0]),
      .unpack_rdat_i      (cons_rdat[0]),
      .unpack_rdat_ready_o(cons_rdat_ready[0]),
      .lookup_addr_o      (lookup_addr_o),
      .lookup_stream_i    (lookup_stream_i),
      .lookup_plane_i     (lookup_plane_i),
      .epoch_i            (epoch_i),
      .old_open_o         (out_old_open),
      .old_count_o        (out_old_count_o),
      .open_count_o       (out_open_count),
      .peer_lost_i        (peer_lost_i),
      .reject_i           (reject_i),
      .cleanup_o          (out_cleanup),
      .err_unknown_id_o   (err_out_unknown_o),
      .err_unknown_info_o (out_unknown_info),
      .err_bad_msg_o      (err_out_bad_o),
      .err_bad_mtype_o    (err_out_bad_mtype_o)
  );

  logic                                 in_cleanup;
  logic                                 in_old_open;

  // retained lines between in_trk and snp_retry
  logic       [NumBanks-1:0]            keep_avail;
  logic       [NumBanks-1:0][KeepW-1:0] keep_line;
  logic       [NumBanks-1:0]            keep_take;
  logic                                 keep_write;
  logic       [   KeepW-1:0]            keep_write_line;
  keep_line_t                           keep_write_data;
  logic                                 keep_read;
  logic       [   KeepW-1:0]            keep_read_line;
  keep_line_t                           keep_read_data;
  logic                                 keep_release;
  logic       [   KeepW-1:0]            keep_release_line;
  logic                                 keep_flush;
  logic                                 keep_empty;

  thc_in_trk u_in_trk (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .epoch_i            (epoch_i),
      .peer_lost_i        (peer_lost_i),
      .cleanup_o          (in_cleanup),
      .old_open_o         (in_old_open),
      .old_count_o        (in_old_count_o),
      .unpack_req_valid_i (unpack_req_valid),
      .unpack_req_i       (unpack_req),
      .unpack_req_ready_o (unpack_req_ready),
      .unpack_snp_valid_i (unpack_snp_valid),
      .unpack_snp_i       (unpack_snp),
      .unpack_snp_ready_o (unpack_snp_ready),
      .unpack_rsp_valid_i (cons_rsp_valid[1]),
      .unpack_rsp_i       (cons_rsp[1]),
      .unpack_rsp_ready_o (cons_rsp_ready[1]),
      .unpack_wdat_valid_i(unpack_wdat_valid),
      .unpack_wdat_i      (unpack_wdat),
      .unpack_wdat_ready_o(unpack_wdat_ready),
      .pack_rsp_valid_o   (prod_rsp_valid[1]),
      .pack_rsp_o         (prod_rsp[1]),
      .pack_rsp_ready_i   (prod_rsp_ready[1]),
      .pack_rdat_valid_o  (pack_rdat_valid),
      .pack_rdat_o        (pack_rdat),
      .pack_rdat_ready_i  (pack_rdat_ready),
      .rsp_valid_i        (in_rsp_valid),
      .rsp_i              (in_rsp),
      .rsp_ready_o        (in_rsp_ready),
      .dat_valid_i        (in_dat_valid),
      .dat_i              (in_dat),
      .dat_ready_o        (in_dat_ready),
      .b2d_req_valid_o    (in_b2d_req_valid),
      .b2d_req_o          (in_b2d_req),
      .b2d_req_ready_i    (in_b2d_req_ready),
      .b2d_snp_valid_o    (in_b2d_snp_valid),
      .b2d_snp_o          (in_b2d_snp),
      .b2d_snp_ready_i    (in_b2d_snp_ready),
      .b2d_rsp_valid_o    (in_b2d_rsp_valid),
      .b2d_rsp_o          (in_b2d_rsp),
      .b2d_rsp_ready_i    (in_b2d_rsp_ready),
      .b2d_dat_valid_o    (in_b2d_dat_valid),
      .b2d_dat_o          (in_b2d_dat),
      .b2d_dat_ready_i    (in_b2d_dat_ready),
      .keep_avail_i       (keep_avail),
      .keep_line_i        (keep_line),
      .keep_take_o        (keep_take),
      .keep_write_o       (keep_write),
      .keep_write_line_o  (keep_write_line),
      .keep_write_data_o  (keep_write_data),
      .keep_read_o        (keep_read),
      .keep_read_line_o   (keep_read_line),
      .keep_read_data_i   (keep_read_data),
      .keep_release_o     (keep_release),
      .keep_release_line_o(keep_release_line),
      .keep_flush_o       (keep_flush),
      .err_dup_req_o      (err_in_dup_o),
      .err_dup_info_o     (in_dup_info),
      .err_unknown_id_o   (err_in_unknown_o),
      .err_unknown_info_o (in_unknown_info)
  );

  // A link message is logged with the plane that its stream rides.
  always_comb begin
    err_in_dup_info_o = in_dup_info;
    err_in_dup_info_o.plane = stream_plane_i[in_dup_info.stream];
    err_in_unknown_info_o = in_unknown_info;
    err_in_unknown_info_o.plane = !in_unknown_info.ctx[31] && stream_plane_i[in_unknown_info.stream];
    err_out_unknown_info_o = out_unknown_info;
    err_out_unknown_info_o.plane = !out_unknown_info.ctx[31] &&
        stream_plane_i[out_unknown_info.stream];
  end

  logic snp_cleanup;
  logic snp_old_open;
  logic snp_empty;

  thc_snp_retry u_snp_retry (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .epoch_i            (epoch_i),
      .stream_plane_i     (stream_plane_i),
      .cfg_timeout_i      (cfg_snp_timeout_i),
      .peer_lost_i        (peer_lost_i),
      .reject_i           (reject_i),
      .cleanup_o          (snp_cleanup),
      .old_open_o         (snp_old_open),
      .old_count_o        (snp_old_count_o),
      .empty_o            (snp_empty),
      .snp_valid_i        (snp_snp_valid),
      .snp_i              (snp_snp),
      .snp_ready_o        (snp_snp_ready),
      .b2d_rsp_valid_o    (snp_b2d_rsp_valid),
      .b2d_rsp_o          (snp_b2d_rsp),
      .b2d_rsp_ready_i    (snp_b2d_rsp_ready),
      .b2d_dat_valid_o    (snp_b2d_dat_valid),
      .b2d_dat_o          (snp_b2d_dat),
      .b2d_dat_ready_i    (snp_b2d_dat_ready),
      .pack_snp_valid_o   (pack_snp_valid),
      .pack_snp_o         (pack_snp),
      .pack_snp_ready_i   (pack_snp_ready),
      .pack_rsp_valid_o   (prod_rsp_valid[2]),
      .pack_rsp_o         (prod_rsp[2]),
      .pack_rsp_ready_i   (prod_rsp_ready[2]),
      .unpack_rsp_valid_i (cons_rsp_valid[2]),
      .unpack_rsp_i       (cons_rsp[2]),
      .unpack_rsp_ready_o (cons_rsp_ready[2]),
      .unpack_rdat_valid_i(cons_rdat_valid[1]),
      .unpack_rdat_i      (cons_rdat[1]),
      .unpack_rdat_ready_o(cons_rdat_ready[1]),
      .keep_avail_o       (keep_avail),
      .keep_line_o        (keep_line),
      .keep_take_i        (keep_take),
      .keep_write_i       (keep_write),
      .keep_write_line_i  (keep_write_line),
      .keep_write_data_i  (keep_write_data),
      .keep_read_i        (keep_read),
      .keep_read_line_i   (keep_read_line),
      .keep_read_data_o   (keep_read_data),
      .keep_release_i     (keep_release),
      .keep_release_line_i(keep_release_line),
      .keep_flush_i       (keep_flush),
      .keep_empty_o       (keep_empty),
      .retry_count_o      (snp_retry_count_o),
      .stale_count_o      (stale_count_o),
      .err_stale_o        (err_snp_stale_o),
      .err_stale_info_o   (err_snp_stale_info_o),
      .err_timeout_o      (err_snp_timeout_o),
      .err_timeout_info_o (err_snp_timeout_info_o)
  );

  assign cleanup_o  = out_cleanup || in_cleanup || snp_cleanup;
  assign old_open_o = out_old_open || in_old_open || snp_old_open;

  // ===========================================================================
  // Unused status
  // ===========================================================================

  logic unused;
  assign unused = ^{pack_credit, pack_pending, unpack_count, b2d_credit, out_open_count, snp_empty,
                    keep_empty};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT_KNOWN(txn_tx_valid_known, tx_valid_o, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(txn_pdown_ready_known, pdown_ready_o, clk_i, rst_ni)

endmodule
