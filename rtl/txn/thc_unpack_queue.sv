// =============================================================================
// thc_unpack_queue.sv : banked receive queue in RAM
// =============================================================================

`include "thc_assert.svh"

module thc_unpack_queue #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 8,
    parameter int unsigned Banks = 4,
    parameter int unsigned OutLanes = 2,
    localparam int unsigned CntW = $clog2(Depth + 1),
    localparam int unsigned TakeW = $clog2(OutLanes + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    // one flit's messages of this class, from lane 0 up
    input  logic [   Banks-1:0]            in_valid_i,
    input  logic [   Banks-1:0][Width-1:0] in_data_i,
    output logic                           in_drop_o,
    // consumer
    output logic [OutLanes-1:0]            out_valid_o,
    output logic [OutLanes-1:0][Width-1:0] out_data_o,
    input  logic [OutLanes-1:0]            out_ready_i,
    output logic [   TakeW-1:0]            taken_o,
    output logic [    CntW-1:0]            count_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned BankShift = $clog2(Banks);
  localparam int unsigned RowDepth = Depth / Banks;
  // A queue of one row per bank still gets two-row RAMs, row 1 unused.
  localparam int unsigned RamRows = (RowDepth > 1) ? RowDepth : 2;
  localparam int unsigned RowW = $clog2(RamRows);
  localparam int unsigned InW = $clog2(Banks + 1);
  localparam int unsigned BufDepth = 4 * OutLanes;
  localparam int unsigned BufPtrW = $clog2(BufDepth);
  localparam int unsigned BufCntW = $clog2(BufDepth + 1);

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CntW-1:0] free_q;
  logic [TakeW-1:0] taken_q;
  logic [CntW-1:0] free_now;
  logic [CntW-1:0] ram_cnt_q;
  logic [TakeW-1:0] inflight_q;
  logic [PtrW-1:0] inflight_ptr_q;
  logic [InW-1:0] in_count;
  logic [CntW-1:0] free_without_in;
  logic [CntW-1:0] free_with_in;
  logic [CntW-1:0] ram_without_in;
  logic [CntW-1:0] ram_with_in;
  logic [BufCntW-1:0] buf_in;
  logic accept;
  logic bypass;
  logic [TakeW-1:0] fetch;
  logic [TakeW-1:0] take;

  logic [Banks-1:0] bank_we;
  logic [Banks-1:0][RowW-1:0] bank_waddr;
  logic [Banks-1:0][Width-1:0] bank_wdata;
  logic [Banks-1:0] bank_re;
  logic [Banks-1:0][RowW-1:0] bank_raddr;
  logic [Banks-1:0][Width-1:0] bank_rdata;

  logic [Width-1:0] buf_q[BufDepth];
  logic [BufPtrW-1:0] buf_wr_q;
  logic [BufPtrW-1:0] buf_rd_q;
  logic [BufCntW-1:0] buf_cnt_q;

  function automatic logic [BankW-1:0] bank_of(logic [PtrW-1:0] ptr);
    return BankW'(ptr & PtrW'(Banks - 1));
  endfunction

  function automatic logic [RowW-1:0] row_of(logic [PtrW-1:0] ptr);
    return RowW'(ptr >> BankShift);
  endfunction

  // ===========================================================================
  // Write side
  // ===========================================================================

  // Messages past the credited space are dropped whole and flagged.
  always_comb begin
    in_count = '0;
    for (int unsigned lane = 0; lane < Banks; lane++) begin
      if (in_valid_i[lane]) begin
        in_count = in_count + 1'b1;
      end
    end
  end

  // Messages taken in the last cycle are added here instead of into free_q,
  // because the take count arrives late through the consumers' ready.
  assign free_now = free_q + CntW'(taken_q);
  assign accept = free_now >= CntW'(in_count);
  assign in_drop_o = (in_count != '0) && !accept;

  // With nothing in the banks or in flight, a flit part is written straight
  // into the output buffer, which saves the bank write and the fetch. The
  // select uses registered counts only, and the buffer must have room for a
  // whole part.
  assign bypass = (ram_cnt_q == '0) && (inflight_q == '0) &&
      (buf_cnt_q <= BufCntW'(BufDepth - Banks));

  // lane k goes to bank (wr_ptr + k) mod Banks
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      logic [BankW-1:0] lane;
      logic [  InW-1:0] lane_count;
      lane = BankW'(bank) - bank_of(wr_ptr_q);
      lane_count = '0;
      lane_count[BankW-1:0] = lane;
      bank_we[bank] = accept && !bypass && (lane_count < in_count);
      bank_waddr[bank] = row_of(wr_ptr_q);
      if (RowDepth > 1 && BankW'(bank) < bank_of(wr_ptr_q)) begin
        bank_waddr[bank] = bank_waddr[bank] + 1'b1;
      end
      bank_wdata[bank] = in_data_i[lane];
    end
  end

  // ===========================================================================
  // Fetch into the output buffer
  // ===========================================================================

  // Space counts reads still in flight, so the buffer never overflows.
  always_comb begin
    logic [BufCntW:0] space;
    space = (BufCntW + 1)'(BufDepth) - (BufCntW + 1)'(buf_cnt_q) - (BufCntW + 1)'(inflight_q);
    fetch = TakeW'(OutLanes);
    if (ram_cnt_q < CntW'(fetch)) begin
      fetch = TakeW'(ram_cnt_q);
    end
    if (space < (BufCntW + 1)'(fetch)) begin
      fetch = TakeW'(space);
    end
  end

  always_comb begin
    bank_re    = '0;
    bank_raddr = '0;
    for (int unsigned lane = 0; lane < OutLanes; lane++) begin
      logic [PtrW-1:0] ptr;
      ptr = rd_ptr_q + PtrW'(lane);
      if (TakeW'(lane) < fetch) begin
        bank_re[bank_of(ptr)]    = 1'b1;
        bank_raddr[bank_of(ptr)] = row_of(ptr);
      end
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    thc_ram_1r1w #(
        .Depth(RamRows),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (bank_we[bank]),
        .waddr_i(bank_waddr[bank]),
        .wdata_i(bank_wdata[bank]),
        .re_i   (bank_re[bank]),
        .raddr_i(bank_raddr[bank]),
        .rdata_o(bank_rdata[bank])
    );
  end

  // ===========================================================================
  // Output buffer
  // ===========================================================================

  always_comb begin
    take = '0;
    for (int unsigned lane = 0; lane < OutLanes; lane++) begin
      out_valid_o[lane] = BufCntW'(lane) < buf_cnt_q;
      out_data_o[lane]  = buf_q[buf_rd_q+BufPtrW'(lane)];
      if (out_valid_o[lane] && out_ready_i[lane] && TakeW'(lane) == take) begin
        take = take + 1'b1;
      end
    end
  end

  assign taken_o = take;
  assign count_o = CntW'(Depth) - free_now;

  // A bypass happens only with no read in flight, so the two writes never
  // meet.
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < OutLanes; lane++) begin
      if (TakeW'(lane) < inflight_q) begin
        buf_q[buf_wr_q+BufPtrW'(lane)] <= bank_rdata[bank_of(inflight_ptr_q+PtrW'(lane))];
      end
    end
    for (int unsigned lane = 0; lane < Banks; lane++) begin
      if (accept && bypass && in_valid_i[lane]) begin
        buf_q[buf_wr_q+BufPtrW'(lane)] <= in_data_i[lane];
      end
    end
  end

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================

  // Both values are formed before the space check settles, which then only
  // selects one.
  assign free_without_in = free_now;
  assign free_with_in    = free_now - CntW'(in_count);
  assign ram_without_in  = ram_cnt_q - CntW'(fetch);
  assign ram_with_in     = ram_without_in + CntW'(in_count);
  assign buf_in          = (accept && bypass) ? BufCntW'(in_count) : BufCntW'(inflight_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      free_q         <= CntW'(Depth);
      taken_q        <= '0;
      ram_cnt_q      <= '0;
      inflight_q     <= '0;
      inflight_ptr_q <= '0;
      buf_wr_q       <= '0;
      buf_rd_q       <= '0;
      buf_cnt_q      <= '0;
    end else if (flush_i) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      free_q         <= CntW'(Depth);
      taken_q        <= '0;
      ram_cnt_q      <= '0;
      inflight_q     <= '0;
      inflight_ptr_q <= '0;
      buf_wr_q       <= '0;
      buf_rd_q       <= '0;
      buf_cnt_q      <= '0;
    end else begin
      if (accept && !bypass) begin
        wr_ptr_q <= wr_ptr_q + PtrW'(in_count);
      end
      rd_ptr_q       <= rd_ptr_q + PtrW'(fetch);
      free_q         <= accept ? free_with_in : free_without_in;
      taken_q        <= take;
      ram_cnt_q      <= (accept && !bypass) ? ram_with_in : ram_without_in;
      inflight_q     <= fetch;
      inflight_ptr_q <= rd_ptr_q;
      buf_wr_q       <= buf_wr_q + BufPtrW'(buf_in);
      buf_rd_q       <= buf_rd_q + BufPtrW'(take);
      buf_cnt_q      <= buf_cnt_q + buf_in - BufCntW'(take);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT_INIT(unpack_queue_banks,
                   (Banks & (Banks - 1)) == 0 && OutLanes <= Banks && Banks <= BufDepth)
  `THC_ASSERT_INIT(unpack_queue_depth, (Depth & (Depth - 1)) == 0 && Depth >= Banks)
  `THC_ASSERT(unpack_queue_free_range, free_now <= CntW'(Depth), clk_i, rst_ni)
  `THC_ASSERT(unpack_queue_buf_range, buf_cnt_q <= BufCntW'(BufDepth), clk_i, rst_ni)
  `THC_ASSERT(unpack_queue_bypass_at_head,
              accept && bypass && in_valid_i[0] && buf_cnt_q == '0 && !flush_i |=> out_valid_o[0],
              clk_i, rst_ni)
  `THC_ASSERT(unpack_queue_drop_flagged, (in_count != '0) && !accept |-> in_drop_o, clk_i, rst_ni)
  `THC_ASSERT(unpack_queue_in_contiguous, (in_valid_i & (in_valid_i + 1'b1)) == '0, clk_i, rst_ni)
  `THC_ASSERT(unpack_queue_ready_in_order, (out_ready_i & (out_ready_i + 1'b1)) == '0, clk_i,
              rst_ni)
  `THC_ASSERT(unpack_queue_valid_held, out_valid_o[0] && !out_ready_i[0] |=> out_valid_o[0] || $past
                                       (flush_i), clk_i, rst_ni)
  `THC_ASSERT(unpack_queue_data_held, out_valid_o[0] && !out_ready_i[0] && !flush_i |=> $stable
                                      (out_data_o[0]), clk_i, rst_ni)

endmodule
