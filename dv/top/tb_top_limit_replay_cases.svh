// =============================================================================
// tb_top_limit_replay_cases.svh : replay limit meets the peer's report
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned LimitAckTimeout  = 256;
  localparam int unsigned LimitReplays     = 2;
  localparam int unsigned LimitUndecHigh   = 255;
  localparam longint      LimitSendBound   = 500;
  localparam longint      LimitSettle      = 1_000;
  localparam longint      LimitTraffic     = 10_000;

  // Kill offsets after socket 0's send. The report met the replay limit at
  // offset 595 on both builds, and the range leaves twelve steps each side.
  localparam int          ReplayOffsetFirst = 583;
  localparam int          ReplayOffsetLast  = 607;

  // Bench retraining allowance (TrainWait), then the longest restore of
  // route: a drain back-off of 2,048 cycles and a drain of 2 x 2,048 + 3.
  localparam longint      HomeBound        = TrainWait + 2_048 + 2 * 2_048 + 3;

  localparam int          LimitBelow       = 0;
  localparam int          LimitIn          = 1;
  localparam int          LimitAbove       = 2;
  localparam int          LimitBoth        = 3;

  // ===========================================================================
  // Probe: socket 0's flits on plane 0
  // ===========================================================================

  bit     replay_meet_armed;
  longint replay_meet_send_at;
  seq_t   replay_meet_send_seq;
  longint replay_meet_replay_at [$];
  int     replay_meet_other_sends;

  initial replay_meet_armed = 1'b0;

  function automatic void replay_meet_arm();
    replay_meet_send_at = -1;
    replay_meet_replay_at.delete();
    replay_meet_other_sends = 0;
    replay_meet_armed = 1'b1;
    ft_arm();
  endfunction

  always @(posedge clk) begin
    if (replay_meet_armed) begin
      payload_t payload;
      if (phy_tx[0][0] != '0 && !is_training(phy_tx[0][0]) &&
          first_after(train_start[0][0], replay_meet_send_at) < 0) begin
        payload = flit_payload(phy_tx[0][0]);
        if (payload.ctrl.seqd) begin
          if (replay_meet_send_at < 0) begin
            replay_meet_send_at  = cycle;
            replay_meet_send_seq = payload.ctrl.seq;
          end else if (payload.ctrl.seq == replay_meet_send_seq) begin
            replay_meet_replay_at.push_back(cycle);
          end else begin
            replay_meet_other_sends++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // One step
  // ===========================================================================

  // Socket 0 sends one stream-0 read on plane 0 under failing CRCs, so it
  // replays on ACK_TIMEOUT alone. Plane 0 from socket 0 is then killed at
  // the offset after that send, so socket 1 goes down on its undecodable
  // run and reports plane 0 on plane 1.
  task automatic limit_replay_step(input int offset, input int unsigned from, output int kind,
                                  output longint trained);
    logic [31:0] errors [NumSockets];
    logic [31:0] log_value;
    longint issued;
    longint down_at [NumSockets];
    longint home_at;
    longint start;
    longint train_at;
    longint report_sent;
    int line;
    string replays;
    kind = -1;

    clear_interrupts();
    u_bp_p0_ab.set_crc_spoil(1'b1);
    repeat (3 * Delay) @(posedge clk);

    // one read, then the kill at its offset
    line = cv_pick(0, 0, from);
    if (line < 0) begin
      problem("no idle stream-0 line in cache 0");
      finish_test(problems[0]);
    end
    replay_meet_arm();
    issued = cycle;
    caches[0].issue(line, FOP_RD_SHARED);
    while (replay_meet_send_at < 0 && cycle - issued < LimitSendBound) @(posedge clk);
    if (replay_meet_send_at < 0) begin
      problem($sformatf("offset %0d: socket 0 sent no flit on plane 0 within %0d cycles", offset,
                        LimitSendBound));
      finish_test(problems[0]);
    end
    while (cycle < replay_meet_send_at + offset) @(posedge clk);
    u_bp_p0_ab.kill(KillNoise);

    // plane 0 down on both sides, and what socket 0 logged for it
    fork
      poll_down(0, 0, cycle + ResumeWait, down_at[0]);
      poll_down(1, 0, cycle + ResumeWait, down_at[1]);
    join
    if (down_at[0] < 0 || down_at[1] < 0)
      problem($sformatf("offset %0d: plane 0 down at %0d on socket 0 and %0d on socket 1", offset,
                        down_at[0], down_at[1]));
    repeat (LimitSettle) @(posedge clk);
    for (int s = 0; s < NumSockets; s++) begin
      reg_read(s, thc_top_off_int_status(), errors[s]);
      errors[s] &= 32'(thc_top_int_err_mask());
    end
    if (errors[0] == (32'h1 << ERR_REPLAY_LIMIT)) kind = LimitBelow;
    else if (errors[0] == (32'h1 << ERR_REPLAY_LIMIT | 32'h1 << ERR_LINK_DOWN)) kind = LimitBoth;
    else if (errors[0] == (32'h1 << ERR_LINK_DOWN)) kind = LimitAbove;
    train_at = first_after(train_start[0][0], replay_meet_send_at);
    report_sent = report_at[1][1];
    replays = "";
    foreach (replay_meet_replay_at[k])
      replays = {replays, $sformatf(" +%0d", replay_meet_replay_at[k] - replay_meet_send_at)};
    $display("offset %0d: sent at %0d (seq %0d), replays at%s, %0d other sends, killed at %0d, socket 0 training at +%0d, socket 1 report sent at +%0d (at socket 0 +%0d)",
             offset, replay_meet_send_at, replay_meet_send_seq, replays, replay_meet_other_sends,
             replay_meet_send_at + offset, train_at - replay_meet_send_at,
             report_sent - replay_meet_send_at, report_sent + Delay - replay_meet_send_at);
    $display("offset %0d: INT_STATUS errors %h and %h, %s", offset, errors[0], errors[1],
             kind == LimitBelow ? "replay limit" : kind == LimitBoth ? "both" :
             kind == LimitAbove ? "report" : "neither");
    trained = (replay_meet_send_at < 0 || train_at < 0) ? -1 : train_at - replay_meet_send_at;
    if (kind < 0) begin
      reg_read(0, thc_top_off_err_log(), log_value);
      problem($sformatf("offset %0d: socket 0 logged errors %h (ERR_LOG %h), ERR_REPLAY_LIMIT or ERR_LINK_DOWN expected",
                        offset, errors[0], log_value));
    end
    if (errors[1] != (32'h1 << ERR_UNDECODABLE)) begin
      reg_read(1, thc_top_off_err_log(), log_value);
      problem($sformatf("offset %0d: socket 1 logged errors %h (ERR_LOG %h), ERR_UNDECODABLE alone expected",
                        offset, errors[1], log_value));
    end
    replay_meet_armed = 1'b0;

    // plane 0 back and stream 0 home on both sides
    u_bp_p0_ab.set_crc_spoil(1'b0);
    u_bp_p0_ab.revive();
    start = cycle;
    wait_map_home(HomeBound, home_at);
    if (home_at < 0) begin
      problem($sformatf("offset %0d: stream 0 not back on plane 0 %0d cycles after the revive",
                        offset, HomeBound));
      report_state();
      finish_test(problems[0]);
    end
    $display("offset %0d: stream 0 home %0d cycles after the revive", offset, home_at - start);

    // the read completes before the next iteration
    start = cycle;
    while (open_total() != 0 && cycle - start < ResumeWait) @(posedge clk);
    if (open_total() != 0) begin
      problem($sformatf("offset %0d: %0d transactions open %0d cycles after stream 0 came home",
                        offset, open_total(), ResumeWait));
      report_state();
      ref_model.report_flight(10);
      finish_test(problems[0]);
    end
  endtask

  // ===========================================================================
  // Sweep
  // ===========================================================================

  // The kill moves one cycle a step, so that the cycle in which socket 1's
  // report is taken at socket 0 crosses the cycle in which socket 0 reaches
  // its replay limit. Both errors are logged when the report is taken in the
  // cycle of the limit and also when it is taken one cycle earlier. In the
  // first case the forced retrain and the limit drop plane 0 in one cycle,
  // so socket 0 starts training in the same cycle after its send as in the
  // steps where the limit alone takes the plane down, and in the second one
  // cycle earlier. That cycle tells the two apart.
  task automatic test_report_meets_replay();
    int first;
    int last;
    int kind [$];
    longint trained [$];
    longint limit_trained;
    int count [3];
    int both_ahead;
    int unsigned from;
    if (!$value$plusargs("offset_first=%d", first)) first = ReplayOffsetFirst;
    if (!$value$plusargs("offset_last=%d", last)) last = ReplayOffsetLast;
    profile_light();
    ref_model.check_order = 1'b1;
    reset_all();
    wait_link(2'b11, LinkBound);

    // The replay limit falls about 770 cycles after socket 0's send. Its
    // undecodable run limit is raised so that socket 1's training blocks
    // cannot take plane 0 down before socket 1's report arrives.
    reg_write(0, thc_top_off_ack_timeout(), LimitAckTimeout);
    reg_write(0, thc_top_off_replay_limit(), LimitReplays);
    reg_write(0, thc_top_off_undec_limit(), LimitUndecHigh);
    watch = 1'b1;

    // The watchdog waits longer than the home bound, so that a held stream
    // fails the check of its own step.
    stall_limit = HomeBound + ResumeWait;
    from = 0;
    for (int offset = first; offset <= last; offset++) begin
      int step_kind;
      longint step_trained;
      limit_replay_step(offset, from, step_kind, step_trained);
      kind.push_back(step_kind);
      trained.push_back(step_trained);
      from += 37;
    end

    // training start of the steps taken down by the limit alone
    limit_trained = -1;
    foreach (kind[k]) begin
      if (kind[k] != LimitBelow) continue;
      if (limit_trained < 0) limit_trained = trained[k];
      else if (trained[k] != limit_trained)
        problem($sformatf("stimulus: socket 0 started training %0d and %0d cycles after its send in two steps taken down by the replay limit",
                          limit_trained, trained[k]));
    end
    count = '{0, 0, 0};
    both_ahead = 0;
    foreach (kind[k]) begin
      if (kind[k] == LimitBoth && limit_trained >= 0 && trained[k] == limit_trained) begin
        count[LimitIn]++;
        $display("offset %0d: report taken in the cycle of the replay limit", first + k);
      end else if (kind[k] == LimitBoth) begin
        count[LimitAbove]++;
        both_ahead++;
      end else if (kind[k] >= 0) begin
        count[kind[k]]++;
      end
    end
    $display("steps from offset %0d to %0d: %0d below the window (replay limit first), %0d in it, %0d above it (report first, %0d of them with both errors)",
             first, last, count[LimitBelow], count[LimitIn], count[LimitAbove], both_ahead);
    if (count[LimitIn] == 0)
      problem($sformatf("stimulus: no offset from %0d to %0d took the report in the cycle of the replay limit",
                        first, last));

    // traffic on both planes after the sweep
    reg_write(0, thc_top_off_ack_timeout(), 32'(thc_top_ack_timeout_reset()));
    reg_write(0, thc_top_off_replay_limit(), 32'(thc_top_replay_limit_reset()));
    reg_write(0, thc_top_off_undec_limit(), 32'(thc_top_undec_limit_reset()));
    stall_limit = FailoverStall;
    clear_interrupts();
    traffic(1'b1);
    repeat (LimitTraffic) @(posedge clk);
    close_failover('0);
  endtask
