// =============================================================================
// thc_once_window_bind.sv : next-cycle slots on every flop queue
// =============================================================================

`ifndef THC_ONCE_WINDOW_GIVEN
`define THC_ONCE_WINDOW_GIVEN 0
`endif

bind thc_fab_port_queue thc_once_window #(
    .Given   (`THC_ONCE_WINDOW_GIVEN),
    .Depth   (Depth),
    .InLanes (InLanes),
    .OutLanes(OutLanes),
    .Packed  (Packed)
) u_once_window (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(flush_i),
    .push_i (push_i),
    .slot_i (lane_slot),
    .pop_i  (pop_i),
    .read_i (rd_ptr_q),
    .write_i(wr_ptr_q),
    .count_i(count_q)
);
