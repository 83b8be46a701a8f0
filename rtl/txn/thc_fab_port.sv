// =============================================================================
// thc_fab_port.sv : die interface, channel demux and mux
// =============================================================================

`include "thc_assert.svh"

module thc_fab_port
  import thc_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         ready_i,
    // die to bridge
    input  logic     [ReqLanes-1:0]      d2b_req_valid_i,
    input  fab_msg_t [ReqLanes-1:0]      d2b_req_i,
    output logic     [    CrdW-1:0]      d2b_req_crd_o,
    input  logic     [SnpLanes-1:0]      d2b_snp_valid_i,
    input  fab_msg_t [SnpLanes-1:0]      d2b_snp_i,
    output logic     [    CrdW-1:0]      d2b_snp_crd_o,
    input  logic     [RspLanes-1:0]      d2b_rsp_valid_i,
    input  fab_msg_t [RspLanes-1:0]      d2b_rsp_i,
    output logic     [    CrdW-1:0]      d2b_rsp_crd_o,
    input  logic     [DatLanes-1:0]      d2b_dat_valid_i,
    input  fab_dat_t [DatLanes-1:0]      d2b_dat_i,
    output logic     [    CrdW-1:0]      d2b_dat_crd_o,
    // bridge to die
    output logic     [ReqLanes-1:0]      b2d_req_valid_o,
    output fab_msg_t [ReqLanes-1:0]      b2d_req_o,
    input  logic     [    CrdW-1:0]      b2d_req_crd_i,
    output logic     [SnpLanes-1:0]      b2d_snp_valid_o,
    output fab_msg_t [SnpLanes-1:0]      b2d_snp_o,
    input  logic     [    CrdW-1:0]      b2d_snp_crd_i,
    output logic     [RspLanes-1:0]      b2d_rsp_valid_o,
    output fab_msg_t [RspLanes-1:0]      b2d_rsp_o,
    input  logic     [    CrdW-1:0]      b2d_rsp_crd_i,
    output logic     [DatLanes-1:0]      b2d_dat_valid_o,
    output fab_dat_t [DatLanes-1:0]      b2d_dat_o,
    input  logic     [    CrdW-1:0]      b2d_dat_crd_i,
    // out_trk: requests, COMP_ACK and WB_DATA from local caches
    output logic     [ReqLanes-1:0]      out_trk_req_valid_o,
    output fab_msg_t [ReqLanes-1:0]      out_trk_req_o,
    output logic     [ReqLanes-1:0]      out_trk_req_stream_o,
    input  logic     [ReqLanes-1:0]      out_trk_req_ready_i,
    output logic     [RspLanes-1:0]      out_trk_ack_valid_o,
    output fab_msg_t [RspLanes-1:0]      out_trk_ack_o,
    input  logic     [RspLanes-1:0]      out_trk_ack_ready_i,
    output logic     [DatLanes-1:0]      out_trk_wb_valid_o,
    output fab_dat_t [DatLanes-1:0]      out_trk_wb_o,
    input  logic     [DatLanes-1:0]      out_trk_wb_ready_i,
    // in_trk: answers of local homes and caches
    output logic     [RspLanes-1:0]      in_trk_rsp_valid_o,
    output fab_msg_t [RspLanes-1:0]      in_trk_rsp_o,
    input  logic     [RspLanes-1:0]      in_trk_rsp_ready_i,
    output logic     [DatLanes-1:0]      in_trk_dat_valid_o,
    output fab_dat_t [DatLanes-1:0]      in_trk_dat_o,
    input  logic     [DatLanes-1:0]      in_trk_dat_ready_i,
    // snp_retry: snoops of local homes
    output logic     [SnpLanes-1:0]      snp_retry_snp_valid_o,
    output fab_msg_t [SnpLanes-1:0]      snp_retry_snp_o,
    input  logic     [SnpLanes-1:0]      snp_retry_snp_ready_i,
    // messages for the die
    input  logic     [RspLanes-1:0]      out_trk_b2d_rsp_valid_i,
    input  fab_msg_t [RspLanes-1:0]      out_trk_b2d_rsp_i,
    output logic     [RspLanes-1:0]      out_trk_b2d_rsp_ready_o,
    input  logic     [DatLanes-1:0]      out_trk_b2d_dat_valid_i,
    input  fab_dat_t [DatLanes-1:0]      out_trk_b2d_dat_i,
    output logic     [DatLanes-1:0]      out_trk_b2d_dat_ready_o,
    input  logic     [ReqLanes-1:0]      in_trk_b2d_req_valid_i,
    input  fab_msg_t [ReqLanes-1:0]      in_trk_b2d_req_i,
    output logic     [ReqLanes-1:0]      in_trk_b2d_req_ready_o,
    input  logic     [SnpLanes-1:0]      in_trk_b2d_snp_valid_i,
    input  fab_msg_t [SnpLanes-1:0]      in_trk_b2d_snp_i,
    output logic     [SnpLanes-1:0]      in_trk_b2d_snp_ready_o,
    input  logic     [RspLanes-1:0]      in_trk_b2d_rsp_valid_i,
    input  fab_msg_t [RspLanes-1:0]      in_trk_b2d_rsp_i,
    output logic     [RspLanes-1:0]      in_trk_b2d_rsp_ready_o,
    input  logic     [DatLanes-1:0]      in_trk_b2d_dat_valid_i,
    input  fab_dat_t [DatLanes-1:0]      in_trk_b2d_dat_i,
    output logic     [DatLanes-1:0]      in_trk_b2d_dat_ready_o,
    input  logic     [RspLanes-1:0]      snp_retry_b2d_rsp_valid_i,
    input  fab_msg_t [RspLanes-1:0]      snp_retry_b2d_rsp_i,
    output logic     [RspLanes-1:0]      snp_retry_b2d_rsp_ready_o,
    input  logic     [DatLanes-1:0]      snp_retry_b2d_dat_valid_i,
    input  fab_dat_t [DatLanes-1:0]      snp_retry_b2d_dat_i,
    output logic     [DatLanes-1:0]      snp_retry_b2d_dat_ready_o,
    // status and errors per channel (0 req, 1 snp, 2 rsp, 3 dat)
    output logic     [         3:0][7:0] b2d_credit_o,
    output logic     [         3:0]      err_bad_op_o,
    output logic     [         3:0][3:0] err_op_o,
    output logic     [         3:0]      err_d2b_ovf_o,
    output logic     [         3:0]      err_d2b_stream_o,
    output logic     [         3:0]      err_b2d_ovf_o
);

  localparam int unsigned MsgW = $bits(fab_msg_t);
  localparam int unsigned DatW = $bits(fab_dat_t);

  // initial credits of the die-to-bridge buffers
  localparam int unsigned ReqCredits = 16;
  localparam int unsigned SnpCredits = 16;
  localparam int unsigned RspCredits = 32;
  localparam int unsigned DatCredits = 16;

  // opcode sets, one bit per fab_op_e
  localparam logic [15:0] ReqOps = 16'h000F;
  localparam logic [15:0] SnpOps = 16'h0030;
  localparam logic [15:0] RspOps = 16'h07C0;
  localparam logic [15:0] DatOps = 16'h3800;
  localparam logic [15:0] RspToInTrk = 16'h0740;  // all but COMP_ACK
  localparam logic [15:0] DatToInTrk = 16'h1800;  // all but WB_DATA

  // The request and snoop channels have one destination, so their second
  // destination ports stay unread. Only requests carry their stream.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [1:0][ReqLanes-1:0] req_valid;
  fab_msg_t [1:0][ReqLanes-1:0] req_msg;
  logic     [1:0][SnpLanes-1:0] snp_valid;
  fab_msg_t [1:0][SnpLanes-1:0] snp_msg;
  logic     [1:0][ReqLanes-1:0] req_stream;
  logic     [1:0][SnpLanes-1:0] snp_stream;
  logic     [1:0][RspLanes-1:0] rsp_stream;
  logic     [1:0][DatLanes-1:0] dat_stream;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [1:0][RspLanes-1:0] rsp_valid;
  fab_msg_t [1:0][RspLanes-1:0] rsp_msg;
  logic     [1:0][DatLanes-1:0] dat_valid;
  fab_dat_t [1:0][DatLanes-1:0] dat_msg;

  // ===========================================================================
  // Die to bridge
  // ===========================================================================

  thc_fab_port_rx #(
      .Lanes     (ReqLanes),
      .Width     (MsgW),
      .Credits   (ReqCredits),
      .AllowedOps(ReqOps),
      .SecondOps (16'h0000),
      .StreamHash(1'b1),
      .HeadReg   (1'b1)
  ) u_rx_req (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ready_i      (ready_i),
      .valid_i      (d2b_req_valid_i),
      .msg_i        (d2b_req_i),
      .crd_o        (d2b_req_crd_o),
      .dest_valid_o (req_valid),
      .dest_o       (req_msg),
      .dest_stream_o(req_stream),
      .dest_ready_i ({{ReqLanes{1'b0}}, out_trk_req_ready_i}),
      .err_bad_op_o (err_bad_op_o[0]),
      .err_op_o     (err_op_o[0]),
      .err_crd_ovf_o(err_d2b_ovf_o[0]),
      .err_stream_o (err_d2b_stream_o[0])
  );

  thc_fab_port_rx #(
      .Lanes     (SnpLanes),
      .Width     (MsgW),
      .Credits   (SnpCredits),
      .AllowedOps(SnpOps),
      .SecondOps (16'h0000),
      .HeadReg   (1'b1)
  ) u_rx_snp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ready_i      (ready_i),
      .valid_i      (d2b_snp_valid_i),
      .msg_i        (d2b_snp_i),
      .crd_o        (d2b_snp_crd_o),
      .dest_valid_o (snp_valid),
      .dest_o       (snp_msg),
      .dest_stream_o(snp_stream),
      .dest_ready_i ({{SnpLanes{1'b0}}, snp_retry_snp_ready_i}),
      .err_bad_op_o (err_bad_op_o[1]),
      .err_op_o     (err_op_o[1]),
      .err_crd_ovf_o(err_d2b_ovf_o[1]),
      .err_stream_o (err_d2b_stream_o[1])
  );

  thc_fab_port_rx #(
      .Lanes     (RspLanes),
      .Width     (MsgW),
      .Credits   (RspCredits),
      .AllowedOps(RspOps),
      .SecondOps (RspToInTrk)
  ) u_rx_rsp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ready_i      (ready_i),
      .valid_i      (d2b_rsp_valid_i),
      .msg_i        (d2b_rsp_i),
      .crd_o        (d2b_rsp_crd_o),
      .dest_valid_o (rsp_valid),
      .dest_o       (rsp_msg),
      .dest_stream_o(rsp_stream),
      .dest_ready_i ({in_trk_rsp_ready_i, out_trk_ack_ready_i}),
      .err_bad_op_o (err_bad_op_o[2]),
      .err_op_o     (err_op_o[2]),
      .err_crd_ovf_o(err_d2b_ovf_o[2]),
      .err_stream_o (err_d2b_stream_o[2])
  );

  thc_fab_port_rx #(
      .Lanes     (DatLanes),
      .Width     (DatW),
      .Credits   (DatCredits),
      .AllowedOps(DatOps),
      .SecondOps (DatToInTrk),
      .PortReg   (1'b0)
  ) u_rx_dat (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ready_i      (ready_i),
      .valid_i      (d2b_dat_valid_i),
      .msg_i        (d2b_dat_i),
      .crd_o        (d2b_dat_crd_o),
      .dest_valid_o (dat_valid),
      .dest_o       (dat_msg),
      .dest_stream_o(dat_stream),
      .dest_ready_i ({in_trk_dat_ready_i, out_trk_wb_ready_i}),
      .err_bad_op_o (err_bad_op_o[3]),
      .err_op_o     (err_op_o[3]),
      .err_crd_ovf_o(err_d2b_ovf_o[3]),
      .err_stream_o (err_d2b_stream_o[3])
  );

  assign out_trk_req_valid_o   = req_valid[0];
  assign out_trk_req_o         = req_msg[0];
  assign out_trk_req_stream_o  = req_stream[0];
  assign snp_retry_snp_valid_o = snp_valid[0];
  assign snp_retry_snp_o       = snp_msg[0];
  assign out_trk_ack_valid_o   = rsp_valid[0];
  assign out_trk_ack_o         = rsp_msg[0];
  assign in_trk_rsp_valid_o    = rsp_valid[1];
  assign in_trk_rsp_o          = rsp_msg[1];
  assign out_trk_wb_valid_o    = dat_valid[0];
  assign out_trk_wb_o          = dat_msg[0];
  assign in_trk_dat_valid_o    = dat_valid[1];
  assign in_trk_dat_o          = dat_msg[1];

  // ===========================================================================
  // Bridge to die
  // ===========================================================================

  thc_fab_port_tx #(
      .Lanes  (ReqLanes),
      .Width  (MsgW),
      .Sources(1)
  ) u_tx_req (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_valid_i  (in_trk_b2d_req_valid_i),
      .src_i        (in_trk_b2d_req_i),
      .src_ready_o  (in_trk_b2d_req_ready_o),
      .valid_o      (b2d_req_valid_o),
      .msg_o        (b2d_req_o),
      .crd_i        (b2d_req_crd_i),
      .credit_o     (b2d_credit_o[0]),
      .err_crd_ovf_o(err_b2d_ovf_o[0])
  );

  thc_fab_port_tx #(
      .Lanes  (SnpLanes),
      .Width  (MsgW),
      .Sources(1)
  ) u_tx_snp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_valid_i  (in_trk_b2d_snp_valid_i),
      .src_i        (in_trk_b2d_snp_i),
      .src_ready_o  (in_trk_b2d_snp_ready_o),
      .valid_o      (b2d_snp_valid_o),
      .msg_o        (b2d_snp_o),
      .crd_i        (b2d_snp_crd_i),
      .credit_o     (b2d_credit_o[1]),
      .err_crd_ovf_o(err_b2d_ovf_o[1])
  );

  thc_fab_port_tx #(
      .Lanes  (RspLanes),
      .Width  (MsgW),
      .Sources(3)
  ) u_tx_rsp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_valid_i  ({snp_retry_b2d_rsp_valid_i, in_trk_b2d_rsp_valid_i, out_trk_b2d_rsp_valid_i}),
      .src_i        ({snp_retry_b2d_rsp_i, in_trk_b2d_rsp_i, out_trk_b2d_rsp_i}),
      .src_ready_o  ({snp_retry_b2d_rsp_ready_o, in_trk_b2d_rsp_ready_o, out_trk_b2d_rsp_ready_o}),
      .valid_o      (b2d_rsp_valid_o),
      .msg_o        (b2d_rsp_o),
      .crd_i        (b2d_rsp_crd_i),
      .credit_o     (b2d_credit_o[2]),
      .err_crd_ovf_o(err_b2d_ovf_o[2])
  );

  thc_fab_port_tx #(
      .Lanes  (DatLanes),
      .Width  (DatW),
      .Sources(3)
  ) u_tx_dat (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_valid_i  ({snp_retry_b2d_dat_valid_i, in_trk_b2d_dat_valid_i, out_trk_b2d_dat_valid_i}),
      .src_i        ({snp_retry_b2d_dat_i, in_trk_b2d_dat_i, out_trk_b2d_dat_i}),
      .src_ready_o  ({snp_retry_b2d_dat_ready_o, in_trk_b2d_dat_ready_o, out_trk_b2d_dat_ready_o}),
      .valid_o      (b2d_dat_valid_o),
      .msg_o        (b2d_dat_o),
      .crd_i        (b2d_dat_crd_i),
      .credit_o     (b2d_credit_o[3]),
      .err_crd_ovf_o(err_b2d_ovf_o[3])
  );

  `THC_ASSERT_KNOWN(fab_port_crd_known, {d2b_req_crd_o, d2b_snp_crd_o, d2b_rsp_crd_o, d2b_dat_crd_o
                    }, clk_i, rst_ni)
  `THC_ASSERT(
      fab_port_no_credit_before_ready,
      !ready_i |=> (d2b_req_crd_o == '0 && d2b_snp_crd_o == '0 && d2b_rsp_crd_o == '0 && d2b_dat_crd_o == '0),
      clk_i, rst_ni)

endmodule
