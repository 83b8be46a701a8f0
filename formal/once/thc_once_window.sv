// =============================================================================
// thc_once_window.sv : slots a queue holds in the next cycle
// =============================================================================

`include "thc_assert.svh"

// The pushes of one cycle fill the slots from the write pointer on, one
// each, and the pops free the slots from the read pointer on, so a slot holds
// an entry in the next cycle exactly when it is written now or holds one now
// that is not popped. This follows from the queue's pointers alone whenever
// the pushes fit. The induction step of the exactly-once tasks would
// otherwise have to find it for every slot from the sums of the lane
// placement.
module thc_once_window #(
    // taken as given by a task that rests on the task that proves it
    parameter  bit          Given    = 1'b0,
    parameter  int unsigned Depth    = 16,
    parameter  int unsigned InLanes  = 2,
    parameter  int unsigned OutLanes = 2,
    parameter  bit          Packed   = 1'b0,
    localparam int unsigned PtrW     = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CntW     = $clog2(Depth + 1),
    localparam int unsigned PopW     = $clog2(OutLanes + 1)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         flush_i,
    input logic [InLanes-1:0]           push_i,
    input logic [InLanes-1:0][PtrW-1:0] slot_i,
    input logic [   PopW-1:0]           pop_i,
    input logic [   PtrW-1:0]           read_i,
    input logic [   PtrW-1:0]           write_i,
    input logic [   CntW-1:0]           count_i
);

  localparam logic [PtrW-1:0] PtrMask = PtrW'(Depth - 1);

  logic window_ok;

  always_comb begin
    logic [CntW:0] pushes;
    logic [CntW:0] next_count;
    logic [PtrW-1:0] next_read;
    logic fits;
    pushes = '0;
    for (int unsigned lane = 0; lane < InLanes; lane++) begin
      pushes = pushes + (CntW + 1)'(push_i[lane]);
    end
    fits = !flush_i && (CntW + 1)'(count_i) + pushes <= (CntW + 1)'(Depth)
        && write_i == (PtrMask & (read_i + PtrW'(count_i)))
        && (CntW + 1)'(pop_i) <= (CntW + 1)'(count_i)
        && (!Packed || (push_i & (push_i + 1'b1)) == '0);
    next_count = (CntW + 1)'(count_i) + pushes - (CntW + 1)'(pop_i);
    next_read = PtrMask & (read_i + PtrW'(pop_i));
    window_ok = 1'b1;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      logic written;
      logic [PtrW-1:0] offset;
      logic [PtrW-1:0] next_offset;
      logic [PtrW-1:0] write_offset;
      written = 1'b0;
      for (int unsigned lane = 0; lane < InLanes; lane++) begin
        if (push_i[lane] && slot_i[lane] == PtrW'(slot)) begin
          written = 1'b1;
        end
      end
      offset       = PtrMask & (PtrW'(slot) - read_i);
      next_offset  = PtrMask & (PtrW'(slot) - next_read);
      write_offset = PtrMask & (PtrW'(slot) - write_i);
      if (fits && written != ((CntW + 1)'(write_offset) < pushes)) begin
        window_ok = 1'b0;
      end
      if (fits && ((CntW + 1)'(next_offset) < next_count) != (written
          || ((CntW + 1)'(offset) < (CntW + 1)'(count_i)
              && (CntW + 1)'(offset) >= (CntW + 1)'(pop_i)))) begin
        window_ok = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni && !Given) begin
      inv_window : assert (window_ok);
    end
    if (rst_ni && Given) begin
      inv_window_given : assume (window_ok);
    end
  end
`else
  `THC_ASSERT(inv_window, window_ok, clk_i, rst_ni)
`endif

endmodule
