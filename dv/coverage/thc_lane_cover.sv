// =============================================================================
// thc_lane_cover.sv : test plan cover points at thc_lane's ports
// =============================================================================

module thc_lane_cover
  import thc_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input lane_map_t rx_map,
    input lane_map_t tx_map,
    input logic      lane_fault
);

  `include "thc_cover_link.svh"

  cg_link_events link_events = new;
  cg_lane_map    lane_map = new;

  // ===========================================================================
  // Sampling
  // ===========================================================================

  lane_map_t rx_map_last;
  lane_map_t tx_map_last;

  task automatic sample_map(logic rx, lane_map_t previous, lane_map_t current);
    if (current.spare_used && !previous.spare_used) lane_map.sample(1'b0, 1'b0, rx, MAP_SPARE_ON);
    if (!current.spare_used && previous.spare_used) lane_map.sample(1'b0, 1'b0, rx, MAP_SPARE_OFF);
    if (current.half && !previous.half) lane_map.sample(1'b0, 1'b0, rx, MAP_HALF_ON);
    if (!current.half && previous.half) lane_map.sample(1'b0, 1'b0, rx, MAP_HALF_OFF);
  endtask

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (lane_fault) link_events.sample(1'b0, 1'b0, LINK_LANE_FAULT);
      sample_map(1'b1, rx_map_last, rx_map);
      sample_map(1'b0, tx_map_last, tx_map);
    end
    rx_map_last <= rx_map;
    tx_map_last <= tx_map;
  end

endmodule
