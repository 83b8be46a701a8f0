// =============================================================================
// thc_rsp_dispatch.sv : link responses and lines to their trackers
// =============================================================================

`include "thc_assert.svh"

// Consumers: 0 out_trk, 1 in_trk, 2 snp_retry. Lane 1 of a stream is taken
// only together with lane 0 and only by the same consumer. A lane 1 for
// another consumer moves to lane 0 in the next cycle.
module thc_rsp_dispatch
  import thc_pkg::*;
  import thc_txn_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // unpack
    input  logic     [NumStreams-1:0][   RxLanes-1:0]              rsp_valid_i,
    input  txn_msg_t [NumStreams-1:0][   RxLanes-1:0]              rsp_i,
    output logic     [NumStreams-1:0][   RxLanes-1:0]              rsp_ready_o,
    input  logic     [NumStreams-1:0]                              rdat_valid_i,
    input  txn_dat_t [NumStreams-1:0]                              rdat_i,
    output logic     [NumStreams-1:0]                              rdat_ready_o,
    // trackers
    output logic     [           2:0][NumStreams-1:0][RxLanes-1:0] cons_rsp_valid_o,
    output txn_msg_t [           2:0][NumStreams-1:0][RxLanes-1:0] cons_rsp_o,
    input  logic     [           2:0][NumStreams-1:0][RxLanes-1:0] cons_rsp_ready_i,
    output logic     [           1:0][NumStreams-1:0]              cons_rdat_valid_o,
    output txn_dat_t [           1:0][NumStreams-1:0]              cons_rdat_o,
    input  logic     [           1:0][NumStreams-1:0]              cons_rdat_ready_i,
    // a dropped message of a type no tracker takes
    output logic                                                   err_bad_o,
    output logic     [           4:0]                              err_mtype_o
);

  localparam logic [1:0] ToOut = 2'd0;
  localparam logic [1:0] ToIn = 2'd1;
  localparam logic [1:0] ToSnp = 2'd2;
  localparam logic [1:0] ToBad = 2'd3;

  function automatic logic [1:0] rsp_target(msg_type_e mtype);
    unique case (mtype)
      MSG_COMP, MSG_WB_GRANT, MSG_ERR_RSP: return ToOut;
      MSG_COMP_ACK, MSG_SNP_ACK:           return ToIn;
      MSG_SNP_RSP:                         return ToSnp;
      default:                             return ToBad;
    endcase
  endfunction

  // ===========================================================================
  // Responses
  // ===========================================================================

  logic [NumStreams-1:0][1:0] target0, target1;
  logic [NumStreams-1:0] ready0, ready1;
  logic [NumStreams-1:0] bad0, bad1;

  // Lane 1 is offered only to the consumer of lane 0, on its lane 1, so no
  // valid depends on a ready and the consumers may derive ready from valid.
  always_comb begin
    cons_rsp_valid_o = '0;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      target0[s] = rsp_target(rsp_i[s][0].mtype);
      target1[s] = rsp_target(rsp_i[s][1].mtype);

      // Ready is held low without a message, because the header of an empty
      // queue slot is undefined and must not pick a consumer.
      if (!rsp_valid_i[s][0]) begin
        ready0[s] = 1'b0;
        ready1[s] = 1'b0;
      end else if (target0[s] == ToBad) begin
        ready0[s] = 1'b1;
        ready1[s] = rsp_valid_i[s][1] && target1[s] == ToBad;
      end else begin
        ready0[s] = cons_rsp_ready_i[target0[s]][s][0];
        ready1[s] = ready0[s] && rsp_valid_i[s][1] && target1[s] == target0[s] &&
            cons_rsp_ready_i[target0[s]][s][1];
      end
      rsp_ready_o[s][0] = ready0[s];
      rsp_ready_o[s][1] = ready1[s];

      for (int unsigned c = 0; c < 3; c++) begin
        cons_rsp_o[c][s] = rsp_i[s];
        cons_rsp_valid_o[c][s][0] = rsp_valid_i[s][0] && target0[s] == 2'(c);
        cons_rsp_valid_o[c][s][1] = rsp_valid_i[s][0] && rsp_valid_i[s][1] &&
            target0[s] == 2'(c) && target1[s] == 2'(c);
      end

      bad0[s] = rsp_valid_i[s][0] && ready0[s] && target0[s] == ToBad;
      bad1[s] = rsp_valid_i[s][1] && ready1[s] && target1[s] == ToBad;
    end
  end

  // ===========================================================================
  // Lines
  // ===========================================================================

  logic [NumStreams-1:0] dat_to_out, dat_to_snp, dat_bad;

  always_comb begin
    for (int unsigned s = 0; s < NumStreams; s++) begin
      dat_to_out[s] = rdat_i[s].msg.mtype == MSG_COMP_DATA;
      dat_to_snp[s] = rdat_i[s].msg.mtype == MSG_SNP_DATA;
      cons_rdat_o[0][s] = rdat_i[s];
      cons_rdat_o[1][s] = rdat_i[s];
      cons_rdat_valid_o[0][s] = rdat_valid_i[s] && dat_to_out[s];
      cons_rdat_valid_o[1][s] = rdat_valid_i[s] && dat_to_snp[s];
      rdat_ready_o[s] = rdat_valid_i[s] && (dat_to_out[s] ? cons_rdat_ready_i[0][s] :
                        dat_to_snp[s] ? cons_rdat_ready_i[1][s] : 1'b1);
      dat_bad[s] = rdat_valid_i[s] && !dat_to_out[s] && !dat_to_snp[s];
    end
  end

  // ===========================================================================
  // Errors
  // ===========================================================================

  always_comb begin
    err_bad_o   = 1'b0;
    err_mtype_o = '0;
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (bad0[s] || bad1[s] || dat_bad[s]) begin
        err_bad_o = 1'b1;
        err_mtype_o  = dat_bad[s] ? rdat_i[s].msg.mtype :
                       bad0[s] ? rsp_i[s][0].mtype : rsp_i[s][1].mtype;
      end
    end
  end

  for (genvar s = 0; s < NumStreams; s++) begin : g_check
    `THC_ASSERT(dispatch_lane1_with_lane0, rsp_ready_o[s][1] |-> rsp_ready_o[s][0], clk_i, rst_ni)
    `THC_ASSERT(dispatch_lane1_valid, rsp_valid_i[s][1] |-> rsp_valid_i[s][0], clk_i, rst_ni)
  end

endmodule
