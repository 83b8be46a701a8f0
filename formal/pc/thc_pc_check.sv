// =============================================================================
// thc_pc_check.sv : product-code check harness, encoder to decoder
// =============================================================================

`include "thc_assert.svh"

module thc_pc_check
  import thc_pkg::*;
  import thc_lane_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  payload_t                payload_i,
    input  logic     [         1:0] flips_i,
    input  logic     [LaneIdxW-1:0] col_a_i,
    input  logic     [         5:0] row_a_i,
    input  logic     [LaneIdxW-1:0] col_b_i,
    input  logic     [         5:0] row_b_i,
    output logic                    check_o,
    output logic                    ok_o
);

  localparam int unsigned EncStages = 2;
  localparam int unsigned DecStages = 3;
  localparam int unsigned Stages = EncStages + DecStages;

  typedef struct packed {
    logic [1:0]          flips;
    logic [LaneIdxW-1:0] col_a;
    logic [5:0]          row_a;
    logic [LaneIdxW-1:0] col_b;
    logic [5:0]          row_b;
  } flip_t;

  // ===========================================================================
  // Encoder, flips on the straight map, decoder
  // ===========================================================================

  phy_word_t  lane_tx;
  phy_word_t  lane_rx;
  logic       tx_valid;
  logic       dec_valid;
  code_word_t dec_code;
  logic       corrected;
  logic       uncorrectable;

  /* verilator lint_off PINCONNECTEMPTY */
  thc_lane_enc u_enc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (1'b1),
      .payload_i(payload_i),
      .map_i    (LaneMapStraight),
      .shift_i  ('0),
      .release_i('0),
      .ready_o  (),
      .valid_o  (tx_valid),
      .lane_o   (lane_tx)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  flip_t flip_in;
  flip_t [EncStages-1:0] flip_q;

  assign flip_in = '{
          flips: flips_i,
          col_a: col_a_i,
          row_a: row_a_i,
          col_b: col_b_i,
          row_b: row_b_i
      };

  always_ff @(posedge clk_i) begin
    flip_q[0] <= flip_in;
    for (int unsigned s = 1; s < EncStages; s++) begin
      flip_q[s] <= flip_q[s-1];
    end
  end

  always_comb begin
    lane_rx = lane_tx;
    for (int unsigned l = 0; l < NumCols; l++) begin
      for (int unsigned r = 0; r < UiPerFlit; r++) begin
        if ((flip_q[EncStages-1].flips != '0) && (flip_q[EncStages-1].col_a == LaneIdxW'(l)) &&
            (flip_q[EncStages-1].row_a == 6'(r))) begin
          lane_rx[l][r] = !lane_rx[l][r];
        end
        if ((flip_q[EncStages-1].flips == 2'd2) && (flip_q[EncStages-1].col_b == LaneIdxW'(l)) &&
            (flip_q[EncStages-1].row_b == 6'(r))) begin
          lane_rx[l][r] = !lane_rx[l][r];
        end
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  thc_lane_dec u_dec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (tx_valid),
      .lane_i         (lane_rx),
      .map_i          (LaneMapStraight),
      .raw_valid_o    (),
      .raw_bad_o      (),
      .raw_code_o     (),
      .valid_o        (dec_valid),
      .code_o         (dec_code),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable),
      .col_err_o      (),
      .pattern_err_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Expected values
  // ===========================================================================

  payload_t [Stages-1:0] payload_q;
  logic [Stages-1:0][1:0] flips_q;

  always_ff @(posedge clk_i) begin
    payload_q[0] <= payload_i;
    flips_q[0]   <= flips_i;
    for (int unsigned s = 1; s < Stages; s++) begin
      payload_q[s] <= payload_q[s-1];
      flips_q[s]   <= flips_q[s-1];
    end
  end

  logic     is_single;
  logic     is_double;
  logic     is_clean;
  payload_t got;
  logic     single_ok;
  logic     double_ok;
  logic     clean_ok;

  assign got = code_to_payload(dec_code);
  assign is_clean = dec_valid && (flips_q[Stages-1] == 2'd0);
  assign is_single = dec_valid && (flips_q[Stages-1] == 2'd1);
  assign is_double = dec_valid && (flips_q[Stages-1] == 2'd2);
  assign single_ok = corrected && !uncorrectable && (got == payload_q[Stages-1]);
  assign double_ok = uncorrectable && !corrected;
  assign clean_ok = !corrected && !uncorrectable && (got == payload_q[Stages-1]);

  assign check_o = dec_valid;
  assign ok_o = (!is_single || single_ok) && (!is_double || double_ok) && (!is_clean || clean_ok);

  // ===========================================================================
  // Properties
  // ===========================================================================

  `THC_ASSERT(pc_single_corrected, is_single |-> single_ok, clk_i, rst_ni)
  `THC_ASSERT(pc_double_flagged, is_double |-> double_ok, clk_i, rst_ni)
  `THC_ASSERT(pc_clean_passed, is_clean |-> clean_ok, clk_i, rst_ni)

endmodule
