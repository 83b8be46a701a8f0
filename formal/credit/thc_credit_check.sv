// =============================================================================
// thc_credit_check.sv : link credit conservation of one direction
// =============================================================================

`include "thc_assert.svh"

// Side A sends messages to side B, and B returns their credits. For every
// stream and class the credits held by A, the messages on the way to B, the
// entries in B's receive queue, the returns that B owes and the returns on
// the way back add up to the queue size in every cycle. A message is on the
// way from the cycle that A's pack spends its credit (the load of its flit
// register) until B's unpack writes it into its queue. A return is counted in
// B's flit register and is on the way from the cycle it leaves there until
// A's pack adds it. Between those points the checker keeps its own counts.
// Inside unpack it reads the decode register of B and the two credit stages
// of A.
module thc_credit_check
  import thc_pkg::*;
  import thc_txn_pkg::*;
#(
    parameter crd_vec_t    CrdSize = CrdMax,
    parameter int unsigned CountW  = 12
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  check_i,
    // A to B
    input  crd_vec_t     [NumStreams-1:0]                         a_sent_i,
    input  logic         [ NumPlanes-1:0]                         b_dlv_valid_i,
    input  slots_t       [ NumPlanes-1:0]                         b_dlv_slots_i,
    // B to A
    input  logic         [ NumPlanes-1:0]                         b_tx_valid_i,
    input  slots_t       [ NumPlanes-1:0]                         b_tx_slots_i,
    input  logic         [ NumPlanes-1:0]                         b_tx_ready_i,
    input  logic         [ NumPlanes-1:0]                         a_dlv_valid_i,
    input  slots_t       [ NumPlanes-1:0]                         a_dlv_slots_i,
    // unpack pipelines
    input  logic         [ NumPlanes-1:0][NumStreams-1:0]         b_part_valid_i,
    input  rx_part_t     [ NumPlanes-1:0][NumStreams-1:0]         b_part_i,
    input  logic         [ NumPlanes-1:0][NumStreams-1:0]         a_slot_crd_valid_i,
    input  credit_body_t [ NumPlanes-1:0][NumStreams-1:0][NumHdrSlots-1:0] a_slot_crd_i,
    input  logic         [NumStreams-1:0]                         a_crd_rx_valid_i,
    input  crd_rx_vec_t  [NumStreams-1:0]                         a_crd_rx_i,
    // unit counters
    input  crd_vec_t     [NumStreams-1:0]                         a_credit_i,
    input  crd_vec_t     [NumStreams-1:0]                         b_count_i,
    input  crd_vec_t     [NumStreams-1:0]                         b_pending_i,
    input  logic                                                  a_crd_ovf_i,
    input  logic                                                  b_rx_ovf_i,
    // on the way, per stream and class
    output logic         [NumStreams-1:0][NumQc-1:0][CountW-1:0]  msg_flight_o,
    output logic         [NumStreams-1:0][NumQc-1:0][CountW-1:0]  crd_flight_o
);

  // Every term is summed at full width, so no wrapped counter can balance.
  localparam int unsigned SumW = 16;

  typedef logic [NumStreams-1:0][NumQc-1:0][CountW-1:0] count_t;
  typedef logic [NumStreams-1:0][NumQc-1:0][SumW-1:0] wide_t;

  count_t                             b_dlv_msgs;
  wide_t                              b_tx_crds;
  wide_t                              b_tx_held;
  wide_t                              a_dlv_crds;
  wide_t                              b_decoded;
  wide_t                              a_slot_crds;
  wide_t                              a_summed;
  count_t                             msg_flight_q;
  count_t                             crd_flight_q;
  logic                               armed_q;
  logic   [NumStreams-1:0][NumQc-1:0] balanced;

  // ===========================================================================
  // Classes
  // ===========================================================================

  // The pool that a message type draws on. A change of which messages carry
  // a line, or of the pool that pays for it, is made here.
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

  // the fields of a credit message by class
  function automatic crd_vec_t returned(credit_body_t body);
    crd_vec_t amount;
    amount         = '0;
    amount[QcReq]  = LinkCrdW'(body.req);
    amount[QcSnp]  = LinkCrdW'(body.snp);
    amount[QcRsp]  = LinkCrdW'(body.rsp);
    amount[QcRdat] = LinkCrdW'(body.rdat);
    amount[QcWdat] = LinkCrdW'(body.wdat);
    return amount;
  endfunction

  // ===========================================================================
  // Flit counts
  // ===========================================================================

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
  function automatic wide_t credits(logic [NumPlanes-1:0] valid,
                                    slots_t [NumPlanes-1:0] slots);
    wide_t count;
    count = '0;
    for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
      for (int unsigned slot = 0; slot < NumHdrSlots; slot++) begin
        hdr_t     hdr;
        crd_vec_t amount;
        hdr    = slots[plane].hdr[slot];
        amount = returned(hdr.body.credit);
        if (valid[plane] && hdr.mtype == MSG_CREDIT) begin
          for (int unsigned qc = 0; qc < NumQc; qc++) begin
            count[hdr.stream][qc] = count[hdr.stream][qc] + SumW'(amount[qc]);
          end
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
                SumW'(b_part_i[plane][stream].count[qc]);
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
          crd_vec_t amount;
          amount = returned(a_slot_crd_i[plane][stream][slot]);
          if (a_slot_crd_valid_i[plane][stream]) begin
            for (int unsigned qc = 0; qc < NumQc; qc++) begin
              a_slot_crds[stream][qc] = a_slot_crds[stream][qc] + SumW'(amount[qc]);
            end
          end
        end
      end
      for (int unsigned qc = 0; qc < NumQc; qc++) begin
        if (a_crd_rx_valid_i[stream]) begin
          a_summed[stream][qc] = SumW'(a_crd_rx_i[stream][qc]);
        end
      end
    end
  end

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
          msg_flight_q[stream][qc] <= msg_flight_q[stream][qc] +
              CountW'(a_sent_i[stream][qc]) - b_dlv_msgs[stream][qc];
          crd_flight_q[stream][qc] <= crd_flight_q[stream][qc] +
              CountW'(b_tx_crds[stream][qc]) - CountW'(a_dlv_crds[stream][qc]);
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
        sum = SumW'(a_credit_i[stream][qc]) + SumW'(msg_flight_q[stream][qc]) +
            b_decoded[stream][qc] + SumW'(b_count_i[stream][qc]) +
            SumW'(b_pending_i[stream][qc]) + b_tx_held[stream][qc] +
            SumW'(crd_flight_q[stream][qc]) +
            a_slot_crds[stream][qc] + a_summed[stream][qc];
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

  // A stream decoded on both planes at once would lose one plane's part.
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_plane
    always_ff @(posedge clk_i) begin
      if (rst_ni && armed_q && check_i) begin
        one_plane_decoded : assert (!(b_part_valid_i[0][stream] && b_part_valid_i[1][stream]));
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

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_plane
    `THC_ASSERT(one_plane_decoded,
                armed_q && check_i |-> !(b_part_valid_i[0][stream] && b_part_valid_i[1][stream]),
                clk_i, rst_ni)
  end

  `THC_ASSERT(no_receive_overflow, armed_q && check_i |-> !b_rx_ovf_i, clk_i, rst_ni)
  `THC_ASSERT(no_credit_overflow, armed_q && check_i |-> !a_crd_ovf_i, clk_i, rst_ni)
`endif

endmodule
