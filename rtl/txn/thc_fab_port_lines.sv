// =============================================================================
// thc_fab_port_lines.sv : multi-lane queue in RAM banks
// =============================================================================

`include "thc_assert.svh"

// Slot s sits in bank s mod Lanes, so the pushes or fetches of one cycle never
// meet in one bank. Fetched entries wait in a small buffer in flops, which
// gives the head window from a short mux. A push is at the head three cycles
// later, or in the next cycle while the banks and the reads are empty. With
// Packed set the pushes start at lane 0, so each lane's bank is fixed by the
// write pointer alone.
module thc_fab_port_lines #(
    parameter  int unsigned Depth  = 16,
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Lanes  = 2,
    parameter  bit          Packed = 1'b0,
    localparam int unsigned CntW   = $clog2(Depth + 1),
    localparam int unsigned PopW   = $clog2(Lanes + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic [Lanes-1:0]            push_i,
    input  logic [Lanes-1:0][Width-1:0] push_data_i,
    output logic [Lanes-1:0]            head_valid_o,
    output logic [Lanes-1:0][Width-1:0] head_o,
    input  logic [ PopW-1:0]            pop_i,
    output logic [ CntW-1:0]            count_o,
    output logic [ CntW-1:0]            space_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned BankW = $clog2(Lanes);
  localparam int unsigned RowW = PtrW - BankW;
  localparam int unsigned BufDepth = 2 * Lanes;
  localparam int unsigned BufPtrW = PopW;  // log2 of BufDepth for two or four lanes
  localparam int unsigned BufCntW = BufPtrW + 1;

  logic [   PtrW-1:0]            wr_ptr_q;
  logic [   PtrW-1:0]            fetch_ptr_q;
  logic [   CntW-1:0]            count_q;
  logic [   CntW-1:0]            unfetched_q;
  logic [   PopW-1:0]            inflight_q;
  logic [  BankW-1:0]            inflight_bank_q;
  logic [  Width-1:0]            buf_q           [BufDepth];
  logic [BufPtrW-1:0]            buf_rd_q;
  logic [BufPtrW-1:0]            buf_wr_q;
  logic [BufCntW-1:0]            buf_count_q;

  logic [   CntW-1:0]            push_count;
  logic [   CntW-1:0]            pop_count;
  logic                          bypass;
  logic [  Lanes-1:0][ PtrW-1:0] push_slot;
  logic [   PopW-1:0]            fetch;
  logic [  Lanes-1:0]            bank_we;
  logic [  Lanes-1:0][ RowW-1:0] bank_waddr;
  logic [  Lanes-1:0][Width-1:0] bank_wdata;
  logic [  Lanes-1:0]            bank_re;
  logic [  Lanes-1:0][ RowW-1:0] bank_raddr;
  logic [  Lanes-1:0][Width-1:0] bank_rdata;

  // ===========================================================================
  // Bypass
  // ===========================================================================

  // With no entry in the banks or in flight, pushes are written straight into
  // the buffer behind the entries already there, which saves the bank write
  // and the fetch. The select uses registered counts only, and the buffer
  // must have room for a full push.
  assign bypass = (unfetched_q == '0) && (inflight_q == '0) && (buf_count_q <= BufCntW'(Lanes));

  // ===========================================================================
  // Write side
  // ===========================================================================

  always_comb begin
    push_count = '0;
    bank_we    = '0;
    bank_waddr = '0;
    bank_wdata = push_data_i;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic [PtrW-1:0] slot;
      push_slot[lane] = Packed ? PtrW'(lane) : push_count[PtrW-1:0];
      slot            = wr_ptr_q + push_slot[lane];
      if (push_i[lane]) begin
        if (!bypass) begin
          bank_we[slot[BankW-1:0]]    = 1'b1;
          bank_waddr[slot[BankW-1:0]] = slot[PtrW-1:BankW];
          bank_wdata[slot[BankW-1:0]] = push_data_i[lane];
        end
        push_count = push_count + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Fetch into the buffer
  // ===========================================================================

  // The buffer space counts reads in flight. A slot written in this cycle is
  // not fetched before the next one, because the RAM returns the old word.
  always_comb begin
    logic [BufCntW:0] room;
    room  = (BufCntW + 1)'(BufDepth) - (BufCntW + 1)'(buf_count_q) - (BufCntW + 1)'(inflight_q);
    fetch = PopW'(Lanes);
    if (unfetched_q < CntW'(Lanes)) begin
      fetch = PopW'(unfetched_q);
    end
    if (room < (BufCntW + 1)'(fetch)) begin
      fetch = PopW'(room);
    end
    if (flush_i) begin
      fetch = '0;
    end
    bank_re    = '0;
    bank_raddr = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic [PtrW-1:0] slot;
      slot = fetch_ptr_q + PtrW'(lane);
      if (PopW'(lane) < fetch) begin
        bank_re[slot[BankW-1:0]]    = 1'b1;
        bank_raddr[slot[BankW-1:0]] = slot[PtrW-1:BankW];
      end
    end
  end

  for (genvar bank = 0; bank < Lanes; bank++) begin : g_bank
    thc_ram_1r1w #(
        .Depth(Depth / Lanes),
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
  // Buffer and head window
  // ===========================================================================

  // A bypass happens only with no read in flight, so the two writes never
  // meet.
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (PopW'(lane) < inflight_q) begin
        buf_q[buf_wr_q+BufPtrW'(lane)] <= bank_rdata[inflight_bank_q+BankW'(lane)];
      end
      if (bypass && push_i[lane]) begin
        buf_q[buf_wr_q+BufPtrW'(push_slot[lane])] <= push_data_i[lane];
      end
    end
  end

  always_comb begin
    pop_count           = '0;
    pop_count[PopW-1:0] = pop_i;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      head_valid_o[lane] = BufCntW'(lane) < buf_count_q;
      head_o[lane]       = buf_q[buf_rd_q+BufPtrW'(lane)];
    end
  end

  assign count_o = count_q;
  assign space_o = CntW'(Depth) - count_q;

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q        <= '0;
      fetch_ptr_q     <= '0;
      count_q         <= '0;
      unfetched_q     <= '0;
      inflight_q      <= '0;
      inflight_bank_q <= '0;
      buf_rd_q        <= '0;
      buf_wr_q        <= '0;
      buf_count_q     <= '0;
    end else if (flush_i) begin
      wr_ptr_q        <= '0;
      fetch_ptr_q     <= '0;
      count_q         <= '0;
      unfetched_q     <= '0;
      inflight_q      <= '0;
      inflight_bank_q <= '0;
      buf_rd_q        <= '0;
      buf_wr_q        <= '0;
      buf_count_q     <= '0;
    end else begin
      count_q         <= count_q + push_count - pop_count;
      fetch_ptr_q     <= fetch_ptr_q + PtrW'(fetch);
      inflight_q      <= fetch;
      inflight_bank_q <= fetch_ptr_q[BankW-1:0];
      buf_rd_q        <= buf_rd_q + pop_i;
      if (bypass) begin
        buf_wr_q    <= buf_wr_q + BufPtrW'(push_count);
        buf_count_q <= buf_count_q + BufCntW'(push_count) - BufCntW'(pop_i);
      end else begin
        wr_ptr_q    <= wr_ptr_q + push_count[PtrW-1:0];
        unfetched_q <= unfetched_q + push_count - CntW'(fetch);
        buf_wr_q    <= buf_wr_q + inflight_q;
        buf_count_q <= buf_count_q + BufCntW'(inflight_q) - BufCntW'(pop_i);
      end
    end
  end

  `THC_ASSERT_INIT(lines_shape,
                   (Depth & (Depth - 1)) == 0 && (Lanes == 2 || Lanes == 4) && Depth >= 4 * Lanes)
  `THC_ASSERT(lines_no_overflow, flush_i || push_count <= space_o, clk_i, rst_ni)
  `THC_ASSERT(lines_no_underflow, flush_i || pop_count <= CntW'(buf_count_q), clk_i, rst_ni)
  `THC_ASSERT(lines_buffer_bound, 32'(buf_count_q) + 32'(inflight_q) <= BufDepth, clk_i, rst_ni)
  `THC_ASSERT(lines_bypass_at_head,
              bypass && push_i != '0 && buf_count_q == '0 && !flush_i |=> head_valid_o[0], clk_i,
              rst_ni)
  `THC_ASSERT(lines_packed, !Packed || (push_i & (push_i + 1'b1)) == '0, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(lines_control_known, {push_i, pop_i, flush_i}, clk_i, rst_ni)

endmodule
