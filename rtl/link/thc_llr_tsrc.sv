// =============================================================================
// thc_llr_tsrc.sv : tunnel source, replay RAM reads for the survivor
// =============================================================================

`include "thc_assert.svh"

module thc_llr_tsrc #(
    parameter  int unsigned SeqW        = 8,
    parameter  int unsigned SlotW       = 952,
    parameter  int unsigned ReplayDepth = 256,
    parameter  int unsigned Plane       = 0,
    parameter  int unsigned FifoDepth   = 4,
    localparam int unsigned AddrW       = $clog2(ReplayDepth),
    localparam int unsigned CntW        = $clog2(FifoDepth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             tunnel_valid_i,
    input  logic [ SeqW-1:0] tunnel_from_i,
    input  logic [ SeqW-1:0] next_seq_i,
    input  logic             ram_free_i,
    output logic             busy_o,
    output logic             ram_read_o,
    output logic [AddrW-1:0] ram_addr_o,
    output logic [ SeqW-1:0] ram_seq_o,
    input  logic [SlotW-1:0] ram_rdata_i,
    output logic             out_valid_o,
    output logic [SlotW-1:0] out_slots_o,
    input  logic             out_ready_i,
    output logic             done_o,
    output logic [ SeqW-1:0] high_o,
    output logic             start_o,
    output logic [ SeqW-1:0] from_o,
    output logic [ SeqW-1:0] last_o
);

  typedef logic [SeqW-1:0] seq_t;

  localparam seq_t SeqOne = seq_t'(1);

  // tunnel header fields, at the positions of the plane-down body
  localparam int unsigned TypeW = 5;
  localparam logic [TypeW-1:0] TypePlaneDown = TypeW'(2);
  localparam int unsigned PlaneBit = 7;
  localparam int unsigned GoodLo = 8;
  localparam int unsigned TunnelBit = GoodLo + SeqW;
  localparam int unsigned LastLo = TunnelBit + 1;
  localparam int unsigned OutageLo = LastLo + SeqW;
  localparam int unsigned OutageW = 8;
  localparam logic [OutageW-1:0] OutageEmpty = 8'hFE;
  localparam int unsigned HeaderW = OutageLo + OutageW;
  // slots narrower than a header only occur in the retry proof, which never tunnels
  localparam int unsigned WideW = (SlotW > HeaderW) ? SlotW : HeaderW;

  typedef struct packed {
    logic             header;
    logic             last;
    logic [SlotW-1:0] slots;
  } entry_t;

  // ===========================================================================
  // Tunnel state
  // ===========================================================================

  logic              active_q;
  logic              finished_q;
  logic              header_q;
  logic              inflight_q;
  logic              inflight_last_q;
  seq_t              from_q;
  seq_t              last_q;
  seq_t              end_q;
  seq_t              ptr_q;
  seq_t              high_q;
  logic              done_q;
  logic              start;
  logic              read;
  logic              pop;
  logic              finish;
  logic   [CntW-1:0] fifo_count;
  logic   [CntW+1:0] committed;
  entry_t            fifo_out;

  // Route holds tunnel_valid_i until done_o. A drop before done_o abandons
  // the tunnel and empties the prefetch. The plane's own transmitter takes
  // no flit and replays none while the request stands (busy_o), also once
  // the plane has trained again, so that no flit is numbered after the last
  // sequence number is fixed and the RAM is free.
  assign busy_o = tunnel_valid_i;
  assign start = tunnel_valid_i && !active_q && !finished_q && ram_free_i;

  // Reads are issued only when the transmitter leaves the RAM alone, and
  // only with room in the prefetch for every word on its way.
  assign committed = (CntW + 2)'(fifo_count) + (CntW + 2)'(inflight_q) + (CntW + 2)'(header_q);
  assign read = active_q && tunnel_valid_i && ram_free_i && (ptr_q != end_q)
                && (committed < (CntW + 2)'(FifoDepth));

  assign ram_read_o = read;
  assign ram_addr_o = ptr_q[AddrW-1:0];
  assign ram_seq_o = ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= 1'b0;
      finished_q      <= 1'b0;
      header_q        <= 1'b0;
      inflight_q      <= 1'b0;
      inflight_last_q <= 1'b0;
      from_q          <= '0;
      last_q          <= '0;
      end_q           <= '0;
      ptr_q           <= '0;
      high_q          <= '0;
      done_q          <= 1'b0;
    end else begin
      inflight_q      <= read;
      inflight_last_q <= (ptr_q == last_q);
      done_q          <= finish;
      if (!tunnel_valid_i) begin
        active_q   <= 1'b0;
        finished_q <= 1'b0;
        header_q   <= 1'b0;
      end else if (start) begin
        active_q <= 1'b1;
        header_q <= 1'b1;
        from_q   <= tunnel_from_i;
        last_q   <= next_seq_i - SeqOne;
        end_q    <= next_seq_i;
        ptr_q    <= tunnel_from_i + SeqOne;
      end else begin
        if (header_q) begin
          header_q <= 1'b0;
        end
        if (read) begin
          ptr_q <= ptr_q + SeqOne;
        end
        if (finish) begin
          active_q   <= 1'b0;
          finished_q <= 1'b1;
        end
      end
      if (pop) begin
        high_q <= fifo_out.header ? from_q : high_q + SeqOne;
      end
    end
  end

  // ===========================================================================
  // Header and prefetch
  // ===========================================================================

  logic   [SlotW-1:0] header_slots;
  logic   [WideW-1:0] header_word;
  logic   [WideW-1:0] empty_word;
  logic   [WideW-1:0] read_word;
  logic               read_copy;
  logic   [SlotW-1:0] item_slots;
  logic   [WideW-1:0] out_word;
  entry_t             push_entry;
  logic               push;
  logic               fifo_valid;
  logic               fifo_ready;

  always_comb begin
    header_word               = '0;
    header_word[TypeW-1:0]    = TypePlaneDown;
    header_word[PlaneBit]     = 1'(Plane);
    header_word[GoodLo+:SeqW] = from_q;
    header_word[TunnelBit]    = 1'b1;
    header_word[LastLo+:SeqW] = last_q;
    header_slots              = header_word[SlotW-1:0];
  end

  // A tunnel header of this plane in the replay RAM is never a flit of this
  // plane's own. It is an item that this plane carried for the other plane,
  // a copy of that plane's header or empty item of a tunnel of this plane.
  // It goes as an empty item of the other plane, so the carrier's receiver
  // cannot take it for one of the carrier's own empty items, which end the
  // count of this tunnel. This plane's receiver counts it in the nested run
  // of the tunnel header that comes before it.
  always_comb begin
    empty_word                    = '0;
    empty_word[TypeW-1:0]         = TypePlaneDown;
    empty_word[PlaneBit]          = 1'(1 - Plane);
    empty_word[TunnelBit]         = 1'b1;
    empty_word[OutageLo+:OutageW] = OutageEmpty;
  end

  assign read_word = WideW'(ram_rdata_i);
  assign read_copy  = (read_word[TypeW-1:0] == TypePlaneDown) && read_word[TunnelBit]
                      && (read_word[PlaneBit] == 1'(Plane));
  assign item_slots = read_copy ? empty_word[SlotW-1:0] : ram_rdata_i;

  // the header goes in the cycle after the start, before any read returns
  assign push = active_q && tunnel_valid_i && (header_q || inflight_q);
  assign push_entry = header_q ?
      '{header: 1'b1, last: (from_q == last_q), slots: header_slots}
      : '{header: 1'b0, last: inflight_last_q, slots: item_slots};

  thc_fifo #(
      .Depth(FifoDepth),
      .Width($bits(entry_t))
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (!tunnel_valid_i || !active_q),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  (push_entry),
      .out_valid_o(fifo_valid),
      .out_ready_i(out_ready_i && active_q && tunnel_valid_i),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  assign out_valid_o = fifo_valid && active_q && tunnel_valid_i;
  assign out_slots_o = fifo_out.slots;
  assign pop         = out_valid_o && out_ready_i;
  assign finish      = pop && fifo_out.last;
  assign done_o      = done_q;
  assign high_o      = high_q;
  assign out_word    = WideW'(out_slots_o);
  assign start_o     = start;
  assign from_o      = tunnel_from_i;
  assign last_o      = next_seq_i - SeqOne;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT_INIT(tsrc_header_fits, SlotW >= LastLo + SeqW)
  `THC_ASSERT_INIT(tsrc_prefetch_depth, FifoDepth >= 3)
  `THC_ASSERT(tsrc_no_overflow, push |-> fifo_ready, clk_i, rst_ni)
  `THC_ASSERT(tsrc_header_alone, !(header_q && inflight_q), clk_i, rst_ni)
  `THC_ASSERT(tsrc_read_when_free, ram_read_o |-> ram_free_i, clk_i, rst_ni)
  `THC_ASSERT(tsrc_out_stable,
              out_valid_o && !out_ready_i |=> !tunnel_valid_i || (out_valid_o && $stable
              (out_slots_o)), clk_i, rst_ni)
  `THC_ASSERT(tsrc_done_once, done_o |=> !done_o, clk_i, rst_ni)
  // no item but the own header is a tunnel header of this plane
  `THC_ASSERT(
      tsrc_no_own_copy,
      out_valid_o && !fifo_out.header |-> !((out_word[TypeW-1:0] == TypePlaneDown) && out_word[TunnelBit] && (out_word[PlaneBit] == 1'(Plane))),
      clk_i, rst_ni)

endmodule
