// =============================================================================
// thc_snp_retry_wheel.sv : expiry slots of one ID bank
// =============================================================================

`include "thc_assert.svh"

// Slot n holds the row whose retry is picked in the cycle the pointer is at
// n. The pointer steps every cycle, so an entry placed offset slots ahead is
// picked offset cycles later, and offset 0 lands a whole turn ahead.
module thc_snp_retry_wheel #(
    parameter  int unsigned Slots = 64,
    parameter  int unsigned RowW  = 6,
    localparam int unsigned SlotW = $clog2(Slots)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             insert_i,
    input  logic [SlotW-1:0] offset_i,
    input  logic [ RowW-1:0] row_i,
    output logic             pick_valid_o,
    output logic [ RowW-1:0] pick_row_o
);

  logic [Slots-1:0]           valid_q;
  logic [Slots-1:0][RowW-1:0] row_q;
  logic [SlotW-1:0]           ptr_q;
  logic [SlotW-1:0]           slot;
  logic                       placed;

  // A taken slot means another ID of the bank expires in the same cycle,
  // which happens only after SNP_TIMEOUT has changed. That ID is left to the
  // sweep.
  assign slot   = ptr_q + offset_i;
  assign placed = insert_i && (!valid_q[slot] || slot == ptr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ptr_q   <= '0;
    end else begin
      ptr_q <= ptr_q + 1'b1;
      valid_q[ptr_q] <= 1'b0;
      if (placed) begin
        valid_q[slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (placed) begin
      row_q[slot] <= row_i;
    end
  end

  assign pick_valid_o = valid_q[ptr_q];
  assign pick_row_o   = row_q[ptr_q];

  `THC_ASSERT_INIT(wheel_slots_pow2, (Slots & (Slots - 1)) == 0)
  `THC_ASSERT_KNOWN(wheel_insert_known, insert_i, clk_i, rst_ni)

endmodule
