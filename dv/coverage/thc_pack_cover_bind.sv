// =============================================================================
// thc_pack_cover_bind.sv : cover points bound into thc_pack
// =============================================================================

bind thc_pack thc_pack_cover u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .flush   (flush_i),
    .tx_valid(tx_valid_o),
    .tx_slots(tx_slots_o),
    .tx_ready(tx_ready_i),
    .credit  (credit_o)
);
