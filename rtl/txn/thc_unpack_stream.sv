// =============================================================================
// thc_unpack_stream.sv : receive queues and data store of one stream
// =============================================================================

`include "thc_assert.svh"

module thc_unpack_stream
  import thc_pkg::*;
  import thc_txn_pkg::*;
#(
    parameter crd_vec_t CrdSize = CrdMax  // receive queue sizes
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   flush_i,
    // demuxed flits of both planes
    input  logic      [NumPlanes-1:0]              part_valid_i,
    input  rx_part_t  [NumPlanes-1:0]              part_i,
    // trackers
    output logic      [ NumHdrQc-1:0][RxLanes-1:0] hdr_valid_o,
    output txn_msg_t  [ NumHdrQc-1:0][RxLanes-1:0] hdr_o,
    input  logic      [ NumHdrQc-1:0][RxLanes-1:0] hdr_ready_i,
    output logic      [          1:0]              dat_valid_o,
    output txn_dat_t  [          1:0]              dat_o,
    input  logic      [          1:0]              dat_ready_i,
    // credit return and status
    output crd_free_t                              crd_free_o,
    output crd_vec_t                               count_o,
    output logic                                   err_ovf_o,
    output logic      [          3:0]              err_ovf_ctx_o,
    output logic                                   err_clash_o,
    output msg_type_e                              err_clash_mtype_o
);

  localparam int unsigned HdrTakeW = $clog2(RxLanes + 1);
  localparam int unsigned HdrDepth[NumHdrQc] = '{
      int'(CrdSize[QcReq]), int'(CrdSize[QcSnp]), int'(CrdSize[QcRsp])
  };

  rx_part_t                                 part;
  logic                                     part_valid;
  logic     [NumHdrQc-1:0][NumHdrSlots-1:0] lane_valid;
  txn_msg_t [NumHdrQc-1:0][NumHdrSlots-1:0] lane_msg;
  logic     [NumHdrQc-1:0]                  hdr_drop;
  logic     [         1:0]                  dat_drop;
  logic     [NumHdrQc-1:0][   HdrTakeW-1:0] hdr_taken;
  logic     [         1:0]                  dat_taken;

  // ===========================================================================
  // Plane select
  // ===========================================================================

  // The peer sends a stream on one plane at a time (route drains before a
  // move), so both planes carrying it in one cycle is a protocol error.
  assign part_valid  = part_valid_i[0] || part_valid_i[1];
  assign part        = part_valid_i[0] ? part_i[0] : part_i[1];
  assign err_clash_o = part_valid_i[0] && part_valid_i[1];

  // first message of the dropped part
  always_comb begin
    err_clash_mtype_o = part_i[1].dat_valid ? part_i[1].dat.msg.mtype : MSG_NONE;
    for (int slot = NumHdrSlots - 1; slot >= 0; slot--) begin
      for (int unsigned qc = 0; qc < NumHdrQc; qc++) begin
        if (part_i[1].mask[qc][slot]) begin
          err_clash_mtype_o = part_i[1].msg[slot].mtype;
        end
      end
    end
  end

  // ===========================================================================
  // Compaction by class
  // ===========================================================================

  // Slot order is queue order, lane k takes the k-th marked slot. The lane
  // valids come from the class counts of the demux, off the compaction path.
  always_comb begin
    lane_msg = '0;
    for (int unsigned qc = 0; qc < NumHdrQc; qc++) begin
      logic [2:0] fill;
      fill = '0;
      for (int unsigned slot = 0; slot < NumHdrSlots; slot++) begin
        if (part.mask[qc][slot]) begin
          lane_msg[qc][fill[1:0]] = part.msg[slot];
          fill                    = fill + 1'b1;
        end
      end
      for (int unsigned lane = 0; lane < NumHdrSlots; lane++) begin
        lane_valid[qc][lane] = part_valid && (part.count[qc] > 3'(lane));
      end
    end
  end

  // ===========================================================================
  // Header queues
  // ===========================================================================

  for (genvar qc = 0; qc < NumHdrQc; qc++) begin : g_hdr_queue
    logic [$clog2(HdrDepth[qc]+1)-1:0] count;

    thc_unpack_queue #(
        .Depth   (HdrDepth[qc]),
        .Width   (TxnMsgBits),
        .Banks   (NumHdrSlots),
        .OutLanes(RxLanes)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (lane_valid[qc]),
        .in_data_i  (lane_msg[qc]),
        .in_drop_o  (hdr_drop[qc]),
        .out_valid_o(hdr_valid_o[qc]),
        .out_data_o (hdr_o[qc]),
        .out_ready_i(hdr_ready_i[qc]),
        .taken_o    (hdr_taken[qc]),
        .count_o    (count)
    );

    assign crd_free_o[qc] = hdr_taken[qc];

    always_comb begin
      count_o[qc] = '0;
      count_o[qc][$bits(count)-1:0] = count;
    end
  end

  // ===========================================================================
  // Data store
  // ===========================================================================

  // The writeback pool is never flushed. Its lines drain into in_trk, which
  // completes them with the home in the peer-lost cleanup.
  for (genvar pool = 0; pool < 2; pool++) begin : g_dat_queue
    localparam int unsigned PoolDepth = int'(CrdSize[QcRdat+pool]);
    logic [$clog2(PoolDepth+1)-1:0] count;
    logic in_valid;
    logic pool_flush;

    assign pool_flush = (pool == int'(POOL_WDAT)) ? 1'b0 : flush_i;

    assign in_valid   = part_valid && part.dat_valid && (part.dat_pool == data_pool_e'(pool));

    thc_unpack_queue #(
        .Depth   (PoolDepth),
        .Width   (TxnDatBits),
        .Banks   (1),
        .OutLanes(1)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (pool_flush),
        .in_valid_i (in_valid),
        .in_data_i  (part.dat),
        .in_drop_o  (dat_drop[pool]),
        .out_valid_o(dat_valid_o[pool]),
        .out_data_o (dat_o[pool]),
        .out_ready_i(dat_ready_i[pool]),
        .taken_o    (dat_taken[pool]),
        .count_o    (count)
    );

    assign crd_free_o[QcRdat+pool] = {1'b0, dat_taken[pool]};

    always_comb begin
      count_o[QcRdat+pool] = '0;
      count_o[QcRdat+pool][$bits(count)-1:0] = count;
    end
  end

  assign err_ovf_o = (hdr_drop != '0) || (dat_drop != '0);

  // lowest class dropped
  always_comb begin
    err_ovf_ctx_o = '0;
    for (int pool = 1; pool >= 0; pool--) begin
      if (dat_drop[pool]) begin
        err_ovf_ctx_o = crd_err_ctx(QcRdat + pool);
      end
    end
    for (int qc = NumHdrQc - 1; qc >= 0; qc--) begin
      if (hdr_drop[qc]) begin
        err_ovf_ctx_o = crd_err_ctx(qc);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar qc = 0; qc < NumHdrQc; qc++) begin : g_check
    `THC_ASSERT(unpack_stream_lanes_match,
                part_valid |-> $countones(lane_valid[qc]) == $countones(part.mask[qc]), clk_i,
                rst_ni)
  end

endmodule
