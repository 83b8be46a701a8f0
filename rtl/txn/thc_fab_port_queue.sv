// =============================================================================
// thc_fab_port_queue.sv : multi-lane queue in flops
// =============================================================================

`include "thc_assert.svh"

module thc_fab_port_queue #(
    parameter  int unsigned Depth    = 16,
    parameter  int unsigned Width    = 8,
    parameter  int unsigned InLanes  = 2,
    parameter  int unsigned OutLanes = 2,
    parameter  bit          Packed   = 1'b0,
    parameter  bit          HeadReg  = 1'b0,
    localparam int unsigned CntW     = $clog2(Depth + 1),
    localparam int unsigned PopW     = $clog2(OutLanes + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic [ InLanes-1:0]            push_i,
    input  logic [ InLanes-1:0][Width-1:0] push_data_i,
    output logic [OutLanes-1:0]            head_valid_o,
    output logic [OutLanes-1:0][Width-1:0] head_o,
    input  logic [    PopW-1:0]            pop_i,
    output logic [    CntW-1:0]            count_o,
    output logic [    CntW-1:0]            space_o
);

  // A queue of one place still gets a one-bit pointer, masked to zero.
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] PtrMask = PtrW'(Depth - 1);

  // Wide queues are stored as several arrays of at most 4,096 bits, the
  // largest flop array that synthesis accepts. The last slice takes what is
  // left of the width.
  localparam int unsigned ArrayMaxBits = 4096;
  localparam int unsigned ArraySlices = (Depth * Width + ArrayMaxBits - 1) / ArrayMaxBits;
  localparam int unsigned SliceW = (Width + ArraySlices - 1) / ArraySlices;
  localparam int unsigned Slices = (Width + SliceW - 1) / SliceW;

  logic [   Width-1:0]           mem_q       [Depth];
  logic [    PtrW-1:0]           wr_ptr_q;
  logic [    PtrW-1:0]           rd_ptr_q;
  logic [    CntW-1:0]           count_q;
  logic [    CntW-1:0]           push_count;
  logic [    CntW-1:0]           pop_count;
  logic [ 2**PopW-1:0][PtrW-1:0] rd_ptr_next;
  logic [ 2**PopW-1:0][CntW-1:0] count_next;
  logic [ InLanes-1:0][PtrW-1:0] lane_slot;
  logic [OutLanes-1:0][PtrW-1:0] head_slot;

  // ===========================================================================
  // Lane placement
  // ===========================================================================

  // Pushed lanes need not be contiguous: each takes the next free slot. With
  // Packed set the pushes are known to start at lane 0, so the slot of a lane
  // is fixed by the write pointer alone and the pushes only enable it.
  always_comb begin
    push_count = '0;
    for (int unsigned lane = 0; lane < InLanes; lane++) begin
      lane_slot[lane] = PtrMask & (Packed ? wr_ptr_q + PtrW'(lane) : wr_ptr_q + push_count[PtrW-1:0]);
      if (push_i[lane]) begin
        push_count = push_count + 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < OutLanes; lane++) begin
      head_slot[lane] = PtrMask & (rd_ptr_q + PtrW'(lane));
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  // A narrow queue is one array. The slices of a wide one are joined again
  // into whole rows (mem_q), which the head window reads.
  if (Slices == 1) begin : g_whole
    always_ff @(posedge clk_i) begin
      for (int unsigned lane = 0; lane < InLanes; lane++) begin
        if (push_i[lane]) begin
          mem_q[lane_slot[lane]] <= push_data_i[lane];
        end
      end
    end
  end else begin : g_sliced
    for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
      localparam int unsigned Low = slice * SliceW;
      localparam int unsigned Bits = (slice == Slices - 1) ? Width - Low : SliceW;

      logic [Bits-1:0] slice_q[Depth];

      always_ff @(posedge clk_i) begin
        for (int unsigned lane = 0; lane < InLanes; lane++) begin
          if (push_i[lane]) begin
            slice_q[lane_slot[lane]] <= push_data_i[lane][Low+:Bits];
          end
        end
      end

      for (genvar row = 0; row < Depth; row++) begin : g_row
        assign mem_q[row][Low+:Bits] = slice_q[row];
      end
    end
  end

  // ===========================================================================
  // Head window
  // ===========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < OutLanes; lane++) begin
      head_valid_o[lane] = CntW'(lane) < count_q;
    end
  end

  // With HeadReg set the window is a copy of the oldest entries in flops, so
  // the consumer's decode and ready start from registers. Its next value is
  // formed for every pop count from the array, the window and the pushes,
  // and the late pop only selects one.
  if (HeadReg) begin : g_head_reg
    logic [  OutLanes-1:0][Width-1:0] window_q;
    logic [  OutLanes-1:0][Width-1:0] window_d;
    logic [   InLanes-1:0][Width-1:0] pushed;
    logic [2*OutLanes-1:0][Width-1:0] ahead;

    // pushes of the cycle in queue order
    always_comb begin
      logic [CntW-1:0] rank;
      rank   = '0;
      pushed = '0;
      for (int unsigned lane = 0; lane < InLanes; lane++) begin
        if (Packed) begin
          pushed[lane] = push_data_i[lane];
        end else if (push_i[lane]) begin
          pushed[rank] = push_data_i[lane];
          rank         = rank + 1'b1;
        end
      end
    end

    // entries from the read pointer on, as they stand after the pushes
    always_comb begin
      for (int unsigned place = 0; place < 2 * OutLanes; place++) begin
        ahead[place] = (place < OutLanes) ? window_q[place % OutLanes]
                                          : mem_q[PtrMask & (rd_ptr_q + PtrW'(place))];
        for (int unsigned rank = 0; rank < InLanes; rank++) begin
          if (32'(count_q) + rank == place) begin
            ahead[place] = pushed[rank];
          end
        end
      end
    end

    always_comb begin
      window_d = window_q;
      for (int unsigned pop = 0; pop <= OutLanes; pop++) begin
        if (32'(pop_i) == pop) begin
          for (int unsigned lane = 0; lane < OutLanes; lane++) begin
            window_d[lane] = ahead[pop+lane];
          end
        end
      end
    end

    // payload needs no reset, the count guards it
    always_ff @(posedge clk_i) begin
      window_q <= window_d;
    end

    assign head_o = window_q;

    for (genvar lane = 0; lane < OutLanes; lane++) begin : g_check
      `THC_ASSERT(fab_queue_window_copy,
                  CntW'(lane) < count_q |-> window_q[lane] == mem_q[head_slot[lane]], clk_i, rst_ni)
    end
  end else begin : g_head_array
    always_comb begin
      for (int unsigned lane = 0; lane < OutLanes; lane++) begin
        head_o[lane] = mem_q[head_slot[lane]];
      end
    end
  end

  // The pop count comes late from the consumer, so every outcome is formed
  // ahead and the count only selects one.
  always_comb begin
    pop_count           = '0;
    pop_count[PopW-1:0] = pop_i;
    for (int unsigned pop = 0; pop <= OutLanes; pop++) begin
      rd_ptr_next[pop] = PtrMask & (rd_ptr_q + PtrW'(pop));
      count_next[pop]  = count_q + push_count - CntW'(pop);
    end
    for (int unsigned pop = OutLanes + 1; pop < 2 ** PopW; pop++) begin
      rd_ptr_next[pop] = rd_ptr_q;
      count_next[pop]  = count_q + push_count;
    end
  end

  assign count_o = count_q;
  assign space_o = CntW'(Depth) - count_q;

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= PtrMask & (wr_ptr_q + push_count[PtrW-1:0]);
      rd_ptr_q <= rd_ptr_next[pop_i];
      count_q  <= count_next[pop_i];
    end
  end

  // A queue shallower than its push lanes relies on the overflow check.
  `THC_ASSERT_INIT(fab_queue_depth_pow2, (Depth & (Depth - 1)) == 0 && Depth >= OutLanes)
  `THC_ASSERT_INIT(fab_queue_slice_bits, Depth * SliceW <= ArrayMaxBits)
  `THC_ASSERT(fab_queue_no_overflow, flush_i || push_count <= space_o, clk_i, rst_ni)
  `THC_ASSERT(fab_queue_no_underflow, flush_i || pop_count <= count_q, clk_i, rst_ni)
  `THC_ASSERT(fab_queue_packed, !Packed || (push_i & (push_i + 1'b1)) == '0, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(fab_queue_control_known, {push_i, pop_i, flush_i}, clk_i, rst_ni)

endmodule
