// =============================================================================
// thc_unpack_flit.sv : slot demux of one plane's delivered flits
// =============================================================================

`include "thc_assert.svh"

module thc_unpack_flit
  import thc_pkg::*;
  import thc_txn_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    // link retry
    input  logic                         dlv_valid_i,
    input  slots_t                       dlv_slots_i,
    // per stream
    output logic        [NumStreams-1:0] part_valid_o,
    output rx_part_t    [NumStreams-1:0] part_o,
    output logic        [NumStreams-1:0] crd_valid_o,
    output crd_rx_vec_t [NumStreams-1:0] crd_o,
    // route
    output logic                         pdown_valid_o,
    output pdown_body_t                  pdown_o,
    output logic                         err_bad_o,
    output msg_type_e                    err_mtype_o
);

  logic         [NumStreams-1:0]                  part_valid_d;
  rx_part_t     [NumStreams-1:0]                  part_d;
  logic         [NumStreams-1:0]                  part_wb_d;
  logic         [NumStreams-1:0]                  crd_valid_d;
  credit_body_t [NumStreams-1:0][NumHdrSlots-1:0] crd_d;
  logic         [NumStreams-1:0]                  crd_valid_q;
  credit_body_t [NumStreams-1:0][NumHdrSlots-1:0] crd_q;
  crd_rx_vec_t  [NumStreams-1:0]                  crd_sum;
  logic                                           pdown_valid_d;
  pdown_body_t                                    pdown_d;
  logic                                           err_bad_d;
  msg_type_e                                      err_mtype_d;

  // ===========================================================================
  // Slot decode
  // ===========================================================================

  // A header with an undefined type or a wrong data flag, or a second header
  // with data, is dropped and flagged.
  always_comb begin
    logic data_seen;
    part_valid_d  = '0;
    part_d        = '0;
    crd_valid_d   = '0;
    crd_d         = '0;
    pdown_valid_d = 1'b0;
    pdown_d       = '0;
    err_bad_d     = 1'b0;
    err_mtype_d   = MSG_NONE;
    data_seen     = 1'b0;

    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned slot = 0; slot < NumHdrSlots; slot++) begin
        part_d[stream].msg[slot].mtype = dlv_slots_i.hdr[slot].mtype;
        part_d[stream].msg[slot].body  = dlv_slots_i.hdr[slot].body.txn;
      end
      part_d[stream].dat.data = dlv_slots_i.data;
    end

    for (int unsigned slot = 0; slot < NumHdrSlots; slot++) begin
      hdr_t hdr;
      logic stream;
      logic bad;
      hdr    = dlv_slots_i.hdr[slot];
      stream = hdr.stream;
      bad    = 1'b0;
      if (dlv_valid_i && hdr.mtype != MSG_NONE) begin
        unique case (msg_class(
            hdr.mtype
        ))
          CLS_LINK: begin
            if (hdr.has_data) begin
              bad = 1'b1;
            end else if (hdr.mtype == MSG_CREDIT) begin
              crd_valid_d[stream]    = 1'b1;
              crd_d[stream][slot]    = hdr.body.credit;
              crd_d[stream][slot].rsvd = '0;
            end else begin
              pdown_valid_d = 1'b1;
              pdown_d       = hdr.body.pdown;
            end
          end
          CLS_REQ, CLS_SNP, CLS_RSP: begin
            if (hdr.has_data) begin
              bad = 1'b1;
            end else begin
              part_valid_d[stream] = 1'b1;
              if (msg_class(hdr.mtype) == CLS_REQ) begin
                part_d[stream].mask[QcReq][slot] = 1'b1;
                part_d[stream].count[QcReq]      = part_d[stream].count[QcReq] + 1'b1;
              end else if (msg_class(hdr.mtype) == CLS_SNP) begin
                part_d[stream].mask[QcSnp][slot] = 1'b1;
                part_d[stream].count[QcSnp]      = part_d[stream].count[QcSnp] + 1'b1;
              end else begin
                part_d[stream].mask[QcRsp][slot] = 1'b1;
                part_d[stream].count[QcRsp]      = part_d[stream].count[QcRsp] + 1'b1;
              end
            end
          end
          CLS_DAT: begin
            if (!hdr.has_data || data_seen) begin
              bad = 1'b1;
            end else begin
              data_seen                    = 1'b1;
              part_valid_d[stream]         = 1'b1;
              part_d[stream].dat_valid     = 1'b1;
              part_d[stream].dat_pool      = (hdr.mtype == MSG_WB_DATA) ? POOL_WDAT : POOL_RDAT;
              part_d[stream].dat.msg.mtype = hdr.mtype;
              part_d[stream].dat.msg.body  = hdr.body.txn;
            end
          end
          default: begin
            bad = 1'b1;
          end
        endcase
      end
      if (bad && !err_bad_d) begin
        err_mtype_d = hdr.mtype;
      end
      err_bad_d = err_bad_d || bad;
    end
  end

  // A flush keeps the parts that carry a WB_DATA, because the peer-lost
  // cleanup completes every writeback line that has arrived with its home.
  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      part_wb_d[stream] = part_valid_d[stream] && part_d[stream].dat_valid &&
          part_d[stream].dat_pool == POOL_WDAT;
    end
  end

  // ===========================================================================
  // Credit sum
  // ===========================================================================

  // Credit returns are summed a cycle after the decode to keep the adders off
  // the input path. A flit can carry several returns for one stream.
  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      crd_sum[stream] = '0;
      for (int unsigned slot = 0; slot < NumHdrSlots; slot++) begin
        crd_sum[stream][QcReq]  = crd_sum[stream][QcReq] + CrdRxW'(crd_q[stream][slot].req);
        crd_sum[stream][QcSnp]  = crd_sum[stream][QcSnp] + CrdRxW'(crd_q[stream][slot].snp);
        crd_sum[stream][QcRsp]  = crd_sum[stream][QcRsp] + CrdRxW'(crd_q[stream][slot].rsp);
        crd_sum[stream][QcRdat] = crd_sum[stream][QcRdat] + CrdRxW'(crd_q[stream][slot].rdat);
        crd_sum[stream][QcWdat] = crd_sum[stream][QcWdat] + CrdRxW'(crd_q[stream][slot].wdat);
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_o  <= '0;
      crd_valid_q   <= '0;
      crd_valid_o   <= '0;
      pdown_valid_o <= 1'b0;
      err_bad_o     <= 1'b0;
    end else if (flush_i) begin
      part_valid_o  <= part_wb_d;
      crd_valid_q   <= '0;
      crd_valid_o   <= '0;
      pdown_valid_o <= 1'b0;
      err_bad_o     <= 1'b0;
    end else begin
      part_valid_o  <= part_valid_d;
      crd_valid_q   <= crd_valid_d;
      crd_valid_o   <= crd_valid_q;
      pdown_valid_o <= pdown_valid_d;
      err_bad_o     <= err_bad_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_mtype_o <= MSG_NONE;
    end else begin
      err_mtype_o <= err_mtype_d;
    end
  end

  // A part kept through a flush for its WB_DATA must not carry the headers
  // of its flit into the next session.
  always_ff @(posedge clk_i) begin
    part_o <= part_d;
    if (flush_i) begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        part_o[stream].mask  <= '0;
        part_o[stream].count <= '0;
      end
    end
    crd_q   <= crd_d;
    crd_o   <= crd_sum;
    pdown_o <= pdown_d;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_check
    `THC_ASSERT(unpack_part_known, part_valid_o[stream] |-> !$isunknown(part_o[stream].mask), clk_i,
                rst_ni)
  end
  `THC_ASSERT_KNOWN(unpack_dlv_valid_known, dlv_valid_i, clk_i, rst_ni)
  `THC_ASSERT(unpack_dlv_known, dlv_valid_i |-> !$isunknown(dlv_slots_i.hdr), clk_i, rst_ni)

endmodule
