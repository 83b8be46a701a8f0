// =============================================================================
// tb_top_cases.svh : resets, held stream, snoop retry and peer-lost cases
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned ResetLength   = 200;
  localparam int unsigned HoldWindow    = 200;
  localparam int unsigned HoldExtra     = 64;
  localparam int unsigned HoldOpen      = 384;
  localparam int unsigned QueueLines    = 96;
  localparam int unsigned MeetSpan      = 40;
  localparam logic [31:0] ResetErrors   = 32'h1 << ERR_UNDECODABLE | 32'h1 << ERR_REPLAY_LIMIT;

  // ===========================================================================
  // Common steps
  // ===========================================================================

  function automatic int unsigned peer_state_of(logic [31:0] status);
    return field(status, thc_top_status_peer_state_mask(), thc_top_status_peer_state_shift());
  endfunction

  // error bits of one socket outside the allowed set
  task automatic check_socket_errors(input int unsigned s, input logic [31:0] allowed,
                                     input string what);
    logic [31:0] value;
    logic [31:0] log_value;
    reg_read(s, thc_top_off_int_status(), value);
    value &= 32'(thc_top_int_err_mask());
    $display("%s: socket %0d INT_STATUS errors %h", what, s, value);
    if ((value & ~allowed) != 0) begin
      reg_read(s, thc_top_off_err_log(), log_value);
      problem($sformatf("%s: socket %0d logged errors %h outside %h (ERR_LOG %h)", what, s,
                        value, allowed, log_value));
    end
  endtask

  task automatic wait_idle(input longint bound, input string what);
    longint start;
    start = cycle;
    while (open_total() != 0 && cycle - start < bound) @(posedge clk);
    if (open_total() != 0) problem($sformatf("%s: %0d transactions open after %0d cycles", what,
                                             open_total(), bound));
  endtask

  // The reset of socket s ends with an ID read whose access phase opened in
  // reset and a read request queued for the first request credit. Cycles are
  // counted in clock edges after rst_ni rises, which here is between two
  // edges, so the first cycle out of reset ends at edge 3 or, counting the
  // half cycle of the rise as one, at edge 4. With exact clear the access
  // need only complete, and the first-access run checks the edge.
  task automatic release_with_access(input int unsigned s, input int unsigned line,
                                     input bit exact, output int apb_at, output int credit_at,
                                     output int send_at);
    logic [31:0] data;
    @(posedge clk);
    psel[s]    <= 1'b1;
    penable[s] <= 1'b0;
    pwrite[s]  <= 1'b0;
    paddr[s]   <= ApbAddrW'(thc_top_off_id());
    pwdata[s]  <= '0;
    pstrb[s]   <= '0;
    @(posedge clk);
    penable[s] <= 1'b1;
    repeat (4) begin
      @(posedge clk);
      if (pready[s] !== 1'b0) problem($sformatf("socket %0d: pready %b in reset", s, pready[s]));
    end

    @(negedge clk);
    rst_n[s] = 1'b1;
    caches[s].issue(line, FOP_RD_SHARED);
    apb_at = -1;
    credit_at = -1;
    send_at = -1;
    for (int k = 1; k <= 2_000 && (apb_at < 0 || send_at < 0); k++) begin
      @(posedge clk);
      if (apb_at < 0 && pready[s] === 1'b1) begin
        apb_at = k;
        data = prdata[s];
        psel[s] <= 1'b0;
        penable[s] <= 1'b0;
      end
      if (credit_at < 0 && d2b_req_crd[s] != 0) credit_at = k;
      if (send_at < 0 && d2b_req_valid[s] != 0) send_at = k;
    end
    $display("socket %0d out of reset: APB access done at edge %0d (ID %h), first request credit at edge %0d, request sent at edge %0d",
             s, apb_at, data, credit_at, send_at);
    if (apb_at < 0)
      problem($sformatf("socket %0d: APB access opened in reset never completed", s));
    else if (exact && apb_at != 3 && apb_at != 4)
      problem($sformatf("socket %0d: APB access opened in reset completed at edge %0d after the rise, expected 3 or 4 (first cycle out of reset)",
                        s, apb_at));
    else if (data != 32'(thc_top_id_reset()))
      problem($sformatf("socket %0d: ID read across reset returned %h", s, data));
    if (credit_at >= 0 && credit_at < 3)
      problem($sformatf("socket %0d: request credit at edge %0d, still in reset", s, credit_at));
    if (send_at < 0) problem($sformatf("socket %0d: queued request never sent after reset", s));
    else if (send_at != credit_at + 1)
      problem($sformatf("socket %0d: request sent at edge %0d, first credit at %0d", s, send_at,
                        credit_at));
  endtask

  // after the link is back: the peer's copies of lines homed on the reset
  // socket are gone, and memory there is the only copy
  function automatic void forget_reset_socket(int unsigned reset_socket, longint relink);
    int unsigned peer;
    peer = 1 - reset_socket;
    foreach (caches[peer].lines[n]) caches[peer].set_state(n, ST_I);
    foreach (homes[reset_socket].lines[n]) begin
      if (ref_model.value[homes[reset_socket].lines[n]] != homes[reset_socket].memory[n])
        ref_model.forget(homes[reset_socket].lines[n]);
    end
    homes[peer].peer_reset();
    ref_model.drop_sent_by(peer, relink);
    ref_model.cleanup_allowed[peer] = 1'b0;
    ref_model.cleanup_strict = 1'b0;
    homes[peer].peer_down = 1'b0;
  endfunction

  // ===========================================================================
  // Reset of one socket
  // ===========================================================================

  // Socket 1 and its die are reset with nothing open. Socket 0 takes both
  // planes down, finds the peer empty in training and cleans up. Socket 1
  // logs nothing, and the request queued at its release completes normally.
  // With exact set, the APB access must complete in the first cycle out of
  // reset.
  task automatic test_reset_alone(input bit exact);
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] context_value;
    longint start;
    longint relink;
    int apb_at;
    int credit_at;
    int send_at;
    int unsigned line;
    longint errs_before;
    longint done_before;
    profile_light();
    reset_all();
    wait_link(2'b11, LinkBound);
    apb_wait_check = 1'b1;
    watch = 1'b1;
    traffic(1'b1);
    repeat (3_000) @(posedge clk);
    traffic(1'b0);
    wait_idle(DrainLimit, "before the reset");
    clear_interrupts();

    @(negedge clk);
    rst_n[1] = 1'b0;
    watch = 1'b0;
    $display("socket 1 reset at %0d with nothing open", cycle);
    ref_model.reset_socket(1);
    ref_model.cleanup_allowed[0] = 1'b1;
    ref_model.cleanup_strict = 1'b1;
    homes[0].peer_reset();
    repeat (ResetLength) @(posedge clk);
    line = 3;
    errs_before = caches[1].errs;
    done_before = caches[1].done[int'(FOP_RD_SHARED)];
    release_with_access(1, line, exact, apb_at, credit_at, send_at);

    // Socket 0 takes both planes down and finds the peer empty. The relink
    // comes long before PEER_LOST_TIME, so the empty report was the cause.
    start = cycle;
    do read_status(0, status); while (status[1:0] != 2'b00 && cycle - start < ResumeWait);
    if (status[1:0] != 2'b00) problem("socket 0 did not take both planes down");
    wait_link(2'b11, LinkBound);
    relink = cycle;
    reg_read(0, thc_top_off_err_log(), value);
    reg_read(0, thc_top_off_err_ctx(), context_value);
    $display("socket 0 after the relink at %0d: ERR_LOG %h ERR_CTX %h", relink, value,
             context_value);
    reg_read(0, thc_top_off_int_status(), value);
    if (!value[ERR_PEER_LOST]) problem("socket 0 logged no ERR_PEER_LOST for the reset peer");
    check_socket_errors(0, ResetErrors | 32'h1 << ERR_PEER_LOST, "relink after the peer reset");
    check_socket_errors(1, '0, "relink after its own reset");
    for (int s = 0; s < NumSockets; s++) begin
      read_status(s, status);
      if (peer_state_of(status) == 3) problem($sformatf("socket %0d: peer still lost after the relink", s));
      if ((status & 32'(thc_top_status_cleanup_mask())) != 0)
        problem($sformatf("socket %0d: cleanup still running after the relink", s));
    end
    forget_reset_socket(1, relink);

    start = cycle;
    while (caches[1].busy[line] && cycle - start < 10_000) @(posedge clk);
    if (caches[1].busy[line] || caches[1].errs != errs_before ||
        caches[1].done[int'(FOP_RD_SHARED)] != done_before + 1)
      problem("request queued at the release did not complete normally");
    clear_interrupts();
    watch = 1'b1;
    traffic(1'b1);
    repeat (5_000) @(posedge clk);
    close_failover('0);
  endtask

  // Socket 1 reset under random traffic. Socket 0's die may see only the
  // answers section 5.9 gives (ERR and COMP_ACK) besides what socket 1 sent
  // before the reset, every transaction of socket 0 ends, and later accesses
  // to the lines that were open complete.
  task automatic test_reset_peer_mid();
    logic [31:0] status;
    int unsigned open_home_lines [$];
    longint start;
    longint relink;
    longint errs_before;
    longint errs_after;
    int apb_at;
    int credit_at;
    int send_at;
    int unsigned line;
    profile_random();
    reset_all();
    wait_link(2'b11, LinkBound);
    apb_wait_check = 1'b1;
    watch = 1'b1;
    traffic(1'b1);
    repeat (10_000) @(posedge clk);

    foreach (homes[0].busy[n]) if (homes[0].busy[n] != HOME_IDLE) open_home_lines.push_back(n);
    errs_before = caches[0].errs;
    @(negedge clk);
    rst_n[1] = 1'b0;
    $display("socket 1 reset at %0d: %0d open home transactions on socket 0, %0d open requests from socket 0",
             cycle, open_home_lines.size(), caches[0].open_count);
    traffic(1'b0);
    watch = 1'b0;
    ref_model.reset_socket(1);
    ref_model.cleanup_allowed[0] = 1'b1;
    ref_model.cleanup_strict = 1'b1;
    homes[0].peer_reset();
    repeat (ResetLength) @(posedge clk);
    line = 3;
    errs_after = caches[1].errs;
    release_with_access(1, line, 1'b0, apb_at, credit_at, send_at);

    wait_link(2'b11, LinkBound * 4);
    relink = cycle;
    start = cycle;
    while ((caches[0].open_count != 0 || homes[0].open_count() != 0) && cycle - start < DrainLimit)
      @(posedge clk);
    $display("after the relink at %0d: socket 0 requests ended with ERR %0d, open requests %0d, open home transactions %0d, cleanup answers taken %0d",
             relink, caches[0].errs - errs_before, caches[0].open_count, homes[0].open_count(),
             ref_model.cleanup_accepted);
    if (homes[0].open_count() != 0)
      problem($sformatf("%0d home transactions on socket 0 still open after the peer reset", homes[0].open_count()));
    if (caches[0].open_count != 0)
      problem($sformatf("%0d requests from socket 0 still open after the peer reset", caches[0].open_count));
    read_status(0, status);
    if ((status & 32'(thc_top_status_cleanup_mask())) != 0)
      problem("socket 0 still in peer-lost cleanup after the link came back");
    check_socket_errors(0, ResetErrors | 32'h1 << ERR_PEER_LOST, "peer reset under traffic");
    forget_reset_socket(1, relink);

    start = cycle;
    while (caches[1].busy[line] && cycle - start < 10_000) @(posedge clk);
    if (caches[1].busy[line] || caches[1].errs != errs_after)
      problem("request queued at the release did not complete normally");
    foreach (open_home_lines[k]) begin
      if (!caches[1].busy[open_home_lines[k]] && caches[1].free_tags.size() > 0)
        void'(caches[1].touch(open_home_lines[k]));
    end
    clear_interrupts();
    watch = 1'b1;
    traffic(1'b1);
    repeat (10_000) @(posedge clk);
    close_failover('0);
  endtask

  // ===========================================================================
  // Retraining of one plane
  // ===========================================================================

  // CTRL.RETRAIN of plane 0 on socket 0, on an idle link or under full
  // traffic. The retraining side logs nothing, the peer only the plane's
  // loss, stream 0 comes home, and every transaction completes once.
  task automatic test_retrain(input bit mid_traffic);
    longint requested;
    longint down_at;
    longint home_at;
    if (mid_traffic) begin
      start_full_traffic();
    end else begin
      profile_light();
      reset_all();
      wait_link(2'b11, LinkBound);
      watch = 1'b1;
    end
    apb_wait_check = 1'b1;
    clear_interrupts();
    requested = cycle;
    reg_write(0, thc_top_off_ctrl(), 32'h3 | 32'h1 << thc_top_ctrl_retrain_shift());
    poll_down(0, 0, cycle + ResumeWait, down_at);
    $display("plane 0 retrain requested on socket 0 at %0d, down in its STATUS at %0d", requested,
             down_at);
    if (down_at < 0) problem("plane 0 not shown down after CTRL.RETRAIN");
    wait_link(2'b11, LinkBound);
    wait_map_home(4 * ResumeWait, home_at);
    if (home_at < 0) problem("stream 0 not back on plane 0 after the retraining");
    check_socket_errors(0, '0, "retrain requested here");
    check_socket_errors(1, 32'h1 << ERR_LINK_DOWN | ResetErrors, "peer of the retraining side");
    clear_interrupts();
    if (!mid_traffic) traffic(1'b1);
    repeat (5_000) @(posedge clk);
    close_failover('0);
  endtask

  // PLANE_EN of plane 0 cleared on socket 0 under full traffic, held off
  // for a while, and set again. The plane stays down while disabled, plane 1
  // carries both streams, and after the enable stream 0 comes home. The
  // disabling side logs nothing, the peer only the plane's loss.
  task automatic test_plane_disable();
    logic [31:0] status;
    longint down_at;
    longint home_at;
    start_full_traffic();
    apb_wait_check = 1'b1;
    clear_interrupts();
    reg_write(0, thc_top_off_ctrl(), 32'h2);
    poll_down(0, 0, cycle + ResumeWait, down_at);
    $display("plane 0 disabled on socket 0, down in its STATUS at %0d", down_at);
    if (down_at < 0) problem("plane 0 not shown down after PLANE_EN was cleared");
    repeat (3 * Settle) @(posedge clk);
    for (int s = 0; s < NumSockets; s++) begin
      read_status(s, status);
      $display("socket %0d with plane 0 disabled on socket 0: STATUS %h", s, status);
      if (status[0]) problem($sformatf("socket %0d shows plane 0 up while socket 0 keeps it disabled", s));
      if (!status[1]) problem($sformatf("socket %0d shows plane 1 down", s));
    end
    if (phy_tx[0][0] != '0) problem("socket 0 drives plane 0 while it is disabled");
    reg_write(0, thc_top_off_ctrl(), 32'h3);
    wait_link(2'b11, LinkBound);
    wait_map_home(4 * ResumeWait, home_at);
    if (home_at < 0) problem("stream 0 not back on plane 0 after the enable");
    check_socket_errors(0, '0, "plane disabled here");
    check_socket_errors(1, 32'h1 << ERR_LINK_DOWN | ResetErrors, "peer of the disabling side");
    clear_interrupts();
    repeat (5_000) @(posedge clk);
    close_failover('0);
  endtask

  // ===========================================================================
  // Stream 1 at full rate while stream 0 is held for its failover
  // ===========================================================================

  bit     hold_armed;
  longint hold_taken [NumSockets][2];
  longint hold_done  [NumSockets][2];
  longint hold_credit [NumSockets];

  initial hold_armed = 1'b0;

  // requests taken at each die port and completions reaching each cache, by stream
  always @(posedge clk) begin
    if (hold_armed) begin
      for (int s = 0; s < NumSockets; s++) begin
        hold_credit[s] += d2b_req_crd[s];
        for (int l = 0; l < ReqLanes; l++)
          if (d2b_req_valid[s][l]) hold_taken[s][stream_of(d2b_req[s][l].addr)]++;
        for (int l = 0; l < RspLanes; l++)
          if (b2d_rsp_valid[s][l] && b2d_rsp[s][l].op inside {FOP_COMP, FOP_ERR} &&
              b2d_rsp[s][l].tag < SnoopTagBase)
            hold_done[s][stream_of(b2d_rsp[s][l].addr)]++;
        for (int l = 0; l < DatLanes; l++)
          if (b2d_dat_valid[s][l] && b2d_dat[s][l].hdr.op == FOP_COMP_DATA)
            hold_done[s][stream_of(b2d_dat[s][l].hdr.addr)]++;
      end
    end
  end

  // Plane 0 dies under target-1 traffic. From the kill until each socket
  // sends its tunnel header on plane 1, every window of HoldWindow cycles,
  // and the last part if it is at least half a window, must see stream-1
  // requests taken at both dies and stream-1 completions at both caches.
  // The tunnel itself is only reported, because plane 1 takes no new
  // traffic while it is sent (section 5.6). Writebacks of stream 0 stop at
  // the kill, because a writeback waiting for room holds the request channel
  // of both streams (section 3.5). Each cache keeps fewer requests open than
  // out_trk has entries, so that held stream-0 reads cannot fill it. A
  // larger UNDEC_LIMIT lengthens the time to the plane-down and so the hold.
  task automatic test_hold_stream1(input int unsigned undec_limit, input int unsigned need);
    longint killed;
    longint last_taken [NumSockets][2];
    longint last_done  [NumSockets][2];
    longint last_credit [NumSockets];
    longint base_taken [NumSockets];
    longint base_done  [NumSockets];
    longint sum_taken  [NumSockets];
    longint sum_done   [NumSockets];
    longint sum_cycles [NumSockets];
    longint opened     [NumSockets];
    int     windows    [NumSockets];
    int     min_taken  [NumSockets];
    int     min_done   [NumSockets];
    longint held_taken [NumSockets];
    bit     closed     [NumSockets];
    bit     tunnel     [NumSockets];
    reset_full_traffic();
    for (int s = 0; s < NumSockets; s++) caches[s].max_open = HoldOpen;
    write_both(thc_top_off_undec_limit(), 32'(undec_limit));
    run_full_traffic();
    for (int s = 0; s < NumSockets; s++) begin
      hold_taken[s] = '{0, 0};
      hold_done[s] = '{0, 0};
      hold_credit[s] = 0;
    end
    hold_armed = 1'b1;
    repeat (10 * HoldWindow) @(posedge clk);
    for (int s = 0; s < NumSockets; s++) begin
      base_taken[s] = hold_taken[s][1];
      base_done[s] = hold_done[s][1];
      $display("socket %0d before the kill: stream-1 requests taken %0d, completions %0d, request credits returned %0d per %0d cycles (mean of 10 windows)",
               s, base_taken[s] / 10, base_done[s] / 10, hold_credit[s] / 10, HoldWindow);
    end

    for (int s = 0; s < NumSockets; s++) begin
      caches[s].stream_no_wb[0] = 1'b1;
      caches[s].stream_cap[0] = caches[s].open_stream[0] + HoldExtra;
      last_taken[s] = hold_taken[s];
      last_done[s] = hold_done[s];
      last_credit[s] = hold_credit[s];
      held_taken[s] = hold_taken[s][0];
      sum_taken[s] = 0;
      sum_done[s] = 0;
      sum_cycles[s] = 0;
      windows[s] = 0;
      min_taken[s] = -1;
      min_done[s] = -1;
      closed[s] = 1'b0;
      tunnel[s] = 1'b0;
    end
    failover_arm(0);
    killed = cycle;
    kill_plane(0, 1'b0);
    $display("plane 0 killed at %0d with UNDEC_LIMIT %0d; open stream-0 requests %0d and %0d, cap %0d and %0d",
             killed, undec_limit, caches[0].open_stream[0], caches[1].open_stream[0],
             caches[0].stream_cap[0], caches[1].stream_cap[0]);

    for (int s = 0; s < NumSockets; s++) opened[s] = cycle;
    while ((!closed[0] || !closed[1]) && cycle - killed < ResumeWait) begin
      @(posedge clk);
      for (int s = 0; s < NumSockets; s++) begin
        longint taken;
        longint taken0;
        longint done;
        longint credits;
        longint length;
        bit     ends;
        if (closed[s]) continue;
        ends = tunnel[s] ? failover_resume_at[s] >= 0 : failover_tunnel_at[s] >= 0;
        length = cycle - opened[s];
        if (length < HoldWindow && !ends) continue;
        taken = hold_taken[s][1] - last_taken[s][1];
        taken0 = hold_taken[s][0] - last_taken[s][0];
        done = hold_done[s][1] - last_done[s][1];
        credits = hold_credit[s] - last_credit[s];
        last_taken[s] = hold_taken[s];
        last_done[s] = hold_done[s];
        last_credit[s] = hold_credit[s];
        opened[s] = cycle;
        $display("hold, socket %0d, cycles %0d to %0d: stream-1 requests taken %0d, completions %0d; stream-0 requests taken %0d; request credits returned %0d%s",
                 s, cycle - length, cycle, taken, done, taken0, credits,
                 tunnel[s] ? ", tunnel, not judged" :
                 length < HoldWindow / 2 ? ", too short to judge" : "");
        if (tunnel[s]) begin
          if (ends) closed[s] = 1'b1;
          continue;
        end
        if (ends) tunnel[s] = 1'b1;
        if (length < HoldWindow / 2) continue;
        windows[s]++;
        sum_taken[s] += taken;
        sum_done[s] += done;
        sum_cycles[s] += length;
        if (min_taken[s] < 0 || taken < min_taken[s]) min_taken[s] = int'(taken);
        if (min_done[s] < 0 || done < min_done[s]) min_done[s] = int'(done);
        if (taken == 0)
          problem($sformatf("socket %0d took no stream-1 request in cycles %0d to %0d of the stream-0 hold",
                            s, cycle - length, cycle));
        if (done == 0)
          problem($sformatf("socket %0d completed no stream-1 request in cycles %0d to %0d of the stream-0 hold",
                            s, cycle - length, cycle));
      end
    end
    for (int s = 0; s < NumSockets; s++) begin
      $display("socket %0d: stream 0 held from the kill at %0d to its first new message on plane 1 at %0d, tunnel header at %0d; %0d windows judged, stream-1 requests taken %0d per %0d cycles (least %0d in a window), completions %0d per %0d cycles (least %0d); stream-0 requests taken in the hold %0d",
               s, killed, failover_resume_at[s], failover_tunnel_at[s], windows[s],
               sum_cycles[s] == 0 ? 0 : sum_taken[s] * HoldWindow / sum_cycles[s], HoldWindow,
               min_taken[s], sum_cycles[s] == 0 ? 0 : sum_done[s] * HoldWindow / sum_cycles[s],
               HoldWindow, min_done[s], hold_taken[s][0] - held_taken[s]);
      if (failover_resume_at[s] < 0) problem($sformatf("socket %0d: stream 0 did not resume on plane 1", s));
      if (windows[s] < need) problem($sformatf("socket %0d: %0d windows of the hold judged, case not reached", s, windows[s]));
    end
    hold_armed = 1'b0;
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].stream_no_wb[0] = 1'b0;
      caches[s].stream_cap[0] = CacheTags;
    end
    repeat (Settle) @(posedge clk);
    close_failover(FailoverErrors);
  endtask

  // Target 2 with a large UNDEC_LIMIT (255 unless +undec_limit gives it),
  // so that plane 0 goes down only after its window of unacknowledged flits
  // has filled.
  task automatic test_kill_slow_detect();
    longint killed;
    longint detected;
    int unsigned limit;
    if (!$value$plusargs("undec_limit=%d", limit)) limit = 255;
    reset_full_traffic();
    write_both(thc_top_off_undec_limit(), 32'(limit));
    run_full_traffic();
    failover_arm(0);
    killed = cycle;
    kill_plane(0, 1'b0);
    $display("plane 0 killed at %0d with UNDEC_LIMIT %0d", killed, limit);
    detect_down(0, detected);
    judge_resume(killed, detected);
    repeat (Settle) @(posedge clk);
    close_failover(FailoverErrors);
  endtask

  // ===========================================================================
  // Peer retry meeting the die's clean answer at the snooped bridge
  // ===========================================================================

  bit         meet_armed;
  line_addr_t meet_addr;
  longint     meet_snoop_at  [$];
  longint     meet_answer_at [$];

  initial meet_armed = 1'b0;

  // snoops of the line at die 1 and its answers to them
  always @(posedge clk) begin
    if (meet_armed) begin
      for (int l = 0; l < SnpLanes; l++)
        if (b2d_snp_valid[1][l] && b2d_snp[1][l].addr == meet_addr) meet_snoop_at.push_back(cycle);
      for (int l = 0; l < RspLanes; l++)
        if (d2b_rsp_valid[1][l] && d2b_rsp[1][l].addr == meet_addr && d2b_rsp[1][l].op == FOP_SNP_RSP)
          meet_answer_at.push_back(cycle);
    end
  end

  // A stream-0 snoop from home 0 times out and its retry reaches socket 1
  // while the die there answers the first copy clean. The die's hold is swept
  // one cycle at a time so that its answer meets the retry at every offset
  // around the retry's arrival. Every sample must end with one answer at the
  // home that follows a response of the latest send, SNP_RETRIES and
  // STALE_RSP as seen on the wire, and a later snoop of the line answered
  // without a retry. Both sides of the meeting must occur, the retry
  // suppressed and the retry answered after the die's answer, with no
  // offset between them left unsampled, so that the offset at which the two
  // reach the snoop table in one cycle was run.
  task automatic test_retry_meets_answer();
    int unsigned timeout;
    int unsigned n;
    int retries;
    int round_trip;
    int to_die;
    int centre;
    int suppressed;
    int reanswered;
    int resnooped;
    int answered;
    int suppressed_min;
    int first_max;
    line_addr_t addr;
    set_straight_all();
    profile_light();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    snooped_home = 0;
    snooped_armed = 1'b1;
    n = 0;
    while (stream_of(homes[0].lines[n]) != 1'b0) n++;
    addr = homes[0].lines[n];
    meet_addr = addr;

    // unheld round trip and the snoop's way to die 1
    meet_snoop_at.delete();
    meet_answer_at.delete();
    meet_armed = 1'b1;
    snoop_sample(n, 1'b0, 0, 16384, retries);
    round_trip = int'(snooped_rsp_at[addr][0] + Delay - snooped_send_at[addr][0]);
    to_die = (meet_snoop_at.size() > 0) ? int'(meet_snoop_at[0] - snooped_send_at[addr][0]) : -1;
    timeout = round_trip + 80;
    reg_write(0, thc_top_off_snp_timeout(), 32'(timeout));
    centre = int'(timeout) + int'(Delay) - to_die;
    $display("snoop round trip %0d cycles, %0d from the send to die 1, time-out %0d, die holds %0d to %0d",
             round_trip, to_die, timeout, centre - int'(MeetSpan), centre + int'(MeetSpan));
    if (to_die < 0) problem("the snoop never reached die 1");

    // The retry leaves some cycles after the expiry, so one held sample
    // finds where the die's answer meets it, and the sweep is centred there.
    meet_snoop_at.delete();
    meet_answer_at.delete();
    snoop_sample(n, 1'b0, centre, timeout, retries);
    for (int k = 1; k < snooped_send_at[addr].size(); k++) begin
      if (snooped_send_ep[addr][k] != snooped_send_ep[addr][0] && meet_answer_at.size() > 0) begin
        centre -= int'(meet_answer_at[0] - (snooped_send_at[addr][k] + Delay));
        break;
      end
    end
    $display("retry sent %0d cycles after the first send; die holds now %0d to %0d",
             snooped_send_at[addr].size() > 1 ? snooped_send_at[addr][1] - snooped_send_at[addr][0] : -1,
             centre - int'(MeetSpan), centre + int'(MeetSpan));
    snoop_sample(n, 1'b0, 0, timeout, retries);

    suppressed = 0;
    reanswered = 0;
    resnooped = 0;
    answered = 0;
    suppressed_min = 1 << 30;
    first_max = -(1 << 30);
    for (int delay = centre - int'(MeetSpan); delay <= centre + int'(MeetSpan); delay++) begin
      int offset;
      longint retry_at;
      meet_snoop_at.delete();
      meet_answer_at.delete();
      snoop_sample(n, 1'b0, delay, timeout, retries);
      retry_at = -1;
      for (int k = 1; k < snooped_send_at[addr].size(); k++)
        if (retry_at < 0 && snooped_send_ep[addr][k] != snooped_send_ep[addr][0])
          retry_at = snooped_send_at[addr][k];
      offset = (retry_at < 0 || meet_answer_at.size() == 0) ? 0 :
               int'(meet_answer_at[0] - (retry_at + Delay));
      $display("  hold %0d: die snooped %0d times, answered %0d times; retry at the PHY of socket 1 %0d cycles before the die's first answer; %0d responses on the wire",
               delay, meet_snoop_at.size(), meet_answer_at.size(), offset,
               snooped_rsp_ep[addr].size());
      for (int k = 0; k < snooped_send_at[addr].size(); k++)
        $display("    snoop sent at +%0d epoch %0d", snooped_send_at[addr][k] - snooped_send_at[addr][0],
                 snooped_send_ep[addr][k]);
      for (int k = 0; k < snooped_rsp_at[addr].size(); k++)
        $display("    response sent at +%0d epoch %0d", snooped_rsp_at[addr][k] - snooped_send_at[addr][0],
                 snooped_rsp_ep[addr][k]);
      foreach (meet_snoop_at[k])
        $display("    die 1 snooped at +%0d", meet_snoop_at[k] - snooped_send_at[addr][0]);
      foreach (meet_answer_at[k])
        $display("    die 1 answered at +%0d", meet_answer_at[k] - snooped_send_at[addr][0]);
      if (meet_snoop_at.size() > 2 || meet_snoop_at.size() == 0)
        problem($sformatf("hold %0d: die 1 snooped %0d times for one snoop and one retry", delay,
                          meet_snoop_at.size()));
      if (retries == 0) begin
        answered++;
      end else if (meet_snoop_at.size() == 2) begin
        resnooped++;
        if (offset > first_max) first_max = offset;
      end else if (snooped_rsp_ep[addr].size() > 1) begin
        reanswered++;
        if (offset > first_max) first_max = offset;
      end else begin
        suppressed++;
        if (offset < suppressed_min) suppressed_min = offset;
      end

      // the line is snooped again without a hold
      snoop_sample(n, 1'b0, 0, timeout, retries);
      if (retries != 0) problem($sformatf("after hold %0d: a later snoop of line %h was retried", delay, addr));
    end
    meet_armed = 1'b0;
    $display("clean answers against the retry: %0d before the time-out; %0d retries suppressed, the retry at the PHY at least %0d cycles before the die's answer; %0d answered again from the die's answer and %0d snooped again, the retry at the PHY at most %0d cycles before the die's answer",
             answered, suppressed, suppressed_min, reanswered, resnooped, first_max);
    if (suppressed == 0 || reanswered + resnooped == 0)
      problem("the sweep did not cross the meeting of the retry and the die's answer");
    else if (suppressed_min > first_max + 1)
      problem($sformatf("offsets %0d to %0d between the two outcomes were not sampled",
                        first_max + 1, suppressed_min - 1));
    snooped_armed = 1'b0;
    close_failover(32'h1 << ERR_SNP_TIMEOUT | 32'h1 << ERR_STALE_EPOCH);
  endtask

  // ===========================================================================
  // Peer lost with writebacks in the home side's receive queues
  // ===========================================================================

  bit         wbq_armed;
  bit         wbq_seen [line_addr_t];

  initial wbq_armed = 1'b0;

  // lines of MSG_WB_DATA that socket 0 put on the wire
  always @(posedge clk) begin
    if (wbq_armed) begin
      for (int p = 0; p < NumPlanes; p++) begin
        payload_t payload;
        if (phy_tx[0][p] == '0 || is_training(phy_tx[0][p])) continue;
        payload = flit_payload(phy_tx[0][p]);
        if (!payload.ctrl.seqd) continue;
        for (int slot = 0; slot < NumHdrSlots; slot++)
          if (payload.slots.hdr[slot].mtype == MSG_WB_DATA)
            wbq_seen[payload.slots.hdr[slot].body.txn.addr] = 1'b1;
      end
    end
  end

  // Socket 0 writes back QueueLines dirty lines homed on socket 1, whose home
  // holds every req WB, so the write-data buffers fill and the rest of the
  // WB_DATA wait in socket 1's receive queues. Both planes then die and the
  // peer is lost. The home is released once socket 1's cleanup runs, and its
  // memory must then hold every value written.
  task automatic test_peer_lost_wb_queue();
    logic [31:0] status;
    line_data_t written [QueueLines];
    int unsigned picked [$];
    longint start;
    longint killed;
    int unsigned held;
    int unsigned lost;
    profile_light();
    reset_all();
    write_both(thc_top_off_peer_lost_time(), 32'(ShortLost));
    wait_link(2'b11, LinkBound);
    watch = 1'b1;

    for (int n = 0; picked.size() < QueueLines; n++) picked.push_back(n);
    foreach (picked[k]) caches[0].issue(picked[k], FOP_RD_UNIQUE);
    wait_idle(20_000, "reads before the writebacks");
    foreach (picked[k]) begin
      caches[0].store(picked[k]);
      written[k] = caches[0].data[picked[k]];
      homes[1].hold_line[caches[0].lines[picked[k]]] = 1'b1;
    end
    wbq_seen.delete();
    wbq_armed = 1'b1;
    foreach (picked[k]) caches[0].issue(picked[k], FOP_WB);
    watch = 1'b0;
    start = cycle;
    while (wbq_seen.size() < QueueLines && cycle - start < 10_000) @(posedge clk);
    repeat (1_000) @(posedge clk);
    wbq_armed = 1'b0;
    held = homes[1].held_requests.size();
    $display("%0d WB_DATA on the wire, %0d req WB held at home 1, so %0d WB_DATA wait in socket 1's receive queues",
             wbq_seen.size(), held, wbq_seen.size() - held);
    if (wbq_seen.size() != QueueLines) problem("stimulus: not every WB_DATA crossed the link");
    if (held >= wbq_seen.size()) problem("stimulus: no WB_DATA left waiting in the receive queues");

    killed = cycle;
    kill_plane(0, 1'b0);
    kill_plane(1, 1'b0);
    traffic(1'b0);
    ref_model.cleanup_allowed[0] = 1'b1;
    ref_model.cleanup_allowed[1] = 1'b1;
    $display("both planes killed at %0d, peer-lost time %0d", killed, ShortLost);

    // the home answers once socket 1 runs its cleanup
    start = cycle;
    do begin
      repeat (100) @(posedge clk);
      read_status(1, status);
    end while ((status & 32'(thc_top_status_cleanup_mask())) == 0 && peer_state_of(status) != 3 &&
               cycle - start < 4 * ShortLost);
    $display("socket 1 status %h at %0d, home 1 released", status, cycle);
    if ((status & 32'(thc_top_status_cleanup_mask())) == 0 && peer_state_of(status) != 3)
      problem("socket 1 never declared the peer lost");
    homes[1].release_held();
    start = cycle;
    forever begin
      logic [31:0] other;
      read_status(0, status);
      read_status(1, other);
      if (peer_state_of(status) == 3 && peer_state_of(other) == 3 &&
          ((status | other) & 32'(thc_top_status_cleanup_mask())) == 0) break;
      if (cycle - start > 4 * ShortLost) begin
        problem("cleanup not finished on both sockets");
        break;
      end
      repeat (100) @(posedge clk);
    end
    start = cycle;
    while ((caches[0].open_count + homes[1].open_count()) != 0 && cycle - start < DrainLimit)
      @(posedge clk);

    lost = 0;
    foreach (picked[k]) begin
      if (homes[1].memory[picked[k]] != written[k]) begin
        if (lost < 4)
          $display("line %h: home 1 memory %h.., written %h..", caches[0].lines[picked[k]],
                   homes[1].memory[picked[k]][63:0], written[k][63:0]);
        lost++;
      end
    end
    $display("after the peer loss: %0d of %0d written lines hold their value at home 1, %0d lost; writebacks ended with ERR at die 0: %0d",
             QueueLines - lost, QueueLines, lost, caches[0].errs);
    if (lost != 0)
      problem($sformatf("%0d of %0d lines written back before the peer loss lost at the home",
                        lost, QueueLines));
    if (caches[0].open_count != 0) problem("writebacks still open at die 0 after the cleanup");

    // both sides empty, every copy across the link gone
    ref_model.drop_socket(0);
    ref_model.drop_socket(1);
    for (int s = 0; s < NumSockets; s++) begin
      foreach (caches[s].lines[n]) caches[s].set_state(n, ST_I);
      homes[s].peer_reset();
      foreach (homes[s].lines[n])
        if (ref_model.value[homes[s].lines[n]] != homes[s].memory[n]) ref_model.forget(homes[s].lines[n]);
    end
    revive_plane(0);
    revive_plane(1);
    wait_link(2'b11, LinkBound);
    forget_sequences();
    for (int s = 0; s < NumSockets; s++) begin
      homes[s].peer_down = 1'b0;
      ref_model.cleanup_allowed[s] = 1'b0;
    end
    watch = 1'b1;
    traffic(1'b1);
    repeat (5_000) @(posedge clk);
    close_failover(FailoverErrors | 32'h1 << ERR_PEER_LOST);
  endtask
