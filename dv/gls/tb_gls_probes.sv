// =============================================================================
// tb_gls_probes.sv : empty scopes for the top bench's occupancy probes
// =============================================================================

// The top bench samples the occupancy of out_trk, in_trk, pack and snp_retry
// under the transaction layer through hierarchical references for its
// throughput report. The gate netlist has no such scopes, so these modules are
// bound into it with every count held at zero, and occupancy is not measured
// at gate level.

module tb_gls_out_trk_probe
  import thc_pkg::*;
  import thc_out_trk_pkg::*;
();

  logic [OpenCntW-1:0]                   open_count_o = '0;
  logic [NumStreams-1:0][OpenCntW-1:0]   wb_pending_q = '0;
  logic [NumStreams-1:0][OpenCntW-1:0]   link_wb_count = '0;

endmodule

module tb_gls_in_trk_req_probe
  import thc_in_trk_pkg::*;
();

  req_state_e [NumBanks-1:0][ReqRows-1:0] state_q = '0;

endmodule

module tb_gls_in_trk_probe ();

  tb_gls_in_trk_req_probe u_req ();

endmodule

module tb_gls_pack_probe
  import thc_pkg::*;
  import thc_txn_pkg::*;
();

  crd_vec_t [NumStreams-1:0] credit_o = '0;

endmodule

module tb_gls_snp_retry_probe
  import thc_in_trk_pkg::*;
();

  logic [NumBanks-1:0][SnpIdRows-1:0] active_q = '0;

endmodule

module tb_gls_txn_probe ();

  tb_gls_out_trk_probe u_out_trk ();
  tb_gls_in_trk_probe u_in_trk ();
  tb_gls_pack_probe u_pack ();
  tb_gls_snp_retry_probe u_snp_retry ();

endmodule
