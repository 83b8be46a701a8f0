// =============================================================================
// tb_gls_probes.sv : empty scopes for the top bench's occupancy probes
// =============================================================================

// The top bench samples the occupancy of out_trk, in_trk, pack and snp_retry
// under the transaction layer through hierarchical references for its
// throughput report, and the failover cases read the router's plane state. The gate netlist has no such scopes, so these modules are
// bound into it with every count held at zero, and occupancy is not measured
// at gate level.

module tb_gls_out_trk_probe
  import thc_pkg::*;
  import thc_out_trk_pkg::*;
();

  logic [OpenCntW-1:0]                 open_count_o = '0;
  logic [NumStreams-1:0][OpenCntW-1:0] wb_pending_q = '0;
  logic [NumStreams-1:0][OpenCntW-1:0] link_wb_count = '0;

endmodule

module tb_gls_in_trk_ans_probe
  import thc_in_trk_pkg::*;
();

  req_state_e [NumBanks-1:0][HalfReqRows-1:0] state_q = '0;

endmodule

module tb_gls_in_trk_half_probe ();

  tb_gls_in_trk_ans_probe u_ans ();

endmodule

module tb_gls_in_trk_probe
  import thc_pkg::*;
();

  for (genvar half = 0; half < NumStreams; half++) begin : g_half
    tb_gls_in_trk_half_probe u_half ();
  end

endmodule

module tb_gls_pack_probe
  import thc_pkg::*;
  import thc_txn_pkg::*;
();

  crd_vec_t [NumStreams-1:0] credit_o = '0;

endmodule

module tb_gls_snp_retry_probe
  import thc_snp_retry_pkg::*;
();

  logic [SnpBanks-1:0][SnpBankRows-1:0] active_q = '0;

endmodule

module tb_gls_txn_probe ();

  tb_gls_out_trk_probe u_out_trk ();
  tb_gls_in_trk_probe u_in_trk ();
  tb_gls_pack_probe u_pack ();
  tb_gls_snp_retry_probe u_snp_retry ();

endmodule

// The failover cases read the plane state of the router. Held at zero here,
// those cases would fail at gate level rather than pass, so only the smoke
// case is run on the netlist.
module tb_gls_route_probe
  import thc_pkg::*;
();

  logic [NumPlanes-1:0] plane_up_i = '0;
  logic [NumPlanes-1:0] tunnel_valid_o = '0;

endmodule
