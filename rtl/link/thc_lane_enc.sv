// =============================================================================
// thc_lane_enc.sv : product-code encoder and transmit steering
// =============================================================================

`include "thc_assert.svh"

module thc_lane_enc
  import thc_pkg::*;
  import thc_lane_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  payload_t    payload_i,
    input  lane_map_t   map_i,
    input  half_shift_t shift_i,
    input  lane_vec_t   release_i,
    output logic        ready_o,
    output logic        valid_o,
    output phy_word_t   lane_o
);

  // ===========================================================================
  // Stage 1: row and column parities
  // ===========================================================================

  code_word_t                data_d;
  logic        [PayRows-1:0] row_par_d;
  logic        [PayCols-1:0] col_par_d;

  code_word_t                data_q;
  logic        [PayRows-1:0] row_par_q;
  logic        [PayCols-1:0] col_par_q;
  lane_map_t                 map_q;
  lane_vec_t                 release_q;
  half_shift_t               shift_q;
  logic                      valid_q;
  logic                      second_q;
  logic                      take;

  assign data_d = payload_to_code(payload_i);

  always_comb begin
    for (int unsigned r = 0; r < PayRows; r++) begin
      logic par;
      par = 1'b0;
      for (int unsigned c = 0; c < PayCols; c++) begin
        par ^= data_d[c][r];
      end
      row_par_d[r] = par;
    end
    for (int unsigned c = 0; c < PayCols; c++) begin
      col_par_d[c] = ^data_d[c][PayRows-1:0];
    end
  end

  // A half-width flit holds stage 1 for its second cycle.
  assign ready_o = !(valid_q && map_q.half && !second_q);
  assign take    = ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      second_q <= 1'b0;
    end else begin
      second_q <= !ready_o;
      if (take) begin
        valid_q <= valid_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      data_q    <= data_d;
      row_par_q <= row_par_d;
      col_par_q <= col_par_d;
      map_q     <= map_i;
      release_q <= release_i;
      shift_q   <= shift_i;
    end
  end

  // ===========================================================================
  // Stage 2: overall parity, code word and lane steering
  // ===========================================================================

  code_word_t code;
  half_word_t position;
  phy_word_t  lane_d;
  phy_word_t  lane_q;
  logic       lane_valid_q;

  always_comb begin
    code = data_q;
    for (int unsigned r = 0; r < PayRows; r++) begin
      code[RowParCol][r] = row_par_q[r];
    end
    for (int unsigned c = 0; c < PayCols; c++) begin
      code[c][ColParRow] = col_par_q[c];
    end
    code[RowParCol][ColParRow] = ^row_par_q;
  end

  // half-width cycle contents
  always_comb begin
    for (int unsigned i = 0; i < HalfCols; i++) begin
      position[i] = second_q ? code[HalfLanes+i] : code[i];
    end
    position[FramePos] = second_q ? HalfFrameWord : code[FramePos];
  end

  // Every lane carries its check pattern while no flit is sent. A spared
  // column stays on its own lane as well until release_i frees that lane.
  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      lane_d[l] = check_pattern(l);
    end

    if (valid_q && !map_q.half) begin
      for (int unsigned l = 0; l < NumCols; l++) begin
        if (!release_q[l]) begin
          lane_d[l] = code[l];
        end
      end
      for (int unsigned c = 0; c < NumCols; c++) begin
        if (map_q.spare_used && (map_q.spare_col == LaneIdxW'(c))) begin
          lane_d[SpareLane] = code[c];
        end
      end
    end

    if (valid_q && map_q.half) begin
      for (int unsigned l = 0; l < HalfReach; l++) begin
        for (int unsigned s = 0; s <= 2; s++) begin
          if ((l >= s) && (l - s < HalfLanes) && (shift_q[l-s] == HalfShiftW'(s))) begin
            lane_d[l] = position[l-s];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= 1'b0;
    end else begin
      lane_valid_q <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_q <= lane_d;
  end

  assign valid_o = lane_valid_q;
  assign lane_o  = lane_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT(enc_spare_col_range,
              valid_q && map_q.spare_used |-> map_q.spare_col < LaneIdxW'(NumCols), clk_i, rst_ni)
  `THC_ASSERT(enc_half_bad_range, valid_q && map_q.half |-> map_q.half_bad < LaneIdxW'(NumLanes),
              clk_i, rst_ni)
  `THC_ASSERT(enc_second_after_first, second_q |-> valid_q && map_q.half, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(enc_valid_known, valid_o, clk_i, rst_ni)

endmodule
