// =============================================================================
// thc_csr.sv : APB4 registers, error log, interrupts
// =============================================================================

`include "thc_assert.svh"

module thc_csr
  import thc_pkg::*;
#(
    parameter logic Reduced = 1'b0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // APB4
    input  logic                             psel_i,
    input  logic                             penable_i,
    input  logic                             pwrite_i,
    input  logic      [   ApbAddrW-1:0]      paddr_i,
    input  logic      [   ApbDataW-1:0]      pwdata_i,
    input  logic      [ ApbDataW/8-1:0]      pstrb_i,
    input  logic      [            2:0]      pprot_i,
    output logic      [   ApbDataW-1:0]      prdata_o,
    output logic                             pready_o,
    output logic                             pslverr_o,
    output logic                             irq_o,
    // configuration
    output logic      [  NumPlanes-1:0]      plane_en_o,
    output logic      [  NumPlanes-1:0]      retrain_o,
    output lane_vec_t [  NumPlanes-1:0]      lane_en_o,
    output logic      [           15:0]      cfg_window_o,
    output logic      [            7:0]      cfg_threshold_o,
    output logic      [           15:0]      cfg_check_len_o,
    output logic      [           19:0]      cfg_snp_timeout_o,
    output logic      [           15:0]      cfg_ack_timeout_o,
    output logic      [            7:0]      cfg_replay_limit_o,
    output logic      [            7:0]      cfg_undec_limit_o,
    output logic      [           31:0]      cfg_peer_lost_o,
    output logic      [           23:0]      cfg_recovery_tmo_o,
    // block status
    input  logic      [ NumStreams-1:0]      stream_plane_i,
    input  epoch_t                           epoch_i,
    input  logic      [            1:0]      peer_state_i,
    input  logic                             state_kept_i,
    input  logic                             cleanup_i,
    input  logic                             recovering_i,
    input  logic                             recovery_done_i,
    // plane status
    input  logic      [  NumPlanes-1:0]      plane_up_i,
    input  logic      [  NumPlanes-1:0]      training_i,
    input  logic      [  NumPlanes-1:0]      peer_valid_i,
    input  logic      [  NumPlanes-1:0]      reversed_i,
    input  logic      [  NumPlanes-1:0]      llr_idle_i,
    input  seq_t      [  NumPlanes-1:0]      last_good_i,
    input  lane_map_t [  NumPlanes-1:0]      rx_map_i,
    input  lane_map_t [  NumPlanes-1:0]      tx_map_i,
    input  lane_vec_t [  NumPlanes-1:0]      lock_fail_i,
    // counter events
    input  logic      [  NumPlanes-1:0]      cnt_tx_flit_i,
    input  logic      [  NumPlanes-1:0]      cnt_rx_flit_i,
    input  logic      [  NumPlanes-1:0]      cnt_replay_i,
    input  logic      [  NumPlanes-1:0]      cnt_nak_i,
    input  logic      [  NumPlanes-1:0]      cnt_corrected_i,
    input  logic      [  NumPlanes-1:0][1:0] cnt_snp_retry_i,
    input  logic      [  NumPlanes-1:0][1:0] cnt_stale_i,
    // errors, one request per code
    input  logic      [NumErrCodes-1:0]      err_valid_i,
    input  err_info_t [NumErrCodes-1:0]      err_info_i
);

  // ===========================================================================
  // Map
  // ===========================================================================

  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrVersion = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrLaneEn0 = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrLaneEn1 = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrDetWindow = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrDetThresh = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrCheckLen = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrSnpTimeout = 12'h02C;
  localparam logic [ApbAddrW-1:0] AddrAckTimeout = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrReplayLimit = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrUndecLimit = 12'h038;
  localparam logic [ApbAddrW-1:0] AddrPeerLost = 12'h03C;
  localparam logic [ApbAddrW-1:0] AddrRecoveryTmo = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h080;
  localparam logic [ApbAddrW-1:0] AddrErrLog = 12'h090;
  localparam logic [ApbAddrW-1:0] AddrErrCtx = 12'h094;
  localparam logic [ApbAddrW-1:0] AddrIntStatus = 12'h0A0;
  localparam logic [ApbAddrW-1:0] AddrIntEnable = 12'h0A4;
  localparam logic [ApbAddrW-1:0] AddrPlaneBase = 12'h100;

  // plane block offsets
  localparam logic [5:0] PoffStatus = 6'h00;
  localparam logic [5:0] PoffLaneMap = 6'h04;
  localparam logic [5:0] PoffLockFail = 6'h08;
  localparam logic [5:0] PoffTxFlits = 6'h10;
  localparam logic [5:0] PoffRxFlits = 6'h14;
  localparam logic [5:0] PoffReplays = 6'h18;
  localparam logic [5:0] PoffNaks = 6'h1C;
  localparam logic [5:0] PoffCorrected = 6'h20;
  localparam logic [5:0] PoffSnpRetry = 6'h24;
  localparam logic [5:0] PoffStaleRsp = 6'h28;

  localparam int unsigned NumCounters = 7;
  localparam logic [31:0] IdValue = 32'h5448_4343;
  localparam logic [31:0] VersionValue = {15'd0, Reduced, 8'h01, 8'h00};

  // interrupt bits
  localparam int unsigned IntPlaneUp0 = 16;
  localparam int unsigned IntRecovery = 18;
  localparam logic [31:0] IntMask = 32'h0007_3FFE;

  // ===========================================================================
  // Access decode
  // ===========================================================================

  logic                sample;
  logic                sampled_q;
  logic                access;
  logic                wr_access;
  logic [        31:0] wr_mask;
  logic [ApbAddrW-1:0] addr;
  logic                plane_hit;
  logic                plane_sel;
  logic [         5:0] plane_off;

  // Read data and the error flag are registered once per transfer, in its
  // first selected cycle after reset, and pready follows one cycle later.
  assign sample    = psel_i && !sampled_q;
  assign access    = psel_i && penable_i && pready_o;
  assign wr_access = access && pwrite_i;
  assign addr      = paddr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampled_q <= 1'b0;
    end else if (access) begin
      sampled_q <= 1'b0;
    end else if (sample) begin
      sampled_q <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < ApbDataW / 8; b++) begin
      wr_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  assign plane_hit = (addr[ApbAddrW-1:7] == AddrPlaneBase[ApbAddrW-1:7]);
  assign plane_sel = addr[6];
  assign plane_off = addr[5:0];

  // ===========================================================================
  // Writable registers
  // ===========================================================================

  logic      [NumPlanes-1:0] plane_en_q;
  logic      [NumPlanes-1:0] retrain_q;
  lane_vec_t [NumPlanes-1:0] lane_en_q;
  logic      [         15:0] window_q;
  logic      [          7:0] threshold_q;
  logic      [         15:0] check_len_q;
  logic      [         19:0] snp_timeout_q;
  logic      [         15:0] ack_timeout_q;
  logic      [          7:0] replay_limit_q;
  logic      [          7:0] undec_limit_q;
  logic      [         31:0] peer_lost_q;
  logic      [         23:0] recovery_tmo_q;
  logic      [         31:0] int_enable_q;

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plane_en_q     <= '1;
      retrain_q      <= '0;
      lane_en_q      <= '{default: '1};
      window_q       <= 16'd4096;
      threshold_q    <= 8'd4;
      check_len_q    <= 16'd2048;
      snp_timeout_q  <= 20'd16384;
      ack_timeout_q  <= 16'd512;
      replay_limit_q <= 8'd8;
      undec_limit_q  <= 8'd64;
      peer_lost_q    <= 32'd262144;
      recovery_tmo_q <= 24'd65536;
      int_enable_q   <= '0;
    end else begin
      retrain_q <= '0;
      if (wr_access) begin
        unique case (addr)
          AddrCtrl: begin
            plane_en_q <= merge({30'd0, plane_en_q}, pwdata_i, wr_mask) [NumPlanes-1:0];
            retrain_q  <= (pwdata_i[5:4] & wr_mask[5:4]);
          end
          AddrLaneEn0: lane_en_q[0] <= merge({14'd0, lane_en_q[0]}, pwdata_i, wr_mask) [17:0];
          AddrLaneEn1: lane_en_q[1] <= merge({14'd0, lane_en_q[1]}, pwdata_i, wr_mask) [17:0];
          AddrDetWindow: window_q <= merge({16'd0, window_q}, pwdata_i, wr_mask) [15:0];
          AddrDetThresh: threshold_q <= merge({24'd0, threshold_q}, pwdata_i, wr_mask) [7:0];
          AddrCheckLen: check_len_q <= merge({16'd0, check_len_q}, pwdata_i, wr_mask) [15:0];
          AddrSnpTimeout: snp_timeout_q <= merge({12'd0, snp_timeout_q}, pwdata_i, wr_mask) [19:0];
          AddrAckTimeout: ack_timeout_q <= merge({16'd0, ack_timeout_q}, pwdata_i, wr_mask) [15:0];
          AddrReplayLimit:
          replay_limit_q <= merge({24'd0, replay_limit_q}, pwdata_i, wr_mask) [7:0];
          AddrUndecLimit: undec_limit_q <= merge({24'd0, undec_limit_q}, pwdata_i, wr_mask) [7:0];
          AddrPeerLost: peer_lost_q <= merge(peer_lost_q, pwdata_i, wr_mask);
          AddrRecoveryTmo:
          recovery_tmo_q <= merge({8'd0, recovery_tmo_q}, pwdata_i, wr_mask) [23:0];
          AddrIntEnable: int_enable_q <= merge(int_enable_q, pwdata_i, wr_mask) & IntMask;
          default: ;
        endcase
      end
    end
  end

  assign plane_en_o         = plane_en_q;
  assign retrain_o          = retrain_q & plane_en_q;
  assign lane_en_o          = lane_en_q;
  assign cfg_window_o       = window_q;
  assign cfg_threshold_o    = threshold_q;
  assign cfg_check_len_o    = check_len_q;
  assign cfg_snp_timeout_o  = snp_timeout_q;
  assign cfg_ack_timeout_o  = ack_timeout_q;
  assign cfg_replay_limit_o = replay_limit_q;
  assign cfg_undec_limit_o  = undec_limit_q;
  assign cfg_peer_lost_o    = peer_lost_q;
  assign cfg_recovery_tmo_o = recovery_tmo_q;

  // ===========================================================================
  // Counters
  // ===========================================================================

  // snoop retries and stale responses come two a cycle at most
  logic [NumPlanes-1:0][NumCounters-1:0][ 1:0] cnt_event;
  logic [NumPlanes-1:0][NumCounters-1:0][31:0] cnt_q;

  always_comb begin
    for (int unsigned p = 0; p < NumPlanes; p++) begin
      cnt_event[p] = {
        cnt_stale_i[p],
        cnt_snp_retry_i[p],
        {1'b0, cnt_corrected_i[p]},
        {1'b0, cnt_nak_i[p]},
        {1'b0, cnt_replay_i[p]},
        {1'b0, cnt_rx_flit_i[p]},
        {1'b0, cnt_tx_flit_i[p]}
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPlanes; p++) begin
        for (int unsigned c = 0; c < NumCounters; c++) begin
          cnt_q[p][c] <= cnt_q[p][c] + 32'(cnt_event[p][c]);
        end
      end
    end
  end

  // ===========================================================================
  // First-error log
  // ===========================================================================

  logic                                log_valid_q;
  logic                                log_more_q;
  err_code_e                           log_code_q;
  err_info_t                           log_info_q;
  logic                                log_clear;
  logic                                any_err;
  logic      [        NumErrCodes-1:0] err_valid;
  logic      [$clog2(NumErrCodes)-1:0] first_code;
  logic                                several;

  // code zero means no error and is never logged
  assign err_valid = err_valid_i & ~NumErrCodes'(1);
  assign any_err   = |err_valid;
  assign log_clear = wr_access && (addr == AddrErrLog) && pwdata_i[0] && pstrb_i[0];

  always_comb begin
    first_code = '0;
    for (int i = NumErrCodes - 1; i >= 1; i--) begin
      if (err_valid[i]) begin
        first_code = ($clog2(NumErrCodes))'(i);
      end
    end
  end

  assign several = (err_valid & (err_valid - NumErrCodes'(1))) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_more_q  <= 1'b0;
      log_code_q  <= ERR_NONE;
      log_info_q  <= '0;
    end else begin
      if (log_clear) begin
        log_valid_q <= 1'b0;
        log_more_q  <= 1'b0;
        log_code_q  <= ERR_NONE;
        log_info_q  <= '0;
      end
      if (any_err && (!log_valid_q || log_clear)) begin
        log_valid_q <= 1'b1;
        log_more_q  <= several;
        log_code_q  <= err_code_e'(first_code);
        log_info_q  <= err_info_i[first_code];
      end else if (any_err && log_valid_q) begin
        log_more_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [         31:0] int_status_q;
  logic [         31:0] int_set;
  logic [         31:0] int_clear;
  logic [NumPlanes-1:0] plane_up_q;

  always_comb begin
    int_set = '0;
    int_set[NumErrCodes-1:1] = err_valid[NumErrCodes-1:1];
    for (int unsigned p = 0; p < NumPlanes; p++) begin
      int_set[IntPlaneUp0+p] = plane_up_i[p] && !plane_up_q[p];
    end
    int_set[IntRecovery] = recovery_done_i;
    int_set = int_set & IntMask;
  end

  assign int_clear = (wr_access && (addr == AddrIntStatus)) ? (pwdata_i & wr_mask) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
      plane_up_q   <= '0;
    end else begin
      int_status_q <= (int_status_q & ~int_clear) | int_set;
      plane_up_q   <= plane_up_i;
    end
  end

  assign irq_o = |(int_status_q & int_enable_q);

  // ===========================================================================
  // Read data, registered in the setup phase
  // ===========================================================================

  logic [31:0] rdata_d, rdata_q;
  logic mapped_d, slverr_q;

  always_comb begin
    rdata_d  = '0;
    mapped_d = 1'b1;
    if (plane_hit) begin
      unique case (plane_off)
        PoffStatus: begin
          rdata_d[0]    = plane_up_i[plane_sel];
          rdata_d[1]    = training_i[plane_sel];
          rdata_d[2]    = peer_valid_i[plane_sel];
          rdata_d[3]    = reversed_i[plane_sel];
          rdata_d[4]    = llr_idle_i[plane_sel];
          rdata_d[5]    = rx_map_i[plane_sel].half;
          rdata_d[6]    = tx_map_i[plane_sel].half;
          rdata_d[15:8] = last_good_i[plane_sel];
        end
        PoffLaneMap: begin
          rdata_d[11:0]  = rx_map_i[plane_sel];
          rdata_d[27:16] = tx_map_i[plane_sel];
        end
        PoffLockFail:  rdata_d[NumLanes-1:0] = lock_fail_i[plane_sel];
        PoffTxFlits:   rdata_d = cnt_q[plane_sel][0];
        PoffRxFlits:   rdata_d = cnt_q[plane_sel][1];
        PoffReplays:   rdata_d = cnt_q[plane_sel][2];
        PoffNaks:      rdata_d = cnt_q[plane_sel][3];
        PoffCorrected: rdata_d = cnt_q[plane_sel][4];
        PoffSnpRetry:  rdata_d = cnt_q[plane_sel][5];
        PoffStaleRsp:  rdata_d = cnt_q[plane_sel][6];
        default:       mapped_d = 1'b0;
      endcase
    end else begin
      unique case (addr)
        AddrId:          rdata_d = IdValue;
        AddrVersion:     rdata_d = VersionValue;
        AddrCtrl:        rdata_d[NumPlanes-1:0] = plane_en_q;
        AddrLaneEn0:     rdata_d[NumLanes-1:0] = lane_en_q[0];
        AddrLaneEn1:     rdata_d[NumLanes-1:0] = lane_en_q[1];
        AddrDetWindow:   rdata_d[15:0] = window_q;
        AddrDetThresh:   rdata_d[7:0] = threshold_q;
        AddrCheckLen:    rdata_d[15:0] = check_len_q;
        AddrSnpTimeout:  rdata_d[19:0] = snp_timeout_q;
        AddrAckTimeout:  rdata_d[15:0] = ack_timeout_q;
        AddrReplayLimit: rdata_d[7:0] = replay_limit_q;
        AddrUndecLimit:  rdata_d[7:0] = undec_limit_q;
        AddrPeerLost:    rdata_d = peer_lost_q;
        AddrRecoveryTmo: rdata_d[23:0] = recovery_tmo_q;
        AddrStatus: begin
          rdata_d[NumPlanes-1:0] = plane_up_i;
          rdata_d[5:4]           = stream_plane_i;
          rdata_d[11:8]          = epoch_i;
          rdata_d[13:12]         = peer_state_i;
          rdata_d[16]            = state_kept_i;
          rdata_d[17]            = cleanup_i;
          rdata_d[18]            = recovering_i;
        end
        AddrErrLog: begin
          rdata_d[0]     = log_valid_q;
          rdata_d[1]     = log_more_q;
          rdata_d[12:8]  = log_code_q;
          rdata_d[16]    = log_info_q.plane;
          rdata_d[20]    = log_info_q.stream;
          rdata_d[28:24] = log_info_q.mtype;
        end
        AddrErrCtx:      rdata_d = log_info_q.ctx;
        AddrIntStatus:   rdata_d = int_status_q;
        AddrIntEnable:   rdata_d = int_enable_q;
        default:         mapped_d = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q  <= '0;
      slverr_q <= 1'b0;
    end else if (sample) begin
      rdata_q  <= pwrite_i ? '0 : rdata_d;
      slverr_q <= !mapped_d || (addr[1:0] != 2'b00);
    end
  end

  // writes to an unmapped address change nothing because every case above
  // matches only a mapped offset
  assign pready_o  = sampled_q;
  assign prdata_o  = (access && !pwrite_i && !slverr_q) ? rdata_q : '0;
  assign pslverr_o = access && slverr_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  `THC_ASSERT(csr_penable_after_setup, penable_i && psel_i && pready_o |-> $past(psel_i), clk_i,
              rst_ni)
  `THC_ASSERT(csr_log_code_nonzero, log_valid_q |-> log_code_q != ERR_NONE, clk_i, rst_ni)
  `THC_ASSERT(csr_irq_known, !$isunknown(irq_o), clk_i, rst_ni)
  `THC_ASSERT(csr_stable_addr, psel_i && penable_i && !pready_o |=> $stable(paddr_i), clk_i, rst_ni)

endmodule
