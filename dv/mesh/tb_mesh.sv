// =============================================================================
// tb_mesh.sv : three sockets in a full mesh, six bridges
// =============================================================================

module tb_mesh;

  import thc_pkg::*;
  import tb_mesh_pkg::*;

  import "DPI-C" function int thc_top_off_id();
  import "DPI-C" function int thc_top_off_status();
  import "DPI-C" function int thc_top_off_err_log();
  import "DPI-C" function int thc_top_off_int_status();
  import "DPI-C" function int thc_top_off_lane_map(int plane);
  import "DPI-C" function int thc_top_off_counter(int plane, int index);
  import "DPI-C" function int thc_top_id_reset();
  import "DPI-C" function int thc_top_status_plane_up_mask();
  import "DPI-C" function int thc_top_status_cleanup_mask();
  import "DPI-C" function int thc_top_int_err_mask();
  import "DPI-C" function int thc_top_err_log_code_mask();
  import "DPI-C" function int thc_top_err_log_code_shift();
  import "DPI-C" function int thc_top_lane_map_rx_mask();
  import "DPI-C" function int thc_mesh_status_stream_plane_mask();
  import "DPI-C" function int thc_mesh_status_stream_plane_shift();
  import "DPI-C" function int thc_mesh_status_epoch_mask();
  import "DPI-C" function int thc_mesh_status_epoch_shift();
  import "DPI-C" function int thc_mesh_int_recovery_done_mask();
  import "DPI-C" function int thc_mesh_off_recovery_timeout();
  import "DPI-C" function int thc_mesh_recovery_timeout_mask();
  import "DPI-C" function int thc_top_off_peer_lost_time();
  import "DPI-C" function int thc_top_status_peer_state_mask();
  import "DPI-C" function int thc_top_status_peer_state_shift();

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned Delay      = 64;
  localparam int unsigned LineCount  = 2048;
  localparam int unsigned SpareBound = 65_536;

  // Bench allowances, not limits of the block: training time, silence
  // before a hang is called, and the drain after traffic stops.
  localparam longint LinkBound   = 100_000;
  localparam int unsigned ResumeBound = 2_000;

  // The snoop timer runs 16,384 cycles by default, so a long run allows
  // more silence than that before it calls a hang.
  longint stall_limit;
  longint drain_limit;

  localparam int unsigned CntTxFlits    = 0;
  localparam int unsigned CntReplays    = 2;
  localparam int unsigned CntCorrected  = 4;
  localparam int unsigned CntSnpRetries = 5;

  localparam int unsigned FaultOnes       = 1;
  localparam int unsigned FaultTransition = 2;
  localparam int unsigned KillNoise       = 1;

  // backplane commands
  localparam int unsigned BpNone   = 0;
  localparam int unsigned BpKill   = 1;
  localparam int unsigned BpRevive = 2;
  localparam int unsigned BpFault  = 3;

  // ===========================================================================
  // Clock, resets and signals
  // ===========================================================================

  logic   clk   = 1'b0;
  logic   por_n = 1'b0;
  longint cycle = 0;
  logic   rst_n [NumSockets];

  always #1 clk = ~clk;

  // indexed by socket, then slot (the peer, as peer_of gives it)
  phy_word_t [NumPlanes-1:0] phy_tx [NumSockets][NumPeers];
  phy_word_t [NumPlanes-1:0] phy_rx [NumSockets][NumPeers];

  logic     [ReqLanes-1:0] d2b_req_valid [NumSockets][NumPeers];
  fab_msg_t [ReqLanes-1:0] d2b_req       [NumSockets][NumPeers];
  logic     [CrdW-1:0]     d2b_req_crd   [NumSockets][NumPeers];
  logic     [SnpLanes-1:0] d2b_snp_valid [NumSockets][NumPeers];
  fab_msg_t [SnpLanes-1:0] d2b_snp       [NumSockets][NumPeers];
  logic     [CrdW-1:0]     d2b_snp_crd   [NumSockets][NumPeers];
  logic     [RspLanes-1:0] d2b_rsp_valid [NumSockets][NumPeers];
  fab_msg_t [RspLanes-1:0] d2b_rsp       [NumSockets][NumPeers];
  logic     [CrdW-1:0]     d2b_rsp_crd   [NumSockets][NumPeers];
  logic     [DatLanes-1:0] d2b_dat_valid [NumSockets][NumPeers];
  fab_dat_t [DatLanes-1:0] d2b_dat       [NumSockets][NumPeers];
  logic     [CrdW-1:0]     d2b_dat_crd   [NumSockets][NumPeers];
  logic     [ReqLanes-1:0] b2d_req_valid [NumSockets][NumPeers];
  fab_msg_t [ReqLanes-1:0] b2d_req       [NumSockets][NumPeers];
  logic     [CrdW-1:0]     b2d_req_crd   [NumSockets][NumPeers];
  logic     [SnpLanes-1:0] b2d_snp_valid [NumSockets][NumPeers];
  fab_msg_t [SnpLanes-1:0] b2d_snp       [NumSockets][NumPeers];
  logic     [CrdW-1:0]     b2d_snp_crd   [NumSockets][NumPeers];
  logic     [RspLanes-1:0] b2d_rsp_valid [NumSockets][NumPeers];
  fab_msg_t [RspLanes-1:0] b2d_rsp       [NumSockets][NumPeers];
  logic     [CrdW-1:0]     b2d_rsp_crd   [NumSockets][NumPeers];
  logic     [DatLanes-1:0] b2d_dat_valid [NumSockets][NumPeers];
  fab_dat_t [DatLanes-1:0] b2d_dat       [NumSockets][NumPeers];
  logic     [CrdW-1:0]     b2d_dat_crd   [NumSockets][NumPeers];

  logic                psel    [NumSockets][NumPeers];
  logic                penable [NumSockets][NumPeers];
  logic                pwrite  [NumSockets][NumPeers];
  logic [ApbAddrW-1:0] paddr   [NumSockets][NumPeers];
  logic [31:0]         pwdata  [NumSockets][NumPeers];
  logic [3:0]          pstrb   [NumSockets][NumPeers];
  logic [31:0]         prdata  [NumSockets][NumPeers];
  logic                pready  [NumSockets][NumPeers];
  logic                pslverr [NumSockets][NumPeers];
  logic                irq     [NumSockets][NumPeers];

  initial begin
    for (int s = 0; s < NumSockets; s++) begin
      rst_n[s] = 1'b0;
      for (int k = 0; k < NumPeers; k++) begin
        psel[s][k]    = 1'b0;
        penable[s][k] = 1'b0;
        pwrite[s][k]  = 1'b0;
        paddr[s][k]   = '0;
        pwdata[s][k]  = '0;
        pstrb[s][k]   = '0;
      end
    end
  end

  // ===========================================================================
  // Bridges, one per socket and peer
  // ===========================================================================

  for (genvar s = 0; s < NumSockets; s++) begin : g_socket
    for (genvar k = 0; k < NumPeers; k++) begin : g_slot
      thc_top u_dut (
          .clk_i          (clk),
          .rst_ni         (rst_n[s]),
          .phy_tx_o       (phy_tx[s][k]),
          .phy_rx_i       (phy_rx[s][k]),
          .d2b_req_valid_i(d2b_req_valid[s][k]),
          .d2b_req_i      (d2b_req[s][k]),
          .d2b_req_crd_o  (d2b_req_crd[s][k]),
          .d2b_snp_valid_i(d2b_snp_valid[s][k]),
          .d2b_snp_i      (d2b_snp[s][k]),
          .d2b_snp_crd_o  (d2b_snp_crd[s][k]),
          .d2b_rsp_valid_i(d2b_rsp_valid[s][k]),
          .d2b_rsp_i      (d2b_rsp[s][k]),
          .d2b_rsp_crd_o  (d2b_rsp_crd[s][k]),
          .d2b_dat_valid_i(d2b_dat_valid[s][k]),
          .d2b_dat_i      (d2b_dat[s][k]),
          .d2b_dat_crd_o  (d2b_dat_crd[s][k]),
          .b2d_req_valid_o(b2d_req_valid[s][k]),
          .b2d_req_o      (b2d_req[s][k]),
          .b2d_req_crd_i  (b2d_req_crd[s][k]),
          .b2d_snp_valid_o(b2d_snp_valid[s][k]),
          .b2d_snp_o      (b2d_snp[s][k]),
          .b2d_snp_crd_i  (b2d_snp_crd[s][k]),
          .b2d_rsp_valid_o(b2d_rsp_valid[s][k]),
          .b2d_rsp_o      (b2d_rsp[s][k]),
          .b2d_rsp_crd_i  (b2d_rsp_crd[s][k]),
          .b2d_dat_valid_o(b2d_dat_valid[s][k]),
          .b2d_dat_o      (b2d_dat[s][k]),
          .b2d_dat_crd_i  (b2d_dat_crd[s][k]),
          .psel_i         (psel[s][k]),
          .penable_i      (penable[s][k]),
          .pwrite_i       (pwrite[s][k]),
          .paddr_i        (paddr[s][k]),
          .pwdata_i       (pwdata[s][k]),
          .pstrb_i        (pstrb[s][k]),
          .pprot_i        (3'b000),
          .prdata_o       (prdata[s][k]),
          .pready_o       (pready[s][k]),
          .pslverr_o      (pslverr[s][k]),
          .irq_o          (irq[s][k])
      );
    end

    tb_mesh_fabric #(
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
  // Backplane, one model per link (sending socket and slot) and plane
  // ===========================================================================

  // commands to one model, applied at the next edge
  int unsigned bp_cmd      [NumSockets][NumPeers][NumPlanes];
  int unsigned bp_serial   [NumSockets][NumPeers][NumPlanes];
  int unsigned bp_arg_kind [NumSockets][NumPeers][NumPlanes];
  int unsigned bp_arg_lane [NumSockets][NumPeers][NumPlanes];
  int unsigned bp_arg_ppm  [NumSockets][NumPeers][NumPlanes];

  // counts copied back from the models
  longint unsigned bp_fault_flits [NumSockets][NumPeers][NumPlanes];
  longint unsigned bp_kill_cycles [NumSockets][NumPeers][NumPlanes];

  initial begin
    foreach (bp_cmd[s, k, p]) begin
      bp_cmd[s][k][p] = BpNone;
      bp_serial[s][k][p] = 0;
    end
  end

  for (genvar s = 0; s < NumSockets; s++) begin : g_link
    for (genvar k = 0; k < NumPeers; k++) begin : g_slot
      localparam int unsigned Peer     = (s + 1 + k) % NumSockets;
      localparam int unsigned PeerSlot = (s + NumSockets - Peer - 1) % NumSockets;
      for (genvar p = 0; p < NumPlanes; p++) begin : g_plane
        int unsigned seen = 0;

        thc_backplane #(
            .Delay(Delay),
            .Salt (1 + (s * NumPeers + k) * NumPlanes + p)
        ) u_bp (
            .clk_i (clk),
            .rst_ni(por_n),
            .tx_i  (phy_tx[s][k][p]),
            .rx_o  (phy_rx[Peer][PeerSlot][p])
        );

        always @(posedge clk) begin
          if (seen != bp_serial[s][k][p]) begin
            seen = bp_serial[s][k][p];
            case (bp_cmd[s][k][p])
              BpKill:   u_bp.kill(KillNoise);
              BpRevive: u_bp.revive();
              BpFault:  u_bp.set_fault(bp_arg_kind[s][k][p], bp_arg_lane[s][k][p],
                                       bp_arg_ppm[s][k][p]);
              default: ;
            endcase
          end
          bp_fault_flits[s][k][p] = u_bp.cnt_fault_flits;
          bp_kill_cycles[s][k][p] = u_bp.cnt_kill_cycles;
        end
      end
    end
  end

  function automatic void backplane(int unsigned s, int unsigned k, int unsigned p,
                                    int unsigned command, int unsigned kind = 0,
                                    int unsigned lane = 0, int unsigned ppm = 0);
    bp_cmd[s][k][p]      = command;
    bp_arg_kind[s][k][p] = kind;
    bp_arg_lane[s][k][p] = lane;
    bp_arg_ppm[s][k][p]  = ppm;
    bp_serial[s][k][p]++;
  endfunction

  // both directions of one plane between two sockets
  task automatic link_command(input int unsigned a, input int unsigned b, input int unsigned p,
                              input int unsigned command);
    backplane(a, slot_of(a, b), p, command);
    backplane(b, slot_of(b, a), p, command);
    @(posedge clk);
    @(posedge clk);
  endtask

  // ===========================================================================
  // Bench clock, watchdog and one-line results
  // ===========================================================================

  string  test_name;
  bit     watch;
  bit     finished;
  string  failure_hint;
  string  deferred_reason;

  initial begin
    watch = 1'b0;
    finished = 1'b0;
    failure_hint = "";
    deferred_reason = "";
  end

  function automatic int unsigned open_total();
    int unsigned total;
    total = ref_model.in_flight;
    for (int s = 0; s < NumSockets; s++) begin
      total += caches[s].open_count + homes[s].open_count();
      for (int k = 0; k < NumPeers; k++) total += ports[s][k].queued();
    end
    return total;
  endfunction

  // open transactions, for a hang or a drain that does not finish
  function automatic void report_open(int unsigned limit);
    int unsigned counts [NumSockets][NumSockets][NumStreams];
    for (int s = 0; s < NumSockets; s++) begin
      int unsigned shown = 0;
      for (int k = 0; k < NumPeers; k++) ports[s][k].report();
      $display("  socket %0d: cache requests open %0d, home transactions open %0d, snoops open %0d",
               s, caches[s].open_count, homes[s].open_count(), homes[s].open_snoops);
      for (int t = 0; t < CacheTags; t++) begin
        int n;
        n = caches[s].tag_line[t];
        if (n < 0) continue;
        if (shown < limit) begin
          $display("    cache %0d tag %h: %s line %h homed on %0d stream %0d, open since %0d",
                   s, t, caches[s].tag_op[t].name(), caches[s].lines[n],
                   home_of(caches[s].lines[n]), stream_of(caches[s].lines[n]),
                   caches[s].tag_time[t]);
        end
        shown++;
      end
      shown = 0;
      foreach (homes[s].busy[n]) begin
        if (homes[s].busy[n] == HOME_IDLE) continue;
        if (shown < limit) begin
          $display("    home %0d line %h stream %0d: %s with socket %0d, %0d snoop answers owed",
                   s, homes[s].lines[n], stream_of(homes[s].lines[n]), homes[s].busy[n].name(),
                   peer_of(s, homes[s].busy_slot[n]), homes[s].answers_owed[n]);
        end
        shown++;
      end
    end
    ref_model.report_flight(limit);
    ref_model.count_flight(counts);
    for (int a = 0; a < NumSockets; a++) begin
      for (int b = 0; b < NumSockets; b++) begin
        if (a != b && (counts[a][b][0] != 0 || counts[a][b][1] != 0)) begin
          $display("  owed from %0d to %0d: %0d on stream 0, %0d on stream 1", a, b,
                   counts[a][b][0], counts[a][b][1]);
        end
      end
    end
  endfunction

  function automatic void finish_test(string reason);
    if (finished) return;
    finished = 1'b1;
    if (reason == "" && ref_model.errors != 0) reason = ref_model.first_error;
    if (reason != "" && failure_hint != "") reason = {reason, "; ", failure_hint};
    if (reason == "") begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %s", test_name, reason);
      $error("test %s failed", test_name);
    end
    $finish;
  endfunction

  // hook for a test to explain a failure from what is left open
  function automatic void explain_failure();
    if (test_name == "plane_kill" || test_name == "kill_among_faults" ||
        test_name.substr(0, 9) == "fault_kill" || test_name.substr(0, 9) == "kill_fault")
      explain_kill();
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (ref_model != null) begin
      ref_model.cycle = cycle;
      if (!watch) ref_model.last_progress = cycle;
      if (watch && cycle % 256 == 0 && cycle - ref_model.last_progress > stall_limit &&
          open_total() != 0) begin
        $display("watchdog: no message for %0d cycles at cycle %0d, %0d open", stall_limit,
                 cycle, open_total());
        report_open(20);
        explain_failure();
        finish_test($sformatf("hung at cycle %0d, nothing moved for %0d cycles", cycle,
                              stall_limit));
      end
    end
  end

  // outputs while in reset and for two cycles after it ends
  int unsigned since_rise [NumSockets] = '{0, 0, 0};

  always @(posedge clk) begin
    for (int s = 0; s < NumSockets; s++) begin
      if (!rst_n[s]) since_rise[s] = 0;
      else if (since_rise[s] < 1000) since_rise[s]++;
      for (int k = 0; k < NumPeers; k++) begin
        if (ref_model != null && por_n && since_rise[s] <= 2) begin
          if (phy_tx[s][k] != '0 || b2d_req_valid[s][k] != '0 || b2d_snp_valid[s][k] != '0 ||
              b2d_rsp_valid[s][k] != '0 || b2d_dat_valid[s][k] != '0 ||
              d2b_req_crd[s][k] != '0 || d2b_snp_crd[s][k] != '0 || d2b_rsp_crd[s][k] != '0 ||
              d2b_dat_crd[s][k] != '0 || pready[s][k] !== 1'b0 || pslverr[s][k] !== 1'b0 ||
              irq[s][k] !== 1'b0) begin
            ref_model.error($sformatf("bridge %0d-%0d drives outputs %0d cycles after reset",
                                      s, peer_of(s, k), since_rise[s]));
          end
        end
      end
    end
  end

  // ===========================================================================
  // APB
  // ===========================================================================

  // One access at a time per bridge, for tests that poll from two processes.
  // A flag rather than a semaphore, because a free bridge must not add a
  // scheduling point that reorders the accesses of the other tests.
  bit apb_busy [NumSockets][NumPeers];

  task automatic apb(input int unsigned s, input int unsigned k, input bit write,
                     input int unsigned addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit slverr);
    longint waited;
    while (apb_busy[s][k]) @(posedge clk);
    apb_busy[s][k] = 1'b1;
    @(posedge clk);
    psel[s][k]    <= 1'b1;
    penable[s][k] <= 1'b0;
    pwrite[s][k]  <= write;
    paddr[s][k]   <= ApbAddrW'(addr);
    pwdata[s][k]  <= wdata;
    pstrb[s][k]   <= 4'hF;
    @(posedge clk);
    penable[s][k] <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (pready[s][k] !== 1'b1 && waited < 10_000);
    rdata  = prdata[s][k];
    slverr = pslverr[s][k];
    if (pready[s][k] !== 1'b1) ref_model.error($sformatf("APB %0d-%0d: no pready at %h", s,
                                                         peer_of(s, k), addr));
    psel[s][k]    <= 1'b0;
    penable[s][k] <= 1'b0;
    apb_busy[s][k] = 1'b0;
  endtask

  task automatic reg_read(input int unsigned s, input int unsigned k, input int unsigned addr,
                          output logic [31:0] data);
    bit slverr;
    apb(s, k, 1'b0, addr, '0, data, slverr);
    if (slverr) ref_model.error($sformatf("APB %0d-%0d: read of %h answered an error", s,
                                          peer_of(s, k), addr));
  endtask

  task automatic reg_write(input int unsigned s, input int unsigned k, input int unsigned addr,
                           input logic [31:0] data);
    logic [31:0] unused;
    bit slverr;
    apb(s, k, 1'b1, addr, data, unused, slverr);
    if (slverr) ref_model.error($sformatf("APB %0d-%0d: write of %h answered an error", s,
                                          peer_of(s, k), addr));
  endtask

  // ===========================================================================
  // Common steps
  // ===========================================================================

  task automatic reset_all();
    repeat (4) @(posedge clk);
    por_n = 1'b1;
    repeat (2) @(posedge clk);
    for (int s = 0; s < NumSockets; s++) rst_n[s] = 1'b1;
  endtask

  // every bridge with the given planes up
  task automatic wait_link(input logic [1:0] planes, input longint bound);
    logic [31:0] status;
    longint start;
    bit all_up;
    start = cycle;
    forever begin
      all_up = 1'b1;
      for (int s = 0; s < NumSockets && all_up; s++) begin
        for (int k = 0; k < NumPeers && all_up; k++) begin
          reg_read(s, k, thc_top_off_status(), status);
          if ((status & 32'(thc_top_status_plane_up_mask()) & planes) != planes) all_up = 1'b0;
        end
      end
      if (all_up) break;
      if (cycle - start > bound) begin
        report_open(10);
        finish_test($sformatf("planes %b not up on every bridge after %0d cycles", planes,
                              bound));
      end
      repeat (200) @(posedge clk);
    end
    $display("planes %b up on every bridge at cycle %0d", planes, cycle);
  endtask

  task automatic traffic(input bit on);
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].enabled = on;
      homes[s].enabled = on;
    end
  endtask

  // every line's value where it now lives: an owning cache, else memory
  function automatic void check_lines();
    int unsigned checked = 0;
    for (int h = 0; h < NumSockets; h++) begin
      foreach (homes[h].lines[n]) begin
        line_addr_t addr;
        line_data_t current;
        string where;
        addr = homes[h].lines[n];
        current = homes[h].memory[n];
        where = $sformatf("final value in home %0d memory", h);
        for (int s = 0; s < NumSockets; s++) begin
          if (s == h) continue;
          if (caches[s].state[caches[s].index_of[addr]] inside {ST_E, ST_M, ST_O}) begin
            current = caches[s].data[caches[s].index_of[addr]];
            where = $sformatf("final value in cache %0d", s);
          end
          if (caches[s].state[caches[s].index_of[addr]] != ref_model.held[s][addr]) begin
            ref_model.error($sformatf("cache %0d holds line %h in %s, reference shows %s", s,
                                      addr, caches[s].state[caches[s].index_of[addr]].name(),
                                      ref_model.held[s][addr].name()));
          end
        end
        ref_model.check_holders(addr);
        ref_model.check_value(where, addr, current);
        checked++;
      end
    end
    $display("final check of %0d lines", checked);
  endfunction

  task automatic drain(output string reason);
    longint start;
    traffic(1'b0);
    start = cycle;
    reason = "";
    while (open_total() != 0 && cycle - start < drain_limit) @(posedge clk);
    if (open_total() != 0) begin
      report_open(20);
      explain_failure();
      reason = $sformatf("%0d transactions still open %0d cycles after traffic stopped",
                         open_total(), drain_limit);
    end
  endtask

  task automatic check_errors(input logic [31:0] allowed, inout string reason);
    logic [31:0] value;
    logic [31:0] log_value;
    for (int s = 0; s < NumSockets; s++) begin
      for (int k = 0; k < NumPeers; k++) begin
        reg_read(s, k, thc_top_off_int_status(), value);
        value &= 32'(thc_top_int_err_mask());
        if ((value & ~allowed) != 0 && reason == "") begin
          reg_read(s, k, thc_top_off_err_log(), log_value);
          reason = $sformatf("bridge %0d-%0d logged errors %h, first code %0d (ERR_LOG %h)", s,
                             peer_of(s, k), value, (log_value & 32'(thc_top_err_log_code_mask()))
                             >> thc_top_err_log_code_shift(), log_value);
        end
      end
    end
  endtask

  task automatic print_counters();
    logic [31:0] value [4];
    for (int s = 0; s < NumSockets; s++) begin
      for (int k = 0; k < NumPeers; k++) begin
        for (int p = 0; p < NumPlanes; p++) begin
          reg_read(s, k, thc_top_off_counter(p, CntTxFlits), value[0]);
          reg_read(s, k, thc_top_off_counter(p, CntReplays), value[1]);
          reg_read(s, k, thc_top_off_counter(p, CntCorrected), value[2]);
          reg_read(s, k, thc_top_off_counter(p, CntSnpRetries), value[3]);
          $display("bridge %0d-%0d plane %0d: tx flits %0d replays %0d corrected %0d snoop retries %0d",
                   s, peer_of(s, k), p, value[0], value[1], value[2], value[3]);
        end
      end
    end
  endtask

  function automatic longint unsigned completed();
    return ref_model.completions;
  endfunction

  function automatic void print_traffic();
    longint unsigned fanouts = 0;
    for (int s = 0; s < NumSockets; s++) begin
      $display("socket %0d cache: reads %0d upgrades %0d wbs %0d errors %0d; home: requests %0d snoops %0d (%0d to both peers) stale wbs %0d snoop errors %0d",
               s, caches[s].done[0] + caches[s].done[1], caches[s].done[2], caches[s].done[3],
               caches[s].errs, homes[s].requests, homes[s].snoops_sent, homes[s].fanouts,
               homes[s].stale_wbs, homes[s].snoop_errs);
      fanouts += homes[s].fanouts;
    end
    $display("reference: %0d messages matched, %0d transactions completed, %0d value checks, %0d writes, %0d snoop retries seen, %0d cleanup answers, %0d cycles",
             ref_model.matched_count, ref_model.completions, ref_model.value_checks,
             ref_model.writes, ref_model.retries_seen, ref_model.cleanup_accepted, cycle);
  endfunction

  task automatic close_test(input logic [31:0] allowed_errors);
    string reason;
    drain(reason);
    print_traffic();
    print_counters();
    if (reason == "") check_lines();
    check_errors(allowed_errors, reason);
    if (reason == "" && ref_model.completions == 0) reason = "no transaction completed";
    if (reason == "") reason = deferred_reason;
    for (int s = 0; s < NumSockets; s++) begin
      if (reason == "" && homes[s].fanouts == 0)
        reason = $sformatf("home %0d never snooped both peers at once", s);
    end
    finish_test(reason);
  endtask

  // ===========================================================================
  // Traffic profiles
  // ===========================================================================

  // backpressure on the die channels: requests and snoops held at random,
  // and few initial credits on them
  function automatic void profile_random();
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].issue_pct = 40;
      homes[s].snoop_pct = 30;
      homes[s].broadcast_pct = 50;
      for (int k = 0; k < NumPeers; k++) begin
        ports[s][k].hold_pct[ChReq] = 30;
        ports[s][k].hold_pct[ChSnp] = 30;
        ports[s][k].rx_initial[ChReq] = 8 + $urandom_range(56);
        ports[s][k].rx_initial[ChSnp] = 1 + $urandom_range(31);
      end
    end
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  longint traffic_cycles;

  // a flipped data bit at one die port must be reported on its line
  task automatic test_corrupt();
    string expected;
    corrupt_at = 200;
    profile_random();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    while (ref_model.errors == 0 && cycle < traffic_cycles * 2) @(posedge clk);
    expected = $sformatf("COMP_DATA line %h", corrupt_line);
    $display("corrupted COMP_DATA %0d of line %h, model reported: %s", corrupt_seen,
             corrupt_line, ref_model.first_error);
    print_traffic();
    if (ref_model.errors == 0) finish_test("the corrupted line was not reported");
    for (int i = 0; i + expected.len() <= ref_model.first_error.len(); i++) begin
      if (ref_model.first_error.substr(i, i + expected.len() - 1) == expected) begin
        ref_model.errors = 0;
        finish_test("");
      end
    end
    finish_test($sformatf("the first error reported is not the corrupted line: %s",
                          ref_model.first_error));
  endtask

  task automatic test_random();
    profile_random();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    repeat (traffic_cycles) @(posedge clk);
    close_test('0);
  endtask

  // completions per pair of sockets, either direction
  function automatic longint unsigned pair_done(int unsigned a, int unsigned b);
    return caches[a].done_slot[slot_of(a, b)] + caches[b].done_slot[slot_of(b, a)];
  endfunction

  // Plane 0 between sockets 0 and 1 is killed under traffic and restored.
  // Messages lost with the plane show up as owed on that pair's stream 0.
  localparam int unsigned KillA = 0;
  localparam int unsigned KillB = 1;

  string kill_reason = "";

  function automatic void explain_kill();
    int unsigned counts [NumSockets][NumSockets][NumStreams];
    int unsigned killed_stream;
    int unsigned elsewhere;
    ref_model.count_flight(counts);
    killed_stream = counts[KillA][KillB][0] + counts[KillB][KillA][0];
    elsewhere = 0;
    foreach (counts[a, b, st]) if (a != b) elsewhere += counts[a][b][st];
    elsewhere -= killed_stream;
    failure_hint = $sformatf("%s%s%0d messages owed on stream 0 between sockets %0d and %0d (the killed plane's stream), %0d elsewhere",
                             kill_reason, (kill_reason == "") ? "" : "; ", killed_stream,
                             KillA, KillB, elsewhere);
  endfunction

  int unsigned epoch_base [2];

  // stream map and epoch of both bridges of the killed pair (sections 5.1
  // and 5.6), and recovery complete once the map has moved
  task automatic check_map(input logic [1:0] map, input int unsigned advance, input bit recovered,
                           input string when);
    int unsigned epoch;
    for (int side = 0; side < 2; side++) begin
      logic [31:0] status;
      logic [31:0] events;
      int unsigned s;
      int unsigned k;
      s = side ? KillB : KillA;
      k = slot_of(s, side ? KillA : KillB);
      reg_read(s, k, thc_top_off_status(), status);
      reg_read(s, k, thc_top_off_int_status(), events);
      epoch = (epoch_base[side] + advance) % 16;

      // the next check sees only a recovery completed after this one
      reg_write(s, k, thc_top_off_int_status(), 32'(thc_mesh_int_recovery_done_mask()));
      if (when == "before the kill") epoch_base[side] = (status & 32'(thc_mesh_status_epoch_mask()))
                                                        >> thc_mesh_status_epoch_shift();
      $display("bridge %0d-%0d %s: STATUS %h INT_STATUS %h", s, peer_of(s, k), when, status,
               events);
      if (kill_reason != "" || when == "before the kill") continue;
      if (((status & 32'(thc_mesh_status_stream_plane_mask())) >>
           thc_mesh_status_stream_plane_shift()) != map)
        kill_reason = $sformatf("bridge %0d-%0d %s: STATUS.STREAM_PLANE %b, expected %b", s,
                                peer_of(s, k), when, (status & 32'(thc_mesh_status_stream_plane_mask()))
                                >> thc_mesh_status_stream_plane_shift(), map);
      else if (((status & 32'(thc_mesh_status_epoch_mask())) >> thc_mesh_status_epoch_shift()) !=
               epoch)
        kill_reason = $sformatf("bridge %0d-%0d %s: STATUS.EPOCH %0d, expected %0d", s,
                                peer_of(s, k), when, (status & 32'(thc_mesh_status_epoch_mask()))
                                >> thc_mesh_status_epoch_shift(), epoch);
      else if (recovered && (events & 32'(thc_mesh_int_recovery_done_mask())) == 0)
        kill_reason = $sformatf("bridge %0d-%0d %s: INT_STATUS.RECOVERY_DONE not set", s,
                                peer_of(s, k), when);
    end
  endtask

  // A restore drains stream p for up to 2,048 cycles and then both streams
  // for up to 2,048 more before the map moves back, and retries 2,048
  // cycles after a failed drain without a limit. The bench allows one retry.
  localparam longint RestoreAllowance = 2 * 4_096 + 2_048;

  // Margin on RECOVERY_TIMEOUT for the poll interval, the APB reads and the
  // cycles between the map change and the handoff.
  localparam longint RecoveryMargin = 256;
  localparam int unsigned RecoveryPoll = 16;

  // Recovery complete on one bridge of the killed pair: the stream map
  // reaches map within RestoreAllowance of start, and RECOVERY_DONE is set
  // no later than the programmed RECOVERY_TIMEOUT plus RecoveryMargin after
  // the handoff. handoff_by is a cycle known to be at or after the handoff,
  // or negative to take the first read that shows the map moved.
  task automatic await_side(input int unsigned side, input logic [1:0] map, input longint start,
                            input longint handoff_by, input string when, output string reason);
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] events;
    longint timeout;
    longint moved;
    longint done;
    longint base;
    bit earlier_timeout;
    int unsigned s;
    int unsigned k;
    s = side ? KillB : KillA;
    k = slot_of(s, side ? KillA : KillB);
    reason = "";
    reg_read(s, k, thc_mesh_off_recovery_timeout(), value);
    timeout = longint'(value & 32'(thc_mesh_recovery_timeout_mask()));
    moved = -1;
    done = -1;
    base = -1;

    // a time-out of an earlier recovery stays in INT_STATUS for the final check
    reg_read(s, k, thc_top_off_int_status(), events);
    earlier_timeout = events[ERR_RECOVERY_TMO];
    forever begin
      reg_read(s, k, thc_top_off_status(), status);
      reg_read(s, k, thc_top_off_int_status(), events);
      if (moved < 0 && ((status & 32'(thc_mesh_status_stream_plane_mask())) >>
                        thc_mesh_status_stream_plane_shift()) == 32'(map))
        moved = cycle;
      if (moved >= 0 && base < 0) base = (handoff_by >= 0) ? handoff_by : moved;
      if (events[ERR_RECOVERY_TMO] && !earlier_timeout) begin
        reason = $sformatf("bridge %0d-%0d %s: ERR_RECOVERY_TMO logged (RECOVERY_TIMEOUT %0d)", s,
                           peer_of(s, k), when, timeout);
        break;
      end
      if ((events & 32'(thc_mesh_int_recovery_done_mask())) != 0) begin
        done = cycle;
        if (moved < 0)
          reason = $sformatf("bridge %0d-%0d %s: RECOVERY_DONE set, STATUS.STREAM_PLANE %b, expected %b",
                             s, peer_of(s, k), when, (status & 32'(thc_mesh_status_stream_plane_mask()))
                             >> thc_mesh_status_stream_plane_shift(), map);
        break;
      end
      if (moved < 0 && cycle - start > RestoreAllowance + RecoveryMargin) begin
        reason = $sformatf("bridge %0d-%0d %s: stream map not %b %0d cycles after cycle %0d",
                           s, peer_of(s, k), when, map, cycle - start, start);
        break;
      end
      if (base >= 0 && cycle - base > timeout + RecoveryMargin) begin
        reason = $sformatf("bridge %0d-%0d %s: INT_STATUS.RECOVERY_DONE not set %0d cycles after the handoff (RECOVERY_TIMEOUT %0d plus %0d), STATUS %h",
                           s, peer_of(s, k), when, cycle - base, timeout, RecoveryMargin, status);
        break;
      end
      repeat (RecoveryPoll) @(posedge clk);
    end
    $display("bridge %0d-%0d %s: map %b seen at %0d (%0d cycles after %0d), RECOVERY_DONE seen at %0d (%0d cycles after the handoff bound base %0d, %0d after %0d), bound %0d",
             s, peer_of(s, k), when, map, moved, moved < 0 ? -1 : moved - start, start, done,
             (done < 0 || base < 0) ? -1 : done - base, base, done < 0 ? -1 : done - start,
             start, timeout + RecoveryMargin);
  endtask

  // both bridges of the killed pair, polled side by side
  task automatic await_recovery(input logic [1:0] map, input longint start,
                                input longint handoff_by[2], input string when);
    string reasons [2];
    fork
      await_side(0, map, start, handoff_by[0], when, reasons[0]);
      await_side(1, map, start, handoff_by[1], when, reasons[1]);
    join
    for (int side = 0; side < 2; side++)
      if (kill_reason == "" && reasons[side] != "") kill_reason = reasons[side];
  endtask

  // errors a plane kill and its restore may log
  localparam logic [31:0] FailoverErrs = 32'h1 << ERR_LINK_DOWN | 32'h1 << ERR_UNDECODABLE |
      32'h1 << ERR_REPLAY_LIMIT | 32'h1 << ERR_TRAIN | 32'h1 << ERR_SNP_TIMEOUT |
      32'h1 << ERR_STALE_EPOCH;

  // Revive plane 0 of the killed pair, check the restore, let traffic run
  // and close the test with the errors allowed.
  task automatic restore_plane0(input logic [31:0] allowed);
    link_command(KillA, KillB, 0, BpRevive);
    $display("plane 0 revived at cycle %0d", cycle);
    wait_link(2'b11, LinkBound);
    await_recovery(2'b10, cycle, '{-1, -1}, "after the restore");
    check_map(2'b10, 2, 1'b1, "after the restore");
    repeat (traffic_cycles / 4) @(posedge clk);
    deferred_reason = kill_reason;
    close_test(allowed);
  endtask

  task automatic test_plane_kill();
    longint kill_window;
    int unsigned stuck;
    longint down_seen;
    longint resumed;
    longint unsigned others_before [3];
    longint unsigned others_after [3];
    longint killed;
    longint detected;
    profile_random();
    reset_all();
    wait_link(2'b11, LinkBound);
    program_recovery_timeout();
    watch = 1'b1;
    traffic(1'b1);
    repeat (traffic_cycles / 4) @(posedge clk);

    kill_window = (traffic_cycles / 4 > 4_000) ? traffic_cycles / 4 : 4_000;
    others_before[0] = pair_done(0, 2);
    others_before[1] = pair_done(1, 2);
    others_before[2] = pair_done(KillA, KillB);
    check_map(2'b10, 0, 1'b0, "before the kill");
    fo_arm();
    killed = cycle;
    $display("plane 0 between sockets %0d and %0d killed at cycle %0d", KillA, KillB, cycle);
    link_command(KillA, KillB, 0, BpKill);
    $display("%0d messages owed between sockets %0d and %0d at the kill",
             ref_model.owed_between(KillA, KillB, killed), KillA, KillB);

    // down when either side trains on plane 0, resumed when a stream-0
    // message of the pair crosses plane 1
    down_seen = -1;
    resumed = -1;
    fork
      detect_down(detected);
      while (cycle - killed < kill_window) begin
        @(posedge clk);
        for (int side = 0; side < 2; side++) begin
          int unsigned s;
          int unsigned k;
          s = side ? KillB : KillA;
          k = slot_of(s, side ? KillA : KillB);
          if (down_seen < 0 && is_training(phy_tx[s][k][0])) down_seen = cycle;
          if (down_seen >= 0 && resumed < 0 && is_sequenced(phy_tx[s][k][1]) &&
              !is_training(phy_tx[s][k][1])) begin
            for (int slot = 0; slot < NumHdrSlots; slot++) begin
              hdr_t header;
              header = header_at(phy_tx[s][k][1], slot);
              if (header.mtype >= MSG_RD_SHARED && header.stream == 1'b0) resumed = cycle;
            end
          end
        end
      end
    join
    $display("plane 0 down at %0d, stream 0 of the pair on plane 1 at %0d", down_seen, resumed);

    // With plane 1 up, what was sent before the kill must all arrive
    // before plane 0 is restored. The handoff carries what plane 0 lost.
    stuck = ref_model.owed_between(KillA, KillB, killed);
    $display("%0d messages sent before the kill still owed %0d cycles after it", stuck,
             cycle - killed);
    if (stuck != 0 && kill_reason == "")
      kill_reason = $sformatf("%0d messages sent between sockets %0d and %0d before the kill not delivered %0d cycles after it, with plane 1 up (failover handoff)",
                              stuck, KillA, KillB, cycle - killed);
    if (down_seen < 0) kill_reason = "plane 0 never went down after the kill";
    else if (kill_reason == "" && (resumed < 0 || resumed - down_seen > ResumeBound))
      kill_reason = $sformatf("stream 0 of sockets %0d and %0d did not resume on plane 1 within %0d cycles of link-down (target 2)",
                              KillA, KillB, ResumeBound);

    // target 2 also as the top-level bench measures it
    judge_resume(killed, detected);
    fo_disarm();
    others_after[0] = pair_done(0, 2);
    others_after[1] = pair_done(1, 2);
    others_after[2] = pair_done(KillA, KillB);
    $display("while killed: %0d transactions between 0 and 2, %0d between 1 and 2, %0d between 0 and 1",
             others_after[0] - others_before[0], others_after[1] - others_before[1],
             others_after[2] - others_before[2]);
    if (others_after[0] == others_before[0] || others_after[1] == others_before[1])
      finish_test("the other pairs carried no traffic while the plane was down");
    check_map(2'b11, 1, 1'b1, "after the kill");

    restore_plane0(FailoverErrs);
  endtask

  // ===========================================================================
  // Failover under a lane fault on the survivor
  // ===========================================================================

  // Per sending side of the killed pair, on plane 1: the tunnel header for
  // plane 0, the tunneled flits after it and the first new stream-0 message,
  // and any training on plane 1 until the tracker is disarmed.
  bit     fo_armed;
  longint fo_tunnel_at  [2];
  seq_t   fo_tunnel_seq [2];
  int     fo_tunnel_len [2];
  longint fo_tunneled   [2];
  longint fo_early_at   [2];
  longint fo_resume_at  [2];
  longint fo_unread     [2];
  longint fo_drop_at    [2];

  initial fo_armed = 1'b0;

  function automatic void fo_arm();
    for (int side = 0; side < 2; side++) begin
      fo_tunnel_at[side] = -1;
      fo_tunnel_len[side] = 0;
      fo_tunneled[side] = 0;
      fo_early_at[side] = -1;
      fo_resume_at[side] = -1;
      fo_unread[side] = 0;
      fo_drop_at[side] = -1;
    end
    fo_armed = 1'b1;
  endfunction

  function automatic void fo_disarm();
    fo_armed = 1'b0;
  endfunction

  // disarm, and fail on a training of plane 1 seen while armed
  function automatic void fo_judge_drop(input string during);
    fo_disarm();
    for (int side = 0; side < 2; side++) begin
      if (fo_drop_at[side] >= 0 && kill_reason == "")
        kill_reason = $sformatf("plane 1 of socket %0d went down at cycle %0d %s",
                                side ? KillB : KillA, fo_drop_at[side], during);
    end
  endfunction

  always @(posedge clk) begin
    if (fo_armed) begin
      for (int side = 0; side < 2; side++) begin
        phy_word_t  word;
        code_word_t flit;
        payload_t   payload;
        hdr_t       header;
        int unsigned s;
        int unsigned k;
        int unsigned position;
        s = side ? KillB : KillA;
        k = slot_of(s, side ? KillA : KillB);
        word = phy_tx[s][k][1];
        if (is_training(word)) begin
          if (fo_drop_at[side] < 0) fo_drop_at[side] = cycle;
          continue;
        end
        if (word == '0 || fo_resume_at[side] >= 0) continue;
        if (!unmap_word(word, flit)) begin
          fo_unread[side]++;
          continue;
        end
        payload = payload_of(flit);
        if (!payload.ctrl.seqd) continue;

        // the header opens the tunnel, the flits numbered after it are plane 0's
        header = payload.slots.hdr[0];
        if (fo_tunnel_at[side] < 0 && header.mtype == MSG_PLANE_DOWN &&
            header.body.pdown.tunnel && header.body.pdown.plane == 1'b0) begin
          fo_tunnel_at[side]  = cycle;
          fo_tunnel_seq[side] = payload.ctrl.seq;
          fo_tunnel_len[side] = int'(8'(header.body.pdown.tunnel_last - header.body.pdown.last_good));
          continue;
        end

        // A go-back-N replay on plane 1 can send tunneled flits again after
        // later ones, so each flit is placed by its own number.
        if (fo_tunnel_at[side] >= 0) begin
          position = int'(8'(payload.ctrl.seq - fo_tunnel_seq[side]));
          if (position == 0) continue;
          if (position <= fo_tunnel_len[side]) begin
            fo_tunneled[side]++;
            continue;
          end
        end
        for (int slot = 0; slot < NumHdrSlots; slot++) begin
          header = payload.slots.hdr[slot];
          if (!is_txn(header) || header.stream != 1'b0) continue;
          if (fo_tunnel_at[side] < 0 && fo_early_at[side] < 0) fo_early_at[side] = cycle;
          if (fo_tunnel_at[side] >= 0 && fo_resume_at[side] < 0) fo_resume_at[side] = cycle;
        end
      end
    end
  end

  // bench allowances: wait for link-down in STATUS, wait past the resume
  // bound to print how late a resume was, and fault start ahead of the kill
  localparam longint DownWait  = 20_000;
  localparam longint Settle    = 2_000;
  localparam longint FaultLead = 500;
  localparam int unsigned SparePoll = 256;

  task automatic poll_down(input int unsigned side, input longint limit, output longint at);
    logic [31:0] status;
    int unsigned s;
    int unsigned k;
    s = side ? KillB : KillA;
    k = slot_of(s, side ? KillA : KillB);
    at = -1;
    while (at < 0 && cycle < limit) begin
      reg_read(s, k, thc_top_off_status(), status);
      if (status[0] == 1'b0) at = cycle;
    end
  endtask

  // Link-down detection is the first cycle in which a STATUS read of either
  // bridge of the pair, polled back to back over APB, shows plane 0 down.
  task automatic detect_down(output longint detected);
    longint at [2];
    longint limit;
    limit = cycle + DownWait;
    fork
      poll_down(0, limit, at[0]);
      poll_down(1, limit, at[1]);
    join
    $display("plane 0 down in STATUS at %0d on bridge %0d-%0d and %0d on bridge %0d-%0d", at[0],
             KillA, KillB, at[1], KillB, KillA);
    if ((at[0] < 0 || at[1] < 0) && kill_reason == "")
      kill_reason = "plane 0 not shown down on both bridges of the pair";
    detected = (at[0] < 0) ? at[1] : (at[1] < 0) ? at[0] : (at[0] < at[1] ? at[0] : at[1]);
  endtask

  // Resume is the first new stream-0 message of a side at the peer's PHY,
  // its send on plane 1 plus the backplane delay.
  task automatic judge_resume(input longint killed, input longint detected);
    while ((fo_resume_at[0] < 0 || fo_resume_at[1] < 0) &&
           cycle - (detected < 0 ? killed : detected) < ResumeBound + Settle)
      @(posedge clk);
    $display("link-down detection: first STATUS read showing plane 0 down, cycle %0d (kill at %0d)",
             detected, killed);
    for (int side = 0; side < 2; side++) begin
      int unsigned s;
      s = side ? KillB : KillA;
      $display("socket %0d: tunnel header on plane 1 at %0d (%0d flits, %0d tunneled seen), first new stream-0 message sent at %0d, at the peer PHY at %0d, %0d words read under no lane map",
               s, fo_tunnel_at[side], fo_tunnel_len[side], fo_tunneled[side], fo_resume_at[side],
               fo_resume_at[side] < 0 ? -1 : fo_resume_at[side] + Delay, fo_unread[side]);
      if (kill_reason != "") continue;
      if (fo_early_at[side] >= 0)
        kill_reason = $sformatf("socket %0d sent a stream-0 message on plane 1 at %0d before its tunnel header",
                                s, fo_early_at[side]);
      else if (fo_tunnel_at[side] < 0)
        kill_reason = $sformatf("socket %0d sent no tunnel header for plane 0", s);
      else if (fo_resume_at[side] < 0 || detected < 0)
        kill_reason = $sformatf("socket %0d: stream 0 did not resume on plane 1", s);
      else begin
        $display("socket %0d: resume %0d cycles after link-down detection, bound %0d", s,
                 fo_resume_at[side] + Delay - detected, ResumeBound);
        if (fo_resume_at[side] + Delay - detected > ResumeBound)
          kill_reason = $sformatf("socket %0d: stream 0 resumed %0d cycles after link-down detection, over %0d (target 2)",
                                  s, fo_resume_at[side] + Delay - detected, ResumeBound);
      end
    end
  endtask

  // receiver of a faulty direction, polled until the lane is on the spare
  longint spare_at [3];

  task automatic watch_spare(input int unsigned index, input int unsigned src,
                             input int unsigned dst, input int unsigned plane,
                             input int unsigned lane, input longint start);
    logic [31:0] map;
    lane_map_t rx_map;
    spare_at[index] = -1;
    while (spare_at[index] < 0 && cycle - start <= SpareBound) begin
      reg_read(dst, slot_of(dst, src), thc_top_off_lane_map(plane), map);
      rx_map = lane_map_t'(map & 32'(thc_top_lane_map_rx_mask()));
      if (rx_map.spare_used && rx_map.spare_col == LaneIdxW'(lane)) spare_at[index] = cycle;
      else repeat (SparePoll) @(posedge clk);
    end
  endtask

  // lane on the spare within SpareBound flits of the fault start
  task automatic judge_spare(input int unsigned index, input int unsigned src,
                             input int unsigned dst, input int unsigned plane,
                             input int unsigned lane, input longint start);
    logic [31:0] map;
    reg_read(dst, slot_of(dst, src), thc_top_off_lane_map(plane), map);
    if (spare_at[index] < 0) begin
      if (kill_reason == "")
        kill_reason = $sformatf("lane %0d of plane %0d from socket %0d to %0d not on the spare %0d flits after the fault started (%0d faulty flits, lane map %h)",
                                lane, plane, src, dst, SpareBound,
                                bp_fault_flits[src][slot_of(src, dst)][plane], map);
    end else begin
      $display("lane %0d of plane %0d from socket %0d to %0d spared after %0d cycles (%0d faulty flits), lane map %h",
               lane, plane, src, dst, spare_at[index] - start,
               bp_fault_flits[src][slot_of(src, dst)][plane], map);
    end
  endtask

  function automatic void start_fault(int unsigned src, int unsigned dst, int unsigned plane,
                                      int unsigned kind, int unsigned lane, int unsigned ppm);
    backplane(src, slot_of(src, dst), plane, BpFault, kind, lane, ppm);
    $display("fault %s on lane %0d of plane %0d from socket %0d to %0d, %0d of every million flits, at cycle %0d",
             kind == FaultOnes ? "ones only" : "transitions only", lane, plane, src, dst, ppm,
             cycle);
  endfunction

  // RECOVERY_TIMEOUT on both bridges of the killed pair, where a run sets it
  task automatic program_recovery_timeout();
    int unsigned value;
    if (!$value$plusargs("recovery_timeout=%d", value)) return;
    reg_write(KillA, slot_of(KillA, KillB), thc_mesh_off_recovery_timeout(), 32'(value));
    reg_write(KillB, slot_of(KillB, KillA), thc_mesh_off_recovery_timeout(), 32'(value));
    $display("RECOVERY_TIMEOUT %0d on the killed pair", value);
  endtask

  // A lane of plane 1 from KillA to KillB fails while plane 0 of the pair
  // fails over to plane 1, and plane 0 is restored once the lane is on the
  // spare. late: the fault starts once plane 1 carries both streams, else
  // FaultLead cycles before the kill.
  task automatic test_fault_failover(input int unsigned kind, input bit late);
    int unsigned lane;
    int unsigned ppm;
    longint fault_start;
    longint killed;
    longint detected;
    longint handoff_by [2];

    profile_random();
    reset_all();
    wait_link(2'b11, LinkBound);
    program_recovery_timeout();
    watch = 1'b1;
    traffic(1'b1);
    repeat (traffic_cycles / 4) @(posedge clk);
    if (!$value$plusargs("fault_ppm=%d", ppm)) ppm = 10_000;
    lane = $urandom_range(NumCols - 1);
    check_map(2'b10, 0, 1'b0, "before the kill");
    fo_arm();
    fault_start = -1;
    if (!late) begin
      start_fault(KillA, KillB, 1, kind, lane, ppm);
      fault_start = cycle;
      fork
        watch_spare(0, KillA, KillB, 1, lane, fault_start);
      join_none
      repeat (FaultLead) @(posedge clk);
    end

    killed = cycle;
    $display("plane 0 between sockets %0d and %0d killed at cycle %0d", KillA, KillB, cycle);
    link_command(KillA, KillB, 0, BpKill);
    detect_down(detected);
    judge_resume(killed, detected);
    if (late) begin
      start_fault(KillA, KillB, 1, kind, lane, ppm);
      fault_start = cycle;
      fork
        watch_spare(0, KillA, KillB, 1, lane, fault_start);
      join_none
    end
    for (int side = 0; side < 2; side++) handoff_by[side] = fo_resume_at[side];
    await_recovery(2'b11, killed, handoff_by, "after the kill");
    check_map(2'b11, 1, 1'b1, "after the kill");

    // plane 0 stays down until the lane is on the spare
    wait fork;
    judge_spare(0, KillA, KillB, 1, lane, fault_start);
    fo_judge_drop("under the lane fault");

    restore_plane0(FailoverErrs | 32'h1 << ERR_LANE_FAULT);
  endtask

  // first training seen on a watched plane, either direction
  bit     drop_watch [NumSockets][NumPeers][NumPlanes];
  longint drop_seen  [NumSockets][NumPeers][NumPlanes];

  initial begin
    foreach (drop_watch[s, k, p]) begin
      drop_watch[s][k][p] = 1'b0;
      drop_seen[s][k][p] = -1;
    end
  end

  always @(posedge clk) begin
    foreach (drop_watch[s, k, p]) begin
      if (drop_watch[s][k][p] && drop_seen[s][k][p] < 0 && is_training(phy_tx[s][k][p]))
        drop_seen[s][k][p] = cycle;
    end
  end

  function automatic void watch_drop(int unsigned a, int unsigned b, int unsigned plane);
    drop_watch[a][slot_of(a, b)][plane] = 1'b1;
    drop_watch[b][slot_of(b, a)][plane] = 1'b1;
  endfunction

  function automatic void judge_drop(int unsigned a, int unsigned b, int unsigned plane);
    for (int side = 0; side < 2; side++) begin
      int unsigned s;
      int unsigned k;
      s = side ? b : a;
      k = slot_of(s, side ? a : b);
      drop_watch[s][k][plane] = 1'b0;
      if (drop_seen[s][k][plane] >= 0 && kill_reason == "")
        kill_reason = $sformatf("plane %0d of bridge %0d-%0d went down at cycle %0d under the lane fault",
                                plane, s, peer_of(s, k), drop_seen[s][k][plane]);
    end
  endfunction

  // Lane faults on the two other pairs, one of each kind on a plane of its
  // own, while plane 0 of the killed pair fails over and comes back.
  task automatic test_kill_among_faults();
    int unsigned src  [2] = '{1, 2};
    int unsigned dst  [2] = '{2, 0};
    int unsigned pl   [2] = '{0, 1};
    int unsigned kind [2] = '{FaultOnes, FaultTransition};
    int unsigned lane [2];
    int unsigned ppm;
    longint fault_start;
    longint killed;
    longint detected;
    longint handoff_by [2];

    profile_random();
    reset_all();
    wait_link(2'b11, LinkBound);
    program_recovery_timeout();
    watch = 1'b1;
    traffic(1'b1);
    repeat (traffic_cycles / 4) @(posedge clk);
    if (!$value$plusargs("fault_ppm=%d", ppm)) ppm = 10_000;
    check_map(2'b10, 0, 1'b0, "before the kill");
    fo_arm();
    fault_start = cycle;
    for (int f = 0; f < 2; f++) begin
      lane[f] = $urandom_range(NumCols - 1);
      start_fault(src[f], dst[f], pl[f], kind[f], lane[f], ppm);
      watch_drop(src[f], dst[f], pl[f]);
    end
    fork
      watch_spare(0, src[0], dst[0], pl[0], lane[0], fault_start);
      watch_spare(1, src[1], dst[1], pl[1], lane[1], fault_start);
    join_none
    repeat (FaultLead) @(posedge clk);

    killed = cycle;
    $display("plane 0 between sockets %0d and %0d killed at cycle %0d", KillA, KillB, cycle);
    link_command(KillA, KillB, 0, BpKill);
    detect_down(detected);
    judge_resume(killed, detected);
    for (int side = 0; side < 2; side++) handoff_by[side] = fo_resume_at[side];
    await_recovery(2'b11, killed, handoff_by, "after the kill");
    check_map(2'b11, 1, 1'b1, "after the kill");

    // plane 0 stays down until both lanes are on the spare
    wait fork;
    for (int f = 0; f < 2; f++) begin
      judge_spare(f, src[f], dst[f], pl[f], lane[f], fault_start);
      judge_drop(src[f], dst[f], pl[f]);
    end
    fo_judge_drop("while it carried both streams");

    restore_plane0(FailoverErrs | 32'h1 << ERR_LANE_FAULT);
  endtask

  // Faults of both kinds on three links at once, each on its own plane and
  // lane: the receiver must move the lane to the spare.
  task automatic test_lane_faults();
    int unsigned src  [3] = '{0, 1, 2};
    int unsigned dst  [3] = '{1, 2, 0};
    int unsigned pl   [3] = '{0, 1, 0};
    int unsigned lane [3] = '{5, 9, 12};
    int unsigned kind [3] = '{FaultOnes, FaultTransition, FaultOnes};
    bit spared [3] = '{0, 0, 0};
    int unsigned links;
    int unsigned ppm;
    longint start;
    profile_random();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    repeat (2_000) @(posedge clk);

    // 1% of flits unless a run asks for more
    if (!$value$plusargs("fault_ppm=%d", ppm)) ppm = 10_000;

    // a shorter case may keep only the first faulty links
    if (!$value$plusargs("fault_links=%d", links) || links == 0 || links > 3) links = 3;
    for (int f = links; f < 3; f++) spared[f] = 1'b1;
    for (int f = 0; f < links; f++) begin
      backplane(src[f], slot_of(src[f], dst[f]), pl[f], BpFault, kind[f], lane[f], ppm);
      $display("fault %s on lane %0d, plane %0d, from socket %0d to %0d",
               kind[f] == FaultOnes ? "ones only" : "transitions only", lane[f], pl[f], src[f],
               dst[f]);
    end
    $display("faults on %0d of every million flits", ppm);
    start = cycle;
    while (!(spared[0] && spared[1] && spared[2])) begin
      repeat (1_000) @(posedge clk);
      for (int f = 0; f < 3; f++) begin
        logic [31:0] map;
        lane_map_t rx_map;
        if (spared[f]) continue;
        reg_read(dst[f], slot_of(dst[f], src[f]), thc_top_off_lane_map(pl[f]), map);
        rx_map = lane_map_t'(map & 32'(thc_top_lane_map_rx_mask()));
        if (rx_map.spare_used && rx_map.spare_col == lane[f]) begin
          spared[f] = 1'b1;
          $display("lane %0d from socket %0d to %0d spared after %0d cycles (%0d faulty flits)",
                   lane[f], src[f], dst[f], cycle - start,
                   bp_fault_flits[src[f]][slot_of(src[f], dst[f])][pl[f]]);
        end
      end
      if (cycle - start > SpareBound) begin
        for (int f = 0; f < 3; f++) begin
          logic [31:0] map;
          logic [31:0] log_value;
          if (spared[f]) continue;
          reg_read(dst[f], slot_of(dst[f], src[f]), thc_top_off_lane_map(pl[f]), map);
          reg_read(dst[f], slot_of(dst[f], src[f]), thc_top_off_err_log(), log_value);
          $display("lane %0d from socket %0d to %0d not spared: %0d faulty flits, lane map %h, ERR_LOG %h",
                   lane[f], src[f], dst[f], bp_fault_flits[src[f]][slot_of(src[f], dst[f])][pl[f]],
                   map, log_value);
        end
        print_counters();
        finish_test($sformatf("lanes spared %b of 3 after %0d flits", {spared[2], spared[1],
                                                                       spared[0]}, SpareBound));
      end
    end
    for (int f = 0; f < links; f++) backplane(src[f], slot_of(src[f], dst[f]), pl[f], BpFault);
    repeat (traffic_cycles / 2) @(posedge clk);
    close_test(32'h1 << ERR_LANE_FAULT);
  endtask

  // Socket ResetSocket is reset under traffic. The bridges of its peers run
  // peer-lost cleanup, then link again when it comes back.
  localparam int unsigned ResetSocket = 2;

  bit     relink_armed;
  int     relink_state [NumSockets][NumPeers];
  longint relink_seen  [NumSockets][NumPeers];

  // A peer's bridge toward the reset socket has linked again when it sends
  // flits after training. Cleanup is over by then, so what it still sent to
  // the reset socket before then belongs to transactions the reset lost.
  always @(posedge clk) begin
    if (relink_armed) begin
      for (int s = 0; s < NumSockets; s++) begin
        int unsigned k;
        if (s == ResetSocket) continue;
        k = slot_of(s, ResetSocket);
        if (relink_state[s][k] == 0 && is_training(phy_tx[s][k][0])) relink_state[s][k] = 1;
        if (relink_state[s][k] == 1 && !is_training(phy_tx[s][k][0]) && phy_tx[s][k][0] != '0 &&
            !is_training(phy_tx[s][k][1]) && phy_tx[s][k][1] != '0) begin
          relink_state[s][k] = 2;
          relink_seen[s][k] = cycle;
          peer_back(s, k);
        end
      end
    end
  end

  function automatic void peer_back(int unsigned s, int unsigned k);
    $display("bridge %0d-%0d linked again at cycle %0d", s, ResetSocket, cycle);
    homes[s].forget_peer(k);
    homes[s].peer_down[k] = 1'b0;
    caches[s].drop_peer_lines(k);
    caches[s].peer_down[k] = 1'b0;
    ref_model.drop_sent(s, ResetSocket, cycle);
    ref_model.cleanup_allowed[s][ResetSocket] = 1'b0;
  endfunction

  task automatic test_reset_socket();
    string reason;
    longint rise;
    longint apb_done [NumPeers];
    longint first_credit [NumPeers];
    longint first_send [NumPeers];
    int unsigned first_line [NumPeers];
    int unsigned open_lines [NumSockets];

    profile_random();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    repeat (traffic_cycles / 3) @(posedge clk);

    for (int s = 0; s < NumSockets; s++) begin
      open_lines[s] = 0;
      foreach (homes[s].busy[n]) if (homes[s].busy[n] != HOME_IDLE) open_lines[s]++;
    end
    $display("reset of socket %0d at cycle %0d: open home lines %0d %0d %0d, open requests %0d %0d %0d",
             ResetSocket, cycle, open_lines[0], open_lines[1], open_lines[2],
             caches[0].open_count, caches[1].open_count, caches[2].open_count);

    // The socket and its die endpoints go down together, between clock edges,
    // so that the output check at the next edge sees the reset values.
    @(negedge clk);
    rst_n[ResetSocket] = 1'b0;
    caches[ResetSocket].enabled = 1'b0;
    homes[ResetSocket].enabled = 1'b0;
    ref_model.drop_socket(ResetSocket);
    for (int s = 0; s < NumSockets; s++) begin
      int unsigned k;
      if (s == ResetSocket) continue;
      k = slot_of(s, ResetSocket);
      ref_model.cleanup_allowed[s][ResetSocket] = 1'b1;
      homes[s].peer_down[k] = 1'b1;
      homes[s].forget_peer(k);
      caches[s].peer_down[k] = 1'b1;
      relink_state[s][k] = 0;
      relink_seen[s][k] = -1;
    end
    relink_armed = 1'b1;
    repeat (20) @(posedge clk);

    // An APB access and a request on each bridge already wait when the
    // reset ends. Each request goes out as soon as its first credit is seen.
    rise = -1;
    fork
      begin
        logic [31:0] id_value;
        reg_read(ResetSocket, 0, thc_top_off_id(), id_value);
        apb_done[0] = cycle;
        if (id_value != 32'(thc_top_id_reset()))
          ref_model.error($sformatf("ID reads %h after reset", id_value));
      end
      begin
        logic [31:0] id_value;
        reg_read(ResetSocket, 1, thc_top_off_id(), id_value);
        apb_done[1] = cycle;
        if (id_value != 32'(thc_top_id_reset()))
          ref_model.error($sformatf("ID reads %h after reset", id_value));
      end
      begin
        @(posedge clk);
        @(posedge clk);
        rst_n[ResetSocket] = 1'b1;
        rise = cycle;
        for (int k = 0; k < NumPeers; k++) begin
          first_line[k] = k * LineCount + 3;
          first_credit[k] = -1;
          first_send[k] = -1;
          caches[ResetSocket].issue(first_line[k], FOP_RD_SHARED);
        end
        while ((first_send[0] < 0 || first_send[1] < 0) && cycle - rise < 1_000) begin
          @(posedge clk);
          for (int k = 0; k < NumPeers; k++) begin
            if (first_credit[k] < 0 && d2b_req_crd[ResetSocket][k] != 0) first_credit[k] = cycle;
            if (first_send[k] < 0 && d2b_req_valid[ResetSocket][k] != 0) first_send[k] = cycle;
          end
        end
      end
    join
    reason = "";
    for (int k = 0; k < NumPeers; k++) begin
      $display("bridge %0d-%0d: reset rose at %0d, APB access done at %0d, first request credit at %0d, first request sent at %0d",
               ResetSocket, peer_of(ResetSocket, k), rise, apb_done[k], first_credit[k],
               first_send[k]);
      if (reason == "" && apb_done[k] - rise > 4)
        reason = $sformatf("APB access on bridge %0d-%0d waited %0d cycles after reset",
                           ResetSocket, peer_of(ResetSocket, k), apb_done[k] - rise);
      if (reason == "" && first_send[k] < 0)
        reason = $sformatf("no request credit on bridge %0d-%0d after the reset", ResetSocket,
                           peer_of(ResetSocket, k));
      else if (reason == "" && first_send[k] != first_credit[k] + 1)
        reason = $sformatf("first request on bridge %0d-%0d not sent in the cycle after its credit",
                           ResetSocket, peer_of(ResetSocket, k));
    end

    // both peers clean up and link again
    wait_link(2'b11, LinkBound * 4);
    while ((relink_state[peer_of(ResetSocket, 0)][slot_of(peer_of(ResetSocket, 0), ResetSocket)] != 2 ||
            relink_state[peer_of(ResetSocket, 1)][slot_of(peer_of(ResetSocket, 1), ResetSocket)] != 2) &&
           cycle - rise < LinkBound * 4)
      @(posedge clk);
    relink_armed = 1'b0;
    for (int s = 0; s < NumSockets; s++) begin
      logic [31:0] status;
      int unsigned k;
      if (s == ResetSocket) continue;
      k = slot_of(s, ResetSocket);
      if (reason == "" && relink_state[s][k] != 2)
        reason = $sformatf("bridge %0d-%0d did not link again", s, ResetSocket);
      reg_read(s, k, thc_top_off_status(), status);
      if (reason == "" && (status & 32'(thc_top_status_cleanup_mask())) != 0)
        reason = $sformatf("bridge %0d-%0d still in peer-lost cleanup after the link came back",
                           s, ResetSocket);
      reg_read(s, k, thc_top_off_int_status(), status);
      if (reason == "" && status[ERR_PEER_LOST] != 1'b1)
        reason = $sformatf("bridge %0d-%0d logged no ERR_PEER_LOST", s, ResetSocket);
    end

    // Memory of the reset socket is now the only copy of its lines, so a
    // value lost with a peer's dirty copy is taken from the next reader.
    foreach (homes[ResetSocket].lines[n]) begin
      if (ref_model.value[homes[ResetSocket].lines[n]] != homes[ResetSocket].memory[n])
        ref_model.forget(homes[ResetSocket].lines[n]);
    end
    if (reason != "") finish_test(reason);
    traffic(1'b1);
    repeat (traffic_cycles / 3) @(posedge clk);
    close_test(32'h1 << ERR_PEER_LOST | 32'h1 << ERR_LINK_DOWN | 32'h1 << ERR_UNDECODABLE |
               32'h1 << ERR_REPLAY_LIMIT | 32'h1 << ERR_TRAIN);
  endtask

  // ===========================================================================
  // Peer lost with writebacks in the home side's receive queues
  // ===========================================================================

  localparam int unsigned QueueLines = 96;
  localparam longint      ShortLost  = 10_000;

  bit         wbq_armed;
  bit         wbq_seen [line_addr_t];

  initial wbq_armed = 1'b0;

  // lines of MSG_WB_DATA that socket 0 sends toward socket 1
  always @(posedge clk) begin
    if (wbq_armed) begin
      for (int p = 0; p < NumPlanes; p++) begin
        phy_word_t word;
        word = phy_tx[0][slot_of(0, 1)][p];
        if (word == '0 || is_training(word) || !is_sequenced(word)) continue;
        for (int slot = 0; slot < NumHdrSlots; slot++) begin
          hdr_t header;
          header = header_at(word, slot);
          if (header.mtype == MSG_WB_DATA) wbq_seen[header.body.txn.addr] = 1'b1;
        end
      end
    end
  end

  function automatic int unsigned peer_state(logic [31:0] status);
    return int'((status & 32'(thc_top_status_peer_state_mask())) >>
                thc_top_status_peer_state_shift());
  endfunction

  // Socket 0 writes back QueueLines dirty lines homed on socket 1, whose home
  // holds every req WB, so the write-data buffers of bridge 1-0 fill and the
  // rest of the WB_DATA wait in its receive queues. Both planes between the
  // two sockets then die and each side declares the other lost. The home is
  // released once bridge 1-0 runs its cleanup, and its memory must then hold
  // every value written. Socket 2 links both and carries traffic throughout.
  task automatic test_peer_lost_wb_queue();
    logic [31:0] status [2];
    line_data_t written [QueueLines];
    int unsigned picked [$];
    int unsigned k01;
    int unsigned k10;
    int unsigned held;
    int unsigned lost;
    longint start;
    longint killed;
    string reason;
    k01 = slot_of(0, 1);
    k10 = slot_of(1, 0);
    profile_random();
    reset_all();
    reg_write(0, k01, thc_top_off_peer_lost_time(), 32'(ShortLost));
    reg_write(1, k10, thc_top_off_peer_lost_time(), 32'(ShortLost));
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    repeat (traffic_cycles / 4) @(posedge clk);
    traffic(1'b0);
    start = cycle;
    while (open_total() != 0 && cycle - start < drain_limit) @(posedge clk);

    // dirty lines of socket 0 homed on socket 1, none open
    for (int n = k01 * LineCount; picked.size() < QueueLines; n++)
      if (!caches[0].busy[n] && caches[0].state[n] == ST_I) picked.push_back(n);
    foreach (picked[i]) caches[0].issue(picked[i], FOP_RD_UNIQUE);
    start = cycle;
    while (open_total() != 0 && cycle - start < drain_limit) @(posedge clk);
    foreach (picked[i]) begin
      caches[0].store(picked[i]);
      written[i] = caches[0].data[picked[i]];
      homes[1].hold_line[caches[0].lines[picked[i]]] = 1'b1;
    end
    wbq_seen.delete();
    wbq_armed = 1'b1;
    watch = 1'b0;
    foreach (picked[i]) caches[0].issue(picked[i], FOP_WB);
    start = cycle;
    while (wbq_seen.size() < QueueLines && cycle - start < 10_000) @(posedge clk);
    repeat (1_000) @(posedge clk);
    wbq_armed = 1'b0;
    held = homes[1].held_requests.size();
    $display("%0d WB_DATA from socket 0 on the wire to socket 1, %0d req WB held at home 1, so %0d WB_DATA wait in the receive queues of bridge 1-0",
             wbq_seen.size(), held, wbq_seen.size() - held);
    reason = "";
    if (wbq_seen.size() != QueueLines) reason = "stimulus: not every WB_DATA crossed the link";
    else if (held >= wbq_seen.size()) reason = "stimulus: no WB_DATA left waiting in the receive queues";

    killed = cycle;
    link_command(0, 1, 0, BpKill);
    link_command(0, 1, 1, BpKill);
    ref_model.cleanup_allowed[0][1] = 1'b1;
    ref_model.cleanup_allowed[1][0] = 1'b1;
    $display("both planes between sockets 0 and 1 killed at %0d, peer-lost time %0d", killed,
             ShortLost);

    // the home answers once bridge 1-0 runs its cleanup
    start = cycle;
    do begin
      repeat (100) @(posedge clk);
      reg_read(1, k10, thc_top_off_status(), status[1]);
    end while ((status[1] & 32'(thc_top_status_cleanup_mask())) == 0 &&
               peer_state(status[1]) != 3 && cycle - start < 4 * ShortLost);
    $display("bridge 1-0 status %h at %0d, home 1 released", status[1], cycle);
    if (reason == "" && (status[1] & 32'(thc_top_status_cleanup_mask())) == 0 &&
        peer_state(status[1]) != 3)
      reason = "bridge 1-0 never declared the peer lost";
    homes[1].release_held();
    start = cycle;
    forever begin
      reg_read(0, k01, thc_top_off_status(), status[0]);
      reg_read(1, k10, thc_top_off_status(), status[1]);
      if (peer_state(status[0]) == 3 && peer_state(status[1]) == 3 &&
          ((status[0] | status[1]) & 32'(thc_top_status_cleanup_mask())) == 0) break;
      if (cycle - start > 4 * ShortLost) begin
        if (reason == "") reason = "cleanup not finished on bridges 0-1 and 1-0";
        break;
      end
      repeat (100) @(posedge clk);
    end
    start = cycle;
    while (caches[0].open_count + homes[1].open_count() != 0 && cycle - start < drain_limit)
      @(posedge clk);

    lost = 0;
    foreach (picked[i]) begin
      int unsigned m;
      m = picked[i] % LineCount;
      if (homes[1].memory[m] != written[i]) begin
        if (lost < 4)
          $display("line %h: home 1 memory %h.., written %h..", homes[1].lines[m],
                   homes[1].memory[m][63:0], written[i][63:0]);
        lost++;
      end
    end
    $display("after the peer loss: %0d of %0d written lines hold their value at home 1, %0d lost; requests of socket 0 ended with ERR: %0d",
             QueueLines - lost, QueueLines, lost, caches[0].errs);
    if (reason == "" && lost != 0)
      reason = $sformatf("%0d of %0d lines written back before the peer loss lost at the home",
                         lost, QueueLines);
    if (reason == "" && caches[0].open_count != 0)
      reason = "writebacks still open at socket 0 after the cleanup";

    // sockets 0 and 1 start again empty toward each other
    ref_model.drop_sent(0, 1, cycle + 1);
    ref_model.drop_sent(1, 0, cycle + 1);
    caches[0].drop_peer_lines(k01);
    caches[1].drop_peer_lines(k10);
    homes[0].forget_peer(k01);
    homes[1].forget_peer(k10);
    foreach (homes[1].lines[m])
      if (ref_model.value[homes[1].lines[m]] != homes[1].memory[m]) ref_model.forget(homes[1].lines[m]);
    foreach (homes[0].lines[m])
      if (ref_model.value[homes[0].lines[m]] != homes[0].memory[m]) ref_model.forget(homes[0].lines[m]);
    link_command(0, 1, 0, BpRevive);
    link_command(0, 1, 1, BpRevive);
    wait_link(2'b11, LinkBound);
    ref_model.cleanup_allowed[0][1] = 1'b0;
    ref_model.cleanup_allowed[1][0] = 1'b0;
    if (reason != "") deferred_reason = reason;
    watch = 1'b1;
    traffic(1'b1);
    repeat (traffic_cycles / 3) @(posedge clk);
    close_test(32'h1 << ERR_PEER_LOST | 32'h1 << ERR_LINK_DOWN | 32'h1 << ERR_UNDECODABLE |
               32'h1 << ERR_REPLAY_LIMIT | 32'h1 << ERR_TRAIN);
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    longint limit;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("traffic=%d", traffic_cycles)) traffic_cycles = 20_000;
    limit = 2_000_000;
    void'($value$plusargs("cycles=%d", limit));
    if (!$value$plusargs("stall=%d", stall_limit)) stall_limit = 20_000;
    if (!$value$plusargs("drain=%d", drain_limit)) drain_limit = 40_000;
    relink_armed = 1'b0;
    wait (ref_model != null && caches[0] != null && caches[1] != null && caches[2] != null);
    fork
      begin
        case (test_name)
          "random":      test_random();
          "plane_kill":  test_plane_kill();
          "lane_faults": test_lane_faults();
          "reset_socket": test_reset_socket();
          "corrupt":      test_corrupt();
          "fault_kill_ones":  test_fault_failover(FaultOnes, 1'b0);
          "fault_kill_trans": test_fault_failover(FaultTransition, 1'b0);
          "kill_fault_ones":  test_fault_failover(FaultOnes, 1'b1);
          "kill_fault_trans": test_fault_failover(FaultTransition, 1'b1);
          "kill_among_faults": test_kill_among_faults();
          "peer_lost_wb_queue": test_peer_lost_wb_queue();
          default:       finish_test($sformatf("no test named %s", test_name));
        endcase
      end
      begin
        wait (cycle >= limit);
        report_open(20);
        explain_failure();
        finish_test($sformatf("cycle limit %0d reached", limit));
      end
    join_any
  end

endmodule
