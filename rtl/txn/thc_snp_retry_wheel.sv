// =============================================================================
// thc_snp_retry_wheel.sv : expiry slots of one ID bank
// =============================================================================

`include "thc_assert.svh"

// Slot n holds the row whose retry is picked in the cycles the one-hot
// pointer is at n. The pointer steps every cycle, so an entry placed k
// slots ahead is picked k cycles later, and one placed in the slot being
// picked lands a whole turn ahead.
module thc_snp_retry_wheel #(
    parameter  int unsigned Slots = 64,
    parameter  int unsigned RowW  = 6,
    localparam int unsigned SlotW = $clog2(Slots)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Slots-1:0] now_i,
    input  logic             insert_i,
    input  logic [SlotW-1:0] slot_i,
    input  logic [ RowW-1:0] row_i,
    output logic             pick_valid_o,
    output logic [ RowW-1:0] pick_row_o
);

  logic [Slots-1:0]           valid_q;
  logic [Slots-1:0][RowW-1:0] row_q;
  logic                       placed;

  // A taken slot means another ID of the bank expires in the same cycle,
  // which happens only after SNP_TIMEOUT has changed. That ID is left to the
  // sweep.
  assign placed = insert_i && (!valid_q[slot_i] || now_i[slot_i]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (placed && slot_i == SlotW'(slot)) begin
          valid_q[slot] <= 1'b1;
        end else if (now_i[slot]) begin
          valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (placed) begin
      row_q[slot_i] <= row_i;
    end
  end

  always_comb begin
    pick_valid_o = |(valid_q & now_i);
    pick_row_o   = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      pick_row_o = pick_row_o | ({RowW{now_i[slot]}} & row_q[slot]);
    end
  end

  `THC_ASSERT_INIT(wheel_slots_pow2, (Slots & (Slots - 1)) == 0)
  `THC_ASSERT(wheel_pointer_one_hot, $onehot(now_i), clk_i, rst_ni)
  `THC_ASSERT_KNOWN(wheel_insert_known, insert_i, clk_i, rst_ni)

endmodule
