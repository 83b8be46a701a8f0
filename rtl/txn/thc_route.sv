// =============================================================================
// thc_route.sv : stream hash, stream-to-plane map and epoch
// =============================================================================

`include "thc_assert.svh"

module thc_route
  import thc_pkg::*;
#(
    parameter int unsigned LookupLanes = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // plane status
    // The failover machine is not built yet and leaves some inputs unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [  NumPlanes-1:0] plane_up_i,
    input  logic        [  NumPlanes-1:0] link_down_i,
    input  logic        [  NumPlanes-1:0] llr_idle_i,
    input  seq_t        [  NumPlanes-1:0] last_good_i,
    // stream lookup
    input  line_addr_t  [LookupLanes-1:0] lookup_addr_i,
    output logic        [LookupLanes-1:0] lookup_stream_o,
    output logic        [LookupLanes-1:0] lookup_plane_o,
    // map and epoch
    output logic        [ NumStreams-1:0] stream_plane_o,
    output logic        [ NumStreams-1:0] stream_hold_o,
    output epoch_t                        epoch_o,
    output logic                          epoch_adv_o,
    // plane-down reports
    output logic        [  NumPlanes-1:0] pdown_valid_o,
    output pdown_body_t [  NumPlanes-1:0] pdown_o,
    input  logic        [  NumPlanes-1:0] pdown_ready_i,
    input  logic        [  NumPlanes-1:0] pdown_rx_valid_i,
    input  pdown_body_t [  NumPlanes-1:0] pdown_rx_i,
    // handoff
    output logic        [  NumPlanes-1:0] rx_freeze_o,
    output logic        [  NumPlanes-1:0] tunnel_valid_o,
    output seq_t        [  NumPlanes-1:0] tunnel_from_o,
    input  logic        [  NumPlanes-1:0] tunnel_done_i,
    // recovery
    input  logic                          old_open_i,
    input  logic        [           23:0] cfg_recovery_tmo_i,
    output logic                          recovery_done_o,
    output logic                          err_recovery_tmo_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic   [NumStreams-1:0] map_q;
  logic   [NumStreams-1:0] map_d;
  epoch_t                  epoch_q;
  logic                    advance;

  // ===========================================================================
  // Stream lookup
  // ===========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < LookupLanes; lane++) begin
      lookup_stream_o[lane] = stream_of(lookup_addr_i[lane]);
      lookup_plane_o[lane]  = map_q[lookup_stream_o[lane]];
    end
  end

  // ===========================================================================
  // Stream-to-plane map
  // ===========================================================================

  // Stream s rides plane s while both are up and the survivor while one is.
  // With neither up the map is kept and every stream is held.
  always_comb begin
    map_d = map_q;
    unique case (plane_up_i)
      2'b11:   map_d = 2'b10;
      2'b01:   map_d = 2'b00;
      2'b10:   map_d = 2'b11;
      default: map_d = map_q;
    endcase
  end

  assign advance = (map_d != map_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_q       <= 2'b10;
      epoch_q     <= '0;
      epoch_adv_o <= 1'b0;
    end else begin
      map_q       <= map_d;
      epoch_adv_o <= advance;
      if (advance) begin
        epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  assign stream_plane_o = map_q;
  assign epoch_o        = epoch_q;

  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      stream_hold_o[stream] = !plane_up_i[map_q[stream]];
    end
  end

  // ===========================================================================
  // Failover and restore
  // ===========================================================================

  // The drain and handoff machine is not built yet. Its outputs are held
  // inactive and its inputs are only checked for known values.
  assign pdown_valid_o      = '0;
  assign pdown_o            = '0;
  assign rx_freeze_o        = '0;
  assign tunnel_valid_o     = '0;
  assign tunnel_from_o      = '0;
  assign recovery_done_o    = 1'b1;
  assign err_recovery_tmo_o = 1'b0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT_INIT(route_two_planes, NumPlanes == 2 && NumStreams == 2)
  `THC_ASSERT(route_epoch_on_move, advance |=> epoch_q == $past(epoch_q) + 1'b1, clk_i, rst_ni)
  `THC_ASSERT(route_map_on_live_plane,
              plane_up_i != '0 |=> plane_up_i == '0 || (stream_hold_o == '0) || $changed(plane_up_i
                                                                                            ),
              clk_i, rst_ni)
  `THC_ASSERT_KNOWN(route_status_known, {plane_up_i, link_down_i, llr_idle_i, pdown_ready_i,
                                         pdown_rx_valid_i, tunnel_done_i, old_open_i}, clk_i,
                    rst_ni)

endmodule
