// =============================================================================
// thc_pack_stream.sv : transmit queues and link credits of one stream
// =============================================================================

`include "thc_assert.svh"

module thc_pack_stream
  import thc_pkg::*;
  import thc_txn_pkg::*;
#(
    parameter crd_vec_t    CrdSize  = CrdMax,     // the peer's receive queue sizes
    parameter int unsigned DatDepth = TxDatDepth  // transmit data queues
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       flush_i,
    // tracker side
    input  logic         [NumHdrQc-1:0][  TxLanes-1:0] hdr_valid_i,
    input  txn_msg_t     [NumHdrQc-1:0][  TxLanes-1:0] hdr_i,
    output logic         [NumHdrQc-1:0]                hdr_ready_o,
    input  logic         [         1:0][  TxLanes-1:0] dat_valid_i,
    input  txn_dat_t     [         1:0][  TxLanes-1:0] dat_i,
    output logic         [         1:0]                dat_ready_o,
    // flit builder side
    output txn_msg_t     [NumHdrQc-1:0][HdrWindow-1:0] hdr_head_o,
    output logic         [NumHdrQc-1:0][HdrWindow-1:0] hdr_avail_o,
    input  logic         [NumHdrQc-1:0][          2:0] hdr_pop_i,
    output txn_dat_t     [         1:0]                dat_head_o,
    output logic         [         1:0]                dat_avail_o,
    input  logic         [         1:0]                dat_pop_i,
    output credit_body_t                               crd_body_o,
    output logic                                       crd_pend_o,
    output logic                                       crd_urgent_o,
    input  logic                                       crd_take_i,
    // credits from unpack
    input  logic                                       crd_rx_valid_i,
    input  crd_rx_vec_t                                crd_rx_i,
    input  crd_free_t                                  crd_free_i,
    // status
    output crd_vec_t                                   credit_o,
    output crd_vec_t                                   pending_o,
    output logic                                       err_crd_ovf_o,
    output logic         [         3:0]                err_crd_ctx_o
);

  localparam int unsigned HdrCntW = $clog2(TxHdrDepth + 1);
  localparam int unsigned DatCntW = $clog2(DatDepth + 1);
  localparam int unsigned SumW = LinkCrdW + 3;
  localparam crd_vec_t CrdLevel = crd_urgent_of(CrdSize);

  logic     [NumHdrQc-1:0][HdrCntW-1:0] hdr_count;
  logic     [         1:0][DatCntW-1:0] dat_count;
  crd_vec_t                             credit_q;
  crd_vec_t                             credit_d;
  crd_vec_t                             pending_q;
  crd_vec_t                             pending_d;
  crd_vec_t                             sent;
  logic     [   NumQc-1:0]              overflow;
  logic     [         3:0]              overflow_ctx;
  logic     [ CrdAgeW-1:0]              age_q;
  logic     [ CrdAgeW-1:0]              age_d;
  logic     [   NumQc-1:0]              class_urgent;
  logic     [   NumQc-1:0]              urgent_kept;
  logic     [   NumQc-1:0]              urgent_rest;
  logic                                 urgent_q;

  // ===========================================================================
  // Class queues
  // ===========================================================================

  for (genvar qc = 0; qc < NumHdrQc; qc++) begin : g_hdr_queue
    thc_pack_queue #(
        .Depth   (TxHdrDepth),
        .Width   (TxnMsgBits),
        .InLanes (TxLanes),
        .OutLanes(HdrWindow)
    ) u_queue (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .flush_i   (flush_i),
        .in_valid_i(hdr_valid_i[qc]),
        .in_data_i (hdr_i[qc]),
        .in_ready_o(hdr_ready_o[qc]),
        .head_o    (hdr_head_o[qc]),
        .count_o   (hdr_count[qc]),
        .pop_i     (hdr_pop_i[qc])
    );
  end

  for (genvar pool = 0; pool < 2; pool++) begin : g_dat_queue
    thc_pack_queue #(
        .Depth   (DatDepth),
        .Width   (TxnDatBits),
        .InLanes (TxLanes),
        .OutLanes(1)
    ) u_queue (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .flush_i   (flush_i),
        .in_valid_i(dat_valid_i[pool]),
        .in_data_i (dat_i[pool]),
        .in_ready_o(dat_ready_o[pool]),
        .head_o    (dat_head_o[pool]),
        .count_o   (dat_count[pool]),
        .pop_i     (dat_pop_i[pool])
    );
  end

  // ===========================================================================
  // Sendable messages
  // ===========================================================================

  // A message may go only while the peer has room for it. The count of
  // sendable messages is a thermometer code for the flit builder.
  always_comb begin
    for (int unsigned qc = 0; qc < NumHdrQc; qc++) begin
      for (int unsigned lane = 0; lane < HdrWindow; lane++) begin
        hdr_avail_o[qc][lane] = (hdr_count[qc] > HdrCntW'(lane)) &&
            (credit_q[qc] > LinkCrdW'(lane));
      end
    end
    dat_avail_o[0] = (dat_count[0] != '0) && (credit_q[QcRdat] != '0);
    dat_avail_o[1] = (dat_count[1] != '0) && (credit_q[QcWdat] != '0);
  end

  // ===========================================================================
  // Transmit credits
  // ===========================================================================

  always_comb begin
    for (int unsigned qc = 0; qc < NumQc; qc++) begin
      sent[qc] = '0;
    end
    for (int unsigned qc = 0; qc < NumHdrQc; qc++) begin
      sent[qc] = LinkCrdW'(hdr_pop_i[qc]);
    end
    sent[QcRdat] = LinkCrdW'(dat_pop_i[0]);
    sent[QcWdat] = LinkCrdW'(dat_pop_i[1]);
  end

  // A return past the peer's queue size is an error and is clamped. The
  // result for every possible send count is formed from registered values,
  // and the late send count of the builder only selects one.
  always_comb begin
    for (int unsigned qc = 0; qc < NumQc; qc++) begin
      logic [SumW-1:0] base;
      logic [SumW-1:0] sum;
      base = SumW'(credit_q[qc]);
      sum  = base;
      if (crd_rx_valid_i) begin
        base = base + SumW'(crd_rx_i[qc]);
      end
      overflow[qc] = 1'b0;
      credit_d[qc] = credit_q[qc];
      for (int unsigned count = 0; count <= HdrWindow; count++) begin
        if (sent[qc] == LinkCrdW'(count)) begin
          sum          = base - SumW'(count);
          overflow[qc] = sum > SumW'(CrdSize[qc]);
          credit_d[qc] = overflow[qc] ? CrdSize[qc] : LinkCrdW'(sum);
        end
      end
    end
  end

  // ===========================================================================
  // Returns owed to the peer
  // ===========================================================================

  // one message returns at most the field maximum of each class
  function automatic logic [CrdFieldW-1:0] field_of(crd_cnt_t count);
    return (count > LinkCrdW'(CrdFieldMax)) ? CrdFieldW'(CrdFieldMax) : CrdFieldW'(count);
  endfunction

  // Pending returns start at the full queue size, so the first credit
  // messages after reset hand the peer its initial credits.
  // Both outcomes of the take are compared before it settles, because the
  // take comes late from the flit builder.
  always_comb begin
    for (int unsigned qc = 0; qc < NumQc; qc++) begin
      crd_cnt_t amount;
      crd_cnt_t kept;
      crd_cnt_t rest;
      amount = LinkCrdW'(field_of(pending_q[qc]));
      kept = pending_q[qc] + LinkCrdW'(crd_free_i[qc]);
      rest = kept - amount;
      pending_d[qc] = crd_take_i ? rest : kept;
      urgent_kept[qc] = kept >= CrdLevel[qc];
      urgent_rest[qc] = rest >= CrdLevel[qc];
    end
  end

  assign class_urgent = crd_take_i ? urgent_rest : urgent_kept;

  assign crd_body_o.rsvd = '0;
  assign crd_body_o.req = field_of(pending_q[QcReq]);
  assign crd_body_o.snp = field_of(pending_q[QcSnp]);
  assign crd_body_o.rsp = field_of(pending_q[QcRsp]);
  assign crd_body_o.rdat = field_of(pending_q[QcRdat]);
  assign crd_body_o.wdat = field_of(pending_q[QcWdat]);

  assign crd_pend_o = (pending_q != '0);
  assign crd_urgent_o = urgent_q;

  // A small return waits at most 2^CrdAgeW cycles for a free header slot.
  // The urgent flag is registered from the next pending counts and age.
  always_comb begin
    age_d = age_q;
    if (crd_take_i || !crd_pend_o) begin
      age_d = '0;
    end else if (age_q != '1) begin
      age_d = age_q + 1'b1;
    end
  end

  // lowest class in overflow
  always_comb begin
    overflow_ctx = '0;
    for (int qc = NumQc - 1; qc >= 0; qc--) begin
      if (overflow[qc]) begin
        overflow_ctx = crd_err_ctx(qc);
      end
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q      <= '0;
      pending_q     <= CrdSize;
      age_q         <= '0;
      urgent_q      <= 1'b1;
      err_crd_ovf_o <= 1'b0;
      err_crd_ctx_o <= '0;
    end else if (flush_i) begin
      credit_q      <= '0;
      pending_q     <= CrdSize;
      age_q         <= '0;
      urgent_q      <= 1'b1;
      err_crd_ovf_o <= 1'b0;
      err_crd_ctx_o <= '0;
    end else begin
      credit_q      <= credit_d;
      pending_q     <= pending_d;
      age_q         <= age_d;
      urgent_q      <= (class_urgent != '0) || (age_d == '1);
      err_crd_ovf_o <= (overflow != '0);
      err_crd_ctx_o <= overflow_ctx;
    end
  end

  assign credit_o  = credit_q;
  assign pending_o = pending_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar qc = 0; qc < NumQc; qc++) begin : g_check
    `THC_ASSERT(credit_not_above_max, credit_q[qc] <= CrdSize[qc], clk_i, rst_ni)
    `THC_ASSERT(credit_covers_sent, sent[qc] <= credit_q[qc], clk_i, rst_ni)
    `THC_ASSERT(pending_not_above_max, pending_q[qc] <= CrdSize[qc], clk_i, rst_ni)
  end
  `THC_ASSERT(credit_take_has_pending, crd_take_i |-> crd_pend_o, clk_i, rst_ni)
  `THC_ASSERT(credit_clamp_flagged, (overflow != '0) |=> err_crd_ovf_o || $past(flush_i), clk_i,
              rst_ni)
  `THC_ASSERT_KNOWN(credit_rx_known, crd_rx_valid_i, clk_i, rst_ni)

  // every message on a port has a type of the port's class
  for (genvar lane = 0; lane < TxLanes; lane++) begin : g_type
    `THC_ASSERT(req_port_type,
                hdr_valid_i[QcReq][lane] |-> msg_class(hdr_i[QcReq][lane].mtype) == CLS_REQ, clk_i,
                rst_ni)
    `THC_ASSERT(snp_port_type,
                hdr_valid_i[QcSnp][lane] |-> msg_class(hdr_i[QcSnp][lane].mtype) == CLS_SNP, clk_i,
                rst_ni)
    `THC_ASSERT(rsp_port_type,
                hdr_valid_i[QcRsp][lane] |-> msg_class(hdr_i[QcRsp][lane].mtype) == CLS_RSP, clk_i,
                rst_ni)
    `THC_ASSERT(
        rdat_port_type,
        dat_valid_i[0][lane] |-> dat_i[0][lane].msg.mtype inside {MSG_COMP_DATA, MSG_SNP_DATA},
        clk_i, rst_ni)
    `THC_ASSERT(wdat_port_type, dat_valid_i[1][lane] |-> dat_i[1][lane].msg.mtype == MSG_WB_DATA,
                clk_i, rst_ni)
  end

endmodule
