// =============================================================================
// thc_credit_bind.sv : credit conservation checks in the pack bench
// =============================================================================

// A restart of either side clears the counts. The error cases put flits
// into the channel that no pack sent, so the checks stop there.
bind tb_pack thc_credit_check u_credit_check_0to1 (
    .clk_i             (clk),
    .rst_ni            (rst_n[0] && rst_n[1] && !flush[0] && !flush[1]),
    .check_i           (!err_phase),
    .a_sent_i          ({g_side[0].u_pack.g_stream[1].u_stream.sent,
                         g_side[0].u_pack.g_stream[0].u_stream.sent}),
    .b_dlv_valid_i     (dlv_valid[1]),
    .b_dlv_slots_i     (dlv_slots[1]),
    .b_tx_valid_i      (tx_valid[1]),
    .b_tx_slots_i      (tx_slots[1]),
    .b_tx_ready_i      (tx_ready[1]),
    .a_dlv_valid_i     (dlv_valid[0]),
    .a_dlv_slots_i     (dlv_slots[0]),
    .b_part_valid_i    ({g_side[1].u_unpack.g_plane[1].u_flit.part_valid_o,
                         g_side[1].u_unpack.g_plane[0].u_flit.part_valid_o}),
    .b_part_i          ({g_side[1].u_unpack.g_plane[1].u_flit.part_o,
                         g_side[1].u_unpack.g_plane[0].u_flit.part_o}),
    .a_slot_crd_valid_i({g_side[0].u_unpack.g_plane[1].u_flit.crd_valid_q,
                         g_side[0].u_unpack.g_plane[0].u_flit.crd_valid_q}),
    .a_slot_crd_i      ({g_side[0].u_unpack.g_plane[1].u_flit.crd_q,
                         g_side[0].u_unpack.g_plane[0].u_flit.crd_q}),
    .a_crd_rx_valid_i  (g_side[0].crd_rx_valid),
    .a_crd_rx_i        (g_side[0].crd_rx),
    .a_credit_i        (credit[0]),
    .b_count_i         (rx_count[1]),
    .b_pending_i       (pending[1]),
    .a_crd_ovf_i       (dut_err[0][0]),
    .b_rx_ovf_i        (dut_err[1][1]),
    .msg_flight_o      (),
    .crd_flight_o      ()
);

bind tb_pack thc_credit_check u_credit_check_1to0 (
    .clk_i             (clk),
    .rst_ni            (rst_n[0] && rst_n[1] && !flush[0] && !flush[1]),
    .check_i           (!err_phase),
    .a_sent_i          ({g_side[1].u_pack.g_stream[1].u_stream.sent,
                         g_side[1].u_pack.g_stream[0].u_stream.sent}),
    .b_dlv_valid_i     (dlv_valid[0]),
    .b_dlv_slots_i     (dlv_slots[0]),
    .b_tx_valid_i      (tx_valid[0]),
    .b_tx_slots_i      (tx_slots[0]),
    .b_tx_ready_i      (tx_ready[0]),
    .a_dlv_valid_i     (dlv_valid[1]),
    .a_dlv_slots_i     (dlv_slots[1]),
    .b_part_valid_i    ({g_side[0].u_unpack.g_plane[1].u_flit.part_valid_o,
                         g_side[0].u_unpack.g_plane[0].u_flit.part_valid_o}),
    .b_part_i          ({g_side[0].u_unpack.g_plane[1].u_flit.part_o,
                         g_side[0].u_unpack.g_plane[0].u_flit.part_o}),
    .a_slot_crd_valid_i({g_side[1].u_unpack.g_plane[1].u_flit.crd_valid_q,
                         g_side[1].u_unpack.g_plane[0].u_flit.crd_valid_q}),
    .a_slot_crd_i      ({g_side[1].u_unpack.g_plane[1].u_flit.crd_q,
                         g_side[1].u_unpack.g_plane[0].u_flit.crd_q}),
    .a_crd_rx_valid_i  (g_side[1].crd_rx_valid),
    .a_crd_rx_i        (g_side[1].crd_rx),
    .a_credit_i        (credit[1]),
    .b_count_i         (rx_count[0]),
    .b_pending_i       (pending[0]),
    .a_crd_ovf_i       (dut_err[1][0]),
    .b_rx_ovf_i        (dut_err[0][1]),
    .msg_flight_o      (),
    .crd_flight_o      ()
);
