// =============================================================================
// tb_top_answer_cases.svh : snoop answers under request-answer load
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned AnswerAccessPct = 15;
  localparam int unsigned AnswerBlindPct  = 20;
  localparam longint      AnswerTraffic   = 4_000;
  localparam longint      AnswerDelay     = 2_000;
  localparam longint      AnswerWindow    = 16_000;
  localparam longint      AnswerWarmUp    = 6_000;
  localparam longint      AnswerMapBound  = 20_000;

  // directed case
  localparam int unsigned BehindSnoopTimeout = 2_048;
  localparam int unsigned BehindLines        = 2_048;
  localparam int unsigned BehindReadLines    = 8_192;
  localparam int unsigned BehindHeld         = 1_500;
  localparam int unsigned BehindReadOps      = 2;
  localparam int unsigned BehindOwnOps       = 2;
  localparam int unsigned BehindSnoopPct     = 10;
  localparam int unsigned BehindOpen         = 2_000;
  localparam longint      BehindFillBound    = 40_000;
  localparam longint      BehindWarmUp       = 4_000;
  localparam longint      BehindSettle       = 6_000;

  // ===========================================================================
  // Snoop answer waits at the die ports
  // ===========================================================================

  // A snoop answer is timed from the cycle the answering die puts it on its
  // d2b port to the cycle the home's bridge puts it on the home's b2d port.
  // A home keeps one snoop open a line, so the line names the answer. Index
  // [s][k] is the answering socket s and the kind k (0 SNP_RSP, 1 SNP_DATA).
  bit              answer_watch = 1'b0;
  int unsigned     answer_limit;
  longint          answer_at      [NumSockets][2][line_addr_t];
  longint          snoop_at       [NumSockets][line_addr_t];
  longint unsigned answer_count   [NumSockets][2];
  longint unsigned answer_sum     [NumSockets][2];
  longint          answer_max     [NumSockets][2];
  longint          answer_max_in  [NumSockets][2];
  longint          answer_max_at  [NumSockets][2];
  longint unsigned answer_over    [NumSockets][2];
  longint          round_trip_max [NumSockets];
  longint unsigned answer_retries [NumSockets];

  function automatic void answer_clear();
    for (int s = 0; s < NumSockets; s++) begin
      for (int k = 0; k < 2; k++) begin
        answer_at[s][k].delete();
        answer_count[s][k] = 0;
        answer_sum[s][k] = 0;
        answer_max[s][k] = 0;
        answer_max_in[s][k] = 0;
        answer_max_at[s][k] = -1;
        answer_over[s][k] = 0;
      end
      snoop_at[s].delete();
      round_trip_max[s] = 0;
      answer_retries[s] = 0;
    end
  endfunction

  function automatic void answer_leave(int unsigned s, int unsigned k, line_addr_t addr);
    if (!answer_at[s][k].exists(addr)) answer_at[s][k][addr] = cycle;
  endfunction

  function automatic void answer_arrive(int unsigned h, int unsigned k, line_addr_t addr);
    int unsigned s;
    longint wait_cycles;
    s = 1 - h;
    if (snoop_at[h].exists(addr)) begin
      if (cycle - snoop_at[h][addr] > round_trip_max[h]) round_trip_max[h] = cycle - snoop_at[h][addr];
      snoop_at[h].delete(addr);
    end
    if (!answer_at[s][k].exists(addr)) return;
    wait_cycles = cycle - answer_at[s][k][addr];
    answer_at[s][k].delete(addr);
    answer_count[s][k]++;
    answer_sum[s][k] += wait_cycles;
    if (wait_cycles > answer_max[s][k]) begin
      answer_max[s][k] = wait_cycles;
      answer_max_at[s][k] = cycle;
    end
    if (measuring && wait_cycles > answer_max_in[s][k]) answer_max_in[s][k] = wait_cycles;
    if (answer_limit != 0 && wait_cycles > answer_limit) answer_over[s][k]++;
  endfunction

  always @(posedge clk) begin
    if (answer_watch) begin
      for (int s = 0; s < NumSockets; s++) begin
        for (int l = 0; l < SnpLanes; l++) begin
          if (d2b_snp_valid[s][l]) begin
            if (snoop_at[s].exists(d2b_snp[s][l].addr)) answer_retries[s]++;
            else snoop_at[s][d2b_snp[s][l].addr] = cycle;
          end
        end
        for (int l = 0; l < RspLanes; l++) begin
          if (d2b_rsp_valid[s][l] && d2b_rsp[s][l].op == FOP_SNP_RSP)
            answer_leave(s, 0, d2b_rsp[s][l].addr);
          if (b2d_rsp_valid[s][l] && b2d_rsp[s][l].op == FOP_SNP_RSP)
            answer_arrive(s, 0, b2d_rsp[s][l].addr);
        end
        for (int l = 0; l < DatLanes; l++) begin
          if (d2b_dat_valid[s][l] && d2b_dat[s][l].hdr.op == FOP_SNP_DATA)
            answer_leave(s, 1, d2b_dat[s][l].hdr.addr);
          if (b2d_dat_valid[s][l] && b2d_dat[s][l].hdr.op == FOP_SNP_DATA)
            answer_arrive(s, 1, b2d_dat[s][l].hdr.addr);
        end
      end
    end
  end

  function automatic void answer_print();
    for (int s = 0; s < NumSockets; s++) begin
      for (int k = 0; k < 2; k++) begin
        $display("socket %0d %s answers, die port to home %0d's die port: %0d timed, mean %0d, longest %0d (arrived at %0d), longest in the window %0d, %0d over %0d cycles, %0d not arrived",
                 s, k ? "SNP_DATA" : "SNP_RSP", 1 - s, answer_count[s][k],
                 (answer_count[s][k] == 0) ? 0 : answer_sum[s][k] / answer_count[s][k],
                 answer_max[s][k], answer_max_at[s][k], answer_max_in[s][k], answer_over[s][k],
                 answer_limit, answer_at[s][k].size());
      end
      $display("home %0d snoops: longest from its d2b port to the answer at its b2d port %0d, %0d snoops of an open line seen again",
               s, round_trip_max[s], answer_retries[s]);
    end
  endfunction

  // ===========================================================================
  // Load of the target-2 cases
  // ===========================================================================

  // Each die picks random lines of the peer's home and acts on each by its
  // cache state, with one open operation a line:
  //   I  RD_SHARED or RD_UNIQUE, half each (RD_SHARED on a read-only line)
  //   S  UPGRADE 50%, clean drop 30%
  //   E  store 50%, which makes the line M
  //   M  store 50%, else WB
  //   O  UPGRADE or WB, half each
  // E lines are never dropped, because the home model keeps E and M as one
  // directory state and would wait for a writeback after the snoop.
  bit answer_on = 1'b0;

  function automatic void answer_touch(int unsigned s, int unsigned n);
    top_cache cache;
    bit read_only;
    int unsigned roll;
    cache = caches[s];
    read_only = dirty_read_only[1-s].exists(n);
    if (cache.busy[n] || dirty_answer_held(cache, cache.lines[n])) return;
    if (cache.state[n] != ST_I)
      ref_model.check_value($sformatf("cache %0d load", s), cache.lines[n], cache.data[n]);
    roll = $urandom_range(99);

    case (cache.state[n])
      ST_I: begin
        dirty_written[s][n] = 1'b0;
        dirty_reads[s]++;
        if (read_only) dirty_reads_ro[s]++;
        cache.issue(n, (read_only || roll < 50) ? FOP_RD_SHARED : FOP_RD_UNIQUE);
      end
      ST_S: begin
        if (!read_only && roll < 50) begin
          dirty_upgrades[s]++;
          cache.issue(n, FOP_UPGRADE);
        end else if (roll >= 50 && roll < 80) begin
          dirty_drops[s]++;
          cache.set_state(n, ST_I);
        end
      end
      ST_E: begin
        if (!read_only && roll < 50) begin
          dirty_stores_e[s]++;
          dirty_written[s][n] = 1'b1;
          cache.store(n);
        end
      end
      ST_M: begin
        if (roll < 50) begin
          dirty_stores_m[s]++;
          dirty_written[s][n] = 1'b1;
          cache.store(n);
        end else begin
          dirty_wbs[s]++;
          if (dirty_written[s][n]) dirty_wbs_written[s]++;
          cache.issue(n, FOP_WB);
        end
      end
      ST_O: begin
        if (roll < 50) begin
          dirty_upgrades[s]++;
          cache.issue(n, FOP_UPGRADE);
        end else begin
          dirty_wbs[s]++;
          if (dirty_written[s][n]) dirty_wbs_written[s]++;
          cache.issue(n, FOP_WB);
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void answer_cache_step(int unsigned s);
    for (int op = 0; op < dirty_ops; op++) begin
      if (!flood_room(caches[s])) break;
      answer_touch(s, dirty_pool[1-s][$urandom_range(dirty_pool[1-s].size() - 1)]);
    end
  endfunction

  // A local access snoops the peer when the directory shows the peer
  // holding the line, and one time in five when it does not. Such a blind
  // snoop is left out while the peer's writeback of the line is open,
  // because the home model would take the SNP_DATA of that writeback's old
  // line as the current value.
  function automatic void answer_home_step(int unsigned h);
    top_home home;
    int unsigned n;
    bit write;
    home = homes[h];
    if ($urandom_range(99) >= AnswerAccessPct) return;
    if (home.open_snoops >= home.max_snoops || home.free_snoops.size() == 0) return;
    if (home.port.tx_queue[ChSnp].size() > 8) return;
    for (int attempt = 0; attempt < 8; attempt++) begin
      n = dirty_pool[h][$urandom_range(dirty_pool[h].size() - 1)];
      if (home.busy[n] != HOME_IDLE || (home.deferred.exists(n) && home.deferred[n].size() > 0))
        continue;
      dirty_home_access[h]++;
      home.local_ops++;
      write = !dirty_read_only[h].exists(n) && $urandom_range(99) < home.write_pct;
      home.local_write[n] = write;
      if (home.dir[n] != DIR_I ||
          ($urandom_range(99) < AnswerBlindPct && caches[1-h].wb_phase[n] == WB_NONE))
        home.send_snoop(n, write);
      else home.finish_local(n);
      break;
    end
  endfunction

  always @(posedge clk) begin
    if (answer_on) begin
      for (int s = 0; s < NumSockets; s++) begin
        if (caches[s].enabled) answer_cache_step(s);
        if (homes[s].enabled) answer_home_step(s);
      end
      if (measuring) begin
        if (cycle % DirtySample == 0) dirty_census();
        for (int s = 0; s < NumSockets; s++) begin
          if (ports[s].tx_credits[ChReq] == 0 && ports[s].tx_queue[ChReq].size() > 0)
            flood_req_stalled[s]++;
          flood_req_waiting[s] += ports[s].tx_queue[ChReq].size();
        end
      end
    end
  end

  // The dirty-line setup, with the homes serving each line's queue in turn
  // and b2d credits returned 0 to 1 cycles after their message.
  task automatic answer_setup(input int unsigned ops, input int unsigned open);
    dirty_setup(ops, open);
    for (int s = 0; s < NumSockets; s++) begin
      homes[s].head_wait = 1'b1;
      ports[s].credit_lag_max = 1;
    end
    answer_clear();
    answer_limit = 0;
    $display("answer load: home serves a line %0d cycles after its request reaches the head, local accesses at %0d%% a cycle, snooping lines the peer does not hold %0d%% of the time",
             homes[0].latency, AnswerAccessPct, AnswerBlindPct);
  endtask

  task automatic answer_start();
    watch = 1'b1;
    traffic(1'b1);
    answer_watch = 1'b1;
    answer_on = 1'b1;
  endtask

  // both sockets show each stream on its own plane
  task automatic wait_home_planes();
    logic [31:0] status [NumSockets];
    longint start;
    start = cycle;
    forever begin
      read_status(0, status[0]);
      read_status(1, status[1]);
      if (field(status[0], thc_top_status_stream_plane_mask(), thc_top_status_stream_plane_shift()) == 2 &&
          field(status[1], thc_top_status_stream_plane_mask(), thc_top_status_stream_plane_shift()) == 2)
        break;
      if (cycle - start > AnswerMapBound) begin
        problem($sformatf("streams not on their own planes after %0d cycles", AnswerMapBound));
        break;
      end
      repeat (100) @(posedge clk);
    end
    $display("both streams on their own planes at %0d", cycle);
  endtask

  // ===========================================================================
  // Target 2 under the answer load
  // ===========================================================================

  // Traffic starts once both planes are up and each stream is on its own
  // plane. Plane dead receives noise 4,000 cycles later, and the survivor's
  // data slots are counted in each direction from 2,000 cycles after the
  // handoff.
  task automatic test_t2_answer(input int unsigned dead);
    longint killed;
    longint detected;
    longint handoff;
    string  shortfall;
    answer_setup(DirtyOps, DirtyOpen);
    wait_link(2'b11, LinkBound);
    wait_home_planes();
    answer_start();
    repeat (AnswerTraffic) @(posedge clk);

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
    while (cycle < handoff + AnswerDelay) @(posedge clk);
    $display("handoff at %0d, window from %0d", handoff, cycle);
    dirty_measure(1 - dead, "survivor under the answer load", shortfall);
    print_occupancy();
    answer_on = 1'b0;
    dirty_report();
    answer_close(FailoverErrors, shortfall);
  endtask

  // the same load on plane 0, plane 1 disabled in CTRL from the start
  task automatic test_answer_one_plane();
    string shortfall;
    answer_setup(DirtyOneOps, DirtyOneOpen);
    set_planes(2'b01);
    wait_link(2'b01, LinkBound);
    answer_start();
    repeat (AnswerWarmUp) @(posedge clk);
    dirty_measure(0, "one plane under the answer load", shortfall);
    print_occupancy();
    answer_on = 1'b0;
    dirty_report();
    answer_close('0, shortfall);
  endtask

  // ===========================================================================
  // Snoop data behind read data
  // ===========================================================================

  // Socket 0 reads home 1's lines shared at up to two a cycle on one plane,
  // more than the plane's data slots carry back, while home 0 snoops lines
  // that socket 1 holds exclusive or dirty and socket 1 keeps taking them
  // back and storing to them. Every snoop is then answered with SNP_DATA in
  // 1 to 4 cycles.
  //
  // SNP_TIMEOUT is set to 2,048 cycles, about ten times the zero-load snoop
  // round trip of this bench (two bridge crossings of at most 32 cycles each
  // way, the 64-cycle backplane each way and the cache's 1 to 4 cycles).
  // The snoop timer only recovers snoops or answers lost on the
  // link: section 3.5 sends a retry and logs ERR_SNP_TIMEOUT only when no
  // answer has been accepted for SNP_TIMEOUT cycles, and section 3.7 lets
  // SNP_DATA pass the writebacks that wait at either bridge so that the
  // homes finish. With both planes sound and the caches answering at once,
  // a retry can only come from an answer held inside the bridges, so the
  // case requires no logged error and every SNP_DATA at home 0 within 2,048
  // cycles of its cache's answer.
  bit          behind_on = 1'b0;
  int unsigned behind_lines [NumSockets][$];

  function automatic void behind_make_lines();
    for (int h = 0; h < NumSockets; h++) begin
      behind_lines[h].delete();
      for (int unsigned n = 0; n < (h == 0 ? BehindLines : BehindReadLines); n++)
        behind_lines[h].push_back(n);
    end
  endfunction

  function automatic int unsigned behind_held();
    int unsigned count = 0;
    for (int k = 0; k < behind_lines[0].size(); k++)
      if (caches[1].state[behind_lines[0][k]] inside {ST_E, ST_M, ST_O}) count++;
    return count;
  endfunction

  // socket 0: reads of home 1's lines, shared copies dropped
  function automatic void behind_reader_step();
    top_cache cache;
    int unsigned done;
    cache = caches[0];
    done = 0;
    for (int attempt = 0; attempt < 8 * BehindReadOps && done < BehindReadOps; attempt++) begin
      int unsigned n;
      if (!flood_room(cache)) break;
      n = behind_lines[1][$urandom_range(BehindReadLines - 1)];
      if (cache.busy[n]) continue;
      if (cache.state[n] == ST_S) cache.set_state(n, ST_I);
      if (cache.state[n] != ST_I) continue;
      cache.issue(n, FOP_RD_SHARED);
      done++;
    end
  endfunction

  // socket 1: home 0's lines taken unique and stored to
  function automatic void behind_owner_step();
    top_cache cache;
    int unsigned done;
    cache = caches[1];
    done = 0;
    for (int attempt = 0; attempt < 8 * BehindOwnOps && done < BehindOwnOps; attempt++) begin
      int unsigned n;
      if (!flood_room(cache)) break;
      n = behind_lines[0][$urandom_range(BehindLines - 1)];
      if (cache.busy[n] || dirty_answer_held(cache, cache.lines[n])) continue;
      if (cache.state[n] == ST_E) begin
        cache.store(n);
        done++;
      end else if (cache.state[n] inside {ST_I, ST_S}) begin
        cache.issue(n, (cache.state[n] == ST_S) ? FOP_UPGRADE : FOP_RD_UNIQUE);
        done++;
      end
    end
  endfunction

  // home 0: snoops of lines socket 1 holds exclusive or owned
  function automatic void behind_snoop_step(bit snooping);
    top_home home;
    bit write;
    home = homes[0];
    if (!snooping || $urandom_range(99) >= BehindSnoopPct) return;
    if (home.open_snoops >= home.max_snoops || home.free_snoops.size() == 0) return;
    if (home.port.tx_queue[ChSnp].size() > 8) return;
    for (int attempt = 0; attempt < 8; attempt++) begin
      int unsigned n;
      n = behind_lines[0][$urandom_range(BehindLines - 1)];
      if (home.busy[n] != HOME_IDLE || (home.deferred.exists(n) && home.deferred[n].size() > 0))
        continue;
      if (!(home.dir[n] inside {DIR_E, DIR_O})) continue;
      home.local_ops++;
      write = $urandom_range(1);
      home.local_write[n] = write;
      home.send_snoop(n, write);
      break;
    end
  endfunction

  bit behind_reading  = 1'b0;
  bit behind_snooping = 1'b0;

  always @(posedge clk) begin
    if (behind_on) begin
      if (behind_reading) behind_reader_step();
      behind_owner_step();
      behind_snoop_step(behind_snooping);
    end
  end

  task automatic test_answer_snoop_wait();
    longint start;
    reset_full_traffic();
    void'($value$plusargs("stall_limit=%d", stall_limit));
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].issue_pct = 0;
      caches[s].max_open = BehindOpen;
      caches[s].queue_cap = BehindOpen;
      homes[s].snoop_pct = 0;
      homes[s].grant_e_pct = 0;
      for (int c = 0; c < NumChannels; c++) ports[s].hold_pct[c] = 0;
      caches[s].ack_hold_min = DirtyAnswerMin;
      caches[s].ack_hold_max = DirtyAnswerMax;
    end
    g_socket[0].u_fabric.snoop_answer_min = DirtyAnswerMin;
    g_socket[0].u_fabric.snoop_answer_max = DirtyAnswerMax;
    g_socket[1].u_fabric.snoop_answer_min = DirtyAnswerMin;
    g_socket[1].u_fabric.snoop_answer_max = DirtyAnswerMax;
    behind_make_lines();
    answer_clear();
    if (!$value$plusargs("snoop_timeout=%d", answer_limit)) answer_limit = BehindSnoopTimeout;
    write_both(thc_top_off_snp_timeout(), 32'(answer_limit));
    set_planes(2'b01);
    wait_link(2'b01, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    answer_watch = 1'b1;

    // socket 1 takes home 0's lines and stores to them
    behind_on = 1'b1;
    start = cycle;
    while (behind_held() < BehindHeld && cycle - start < BehindFillBound) repeat (100) @(posedge clk);
    $display("socket 1 holds %0d of home 0's lines exclusive or dirty after %0d cycles", behind_held(),
             cycle - start);
    if (behind_held() < BehindHeld) problem($sformatf("socket 1 holds fewer than %0d lines", BehindHeld));

    // reads from socket 0, snoops from home 0
    behind_reading = 1'b1;
    behind_snooping = 1'b1;
    $display("socket 0 reads home 1's lines at up to %0d a cycle, home 0 snoops at %0d%% a cycle, SNP_TIMEOUT %0d",
             BehindReadOps, BehindSnoopPct, answer_limit);
    repeat (BehindWarmUp) @(posedge clk);
    dirty_samples = 0;
    for (int s = 0; s < NumSockets; s++) begin
      flood_req_stalled[s] = 0;
      flood_req_waiting[s] = 0;
    end
    measure_plane(0, AnswerWindow, 0, "snoop data behind read data");
    for (int s = 0; s < NumSockets; s++)
      $display("socket %0d: reads %0d, RD_UNIQUE %0d, upgrades %0d, snoops answered %0d with data %0d",
               s, caches[s].done[0], caches[s].done[1], caches[s].done[2], caches[s].snoops,
               caches[s].snoop_data);
    print_occupancy();
    $display("snoop answers up to the end of the window:");
    answer_print();
    behind_on = 1'b0;
    behind_reading = 1'b0;
    behind_snooping = 1'b0;

    // counters of a run that stops draining, read ahead of the watchdog
    traffic(1'b0);
    start = cycle;
    while (open_total() != 0 && cycle - start < BehindSettle) @(posedge clk);
    if (open_total() != 0) begin
      $display("%0d transactions open %0d cycles after the load stopped", open_total(), BehindSettle);
      report_state();
      print_counters();
      answer_print();
    end
    behind_judge();
    answer_close('0, "");
  endtask

  // ===========================================================================
  // End checks
  // ===========================================================================

  // SNP_DATA of socket 1 against the snoop timeout, those still on their
  // way counted by their age
  function automatic void behind_judge();
    longint longest;
    int unsigned late;
    int unsigned held;
    line_addr_t addr;
    longest = answer_max[1][1];
    late = answer_over[1][1];
    held = 0;
    if (answer_at[1][1].first(addr)) begin
      do begin
        if (cycle - answer_at[1][1][addr] > longest) longest = cycle - answer_at[1][1][addr];
        if (cycle - answer_at[1][1][addr] > answer_limit) held++;
      end while (answer_at[1][1].next(addr));
    end
    $display("socket 1 SNP_DATA to home 0: longest wait %0d cycles, %0d arrived late and %0d still held past %0d cycles",
             longest, late, held, answer_limit);
    if (answer_count[1][1] == 0) problem("home 0 received no SNP_DATA from socket 1");
    if (late + held != 0)
      problem($sformatf("SNP_DATA of socket 1 waited up to %0d cycles from its die port to home 0's, over the %0d-cycle snoop timeout (%0d arrived late, %0d still held)",
                        longest, answer_limit, late, held));
  endfunction

  // The end checks of close_failover, with the answer waits printed after
  // the drain, when every answer has arrived.
  task automatic answer_close(input logic [31:0] allowed_errors, input string shortfall);
    string reason;
    drain(reason);
    print_traffic();
    print_counters();
    answer_print();
    if (reason != "") problem(reason);
    reason = "";
    check_errors(allowed_errors, reason);
    if (reason != "") problem(reason);
    if (ref_model.matched_count == 0) problem("no message crossed between the dies");
    if (shortfall != "") begin
      if (problems.size() == 0 && ref_model.errors != 0) problem(ref_model.first_error);
      $display("shortfall: %s", shortfall);
      problem(shortfall);
    end
    finish_test(problems.size() > 0 ? problems[0] : "");
  endtask
