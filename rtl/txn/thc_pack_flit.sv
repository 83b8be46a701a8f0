// =============================================================================
// thc_pack_flit.sv : flit builder of one plane
// =============================================================================

`include "thc_assert.svh"

module thc_pack_flit
  import thc_pkg::*;
  import thc_txn_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       flush_i,
    // streams
    input  logic         [NumStreams-1:0]                              stream_en_i,
    input  txn_msg_t     [NumStreams-1:0][NumHdrQc-1:0][HdrWindow-1:0] hdr_head_i,
    input  logic         [NumStreams-1:0][NumHdrQc-1:0][HdrWindow-1:0] hdr_avail_i,
    output logic         [NumStreams-1:0][NumHdrQc-1:0][          2:0] hdr_pop_o,
    input  txn_dat_t     [NumStreams-1:0][         1:0]                dat_head_i,
    input  logic         [NumStreams-1:0][         1:0]                dat_avail_i,
    output logic         [NumStreams-1:0][         1:0]                dat_pop_o,
    input  credit_body_t [NumStreams-1:0]                              crd_body_i,
    input  logic         [NumStreams-1:0]                              crd_pend_i,
    input  logic         [NumStreams-1:0]                              crd_urgent_i,
    output logic         [NumStreams-1:0]                              crd_take_o,
    // plane-down report
    input  logic                                                       pdown_valid_i,
    input  pdown_body_t                                                pdown_i,
    output logic                                                       pdown_ready_o,
    // to link retry
    output logic                                                       tx_valid_o,
    output slots_t                                                     tx_slots_o,
    input  logic                                                       tx_ready_i
);

  // ===========================================================================
  // Header groups in priority order
  // ===========================================================================

  localparam int unsigned GPdown = 0;
  localparam int unsigned GCrdHi0 = 1;
  localparam int unsigned GCrdHi1 = 2;
  localparam int unsigned GDat = 3;
  localparam int unsigned GRsp0 = 4;
  localparam int unsigned GRsp1 = 5;
  localparam int unsigned GSnp0 = 6;
  localparam int unsigned GSnp1 = 7;
  localparam int unsigned GReq0 = 8;
  localparam int unsigned GReq1 = 9;
  localparam int unsigned GCrdLo0 = 10;
  localparam int unsigned GCrdLo1 = 11;

  localparam int unsigned NumGroups = 12;
  localparam int unsigned NumDatCand = 2 * NumStreams;
  localparam int unsigned PrefixLevels = $clog2(NumGroups);

  logic                         turn_q;
  logic   [           1:0]      dat_rr_q;
  logic   [NumStreams-1:0]      order;
  logic   [ NumGroups-1:0][3:0] demand;
  logic   [ NumGroups-1:0][3:0] used_before;
  logic   [ NumGroups-1:0][3:0] owner;
  logic   [ NumGroups-1:0][2:0] base;
  logic   [ NumGroups-1:0][2:0] alloc;
  logic   [NumDatCand-1:0]      dat_cand;
  logic   [           1:0]      dat_pick;
  logic                         dat_any;
  logic                         load;
  logic                         any_hdr;
  slots_t                       slots;
  logic                         tx_valid_q;
  slots_t                       tx_slots_q;

  // first and second stream alternate from flit to flit
  assign order[0] = turn_q;
  assign order[1] = ~turn_q;

  // ===========================================================================
  // Data candidate
  // ===========================================================================

  // candidate index is {stream, pool}
  always_comb begin
    for (int unsigned cand = 0; cand < NumDatCand; cand++) begin
      dat_cand[cand] = stream_en_i[cand/2] && dat_avail_i[cand/2][cand%2];
    end
    dat_any  = (dat_cand != '0);
    dat_pick = dat_rr_q;
    for (int unsigned step = NumDatCand; step > 0; step--) begin
      if (dat_cand[dat_rr_q+2'(step-1)]) begin
        dat_pick = dat_rr_q + 2'(step - 1);
      end
    end
  end

  // ===========================================================================
  // Slot allocation
  // ===========================================================================

  // Counts are thermometer codes (bit i set when the count exceeds i), so
  // the saturating running sum over the groups is two gate levels a group.
  function automatic logic [3:0] therm_add(logic [3:0] a, logic [3:0] b);
    logic [3:0] sum;
    for (int unsigned i = 0; i < 4; i++) begin
      sum[i] = a[i] | b[i];
      for (int unsigned j = 1; j <= i; j++) begin
        sum[i] = sum[i] | (a[j-1] & b[i-j]);
      end
    end
    return sum;
  endfunction

  function automatic logic [2:0] therm_count(logic [3:0] therm);
    return 3'(therm[0]) + 3'(therm[1]) + 3'(therm[2]) + 3'(therm[3]);
  endfunction

  always_comb begin
    logic [NumGroups-1:0][3:0] used;
    demand = '0;
    demand[GPdown] = {3'b000, pdown_valid_i};
    demand[GDat] = {3'b000, dat_any};
    for (int unsigned rank = 0; rank < NumStreams; rank++) begin
      logic stream;
      stream = order[rank];
      demand[GCrdHi0+rank] = {3'b000, stream_en_i[stream] && crd_urgent_i[stream]};
      demand[GCrdLo0+rank] = {
        3'b000, stream_en_i[stream] && crd_pend_i[stream] && !crd_urgent_i[stream]
      };
      if (stream_en_i[stream]) begin
        demand[GRsp0+rank] = hdr_avail_i[stream][QcRsp];
        demand[GSnp0+rank] = hdr_avail_i[stream][QcSnp];
        demand[GReq0+rank] = hdr_avail_i[stream][QcReq];
      end
    end

    // The saturating sum is associative, so the running sums are formed
    // as a parallel prefix in log2(NumGroups) levels instead of a chain.
    for (int unsigned group = 0; group < NumGroups; group++) begin
      used[group] = demand[group];
    end
    for (int unsigned level = 0; level < PrefixLevels; level++) begin
      for (int unsigned group = 0; group < NumGroups; group++) begin
        if (((group >> level) & 1) != 0) begin
          used[group] = therm_add(used[((group>>level)<<level)-1], used[group]);
        end
      end
    end

    for (int unsigned group = 0; group < NumGroups; group++) begin
      used_before[group] = (group == 0) ? '0 : used[group-1];
      owner[group]       = used[group] & ~used_before[group];
      base[group]        = therm_count(used_before[group]);
      alloc[group]       = therm_count(owner[group]);
    end
  end

  assign any_hdr = (demand != '0);
  assign load    = any_hdr && (!tx_valid_q || tx_ready_i);

  // ===========================================================================
  // Header slots and data slot
  // ===========================================================================

  always_comb begin
    logic stream;
    stream = 1'b0;
    slots.data = dat_head_i[dat_pick[1]][dat_pick[0]].data;
    if (!dat_any || alloc[GDat] == '0) begin
      slots.data = '0;
    end
    for (int unsigned slot = 0; slot < NumHdrSlots; slot++) begin
      slots.hdr[slot] = '0;
      for (int unsigned group = 0; group < NumGroups; group++) begin
        if (owner[group][slot]) begin
          logic [1:0] elem;
          elem = 2'(3'(slot) - base[group]);
          unique case (group)
            GPdown: begin
              slots.hdr[slot].mtype      = MSG_PLANE_DOWN;
              slots.hdr[slot].body.pdown = pdown_i;
            end
            GCrdHi0, GCrdHi1, GCrdLo0, GCrdLo1: begin
              stream = (group == GCrdHi0 || group == GCrdLo0) ? order[0] : order[1];
              slots.hdr[slot].mtype = MSG_CREDIT;
              slots.hdr[slot].stream = stream;
              slots.hdr[slot].body.credit = crd_body_i[stream];
            end
            GDat: begin
              slots.hdr[slot] = hdr_of(dat_head_i[dat_pick[1]][dat_pick[0]].msg, dat_pick[1], 1'b1);
            end
            GRsp0, GRsp1: begin
              stream = (group == GRsp0) ? order[0] : order[1];
              slots.hdr[slot] = hdr_of(hdr_head_i[stream][QcRsp][elem], stream, 1'b0);
            end
            GSnp0, GSnp1: begin
              stream = (group == GSnp0) ? order[0] : order[1];
              slots.hdr[slot] = hdr_of(hdr_head_i[stream][QcSnp][elem], stream, 1'b0);
            end
            GReq0, GReq1: begin
              stream = (group == GReq0) ? order[0] : order[1];
              slots.hdr[slot] = hdr_of(hdr_head_i[stream][QcReq][elem], stream, 1'b0);
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  // ===========================================================================
  // Pops
  // ===========================================================================

  always_comb begin
    hdr_pop_o     = '0;
    dat_pop_o     = '0;
    crd_take_o    = '0;
    pdown_ready_o = load && pdown_valid_i;
    if (load) begin
      for (int unsigned rank = 0; rank < NumStreams; rank++) begin
        hdr_pop_o[order[rank]][QcRsp] = alloc[GRsp0+rank];
        hdr_pop_o[order[rank]][QcSnp] = alloc[GSnp0+rank];
        hdr_pop_o[order[rank]][QcReq] = alloc[GReq0+rank];
        crd_take_o[order[rank]] = (alloc[GCrdHi0+rank] != '0) || (alloc[GCrdLo0+rank] != '0);
      end
      if (alloc[GDat] != '0) begin
        dat_pop_o[dat_pick[1]][dat_pick[0]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Flit register
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q <= 1'b0;
      turn_q     <= 1'b0;
      dat_rr_q   <= '0;
    end else if (flush_i) begin
      tx_valid_q <= 1'b0;
      turn_q     <= 1'b0;
      dat_rr_q   <= '0;
    end else begin
      if (load) begin
        tx_valid_q <= 1'b1;
        turn_q     <= ~turn_q;
      end else if (tx_ready_i) begin
        tx_valid_q <= 1'b0;
      end
      if (load && alloc[GDat] != '0) begin
        dat_rr_q <= dat_pick + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      tx_slots_q <= slots;
    end
  end

  assign tx_valid_o = tx_valid_q;
  assign tx_slots_o = tx_slots_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [2:0] data_headers;

  always_comb begin
    data_headers = '0;
    for (int unsigned slot = 0; slot < NumHdrSlots; slot++) begin
      data_headers = data_headers + 3'(tx_slots_o.hdr[slot].has_data);
    end
  end


  `THC_ASSERT(flit_one_data_header, tx_valid_o |-> data_headers <= 3'd1, clk_i, rst_ni)
  `THC_ASSERT(flit_not_empty, tx_valid_o |-> tx_slots_o.hdr[0].mtype != MSG_NONE, clk_i, rst_ni)
  `THC_ASSERT(flit_valid_stable, tx_valid_o && !tx_ready_i |=> tx_valid_o || $past(flush_i), clk_i,
              rst_ni)
  `THC_ASSERT(flit_data_stable, tx_valid_o && !tx_ready_i && !flush_i |=> $stable(tx_slots_o),
              clk_i, rst_ni)
  `THC_ASSERT(pdown_ready_needs_valid, pdown_ready_o |-> pdown_valid_i, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(flit_ready_known, tx_ready_i, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(flit_valid_known, tx_valid_o, clk_i, rst_ni)

endmodule
