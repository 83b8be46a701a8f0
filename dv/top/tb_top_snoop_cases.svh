// =============================================================================
// tb_top_snoop_cases.svh : snoop retries over a long backplane
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  // in_trk snoop entries and retained lines of one stream (Inbound tracker
  // and snoop retry, section 1, sizes per half)
`ifdef THC_REDUCED
  localparam int unsigned SnoopLongLines = 4;
`else
  localparam int unsigned SnoopLongLines = 32;
`endif

  localparam int unsigned SnoopLongDelay        = 96;
  localparam int unsigned SnoopLongAccessPct    = 25;
  localparam longint      SnoopLongLoad         = 12_000;
  localparam longint      SnoopLongWarmUp       = 6_000;
  localparam longint      SnoopLongAfter        = 4_000;
  localparam longint      SnoopLongOutageMargin = 4_000;
  localparam int unsigned SnoopLongProbeExtra   = 8;
  localparam int unsigned SnoopLongProbeHold    = 3_000;
  localparam int unsigned SnoopLongProbeTimeout = 16_384;

  // Bench allowance, not a figure of the block: the queued requests of both
  // dies passing the homes once the snoops ahead of them have ended.
  localparam longint      SnoopLongQueue        = 10_000;

  // ===========================================================================
  // Bounds from the specification
  // ===========================================================================

  int unsigned snoop_long_delay;
  int unsigned snoop_long_timeout;
  int unsigned snoop_long_sends;

  // Zero-load snoop round trip: the bridge latency budget (section 8) twice,
  // the wire each way and the slowest cache answer of this load.
  function automatic longint snoop_long_round_trip();
    return 2 * (longint'(snoop_long_delay) + LatencyBudget) + DirtyAnswerMax;
  endfunction

  // A snoop is sent at most 16 times, each send within T + SnpIds/4 + 1
  // cycles of the one before while no pass of the sweep is lost (section
  // 3.5), and the answer to the last send is accepted when it arrives. After
  // an outage on a sound wire every send already made is delivered and
  // answered, so a snoop then ends within one more send.
  function automatic longint snoop_long_life();
    return snoop_long_sends * (longint'(snoop_long_timeout) + SnpIds / 4 + 1) +
           snoop_long_round_trip();
  endfunction

  // Once new traffic stops a stream holds at most SnpIds/2 open snoops, and
  // a SNP_DATA answer holds one of the stream's retained lines for at most
  // one snoop life, so the open snoops pass the peer in SnpIds/2 divided by
  // the lines rounds. Each line then needs at most two more snoops, for the
  // home's own access and for the peer's request that waits behind it.
  function automatic longint snoop_long_drain_bound();
    longint rounds;
    rounds = (SnpIds / 2 + SnoopLongLines - 1) / SnoopLongLines + 2;
    return rounds * snoop_long_life() + SnoopLongQueue;
  endfunction

  // ===========================================================================
  // Snoops at the b2d ports
  // ===========================================================================

  bit          snoop_long_counting = 1'b0;
  int unsigned snoop_long_seen [NumSockets][2];

  always @(posedge clk) begin
    if (snoop_long_counting) begin
      for (int s = 0; s < NumSockets; s++)
        for (int l = 0; l < SnpLanes; l++)
          if (b2d_snp_valid[s][l]) snoop_long_seen[s][stream_of(b2d_snp[s][l].addr)]++;
    end
  end

  // ===========================================================================
  // Snoops of the peer's exclusive and dirty copies
  // ===========================================================================

  // Beside the answer load, each home's own agents access lines that the
  // peer holds exclusive, dirty or owned, at SnoopLongAccessPct a cycle, so
  // most of these snoops are answered with SNP_DATA.
  bit snoop_long_on = 1'b0;

  function automatic void snoop_long_home_step(int unsigned h);
    top_home home;
    bit write;
    home = homes[h];
    if ($urandom_range(99) >= SnoopLongAccessPct) return;
    if (home.open_snoops >= home.max_snoops || home.free_snoops.size() == 0) return;
    if (home.port.tx_queue[ChSnp].size() > 8) return;
    for (int attempt = 0; attempt < 8; attempt++) begin
      int unsigned n;
      n = dirty_pool[h][$urandom_range(dirty_pool[h].size() - 1)];
      if (home.busy[n] != HOME_IDLE || (home.deferred.exists(n) && home.deferred[n].size() > 0))
        continue;
      if (!(home.dir[n] inside {DIR_E, DIR_O})) continue;
      home.local_ops++;
      write = !dirty_read_only[h].exists(n) && $urandom_range(1);
      home.local_write[n] = write;
      home.send_snoop(n, write);
      break;
    end
  endfunction

  always @(posedge clk) begin
    if (snoop_long_on)
      for (int h = 0; h < NumSockets; h++) if (homes[h].enabled) snoop_long_home_step(h);
  end

  // ===========================================================================
  // Common steps
  // ===========================================================================

  // Wire delay on every plane and direction, set while the bridges are in
  // reset, then the answer load of both homes and both dies.
  task automatic snoop_long_setup();
    if (!$value$plusargs("wire_delay=%d", snoop_long_delay)) snoop_long_delay = SnoopLongDelay;
    snoop_long_sends = 16;
    set_plane_delays(snoop_long_delay, snoop_long_delay);
    if (u_bp_p0_ab.delay_now != snoop_long_delay || u_bp_p1_ba.delay_now != snoop_long_delay)
      problem($sformatf("wire delay %0d not taken by the backplane (%0d)", snoop_long_delay,
                        u_bp_p0_ab.delay_now));
    answer_setup(DirtyOps, DirtyOpen);
  endtask

  // A snoop whose answers cross its retries moves nothing at the dies for up
  // to one snoop life, so the watchdog waits that long on top of its own.
  task automatic snoop_long_start();
    stall_limit = FailoverStall + snoop_long_life();
    $display("snoop_long: wire delay %0d each way, SNP_TIMEOUT %0d, zero-load snoop round trip %0d, snoop life %0d, drain bound %0d, watchdog %0d",
             snoop_long_delay, snoop_long_timeout, snoop_long_round_trip(), snoop_long_life(),
             snoop_long_drain_bound(), stall_limit);
    wait_link(2'b11, LinkBound);
    wait_home_planes();
    answer_start();
    snoop_long_on = 1'b1;
  endtask

  task automatic snoop_long_counters(input int unsigned s, output longint retries,
                                     output longint stale);
    logic [31:0] value;
    retries = 0;
    stale = 0;
    for (int p = 0; p < NumPlanes; p++) begin
      reg_read(s, thc_top_off_counter(p, CntSnpRetries), value);
      retries += value;
      reg_read(s, thc_top_off_counter(p, CntStaleRsp), value);
      stale += value;
    end
  endtask

  // ===========================================================================
  // Retained lines after the drain
  // ===========================================================================

  // With every retained line free, each home snoops more lines of each
  // stream than the peer has snoop entries, and the peer's caches hold every
  // answer for SnoopLongProbeHold cycles. Every snoop that reaches the die
  // holds a snoop entry and a retained line (section 3.7), so a stream whose
  // snoops stop short of its entries at the die has lines still held.
  task automatic snoop_long_probe();
    int unsigned sent [NumSockets][2];
    longint start;
    write_both(thc_top_off_snp_timeout(), 32'(SnoopLongProbeTimeout));
    g_socket[0].u_fabric.snoop_answer_min = SnoopLongProbeHold;
    g_socket[0].u_fabric.snoop_answer_max = SnoopLongProbeHold;
    g_socket[1].u_fabric.snoop_answer_min = SnoopLongProbeHold;
    g_socket[1].u_fabric.snoop_answer_max = SnoopLongProbeHold;
    snoop_long_seen = '{default: 0};
    sent = '{default: 0};
    snoop_long_counting = 1'b1;

    // home h snoops its own lines of each stream
    for (int h = 0; h < NumSockets; h++) begin
      foreach (dirty_pool[h][k]) begin
        int unsigned n;
        int unsigned st;
        n = dirty_pool[h][k];
        st = stream_of(homes[h].lines[n]);
        if (sent[h][st] >= SnoopLongLines + SnoopLongProbeExtra) continue;
        if (homes[h].busy[n] != HOME_IDLE || homes[h].free_snoops.size() == 0) continue;
        if (homes[h].deferred.exists(n) && homes[h].deferred[n].size() > 0) continue;
        homes[h].local_ops++;
        homes[h].local_write[n] = 1'b0;
        homes[h].send_snoop(n, 1'b0);
        sent[h][st]++;
      end
    end

    repeat (SnoopLongProbeHold / 2) @(posedge clk);
    snoop_long_counting = 1'b0;
    for (int h = 0; h < NumSockets; h++) begin
      for (int st = 0; st < 2; st++) begin
        $display("retained-line probe: home %0d sent %0d snoops of stream %0d, %0d at socket %0d's die with every answer held",
                 h, sent[h][st], st, snoop_long_seen[1-h][st], 1 - h);
        if (snoop_long_seen[1-h][st] < SnoopLongLines)
          problem($sformatf("socket %0d took %0d of home %0d's stream-%0d snoops to its die after the drain, %0d snoop entries and retained lines free expected",
                            1 - h, snoop_long_seen[1-h][st], h, st, SnoopLongLines));
      end
    end

    g_socket[0].u_fabric.snoop_answer_min = DirtyAnswerMin;
    g_socket[0].u_fabric.snoop_answer_max = DirtyAnswerMax;
    g_socket[1].u_fabric.snoop_answer_min = DirtyAnswerMin;
    g_socket[1].u_fabric.snoop_answer_max = DirtyAnswerMax;
    start = cycle;
    while (open_total() != 0 && cycle - start < 2 * SnoopLongProbeHold + SnoopLongQueue)
      @(posedge clk);
    if (open_total() != 0) begin
      report_state();
      problem($sformatf("%0d transactions open %0d cycles after the retained-line probe",
                        open_total(), cycle - start));
    end
  endtask

  // ===========================================================================
  // Drain and end checks
  // ===========================================================================

  // Runs whose snoops must time out set need_retries, and those whose answers
  // must cross a retry set need_stale too.
  task automatic snoop_long_finish(input logic [31:0] allowed_errors, input bit need_retries,
                                   input bit need_stale);
    longint start;
    longint bound;
    longint retries;
    longint stale;
    answer_on = 1'b0;
    snoop_long_on = 1'b0;
    traffic(1'b0);
    bound = snoop_long_drain_bound();
    start = cycle;
    while (open_total() != 0 && cycle - start < bound) @(posedge clk);
    $display("snoop_long: load stopped at %0d, %0d open after %0d cycles (bound %0d)", start,
             open_total(), cycle - start, bound);
    dirty_report();
    for (int s = 0; s < NumSockets; s++) begin
      snoop_long_counters(s, retries, stale);
      $display("socket %0d: snoop retries %0d, stale answers %0d, snoops answered by its caches %0d (%0d with data)",
               s, retries, stale, caches[s].snoops, caches[s].snoop_data);
      if (caches[s].snoop_data == 0) problem($sformatf("socket %0d answered no snoop with data", s));
      if (need_retries && retries == 0) problem($sformatf("socket %0d sent no snoop retry", s));
      if (need_stale && stale == 0)
        problem($sformatf("socket %0d dropped no stale answer, so no answer crossed a retry", s));
    end
    if (open_total() != 0) begin
      report_state();
      ref_model.report_flight(10);
      problem($sformatf("%0d transactions open %0d cycles after the load stopped, homes with %0d and %0d snoops open",
                        open_total(), bound, homes[0].open_snoops, homes[1].open_snoops));
    end else begin
      snoop_long_probe();
    end
    answer_close(allowed_errors, "");
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Both homes snoop the dirty copies of the peer's caches while both dies
  // read, upgrade and write back, with SNP_TIMEOUT from +snoop_timeout (the
  // smallest that section 3.5 allows unless given) and the wire delay from
  // +wire_delay. Every answer arrives at least two wire delays after its
  // send, so with a retry window shorter than that every snoop is retried
  // and its first answer is stale.
  task automatic test_snoop_long_wire();
    bit crossing;
    snoop_long_setup();
    if (!$value$plusargs("snoop_timeout=%d", snoop_long_timeout)) snoop_long_timeout = SnpIds / 4 + 3;
    write_both(thc_top_off_snp_timeout(), 32'(snoop_long_timeout));
    answer_limit = snoop_long_timeout;
    snoop_long_start();
    repeat (SnoopLongLoad) @(posedge clk);
    crossing = snoop_long_timeout + SnpIds / 4 + 1 < 2 * snoop_long_delay;
    snoop_long_finish(32'h1 << ERR_SNP_TIMEOUT | 32'h1 << ERR_STALE_EPOCH, crossing, crossing);
  endtask

  // The same load at the reset SNP_TIMEOUT, with both planes dead for
  // longer than SNP_TIMEOUT and less than PEER_LOST_TIME.
  task automatic test_snoop_long_outage();
    logic [31:0] value;
    longint outage;
    longint killed;
    snoop_long_setup();
    reg_read(0, thc_top_off_snp_timeout(), value);
    snoop_long_timeout = value;
    snoop_long_sends = 1;
    answer_limit = snoop_long_timeout;
    snoop_long_start();
    repeat (SnoopLongWarmUp) @(posedge clk);

    reg_read(0, thc_top_off_peer_lost_time(), value);
    outage = longint'(snoop_long_timeout) + SnoopLongOutageMargin;
    if (outage >= longint'(value))
      problem($sformatf("outage of %0d cycles not below PEER_LOST_TIME %0d", outage, value));
    watch = 1'b0;
    killed = cycle;
    kill_plane(0, 1'b0);
    kill_plane(1, 1'b0);
    $display("both planes killed at %0d for %0d cycles, SNP_TIMEOUT %0d, PEER_LOST_TIME %0d", killed,
             outage, snoop_long_timeout, value);
    while (cycle - killed < outage) @(posedge clk);
    revive_plane(0);
    revive_plane(1);
    $display("both planes revived at %0d", cycle);
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    repeat (SnoopLongAfter) @(posedge clk);
    snoop_long_finish(FailoverErrors, 1'b1, 1'b0);
  endtask
