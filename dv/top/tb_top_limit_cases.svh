// =============================================================================
// tb_top_limit_cases.svh : peer reports against the own link limits
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  // UNDEC_LIMIT of socket 0 around the value at which socket 1's report
  // meets socket 0's own undecodable limit. Under light traffic the two
  // meet at 12 on both builds, and socket 0 logs both errors at 12 and 13.
  localparam int unsigned LimitFirst = 8;
  localparam int unsigned LimitLast  = 18;

  // A restore that misses both of its waits is tried again 2,048 cycles
  // later, so the bound holds one full try and the retry.
  localparam longint      LimitHomeBound = 5 * 2_048;

  localparam logic [31:0] LimitErrorsA = 32'h1 << ERR_UNDECODABLE | 32'h1 << ERR_LINK_DOWN;
  localparam logic [31:0] LimitErrorsB = 32'h1 << ERR_UNDECODABLE;

  // ===========================================================================
  // Peer report in the cycle of the undecodable limit
  // ===========================================================================

  // Plane 0 dies from socket 0 (side A) to socket 1 (side B) only. B goes
  // down on its undecodable run and sends its report on plane 1, while its
  // training blocks run into A on plane 0 and take A down after A's own
  // UNDEC_LIMIT. Each round sets a larger UNDEC_LIMIT on A. Below the window
  // A goes down on its own limit and logs ERR_UNDECODABLE only, above it
  // the report takes A down and A logs ERR_LINK_DOWN only. Where the two
  // meet, A logs both. Every round must complete the failover on both
  // sides, link plane 0 again after the revive and bring stream 0 home.
  //
  // A logs both errors also when its limit falls one cycle after the
  // report, while the plane is still up, so the round with the two in one
  // cycle is found from A's training start at the PHY. It follows B's first
  // training block by a fixed time plus UNDEC_LIMIT when the own limit takes
  // A down, and B's report by a fixed time when the report does. Both times
  // come from the rounds below and above the window. Both causes drop the
  // plane with the same delay, so the round whose two starts agree has them
  // in one cycle, and it must log both errors.
  task automatic test_report_meets_undec();
    int unsigned first;
    int unsigned last;
    int unsigned step;
    int unsigned below;
    int unsigned hits;
    int unsigned above;
    string  hit_values;
    string  meet_values;
    int unsigned meets;
    longint own_offset;
    longint report_offset;
    int unsigned round_limit    [$];
    longint      round_own      [$];
    longint      round_report   [$];
    longint      round_lead     [$];
    string       round_outcome  [$];
    longint killed;
    longint detected;
    longint tunnel [NumSockets];
    longint trained_b;
    longint trained_a;
    longint reported_b;
    longint up_at;
    longint home_at;
    longint start;
    logic [31:0] errors [NumSockets];
    logic [31:0] status [NumSockets];
    string outcome;
    if (!$value$plusargs("undec_first=%d", first)) first = LimitFirst;
    if (!$value$plusargs("undec_last=%d", last)) last = LimitLast;
    if (!$value$plusargs("undec_step=%d", step)) step = 1;

    profile_light();
    stall_limit = FailoverStall;
    ref_model.check_order = 1'b1;
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    repeat (2_000) @(posedge clk);

    below = 0;
    hits = 0;
    hit_values = "";
    above = 0;
    for (int unsigned limit = first; limit <= last; limit += step) begin
      reg_write(0, thc_top_off_undec_limit(), 32'(limit));
      clear_interrupts();
      ft_arm();

      // kill, both sides down, both tunnels sent
      killed = cycle;
      kill_plane(0, 1'b1);
      detect_down(0, detected);
      wait_both(EvTunnel, killed, TunnelBound, tunnel);
      trained_b  = first_after(train_start[1][0], killed);
      trained_a  = first_after(train_start[0][0], killed);
      reported_b = report_at[1][1];
      for (int s = 0; s < NumSockets; s++) begin
        reg_read(s, thc_top_off_int_status(), errors[s]);
        errors[s] &= 32'(thc_top_int_err_mask());
      end

      // side A's outcome
      if (errors[0][ERR_UNDECODABLE] && errors[0][ERR_LINK_DOWN]) begin
        outcome = "both";
        hits++;
        hit_values = {hit_values, $sformatf(" %0d", limit)};
      end else if (errors[0][ERR_UNDECODABLE]) begin
        outcome = "own limit";
        below++;
      end else if (errors[0][ERR_LINK_DOWN]) begin
        outcome = "report";
        above++;
      end else begin
        outcome = "neither";
      end
      $display("UNDEC_LIMIT %0d, kill at %0d: socket 1 trains plane 0 at %0d and reports it on plane 1 at %0d (%0d later), socket 0 trains it at %0d (%0d after socket 1's report); errors %h and %h, socket 0 down by %s",
               limit, killed, trained_b, reported_b, reported_b - trained_b, trained_a,
               trained_a - reported_b, errors[0], errors[1], outcome);
      round_limit.push_back(limit);
      round_own.push_back(trained_a - trained_b - longint'(limit));
      round_report.push_back(trained_a - reported_b);
      round_lead.push_back(reported_b - trained_b);
      round_outcome.push_back(outcome);
      if (trained_a < 0 || trained_b < 0 || reported_b < 0)
        problem($sformatf("UNDEC_LIMIT %0d: plane 0 training at %0d and %0d or socket 1's report at %0d not seen at the PHY",
                          limit, trained_a, trained_b, reported_b));
      $display("UNDEC_LIMIT %0d: tunnel headers for plane 0 on plane 1 from socket 0 at %0d and socket 1 at %0d",
               limit, tunnel[0], tunnel[1]);
      if (outcome == "neither")
        problem($sformatf("UNDEC_LIMIT %0d: socket 0 logged neither ERR_UNDECODABLE nor ERR_LINK_DOWN (errors %h)",
                          limit, errors[0]));
      if ((errors[0] & ~LimitErrorsA) != 0)
        problem($sformatf("UNDEC_LIMIT %0d: socket 0 logged errors %h outside %h", limit, errors[0],
                          LimitErrorsA));
      if (errors[1] != LimitErrorsB)
        problem($sformatf("UNDEC_LIMIT %0d: socket 1 logged errors %h, ERR_UNDECODABLE alone expected",
                          limit, errors[1]));
      for (int s = 0; s < NumSockets; s++)
        if (tunnel[s] < 0)
          problem($sformatf("UNDEC_LIMIT %0d: socket %0d sent no tunnel header for plane 0 within %0d cycles of the kill at %0d",
                            limit, s, TunnelBound, killed));

      // revive, plane 0 up on both sides, stream 0 home
      revive_plane(0);
      start = cycle;
      up_at = -1;
      while (up_at < 0 && cycle - start < LinkBound) begin
        read_status(0, status[0]);
        read_status(1, status[1]);
        if (status[0][0] && status[1][0]) up_at = cycle;
      end
      if (up_at < 0) begin
        problem($sformatf("UNDEC_LIMIT %0d: plane 0 not up on both sides %0d cycles after the revive (STATUS %h %h)",
                          limit, LinkBound, status[0], status[1]));
      end else begin
        wait_map_home(LimitHomeBound, home_at);
        $display("UNDEC_LIMIT %0d: plane 0 revived at %0d, up on both sides at %0d, stream 0 home at %0d",
                 limit, start, up_at, home_at);
        if (home_at < 0)
          problem($sformatf("UNDEC_LIMIT %0d: stream 0 not back on plane 0 on both sides %0d cycles after plane 0 came up at %0d",
                            limit, LimitHomeBound, up_at));
      end
      check_socket_errors(0, LimitErrorsA, $sformatf("UNDEC_LIMIT %0d after the restore", limit));
      check_socket_errors(1, LimitErrorsB, $sformatf("UNDEC_LIMIT %0d after the restore", limit));
      if (problems.size() > 0 || ref_model.errors != 0) break;
    end

    $display("UNDEC_LIMIT %0d to %0d step %0d: %0d rounds below the window (own limit), %0d in it (at%s), %0d above (report)",
             first, last, step, below, hits, hits == 0 ? " none" : hit_values, above);

    // the round with the own limit in the cycle of the report
    if (problems.size() == 0 && ref_model.errors == 0) begin
      own_offset = -1;
      report_offset = -1;
      foreach (round_outcome[k]) begin
        if (round_outcome[k] == "own limit") begin
          if (own_offset < 0) own_offset = round_own[k];
          else if (round_own[k] != own_offset)
            problem($sformatf("stimulus: socket 0 trains plane 0 %0d and %0d cycles plus UNDEC_LIMIT after socket 1 when its own limit takes it down",
                              own_offset, round_own[k]));
        end
        if (round_outcome[k] == "report") begin
          if (report_offset < 0) report_offset = round_report[k];
          else if (round_report[k] != report_offset)
            problem($sformatf("stimulus: socket 0 trains plane 0 %0d and %0d cycles after socket 1's report when the report takes it down",
                              report_offset, round_report[k]));
        end
      end
      if (own_offset < 0 || report_offset < 0)
        problem("stimulus: the sweep has no round below or none above the window");
      meets = 0;
      meet_values = "";
      foreach (round_outcome[k]) begin
        if (own_offset < 0 || report_offset < 0) break;
        if (longint'(round_limit[k]) + own_offset != round_lead[k] + report_offset) continue;
        meets++;
        meet_values = {meet_values, $sformatf(" %0d", round_limit[k])};
        if (round_outcome[k] != "both")
          problem($sformatf("UNDEC_LIMIT %0d: socket 0's own limit fell in the cycle of socket 1's report, and socket 0 logged %s only",
                            round_limit[k], round_outcome[k] == "report" ? "ERR_LINK_DOWN" : "ERR_UNDECODABLE"));
      end
      if (own_offset >= 0 && report_offset >= 0 && meets == 0)
        problem("stimulus: no round put socket 0's own limit in the cycle of socket 1's report, the sweep missed its window");
      $display("socket 0 trains plane 0 %0d cycles plus UNDEC_LIMIT after socket 1 on its own limit, %0d after socket 1's report on the report; the two meet at UNDEC_LIMIT%s",
               own_offset, report_offset, meets == 0 ? " none of the sweep" : meet_values);
    end

    // light traffic, then the usual end checks
    reg_write(0, thc_top_off_undec_limit(), 32'(thc_top_undec_limit_reset()));
    clear_interrupts();
    if (problems.size() > 0) ft_drain("after the sweep");
    repeat (3_000) @(posedge clk);
    close_failover('0);
  endtask
