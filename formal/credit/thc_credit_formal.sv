// =============================================================================
// thc_credit_formal.sv : pack and unpack pairs over abstract channels
// =============================================================================

// Side A sends on both streams, side B only returns credits. Each channel is
// kept as counts of the messages and credit returns on the way, from the
// flit register of the sender to the decode register of the receiver, and a
// delivery is any well-formed flit within those counts. That covers every
// in-order channel of any depth and delay, and reordering besides.
module thc_credit_formal
  import thc_pkg::*;
  import thc_txn_pkg::*;
#(
    parameter int unsigned Size     = 4,
    parameter int unsigned Streams  = 2,
    parameter int unsigned DatDepth = 2,
    parameter int unsigned CountW   = 4
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    // A's trackers
    input logic      [NumStreams-1:0][NumHdrQc-1:0][TxLanes-1:0] a_hdr_valid_i,
    input msg_type_e [NumStreams-1:0][NumHdrQc-1:0][TxLanes-1:0] a_hdr_type_i,
    input logic      [NumStreams-1:0][         1:0][TxLanes-1:0] a_dat_valid_i,
    input msg_type_e [NumStreams-1:0][         1:0][TxLanes-1:0] a_dat_type_i,
    // B's consumers
    input logic      [NumStreams-1:0][NumHdrQc-1:0][RxLanes-1:0] b_hdr_take_i,
    input logic      [NumStreams-1:0][         1:0]              b_dat_take_i,
    // route
    input logic      [NumStreams-1:0]                            plane_i,
    input logic      [NumStreams-1:0]                            hold_i,
    // link retry and the channels
    input logic      [ NumPlanes-1:0]                            a_tx_ready_i,
    input logic      [ NumPlanes-1:0]                            b_tx_ready_i,
    input logic      [ NumPlanes-1:0]                            ab_valid_i,
    input hdr_t      [ NumPlanes-1:0][NumHdrSlots-1:0]           ab_hdr_i,
    input logic      [ NumPlanes-1:0]                            ba_valid_i,
    input hdr_t      [ NumPlanes-1:0][NumHdrSlots-1:0]           ba_hdr_i
);

  localparam crd_vec_t CrdSize = {NumQc{LinkCrdW'(Size)}};

  typedef logic [NumStreams-1:0][NumQc-1:0][CountW-1:0] count_t;

  // ===========================================================================
  // Delivered flits
  // ===========================================================================

  // Only the type, stream, data flag and credit fields of a header reach the
  // credit logic of unpack, so the other bits and the line are left at zero.
  slots_t [NumPlanes-1:0] ab_slots;
  slots_t [NumPlanes-1:0] ba_slots;

  always_comb begin
    ab_slots = '0;
    ba_slots = '0;
    for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
      for (int unsigned slot = 0; slot < NumHdrSlots; slot++) begin
        ab_slots[plane].hdr[slot]                  = ab_hdr_i[plane][slot];
        ab_slots[plane].hdr[slot].body.credit.rsvd = '0;
        ba_slots[plane].hdr[slot]                  = ba_hdr_i[plane][slot];
        ba_slots[plane].hdr[slot].body.credit.rsvd = '0;
      end
    end
  end

  // ===========================================================================
  // Side A
  // ===========================================================================

  txn_msg_t    [NumStreams-1:0][NumHdrQc-1:0][TxLanes-1:0] a_hdr;
  txn_dat_t    [NumStreams-1:0][         1:0][TxLanes-1:0] a_dat;
  crd_vec_t    [NumStreams-1:0]                            a_credit;
  logic                                                    a_crd_ovf;
  logic        [NumStreams-1:0]                            a_crd_valid;
  crd_rx_vec_t [NumStreams-1:0]                            a_crd;
  crd_free_t   [NumStreams-1:0]                            a_free;

  // bodies and lines play no part in the credits
  always_comb begin
    a_hdr = '0;
    a_dat = '0;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned lane = 0; lane < TxLanes; lane++) begin
        for (int unsigned qc = 0; qc < NumHdrQc; qc++) begin
          a_hdr[stream][qc][lane].mtype = a_hdr_type_i[stream][qc][lane];
        end
        for (int unsigned pool = 0; pool < 2; pool++) begin
          a_dat[stream][pool][lane].msg.mtype = a_dat_type_i[stream][pool][lane];
        end
      end
    end
  end

  thc_pack #(
      .CrdSize (CrdSize),
      .DatDepth(DatDepth)
  ) u_pack_a (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (1'b0),
      .req_valid_i   ({a_hdr_valid_i[1][QcReq], a_hdr_valid_i[0][QcReq]}),
      .req_i         ({a_hdr[1][QcReq], a_hdr[0][QcReq]}),
      .req_ready_o   (),
      .snp_valid_i   ({a_hdr_valid_i[1][QcSnp], a_hdr_valid_i[0][QcSnp]}),
      .snp_i         ({a_hdr[1][QcSnp], a_hdr[0][QcSnp]}),
      .snp_ready_o   (),
      .rsp_valid_i   ({a_hdr_valid_i[1][QcRsp], a_hdr_valid_i[0][QcRsp]}),
      .rsp_i         ({a_hdr[1][QcRsp], a_hdr[0][QcRsp]}),
      .rsp_ready_o   (),
      .rdat_valid_i  ({a_dat_valid_i[1][0], a_dat_valid_i[0][0]}),
      .rdat_i        ({a_dat[1][0], a_dat[0][0]}),
      .rdat_ready_o  (),
      .wdat_valid_i  ({a_dat_valid_i[1][1], a_dat_valid_i[0][1]}),
      .wdat_i        ({a_dat[1][1], a_dat[0][1]}),
      .wdat_ready_o  (),
      .stream_plane_i(plane_i),
      .stream_hold_i (hold_i),
      .pdown_valid_i ('0),
      .pdown_i       ('0),
      .pdown_ready_o (),
      .crd_rx_valid_i(a_crd_valid),
      .crd_rx_i      (a_crd),
      .crd_free_i    (a_free),
      .tx_valid_o    (),
      .tx_slots_o    (),
      .tx_ready_i    (a_tx_ready_i),
      .credit_o      (a_credit),
      .pending_o     (),
      .err_crd_ovf_o (a_crd_ovf)
  );

  thc_unpack #(
      .CrdSize(CrdSize)
  ) u_unpack_a (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (1'b0),
      .dlv_valid_i     (ba_valid_i),
      .dlv_slots_i     (ba_slots),
      .req_valid_o     (),
      .req_o           (),
      .req_ready_i     ('1),
      .snp_valid_o     (),
      .snp_o           (),
      .snp_ready_i     ('1),
      .rsp_valid_o     (),
      .rsp_o           (),
      .rsp_ready_i     ('1),
      .rdat_valid_o    (),
      .rdat_o          (),
      .rdat_ready_i    ('1),
      .wdat_valid_o    (),
      .wdat_o          (),
      .wdat_ready_i    ('1),
      .crd_rx_valid_o  (a_crd_valid),
      .crd_rx_o        (a_crd),
      .crd_free_o      (a_free),
      .pdown_valid_o   (),
      .pdown_o         (),
      .count_o         (),
      .err_crd_ovf_o   (),
      .err_bad_opcode_o(),
      .err_clash_o     ()
  );

  // ===========================================================================
  // Side B
  // ===========================================================================

  logic        [ NumPlanes-1:0] b_tx_valid;
  slots_t      [ NumPlanes-1:0] b_tx_slots;
  crd_vec_t    [NumStreams-1:0] b_pending;
  crd_vec_t    [NumStreams-1:0] b_count;
  logic                         b_rx_ovf;
  logic        [NumStreams-1:0] b_crd_valid;
  crd_rx_vec_t [NumStreams-1:0] b_crd;
  crd_free_t   [NumStreams-1:0] b_free;

  thc_pack #(
      .CrdSize (CrdSize),
      .DatDepth(DatDepth)
  ) u_pack_b (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (1'b0),
      .req_valid_i   ('0),
      .req_i         ('0),
      .req_ready_o   (),
      .snp_valid_i   ('0),
      .snp_i         ('0),
      .snp_ready_o   (),
      .rsp_valid_i   ('0),
      .rsp_i         ('0),
      .rsp_ready_o   (),
      .rdat_valid_i  ('0),
      .rdat_i        ('0),
      .rdat_ready_o  (),
      .wdat_valid_i  ('0),
      .wdat_i        ('0),
      .wdat_ready_o  (),
      .stream_plane_i(plane_i),
      .stream_hold_i (hold_i),
      .pdown_valid_i ('0),
      .pdown_i       ('0),
      .pdown_ready_o (),
      .crd_rx_valid_i(b_crd_valid),
      .crd_rx_i      (b_crd),
      .crd_free_i    (b_free),
      .tx_valid_o    (b_tx_valid),
      .tx_slots_o    (b_tx_slots),
      .tx_ready_i    (b_tx_ready_i),
      .credit_o      (),
      .pending_o     (b_pending),
      .err_crd_ovf_o ()
  );

  thc_unpack #(
      .CrdSize(CrdSize)
  ) u_unpack_b (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (1'b0),
      .dlv_valid_i     (ab_valid_i),
      .dlv_slots_i     (ab_slots),
      .req_valid_o     (),
      .req_o           (),
      .req_ready_i     ({b_hdr_take_i[1][QcReq], b_hdr_take_i[0][QcReq]}),
      .snp_valid_o     (),
      .snp_o           (),
      .snp_ready_i     ({b_hdr_take_i[1][QcSnp], b_hdr_take_i[0][QcSnp]}),
      .rsp_valid_o     (),
      .rsp_o           (),
      .rsp_ready_i     ({b_hdr_take_i[1][QcRsp], b_hdr_take_i[0][QcRsp]}),
      .rdat_valid_o    (),
      .rdat_o          (),
      .rdat_ready_i    ({b_dat_take_i[1][0], b_dat_take_i[0][0]}),
      .wdat_valid_o    (),
      .wdat_o          (),
      .wdat_ready_i    ({b_dat_take_i[1][1], b_dat_take_i[0][1]}),
      .crd_rx_valid_o  (b_crd_valid),
      .crd_rx_o        (b_crd),
      .crd_free_o      (b_free),
      .pdown_valid_o   (),
      .pdown_o         (),
      .count_o         (b_count),
      .err_crd_ovf_o   (b_rx_ovf),
      .err_bad_opcode_o(),
      .err_clash_o     ()
  );

  // ===========================================================================
  // Checker
  // ===========================================================================

  count_t msg_flight;
  count_t crd_flight;

  crd_vec_t [NumStreams-1:0] a_sent;

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_sent
    assign a_sent[stream] = u_pack_a.g_stream[stream].u_stream.sent;
  end

  thc_credit_check #(
      .CrdSize(CrdSize),
      .CountW (CountW)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .check_i           (1'b1),
      .a_sent_i          (a_sent),
      .b_dlv_valid_i     (ab_valid_i),
      .b_dlv_slots_i     (ab_slots),
      .b_tx_valid_i      (b_tx_valid),
      .b_tx_slots_i      (b_tx_slots),
      .b_tx_ready_i      (b_tx_ready_i),
      .a_dlv_valid_i     (ba_valid_i),
      .a_dlv_slots_i     (ba_slots),
      .b_part_valid_i    ({u_unpack_b.g_plane[1].u_flit.part_valid_o,
                           u_unpack_b.g_plane[0].u_flit.part_valid_o}),
      .b_part_i          ({u_unpack_b.g_plane[1].u_flit.part_o,
                           u_unpack_b.g_plane[0].u_flit.part_o}),
      .a_slot_crd_valid_i({u_unpack_a.g_plane[1].u_flit.crd_valid_q,
                           u_unpack_a.g_plane[0].u_flit.crd_valid_q}),
      .a_slot_crd_i      ({u_unpack_a.g_plane[1].u_flit.crd_q,
                           u_unpack_a.g_plane[0].u_flit.crd_q}),
      .a_crd_rx_valid_i  (a_crd_valid),
      .a_crd_rx_i        (a_crd),
      .a_credit_i        (a_credit),
      .b_count_i         (b_count),
      .b_pending_i       (b_pending),
      .a_crd_ovf_i       (a_crd_ovf),
      .b_rx_ovf_i        (b_rx_ovf),
      .msg_flight_o      (msg_flight),
      .crd_flight_o      (crd_flight)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

`ifdef FORMAL
  // reset once at the start, then never again
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    assume (rst_ni == !init_q);
  end

  // the map holds still after reset
  logic [NumStreams-1:0] plane_q;
  always_ff @(posedge clk_i) begin
    plane_q <= plane_i;
    if (!init_q) begin
      assume (plane_i == plane_q);
    end
  end

  // B's trackers send nothing, so its transmit queues stay empty. A message
  // left in them could carry any type, a credit return among them.
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_quiet
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        b_queues_empty : assert (u_pack_b.g_stream[stream].u_stream.hdr_count == '0 &&
                                 u_pack_b.g_stream[stream].u_stream.dat_count == '0);
      end
    end
  end

  // A request and a write line each make the whole round trip: sent,
  // delivered, taken by B's consumer and its credit back at A.
  logic req_sent_q;
  logic wdat_sent_q;
  logic req_back_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_sent_q  <= 1'b0;
      wdat_sent_q <= 1'b0;
      req_back_q  <= 1'b0;
    end else begin
      req_sent_q  <= req_sent_q || (a_sent[0][QcReq] != '0);
      wdat_sent_q <= wdat_sent_q || (a_sent[1][QcWdat] != '0);
      req_back_q  <= req_back_q || (req_sent_q && a_credit[0][QcReq] == LinkCrdW'(Size));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
`ifdef THC_CREDIT_NARROW
      cover_request_returned : cover (req_back_q);
`elsif THC_CREDIT_NARROW_LINE
      cover_line_returned : cover (wdat_sent_q && a_credit[1][QcWdat] == LinkCrdW'(Size));
`else
      cover_request_returned : cover (req_sent_q && a_credit[0][QcReq] == LinkCrdW'(Size));
      cover_line_returned : cover (wdat_sent_q && a_credit[1][QcWdat] == LinkCrdW'(Size));
`endif
    end
  end

  // tracker ports: lane 1 only with lane 0, types of the port's class
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_port
    for (genvar lane = 0; lane < TxLanes; lane++) begin : g_lane
      always_comb begin
        assume (msg_class(a_hdr_type_i[stream][QcReq][lane]) == CLS_REQ);
        assume (msg_class(a_hdr_type_i[stream][QcSnp][lane]) == CLS_SNP);
        assume (msg_class(a_hdr_type_i[stream][QcRsp][lane]) == CLS_RSP);
        assume (a_dat_type_i[stream][0][lane] inside {MSG_COMP_DATA, MSG_SNP_DATA});
        assume (a_dat_type_i[stream][1][lane] == MSG_WB_DATA);
      end
    end
    if (stream >= Streams) begin : g_off
      always_comb begin
        assume (a_hdr_valid_i[stream] == '0);
        assume (a_dat_valid_i[stream] == '0);
      end
    end
    for (genvar qc = 0; qc < NumHdrQc; qc++) begin : g_hdr
      always_comb begin
        assume (a_hdr_valid_i[stream][qc][0] || !a_hdr_valid_i[stream][qc][1]);
        assume (b_hdr_take_i[stream][qc][0] || !b_hdr_take_i[stream][qc][1]);
      end
    end
    for (genvar pool = 0; pool < 2; pool++) begin : g_dat
      always_comb begin
        assume (a_dat_valid_i[stream][pool][0] || !a_dat_valid_i[stream][pool][1]);
      end
    end
  end

  // A to B: well-formed flits, a stream's messages only on its plane, and
  // never more messages than are on the way. The counts are the checker's
  // own, so the channel and the balance agree on what a flit carries.
  always_comb begin
    for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
      logic [2:0] data_headers;
      data_headers = '0;
      for (int unsigned slot = 0; slot < NumHdrSlots; slot++) begin
        hdr_t       hdr;
        msg_class_e cls;
        hdr = ab_slots[plane].hdr[slot];
        cls = msg_class(hdr.mtype);
        if (ab_valid_i[plane] && cls != CLS_NONE) begin
          assume (hdr.has_data == (cls == CLS_DAT));
        end
        if (ab_valid_i[plane] && cls inside {CLS_REQ, CLS_SNP, CLS_RSP, CLS_DAT}) begin
          assume (plane_i[hdr.stream] == 1'(plane));
        end
        if (ab_valid_i[plane]) begin
          data_headers = data_headers + 3'(hdr.has_data);
        end
      end
      assume (data_headers <= 3'd1);
    end
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned qc = 0; qc < NumQc; qc++) begin
        assume (u_check.b_dlv_msgs[stream][qc] <= msg_flight[stream][qc]);
      end
    end
  end

`ifdef THC_CREDIT_NARROW
  // A trace needs only one request, so the narrow cover task narrows the free
  // inputs to the first slot of each flit, stream 0 requests and the credit
  // fields. Every trace it finds is also a trace of the full harness.
  always_comb begin
    assume (a_dat_valid_i == '0 && b_dat_take_i == '0 && hold_i == '0);
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned qc = 0; qc < NumHdrQc; qc++) begin
        if (stream != 0 || qc != QcReq) begin
          assume (a_hdr_valid_i[stream][qc] == '0 && b_hdr_take_i[stream][qc] == '0);
        end
      end
    end
    for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
      assume (ab_hdr_i[plane][0].body == '0);
      assume (ba_hdr_i[plane][0].body.credit.rsvd == '0);
      for (int unsigned slot = 1; slot < NumHdrSlots; slot++) begin
        assume (ab_hdr_i[plane][slot] == '0 && ba_hdr_i[plane][slot] == '0);
      end
    end
  end
`endif

`ifdef THC_CREDIT_NARROW_LINE
  // The same narrowing for one write line of stream 1, the line of the second
  // cover of the full harness.
  always_comb begin
    assume (a_hdr_valid_i == '0 && b_hdr_take_i == '0 && hold_i == '0);
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned pool = 0; pool < 2; pool++) begin
        if (stream != 1 || pool != 1) begin
          assume (a_dat_valid_i[stream][pool] == '0 && b_dat_take_i[stream][pool] == 1'b0);
        end
      end
    end
    for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
      assume (ab_hdr_i[plane][0].body == '0);
      assume (ba_hdr_i[plane][0].body.credit.rsvd == '0);
      for (int unsigned slot = 1; slot < NumHdrSlots; slot++) begin
        assume (ab_hdr_i[plane][slot] == '0 && ba_hdr_i[plane][slot] == '0);
      end
    end
  end
`endif

  // B to A: credit returns only, never more than are on the way
  always_comb begin
    for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
      for (int unsigned slot = 0; slot < NumHdrSlots; slot++) begin
        if (ba_valid_i[plane]) begin
          assume (ba_slots[plane].hdr[slot].mtype inside {MSG_NONE, MSG_CREDIT});
          assume (!ba_slots[plane].hdr[slot].has_data);
        end
      end
    end
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned qc = 0; qc < NumQc; qc++) begin
        assume (u_check.a_dlv_crds[stream][qc] <= 16'(crd_flight[stream][qc]));
      end
    end
  end
`endif

endmodule
