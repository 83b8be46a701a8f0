// =============================================================================
// thc_route_recovery.sv : recovery tracking and time-out after a handoff
// =============================================================================

`include "thc_assert.svh"

module thc_route_recovery
  import thc_pkg::*;
#(
    parameter int unsigned OpenSettle = 8
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  advance_i,
    input  logic [NumStreams-1:0] hold_next_i,
    input  logic [NumStreams-1:0] hold_i,
    input  logic                  old_open_i,
    input  logic                  peer_lost_i,
    input  logic [          23:0] cfg_recovery_tmo_i,
    output logic                  recovering_o,
    output logic                  recovery_done_o,
    output logic                  err_recovery_tmo_o
);

  localparam int unsigned SettleW = $clog2(OpenSettle + 1);
  localparam logic [23:0] TimerOne = 24'd1;


  logic               rec_active_q;
  logic               rec_active_d;
  logic [SettleW-1:0] settle_q;
  logic [       23:0] timer_q;
  logic               timer_run_q;
  logic               handoff;
  logic               handoff_q;
  logic               expire;
  logic [       23:0] timer_load;
  logic               rec_done;
  logic               rec_timeout;
  logic               done_q;
  logic               timeout_q;

  // The handoff is the cycle in which the last stream hold after a map
  // change ends. The tracker counts lag an epoch change by a few cycles, so
  // a zero count is trusted only OpenSettle cycles after it.
  assign handoff = (rec_active_q || advance_i) && (hold_next_i == '0) && (hold_i != '0 || advance_i);
  assign rec_done = rec_active_q && !advance_i && hold_i == '0 && settle_q == '0 && !old_open_i;
  assign rec_active_d = ((rec_active_q && !rec_done) || advance_i) && !peer_lost_i;

  // The timer is loaded in the cycle after the handoff, one count lower, so
  // that the handoff and hold logic ends in a single register. The time-out
  // still falls RECOVERY_TIMEOUT cycles after the handoff, and a timer of one
  // expires in the loading cycle itself.
  assign timer_load = (cfg_recovery_tmo_i != '0) ? cfg_recovery_tmo_i - TimerOne : '0;
  assign expire = rec_active_q && (handoff_q ? cfg_recovery_tmo_i == TimerOne :
                                               timer_run_q && timer_q == TimerOne);
  assign rec_timeout = expire && !rec_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_active_q <= 1'b0;
      settle_q     <= '0;
      handoff_q    <= 1'b0;
      timer_q      <= '0;
      timer_run_q  <= 1'b0;
      done_q       <= 1'b0;
      timeout_q    <= 1'b0;
    end else begin
      rec_active_q <= rec_active_d;
      if (advance_i) begin
        settle_q <= SettleW'(OpenSettle);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      handoff_q <= handoff;
      if (handoff_q) begin
        timer_q     <= timer_load;
        timer_run_q <= rec_active_q && !expire;
      end else if (!rec_active_q || expire) begin
        timer_run_q <= 1'b0;
      end else if (timer_q != '0) begin
        timer_q <= timer_q - 1'b1;
      end
      done_q    <= rec_done && !peer_lost_i;
      timeout_q <= rec_timeout && !peer_lost_i;
    end
  end

  assign recovering_o       = rec_active_q;
  assign recovery_done_o    = done_q;
  assign err_recovery_tmo_o = timeout_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT(route_rec_one_outcome, !(recovery_done_o && err_recovery_tmo_o), clk_i, rst_ni)

endmodule
