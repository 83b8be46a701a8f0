// =============================================================================
// thc_in_trk_free.sv : free list with a prefetch buffer
// =============================================================================

`include "thc_assert.svh"

// A free entry is held in a bit vector. The lowest free bit is moved into a
// two-entry prefetch buffer, so the index is ready at the start of a cycle.
// The buffer refills whenever it holds fewer than two, which keeps the take
// off the find-first and vector update path.
module thc_in_trk_free #(
    parameter  int unsigned Entries = 64,
    localparam int unsigned IdxW    = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    output logic               avail_o,
    output logic [   IdxW-1:0] index_o,
    input  logic               take_i,
    input  logic [Entries-1:0] free_i,
    output logic               empty_o
);

  localparam int unsigned Levels = IdxW;
  localparam int unsigned Leaves = 2 ** Levels;

  logic [Entries-1:0]           free_q;
  logic [Entries-1:0]           free_d;
  logic [        1:0]           head_valid_q;
  logic [        1:0][IdxW-1:0] head_q;
  logic                         found;
  logic [   IdxW-1:0]           found_index;
  logic                         refill;

  // ===========================================================================
  // Find first free
  // ===========================================================================

  always_comb begin
    logic [Leaves-1:0]           valid_level;
    logic [Leaves-1:0][IdxW-1:0] index_level;
    valid_level = '0;
    index_level = '0;
    for (int unsigned leaf = 0; leaf < Entries; leaf++) begin
      valid_level[leaf] = free_q[leaf];
      index_level[leaf] = IdxW'(leaf);
    end
    for (int unsigned level = 0; level < Levels; level++) begin
      for (int unsigned node = 0; node < (Leaves >> (level + 1)); node++) begin
        logic take_low;
        take_low = valid_level[2*node];
        index_level[node] = take_low ? index_level[2*node] : index_level[2*node+1];
        valid_level[node] = valid_level[2*node] || valid_level[2*node+1];
      end
    end
    found       = valid_level[0];
    found_index = index_level[0];
  end

  // ===========================================================================
  // Prefetch and update
  // ===========================================================================

  assign refill = !head_valid_q[1];

  always_comb begin
    free_d = free_q | free_i;
    if (refill && found) begin
      free_d[found_index] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      head_valid_q <= '0;
      head_q       <= '0;
    end else if (flush_i) begin
      free_q       <= '1;
      head_valid_q <= '0;
      head_q       <= '0;
    end else begin
      logic [1:0]           valid;
      logic [1:0][IdxW-1:0] index;
      free_q <= free_d;
      valid = head_valid_q;
      index = head_q;
      if (take_i) begin
        valid    = {1'b0, valid[1]};
        index[0] = index[1];
      end
      if (refill && found) begin
        if (!valid[0]) begin
          valid[0] = 1'b1;
          index[0] = found_index;
        end else begin
          valid[1] = 1'b1;
          index[1] = found_index;
        end
      end
      head_valid_q <= valid;
      head_q       <= index;
    end
  end

  assign avail_o = head_valid_q[0];
  assign index_o = head_q[0];

  // every entry free, counting the prefetched ones
  always_comb begin
    logic [Entries-1:0] held;
    held = free_q;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (head_valid_q[slot]) begin
        held[head_q[slot]] = 1'b1;
      end
    end
    empty_o = &held;
  end

  `THC_ASSERT(free_take_avail, take_i |-> head_valid_q[0], clk_i, rst_ni)
  `THC_ASSERT(free_not_free, (free_i & free_q) == '0, clk_i, rst_ni)
  `THC_ASSERT(free_not_head,
              !(head_valid_q[0] && free_i[head_q[0]]) && !(head_valid_q[1] && free_i[head_q[1]]),
              clk_i, rst_ni)
  `THC_ASSERT_KNOWN(free_inputs_known, {take_i, free_i, flush_i}, clk_i, rst_ni)

endmodule
