// =============================================================================
// tb_top.sv : two sockets joined over both planes
// =============================================================================

module tb_top;

  import thc_pkg::*;
  import tb_top_pkg::*;

  import "DPI-C" function int thc_top_off_id();
  import "DPI-C" function int thc_top_off_version();
  import "DPI-C" function int thc_top_off_ctrl();
  import "DPI-C" function int thc_top_off_status();
  import "DPI-C" function int thc_top_off_err_log();
  import "DPI-C" function int thc_top_off_int_status();
  import "DPI-C" function int thc_top_off_lane_map(int plane);
  import "DPI-C" function int thc_top_off_counter(int plane, int index);
  import "DPI-C" function int thc_top_id_reset();
  import "DPI-C" function int thc_top_version_reset();
  import "DPI-C" function int thc_top_ack_timeout_reset();
  import "DPI-C" function int thc_top_replay_limit_reset();
  import "DPI-C" function int thc_top_undec_limit_reset();
  import "DPI-C" function int thc_top_version_reduced_mask();
  import "DPI-C" function int thc_top_status_plane_up_mask();
  import "DPI-C" function int thc_top_status_peer_state_mask();
  import "DPI-C" function int thc_top_status_peer_state_shift();
  import "DPI-C" function int thc_top_status_cleanup_mask();
  import "DPI-C" function int thc_top_int_err_mask();
  import "DPI-C" function int thc_top_err_log_code_mask();
  import "DPI-C" function int thc_top_err_log_code_shift();
  import "DPI-C" function int thc_top_lane_map_tx_mask();
  import "DPI-C" function int thc_top_lane_map_rx_mask();

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned Delay          = 64;
  localparam int unsigned DelayMax       = 256;
  localparam int unsigned LineCount      = 16384;
  localparam int unsigned LatencyBudget  = 32;
  localparam int unsigned WarmUp         = 20_000;
  localparam int unsigned Window         = 100_000;
  localparam int unsigned TargetPct      = 90;
  localparam int unsigned FailoverPct    = 85;
  localparam int unsigned ResumeBound    = 2_000;
  localparam int unsigned SpareBound     = 65_536;

  // Bench allowances, not limits of the block: training time, silence
  // before a hang is called, and the drain after traffic stops.
  localparam longint LinkBound  = 100_000;
  localparam longint StallLimit = 20_000;
  localparam longint DrainLimit = 200_000;

  localparam int unsigned CntTxFlits    = 0;
  localparam int unsigned CntReplays    = 2;
  localparam int unsigned CntCorrected  = 4;
  localparam int unsigned CntSnpRetries = 5;

  localparam int unsigned FaultOnes = 1;
  localparam int unsigned KillNoise = 1;

  localparam int unsigned HdrBase = CtrlBits + CrcBits;

  // ===========================================================================
  // Clock, resets and signals
  // ===========================================================================

  logic   clk   = 1'b0;
  logic   por_n = 1'b0;
  longint cycle = 0;
  logic rst_n [NumSockets];

  always #1 clk = ~clk;

  phy_word_t [NumPlanes-1:0] phy_tx [NumSockets];
  phy_word_t [NumPlanes-1:0] phy_rx [NumSockets];

  logic     [ReqLanes-1:0] d2b_req_valid [NumSockets];
  fab_msg_t [ReqLanes-1:0] d2b_req       [NumSockets];
  logic     [CrdW-1:0]     d2b_req_crd   [NumSockets];
  logic     [SnpLanes-1:0] d2b_snp_valid [NumSockets];
  fab_msg_t [SnpLanes-1:0] d2b_snp       [NumSockets];
  logic     [CrdW-1:0]     d2b_snp_crd   [NumSockets];
  logic     [RspLanes-1:0] d2b_rsp_valid [NumSockets];
  fab_msg_t [RspLanes-1:0] d2b_rsp       [NumSockets];
  logic     [CrdW-1:0]     d2b_rsp_crd   [NumSockets];
  logic     [DatLanes-1:0] d2b_dat_valid [NumSockets];
  fab_dat_t [DatLanes-1:0] d2b_dat       [NumSockets];
  logic     [CrdW-1:0]     d2b_dat_crd   [NumSockets];
  logic     [ReqLanes-1:0] b2d_req_valid [NumSockets];
  fab_msg_t [ReqLanes-1:0] b2d_req       [NumSockets];
  logic     [CrdW-1:0]     b2d_req_crd   [NumSockets];
  logic     [SnpLanes-1:0] b2d_snp_valid [NumSockets];
  fab_msg_t [SnpLanes-1:0] b2d_snp       [NumSockets];
  logic     [CrdW-1:0]     b2d_snp_crd   [NumSockets];
  logic     [RspLanes-1:0] b2d_rsp_valid [NumSockets];
  fab_msg_t [RspLanes-1:0] b2d_rsp       [NumSockets];
  logic     [CrdW-1:0]     b2d_rsp_crd   [NumSockets];
  logic     [DatLanes-1:0] b2d_dat_valid [NumSockets];
  fab_dat_t [DatLanes-1:0] b2d_dat       [NumSockets];
  logic     [CrdW-1:0]     b2d_dat_crd   [NumSockets];

  logic                psel    [NumSockets];
  logic                penable [NumSockets];
  logic                pwrite  [NumSockets];
  logic [ApbAddrW-1:0] paddr   [NumSockets];
  logic [31:0]         pwdata  [NumSockets];
  logic [3:0]          pstrb   [NumSockets];
  logic [31:0]         prdata  [NumSockets];
  logic                pready  [NumSockets];
  logic                pslverr [NumSockets];
  logic                irq     [NumSockets];

  initial begin
    for (int s = 0; s < NumSockets; s++) begin
      rst_n[s]   = 1'b0;
      psel[s]    = 1'b0;
      penable[s] = 1'b0;
      pwrite[s]  = 1'b0;
      paddr[s]   = '0;
      pwdata[s]  = '0;
      pstrb[s]   = '0;
    end
  end

  // ===========================================================================
  // Bridges and fabrics
  // ===========================================================================

  thc_top u_dut0 (
      .clk_i          (clk),
      .rst_ni         (rst_n[0]),
      .phy_tx_o       (phy_tx[0]),
      .phy_rx_i       (phy_rx[0]),
      .d2b_req_valid_i(d2b_req_valid[0]),
      .d2b_req_i      (d2b_req[0]),
      .d2b_req_crd_o  (d2b_req_crd[0]),
      .d2b_snp_valid_i(d2b_snp_valid[0]),
      .d2b_snp_i      (d2b_snp[0]),
      .d2b_snp_crd_o  (d2b_snp_crd[0]),
      .d2b_rsp_valid_i(d2b_rsp_valid[0]),
      .d2b_rsp_i      (d2b_rsp[0]),
      .d2b_rsp_crd_o  (d2b_rsp_crd[0]),
      .d2b_dat_valid_i(d2b_dat_valid[0]),
      .d2b_dat_i      (d2b_dat[0]),
      .d2b_dat_crd_o  (d2b_dat_crd[0]),
      .b2d_req_valid_o(b2d_req_valid[0]),
      .b2d_req_o      (b2d_req[0]),
      .b2d_req_crd_i  (b2d_req_crd[0]),
      .b2d_snp_valid_o(b2d_snp_valid[0]),
      .b2d_snp_o      (b2d_snp[0]),
      .b2d_snp_crd_i  (b2d_snp_crd[0]),
      .b2d_rsp_valid_o(b2d_rsp_valid[0]),
      .b2d_rsp_o      (b2d_rsp[0]),
      .b2d_rsp_crd_i  (b2d_rsp_crd[0]),
      .b2d_dat_valid_o(b2d_dat_valid[0]),
      .b2d_dat_o      (b2d_dat[0]),
      .b2d_dat_crd_i  (b2d_dat_crd[0]),
      .psel_i         (psel[0]),
      .penable_i      (penable[0]),
      .pwrite_i       (pwrite[0]),
      .paddr_i        (paddr[0]),
      .pwdata_i       (pwdata[0]),
      .pstrb_i        (pstrb[0]),
      .pprot_i        (3'b000),
      .prdata_o       (prdata[0]),
      .pready_o       (pready[0]),
      .pslverr_o      (pslverr[0]),
      .irq_o          (irq[0])
  );

  thc_top u_dut1 (
      .clk_i          (clk),
      .rst_ni         (rst_n[1]),
      .phy_tx_o       (phy_tx[1]),
      .phy_rx_i       (phy_rx[1]),
      .d2b_req_valid_i(d2b_req_valid[1]),
      .d2b_req_i      (d2b_req[1]),
      .d2b_req_crd_o  (d2b_req_crd[1]),
      .d2b_snp_valid_i(d2b_snp_valid[1]),
      .d2b_snp_i      (d2b_snp[1]),
      .d2b_snp_crd_o  (d2b_snp_crd[1]),
      .d2b_rsp_valid_i(d2b_rsp_valid[1]),
      .d2b_rsp_i      (d2b_rsp[1]),
      .d2b_rsp_crd_o  (d2b_rsp_crd[1]),
      .d2b_dat_valid_i(d2b_dat_valid[1]),
      .d2b_dat_i      (d2b_dat[1]),
      .d2b_dat_crd_o  (d2b_dat_crd[1]),
      .b2d_req_valid_o(b2d_req_valid[1]),
      .b2d_req_o      (b2d_req[1]),
      .b2d_req_crd_i  (b2d_req_crd[1]),
      .b2d_snp_valid_o(b2d_snp_valid[1]),
      .b2d_snp_o      (b2d_snp[1]),
      .b2d_snp_crd_i  (b2d_snp_crd[1]),
      .b2d_rsp_valid_o(b2d_rsp_valid[1]),
      .b2d_rsp_o      (b2d_rsp[1]),
      .b2d_rsp_crd_i  (b2d_rsp_crd[1]),
      .b2d_dat_valid_o(b2d_dat_valid[1]),
      .b2d_dat_o      (b2d_dat[1]),
      .b2d_dat_crd_i  (b2d_dat_crd[1]),
      .psel_i         (psel[1]),
      .penable_i      (penable[1]),
      .pwrite_i       (pwrite[1]),
      .paddr_i        (paddr[1]),
      .pwdata_i       (pwdata[1]),
      .pstrb_i        (pstrb[1]),
      .pprot_i        (3'b000),
      .prdata_o       (prdata[1]),
      .pready_o       (pready[1]),
      .pslverr_o      (pslverr[1]),
      .irq_o          (irq[1])
  );

  for (genvar s = 0; s < NumSockets; s++) begin : g_socket
    tb_top_fabric #(
        .Socket   (s),
        .LineCount(LineCount)
    ) u_fabric (
        .clk_i          (clk),
        .rst_ni         (rst_n[s]),
        .d2b_req_valid_o(d2b_req_valid[s]),
        .d2b_req_o      (d2b_req[s]),
        .d2b_req_crd_i  (d2b_req_crd[s]),
        .d2b_snp_valid_o(d2b_snp_valid[s]),
        .d2b_snp_o      (d2b_snp[s]),
        .d2b_snp_crd_i  (d2b_snp_crd[s]),
        .d2b_rsp_valid_o(d2b_rsp_valid[s]),
        .d2b_rsp_o      (d2b_rsp[s]),
        .d2b_rsp_crd_i  (d2b_rsp_crd[s]),
        .d2b_dat_valid_o(d2b_dat_valid[s]),
        .d2b_dat_o      (d2b_dat[s]),
        .d2b_dat_crd_i  (d2b_dat_crd[s]),
        .b2d_req_valid_i(b2d_req_valid[s]),
        .b2d_req_i      (b2d_req[s]),
        .b2d_req_crd_o  (b2d_req_crd[s]),
        .b2d_snp_valid_i(b2d_snp_valid[s]),
        .b2d_snp_i      (b2d_snp[s]),
        .b2d_snp_crd_o  (b2d_snp_crd[s]),
        .b2d_rsp_valid_i(b2d_rsp_valid[s]),
        .b2d_rsp_i      (b2d_rsp[s]),
        .b2d_rsp_crd_o  (b2d_rsp_crd[s]),
        .b2d_dat_valid_i(b2d_dat_valid[s]),
        .b2d_dat_i      (b2d_dat[s]),
        .b2d_dat_crd_o  (b2d_dat_crd[s])
    );
  end

  // ===========================================================================
  // Backplane, one model per plane and direction
  // ===========================================================================

  thc_backplane #(.Delay(Delay), .MaxDelay(DelayMax), .Salt(1)) u_bp_p0_ab (
      .clk_i (clk),
      .rst_ni(por_n),
      .tx_i  (phy_tx[0][0]),
      .rx_o  (phy_rx[1][0])
  );

  thc_backplane #(.Delay(Delay), .MaxDelay(DelayMax), .Salt(2)) u_bp_p0_ba (
      .clk_i (clk),
      .rst_ni(por_n),
      .tx_i  (phy_tx[1][0]),
      .rx_o  (phy_rx[0][0])
  );

  thc_backplane #(.Delay(Delay), .MaxDelay(DelayMax), .Salt(3)) u_bp_p1_ab (
      .clk_i (clk),
      .rst_ni(por_n),
      .tx_i  (phy_tx[0][1]),
      .rx_o  (phy_rx[1][1])
  );

  thc_backplane #(.Delay(Delay), .MaxDelay(DelayMax), .Salt(4)) u_bp_p1_ba (
      .clk_i (clk),
      .rst_ni(por_n),
      .tx_i  (phy_tx[1][1]),
      .rx_o  (phy_rx[0][1])
  );

  function automatic void set_flips_all(int unsigned ppm, int unsigned bits);
    u_bp_p0_ab.set_flips(ppm, bits, NumLanes);
    u_bp_p0_ba.set_flips(ppm, bits, NumLanes);
    u_bp_p1_ab.set_flips(ppm, bits, NumLanes);
    u_bp_p1_ba.set_flips(ppm, bits, NumLanes);
  endfunction

  function automatic void set_straight_all();
    u_bp_p0_ab.set_skew_max(0);
    u_bp_p0_ba.set_skew_max(0);
    u_bp_p1_ab.set_skew_max(0);
    u_bp_p1_ba.set_skew_max(0);
    u_bp_p0_ab.set_bit_shift(1'b0);
    u_bp_p0_ba.set_bit_shift(1'b0);
    u_bp_p1_ab.set_bit_shift(1'b0);
    u_bp_p1_ba.set_bit_shift(1'b0);
  endfunction

  // ===========================================================================
  // Flit probes at the PHY ports
  // ===========================================================================

  // payload bit k sits in row k/16 of column k%16, and column c on lane c
  function automatic bit payload_bit(phy_word_t word, int unsigned k);
    return word[k%PayCols][k/PayCols];
  endfunction

  function automatic hdr_t header_at(phy_word_t word, int unsigned slot);
    logic [HdrBits-1:0] bits;
    for (int i = 0; i < HdrBits; i++) bits[i] = payload_bit(word, HdrBase + slot * HdrBits + i);
    return hdr_t'(bits);
  endfunction

  function automatic bit is_sequenced(phy_word_t word);
    return payload_bit(word, 16);
  endfunction

  function automatic bit is_training(phy_word_t word);
    return word[0][15:0] == TrainMarker || word[0][15:0] == ~TrainMarker;
  endfunction

  function automatic bit has_data_message(phy_word_t word);
    if (!is_sequenced(word)) return 1'b0;
    for (int slot = 0; slot < NumHdrSlots; slot++) begin
      logic [4:0] mtype;
      for (int i = 0; i < 5; i++) mtype[i] = payload_bit(word, HdrBase + slot * HdrBits + i);
      if (mtype != MSG_NONE && payload_bit(word, HdrBase + slot * HdrBits + 6)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // data slots busy, per sending socket and plane
  bit              measuring;
  longint unsigned probe_cycles   [NumSockets][NumPlanes];
  longint unsigned probe_busy     [NumSockets][NumPlanes];
  longint unsigned probe_training [NumSockets][NumPlanes];

  // last sequenced flit and last flit with data, for the hang report
  longint last_sequenced [NumSockets][NumPlanes] = '{'{0, 0}, '{0, 0}};
  longint last_data      [NumSockets][NumPlanes] = '{'{0, 0}, '{0, 0}};

  always @(posedge clk) begin
    for (int s = 0; s < NumSockets; s++) begin
      for (int p = 0; p < NumPlanes; p++) begin
        if (!is_training(phy_tx[s][p]) && is_sequenced(phy_tx[s][p])) begin
          last_sequenced[s][p] = cycle;
          if (has_data_message(phy_tx[s][p])) last_data[s][p] = cycle;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (measuring) begin
      for (int s = 0; s < NumSockets; s++) begin
        for (int p = 0; p < NumPlanes; p++) begin
          probe_cycles[s][p]++;
          if (is_training(phy_tx[s][p])) probe_training[s][p]++;
          else if (has_data_message(phy_tx[s][p])) probe_busy[s][p]++;
        end
      end
    end
  end

  // Occupancy of the resources that can bound the throughput runs, sampled
  // through hierarchical references for the report only: out_trk entries,
  // in_trk request entries, write-data buffers, writeback line places, snoop
  // IDs, and the writeback and response-data credits held (both streams).
  localparam int OccItems = 7;
  localparam string OccName[OccItems] = '{"out_trk entries", "in_trk request entries",
      "write-data buffers", "writeback line places", "snoop IDs", "writeback credits held",
      "response-data credits held"};
  longint unsigned occ_sum [NumSockets][OccItems];
  int unsigned     occ_max [NumSockets][OccItems];
  int unsigned     occ_min [NumSockets][OccItems];
  longint unsigned occ_samples;

  function automatic void occ_sample(int s, int unsigned value[OccItems]);
    for (int item = 0; item < OccItems; item++) begin
      occ_sum[s][item] += value[item];
      if (value[item] > occ_max[s][item]) occ_max[s][item] = value[item];
      if (value[item] < occ_min[s][item]) occ_min[s][item] = value[item];
    end
  endfunction

  always @(posedge clk) begin
    if (measuring) begin
      int unsigned value[OccItems];
      value[0] = u_dut0.u_txn.u_out_trk.open_count_o;
      value[1] = 0;
      value[2] = 0;
      foreach (u_dut0.u_txn.u_in_trk.g_half[0].u_half.u_ans.state_q[b, r]) begin
        if (u_dut0.u_txn.u_in_trk.g_half[0].u_half.u_ans.state_q[b][r] != 0) value[1]++;
        if (u_dut0.u_txn.u_in_trk.g_half[0].u_half.u_ans.state_q[b][r] == thc_in_trk_pkg::REQ_WB_HOME)
          value[2]++;
        if (u_dut0.u_txn.u_in_trk.g_half[1].u_half.u_ans.state_q[b][r] != 0) value[1]++;
        if (u_dut0.u_txn.u_in_trk.g_half[1].u_half.u_ans.state_q[b][r] == thc_in_trk_pkg::REQ_WB_HOME)
          value[2]++;
      end
      value[3] = 0;
      value[5] = 0;
      value[6] = 0;
      for (int st = 0; st < NumStreams; st++) begin
        value[3] += u_dut0.u_txn.u_out_trk.wb_pending_q[st] + u_dut0.u_txn.u_out_trk.link_wb_count[st];
        value[5] += u_dut0.u_txn.u_pack.credit_o[st][thc_txn_pkg::QcWdat];
        value[6] += u_dut0.u_txn.u_pack.credit_o[st][thc_txn_pkg::QcRdat];
      end
      value[4] = $countones(u_dut0.u_txn.u_snp_retry.active_q);
      occ_sample(0, value);
      value[0] = u_dut1.u_txn.u_out_trk.open_count_o;
      value[1] = 0;
      value[2] = 0;
      foreach (u_dut1.u_txn.u_in_trk.g_half[0].u_half.u_ans.state_q[b, r]) begin
        if (u_dut1.u_txn.u_in_trk.g_half[0].u_half.u_ans.state_q[b][r] != 0) value[1]++;
        if (u_dut1.u_txn.u_in_trk.g_half[0].u_half.u_ans.state_q[b][r] == thc_in_trk_pkg::REQ_WB_HOME)
          value[2]++;
        if (u_dut1.u_txn.u_in_trk.g_half[1].u_half.u_ans.state_q[b][r] != 0) value[1]++;
        if (u_dut1.u_txn.u_in_trk.g_half[1].u_half.u_ans.state_q[b][r] == thc_in_trk_pkg::REQ_WB_HOME)
          value[2]++;
      end
      value[3] = 0;
      value[5] = 0;
      value[6] = 0;
      for (int st = 0; st < NumStreams; st++) begin
        value[3] += u_dut1.u_txn.u_out_trk.wb_pending_q[st] + u_dut1.u_txn.u_out_trk.link_wb_count[st];
        value[5] += u_dut1.u_txn.u_pack.credit_o[st][thc_txn_pkg::QcWdat];
        value[6] += u_dut1.u_txn.u_pack.credit_o[st][thc_txn_pkg::QcRdat];
      end
      value[4] = $countones(u_dut1.u_txn.u_snp_retry.active_q);
      occ_sample(1, value);
      occ_samples++;
    end
  end

  function automatic void print_occupancy();
    for (int s = 0; s < NumSockets; s++) begin
      for (int item = 0; item < OccItems; item++) begin
        $display("occupancy, socket %0d, %s: mean %0d, min %0d, max %0d", s, OccName[item],
                 (occ_samples == 0) ? 0 : occ_sum[s][item] / occ_samples, occ_min[s][item],
                 occ_max[s][item]);
      end
    end
  endfunction

  function automatic void clear_probes();
    for (int s = 0; s < NumSockets; s++) begin
      for (int p = 0; p < NumPlanes; p++) begin
        probe_cycles[s][p] = 0;
        probe_busy[s][p] = 0;
        probe_training[s][p] = 0;
      end
      for (int item = 0; item < OccItems; item++) begin
        occ_sum[s][item] = 0;
        occ_max[s][item] = 0;
        occ_min[s][item] = '1;
      end
    end
    occ_samples = 0;
  endfunction

  function automatic int unsigned busy_permille(int unsigned s, int unsigned p);
    if (probe_cycles[s][p] == 0) return 0;
    return int'((probe_busy[s][p] * 1000) / probe_cycles[s][p]);
  endfunction

  // ===========================================================================
  // Bench clock, watchdog and one-line results
  // ===========================================================================

  string  test_name;
  bit     watch;
  bit     finished;
  longint stall_limit = StallLimit;

  initial begin
    watch = 1'b0;
    finished = 1'b0;
    measuring = 1'b0;
    clear_probes();
  end

  function automatic int unsigned open_total();
    return caches[0].open_count + caches[1].open_count + homes[0].open_count() +
           homes[1].open_count() + ref_model.in_flight + ports[0].queued() + ports[1].queued();
  endfunction

  function automatic void report_state();
    for (int s = 0; s < NumSockets; s++) begin
      ports[s].report();
      $display("  die %0d: cache requests open %0d, home transactions open %0d, snoops open %0d",
               s, caches[s].open_count, homes[s].open_count(), homes[s].open_snoops);
      $display("  die %0d: last sequenced flit sent on planes 0 and 1 at %0d %0d, last with data at %0d %0d",
               s, last_sequenced[s][0], last_sequenced[s][1], last_data[s][0], last_data[s][1]);
    end
  endfunction

  // failed checks in the order found, the first one on the FAIL line
  string problems [$];
  bit    model_counted;

  // The reference model keeps the text of its first error only, so the
  // errors after it count as one more problem.
  function automatic void count_model_errors();
    bit listed;
    if (model_counted || ref_model.errors == 0) return;
    model_counted = 1'b1;
    listed = 1'b0;
    foreach (problems[k]) if (problems[k] == ref_model.first_error) listed = 1'b1;
    if (!listed) problems.push_back(ref_model.first_error);
    if (ref_model.errors > 1)
      problems.push_back($sformatf("%0d more reference model errors", ref_model.errors - 1));
  endfunction

  // Every problem gets a numbered line after their count, which the run
  // check reads to tell a single known failure from several.
  function automatic void finish_test(string reason);
    bit listed;
    if (finished) return;
    finished = 1'b1;
    listed = 1'b0;
    foreach (problems[k]) if (problems[k] == reason) listed = 1'b1;
    if (reason != "" && !listed) problems.push_back(reason);
    count_model_errors();
    $display("problems: %0d", problems.size());
    foreach (problems[k]) $display("problem %0d: %s", k + 1, problems[k]);
    if (problems.size() == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %s", test_name, problems[0]);
      $error("test %s failed", test_name);
    end
    $finish;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (ref_model != null) begin
      ref_model.cycle = cycle;
      if (!watch) ref_model.last_progress = cycle;
      if (watch && open_total() != 0 && cycle - ref_model.last_progress > stall_limit) begin
        $display("watchdog: no message for %0d cycles, %0d open", stall_limit, open_total());
        report_state();
        ref_model.report_flight(10);
        finish_test($sformatf("hung, nothing moved for %0d cycles", stall_limit));
      end
    end
  end

  // outputs while in reset and for two cycles after it ends
  int unsigned since_rise [NumSockets] = '{0, 0};

  always @(posedge clk) begin
    for (int s = 0; s < NumSockets; s++) begin
      if (!rst_n[s]) since_rise[s] = 0;
      else if (since_rise[s] < 1000) since_rise[s]++;
      if (ref_model != null && por_n && since_rise[s] <= 2) begin
        if (phy_tx[s] != '0 || b2d_req_valid[s] != '0 || b2d_snp_valid[s] != '0 ||
            b2d_rsp_valid[s] != '0 || b2d_dat_valid[s] != '0 || d2b_req_crd[s] != '0 ||
            d2b_snp_crd[s] != '0 || d2b_rsp_crd[s] != '0 || d2b_dat_crd[s] != '0 ||
            pready[s] !== 1'b0 || pslverr[s] !== 1'b0 || irq[s] !== 1'b0) begin
          ref_model.error($sformatf("socket %0d drives outputs %0d cycles after reset: phy %0d valid %b%b%b%b credits %0d %0d %0d %0d pready %b pslverr %b irq %b",
                                    s, since_rise[s], phy_tx[s] != '0, b2d_req_valid[s] != 0,
                                    b2d_snp_valid[s] != 0, b2d_rsp_valid[s] != 0,
                                    b2d_dat_valid[s] != 0, d2b_req_crd[s], d2b_snp_crd[s],
                                    d2b_rsp_crd[s], d2b_dat_crd[s], pready[s], pslverr[s], irq[s]));
        end
      end
    end
  end

  // no wait state once out of reset, in the runs that arm the check
  bit apb_wait_check = 1'b0;

  always @(posedge clk) begin
    for (int s = 0; s < NumSockets; s++) begin
      if (apb_wait_check && rst_n[s] && since_rise[s] > 4 && psel[s] && penable[s] &&
          pready[s] !== 1'b1)
        ref_model.error($sformatf("APB %0d: wait state %0d cycles after reset", s, since_rise[s]));
    end
  end

  // ===========================================================================
  // APB
  // ===========================================================================

  // Background checks read registers beside the test's own accesses, so one
  // access at a time holds each socket's bus. The flag is tested and set with
  // no wait between, so two processes woken in one step cannot both take it.
  bit apb_busy [NumSockets];

  task automatic apb(input int unsigned s, input bit write, input int unsigned addr,
                     input logic [31:0] wdata, output logic [31:0] rdata, output bit slverr);
    longint waited;
    while (apb_busy[s]) @(posedge clk);
    apb_busy[s] = 1'b1;
    @(posedge clk);
    psel[s]    <= 1'b1;
    penable[s] <= 1'b0;
    pwrite[s]  <= write;
    paddr[s]   <= ApbAddrW'(addr);
    pwdata[s]  <= wdata;
    pstrb[s]   <= 4'hF;
    @(posedge clk);
    penable[s] <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (pready[s] !== 1'b1 && waited < 10_000);
    rdata  = prdata[s];
    slverr = pslverr[s];
    if (pready[s] !== 1'b1) ref_model.error($sformatf("APB %0d: no pready at %h", s, addr));
    psel[s]    <= 1'b0;
    penable[s] <= 1'b0;
    apb_busy[s] = 1'b0;
  endtask

  task automatic reg_read(input int unsigned s, input int unsigned addr, output logic [31:0] data);
    bit slverr;
    apb(s, 1'b0, addr, '0, data, slverr);
    if (slverr) ref_model.error($sformatf("APB %0d: read of %h answered an error", s, addr));
  endtask

  task automatic reg_write(input int unsigned s, input int unsigned addr, input logic [31:0] data);
    logic [31:0] unused;
    bit slverr;
    apb(s, 1'b1, addr, data, unused, slverr);
    if (slverr) ref_model.error($sformatf("APB %0d: write of %h answered an error", s, addr));
  endtask

  // ===========================================================================
  // Common steps
  // ===========================================================================

  task automatic reset_all();
    repeat (4) @(posedge clk);
    por_n = 1'b1;
    repeat (2) @(posedge clk);
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
  endtask

  task automatic wait_link(input logic [1:0] planes, input longint bound);
    logic [31:0] status [NumSockets];
    longint start;
    start = cycle;
    forever begin
      reg_read(0, thc_top_off_status(), status[0]);
      reg_read(1, thc_top_off_status(), status[1]);
      status[0] &= 32'(thc_top_status_plane_up_mask());
      status[1] &= 32'(thc_top_status_plane_up_mask());
      if ((status[0] & planes) == planes && (status[1] & planes) == planes) break;
      if (cycle - start > bound) begin
        finish_test($sformatf("planes %b not up after %0d cycles (status %h %h)", planes, bound,
                              status[0], status[1]));
      end
      repeat (200) @(posedge clk);
    end
    $display("planes %b up at cycle %0d", planes, cycle);
  endtask

  task automatic check_identity();
    logic [31:0] value;
    for (int s = 0; s < NumSockets; s++) begin
      reg_read(s, thc_top_off_id(), value);
      if (value != 32'(thc_top_id_reset())) ref_model.error($sformatf("ID %0d reads %h", s, value));
      reg_read(s, thc_top_off_version(), value);
`ifdef THC_REDUCED
      if (value != (32'(thc_top_version_reset()) | 32'(thc_top_version_reduced_mask())))
`else
      if (value != 32'(thc_top_version_reset()))
`endif
        ref_model.error($sformatf("VERSION %0d reads %h", s, value));
    end
  endtask

  task automatic set_planes(input logic [1:0] planes);
    for (int s = 0; s < NumSockets; s++) reg_write(s, thc_top_off_ctrl(), 32'(planes));
  endtask

  task automatic traffic(input bit on);
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].enabled = on;
      homes[s].enabled = on;
    end
  endtask

  task automatic drain(output string reason);
    longint start;
    traffic(1'b0);
    start = cycle;
    reason = "";
    while (open_total() != 0 && cycle - start < DrainLimit) @(posedge clk);
    if (open_total() != 0) begin
      report_state();
      ref_model.report_flight(10);
      reason = $sformatf("%0d transactions still open %0d cycles after traffic stopped",
                         open_total(), DrainLimit);
    end
  endtask

  // error bits in INT_STATUS other than the ones a test expects
  task automatic check_errors(input logic [31:0] allowed, inout string reason);
    logic [31:0] value;
    logic [31:0] log_value;
    for (int s = 0; s < NumSockets; s++) begin
      reg_read(s, thc_top_off_int_status(), value);
      value &= 32'(thc_top_int_err_mask());
      if ((value & ~allowed) != 0 && reason == "") begin
        reg_read(s, thc_top_off_err_log(), log_value);
        reason = $sformatf("socket %0d logged errors %h, first code %0d (ERR_LOG %h)", s, value,
                           (log_value & 32'(thc_top_err_log_code_mask())) >>
                           thc_top_err_log_code_shift(), log_value);
      end
    end
  endtask

  task automatic print_counters();
    logic [31:0] value [4];
    for (int s = 0; s < NumSockets; s++) begin
      for (int p = 0; p < NumPlanes; p++) begin
        reg_read(s, thc_top_off_counter(p, CntTxFlits), value[0]);
        reg_read(s, thc_top_off_counter(p, CntReplays), value[1]);
        reg_read(s, thc_top_off_counter(p, CntCorrected), value[2]);
        reg_read(s, thc_top_off_counter(p, CntSnpRetries), value[3]);
        $display("socket %0d plane %0d: tx flits %0d replays %0d corrected %0d snoop retries %0d",
                 s, p, value[0], value[1], value[2], value[3]);
      end
    end
  endtask

  task automatic print_traffic();
    for (int s = 0; s < NumSockets; s++) begin
      $display("socket %0d cache: reads %0d upgrades %0d wbs %0d errors %0d, home: requests %0d snoops %0d (%0d answered with data by the peer) stale wbs %0d",
               s, caches[s].done[0] + caches[s].done[1], caches[s].done[2], caches[s].done[3],
               caches[s].errs, homes[s].requests, homes[s].snoops_sent,
               caches[1-s].snoop_data, homes[s].stale_wbs);
    end
    for (int s = 0; s < NumSockets; s++) begin
      $display("socket %0d mean cycles from request to completion: RD_SHARED %0d RD_UNIQUE %0d UPGRADE %0d WB %0d",
               s, caches[s].mean_wait(0), caches[s].mean_wait(1), caches[s].mean_wait(2),
               caches[s].mean_wait(3));
    end
    $display("reference: %0d messages matched, %0d completions, %0d value checks, %0d writes",
             ref_model.matched_count, ref_model.completions, ref_model.value_checks,
             ref_model.writes);
  endtask

  // Each end check that fails is a problem of its own. A figure the test
  // missed (shortfall) comes after them, so the FAIL line names a data or
  // completion fault ahead of it.
  task automatic close_test(input logic [31:0] allowed_errors, input string shortfall = "");
    string reason;
    drain(reason);
    if (reason != "") problem(reason);
    print_traffic();
    print_counters();
    reason = "";
    check_errors(allowed_errors, reason);
    if (reason != "") problem(reason);
    if (ref_model.completions == 0) problem("no transaction completed");
    count_model_errors();
    if (shortfall != "") begin
      $display("shortfall: %s", shortfall);
      problems.push_back(shortfall);
    end
    finish_test("");
  endtask

  // ===========================================================================
  // Traffic profiles
  // ===========================================================================

  function automatic void profile_light();
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].issue_pct = 5;
      homes[s].snoop_pct = 5;
    end
  endfunction

  function automatic void profile_random();
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].issue_pct = 40;
      homes[s].snoop_pct = 30;
      ports[s].hold_pct[ChReq] = 30;
      ports[s].hold_pct[ChSnp] = 30;
      ports[s].rx_initial[ChReq] = 8 + $urandom_range(56);
      ports[s].rx_initial[ChSnp] = 1 + $urandom_range(31);
    end
  endfunction

  function automatic void profile_full();
    int unsigned issue_pct;
    int unsigned wb_pct;
    int unsigned unique_pct;
    if (!$value$plusargs("issue_pct=%d", issue_pct)) issue_pct = 100;
    if (!$value$plusargs("wb_pct=%d", wb_pct)) wb_pct = 60;
    if (!$value$plusargs("unique_pct=%d", unique_pct)) unique_pct = 40;
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].issue_pct = issue_pct;
      caches[s].wb_pct = wb_pct;
      caches[s].read_unique_pct = unique_pct;
      homes[s].snoop_pct = 60;
      homes[s].latency = 64;
      ports[s].hold_pct[ChReq] = 5;
      ports[s].hold_pct[ChSnp] = 5;
      ports[s].rx_initial[ChReq] = 255;
      ports[s].rx_initial[ChSnp] = 255;
      ports[s].rx_initial[ChRsp] = 255;
      ports[s].rx_initial[ChDat] = 255;
    end
  endfunction

  // Reads, writebacks and snoops in about even shares, snoops answered
  // clean. A line is read shared, snooped while shared, upgraded, written
  // and written back.
  function automatic void profile_even();
    profile_full();
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].read_unique_pct = 0;
      caches[s].upgrade_pct = 50;
      caches[s].drop_pct = 0;
      caches[s].wb_pct = 100;
      caches[s].keep_shared_pct = 100;
      homes[s].clean_snoops = 1'b1;
      homes[s].clean_inv_pct = 0;
      homes[s].grant_e_pct = 0;
      homes[s].snoop_pct = 25;
    end
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_smoke(input bit one_plane);
    profile_light();
    reset_all();
    check_identity();
    if (one_plane) begin
      set_planes(2'b01);
      wait_link(2'b01, LinkBound);
    end else begin
      wait_link(2'b11, LinkBound);
    end

    // every initial d2b credit has arrived, and no more
    for (int s = 0; s < NumSockets; s++) begin
      if (ports[s].tx_credits[ChReq] != 16 || ports[s].tx_credits[ChSnp] != 16 ||
          ports[s].tx_credits[ChRsp] != 32 || ports[s].tx_credits[ChDat] != 16) begin
        ref_model.error($sformatf("socket %0d initial credits req %0d snp %0d rsp %0d dat %0d",
                                  s, ports[s].tx_credits[ChReq], ports[s].tx_credits[ChSnp],
                                  ports[s].tx_credits[ChRsp], ports[s].tx_credits[ChDat]));
      end
    end
    watch = 1'b1;
    traffic(1'b1);
    repeat (5_000) @(posedge clk);
    close_test('0);
  endtask

  task automatic test_random();
    profile_random();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);

    // Single flips are corrected and double flips force replays. Lanes are
    // taken in turn to keep each lane under the detector threshold.
    u_bp_p0_ab.set_flip_spread(1'b1);
    u_bp_p0_ba.set_flip_spread(1'b1);
    u_bp_p1_ab.set_flip_spread(1'b1);
    u_bp_p1_ba.set_flip_spread(1'b1);
    set_flips_all(5_000, 1);
    repeat (15_000) @(posedge clk);
    set_flips_all(1_000, 2);
    repeat (15_000) @(posedge clk);
    set_flips_all(0, 1);
    $display("backplane flips: %0d %0d %0d %0d events", u_bp_p0_ab.cnt_flip_events,
             u_bp_p0_ba.cnt_flip_events, u_bp_p1_ab.cnt_flip_events, u_bp_p1_ba.cnt_flip_events);
    close_test('0);
  endtask

  // data slots busy on plane 0 with plane 1 disabled, or on both planes
  task automatic test_throughput(input bit even_mix, input bit both_planes);
    string reason;
    logic [31:0] map;
    longint unsigned reads_before;
    longint unsigned wbs_before;
    longint unsigned snoops_before;
    int unsigned warm_up;
    int unsigned window;
    warm_up = WarmUp;
    window  = Window;
    void'($value$plusargs("warmup=%d", warm_up));
    void'($value$plusargs("window=%d", window));
    if (even_mix) profile_even();
    else profile_full();
    reset_all();
    if (!both_planes) set_planes(2'b01);
    wait_link(both_planes ? 2'b11 : 2'b01, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    repeat (warm_up) @(posedge clk);

    reads_before = caches[0].done[0] + caches[0].done[1] + caches[1].done[0] + caches[1].done[1];
    wbs_before = caches[0].done[3] + caches[1].done[3];
    snoops_before = homes[0].snoops_sent + homes[1].snoops_sent;
    clear_probes();
    measuring = 1'b1;
    repeat (window) @(posedge clk);
    measuring = 1'b0;

    $display("window of %0d cycles after %0d of warm-up: reads %0d writebacks %0d snoops %0d",
             window, warm_up,
             caches[0].done[0] + caches[0].done[1] + caches[1].done[0] + caches[1].done[1] -
             reads_before, caches[0].done[3] + caches[1].done[3] - wbs_before,
             homes[0].snoops_sent + homes[1].snoops_sent - snoops_before);
    print_occupancy();

    // first short or invalid slot figure, judged after the end checks
    reason = "";
    for (int s = 0; s < NumSockets; s++) begin
      for (int p = 0; p < (both_planes ? NumPlanes : 1); p++) begin
        $display("data slots busy, socket %0d to %0d on plane %0d: %0d.%0d%% (%0d of %0d flits, %0d training)",
                 s, 1 - s, p, busy_permille(s, p) / 10, busy_permille(s, p) % 10,
                 probe_busy[s][p], probe_cycles[s][p], probe_training[s][p]);
        if (probe_training[s][p] != 0 && reason == "") begin
          reason = $sformatf("plane %0d retrained during the window from socket %0d", p, s);
        end
        if (busy_permille(s, p) < TargetPct * 10 && reason == "") begin
          reason = $sformatf("socket %0d to %0d plane %0d data slots busy %0d.%0d%%, below %0d%%",
                             s, 1 - s, p, busy_permille(s, p) / 10, busy_permille(s, p) % 10,
                             TargetPct);
        end
        reg_read(s, thc_top_off_lane_map(p), map);
        if ((map & 32'(thc_top_lane_map_tx_mask())) != 0 && reason == "") begin
          reason = $sformatf("socket %0d plane %0d transmit map %h is not straight, probe invalid",
                             s, p, map);
        end
      end
    end
    close_test('0, reason);
  endtask

  // zero-load latency from a d2b port to the peer's b2d port, backplane excluded
  localparam int unsigned LatProbes = 2;
  longint     lat_d2b   [LatProbes];
  longint     lat_tx    [LatProbes];
  longint     lat_rx    [LatProbes];
  longint     lat_b2d   [LatProbes];
  int         lat_src   [LatProbes];
  fab_op_e    lat_op    [LatProbes];
  msg_type_e  lat_mtype [LatProbes];
  line_addr_t lat_addr  [LatProbes];
  bit         lat_armed [LatProbes];

  always @(posedge clk) begin
    for (int k = 0; k < LatProbes; k++) begin
      if (lat_armed[k]) begin
        int unsigned src;
        int unsigned dst;
        src = lat_src[k];
        dst = 1 - src;
        if (lat_d2b[k] < 0) begin
          for (int l = 0; l < ReqLanes; l++)
            if (d2b_req_valid[src][l] && d2b_req[src][l].addr == lat_addr[k] &&
                d2b_req[src][l].op == lat_op[k]) lat_d2b[k] = cycle;
          for (int l = 0; l < SnpLanes; l++)
            if (d2b_snp_valid[src][l] && d2b_snp[src][l].addr == lat_addr[k] &&
                d2b_snp[src][l].op == lat_op[k]) lat_d2b[k] = cycle;
          for (int l = 0; l < RspLanes; l++)
            if (d2b_rsp_valid[src][l] && d2b_rsp[src][l].addr == lat_addr[k] &&
                d2b_rsp[src][l].op == lat_op[k]) lat_d2b[k] = cycle;
          for (int l = 0; l < DatLanes; l++)
            if (d2b_dat_valid[src][l] && d2b_dat[src][l].hdr.addr == lat_addr[k] &&
                d2b_dat[src][l].hdr.op == lat_op[k]) lat_d2b[k] = cycle;
        end
        for (int p = 0; p < NumPlanes; p++) begin
          for (int slot = 0; slot < NumHdrSlots; slot++) begin
            hdr_t header;
            if (lat_tx[k] < 0 && is_sequenced(phy_tx[src][p]) && !is_training(phy_tx[src][p])) begin
              header = header_at(phy_tx[src][p], slot);
              if (header.mtype == lat_mtype[k] && header.body.txn.addr == lat_addr[k])
                lat_tx[k] = cycle;
            end
            if (lat_rx[k] < 0 && is_sequenced(phy_rx[dst][p]) && !is_training(phy_rx[dst][p])) begin
              header = header_at(phy_rx[dst][p], slot);
              if (header.mtype == lat_mtype[k] && header.body.txn.addr == lat_addr[k])
                lat_rx[k] = cycle;
            end
          end
        end
        if (lat_b2d[k] < 0) begin
          for (int l = 0; l < ReqLanes; l++)
            if (b2d_req_valid[dst][l] && b2d_req[dst][l].addr == lat_addr[k] &&
                b2d_req[dst][l].op == lat_op[k]) lat_b2d[k] = cycle;
          for (int l = 0; l < SnpLanes; l++)
            if (b2d_snp_valid[dst][l] && b2d_snp[dst][l].addr == lat_addr[k] &&
                b2d_snp[dst][l].op == lat_op[k]) lat_b2d[k] = cycle;
          for (int l = 0; l < RspLanes; l++)
            if (b2d_rsp_valid[dst][l] && b2d_rsp[dst][l].addr == lat_addr[k] &&
                b2d_rsp[dst][l].op == lat_op[k]) lat_b2d[k] = cycle;
          for (int l = 0; l < DatLanes; l++)
            if (b2d_dat_valid[dst][l] && b2d_dat[dst][l].hdr.addr == lat_addr[k] &&
                b2d_dat[dst][l].hdr.op == lat_op[k]) lat_b2d[k] = cycle;
        end
      end
    end
  end

  task automatic measure_latency(input int src, input fab_op_e op, input msg_type_e mtype,
                                 input line_addr_t addr, output longint result,
                                 input int unsigned k = 0);
    longint start;
    lat_src[k] = src;
    lat_op[k] = op;
    lat_mtype[k] = mtype;
    lat_addr[k] = addr;
    lat_d2b[k] = -1;
    lat_tx[k] = -1;
    lat_rx[k] = -1;
    lat_b2d[k] = -1;
    lat_armed[k] = 1'b1;
    start = cycle;
    while (lat_b2d[k] < 0 && cycle - start < 2_000) @(posedge clk);
    lat_armed[k] = 1'b0;
    if (lat_d2b[k] < 0 || lat_tx[k] < 0 || lat_rx[k] < 0 || lat_b2d[k] < 0) begin
      result = -1;
      $display("latency probe of %s line %h incomplete: d2b %0d tx %0d rx %0d b2d %0d",
               op.name(), addr, lat_d2b[k], lat_tx[k], lat_rx[k], lat_b2d[k]);
      return;
    end
    result = (lat_b2d[k] - lat_d2b[k]) - (lat_rx[k] - lat_tx[k]);
    $display("%s line %h stream %0d: d2b %0d, b2d %0d, backplane %0d cycles, bridge %0d cycles (budget %0d)",
             op.name(), addr, stream_of(addr), lat_d2b[k], lat_b2d[k], lat_rx[k] - lat_tx[k],
             result, LatencyBudget);
  endtask

  task automatic test_latency();
    string reason;
    longint worst;
    longint result;
    int unsigned n;
    set_straight_all();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    reason = "";
    worst = 0;

    // one request and its data at a time, on lines of both streams
    for (int sample = 0; sample < 4; sample++) begin
      n = sample * 7 + 1;
      fork
        measure_latency(0, FOP_RD_SHARED, MSG_RD_SHARED, caches[0].lines[n], result);
        caches[0].issue(n, FOP_RD_SHARED);
      join
      if (result < 0) reason = "request latency probe did not see the message";
      else if (result > worst) worst = result;
      measure_latency(1, FOP_COMP_DATA, MSG_COMP_DATA, caches[0].lines[n], result);
      if (result < 0) reason = "data latency probe did not see the message";
      else if (result > worst) worst = result;
      repeat (500) @(posedge clk);
    end
    $display("zero-load one-way latency, worst %0d cycles, budget %0d", worst, LatencyBudget);
    if (reason == "" && worst > LatencyBudget) begin
      reason = $sformatf("one-way latency %0d cycles over the %0d-cycle budget", worst,
                         LatencyBudget);
    end
    if (reason != "") finish_test(reason);
    close_test('0);
  endtask

  // One message of each snoop kind and the COMP of a writeback at a time,
  // lines of cache 0 homed at socket 1, timed as in the latency run
  task automatic lat_sample(input int src, input fab_op_e op, input msg_type_e mtype,
                            input line_addr_t addr, inout longint worst, inout string reason,
                            input int unsigned k = 0);
    longint result;
    measure_latency(src, op, mtype, addr, result, k);
    if (result < 0) reason = $sformatf("%s latency probe did not see the message", op.name());
    else if (result > worst) worst = result;
  endtask

  task automatic lat_snoop(input int unsigned n, input fab_op_e answer, inout longint worst,
                           inout string reason);
    int unsigned h;
    line_addr_t  addr;
    addr = caches[0].lines[n];
    h = homes[1].index_of[addr];
    wait_home_idle(0, '{n});
    homes[1].local_write[h] = 1'b1;
    homes[1].local_ops++;
    fork
      lat_sample(1, FOP_SNP_INV, MSG_SNP_INV, addr, worst, reason);
      lat_sample(0, answer, (answer == FOP_SNP_DATA) ? MSG_SNP_DATA : MSG_SNP_RSP, addr, worst,
                 reason, 1);
      homes[1].send_snoop(h, 1'b1);
    join
    repeat (500) @(posedge clk);
  endtask

  task automatic test_latency_snoop();
    string reason;
    longint worst;
    line_addr_t addr;
    int unsigned n;
    set_straight_all();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    reason = "";
    worst = 0;
    homes[1].grant_e_pct = 0;

    for (int sample = 0; sample < 4; sample++) begin
      n = sample * 7 + 1;
      addr = caches[0].lines[n];

      // shared copy, snooped with SNP_INV and answered with SNP_RSP
      caches[0].issue(n, FOP_RD_SHARED);
      wait_lines(0, '{n}, DrainLimit, "latency read");
      lat_snoop(n, FOP_SNP_RSP, worst, reason);

      // exclusive copy, answered with SNP_DATA
      caches[0].issue(n, FOP_RD_UNIQUE);
      wait_lines(0, '{n}, DrainLimit, "latency read");
      lat_snoop(n, FOP_SNP_DATA, worst, reason);

      // modified copy written back, timed to its COMP
      caches[0].issue(n, FOP_RD_UNIQUE);
      wait_lines(0, '{n}, DrainLimit, "latency read");
      wait_home_idle(0, '{n});
      caches[0].store(n);
      fork
        lat_sample(1, FOP_COMP, MSG_COMP, addr, worst, reason);
        caches[0].issue(n, FOP_WB);
      join
      repeat (500) @(posedge clk);
    end
    $display("zero-load one-way latency of snoops and writeback COMP, worst %0d cycles, budget %0d",
             worst, LatencyBudget);
    if (reason == "" && worst > LatencyBudget) begin
      reason = $sformatf("one-way latency %0d cycles over the %0d-cycle budget", worst,
                         LatencyBudget);
    end
    close_test('0, reason);
  endtask

  // Socket 1 links again when it sends flits after training on a plane. What
  // it sent to socket 0 before then belongs to the transactions that reset lost.
  bit          relink_armed;
  int unsigned relink_state [NumPlanes];
  longint      relink_seen  [NumPlanes];

  always @(posedge clk) begin
    if (relink_armed) begin
      for (int p = 0; p < NumPlanes; p++) begin
        if (relink_state[p] == 0 && is_training(phy_tx[1][p])) relink_state[p] = 1;
        if (relink_state[p] == 1 && !is_training(phy_tx[1][p]) && phy_tx[1][p] != '0) begin
          relink_state[p] = 2;
          relink_seen[p] = cycle;
        end
      end
    end
  end

  // reset of socket 0 in mid-traffic, first access at the first credit
  task automatic test_reset_mid_traffic();
    string reason;
    logic [31:0] value;
    int unsigned open_home_lines[$];
    longint reset_cycle;
    longint first_credit;
    longint first_send;
    longint apb_done;
    longint relink;
    longint rise;
    int unsigned first_line;
    logic [31:0] status;

    profile_random();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    repeat (10_000) @(posedge clk);

    // the other socket's home transactions that involve socket 0
    foreach (homes[1].busy[n]) if (homes[1].busy[n] != HOME_IDLE) open_home_lines.push_back(n);
    $display("reset of socket 0 at cycle %0d with %0d open home transactions on socket 1, %0d open requests from socket 1",
             cycle, open_home_lines.size(), caches[1].open_count);

    // The socket and its die endpoints go down together, between clock edges,
    // so the output check at the next edge sees the reset values.
    @(negedge clk);
    rst_n[0] = 1'b0;
    reset_cycle = cycle;
    relink_state = '{0, 0};
    relink_seen = '{-1, -1};
    relink_armed = 1'b1;
    traffic(1'b0);
    ref_model.drop_socket(0);
    ref_model.cleanup_allowed[1] = 1'b1;
    homes[1].peer_reset();
    repeat (20) @(posedge clk);

    // An APB access and a request already wait when the reset ends. The
    // request goes out as soon as the first request credit is seen.
    first_line = 3;
    first_credit = -1;
    first_send = -1;
    rise = -1;
    fork
      begin
        logic [31:0] id_value;
        reg_read(0, thc_top_off_id(), id_value);
        apb_done = cycle;
        if (id_value != 32'(thc_top_id_reset()))
          ref_model.error($sformatf("ID reads %h after reset", id_value));
      end
      begin
        @(posedge clk);
        @(posedge clk);
        rst_n[0] = 1'b1;
        rise = cycle;
        caches[0].issue(first_line, FOP_RD_SHARED);
        while (first_send < 0 && cycle - rise < 1_000) begin
          @(posedge clk);
          if (first_credit < 0 && d2b_req_crd[0] != 0) first_credit = cycle;
          if (first_send < 0 && d2b_req_valid[0] != 0) first_send = cycle;
        end
      end
    join
    $display("reset rose at %0d: APB access done at %0d, first request credit at %0d, first request sent at %0d",
             rise, apb_done, first_credit, first_send);
    reason = "";
    if (apb_done - rise > 4) reason = $sformatf("APB access waited %0d cycles after reset", apb_done - rise);
    if (first_send < 0) reason = "no request credit after the reset";
    else if (first_send != first_credit + 1) reason = "first request not sent in the cycle after its credit";

    // the peer cleans up, then the link comes back
    wait_link(2'b11, LinkBound * 4);
    relink = cycle;
    for (int p = 0; p < NumPlanes; p++) if (relink_seen[p] >= 0 && relink_seen[p] < relink) relink = relink_seen[p];
    begin
      longint start;
      start = cycle;
      while ((caches[1].open_count != 0 || homes[1].open_count() != 0) && cycle - start < DrainLimit)
        @(posedge clk);
    end
    if (reason == "" && homes[1].open_count() != 0) begin
      reason = $sformatf("%0d home transactions on socket 1 still open after the peer reset",
                         homes[1].open_count());
    end
    if (reason == "" && caches[1].open_count != 0) begin
      reason = $sformatf("%0d requests from socket 1 still open after the peer reset",
                         caches[1].open_count);
    end

    // Socket 1 drops its copies of lines homed on the reset socket, and its
    // home forgets the copies socket 0 held. Memory on the reset socket is
    // then the only copy of its lines.
    foreach (caches[1].lines[n]) caches[1].set_state(n, ST_I);
    foreach (homes[0].lines[n]) begin
      if (ref_model.value[homes[0].lines[n]] != homes[0].memory[n]) ref_model.forget(homes[0].lines[n]);
    end
    homes[1].peer_reset();
    ref_model.drop_sent_by(1, relink);
    ref_model.cleanup_allowed[1] = 1'b0;
    homes[1].peer_down = 1'b0;
    reg_read(1, thc_top_off_status(), status);
    $display("socket 1 status %h (peer state %0d) after the link came back at %0d", status,
             (status & 32'(thc_top_status_peer_state_mask())) >> thc_top_status_peer_state_shift(),
             relink);
    if (reason == "" && (status & 32'(thc_top_status_cleanup_mask())) != 0)
      reason = "socket 1 still in peer-lost cleanup after the link came back";

    // later accesses to the lines that were open complete
    foreach (open_home_lines[k]) begin
      if (!caches[0].busy[open_home_lines[k]] && caches[0].free_tags.size() > 0)
        void'(caches[0].touch(open_home_lines[k]));
    end
    traffic(1'b1);
    repeat (10_000) @(posedge clk);
    if (reason != "") finish_test(reason);
    close_test(32'h1 << ERR_PEER_LOST | 32'h1 << ERR_LINK_DOWN | 32'h1 << ERR_UNDECODABLE |
               32'h1 << ERR_REPLAY_LIMIT | 32'h1 << ERR_TRAIN);
  endtask

  // writeback burst on one stream while the peer's homes hold reads for snoops
  task automatic test_dr1_wb_burst();
    int unsigned dirty;
    profile_full();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;

    // fill socket 0 caches with dirty stream-0 lines homed on socket 1
    caches[0].only_stream = 0;
    caches[0].read_unique_pct = 100;
    caches[0].wb_pct = 0;
    caches[0].enabled = 1'b1;
    repeat (15_000) @(posedge clk);
    caches[0].enabled = 1'b0;
    repeat (2_000) @(posedge clk);
    dirty = 0;
    foreach (caches[0].state[n]) if (caches[0].state[n] == ST_M) dirty++;
    $display("socket 0 holds %0d dirty stream-0 lines", dirty);

    // the burst, with reads that the peer's homes hold for snoop data
    homes[1].only_stream = 0;
    homes[1].snoop_first = 1'b1;
    foreach (caches[0].state[n]) begin
      if (caches[0].state[n] == ST_M && !caches[0].busy[n] && caches[0].free_tags.size() > 0)
        caches[0].issue(n, FOP_WB);
    end
    caches[0].read_unique_pct = 0;
    caches[0].wb_pct = 0;
    caches[0].upgrade_pct = 0;
    caches[0].enabled = 1'b1;
    repeat (20_000) @(posedge clk);
    $display("reads held for snoop data on socket 1: %0d", homes[1].blocked_reads);
    if (dirty < 256) finish_test($sformatf("only %0d dirty lines before the burst", dirty));
    close_test('0);
  endtask

  // snoop IDs reused while a data acknowledgement waits behind a replay, and
  // snoops whose ID top bit is not their stream
  bit              reuse_watch;
  longint unsigned reuse_events;
  longint unsigned stream_mismatch;
  longint          ack_sent [bit [SnpIdW:0]];

  always @(posedge clk) begin
    if (reuse_watch) begin
      for (int p = 0; p < NumPlanes; p++) begin
        if (is_sequenced(phy_tx[0][p]) && !is_training(phy_tx[0][p])) begin
          for (int slot = 0; slot < NumHdrSlots; slot++) begin
            hdr_t header;
            bit [SnpIdW:0] key;
            header = header_at(phy_tx[0][p], slot);
            key = {header.body.txn.gen, header.body.txn.id_a[SnpIdW-1:0]};
            if (header.mtype == MSG_SNP_ACK && !ack_sent.exists(key)) begin
              ack_sent[key] = cycle;
            end
            if (header.mtype inside {MSG_SNP_SHARED, MSG_SNP_INV}) begin
              bit [SnpIdW:0] old;
              old = {~header.body.txn.gen, header.body.txn.id_a[SnpIdW-1:0]};
              if (header.body.txn.id_a[SnpIdW-1] != header.stream) stream_mismatch++;
              if (ack_sent.exists(old)) begin
                if (cycle - ack_sent[old] < 2 * Delay) reuse_events++;
                ack_sent.delete(old);
              end
            end
          end
        end
      end
    end
  end

  task automatic test_dr2_snp_id_reuse();
    profile_full();
    reset_all();
    wait_link(2'b11, LinkBound);
    reuse_events = 0;
    stream_mismatch = 0;
    reuse_watch = 1'b1;
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].issue_pct = 30;
      caches[s].read_unique_pct = 100;
      caches[s].wb_pct = 10;
      homes[s].snoop_pct = 100;
      homes[s].write_pct = 20;
      caches[s].keep_owned_pct = 0;
    end
    watch = 1'b1;
    traffic(1'b1);

    // drops on plane 0 from socket 0 delay the acknowledgements there
    for (int burst = 0; burst < 10; burst++) begin
      repeat (2_000) @(posedge clk);
      u_bp_p0_ab.set_drops(200_000);
      repeat (300) @(posedge clk);
      u_bp_p0_ab.set_drops(0);
    end
    $display("snoop IDs reused within %0d cycles of the old acknowledgement: %0d", 2 * Delay,
             reuse_events);
    if (reuse_events == 0) finish_test("the reuse case was not reached");
    if (stream_mismatch != 0)
      finish_test($sformatf("%0d snoops with an ID of the other stream", stream_mismatch));

    // dropped flits fail every column, so the lane check may isolate a lane
    close_test(32'h1 << ERR_LANE_FAULT);
  endtask

  // plane 0 killed mid-stream; not in the default run
  task automatic test_failover();
    string reason;
    longint killed;
    longint down_seen;
    longint resumed;
    profile_full();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    repeat (WarmUp) @(posedge clk);

    killed = cycle;
    u_bp_p0_ab.kill(KillNoise);
    u_bp_p0_ba.kill(KillNoise);

    // down when socket 1 starts training on plane 0, resumed when a stream-0
    // message crosses plane 1 from it
    down_seen = -1;
    resumed = -1;
    while (resumed < 0 && cycle - killed < 20_000) begin
      @(posedge clk);
      if (down_seen < 0 && is_training(phy_tx[1][0])) down_seen = cycle;
      if (down_seen >= 0 && is_sequenced(phy_tx[1][1]) && !is_training(phy_tx[1][1])) begin
        for (int slot = 0; slot < NumHdrSlots; slot++) begin
          hdr_t header;
          header = header_at(phy_tx[1][1], slot);
          if (header.mtype >= MSG_RD_SHARED && header.stream == 1'b0 && resumed < 0) resumed = cycle;
        end
      end
    end
    $display("plane 0 killed at %0d, down at %0d, stream 0 on plane 1 at %0d", killed, down_seen,
             resumed);
    reason = "";
    if (down_seen < 0 || resumed < 0) reason = "stream 0 did not resume on plane 1";
    else if (resumed - down_seen > ResumeBound)
      reason = $sformatf("stream 0 resumed %0d cycles after link-down, over %0d",
                         resumed - down_seen, ResumeBound);

    clear_probes();
    measuring = 1'b1;
    repeat (20_000) @(posedge clk);
    measuring = 1'b0;
    for (int s = 0; s < NumSockets; s++) begin
      $display("survivor data slots busy, socket %0d: %0d.%0d%%", s, busy_permille(s, 1) / 10,
               busy_permille(s, 1) % 10);
      if (reason == "" && busy_permille(s, 1) < FailoverPct * 10)
        reason = $sformatf("survivor busy %0d.%0d%% from socket %0d, below %0d%%",
                           busy_permille(s, 1) / 10, busy_permille(s, 1) % 10, s, FailoverPct);
    end
    if (reason != "") finish_test(reason);
    close_test(32'h1 << ERR_LINK_DOWN | 32'h1 << ERR_UNDECODABLE | 32'h1 << ERR_REPLAY_LIMIT |
               32'h1 << ERR_TRAIN | 32'h1 << ERR_SNP_TIMEOUT | 32'h1 << ERR_STALE_EPOCH);
  endtask

  // ones-only fault on one lane at 1% of flits; not in the default run
  task automatic test_lane_fault();
    logic [31:0] map;
    longint start;
    lane_map_t rx_map;
    profile_random();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    repeat (2_000) @(posedge clk);
    u_bp_p0_ab.set_fault(FaultOnes, 5, 10_000);
    start = cycle;
    forever begin
      repeat (1_000) @(posedge clk);
      reg_read(1, thc_top_off_lane_map(0), map);
      rx_map = lane_map_t'(map & 32'(thc_top_lane_map_rx_mask()));
      if (rx_map.spare_used && rx_map.spare_col == 5) break;
      if (cycle - start > SpareBound) finish_test($sformatf("lane 5 not spared after %0d flits (map %h)", SpareBound, map));
    end
    $display("lane 5 spared after %0d cycles", cycle - start);
    u_bp_p0_ab.set_fault(0, 0, 0);
    close_test(32'h1 << ERR_LANE_FAULT);
  endtask

`include "tb_top_failover.svh"
`include "tb_top_cases.svh"
`include "tb_top_reset_cases.svh"
`include "tb_top_resend_cases.svh"
`include "tb_top_cover_cases.svh"
`include "tb_top_error_cases.svh"
`include "tb_top_flood_cases.svh"
`include "tb_top_relink_cases.svh"
`include "tb_top_train_cases.svh"

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    longint limit;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    limit = 2_000_000;
    void'($value$plusargs("cycles=%d", limit));
    lat_armed = '{default: 1'b0};
    zl_armed = 1'b0;
    relink_armed = 1'b0;
    reuse_watch = 1'b0;
    reuse_events = 0;
    wait (ref_model != null && caches[0] != null && caches[1] != null);
    fork
      begin
        case (test_name)
          "smoke":             test_smoke(1'b0);
          "smoke_one_plane":   test_smoke(1'b1);
          "random":            test_random();
          "target1":           test_throughput(1'b0, 1'b0);
          "target1_both":      test_throughput(1'b0, 1'b1);
          "even_mix":          test_throughput(1'b1, 1'b0);
          "even_mix_both":     test_throughput(1'b1, 1'b1);
          "latency":           test_latency();
          "latency_snoop":     test_latency_snoop();
          "reset_mid_traffic": test_reset_mid_traffic();
          "dr1_wb_burst":      test_dr1_wb_burst();
          "dr2_snp_id_reuse":  test_dr2_snp_id_reuse();
          "failover":          test_failover();
          "lane_fault":        test_lane_fault();
          "t2_control":        test_target2(0, 1'b0, ShortWindow, 1'b0);
          "t2_kill_p0":        test_target2(0, 1'b0, ShortWindow, 1'b1);
          "t2_kill_p1":        test_target2(1, 1'b0, ShortWindow, 1'b1);
          "t2_kill_one_way":   test_target2(0, 1'b1, ShortWindow, 1'b1);
          "t2_long_p0":        test_target2(0, 1'b0, LongWindow, 1'b1);
          "t2_long_p1":        test_target2(1, 1'b0, LongWindow, 1'b1);
          "t2_long_one_way":   test_target2(0, 1'b1, LongWindow, 1'b1);
          "restore":           test_restore();
          "both_down_01":      test_both_down(0, 1'b0, 0);
          "both_down_10":      test_both_down(1, 1'b0, 0);
          "both_down_report":  test_both_down(0, 1'b1, 1);
          "peer_lost":         test_peer_lost();
          "recovery_timeout":  test_recovery_timeout();
          "prelink":           test_prelink();
          "replay_full":       test_replay_full();
          "wb_snoop_failover": test_wb_snoop_failover();
          "retrain_replay":    test_retrain_replay();
          "snoop_race":        test_snoop_race(1'b0);
          "snoop_race_dirty":  test_snoop_race(1'b1);
          "snoop_race_failover": test_snoop_race_failover();
          "ft1_held_report":   test_ft1_held_report();
          "ft6_early_retrain": test_ft6_early_retrain();
          "ft4_snoop_retry":   test_ft4_snoop_retry();
          "ft2_nested_copy":   test_ft2_nested_copy();
          "ft3_stale_copy":    test_ft3_stale_copy();
          "ft3b_carrier_down": test_ft3b_carrier_down();
          "ft5_retry_order":   test_ft5_retry_order();
          "reset_alone":       test_reset_alone(1'b0);
          "reset_first_access": test_reset_alone(1'b1);
          "reset_peer_mid":    test_reset_peer_mid();
          "retrain_alone":     test_retrain(1'b0);
          "retrain_mid":       test_retrain(1'b1);
          "plane_disable_mid": test_plane_disable();
          "hold_stream1":      test_hold_stream1(64, 1);
          "hold_stream1_slow": test_hold_stream1(255, 2);
          "kill_slow_detect":  test_kill_slow_detect();
          "retry_meets_answer": test_retry_meets_answer();
          "peer_lost_wb_queue": test_peer_lost_wb_queue();
          "both_back_cut0":    test_both_back_cut(0);
          "both_back_cut1":    test_both_back_cut(1);
          "reset_ports_alone": test_reset_ports(1'b0, NoiseLength, 1'b0);
          "reset_ports_mid":   test_reset_ports(1'b1, NoiseLength, 1'b0);
          "reset_ports_short": test_reset_ports(1'b1, 1, 1'b0);
          "reset_ports_cut":   test_reset_ports(1'b1, NoiseLength, 1'b1);
          "plane_disable_alone": test_plane_disable_alone();
          "resend_meets_answer": test_resend_meets_answer();
          "credit_req":        test_credit_exhaust(0);
          "credit_snp":        test_credit_exhaust(1);
          "credit_rsp":        test_credit_exhaust(2);
          "credit_rdat":       test_credit_exhaust(3);
          "credit_wdat":       test_credit_exhaust(4);
          "err_rsp":           test_err_rsp();
          "replay_limit":      test_replay_limit();
          "lane_train":        test_lane_train(1'b0);
          "lane_train_report": test_lane_train(1'b1);
          "lane_detect":       test_lane_detect(1024);
          "lane_detect_w512":  test_lane_detect(512);
          "snoop_retry_planes": test_snoop_retry_planes();
          "tunnel_p1":         test_tunnel_p1();
          "sr8_apb":           test_sr8_apb();
          "sr8_det_zero":      test_sr8_det_zero();
          "err_log":           test_err_log();
          "latency_all":       test_latency_all();
          "t2_wb_p0":          test_t2_wb_heavy(0);
          "t2_wb_p1":          test_t2_wb_heavy(1);
          "wb_one_plane":      test_wb_heavy_one_plane();
          "t2_wb_flood_p0":    test_t2_wb_flood(0);
          "t2_wb_flood_p1":    test_t2_wb_flood(1);
          "t2_wb_dirty_p0":    test_t2_wb_dirty(0);
          "t2_wb_dirty_p1":    test_t2_wb_dirty(1);
          "wb_dirty_one_plane": test_wb_dirty_one_plane();
          "t2_answer_p0":      test_t2_answer(0);
          "answer_one_plane":  test_answer_one_plane();
          "answer_snoop_wait": test_answer_snoop_wait();
          "retry_snoop_hold":  test_retry_snoop_hold();
          "relink_tunnel":     test_relink_tunnel();
          "lost_relink_01":    test_lost_relink(0, 100, 1'b0);
          "lost_relink_10":    test_lost_relink(1, 150, 1'b0);
          "lost_relink_both":  test_lost_relink(1, 150, 1'b1);
          "reset_skew":        test_reset_skew();
          "ack_hang":          test_ack_hang();
          "ack_hang_both":     test_ack_hang_both();
          "ack_cross":         test_ack_cross();
          "ack_stale_release": test_ack_stale_release();
          "train_sweep":       test_train_sweep();
          "train_traffic":     test_train_traffic();
          "train_relink":      test_train_relink();
          "report_meets_undec":  test_report_meets_undec();
          "report_meets_replay": test_report_meets_replay();
          "park_meets_link":   test_park_meets_link();
          "snoop_long_wire":   test_snoop_long_wire();
          "snoop_long_outage": test_snoop_long_outage();
          "plane_storm":       test_plane_storm();
          default:             finish_test($sformatf("no test named %s", test_name));
        endcase
      end
      begin
        wait (cycle >= limit);
        finish_test($sformatf("cycle limit %0d reached", limit));
      end
    join_any
  end

  // Later cases are included after the run block, because a process declared
  // ahead of it would move the seeds of the processes that follow, and with
  // them the random traffic of every run on its fixed seed.
`include "tb_top_answer_cases.svh"
`include "tb_top_retry_cases.svh"
`include "tb_top_limit_cases.svh"
`include "tb_top_limit_replay_cases.svh"
`include "tb_top_park_cases.svh"
`include "tb_top_snoop_cases.svh"
`include "tb_top_storm_cases.svh"

endmodule
