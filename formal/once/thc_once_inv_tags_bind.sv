// =============================================================================
// thc_once_inv_tags_bind.sv : watched tag invariants on out_trk
// =============================================================================

`ifndef THC_ONCE_TAGS_PROVE
`define THC_ONCE_TAGS_PROVE '1
`endif
`ifndef THC_ONCE_TAGS_GIVEN
`define THC_ONCE_TAGS_GIVEN 0
`endif

bind thc_out_trk thc_once_inv_tags #(
    .Prove(`THC_ONCE_TAGS_PROVE),
    .Given(`THC_ONCE_TAGS_GIVEN)
) u_once_inv_tags (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .watch_i(u_once_check.watch_i),
    .open_i(u_once_check.tag_open_q[0]),
    .kind_i(u_once_check.tag_kind_q[0]),
    .granted_i(u_once_check.tag_granted_q[0]),
    .line_i(u_once_check.tag_line_q[0]),
    .grant_i(u_once_check.grant_q),
    .grant_tag_i(u_once_check.grant_tag_q),
    .req0_mem_i(g_intake[0].u_intake.u_queue.mem_q),
    .req1_mem_i(g_intake[1].u_intake.u_queue.mem_q),
    .req_rd_i({g_intake[1].u_intake.u_queue.rd_ptr_q, g_intake[0].u_intake.u_queue.rd_ptr_q}),
    .req_wr_i({g_intake[1].u_intake.u_queue.wr_ptr_q, g_intake[0].u_intake.u_queue.wr_ptr_q}),
    .req_count_i({g_intake[1].u_intake.u_queue.count_q, g_intake[0].u_intake.u_queue.count_q}),
    .wb_mem_i(u_wb_in.mem_q),
    .wb_rd_i(u_wb_in.rd_ptr_q),
    .wb_wr_i(u_wb_in.wr_ptr_q),
    .wb_count_i(u_wb_in.count_q),
    .rows_rd_i({
      g_bank[1].u_bank.g_parity[1].u_free.u_queue.rd_ptr_q,
      g_bank[1].u_bank.g_parity[0].u_free.u_queue.rd_ptr_q,
      g_bank[0].u_bank.g_parity[1].u_free.u_queue.rd_ptr_q,
      g_bank[0].u_bank.g_parity[0].u_free.u_queue.rd_ptr_q
    }),
    .rows_wr_i({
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
    .rsp_mem_i(u_die_rsp.mem_q),
    .rsp_rd_i(u_die_rsp.rd_ptr_q),
    .rsp_wr_i(u_die_rsp.wr_ptr_q),
    .rsp_count_i(u_die_rsp.count_q),
    .dat_ram0_i(u_die_dat.g_bank[0].u_ram.mem_q),
    .dat_ram1_i(u_die_dat.g_bank[1].u_ram.mem_q),
    .dat_rdata0_i(u_die_dat.g_bank[0].u_ram.rdata_q),
    .dat_rdata1_i(u_die_dat.g_bank[1].u_ram.rdata_q),
    .dat_buf_i(u_die_dat.buf_q),
    .dat_wr_i(u_die_dat.wr_ptr_q),
    .dat_fetch_i(u_die_dat.fetch_ptr_q),
    .dat_count_i(u_die_dat.count_q),
    .dat_unfetched_i(u_die_dat.unfetched_q),
    .dat_inflight_i(u_die_dat.inflight_q),
    .dat_inflight_bank_i(u_die_dat.inflight_bank_q),
    .dat_buf_rd_i(u_die_dat.buf_rd_q),
    .dat_buf_wr_i(u_die_dat.buf_wr_q),
    .dat_buf_count_i(u_die_dat.buf_count_q),
    .bank0_state_i(g_bank[0].u_bank.state_q),
    .bank1_state_i(g_bank[1].u_bank.state_q),
    .alloc_q_i({g_bank[1].u_bank.alloc_q, g_bank[0].u_bank.alloc_q}),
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
    .look_valid_i({g_bank[1].u_bank.look_valid_q, g_bank[0].u_bank.look_valid_q}),
    .look_act_i({g_bank[1].u_bank.look_act_q, g_bank[0].u_bank.look_act_q}),
    .look_free_i({g_bank[1].u_bank.look_free_q, g_bank[0].u_bank.look_free_q}),
    .look_parity_i({g_bank[1].u_bank.look_parity_q, g_bank[0].u_bank.look_parity_q}),
    .wbs_valid_i({g_bank[1].u_bank.wb_valid_q, g_bank[0].u_bank.wb_valid_q}),
    .wbs_discard_i({g_bank[1].u_bank.wb_discard_q, g_bank[0].u_bank.wb_discard_q}),
    .wbs_index_i({g_bank[1].u_bank.wb_index_q, g_bank[0].u_bank.wb_index_q}),
    .wait0_mem_i(g_intake[0].u_intake.u_wait.mem_q),
    .wait1_mem_i(g_intake[1].u_intake.u_wait.mem_q),
    .wait_rd_i({g_intake[1].u_intake.u_wait.rd_ptr_q, g_intake[0].u_intake.u_wait.rd_ptr_q}),
    .wait_count_i({g_intake[1].u_intake.u_wait.count_q, g_intake[0].u_intake.u_wait.count_q}),
    .wb_in_valid_i({g_bank[1].u_bank.wb_in_valid_q, g_bank[0].u_bank.wb_in_valid_q}),
    .wb_in_tag_i({g_bank[1].u_bank.wb_in_q.hdr.tag, g_bank[0].u_bank.wb_in_q.hdr.tag}),
    .look_ram00_i(g_bank[0].u_bank.g_parity[0].u_ram_lookup.mem_q),
    .look_ram01_i(g_bank[0].u_bank.g_parity[1].u_ram_lookup.mem_q),
    .look_ram10_i(g_bank[1].u_bank.g_parity[0].u_ram_lookup.mem_q),
    .look_ram11_i(g_bank[1].u_bank.g_parity[1].u_ram_lookup.mem_q),
    .wb_ram00_i(g_bank[0].u_bank.g_parity[0].u_ram_wb.mem_q),
    .wb_ram01_i(g_bank[0].u_bank.g_parity[1].u_ram_wb.mem_q),
    .wb_ram10_i(g_bank[1].u_bank.g_parity[0].u_ram_wb.mem_q),
    .wb_ram11_i(g_bank[1].u_bank.g_parity[1].u_ram_wb.mem_q),
    .look_rdata_i({
      g_bank[1].u_bank.g_parity[1].u_ram_lookup.rdata_q,
      g_bank[1].u_bank.g_parity[0].u_ram_lookup.rdata_q,
      g_bank[0].u_bank.g_parity[1].u_ram_lookup.rdata_q,
      g_bank[0].u_bank.g_parity[0].u_ram_lookup.rdata_q
    }),
    .wb_rdata_i({
      g_bank[1].u_bank.g_parity[1].u_ram_wb.rdata_q,
      g_bank[1].u_bank.g_parity[0].u_ram_wb.rdata_q,
      g_bank[0].u_bank.g_parity[1].u_ram_wb.rdata_q,
      g_bank[0].u_bank.g_parity[0].u_ram_wb.rdata_q
    })
);
