// =============================================================================
// thc_credit_check.sv : link credit conservation of one direction
// =============================================================================

`include "thc_assert.svh"

// Side A sends messages to side B, and B returns their credits. For every
// stream and class the credits held by A, the messages on the way to B, the
// entries in B's receive queue, the returns that B owes and the returns on
// the way back add up to the queue size in every cycle. A message is on the
// way from the flit register of A's pack until B's unpack writes it into its
// queue, and a return from the flit register of B's pack until A's pack adds
// it. Between the link ports the checker keeps its own counts. Inside unpack
// it reads the decode register of B and the two credit stages of A.
module thc_credit_check
  import thc_pkg::*;
  import thc_txn_pkg::*;
#(
    parameter crd_vec_t    CrdSize = CrdMax,
    parameter int unsigned CountW  = 12
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          check_i,
    // A to B
    input  logic     [ NumPlanes-1:0]                     a_tx_valid_i,
    input  slots_t   [ NumPlanes-1:0]                     a_tx_slots_i,
    input  logic     [ NumPlanes-1:0]                     a_tx_ready_i,
    input  logic     [ NumPlanes-1:0]                     b_dlv_valid_i,
    input  slots_t   [ NumPlanes-1:0]                     b_dlv_slots_i,
    // B to A
    input  logic     [ NumPlanes-1:0]                     b_tx_valid_i,
    input  slots_t   [ NumPlanes-1:0]                     b_tx_slots_i,
    input  logic     [ NumPlanes-1:0]                     b_tx_ready_i,
    input  logic     [ NumPlanes-1:0]                     a_dlv_valid_i,
    input  slots_t   [ NumPlanes-1:0]                     a_dlv_slots_i,
    // unpack pipelines
    input  logic     [ NumPlanes-1:0][NumStreams-1:0]     b_part_valid_i,
    input  rx_part_t [ NumPlanes-1:0][NumStreams-1:0]     b_part_i,
    input  logic     [ NumPlanes-1:0][NumStreams-1:0]     a_slot_crd_valid_i,
    input  credit_body_t [NumPlanes-1:0][NumStreams-1:0][NumHdrSlots-1:0] a_slot_crd_i,
    input  logic     [NumStreams-1:0]                     a_crd_rx_valid_i,
    input  crd_rx_vec_t [NumStreams-1:0]                  a_crd_rx_i,
    // unit counters
    input  crd_vec_t [NumStreams-1:0]                     a_credit_i,
    input  crd_vec_t [NumStreams-1:0]                     b_count_i,
    input  crd_vec_t [NumStreams-1:0]                     b_pending_i,
    input  logic                                          a_crd_ovf_i,
    input  logic                                          b_rx_ovf_i,
    // on the way, per stream and class
    output logic     [NumStreams-1:0][NumQc-1:0][CountW-1:0] msg_flight_o,
    output logic     [NumStreams-1:0][NumQc-1:0][CountW-1:0] crd_flight_o
);

  localparam int unsigned SumW = CountW + 4;

  typedef logic [NumStreams-1:0][NumQc-1:0][CountW-1:0] count_t;

  count_t                   a_tx_msgs;
  count_t                   a_tx_held;
  count_t                   b_dlv_msgs;
  count_t                   b_tx_crds;
  count_t                   b_tx_held;
  count_t                   a_dlv_crds;
  count_t                   b_decoded;
  count_t                   a_slot_crds;
  count_t                   a_summed;
  count_t                   msg_flight_q;
  count_t                   crd_flight_q;
  logic                     armed_q;
  logic   [NumStreams-1:0][NumQc-1:0] balanced;

  // ===========================================================================
  // Flit counts
  // ===========================================================================

  function automatic logic [NumQc-1:0] queue_of(msg_type_e mtype);
    logic [NumQc-1:0] onehot;
    onehot = '0;
    case (msg_class(mtype))
      CLS_REQ: onehot[QcReq] = 1'b1;
      CLS_SNP: onehot[QcSnp] = 1'b1;
      CLS_RSP: onehot[QcRsp] = 1'b1;
      CLS_DAT: begin
        if (mtype == MSG_WB_DATA) begin
          onehot[QcWdat] = 1'b1;
        end else begin
          onehot[QcRdat] = 1'b1;
        end
      end
      default: begin
      end
    endcase
    return onehot;
  endfunction

  // messages of each stream and class in the valid flits
  function automatic count_t messages(logic [NumPlanes-1:0] valid,
                                      slots_t [NumPlanes-1:0] slots);
    count_t count;
    count = '0;
    for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
      for (int unsigned slot = 0; slot < NumHdrSlots; slot++) begin
        hdr_t             hdr;
        logic [NumQc-1:0] onehot;
        hdr    = slots[plane].hdr[slot];
        onehot = queue_of(hdr.mtype);
        for (int unsigned qc = 0; qc < NumQc; qc++) begin
          if (valid[plane] && onehot[qc]) begin
            count[hdr.stream][qc] = count[hdr.stream][qc] + 1'b1;
          end
        end
      end
    end
    return count;
  endfunction

  // credits returned for each stream and class in the valid flits
  function automatic count_t credits(logic [NumPlanes-1:0] valid,
                                     slots_t [NumPlanes-1:0] slots);
    count_t count;
    count = '0;
    for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
      for (int unsigned slot = 0; slot < NumHdrSlots; slot++) begin
        hdr_t hdr;
        hdr = slots[plane].hdr[slot];
        if (valid[plane] && hdr.mtype == MSG_CREDIT) begin
          count[hdr.stream][QcReq]  = count[hdr.stream][QcReq] + CountW'(hdr.body.credit.req);
          count[hdr.stream][QcSnp]  = count[hdr.stream][QcSnp] + CountW'(hdr.body.credit.snp);
          count[hdr.stream][QcRsp]  = count[hdr.stream][QcRsp] + CountW'(hdr.body.credit.rsp);
          count[hdr.stream][QcRdat] = count[hdr.stream][QcRdat] + CountW'(hdr.body.credit.rdat);
          count[hdr.stream][QcWdat] = count[hdr.stream][QcWdat] + CountW'(hdr.body.credit.wdat);
        end
      end
    end
    return count;
  endfunction

  // messages in B's decode register
  always_comb begin
    b_decoded = '0;
    for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (b_part_valid_i[plane][stream]) begin
          for (int unsigned qc = 0; qc < NumHdrQc; qc++) begin
            b_decoded[stream][qc] = b_decoded[stream][qc] +
                CountW'(b_part_i[plane][stream].count[qc]);
          end
          if (b_part_i[plane][stream].dat_valid) begin
            if (b_part_i[plane][stream].dat_pool == POOL_WDAT) begin
              b_decoded[stream][QcWdat] = b_decoded[stream][QcWdat] + 1'b1;
            end else begin
              b_decoded[stream][QcRdat] = b_decoded[stream][QcRdat] + 1'b1;
            end
          end
        end
      end
    end
  end

  // returns in A's credit stages, per slot and then summed
  always_comb begin
    a_slot_crds = '0;
    a_summed    = '0;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
        for (int unsigned slot = 0; slot < NumHdrSlots; slot++) begin
          if (a_slot_crd_valid_i[plane][stream]) begin
            a_slot_crds[stream][QcReq] = a_slot_crds[stream][QcReq] +
                CountW'(a_slot_crd_i[plane][stream][slot].req);
            a_slot_crds[stream][QcSnp] = a_slot_crds[stream][QcSnp] +
                CountW'(a_slot_crd_i[plane][stream][slot].snp);
            a_slot_crds[stream][QcRsp] = a_slot_crds[stream][QcRsp] +
                CountW'(a_slot_crd_i[plane][stream][slot].rsp);
            a_slot_crds[stream][QcRdat] = a_slot_crds[stream][QcRdat] +
                CountW'(a_slot_crd_i[plane][stream][slot].rdat);
            a_slot_crds[stream][QcWdat] = a_slot_crds[stream][QcWdat] +
                CountW'(a_slot_crd_i[plane][stream][slot].wdat);
          end
        end
      end
      for (int unsigned qc = 0; qc < NumQc; qc++) begin
        if (a_crd_rx_valid_i[stream]) begin
          a_summed[stream][qc] = CountW'(a_crd_rx_i[stream][qc]);
        end
      end
    end
  end

  assign a_tx_msgs  = messages(a_tx_valid_i & a_tx_ready_i, a_tx_slots_i);
  assign a_tx_held  = messages(a_tx_valid_i, a_tx_slots_i);
  assign b_dlv_msgs = messages(b_dlv_valid_i, b_dlv_slots_i);
  assign b_tx_crds  = credits(b_tx_valid_i & b_tx_ready_i, b_tx_slots_i);
  assign b_tx_held  = credits(b_tx_valid_i, b_tx_slots_i);
  assign a_dlv_crds = credits(a_dlv_valid_i, a_dlv_slots_i);

  // ===========================================================================
  // On the way
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_flight_q <= '0;
      crd_flight_q <= '0;
    end else begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        for (int unsigned qc = 0; qc < NumQc; qc++) begin
          msg_flight_q[stream][qc] <= msg_flight_q[stream][qc] + a_tx_msgs[stream][qc] -
              b_dlv_msgs[stream][qc];
          crd_flight_q[stream][qc] <= crd_flight_q[stream][qc] + b_tx_crds[stream][qc] -
              a_dlv_crds[stream][qc];
        end
      end
    end
  end

  assign msg_flight_o = msg_flight_q;
  assign crd_flight_o = crd_flight_q;

  // The sum means nothing after a flit that the units never send, so the
  // check stays off from then until the next restart.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b1;
    end else if (!check_i) begin
      armed_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Balance
  // ===========================================================================

  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned qc = 0; qc < NumQc; qc++) begin
        logic [SumW-1:0] sum;
        sum = SumW'(a_credit_i[stream][qc]) + SumW'(a_tx_held[stream][qc]) +
            SumW'(msg_flight_q[stream][qc]) + SumW'(b_decoded[stream][qc]) +
            SumW'(b_count_i[stream][qc]) + SumW'(b_pending_i[stream][qc]) +
            SumW'(b_tx_held[stream][qc]) + SumW'(crd_flight_q[stream][qc]) +
            SumW'(a_slot_crds[stream][qc]) + SumW'(a_summed[stream][qc]);
        balanced[stream][qc] = (sum == SumW'(CrdSize[qc]));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_stream
    for (genvar qc = 0; qc < NumQc; qc++) begin : g_class
      always_ff @(posedge clk_i) begin
        if (rst_ni && armed_q && check_i) begin
          credit_conserved : assert (balanced[stream][qc]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && armed_q && check_i) begin
      no_receive_overflow : assert (!b_rx_ovf_i);
      no_credit_overflow : assert (!a_crd_ovf_i);
    end
  end
`else
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_stream
    for (genvar qc = 0; qc < NumQc; qc++) begin : g_class
      `THC_ASSERT(credit_conserved, armed_q && check_i |-> balanced[stream][qc], clk_i, rst_ni)
    end
  end

  `THC_ASSERT(no_receive_overflow, armed_q && check_i |-> !b_rx_ovf_i, clk_i, rst_ni)
  `THC_ASSERT(no_credit_overflow, armed_q && check_i |-> !a_crd_ovf_i, clk_i, rst_ni)
`endif

endmodule
