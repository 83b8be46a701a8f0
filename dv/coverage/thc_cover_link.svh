// =============================================================================
// thc_cover_link.svh : test plan covergroups of the link units
// =============================================================================

// =============================================================================
// Sample values
// =============================================================================

typedef enum int {
  LINK_NAK,
  LINK_REPLAY,
  LINK_CORRECTED,
  LINK_DOWN_TRAINING,
  LINK_DOWN_REPLAY,
  LINK_DOWN_UNDECODABLE,
  LINK_TRAIN_ERROR,
  LINK_LANE_FAULT,
  LINK_RETRAIN,
  LINK_FORCE_DOWN
} link_event_e;

typedef enum int {
  MAP_SPARE_ON,
  MAP_SPARE_OFF,
  MAP_HALF_ON,
  MAP_HALF_OFF
} map_change_e;

typedef enum int {
  FAILOVER_FREEZE,
  FAILOVER_TUNNEL,
  FAILOVER_TUNNEL_DONE,
  FAILOVER_TUNNEL_OUT,
  FAILOVER_TUNNEL_HEADER,
  FAILOVER_TUNNEL_LAST
} failover_event_e;

// Every covergroup takes its values as sample arguments. A covergroup that
// reads module variables samples the first instance's variables in every
// instance under the coverage simulator.

// The lane and training units carry no plane index, so their benches sample
// link events and lane maps with plane_known low, which leaves the plane
// bins and crosses to the planes of thc_top and thc_llr.

// =============================================================================
// NAK, replay and link events
// =============================================================================

covergroup cg_link_events with function sample (bit plane_known, logic plane, link_event_e link_event);
  plane_cp: coverpoint plane iff (plane_known) {bins p0 = {1'b0}; bins p1 = {1'b1};}
  event_cp: coverpoint link_event {
    bins nak = {LINK_NAK};
    bins replay = {LINK_REPLAY};
    bins corrected = {LINK_CORRECTED};
    bins down_training = {LINK_DOWN_TRAINING};
    bins down_replay_limit = {LINK_DOWN_REPLAY};
    bins down_undecodable = {LINK_DOWN_UNDECODABLE};
    bins train_error = {LINK_TRAIN_ERROR};
    bins lane_fault = {LINK_LANE_FAULT};
    bins retrain = {LINK_RETRAIN};
    bins force_down = {LINK_FORCE_DOWN};
  }
  nak_replay: coverpoint link_event {bins nak = {LINK_NAK}; bins replay = {LINK_REPLAY};}
  plane_x_nak_replay: cross plane_cp, nak_replay;
endgroup

// =============================================================================
// Lane map changes
// =============================================================================

covergroup cg_lane_map with function sample (bit plane_known, logic plane, logic map_rx, map_change_e map_change);
  plane_cp: coverpoint plane iff (plane_known) {bins p0 = {1'b0}; bins p1 = {1'b1};}
  direction_cp: coverpoint map_rx {bins tx = {1'b0}; bins rx = {1'b1};}
  change_cp: coverpoint map_change {
    bins spare_on = {MAP_SPARE_ON};
    bins spare_off = {MAP_SPARE_OFF};
    bins half_on = {MAP_HALF_ON};
    bins half_off = {MAP_HALF_OFF};
  }
  direction_x_change: cross direction_cp, change_cp;
endgroup

// =============================================================================
// Failover events
// =============================================================================

covergroup cg_failover_events with function sample (logic plane, failover_event_e failover_event);
  plane_cp: coverpoint plane {bins p0 = {1'b0}; bins p1 = {1'b1};}
  event_cp: coverpoint failover_event {
    bins freeze = {FAILOVER_FREEZE};
    bins tunnel = {FAILOVER_TUNNEL};
    bins tunnel_done = {FAILOVER_TUNNEL_DONE};
    bins tunnel_out = {FAILOVER_TUNNEL_OUT};
    bins tunnel_header = {FAILOVER_TUNNEL_HEADER};
    bins tunnel_last = {FAILOVER_TUNNEL_LAST};
  }
  plane_x_event: cross plane_cp, event_cp;
endgroup
