// =============================================================================
// tb_top_flood_cases.svh : target 2 under a writeback flood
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
    if (flood_on && measuring) begin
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
