// =============================================================================
// thc_pack.sv : transmit queues, credits and flit builders
// =============================================================================

`include "thc_assert.svh"

module thc_pack
  import thc_pkg::*;
  import thc_txn_pkg::*;
#(
    parameter crd_vec_t    CrdSize  = CrdMax,     // the peer's receive queue sizes
    parameter int unsigned DatDepth = TxDatDepth  // transmit data queues
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      flush_i,
    // trackers
    input  logic        [NumStreams-1:0][TxLanes-1:0] req_valid_i,
    input  txn_msg_t    [NumStreams-1:0][TxLanes-1:0] req_i,
    output logic        [NumStreams-1:0]              req_ready_o,
    input  logic        [NumStreams-1:0][TxLanes-1:0] snp_valid_i,
    input  txn_msg_t    [NumStreams-1:0][TxLanes-1:0] snp_i,
    output logic        [NumStreams-1:0]              snp_ready_o,
    input  logic        [NumStreams-1:0][TxLanes-1:0] rsp_valid_i,
    input  txn_msg_t    [NumStreams-1:0][TxLanes-1:0] rsp_i,
    output logic        [NumStreams-1:0]              rsp_ready_o,
    input  logic        [NumStreams-1:0][TxLanes-1:0] rdat_valid_i,
    input  txn_dat_t    [NumStreams-1:0][TxLanes-1:0] rdat_i,
    output logic        [NumStreams-1:0]              rdat_ready_o,
    input  logic        [NumStreams-1:0][TxLanes-1:0] wdat_valid_i,
    input  txn_dat_t    [NumStreams-1:0][TxLanes-1:0] wdat_i,
    output logic        [NumStreams-1:0]              wdat_ready_o,
    // route
    input  logic        [NumStreams-1:0]              stream_plane_i,
    input  logic        [NumStreams-1:0]              stream_hold_i,
    input  logic        [ NumPlanes-1:0]              pdown_valid_i,
    input  pdown_body_t [ NumPlanes-1:0]              pdown_i,
    output logic        [ NumPlanes-1:0]              pdown_ready_o,
    input  logic        [ NumPlanes-1:0]              plane_up_i = '1,
    // unpack
    input  logic        [NumStreams-1:0]              crd_rx_valid_i,
    input  crd_rx_vec_t [NumStreams-1:0]              crd_rx_i,
    input  crd_free_t   [NumStreams-1:0]              crd_free_i,
    // link retry
    output logic        [ NumPlanes-1:0]              tx_valid_o,
    output slots_t      [ NumPlanes-1:0]              tx_slots_o,
    input  logic        [ NumPlanes-1:0]              tx_ready_i,
    // status
    output crd_vec_t    [NumStreams-1:0]              credit_o,
    output crd_vec_t    [NumStreams-1:0]              pending_o,
    output logic                                      err_crd_ovf_o,
    output err_info_t                                 err_crd_info_o
);

  txn_msg_t     [NumStreams-1:0][  NumHdrQc-1:0][HdrWindow-1:0]      hdr_head;
  logic         [NumStreams-1:0][  NumHdrQc-1:0][HdrWindow-1:0]      hdr_avail;
  logic         [NumStreams-1:0][  NumHdrQc-1:0][          2:0]      hdr_pop;
  txn_dat_t     [NumStreams-1:0][           1:0]                     dat_head;
  logic         [NumStreams-1:0][           1:0]                     dat_avail;
  logic         [NumStreams-1:0][           1:0]                     dat_pop;
  credit_body_t [NumStreams-1:0]                                     crd_body;
  logic         [NumStreams-1:0]                                     crd_pend;
  logic         [NumStreams-1:0]                                     crd_urgent;
  logic         [NumStreams-1:0]                                     crd_take;
  logic         [NumStreams-1:0]                                     stream_ovf;
  logic         [NumStreams-1:0][           3:0]                     stream_ovf_ctx;

  logic         [ NumPlanes-1:0][NumStreams-1:0]                     stream_en;
  logic         [ NumPlanes-1:0][NumStreams-1:0][ NumHdrQc-1:0][2:0] plane_hdr_pop;
  logic         [ NumPlanes-1:0][NumStreams-1:0][          1:0]      plane_dat_pop;
  logic         [ NumPlanes-1:0][NumStreams-1:0]                     plane_crd_take;

  logic         [NumStreams-1:0]                                     plane_q;
  logic         [NumStreams-1:0]                                     hold_q;
  logic         [ NumPlanes-1:0]                                     pdown_held_q;
  pdown_body_t  [ NumPlanes-1:0]                                     pdown_body_q;
  logic         [ NumPlanes-1:0]                                     pdown_taken;

  // ===========================================================================
  // Stream-to-plane map
  // ===========================================================================

  // The map from route is registered here, so a change applies one cycle
  // later and the builders see no path from the route outputs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plane_q <= 2'b10;
      hold_q  <= '1;
    end else begin
      plane_q <= stream_plane_i;
      hold_q  <= stream_hold_i;
    end
  end

  // ===========================================================================
  // Plane-down reports
  // ===========================================================================

  // One report per plane is held here until its builder sends it. A held
  // report is dropped when its carrier goes down or the plane it names comes
  // back, because the peer would take a retrained plane down on it.
  logic [NumPlanes-1:0] up_q;
  logic [NumPlanes-1:0] pdown_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= '0;
    end else begin
      up_q <= plane_up_i;
    end
  end

  for (genvar plane = 0; plane < NumPlanes; plane++) begin : g_stale
    assign pdown_stale[plane] = !plane_up_i[plane] || (plane_up_i[1-plane] && !up_q[1-plane]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pdown_held_q <= '0;
    end else if (flush_i) begin
      pdown_held_q <= '0;
    end else begin
      for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
        if (pdown_taken[plane] || pdown_stale[plane]) begin
          pdown_held_q[plane] <= 1'b0;
        end else if (pdown_valid_i[plane]) begin
          pdown_held_q[plane] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
      if (pdown_valid_i[plane] && pdown_ready_o[plane]) begin
        pdown_body_q[plane] <= pdown_i[plane];
      end
    end
  end

  assign pdown_ready_o = ~pdown_held_q;

  // ===========================================================================
  // Streams
  // ===========================================================================

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_stream
    logic [NumHdrQc-1:0][TxLanes-1:0] hdr_valid;
    txn_msg_t [NumHdrQc-1:0][TxLanes-1:0] hdr_msg;
    logic [NumHdrQc-1:0] hdr_ready;
    logic [1:0][TxLanes-1:0] dat_valid;
    txn_dat_t [1:0][TxLanes-1:0] dat_msg;
    logic [1:0] dat_ready;

    assign hdr_valid[QcReq]     = req_valid_i[stream];
    assign hdr_valid[QcSnp]     = snp_valid_i[stream];
    assign hdr_valid[QcRsp]     = rsp_valid_i[stream];
    assign hdr_msg[QcReq]       = req_i[stream];
    assign hdr_msg[QcSnp]       = snp_i[stream];
    assign hdr_msg[QcRsp]       = rsp_i[stream];
    assign dat_valid[0]         = rdat_valid_i[stream];
    assign dat_valid[1]         = wdat_valid_i[stream];
    assign dat_msg[0]           = rdat_i[stream];
    assign dat_msg[1]           = wdat_i[stream];

    assign req_ready_o[stream]  = hdr_ready[QcReq];
    assign snp_ready_o[stream]  = hdr_ready[QcSnp];
    assign rsp_ready_o[stream]  = hdr_ready[QcRsp];
    assign rdat_ready_o[stream] = dat_ready[0];
    assign wdat_ready_o[stream] = dat_ready[1];

    // only the builder of the stream's plane pops it
    assign hdr_pop[stream]      = plane_hdr_pop[plane_q[stream]][stream];
    assign dat_pop[stream]      = plane_dat_pop[plane_q[stream]][stream];
    assign crd_take[stream]     = plane_crd_take[plane_q[stream]][stream];

    thc_pack_stream #(
        .CrdSize (CrdSize),
        .DatDepth(DatDepth)
    ) u_stream (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .flush_i       (flush_i),
        .hdr_valid_i   (hdr_valid),
        .hdr_i         (hdr_msg),
        .hdr_ready_o   (hdr_ready),
        .dat_valid_i   (dat_valid),
        .dat_i         (dat_msg),
        .dat_ready_o   (dat_ready),
        .hdr_head_o    (hdr_head[stream]),
        .hdr_avail_o   (hdr_avail[stream]),
        .hdr_pop_i     (hdr_pop[stream]),
        .dat_head_o    (dat_head[stream]),
        .dat_avail_o   (dat_avail[stream]),
        .dat_pop_i     (dat_pop[stream]),
        .crd_body_o    (crd_body[stream]),
        .crd_pend_o    (crd_pend[stream]),
        .crd_urgent_o  (crd_urgent[stream]),
        .crd_take_i    (crd_take[stream]),
        .crd_rx_valid_i(crd_rx_valid_i[stream]),
        .crd_rx_i      (crd_rx_i[stream]),
        .crd_free_i    (crd_free_i[stream]),
        .credit_o      (credit_o[stream]),
        .pending_o     (pending_o[stream]),
        .err_crd_ovf_o (stream_ovf[stream]),
        .err_crd_ctx_o (stream_ovf_ctx[stream])
    );
  end

  assign err_crd_ovf_o = (stream_ovf != '0);

  // Every pack overflow is a credit return past the peer's queue size.
  always_comb begin
    err_crd_info_o = '0;
    err_crd_info_o.ctx[30] = 1'b1;
    for (int stream = NumStreams - 1; stream >= 0; stream--) begin
      if (stream_ovf[stream]) begin
        err_crd_info_o.stream   = 1'(stream);
        err_crd_info_o.ctx[3:0] = stream_ovf_ctx[stream];
      end
    end
  end

  // ===========================================================================
  // Flit builders
  // ===========================================================================

  for (genvar plane = 0; plane < NumPlanes; plane++) begin : g_plane
    // Credit returns wait out a hold like messages do. A return built for a
    // plane that is down would stay in its flit register and never reach the
    // peer.
    for (genvar stream = 0; stream < NumStreams; stream++) begin : g_en
      assign stream_en[plane][stream] = (plane_q[stream] == 1'(plane)) && !hold_q[stream];
    end

    thc_pack_flit u_flit (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .flush_i      (flush_i),
        .stream_en_i  (stream_en[plane]),
        .hdr_head_i   (hdr_head),
        .hdr_avail_i  (hdr_avail),
        .hdr_pop_o    (plane_hdr_pop[plane]),
        .dat_head_i   (dat_head),
        .dat_avail_i  (dat_avail),
        .dat_pop_o    (plane_dat_pop[plane]),
        .crd_body_i   (crd_body),
        .crd_pend_i   (crd_pend),
        .crd_urgent_i (crd_urgent),
        .crd_take_o   (plane_crd_take[plane]),
        .pdown_valid_i(pdown_held_q[plane] && !pdown_stale[plane]),
        .pdown_i      (pdown_body_q[plane]),
        .pdown_ready_o(pdown_taken[plane]),
        .tx_valid_o   (tx_valid_o[plane]),
        .tx_slots_o   (tx_slots_o[plane]),
        .tx_ready_i   (tx_ready_i[plane])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_check
    `THC_ASSERT(pack_one_builder_per_stream,
                plane_hdr_pop[!plane_q[stream]][stream] == '0 &&
                plane_dat_pop[!plane_q[stream]][stream] == '0 &&
                !plane_crd_take[!plane_q[stream]][stream],
                clk_i, rst_ni)
    `THC_ASSERT_KNOWN(pack_map_known, stream_plane_i[stream], clk_i, rst_ni)
  end

endmodule
