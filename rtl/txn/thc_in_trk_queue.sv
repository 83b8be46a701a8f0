// =============================================================================
// thc_in_trk_queue.sv : multi-lane queue in flops
// =============================================================================

`include "thc_assert.svh"

// Valid push lanes need not be contiguous. They are written in lane order
// behind the tail. The head window shows the oldest OutLanes entries.
module thc_in_trk_queue #(
    parameter  int unsigned Depth    = 8,
    parameter  int unsigned Width    = 8,
    parameter  int unsigned InLanes  = 2,
    parameter  int unsigned OutLanes = 2,
    localparam int unsigned PtrW     = $clog2(Depth),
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
    output logic [    CntW-1:0]            count_o
);

  // Wide queues are stored as several arrays of at most 4,096 bits, the
  // largest flop array that synthesis accepts.
  localparam int unsigned ArrayMaxBits = 4096;
  localparam int unsigned Slices = (Depth * Width + ArrayMaxBits - 1) / ArrayMaxBits;
  localparam int unsigned SliceW = (Width + Slices - 1) / Slices;
  localparam int unsigned PadW = Slices * SliceW;
  localparam int unsigned Slots = InLanes;

  logic [InLanes-1:0][PadW-1:0] push_pad;
  logic [OutLanes-1:0][PadW-1:0] head_pad;
  logic [Depth-1:0] wr_row_q;
  logic [Depth-1:0] wr_row_next;
  logic [Slots-1:0] slot_valid;
  logic [Slots-1:0][PadW-1:0] slot_data;
  logic [Depth-1:0] write_en;
  logic [Depth-1:0][PadW-1:0] write_data;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CntW-1:0] count_q;
  logic [CntW-1:0] push_count;

  // ===========================================================================
  // Push
  // ===========================================================================

  always_comb begin
    push_count = '0;
    for (int unsigned lane = 0; lane < InLanes; lane++) begin
      push_count = push_count + CntW'(push_i[lane]);
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < InLanes; lane++) begin
      push_pad[lane]            = '0;
      push_pad[lane][Width-1:0] = push_data_i[lane];
    end
  end

  // The pushes fill the rows behind the tail in lane order, so slot k (the
  // row k after the tail) takes the lane with k pushes below it. The slots
  // are formed once and then placed by the one-hot write pointer, which keeps
  // the late push bits off the per-row decode and out of a priority chain.
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      slot_valid[slot] = 32'(push_count) > slot;
      slot_data[slot]  = '0;
    end
    for (int unsigned lane = 0; lane < InLanes; lane++) begin
      int unsigned below;
      below = 0;
      for (int unsigned other = 0; other < lane; other++) begin
        below += 32'(push_i[other]);
      end
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (push_i[lane] && below == slot) begin
          slot_data[slot] = slot_data[slot] | push_pad[lane];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      write_en[entry]   = 1'b0;
      write_data[entry] = '0;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        logic tail;
        tail = wr_row_q[(entry+Depth-slot)%Depth];
        write_en[entry] = write_en[entry] | (tail & slot_valid[slot]);
        write_data[entry] = write_data[entry] | ({PadW{tail}} & slot_data[slot]);
      end
    end
  end

  always_comb begin
    wr_row_next = wr_row_q;
    for (int unsigned pushes = 1; pushes <= Slots; pushes++) begin
      if (32'(push_count) == pushes) begin
        wr_row_next = (wr_row_q << pushes) | (wr_row_q >> (Depth - pushes));
      end
    end
  end

  for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
    logic [SliceW-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        if (write_en[entry]) begin
          mem_q[entry] <= write_data[entry][slice*SliceW+:SliceW];
        end
      end
    end

    for (genvar lane = 0; lane < OutLanes; lane++) begin : g_head
      assign head_pad[lane][slice*SliceW+:SliceW] = mem_q[rd_ptr_q+PtrW'(lane)];
    end
  end

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_row_q <= Depth'(1);
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      wr_row_q <= Depth'(1);
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_row_q <= wr_row_next;
      rd_ptr_q <= PtrW'(32'(rd_ptr_q) + 32'(pop_i));
      count_q  <= count_q + push_count - CntW'(pop_i);
    end
  end

  // ===========================================================================
  // Head window
  // ===========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < OutLanes; lane++) begin
      head_valid_o[lane] = count_q > CntW'(lane);
      head_o[lane]       = head_pad[lane][Width-1:0];
    end
  end

  assign count_o = count_q;

  `THC_ASSERT_INIT(queue_depth_pow2,
                   (Depth & (Depth - 1)) == 0 && Depth >= OutLanes && Depth >= InLanes)
  `THC_ASSERT(queue_write_row, wr_row_q == Depth'(1) << PtrW'(32'(rd_ptr_q) + 32'(count_q)), clk_i,
              rst_ni)
  `THC_ASSERT(queue_no_overflow, 32'(count_q) + 32'(push_count) <= Depth + 32'(pop_i), clk_i,
              rst_ni)
  `THC_ASSERT(queue_no_underflow, CntW'(pop_i) <= count_q, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(queue_control_known, {push_i, pop_i, flush_i}, clk_i, rst_ni)

endmodule
