// =============================================================================
// tb_top_park_cases.svh : plane 0 lost as plane 1 links
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  // Gap from plane 1's go block to plane 0's first training block at each
  // socket's PHY, swept one cycle a round. The rounds of the last two gaps
  // without a plane-0 report are then run again ParkRepeats times each.
  localparam int          ParkGapFirst   = -4;
  localparam int          ParkGapLast    = 4;
  localparam int unsigned ParkRepeats    = 4;

  // The homes answer soon, so that requests leave the dies at a high rate
  localparam int unsigned ParkHomeLatency = 8;

  // A short undecodable run takes plane 0 down soon enough after the cut
  // that the cut can follow the peer's first ack_seen block on plane 1,
  // from which the go block follows by a fixed time.
  localparam int unsigned ParkUndecLimit = 16;

  // The calibration round cuts plane 0 this long after plane 1's go blocks
  localparam longint      ParkLateCut    = 1_000;

  localparam longint      ParkLead       = 1_000;
  localparam longint      ParkStepBound  = 20_000;
  localparam longint      ParkNoGap      = 1_000_000;

  // ===========================================================================
  // Probes at the PHY
  // ===========================================================================

  bit     park_armed;
  bit     park_training    [NumSockets][NumPlanes];
  longint park_ack_at      [NumSockets];
  longint park_go_at       [NumSockets];
  longint park_down_at     [NumSockets];
  longint park_report_at   [NumSockets];
  longint park_tunnel_at   [NumSockets];
  seq_t   park_tunnel_good [NumSockets];
  seq_t   park_tunnel_last [NumSockets];

  initial park_armed = 1'b0;

  function automatic void park_arm();
    for (int s = 0; s < NumSockets; s++) begin
      for (int p = 0; p < NumPlanes; p++) park_training[s][p] = is_training(phy_tx[s][p]);
      park_ack_at[s] = -1;
      park_go_at[s] = -1;
      park_down_at[s] = -1;
      park_report_at[s] = -1;
      park_tunnel_at[s] = -1;
    end
    park_armed = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (park_armed) begin
      for (int s = 0; s < NumSockets; s++) begin
        payload_t payload;

        // plane 1's first ack_seen block (bit 21) and go block on lane 0
        if (park_ack_at[s] < 0 && phy_tx[s][1][0][15:0] == TrainMarker && phy_tx[s][1][0][21])
          park_ack_at[s] = cycle;
        if (park_go_at[s] < 0 && phy_tx[s][1][0][15:0] == ~TrainMarker) park_go_at[s] = cycle;

        // plane 0's first training block
        if (park_down_at[s] < 0 && is_training(phy_tx[s][0]) && !park_training[s][0])
          park_down_at[s] = cycle;
        for (int p = 0; p < NumPlanes; p++)
          if (is_training(phy_tx[s][p]) || phy_tx[s][p] != '0)
            park_training[s][p] = is_training(phy_tx[s][p]);

        // plane-0 report and tunnel header on plane 1
        if (phy_tx[s][1] == '0 || is_training(phy_tx[s][1])) continue;
        payload = flit_payload(phy_tx[s][1]);
        if (!payload.ctrl.seqd) continue;
        for (int slot = 0; slot < NumHdrSlots; slot++) begin
          hdr_t header;
          header = payload.slots.hdr[slot];
          if (header.mtype != MSG_PLANE_DOWN || header.body.pdown.plane != 1'b0) continue;
          if (!header.body.pdown.tunnel && park_report_at[s] < 0) park_report_at[s] = cycle;
          if (header.body.pdown.tunnel && header.body.pdown.outage == '0 && slot == 0 &&
              park_tunnel_at[s] < 0) begin
            park_tunnel_at[s] = cycle;
            park_tunnel_good[s] = header.body.pdown.last_good;
            park_tunnel_last[s] = header.body.pdown.tunnel_last;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Steps
  // ===========================================================================

  function automatic logic [1:0] park_map(logic [31:0] status);
    return 2'(field(status, thc_top_status_stream_plane_mask(), thc_top_status_stream_plane_shift()));
  endfunction

  // plane 0 from the peer of socket s
  function automatic void park_cut(int unsigned s);
    if (s == 0) u_bp_p0_ba.kill(KillNoise);
    else u_bp_p0_ab.kill(KillNoise);
  endfunction

  // both sockets show the planes, the stream map and no recovery
  task automatic park_wait_state(input logic [1:0] planes, input logic [1:0] map,
                                 input string what);
    logic [31:0] status [NumSockets];
    longint start;
    bit done;
    start = cycle;
    done = 1'b0;
    while (!done && cycle - start < ParkStepBound) begin
      for (int s = 0; s < NumSockets; s++) read_status(s, status[s]);
      done = 1'b1;
      for (int s = 0; s < NumSockets; s++)
        if (status[s][1:0] != planes || park_map(status[s]) != map ||
            (status[s] & 32'(thc_top_status_recovering_mask())) != 0) done = 1'b0;
      if (!done) repeat (50) @(posedge clk);
    end
    if (!done) begin
      count_model_errors();
      problem($sformatf("%s: STATUS %h and %h after %0d cycles, planes %b, stream map %b and no recovery expected",
                        what, status[0], status[1], ParkStepBound, planes, map));
      park_stop(what);
    end
  endtask

  // traffic stopped, and what the dies still wait for
  task automatic park_stop(input string what);
    longint start;
    traffic(1'b0);
    start = cycle;
    while (open_total() != 0 && cycle - start < 2 * ReadBound) @(posedge clk);
    $display("%s: %0d transactions open %0d cycles after traffic stopped", what, open_total(),
             cycle - start);
    report_state();
    ref_model.report_flight(10);
    count_model_errors();
    finish_test(problems[0]);
  endtask

  // One round: plane 1 lost and recovered from, plane 1 back, plane 0 cut
  // into each socket at a cycle after the peer's first ack_seen block on
  // plane 1 (after its go block in the calibration round), then plane 0
  // back, both streams home and a drain.
  task automatic park_round(input string name, input bit late, input longint cut_after [NumSockets],
                            output longint gap [NumSockets], output bit reported [NumSockets]);
    longint revived;
    longint cut_at [NumSockets];
    longint start;

    kill_plane(1, 1'b0);
    park_wait_state(2'b01, 2'b00, {name, ", plane 1 lost"});
    repeat (ParkLead) @(posedge clk);

    park_arm();
    revive_plane(1);
    revived = cycle;
    start = cycle;
    while ((late ? (park_go_at[0] < 0 || park_go_at[1] < 0) :
                   (park_ack_at[0] < 0 || park_ack_at[1] < 0)) && cycle - start < ResumeWait)
      @(posedge clk);
    for (int s = 0; s < NumSockets; s++) begin
      longint from;
      from = late ? park_go_at[s] : park_ack_at[1-s];
      cut_at[s] = from < 0 ? -1 : from + cut_after[s];
      if (from < 0 || cut_at[s] < cycle) begin
        problem($sformatf("stimulus: %s: plane 1 of socket %0d sent its first ack_seen block at %0d and go block at %0d, cut due at %0d at %0d",
                          name, late ? s : 1 - s, park_ack_at[late ? s : 1 - s],
                          park_go_at[late ? s : 1 - s], cut_at[s], cycle));
        finish_test(problems[0]);
      end
    end
    while (cycle < cut_at[0] || cycle < cut_at[1]) begin
      for (int s = 0; s < NumSockets; s++) if (cycle == cut_at[s]) park_cut(s);
      @(posedge clk);
    end
    for (int s = 0; s < NumSockets; s++) if (cycle == cut_at[s]) park_cut(s);

    // plane 1 up on both sides and both tunnels of plane 0 sent
    start = cycle;
    while ((park_tunnel_at[0] < 0 || park_tunnel_at[1] < 0 || park_go_at[0] < 0 ||
            park_go_at[1] < 0) && cycle - start < ResumeWait) @(posedge clk);
    repeat (Settle) @(posedge clk);
    park_armed = 1'b0;
    for (int s = 0; s < NumSockets; s++) begin
      gap[s] = (park_go_at[s] < 0 || park_down_at[s] < 0) ? ParkNoGap : park_down_at[s] - park_go_at[s];
      reported[s] = park_report_at[s] >= 0;
    end
    for (int s = 0; s < NumSockets; s++)
      $display("%s: socket %0d: plane 1 revived at %0d, first ack_seen at %0d, go block at %0d; plane 0 cut at %0d, training at %0d (%0d after the go block); plane-0 report on plane 1 at %0d, tunnel header at %0d (last_good %0d, tunnel_last %0d)",
               name, s, revived, park_ack_at[s], park_go_at[s], cut_at[s], park_down_at[s],
               park_down_at[s] - park_go_at[s], park_report_at[s], park_tunnel_at[s],
               park_tunnel_good[s], park_tunnel_last[s]);
    for (int s = 0; s < NumSockets; s++)
      if (park_go_at[s] < 0 || park_down_at[s] < 0 || park_tunnel_at[s] < 0)
        problem($sformatf("%s: socket %0d showed go block %0d, plane 0 training %0d, tunnel header %0d",
                          name, s, park_go_at[s], park_down_at[s], park_tunnel_at[s]));

    // plane 0 back, both streams home, then a drain
    revive_plane(0);
    park_wait_state(2'b11, 2'b10, {name, ", plane 0 back"});
    traffic(1'b0);
    start = cycle;
    while (open_total() != 0 && cycle - start < 2 * ReadBound) @(posedge clk);
    if (open_total() != 0) begin
      count_model_errors();
      problem($sformatf("%s: %0d transactions still open %0d cycles after plane 0 came back",
                        name, open_total(), 2 * ReadBound));
      park_stop(name);
    end
    traffic(1'b1);
  endtask

  // ===========================================================================
  // Sweep
  // ===========================================================================

  // Plane 1 is lost and recovered from, so both streams ride plane 0. When
  // plane 1 trains again, plane 0 is cut into each socket at a cycle taken
  // from the peer's first ack_seen block on plane 1, so that plane 0's first
  // training block falls a swept gap before or after plane 1's go block at
  // that socket's PHY. The dies send stream-0 requests and home snoops
  // whenever they hold credits, and the reference model checks the order
  // of each stream's requests and of its snoops at both dies.
  //
  // A socket that takes plane 0 down with plane 1 up reports it on plane 1,
  // and one that has no plane up does not, so the largest gap without a
  // report is the last at which plane 1 had not linked before plane 0 went
  // down at that socket. The fixed delays from the plane-down to the
  // training block and from the link-up to the go block are not known at
  // the ports, so the window is that gap and the one below it, both of
  // which must be met at both sockets in one round.
  task automatic test_park_meets_link();
    int first;
    int last;
    int repeats;
    longint cut_after [NumSockets];
    longint lead [NumSockets];
    longint trip [NumSockets];
    longint gap [NumSockets];
    bit reported [NumSockets];
    longint round_gap [NumSockets][$];
    bit round_reported [NumSockets][$];
    longint meet [NumSockets];
    longint quiet_high [NumSockets];
    longint loud_low [NumSockets];
    int unsigned in_window [2];
    string name;
    if (!$value$plusargs("park_first=%d", first)) first = ParkGapFirst;
    if (!$value$plusargs("park_last=%d", last)) last = ParkGapLast;
    if (!$value$plusargs("park_repeats=%d", repeats)) repeats = ParkRepeats;

    reset_full_traffic();
    ref_model.check_snoop_order = 1'b1;
    wait_link(2'b11, LinkBound);
    write_both(thc_top_off_undec_limit(), ParkUndecLimit);
    run_full_traffic();
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].only_stream = 0;
      homes[s].snoop_pct = 100;
      homes[s].latency = ParkHomeLatency;
    end

    // calibration: cut to training, and the peer's first ack_seen to go block
    cut_after = '{ParkLateCut, ParkLateCut};
    park_round("calibration", 1'b1, cut_after, gap, reported);
    for (int s = 0; s < NumSockets; s++) begin
      lead[s] = park_down_at[s] - (park_go_at[s] + ParkLateCut);
      trip[s] = park_go_at[s] - park_ack_at[1-s];
      $display("calibration: socket %0d trains plane 0 %0d cycles after the cut, and sends its go block on plane 1 %0d cycles after socket %0d's first ack_seen block",
               s, lead[s], trip[s], 1 - s);
      if (!reported[s])
        problem($sformatf("calibration: socket %0d sent no plane-0 report on plane 1 for a cut %0d cycles after plane 1's go block",
                          s, ParkLateCut));
    end

    // the sweep
    for (int target = first; target <= last && problems.size() == 0 && ref_model.errors == 0;
         target++) begin
      name = $sformatf("gap %0d", target);
      for (int s = 0; s < NumSockets; s++) cut_after[s] = trip[s] - lead[s] + target;
      park_round(name, 1'b0, cut_after, gap, reported);
      for (int s = 0; s < NumSockets; s++) begin
        round_gap[s].push_back(gap[s]);
        round_reported[s].push_back(reported[s]);
      end
    end

    // the report boundary at each socket
    for (int s = 0; s < NumSockets; s++) begin
      quiet_high[s] = -ParkNoGap;
      loud_low[s] = ParkNoGap;
      foreach (round_gap[s][k]) begin
        if (round_gap[s][k] == ParkNoGap) continue;
        if (!round_reported[s][k] && round_gap[s][k] > quiet_high[s]) quiet_high[s] = round_gap[s][k];
        if (round_reported[s][k] && round_gap[s][k] < loud_low[s]) loud_low[s] = round_gap[s][k];
      end
      meet[s] = quiet_high[s];
      $display("socket %0d: plane-0 reports in the rounds with a gap of %0d or more, none up to %0d",
               s, loud_low[s], quiet_high[s]);
    end
    if (problems.size() == 0 && ref_model.errors == 0) begin
      for (int s = 0; s < NumSockets; s++) begin
        if (quiet_high[s] == -ParkNoGap || loud_low[s] == ParkNoGap)
          problem($sformatf("stimulus: socket %0d has no round with and none without a plane-0 report between gaps %0d and %0d",
                            s, first, last));
        else if (loud_low[s] != quiet_high[s] + 1)
          problem($sformatf("stimulus: socket %0d reported plane 0 at a gap of %0d and not at %0d",
                            s, loud_low[s], quiet_high[s]));
      end
    end

    // the window again, the two gaps in turn
    for (int n = 0; n < 2 * repeats && problems.size() == 0 && ref_model.errors == 0; n++) begin
      int below;
      below = n % 2;
      name = $sformatf("window %0d, %0d below the last gap without a report", n, below);
      for (int s = 0; s < NumSockets; s++) cut_after[s] = trip[s] - lead[s] + meet[s] - below;
      park_round(name, 1'b0, cut_after, gap, reported);
      for (int s = 0; s < NumSockets; s++) begin
        round_gap[s].push_back(gap[s]);
        round_reported[s].push_back(reported[s]);
      end
    end

    // rounds with both sockets in the window
    in_window = '{0, 0};
    foreach (round_gap[0][k]) begin
      for (int below = 0; below < 2; below++) begin
        if (round_gap[0][k] == meet[0] - below && round_gap[1][k] == meet[1] - below) begin
          in_window[below]++;
          if (round_reported[0][k] || round_reported[1][k])
            problem($sformatf("round %0d: a plane-0 report in a round of the window", k));
        end
      end
    end
    $display("rounds with both sockets at the last gap without a report: %0d, one below it: %0d",
             in_window[0], in_window[1]);
    if (problems.size() == 0 && ref_model.errors == 0 && (in_window[0] == 0 || in_window[1] == 0))
      problem("stimulus: the sweep did not put both sockets in the window in one round");
    close_failover(FailoverErrors);
  endtask
