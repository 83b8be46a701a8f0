// =============================================================================
// thc_pack_cover.sv : test plan cover points at thc_pack's ports
// =============================================================================

module thc_pack_cover
  import thc_pkg::*;
  import thc_txn_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      flush,
    input logic     [ NumPlanes-1:0] tx_valid,
    input slots_t   [ NumPlanes-1:0] tx_slots,
    input logic     [ NumPlanes-1:0] tx_ready,
    input crd_vec_t [NumStreams-1:0] credit
);

  `include "thc_cover_txn.svh"

  cg_flit_kinds       flit_kinds = new;
  cg_credit_exhausted credit_exhausted = new;

  // ===========================================================================
  // Sampling
  // ===========================================================================

  crd_vec_t [NumStreams-1:0] credit_last;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // flits into the planes, one sample per header slot
      for (int p = 0; p < NumPlanes; p++) begin
        if (tx_valid[p] && tx_ready[p]) begin
          for (int h = 0; h < NumHdrSlots; h++) begin
            if (tx_slots[p].hdr[h].mtype != MSG_NONE) begin
              flit_kinds.sample(1'(p), msg_class(tx_slots[p].hdr[h].mtype), tx_slots[p].hdr[h].mtype);
            end
          end
        end
      end

      // a class's credits used up after some were granted
      for (int s = 0; s < NumStreams; s++) begin
        for (int c = 0; c < NumQc; c++) begin
          if (credit_last[s][c] != '0 && credit[s][c] == '0 && !flush) begin
            credit_exhausted.sample(1'(s), c);
          end
        end
      end
    end
    credit_last <= credit;
  end

endmodule
