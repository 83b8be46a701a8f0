// =============================================================================
// thc_peer.sv : kept state, peer-lost detection and cleanup control
// =============================================================================

`include "thc_assert.svh"

module thc_peer
  import thc_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [NumPlanes-1:0] plane_up_i,
    input  logic [NumPlanes-1:0] peer_valid_i,
    input  logic [NumPlanes-1:0] peer_state_kept_i,
    input  logic [         31:0] cfg_peer_lost_i,
    input  logic                 tracker_cleanup_i,
    output logic                 state_kept_o,
    output logic                 peer_lost_o,
    output logic                 reject_o,
    output logic                 hold_o,
    output logic                 flush_o,
    output logic [          1:0] peer_state_o,
    output logic                 err_peer_lost_o,
    output logic                 err_by_report_o
);

  typedef enum logic [1:0] {
    PEER_NONE  = 2'd0,
    PEER_EMPTY = 2'd1,
    PEER_KEPT  = 2'd2,
    PEER_LOST  = 2'd3
  } peer_state_e;

  logic any_up;
  logic kept_q, kept_d;
  logic lost_q, lost_d;
  logic cleaning_q, cleaning_d;
  logic by_report_q;
  logic [31:0] down_cnt_q, down_cnt_d;
  logic [31:0] limit_less_q;
  logic limit_zero_q;
  logic expire_q;
  logic timeout;
  logic report_empty;
  logic trigger;
  peer_state_e peer_state_q, peer_state_d;

  assign any_up       = |plane_up_i;
  // The count is compared one cycle ahead against the limit less one, so
  // that the 32-bit compare ends in a register and stays off the peer-lost
  // fan-out into route's recovery timer. A zero limit expires at once.
  assign timeout      = !any_up && !lost_q && (expire_q || limit_zero_q);
  assign report_empty = !any_up && kept_q && |(peer_valid_i & ~peer_state_kept_i);
  assign trigger      = timeout || report_empty;

  always_comb begin
    kept_d       = kept_q;
    lost_d       = lost_q;
    cleaning_d   = cleaning_q;
    down_cnt_d   = down_cnt_q;
    peer_state_d = peer_state_q;

    // time with both planes down
    if (any_up) begin
      down_cnt_d = '0;
    end else if (down_cnt_q != '1) begin
      down_cnt_d = down_cnt_q + 32'd1;
    end

    // peer reports while training
    if (!lost_q) begin
      if (|(peer_valid_i & peer_state_kept_i)) begin
        peer_state_d = PEER_KEPT;
      end else if (|peer_valid_i) begin
        peer_state_d = PEER_EMPTY;
      end
    end

    if (trigger) begin
      kept_d       = 1'b0;
      lost_d       = 1'b1;
      cleaning_d   = 1'b1;
      peer_state_d = PEER_LOST;
    end else if (cleaning_q && !tracker_cleanup_i) begin
      cleaning_d = 1'b0;
    end

    // both sides matched at link-up, so both are kept from here
    if (any_up) begin
      kept_d = 1'b1;
      lost_d = 1'b0;
      if (lost_q) begin
        peer_state_d = PEER_KEPT;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q       <= 1'b0;
      lost_q       <= 1'b0;
      cleaning_q   <= 1'b0;
      down_cnt_q   <= '0;
      peer_state_q <= PEER_NONE;
      by_report_q  <= 1'b0;
      limit_less_q <= '1;
      limit_zero_q <= 1'b0;
      expire_q     <= 1'b0;
    end else begin
      limit_less_q <= cfg_peer_lost_i - 32'd1;
      limit_zero_q <= cfg_peer_lost_i == '0;
      expire_q     <= !any_up && !limit_zero_q && (down_cnt_q >= limit_less_q);
      if (trigger) begin
        by_report_q <= report_empty;
      end
      kept_q       <= kept_d;
      lost_q       <= lost_d;
      cleaning_q   <= cleaning_d;
      down_cnt_q   <= down_cnt_d;
      peer_state_q <= peer_state_d;
    end
  end

  // The trackers raise their cleanup flags a cycle after the pulse, so the
  // local cleaning flag covers that cycle and training stays held.
  assign state_kept_o    = kept_q;
  assign peer_lost_o     = trigger;
  assign reject_o        = lost_q;
  assign hold_o          = cleaning_q || tracker_cleanup_i;
  // The flush empties the trackers, the queues and link retry of both
  // planes from the cycle after the peer is lost until a plane links.
  assign flush_o         = lost_q && !any_up;
  assign peer_state_o    = peer_state_q;
  assign err_peer_lost_o = cleaning_q && !cleaning_d;
  assign err_by_report_o = by_report_q;

  `THC_ASSERT(peer_no_up_while_cleaning, cleaning_q |-> !any_up, clk_i, rst_ni)
  `THC_ASSERT(peer_trigger_needs_down, trigger |-> !any_up, clk_i, rst_ni)
  `THC_ASSERT(peer_expire_at_limit,
              !$past(any_up) && !limit_zero_q && $past(cfg_peer_lost_i, 2)
              == cfg_peer_lost_i && $past(cfg_peer_lost_i)
              == cfg_peer_lost_i |-> expire_q == (down_cnt_q >= cfg_peer_lost_i), clk_i, rst_ni)

endmodule
