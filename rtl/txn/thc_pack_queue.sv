// =============================================================================
// thc_pack_queue.sv : transmit class queue with a head window
// =============================================================================

`include "thc_assert.svh"

module thc_pack_queue #(
    parameter int unsigned Depth = 8,
    parameter int unsigned Width = 8,
    parameter int unsigned InLanes = 2,
    parameter int unsigned OutLanes = 4,
    localparam int unsigned PtrW = $clog2(Depth),
    localparam int unsigned CntW = $clog2(Depth + 1),
    localparam int unsigned PopW = $clog2(OutLanes + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic [ InLanes-1:0]            in_valid_i,
    input  logic [ InLanes-1:0][Width-1:0] in_data_i,
    output logic                           in_ready_o,
    output logic [OutLanes-1:0][Width-1:0] head_o,
    output logic [    CntW-1:0]            count_o,
    input  logic [    PopW-1:0]            pop_i
);

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CntW-1:0] count_q;
  logic [CntW-1:0] push_count;
  logic [InLanes-1:0][PtrW-1:0] lane_ptr;
  logic [InLanes-1:0] lane_write;
  logic [PtrW-1:0] pop_ptr;
  logic [CntW-1:0] pop_count;

  logic live_q;

  // no transfer is taken in reset or in the cycle of a flush
  assign in_ready_o = live_q && !flush_i && (count_q <= CntW'(Depth - InLanes));
  assign count_o    = count_q;

  // lane placement
  always_comb begin
    push_count = '0;
    for (int unsigned lane = 0; lane < InLanes; lane++) begin
      lane_ptr[lane]   = wr_ptr_q + PtrW'(push_count);
      lane_write[lane] = in_valid_i[lane] && in_ready_o;
      if (lane_write[lane]) begin
        push_count = push_count + 1'b1;
      end
    end
  end

  always_comb begin
    pop_ptr             = '0;
    pop_count           = '0;
    pop_ptr[PopW-1:0]   = pop_i;
    pop_count[PopW-1:0] = pop_i;
  end

  // head window
  always_comb begin
    for (int unsigned lane = 0; lane < OutLanes; lane++) begin
      head_o[lane] = mem_q[rd_ptr_q+PtrW'(lane)];
    end
  end

  // pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= 1'b0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      live_q   <= 1'b1;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      live_q   <= 1'b1;
      wr_ptr_q <= wr_ptr_q + PtrW'(push_count);
      rd_ptr_q <= rd_ptr_q + pop_ptr;
      count_q  <= count_q + push_count - pop_count;
    end
  end

  // storage, guarded by the count
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < InLanes; lane++) begin
      if (lane_write[lane]) begin
        mem_q[lane_ptr[lane]] <= in_data_i[lane];
      end
    end
  end

  `THC_ASSERT_INIT(pack_queue_depth_pow2, (Depth & (Depth - 1)) == 0)
  `THC_ASSERT_INIT(pack_queue_window, OutLanes <= Depth && InLanes <= Depth)
  `THC_ASSERT(pack_queue_pop_range, pop_count <= count_q, clk_i, rst_ni)
  `THC_ASSERT(pack_queue_count_range, count_q <= CntW'(Depth), clk_i, rst_ni)
  `THC_ASSERT(pack_queue_lanes_contiguous, (in_valid_i & (in_valid_i + 1'b1)) == '0, clk_i, rst_ni)
  `THC_ASSERT(pack_queue_ready_held, in_ready_o && in_valid_i == '0 |=> in_ready_o || flush_i,
              clk_i, rst_ni)
  `THC_ASSERT_KNOWN(pack_queue_pop_known, pop_i, clk_i, rst_ni)

endmodule
