// =============================================================================
// thc_once_inv_rows_bind.sv : row and owed-entry invariants on every out_trk
// =============================================================================

// The proof harness registers peer_lost_i and reject_i itself for its rules,
// and the invariants tie those registers to out_trk's. A bench has no
// harness and gives out_trk's own.
`ifndef THC_ONCE_HARNESS_LOST
`ifdef FORMAL
`define THC_ONCE_HARNESS_LOST thc_once_formal.lost_q
`else
`define THC_ONCE_HARNESS_LOST lost_q
`endif
`endif
`ifndef THC_ONCE_HARNESS_REJECT
`ifdef FORMAL
`define THC_ONCE_HARNESS_REJECT thc_once_formal.reject_q
`else
`define THC_ONCE_HARNESS_REJECT reject_q
`endif
`endif

`ifndef THC_ONCE_ROWS_PROVE
`define THC_ONCE_ROWS_PROVE '1
`endif
`ifndef THC_ONCE_ROWS_GIVEN
`define THC_ONCE_ROWS_GIVEN 0
`endif

bind thc_out_trk thc_once_inv_rows #(
    .Prove(`THC_ONCE_ROWS_PROVE),
    .Given(`THC_ONCE_ROWS_GIVEN)
) u_once_inv_rows (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .fresh_i({
      g_bank[1].u_bank.g_parity[1].u_free.fresh_q,
      g_bank[1].u_bank.g_parity[0].u_free.fresh_q,
      g_bank[0].u_bank.g_parity[1].u_free.fresh_q,
      g_bank[0].u_bank.g_parity[0].u_free.fresh_q
    }),
    .rows_read_i({
      g_bank[1].u_bank.g_parity[1].u_free.u_queue.rd_ptr_q,
      g_bank[1].u_bank.g_parity[0].u_free.u_queue.rd_ptr_q,
      g_bank[0].u_bank.g_parity[1].u_free.u_queue.rd_ptr_q,
      g_bank[0].u_bank.g_parity[0].u_free.u_queue.rd_ptr_q
    }),
    .rows_write_i({
      g_bank[1].u_bank.g_parity[1].u_free.u_queue.wr_ptr_q,
      g_bank[1].u_bank.g_parity[0].u_free.u_queue.wr_ptr_q,
      g_bank[0].u_bank.g_parity[1].u_free.u_queue.wr_ptr_q,
      g_bank[0].u_bank.g_parity[0].u_free.u_queue.wr_ptr_q
    }),
    .rows_count_i({
      g_bank[1].u_bank.g_parity[1].u_free.u_queue.count_q,
      g_bank[1].u_bank.g_parity[0].u_free.u_queue.count_q,
      g_bank[0].u_bank.g_parity[1].u_free.u_queue.count_q,
      g_bank[0].u_bank.g_parity[0].u_free.u_queue.count_q
    }),
    .bank0_rows0_i(g_bank[0].u_bank.g_parity[0].u_free.u_queue.mem_q),
    .bank0_rows1_i(g_bank[0].u_bank.g_parity[1].u_free.u_queue.mem_q),
    .bank1_rows0_i(g_bank[1].u_bank.g_parity[0].u_free.u_queue.mem_q),
    .bank1_rows1_i(g_bank[1].u_bank.g_parity[1].u_free.u_queue.mem_q),
    .free_push_i({
      g_bank[1].u_bank.g_parity[1].free_push,
      g_bank[1].u_bank.g_parity[0].free_push,
      g_bank[0].u_bank.g_parity[1].free_push,
      g_bank[0].u_bank.g_parity[0].free_push
    }),
    .free_row_i({
      g_bank[1].u_bank.g_parity[1].free_row,
      g_bank[1].u_bank.g_parity[0].free_row,
      g_bank[0].u_bank.g_parity[1].free_row,
      g_bank[0].u_bank.g_parity[0].free_row
    }),
    .bank0_state_i(g_bank[0].u_bank.state_q),
    .bank1_state_i(g_bank[1].u_bank.state_q),
    .alloc_i({g_bank[1].u_bank.alloc_q, g_bank[0].u_bank.alloc_q}),
    .alloc_row_i({
      g_bank[1].u_bank.alloc_row_q[1],
      g_bank[1].u_bank.alloc_row_q[0],
      g_bank[0].u_bank.alloc_row_q[1],
      g_bank[0].u_bank.alloc_row_q[0]
    }),
    .alloc_state_i({
      g_bank[1].u_bank.alloc_state_q[1],
      g_bank[1].u_bank.alloc_state_q[0],
      g_bank[0].u_bank.alloc_state_q[1],
      g_bank[0].u_bank.alloc_state_q[0]
    }),
    .req_read_i({g_link[1].u_link_req.rd_ptr_q, g_link[0].u_link_req.rd_ptr_q}),
    .req_write_i({g_link[1].u_link_req.wr_ptr_q, g_link[0].u_link_req.wr_ptr_q}),
    .req_count_i({g_link[1].u_link_req.count_q, g_link[0].u_link_req.count_q}),
    .link0_req_i(g_link[0].u_link_req.mem_q),
    .link1_req_i(g_link[1].u_link_req.mem_q),
    .line_read_i({g_link[1].u_link_wb.rd_ptr_q, g_link[0].u_link_wb.rd_ptr_q}),
    .line_write_i({g_link[1].u_link_wb.wr_ptr_q, g_link[0].u_link_wb.wr_ptr_q}),
    .line_count_i({g_link[1].u_link_wb.count_q, g_link[0].u_link_wb.count_q}),
    .link0_line_i(g_link[0].u_link_wb.mem_q),
    .link1_line_i(g_link[1].u_link_wb.mem_q),
    .line_pending_i(wb_pending_q),
    .link_valid_i({g_bank[1].u_bank.link_valid_q, g_bank[0].u_bank.link_valid_q}),
    .link_data_i({g_bank[1].u_bank.link_dat_q, g_bank[0].u_bank.link_dat_q}),
    .link_msg_i({g_bank[1].u_bank.link_msg_q, g_bank[0].u_bank.link_msg_q}),
    .look_valid_i({g_bank[1].u_bank.look_valid_q, g_bank[0].u_bank.look_valid_q}),
    .look_act_i({g_bank[1].u_bank.look_act_q, g_bank[0].u_bank.look_act_q}),
    .result_valid_i({g_bank[1].u_bank.wb_valid_q, g_bank[0].u_bank.wb_valid_q}),
    .result_discard_i({g_bank[1].u_bank.wb_discard_q, g_bank[0].u_bank.wb_discard_q}),
    .result_index_i({g_bank[1].u_bank.wb_index_q, g_bank[0].u_bank.wb_index_q}),
    .wb_read_i(u_wb_in.rd_ptr_q),
    .wb_write_i(u_wb_in.wr_ptr_q),
    .wb_count_i(u_wb_in.count_q),
    .wb_line_i(u_wb_in.mem_q),
    .bank_wb_valid_i({g_bank[1].u_bank.wb_in_valid_q, g_bank[0].u_bank.wb_in_valid_q}),
    .bank_wb_tag_i({g_bank[1].u_bank.wb_in_q.hdr.tag, g_bank[0].u_bank.wb_in_q.hdr.tag}),
    .wait_read_i({g_intake[1].u_intake.u_wait.rd_ptr_q, g_intake[0].u_intake.u_wait.rd_ptr_q}),
    .wait_write_i({g_intake[1].u_intake.u_wait.wr_ptr_q, g_intake[0].u_intake.u_wait.wr_ptr_q}),
    .wait_count_i({g_intake[1].u_intake.u_wait.count_q, g_intake[0].u_intake.u_wait.count_q}),
    .die_read_i(u_die_rsp.rd_ptr_q),
    .die_write_i(u_die_rsp.wr_ptr_q),
    .die_count_i(u_die_rsp.count_q),
    .die_rsp_i(u_die_rsp.mem_q),
    .dat_count_i(u_die_dat.count_q),
    .dat_unfetched_i(u_die_dat.unfetched_q),
    .dat_inflight_i(u_die_dat.inflight_q),
    .dat_inflight_bank_i(u_die_dat.inflight_bank_q),
    .dat_fetch_i(u_die_dat.fetch_ptr_q),
    .dat_write_i(u_die_dat.wr_ptr_q),
    .dat_buf_read_i(u_die_dat.buf_rd_q),
    .dat_buf_write_i(u_die_dat.buf_wr_q),
    .dat_buf_count_i(u_die_dat.buf_count_q),
    .dat_buf_i(u_die_dat.buf_q),
    .dat_ram0_i(u_die_dat.g_bank[0].u_ram.mem_q),
    .dat_ram1_i(u_die_dat.g_bank[1].u_ram.mem_q),
    .dat_ram_out_i({u_die_dat.g_bank[1].u_ram.rdata_q, u_die_dat.g_bank[0].u_ram.rdata_q}),
    .lost_i(lost_q),
    .reject_i(reject_q),
    .walk_i(walk_q),
    .harness_lost_i(`THC_ONCE_HARNESS_LOST),
    .harness_reject_i(`THC_ONCE_HARNESS_REJECT),
    .err_unknown_id_i(err_unknown_id_o),
    .err_bad_msg_i(err_bad_msg_o),
    .owed_i(u_once_check.owed_q),
    .owed_kind_i(u_once_check.owed_kind_q),
    .grant_i(u_once_check.grant_q)
);
