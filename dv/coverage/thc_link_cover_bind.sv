// =============================================================================
// thc_link_cover_bind.sv : cover points bound into the link units
// =============================================================================

// A bench without one of these units leaves its bind unused.

bind thc_llr thc_llr_cover #(
    .Plane(Plane)
) u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cnt_nak         (cnt_nak_o),
    .cnt_replay      (cnt_replay_o),
    .cnt_corrected   (cnt_corrected_o),
    .link_down       (link_down_o),
    .down_cause      (down_cause_o),
    .freeze          (freeze_i),
    .tunnel_valid    (tunnel_valid_i),
    .tunnel_done     (tunnel_done_o),
    .tunnel_out_valid(tunnel_out_valid_o),
    .sink            (sink_o)
);

bind thc_lane thc_lane_cover u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rx_map    (rx_map_o),
    .tx_map    (tx_map_o),
    .lane_fault(lane_fault_o)
);

bind thc_train thc_train_cover u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .train_err(train_err_o)
);
