// =============================================================================
// thc_lane_dec.sv : receive steering, syndrome and single-flip correction
// =============================================================================

`include "thc_assert.svh"

module thc_lane_dec
  import thc_pkg::*;
  import thc_lane_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       valid_i,
    input  phy_word_t  lane_i,
    input  lane_map_t  map_i,
    // stage 2 taps for the raw copy
    output logic       raw_valid_o,
    output logic       raw_bad_o,
    output code_word_t raw_code_o,
    // stage 3
    output logic       valid_o,
    output code_word_t code_o,
    output logic       corrected_o,
    output logic       uncorrectable_o,
    output col_vec_t   col_err_o,
    output lane_vec_t  pattern_err_o
);

  // ===========================================================================
  // Receive map and half-width framing
  // ===========================================================================

  // The map is registered with its lane shifts, so a new map applies one
  // cycle after map_i changes.
  lane_map_t   map_q;
  half_shift_t shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_q   <= LaneMapStraight;
      shift_q <= '0;
    end else begin
      map_q   <= map_i;
      shift_q <= half_shift(map_i);
    end
  end

  half_word_t position;
  lane_vec_t  pattern_err_d;
  half_word_t first_q;
  lane_vec_t  first_err_q;
  logic       frame_seen;
  logic       second_q;
  logic       half_flit;

  always_comb begin
    for (int unsigned i = 0; i < HalfLanes; i++) begin
      position[i] = lane_i[i];
      if (shift_q[i] == HalfShiftW'(1)) begin
        position[i] = lane_i[i+1];
      end else if (shift_q[i] == HalfShiftW'(2)) begin
        position[i] = lane_i[i+2];
      end
    end
  end

  assign frame_seen = (position[FramePos] == HalfFrameWord);

  // A cycle ends a flit when the phase expects a second cycle, or when the
  // framing word shows up out of phase, which moves the phase to it.
  assign half_flit  = valid_i && map_q.half && (second_q || frame_seen);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else begin
      second_q <= valid_i && map_q.half && !half_flit;
    end
  end

  always_ff @(posedge clk_i) begin
    first_q     <= position;
    first_err_q <= pattern_err_d;
  end

  // ===========================================================================
  // Stage 1: column select and syndrome
  // ===========================================================================

  code_word_t code_d;
  row_vec_t   row_syn_d;
  col_vec_t   col_syn_d;
  lane_vec_t  flit_err_d;
  logic       flit_valid;

  always_comb begin
    for (int unsigned c = 0; c < NumCols; c++) begin
      if (map_q.half) begin
        code_d[c] = (c < HalfLanes) ? first_q[c%HalfLanes] : position[c%HalfLanes];
      end else if (map_q.spare_used && (map_q.spare_col == LaneIdxW'(c))) begin
        code_d[c] = lane_i[SpareLane];
      end else begin
        code_d[c] = lane_i[c];
      end
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < UiPerFlit; r++) begin
      logic syn;
      syn = 1'b0;
      for (int unsigned c = 0; c < NumCols; c++) begin
        syn ^= code_d[c][r];
      end
      row_syn_d[r] = syn;
    end
    for (int unsigned c = 0; c < NumCols; c++) begin
      col_syn_d[c] = ^code_d[c];
    end
    for (int unsigned l = 0; l < NumLanes; l++) begin
      pattern_err_d[l] = (lane_i[l] != check_pattern(l));
    end
  end

  // a half-width flit reports the pattern errors of both its cycles
  assign flit_err_d = map_q.half ? (pattern_err_d | first_err_q) : pattern_err_d;
  assign flit_valid = valid_i && (!map_q.half || half_flit);

  logic       s1_valid_q;
  code_word_t s1_code_q;
  row_vec_t   s1_row_syn_q;
  col_vec_t   s1_col_syn_q;
  lane_vec_t  s1_pattern_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= flit_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_code_q        <= code_d;
    s1_row_syn_q     <= row_syn_d;
    s1_col_syn_q     <= col_syn_d;
    s1_pattern_err_q <= flit_err_d;
  end

  // ===========================================================================
  // Stage 2: classify the syndrome
  // ===========================================================================

  logic row_one;
  logic row_many;
  logic col_one;
  logic col_many;
  logic single;
  logic clean;

  // at least one and at least two set bits
  always_comb begin
    logic seen;
    seen     = 1'b0;
    row_many = 1'b0;
    for (int unsigned r = 0; r < UiPerFlit; r++) begin
      row_many |= seen & s1_row_syn_q[r];
      seen |= s1_row_syn_q[r];
    end
    row_one  = seen & !row_many;
    seen     = 1'b0;
    col_many = 1'b0;
    for (int unsigned c = 0; c < NumCols; c++) begin
      col_many |= seen & s1_col_syn_q[c];
      seen |= s1_col_syn_q[c];
    end
    col_one = seen & !col_many;
  end

  assign single = row_one && col_one;
  assign clean  = (s1_row_syn_q == '0) && (s1_col_syn_q == '0);

  logic       s2_valid_q;
  logic       s2_single_q;
  logic       s2_bad_q;
  code_word_t s2_code_q;
  row_vec_t   s2_row_syn_q;
  col_vec_t   s2_col_syn_q;
  lane_vec_t  s2_pattern_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_single_q      <= single;
    s2_bad_q         <= !clean && !single;
    s2_code_q        <= s1_code_q;
    s2_row_syn_q     <= s1_row_syn_q;
    s2_col_syn_q     <= s1_col_syn_q;
    s2_pattern_err_q <= s1_pattern_err_q;
  end

  assign raw_valid_o = s2_valid_q;
  assign raw_bad_o   = s2_bad_q;
  assign raw_code_o  = s2_code_q;

  // ===========================================================================
  // Stage 3: correct
  // ===========================================================================

  code_word_t fixed;

  always_comb begin
    for (int unsigned c = 0; c < NumCols; c++) begin
      for (int unsigned r = 0; r < UiPerFlit; r++) begin
        fixed[c][r] = s2_code_q[c][r] ^ (s2_single_q & s2_row_syn_q[r] & s2_col_syn_q[c]);
      end
    end
  end

  logic       s3_valid_q;
  logic       s3_corrected_q;
  logic       s3_bad_q;
  code_word_t s3_code_q;
  col_vec_t   s3_col_syn_q;
  lane_vec_t  s3_pattern_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q     <= 1'b0;
      s3_corrected_q <= 1'b0;
      s3_bad_q       <= 1'b0;
    end else begin
      s3_valid_q     <= s2_valid_q;
      s3_corrected_q <= s2_valid_q && s2_single_q;
      s3_bad_q       <= s2_valid_q && s2_bad_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_code_q        <= fixed;
    s3_col_syn_q     <= s2_col_syn_q;
    s3_pattern_err_q <= s2_pattern_err_q;
  end

  assign valid_o         = s3_valid_q;
  assign code_o          = s3_code_q;
  assign corrected_o     = s3_corrected_q;
  assign uncorrectable_o = s3_bad_q;
  assign col_err_o       = s3_col_syn_q;
  assign pattern_err_o   = s3_pattern_err_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT(dec_flags_exclusive, !(corrected_o && uncorrectable_o), clk_i, rst_ni)
  `THC_ASSERT(dec_flags_with_valid, (corrected_o || uncorrectable_o) |-> valid_o, clk_i, rst_ni)
  `THC_ASSERT(dec_half_bad_range, map_q.half |-> map_q.half_bad < LaneIdxW'(NumLanes), clk_i,
              rst_ni)
  `THC_ASSERT(dec_one_flit_per_cycle, s1_valid_q |-> $past(valid_i), clk_i, rst_ni)
  `THC_ASSERT_KNOWN(dec_valid_known, valid_o, clk_i, rst_ni)

endmodule
