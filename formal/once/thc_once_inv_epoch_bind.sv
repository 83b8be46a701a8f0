// =============================================================================
// thc_once_inv_epoch_bind.sv : epoch counter invariants on every out_trk
// =============================================================================

// The task that proves the epoch properties takes the invariants as given,
// after another task has proved them.
`ifndef THC_ONCE_EPOCH_GIVEN
`define THC_ONCE_EPOCH_GIVEN 0
`endif

bind thc_out_trk thc_once_inv_epoch #(
    .Given(`THC_ONCE_EPOCH_GIVEN)
) u_once_inv_epoch (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .watch_i(),
    .entry_epoch_i(u_once_check.entry_epoch_q),
    .armed_i(u_once_check.armed_q),
    .epoch_hist_i(u_once_check.epoch_q),
    .added_i(u_open.added_q),
    .added_epoch_i(u_open.added_epoch_q),
    .epoch_open_i(u_open.epoch_open_q),
    .open_i(u_open.open_q),
    .free_valid_i(free_valid),
    .free_epoch_i(free_epoch),
    .state0_i(g_bank[0].u_bank.state_q),
    .alloc0_i(g_bank[0].u_bank.alloc_q),
    .alloc_row0_i(g_bank[0].u_bank.alloc_row_q),
    .alloc_state0_i(g_bank[0].u_bank.alloc_state_q),
    .free_push0_i({g_bank[0].u_bank.g_parity[1].free_push, g_bank[0].u_bank.g_parity[0].free_push}),
    .free_row0_i({g_bank[0].u_bank.g_parity[1].free_row, g_bank[0].u_bank.g_parity[0].free_row}),
    .look_valid0_i(g_bank[0].u_bank.look_valid_q),
    .look_free0_i(g_bank[0].u_bank.look_free_q),
    .look_parity0_i(g_bank[0].u_bank.look_parity_q),
    .look_entry0_i(g_bank[0].u_bank.look_entry),
    .wb_valid0_i(g_bank[0].u_bank.wb_valid_q),
    .wb_discard0_i(g_bank[0].u_bank.wb_discard_q),
    .wb_index0_i(g_bank[0].u_bank.wb_index_q),
    .wb_entry0_i(g_bank[0].u_bank.wb_entry),
    .look_mem00_i(g_bank[0].u_bank.g_parity[0].u_ram_lookup.mem_q),
    .look_mem01_i(g_bank[0].u_bank.g_parity[1].u_ram_lookup.mem_q),
    .wb_mem00_i(g_bank[0].u_bank.g_parity[0].u_ram_wb.mem_q),
    .wb_mem01_i(g_bank[0].u_bank.g_parity[1].u_ram_wb.mem_q),
    .state1_i(g_bank[1].u_bank.state_q),
    .alloc1_i(g_bank[1].u_bank.alloc_q),
    .alloc_row1_i(g_bank[1].u_bank.alloc_row_q),
    .alloc_state1_i(g_bank[1].u_bank.alloc_state_q),
    .free_push1_i({g_bank[1].u_bank.g_parity[1].free_push, g_bank[1].u_bank.g_parity[0].free_push}),
    .free_row1_i({g_bank[1].u_bank.g_parity[1].free_row, g_bank[1].u_bank.g_parity[0].free_row}),
    .look_valid1_i(g_bank[1].u_bank.look_valid_q),
    .look_free1_i(g_bank[1].u_bank.look_free_q),
    .look_parity1_i(g_bank[1].u_bank.look_parity_q),
    .look_entry1_i(g_bank[1].u_bank.look_entry),
    .wb_valid1_i(g_bank[1].u_bank.wb_valid_q),
    .wb_discard1_i(g_bank[1].u_bank.wb_discard_q),
    .wb_index1_i(g_bank[1].u_bank.wb_index_q),
    .wb_entry1_i(g_bank[1].u_bank.wb_entry),
    .look_mem10_i(g_bank[1].u_bank.g_parity[0].u_ram_lookup.mem_q),
    .look_mem11_i(g_bank[1].u_bank.g_parity[1].u_ram_lookup.mem_q),
    .wb_mem10_i(g_bank[1].u_bank.g_parity[0].u_ram_wb.mem_q),
    .wb_mem11_i(g_bank[1].u_bank.g_parity[1].u_ram_wb.mem_q)
);
