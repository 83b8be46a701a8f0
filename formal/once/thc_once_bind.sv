// =============================================================================
// thc_once_bind.sv : exactly-once checks on every out_trk
// =============================================================================

// The proof harness sets the tag width, the answer bounds and one watched
// tag. A bench leaves them at their defaults, which keep every die tag.
`ifndef THC_ONCE_TAG_W
`define THC_ONCE_TAG_W thc_pkg::FabTagW
`endif
`ifndef THC_ONCE_LINK_BOUND
`define THC_ONCE_LINK_BOUND 1024
`endif
`ifndef THC_ONCE_PEER_BOUND
`define THC_ONCE_PEER_BOUND 1024
`endif
`ifndef THC_ONCE_DIE_BOUND
`define THC_ONCE_DIE_BOUND 1024
`endif
`ifndef THC_ONCE_RESTART_LATE
`define THC_ONCE_RESTART_LATE 1
`endif
`ifndef THC_ONCE_WATCH_ONE
`define THC_ONCE_WATCH_ONE 0
`endif
`ifndef THC_ONCE_WATCH
`define THC_ONCE_WATCH '0
`endif
`ifndef THC_ONCE_CHECK_ONCE
`define THC_ONCE_CHECK_ONCE 1
`endif
`ifndef THC_ONCE_CHECK_LINK
`define THC_ONCE_CHECK_LINK 1
`endif
`ifndef THC_ONCE_CHECK_EPOCH
`define THC_ONCE_CHECK_EPOCH 1
`endif
`ifndef THC_ONCE_CHECK_WAIT
`define THC_ONCE_CHECK_WAIT 1
`endif
`ifndef THC_ONCE_ASSUME_REST
`define THC_ONCE_ASSUME_REST 0
`endif
`ifndef THC_ONCE_HELD_REST
`define THC_ONCE_HELD_REST 0
`endif

bind thc_out_trk thc_once_check #(
    .TagW       (`THC_ONCE_TAG_W),
    .LinkBound  (`THC_ONCE_LINK_BOUND),
    .PeerBound  (`THC_ONCE_PEER_BOUND),
    .DieBound   (`THC_ONCE_DIE_BOUND),
    .RestartLate(`THC_ONCE_RESTART_LATE),
    .WatchOne   (`THC_ONCE_WATCH_ONE),
    .CheckOnce  (`THC_ONCE_CHECK_ONCE),
    .CheckLink  (`THC_ONCE_CHECK_LINK),
    .CheckEpoch (`THC_ONCE_CHECK_EPOCH),
    .CheckWait  (`THC_ONCE_CHECK_WAIT),
    .AssumeRest (`THC_ONCE_ASSUME_REST),
    .HeldRest   (`THC_ONCE_HELD_REST)
) u_once_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .watch_i(`THC_ONCE_WATCH),
    .req_valid_i(req_valid_i),
    .req_i(req_i),
    .req_ready_i(req_ready_o),
    .rsp_valid_i(b2d_rsp_valid_o),
    .rsp_i(b2d_rsp_o),
    .rsp_ready_i(b2d_rsp_ready_i),
    .dat_valid_i(b2d_dat_valid_o),
    .dat_i({b2d_dat_o[1].hdr, b2d_dat_o[0].hdr}),
    .dat_ready_i(b2d_dat_ready_i),
    .wb_valid_i(wb_valid_i),
    .wb_i({wb_i[1].hdr, wb_i[0].hdr}),
    .wb_ready_i(wb_ready_o),
    .send_valid_i(pack_req_valid_o),
    .send_i(pack_req_o),
    .send_ready_i(pack_req_ready_i),
    .line_valid_i(pack_wdat_valid_o),
    .line_i({
      pack_wdat_o[1][1].msg, pack_wdat_o[1][0].msg, pack_wdat_o[0][1].msg, pack_wdat_o[0][0].msg
    }),
    .line_ready_i(pack_wdat_ready_i),
    .answer_valid_i({unpack_rsp_valid_i[1][0], unpack_rsp_valid_i[0][0]}),
    .answer_i({unpack_rsp_i[1][0], unpack_rsp_i[0][0]}),
    .answer_ready_i({unpack_rsp_ready_o[1][0], unpack_rsp_ready_o[0][0]}),
    .answer_data_valid_i(unpack_rdat_valid_i),
    .answer_data_i({unpack_rdat_i[1].msg, unpack_rdat_i[0].msg}),
    .answer_data_ready_i(unpack_rdat_ready_o),
    .epoch_i(epoch_i),
    .old_open_i(old_open_o),
    .old_count_i(old_count_o),
    .peer_lost_i(peer_lost_i),
    .reject_i(reject_i),
    .cleanup_i(cleanup_o),
    .err_unknown_id_i(err_unknown_id_o),
    .err_bad_msg_i(err_bad_msg_o),
    .alloc_i(alloc),
    .alloc_row_i(free_row),
    .free_valid_i(free_valid),
    .bank0_state_i(g_bank[0].u_bank.state_q),
    .bank1_state_i(g_bank[1].u_bank.state_q)
);
