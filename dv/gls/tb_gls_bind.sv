// =============================================================================
// tb_gls_bind.sv : checks and probe scopes bound into the netlist
// =============================================================================

bind thc_top tb_gls_xcheck u_gls_xcheck (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .control_i({
      b2d_req_valid_o,
      b2d_snp_valid_o,
      b2d_rsp_valid_o,
      b2d_dat_valid_o,
      d2b_req_crd_o,
      d2b_snp_crd_o,
      d2b_rsp_crd_o,
      d2b_dat_crd_o,
      pready_o,
      pslverr_o,
      irq_o
    }),
    .phy_tx_i (phy_tx_o),
    .phy_rx_i (phy_rx_i),
    .d2b_valid_i({
      d2b_req_valid_i,
      d2b_snp_valid_i,
      d2b_rsp_valid_i,
      d2b_dat_valid_i
    }),
    .d2b_payload_i({
      d2b_req_i,
      d2b_snp_i,
      d2b_rsp_i,
      d2b_dat_i
    }),
    .b2d_crd_i({
      b2d_req_crd_i,
      b2d_snp_crd_i,
      b2d_rsp_crd_i,
      b2d_dat_crd_i
    })
);

bind thc_top tb_gls_txn_probe u_txn ();
bind thc_top tb_gls_route_probe u_route ();
