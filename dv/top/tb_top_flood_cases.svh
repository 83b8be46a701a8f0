// =============================================================================
// tb_top_flood_cases.svh : target 2 under writeback-heavy loads
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam longint      FloodFillBound = 30_000;
  localparam longint      FloodTraffic   = 4_000;
  localparam longint      FloodDelay     = 2_000;
  localparam longint      FloodWindow    = 16_000;
  localparam int unsigned FloodDirty     = 10_000;
  localparam int unsigned FloodOpen      = 1_100;
  localparam int unsigned FloodQueue     = 64;
  localparam int unsigned FloodWbOps     = 2;
  localparam int unsigned FloodReadOps   = 2;
  localparam int unsigned FloodSnoopPct  = 10;

  // Half of a stream's out_trk entries, so that writebacks alone never take
  // all entries from the reads of their stream.
  localparam int unsigned FloodWbOpen    = 128;

  // ===========================================================================
  // Writeback flood driver
  // ===========================================================================

  // Each die writes back held lines at its own rate, apart from its reads. A
  // die keeps at most flood_wb_open writebacks of a stream open, as a cache
  // with that many eviction buffers would.
  bit          flood_on = 1'b0;
  bit          dirty_on;
  int unsigned flood_wb_ops;
  int unsigned flood_read_ops;
  int unsigned flood_wb_open;
  int unsigned flood_unique_pct;
  int unsigned flood_wb_lines [NumSockets][2][$];

  function automatic int unsigned flood_dirty(int unsigned s);
    int unsigned count = 0;
    foreach (caches[s].state[n]) if (caches[s].state[n] inside {ST_E, ST_M, ST_O}) count++;
    return count;
  endfunction

  function automatic bit flood_room(top_cache cache);
    return cache.free_tags.size() > 0 && cache.open_count < cache.max_open &&
           cache.port.tx_queue[ChReq].size() <= cache.queue_cap;
  endfunction

  function automatic void flood_step(int unsigned s);
    top_cache cache;
    int unsigned done;
    cache = caches[s];

    // writebacks that completed give back their eviction buffer
    for (int st = 0; st < 2; st++) begin
      for (int k = flood_wb_lines[s][st].size() - 1; k >= 0; k--) begin
        int unsigned n;
        n = flood_wb_lines[s][st][k];
        if (!cache.busy[n] || cache.pending[n] != FOP_WB) flood_wb_lines[s][st].delete(k);
      end
    end

    // writebacks of held lines, a store first into a clean exclusive copy
    done = 0;
    for (int attempt = 0; attempt < 16 * flood_wb_ops && done < flood_wb_ops; attempt++) begin
      int unsigned n;
      int unsigned st;
      if (!flood_room(cache)) break;
      n  = $urandom_range(cache.lines.size() - 1);
      st = stream_of(cache.lines[n]);
      if (cache.busy[n] || !(cache.state[n] inside {ST_E, ST_M, ST_O})) continue;
      if (flood_wb_lines[s][st].size() >= flood_wb_open) continue;
      if (cache.state[n] == ST_E) cache.store(n);
      cache.issue(n, FOP_WB);
      flood_wb_lines[s][st].push_back(n);
      done++;
    end

    // reads of lines not held
    done = 0;
    for (int attempt = 0; attempt < 16 * flood_read_ops && done < flood_read_ops; attempt++) begin
      int unsigned n;
      if (!flood_room(cache)) break;
      n = $urandom_range(cache.lines.size() - 1);
      if (cache.busy[n] || cache.state[n] != ST_I) continue;
      cache.issue(n, ($urandom_range(99) < flood_unique_pct) ? FOP_RD_UNIQUE : FOP_RD_SHARED);
      done++;
    end
  endfunction

  always @(posedge clk) begin
    if (flood_on) begin
      for (int s = 0; s < NumSockets; s++) flood_step(s);
    end
  end

  // die request channel in the window: cycles without a credit while
  // requests wait at the die, and the requests waiting
  longint unsigned flood_req_stalled [NumSockets];
  longint unsigned flood_req_waiting [NumSockets];

  always @(posedge clk) begin
    if ((flood_on || dirty_on) && measuring) begin
      for (int s = 0; s < NumSockets; s++) begin
        if (ports[s].tx_credits[ChReq] == 0 && ports[s].tx_queue[ChReq].size() > 0)
          flood_req_stalled[s]++;
        flood_req_waiting[s] += ports[s].tx_queue[ChReq].size();
      end
    end
  end

  function automatic longint unsigned flood_reads(int unsigned s);
    return caches[s].done[0] + caches[s].done[1];
  endfunction

  // ===========================================================================
  // Target 2 under the flood
  // ===========================================================================

  // Both planes up, each die first reads lines to own. Then every die offers
  // writebacks of them at up to two a cycle, more than one plane's data
  // slots or the peer's write-data buffers carry, while it keeps reading
  // other lines, and plane dead receives random words in both directions.
  // The survivor's data slots are counted in each direction from 2,000
  // cycles after the handoff.
  task automatic test_t2_wb_flood(input int unsigned dead);
    longint killed;
    longint detected;
    longint handoff;
    longint start;
    int unsigned target;
    int unsigned snoop_pct;
    longint unsigned reads_before [NumSockets];
    longint unsigned wbs_before   [NumSockets];

    if (!$value$plusargs("flood_read_ops=%d", flood_read_ops)) flood_read_ops = FloodReadOps;
    if (!$value$plusargs("flood_wb_open=%d", flood_wb_open)) flood_wb_open = FloodWbOpen;
    if (!$value$plusargs("flood_dirty=%d", target)) target = FloodDirty;
    if (!$value$plusargs("flood_snoop_pct=%d", snoop_pct)) snoop_pct = FloodSnoopPct;
    reset_full_traffic();

    // the cache models issue nothing of their own
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].issue_pct = 0;
      caches[s].max_open = FloodOpen;
      caches[s].queue_cap = FloodQueue;
      homes[s].snoop_pct = 0;
    end
    wait_link(2'b11, LinkBound);
    repeat (Settle) @(posedge clk);
    watch = 1'b1;
    traffic(1'b1);

    // lines for the flood, read to own; a store dirties each before its WB
    flood_unique_pct = 100;
    flood_wb_ops = 0;
    flood_on = 1'b1;
    start = cycle;
    while ((flood_dirty(0) < target || flood_dirty(1) < target) && cycle - start < FloodFillBound)
      repeat (100) @(posedge clk);
    $display("dirty or exclusive lines held after %0d cycles of reads: socket 0 %0d, socket 1 %0d",
             cycle - start, flood_dirty(0), flood_dirty(1));
    if (flood_dirty(0) < target || flood_dirty(1) < target)
      problem($sformatf("fewer than %0d lines held before the flood", target));

    // the flood, with home snoops
    if (!$value$plusargs("flood_wb_ops=%d", flood_wb_ops)) flood_wb_ops = FloodWbOps;
    if (!$value$plusargs("flood_unique_pct=%d", flood_unique_pct)) flood_unique_pct = 50;
    for (int s = 0; s < NumSockets; s++) homes[s].snoop_pct = snoop_pct;
    $display("flood: up to %0d writebacks and %0d reads a cycle per die, %0d writebacks open per stream",
             flood_wb_ops, flood_read_ops, flood_wb_open);
    repeat (FloodTraffic) @(posedge clk);

    failover_arm(dead);
    killed = cycle;
    kill_plane(dead, 1'b0);
    $display("plane %0d killed at %0d, both directions", dead, killed);
    detect_down(dead, detected);
    judge_resume(killed, detected);
    handoff = cycle;
    if (failover_resume_at[0] >= 0 && failover_resume_at[1] >= 0)
      handoff = (failover_resume_at[0] > failover_resume_at[1]) ? failover_resume_at[0] :
                                                                   failover_resume_at[1];
    while (cycle < handoff + FloodDelay) @(posedge clk);
    $display("handoff at %0d, window from %0d", handoff, cycle);

    for (int s = 0; s < NumSockets; s++) begin
      reads_before[s] = flood_reads(s);
      wbs_before[s] = caches[s].done[3];
      flood_req_stalled[s] = 0;
      flood_req_waiting[s] = 0;
    end
    measure_plane(1 - dead, FloodWindow, FailoverPct, "survivor under a writeback flood");
    for (int s = 0; s < NumSockets; s++) begin
      $display("socket %0d in the window: reads completed %0d, writebacks completed %0d, dirty or exclusive lines left %0d",
               s, flood_reads(s) - reads_before[s], caches[s].done[3] - wbs_before[s],
               flood_dirty(s));
      $display("socket %0d die request channel in the window: no credit with requests waiting in %0d cycles, mean %0d requests waiting",
               s, flood_req_stalled[s], flood_req_waiting[s] / FloodWindow);
    end
    print_occupancy();
    flood_on = 1'b0;
    close_failover(FailoverErrors);
  endtask

  // ===========================================================================
  // Dirty-line driver
  // ===========================================================================

  localparam int unsigned DirtyLines     = 768;
  localparam int unsigned DirtyReadOnly  = 16;
  localparam int unsigned DirtyOps       = 6;
  localparam int unsigned DirtyOpen      = 1_100;
  localparam int unsigned DirtyOneOps    = 10;
  localparam int unsigned DirtyOneOpen   = 2_000;
  localparam int unsigned DirtyAccessPct = 15;
  localparam int unsigned DirtyAnswerMin = 1;
  localparam int unsigned DirtyAnswerMax = 4;

  // Each home has DirtyLines lines a stream that are read and written, and
  // DirtyReadOnly a stream that nobody writes. The cache of the peer acts on
  // a line by its state, so lines made dirty by stores are written back.
  // Every operation picks one line, so a load or store is an operation, and
  // every cache answer (snoop answer, COMP_ACK, WB_DATA) waits 1 to 4 cycles.
  // Plusargs change that: +dirty_tries=N picks up to N lines an operation
  // until one sends a request, +dirty_answers=snoop delays snoop answers
  // only, +dirty_any_home picks over the lines of both homes (an own-homed
  // pick sends nothing), and +dirty_grant_e and +dirty_keep_owned set those
  // shares in percent.
  int unsigned dirty_ops;
  int unsigned dirty_tries;
  bit          dirty_any_home;
  int unsigned dirty_pool      [NumSockets][$];
  bit          dirty_read_only [NumSockets][int unsigned];
  bit          dirty_written   [NumSockets][];

  // counts per cache socket
  longint unsigned dirty_reads        [NumSockets];
  longint unsigned dirty_reads_ro     [NumSockets];
  longint unsigned dirty_upgrades     [NumSockets];
  longint unsigned dirty_drops        [NumSockets];
  longint unsigned dirty_stores_e     [NumSockets];
  longint unsigned dirty_stores_m     [NumSockets];
  longint unsigned dirty_wbs          [NumSockets];
  longint unsigned dirty_wbs_written  [NumSockets];
  longint unsigned dirty_home_access  [NumSockets];

  // pools by home, the same line indices as the peer cache uses
  function automatic void dirty_make_pools();
    for (int h = 0; h < NumSockets; h++) begin
      int unsigned written [2];
      int unsigned read_only [2];
      written = '{0, 0};
      read_only = '{0, 0};
      dirty_pool[h].delete();
      dirty_read_only[h].delete();
      for (int unsigned n = 0; n < LineCount; n++) begin
        int unsigned st;
        st = stream_of(line_address(h, n));
        if (written[st] < DirtyLines) begin
          written[st]++;
          dirty_pool[h].push_back(n);
        end else if (read_only[st] < DirtyReadOnly) begin
          read_only[st]++;
          dirty_pool[h].push_back(n);
          dirty_read_only[h][n] = 1'b1;
        end
        if (dirty_pool[h].size() == 2 * (DirtyLines + DirtyReadOnly)) break;
      end
      if (dirty_pool[h].size() != 2 * (DirtyLines + DirtyReadOnly))
        problem($sformatf("home %0d: %0d lines for the dirty-line load", h, dirty_pool[h].size()));
    end
  endfunction

  function automatic void dirty_clear_counts();
    for (int s = 0; s < NumSockets; s++) begin
      dirty_reads[s] = 0;
      dirty_reads_ro[s] = 0;
      dirty_upgrades[s] = 0;
      dirty_drops[s] = 0;
      dirty_stores_e[s] = 0;
      dirty_stores_m[s] = 0;
      dirty_wbs[s] = 0;
      dirty_wbs_written[s] = 0;
      dirty_home_access[s] = 0;
      dirty_written[s] = new[LineCount];
    end
  endfunction

  // A held snoop answer has left the line's state already, so the line is
  // left alone until the answer is on its way.
  function automatic bit dirty_answer_held(top_cache cache, line_addr_t addr);
    foreach (cache.delayed[k]) if (cache.delayed[k].msg.hdr.addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  // one operation of the cache of socket s on line n; 1 if a request went out
  function automatic bit dirty_touch(int unsigned s, int unsigned n);
    top_cache cache;
    bit read_only;
    cache = caches[s];
    read_only = dirty_read_only[1-s].exists(n);
    if (cache.busy[n] || dirty_answer_held(cache, cache.lines[n])) return 1'b0;
    if (cache.state[n] != ST_I)
      ref_model.check_value($sformatf("cache %0d load", s), cache.lines[n], cache.data[n]);

    case (cache.state[n])
      ST_I: begin
        dirty_written[s][n] = 1'b0;
        dirty_reads[s]++;
        if (read_only) dirty_reads_ro[s]++;
        cache.issue(n, (read_only || $urandom_range(1)) ? FOP_RD_SHARED : FOP_RD_UNIQUE);
        return 1'b1;
      end
      ST_S: begin
        if (!read_only && $urandom_range(1)) begin
          dirty_upgrades[s]++;
          cache.issue(n, FOP_UPGRADE);
          return 1'b1;
        end
        if (!read_only || $urandom_range(1)) begin
          dirty_drops[s]++;
          cache.set_state(n, ST_I);
        end
      end
      ST_E: begin
        if (!read_only && $urandom_range(1)) begin
          dirty_stores_e[s]++;
          dirty_written[s][n] = 1'b1;
          cache.store(n);
        end
      end
      ST_M: begin
        if ($urandom_range(1)) begin
          dirty_stores_m[s]++;
          dirty_written[s][n] = 1'b1;
          cache.store(n);
        end else begin
          dirty_wbs[s]++;
          if (dirty_written[s][n]) dirty_wbs_written[s]++;
          cache.issue(n, FOP_WB);
          return 1'b1;
        end
      end
      ST_O: begin
        if ($urandom_range(1)) begin
          dirty_upgrades[s]++;
          cache.issue(n, FOP_UPGRADE);
        end else begin
          dirty_wbs[s]++;
          if (dirty_written[s][n]) dirty_wbs_written[s]++;
          cache.issue(n, FOP_WB);
        end
        return 1'b1;
      end
      default: ;
    endcase
    return 1'b0;
  endfunction

  // an access of the home's own agents, a snoop if the peer holds the line
  function automatic void dirty_home_step(int unsigned h);
    top_home home;
    home = homes[h];
    if ($urandom_range(99) >= DirtyAccessPct) return;
    if (home.open_snoops >= home.max_snoops || home.free_snoops.size() == 0) return;
    if (home.port.tx_queue[ChSnp].size() > 8) return;
    for (int attempt = 0; attempt < 8; attempt++) begin
      int unsigned n;
      n = dirty_pool[h][$urandom_range(dirty_pool[h].size() - 1)];
      if (home.busy[n] != HOME_IDLE || (home.deferred.exists(n) && home.deferred[n].size() > 0))
        continue;
      dirty_home_access[h]++;
      if (dirty_read_only[h].exists(n)) begin
        home.local_ops++;
        home.local_write[n] = 1'b0;
        if (home.dir[n] inside {DIR_I, DIR_S}) home.finish_local(n);
        else home.send_snoop(n, 1'b0);
      end else begin
        home.local_op(n);
      end
      break;
    end
  endfunction

  function automatic void dirty_step(int unsigned s);
    top_cache cache;
    cache = caches[s];
    for (int op = 0; op < dirty_ops; op++) begin
      if (!flood_room(cache)) break;
      for (int attempt = 0; attempt < dirty_tries; attempt++) begin
        int unsigned pick;
        pick = $urandom_range((dirty_any_home ? 2 : 1) * dirty_pool[1-s].size() - 1);
        if (pick >= dirty_pool[1-s].size()) continue;
        if (dirty_touch(s, dirty_pool[1-s][pick])) break;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (dirty_on) begin
      for (int s = 0; s < NumSockets; s++) begin
        if (caches[s].enabled) dirty_step(s);
        if (homes[s].enabled) dirty_home_step(s);
      end
    end
  end

  // Writebacks of each socket and stream, sampled every DirtySample cycles
  // of the window: granted and not complete, sent to the bridge and not
  // granted (out_trk allocation or grant queue), and still in the die queue.
  localparam int unsigned DirtySample = 16;
  longint unsigned dirty_samples;
  longint unsigned dirty_wb_granted [NumSockets][2];
  longint unsigned dirty_wb_bridge  [NumSockets][2];
  longint unsigned dirty_wb_die     [NumSockets][2];

  function automatic void dirty_census();
    dirty_samples++;
    for (int s = 0; s < NumSockets; s++) begin
      int unsigned waiting [2];
      int unsigned queued  [2];
      waiting = '{0, 0};
      queued = '{0, 0};
      foreach (dirty_pool[1-s][k]) begin
        int unsigned n;
        n = dirty_pool[1-s][k];
        if (caches[s].wb_phase[n] == WB_WAIT_COMP) dirty_wb_granted[s][stream_of(caches[s].lines[n])]++;
        else if (caches[s].wb_phase[n] == WB_WAIT_GRANT) waiting[stream_of(caches[s].lines[n])]++;
      end
      foreach (ports[s].tx_queue[ChReq][k])
        if (ports[s].tx_queue[ChReq][k].msg.hdr.op == FOP_WB)
          queued[stream_of(ports[s].tx_queue[ChReq][k].msg.hdr.addr)]++;
      for (int st = 0; st < 2; st++) begin
        dirty_wb_die[s][st] += queued[st];
        dirty_wb_bridge[s][st] += waiting[st] - queued[st];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (dirty_on && measuring && cycle % DirtySample == 0) dirty_census();
  end

  function automatic longint unsigned requests_taken(int unsigned s, int unsigned stream);
    return (s == 0) ? g_socket[0].u_fabric.requests_taken[stream] :
                      g_socket[1].u_fabric.requests_taken[stream];
  endfunction

  function automatic longint unsigned dirty_completed(int unsigned s);
    return caches[s].done[0] + caches[s].done[1] + caches[s].done[2] + caches[s].done[3];
  endfunction

  // ===========================================================================
  // Target 2 with dirty-line writebacks
  // ===========================================================================

  // The models issue nothing of their own, and the dies return every b2d
  // credit at once.
  task automatic dirty_setup(input int unsigned ops, input int unsigned open);
    string answers;
    reset_full_traffic();
    if (!$value$plusargs("ops=%d", dirty_ops)) dirty_ops = ops;
    if (!$value$plusargs("dirty_tries=%d", dirty_tries)) dirty_tries = 1;
    dirty_any_home = $test$plusargs("dirty_any_home");
    if (!$value$plusargs("dirty_answers=%s", answers)) answers = "all";
    void'($value$plusargs("open=%d", open));
    for (int s = 0; s < NumSockets; s++) begin
      void'($value$plusargs("dirty_grant_e=%d", homes[s].grant_e_pct));
      void'($value$plusargs("dirty_keep_owned=%d", caches[s].keep_owned_pct));
      caches[s].issue_pct = 0;
      caches[s].max_open = open;
      caches[s].queue_cap = open;
      homes[s].snoop_pct = 0;
      for (int c = 0; c < NumChannels; c++) ports[s].hold_pct[c] = 0;
    end
    g_socket[0].u_fabric.snoop_answer_min = DirtyAnswerMin;
    g_socket[0].u_fabric.snoop_answer_max = DirtyAnswerMax;
    g_socket[1].u_fabric.snoop_answer_min = DirtyAnswerMin;
    g_socket[1].u_fabric.snoop_answer_max = DirtyAnswerMax;
    if (answers == "all") begin
      for (int s = 0; s < NumSockets; s++) begin
        caches[s].ack_hold_min = DirtyAnswerMin;
        caches[s].ack_hold_max = DirtyAnswerMax;
      end
      g_socket[0].u_fabric.grant_answer_min = DirtyAnswerMin;
      g_socket[0].u_fabric.grant_answer_max = DirtyAnswerMax;
      g_socket[1].u_fabric.grant_answer_min = DirtyAnswerMin;
      g_socket[1].u_fabric.grant_answer_max = DirtyAnswerMax;
    end
    dirty_make_pools();
    dirty_clear_counts();
    $display("dirty-line load: up to %0d operations a cycle per die, %0d open, %0d lines a stream and %0d read-only per home",
             dirty_ops, open, DirtyLines, DirtyReadOnly);
    $display("dirty-line load: up to %0d lines picked an operation%s, cache answer delay on %s answers, RD_SHARED granted E %0d%%, M kept as O on SNP_SHARED %0d%%",
             dirty_tries, dirty_any_home ? " over the lines of both homes" : "", answers,
             homes[0].grant_e_pct, caches[0].keep_owned_pct);
  endtask

  // data slots of one plane over the window, each direction against 85%
  task automatic dirty_measure(input int unsigned plane, input string what, output string shortfall);
    longint unsigned completed_before [NumSockets];
    longint unsigned reads_before     [NumSockets];
    longint unsigned wbs_before       [NumSockets];
    longint unsigned taken_before     [NumSockets][2];
    for (int s = 0; s < NumSockets; s++) begin
      completed_before[s] = dirty_completed(s);
      reads_before[s] = flood_reads(s);
      wbs_before[s] = caches[s].done[3];
      taken_before[s] = '{requests_taken(s, 0), requests_taken(s, 1)};
      flood_req_stalled[s] = 0;
      flood_req_waiting[s] = 0;
      dirty_wb_granted[s] = '{0, 0};
      dirty_wb_bridge[s] = '{0, 0};
      dirty_wb_die[s] = '{0, 0};
    end
    dirty_samples = 0;
    measure_plane(plane, WbHeavyWindow, 0, what);
    for (int s = 0; s < NumSockets; s++) begin
      $display("socket %0d in the window: transactions completed %0d, reads %0d, writebacks %0d",
               s, dirty_completed(s) - completed_before[s], flood_reads(s) - reads_before[s],
               caches[s].done[3] - wbs_before[s]);
      $display("socket %0d die request channel in the window: no credit with requests waiting in %0d cycles, mean %0d requests waiting",
               s, flood_req_stalled[s], flood_req_waiting[s] / WbHeavyWindow);
      $display("socket %0d die requests taken by the bridge in the window: stream 0 %0d, stream 1 %0d",
               s, requests_taken(s, 0) - taken_before[s][0], requests_taken(s, 1) - taken_before[s][1]);
      if (dirty_samples != 0) begin
        for (int st = 0; st < 2; st++) begin
          $display("socket %0d stream %0d writebacks in the window: mean %0d granted and open, %0d at the bridge without a grant, %0d in the die queue",
                   s, st, dirty_wb_granted[s][st] / dirty_samples, dirty_wb_bridge[s][st] / dirty_samples,
                   dirty_wb_die[s][st] / dirty_samples);
        end
      end
      if (probe_training[s][plane] != 0) problem($sformatf("%s: plane %0d retrained in the window",
                                                           what, plane));
    end

    shortfall = "";
    for (int s = 0; s < NumSockets; s++) begin
      if (busy_permille(s, plane) < FailoverPct * 10) begin
        shortfall = {shortfall, shortfall == "" ? "" : " and ",
                     $sformatf("%0d.%0d%% socket %0d to %0d", busy_permille(s, plane) / 10,
                               busy_permille(s, plane) % 10, s, 1 - s)};
      end
    end
    if (shortfall != "")
      shortfall = $sformatf("%s data slots %s, under %0d%%", what, shortfall, FailoverPct);
  endtask

  // Counts up to the end of the window. The load must have written back
  // lines that stores made dirty, or the run says nothing about them.
  function automatic void dirty_report();
    for (int s = 0; s < NumSockets; s++) begin
      $display("socket %0d dirty-line load: reads sent %0d (%0d to read-only lines), upgrades %0d, drops %0d, stores E to M %0d, stores to M %0d",
               s, dirty_reads[s], dirty_reads_ro[s], dirty_upgrades[s], dirty_drops[s],
               dirty_stores_e[s], dirty_stores_m[s]);
      $display("socket %0d dirty-line load: writebacks sent %0d (%0d of lines stored to), completed %0d, taken with data by home %0d %0d, found stale %0d; home accesses %0d",
               s, dirty_wbs[s], dirty_wbs_written[s], caches[s].done[3], 1 - s,
               homes[1-s].live_wbs, homes[1-s].stale_wbs, dirty_home_access[s]);
      if (dirty_reads_ro[s] == 0) problem($sformatf("socket %0d read no read-only line", s));
      if (dirty_stores_e[s] == 0) problem($sformatf("socket %0d made no line dirty by a store", s));
      if (dirty_wbs_written[s] == 0)
        problem($sformatf("socket %0d wrote back no line made dirty by a store", s));
      if (dirty_wbs_written[s] != dirty_wbs[s])
        problem($sformatf("socket %0d wrote back %0d lines not stored to", s,
                          dirty_wbs[s] - dirty_wbs_written[s]));
      if (caches[s].done[3] == 0 || homes[1-s].live_wbs == 0)
        problem($sformatf("socket %0d completed no writeback with data", s));
      if (homes[s].snoops_sent == 0) problem($sformatf("home %0d sent no snoop", s));
    end
  endfunction

  // Both planes settle, the load runs for 4,000 cycles, plane dead receives
  // random words in both directions, and the survivor's data slots are
  // counted from 2,000 cycles after the handoff.
  task automatic test_t2_wb_dirty(input int unsigned dead);
    longint killed;
    longint detected;
    longint handoff;
    string  shortfall;
    dirty_setup(DirtyOps, DirtyOpen);
    wait_link(2'b11, LinkBound);
    repeat (Settle) @(posedge clk);
    watch = 1'b1;
    traffic(1'b1);
    dirty_on = 1'b1;
    repeat (WbHeavyTraffic) @(posedge clk);

    failover_arm(dead);
    killed = cycle;
    kill_plane(dead, 1'b0);
    $display("plane %0d killed at %0d, both directions", dead, killed);
    detect_down(dead, detected);
    judge_resume(killed, detected);
    handoff = cycle;
    if (failover_resume_at[0] >= 0 && failover_resume_at[1] >= 0)
      handoff = (failover_resume_at[0] > failover_resume_at[1]) ? failover_resume_at[0] :
                                                                   failover_resume_at[1];
    while (cycle < handoff + WbHeavyDelay) @(posedge clk);
    $display("handoff at %0d, window from %0d", handoff, cycle);
    dirty_measure(1 - dead, "survivor", shortfall);
    print_occupancy();
    dirty_on = 1'b0;
    dirty_report();
    close_failover(FailoverErrors, shortfall);
  endtask

  // the same load on plane 0 alone, CTRL.PLANE_EN = 1 from the start
  task automatic test_wb_dirty_one_plane();
    string shortfall;
    dirty_setup(DirtyOneOps, DirtyOneOpen);
    set_planes(2'b01);
    wait_link(2'b01, LinkBound);
    repeat (Settle) @(posedge clk);
    watch = 1'b1;
    traffic(1'b1);
    dirty_on = 1'b1;
    repeat (WbHeavyTraffic + WbHeavyDelay) @(posedge clk);
    dirty_measure(0, "one plane", shortfall);
    print_occupancy();
    dirty_on = 1'b0;
    dirty_report();
    close_failover('0, shortfall);
  endtask
