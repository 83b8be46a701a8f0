// =============================================================================
// tb_top_storm_cases.svh : random storm of plane events under traffic
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  // Storm length by default, and the longest time the bench keeps both
  // planes cut. Both stay far below the reset PEER_LOST_TIME of 262,144.
  localparam longint      StormCycles     = 60_000;
  localparam longint      StormBothMax    = 15_000;
  localparam longint      StormPeerLost   = 262_144;

  // SNP_TIMEOUT above the whole storm and its drain, so no snoop is retried
  // and every snoop answer is owed exactly once (20-bit field).
  localparam int unsigned StormSnpTimeout = 1_000_000;

  // Silence allowed while planes are cut, and after the storm.
  localparam longint      StormStall      = 40_000;
  localparam longint      StormQuietStall = 20_000;

  // A restore that misses both waits is tried again 2,048 cycles later.
  localparam longint      StormHomeBound  = 5 * 2_048;
  localparam longint      StormAfter      = 5_000;

  // Bursts of noise shorter than UNDEC_LIMIT force replays only, longer
  // ones take the plane down.
  localparam int unsigned StormShortBurst = 40;
  localparam int unsigned StormLongBurst  = 400;
  localparam int unsigned StormTraceMax   = 2_000;

  // Events the storm explains. With no snoop retried, ERR_SNP_TIMEOUT and
  // ERR_STALE_EPOCH are not among them. Noise fails every column, so the
  // lane check may isolate a lane.
  localparam logic [31:0] StormErrors = 32'h1 << ERR_LINK_DOWN | 32'h1 << ERR_UNDECODABLE |
                                        32'h1 << ERR_REPLAY_LIMIT | 32'h1 << ERR_TRAIN |
                                        32'h1 << ERR_LANE_FAULT;

  localparam int unsigned StormWays = 2 * NumPlanes;

  // ===========================================================================
  // Backplane ways
  // ===========================================================================

  // way 2p is plane p from socket 0 to socket 1, way 2p+1 the other way
  function automatic void storm_kill(int unsigned way, int unsigned mode);
    case (way)
      0: u_bp_p0_ab.kill(mode);
      1: u_bp_p0_ba.kill(mode);
      2: u_bp_p1_ab.kill(mode);
      default: u_bp_p1_ba.kill(mode);
    endcase
  endfunction

  function automatic void storm_revive(int unsigned way);
    case (way)
      0: u_bp_p0_ab.revive();
      1: u_bp_p0_ba.revive();
      2: u_bp_p1_ab.revive();
      default: u_bp_p1_ba.revive();
    endcase
  endfunction

  function automatic void storm_drops(int unsigned way, int unsigned ppm);
    case (way)
      0: u_bp_p0_ab.set_drops(ppm);
      1: u_bp_p0_ba.set_drops(ppm);
      2: u_bp_p1_ab.set_drops(ppm);
      default: u_bp_p1_ba.set_drops(ppm);
    endcase
  endfunction

  function automatic string storm_way_name(int unsigned way);
    return $sformatf("plane %0d %s", way / 2, (way % 2 == 0) ? "A to B" : "B to A");
  endfunction

  // ===========================================================================
  // Event draw
  // ===========================================================================

  // The storm draws from a generator of its own, seeded once from the run's
  // seed, so the schedule does not depend on the traffic's draws.
  logic [31:0] storm_state;

  function automatic int unsigned storm_draw();
    storm_state ^= storm_state << 13;
    storm_state ^= storm_state >> 17;
    storm_state ^= storm_state << 5;
    return storm_state;
  endfunction

  function automatic int unsigned storm_range(int unsigned low, int unsigned high);
    return low + storm_draw() % (high - low + 1);
  endfunction

  // tens to hundreds of cycles between events mostly
  function automatic longint storm_gap();
    int unsigned pick;
    pick = storm_draw() % 100;
    if (pick < 60) return storm_range(10, 200);
    if (pick < 90) return storm_range(200, 1_000);
    return storm_range(1_000, 4_000);
  endfunction

  // outages from a short cut to one of many thousand cycles
  function automatic longint storm_outage();
    int unsigned pick;
    pick = storm_draw() % 100;
    if (pick < 45) return storm_range(20, 400);
    if (pick < 85) return storm_range(400, 2_500);
    return storm_range(2_500, 12_000);
  endfunction

  // ===========================================================================
  // PHY trace
  // ===========================================================================

  // Training at each transmitter, and the tunnel headers sent, for the
  // case a failing run hands back. Void and empty items are counted.
  bit          storm_armed;
  bit          storm_trace_all;
  bit          storm_training [NumSockets][NumPlanes];
  int unsigned storm_lines;
  int unsigned storm_links [NumPlanes];
  longint unsigned storm_voids   [NumSockets][NumPlanes];
  longint unsigned storm_empties [NumSockets][NumPlanes];
  longint unsigned storm_headers [NumSockets][NumPlanes];

  // +storm_dump_from and +storm_dump_to print every sequenced flit sent
  // between the two cycles, for the hand-back of a failing run
  longint storm_dump_from;
  longint storm_dump_to;

  initial begin
    storm_armed = 1'b0;
    storm_trace_all = $test$plusargs("storm_trace");
    if (!$value$plusargs("storm_dump_from=%d", storm_dump_from)) storm_dump_from = -1;
    if (!$value$plusargs("storm_dump_to=%d", storm_dump_to)) storm_dump_to = -1;
  end

  function automatic void storm_dump(int unsigned s, int unsigned p, payload_t payload);
    string text;
    int unsigned txns;
    hdr_t header;
    header = payload.slots.hdr[0];
    txns = 0;
    for (int slot = 0; slot < NumHdrSlots; slot++)
      if (is_txn(payload.slots.hdr[slot])) txns++;
    text = $sformatf("socket %0d plane %0d seq %0d ack %0d: %0d messages, slot 0 %s", s, p,
                     payload.ctrl.seq, payload.ctrl.ack, txns, header.mtype.name());
    if (header.mtype == MSG_PLANE_DOWN)
      text = {text, $sformatf(" plane %0d tunnel %0d last_good %0d tunnel_last %0d outage %0d",
                              header.body.pdown.plane, header.body.pdown.tunnel,
                              header.body.pdown.last_good, header.body.pdown.tunnel_last,
                              header.body.pdown.outage)};
    $display("dump %0d: %s", cycle, text);
  endfunction

  function automatic void storm_note(string text);
    if (storm_lines >= StormTraceMax && !storm_trace_all) return;
    storm_lines++;
    $display("storm %0d: %s", cycle, text);
  endfunction

  always @(posedge clk) begin
    if (storm_armed) begin
      for (int s = 0; s < NumSockets; s++) begin
        for (int p = 0; p < NumPlanes; p++) begin
          payload_t payload;
          hdr_t     header;
          bit       training;
          training = is_training(phy_tx[s][p]);
          if (training != storm_training[s][p] && phy_tx[s][p] != '0) begin
            storm_training[s][p] = training;
            if (!training && s == 0) storm_links[p]++;
            storm_note($sformatf("socket %0d plane %0d %s", s, p,
                                 training ? "trains" : "sends flits"));
          end
          if (training || phy_tx[s][p] == '0) continue;
          payload = flit_payload(phy_tx[s][p]);
          if (!payload.ctrl.seqd) continue;
          if (cycle >= storm_dump_from && cycle <= storm_dump_to) storm_dump(s, p, payload);
          header = payload.slots.hdr[0];
          if (header.mtype != MSG_PLANE_DOWN || !header.body.pdown.tunnel) continue;
          if (header.body.pdown.outage == 8'hFF) begin
            storm_voids[s][p]++;
            if (storm_trace_all)
              storm_note($sformatf("socket %0d plane %0d seq %0d: void item of plane %0d", s, p,
                                   payload.ctrl.seq, header.body.pdown.plane));
          end else if (header.body.pdown.outage == 8'hFE) begin
            storm_empties[s][p]++;
            if (storm_trace_all)
              storm_note($sformatf("socket %0d plane %0d seq %0d: empty item of plane %0d", s, p,
                                   payload.ctrl.seq, header.body.pdown.plane));
          end else begin
            storm_headers[s][p]++;
            storm_note($sformatf("socket %0d plane %0d seq %0d: tunnel header of plane %0d, last_good %0d, tunnel_last %0d",
                                 s, p, payload.ctrl.seq, header.body.pdown.plane,
                                 header.body.pdown.last_good, header.body.pdown.tunnel_last));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Plane storm
  // ===========================================================================

  // Heavy traffic from both dies while plane events drawn from the seed cut
  // one or both ways of a plane for a drawn outage, bring planes back early,
  // and send bursts of noise or dropped flits, a few tens to a few thousand
  // cycles apart. A link-up often draws a cut soon after it, so tunnels are
  // cut short and nested. After the storm both planes come back, the
  // streams must return home and every transaction must complete once, in
  // stream order, with the right data.
  task automatic test_plane_storm();
    longint      storm_cycles;
    longint      storm_end;
    longint      next_event;
    longint      both_since;
    longint      both_longest;
    longint      home_at;
    bit          cut        [StormWays];
    longint      back_at    [NumPlanes];
    longint      noise_end  [StormWays];
    longint      drops_end  [StormWays];
    longint      link_cut_at;
    int unsigned links_seen [NumPlanes];
    int unsigned counts     [4];
    int unsigned pick;
    int unsigned plane;
    int unsigned way;
    int unsigned mode;
    int unsigned length;

    storm_cycles = StormCycles;
    void'($value$plusargs("storm_cycles=%d", storm_cycles));
    if (storm_cycles + LinkBound >= StormPeerLost)
      finish_test($sformatf("a storm of %0d cycles could reach PEER_LOST_TIME", storm_cycles));
    storm_state = $urandom ^ 32'h5EED_57A1;
    if (storm_state == 0) storm_state = 32'h1;

    reset_full_traffic();
    write_both(thc_top_off_snp_timeout(), StormSnpTimeout);
    ref_model.check_snoop_order = 1'b1;
    ref_model.snoop_span = StormSnpTimeout;
    run_full_traffic();
    stall_limit = StormStall;

    foreach (cut[w]) begin
      cut[w] = 1'b0;
      noise_end[w] = -1;
      drops_end[w] = -1;
    end
    back_at = '{-1, -1};
    counts = '{default: 0};
    storm_lines = 0;
    storm_links = '{0, 0};
    links_seen = '{0, 0};
    link_cut_at = -1;
    foreach (storm_training[s, p]) storm_training[s][p] = 1'b0;
    foreach (storm_voids[s, p]) begin
      storm_voids[s][p] = 0;
      storm_empties[s][p] = 0;
      storm_headers[s][p] = 0;
    end
    storm_armed = 1'b1;
    both_since = -1;
    both_longest = 0;
    storm_end = cycle + storm_cycles;
    next_event = cycle + storm_gap();
    $display("storm from %0d to %0d, SNP_TIMEOUT %0d", cycle, storm_end, StormSnpTimeout);

    while (cycle < storm_end) begin
      @(posedge clk);

      // ends of bursts, unless a cut has taken the way since
      for (int w = 0; w < StormWays; w++) begin
        if (noise_end[w] == cycle) begin
          noise_end[w] = -1;
          if (!cut[w]) begin
            storm_revive(w);
            storm_note($sformatf("%s noise ends", storm_way_name(w)));
          end
        end
        if (drops_end[w] == cycle) begin
          drops_end[w] = -1;
          storm_drops(w, 0);
          storm_note($sformatf("%s drops end", storm_way_name(w)));
        end
      end

      // planes back at the end of their outage, or the first one back when
      // both have been cut for StormBothMax
      if ((cut[0] || cut[1]) && (cut[2] || cut[3])) begin
        if (both_since < 0) both_since = cycle;
        if (cycle - both_since > both_longest) both_longest = cycle - both_since;
        if (cycle - both_since >= StormBothMax) begin
          plane = (back_at[0] <= back_at[1]) ? 0 : 1;
          back_at[plane] = cycle;
        end
      end else begin
        both_since = -1;
      end
      for (int p = 0; p < NumPlanes; p++) begin
        if (back_at[p] == cycle) begin
          back_at[p] = -1;
          cut[2*p] = 1'b0;
          cut[2*p+1] = 1'b0;
          storm_revive(2 * p);
          storm_revive(2 * p + 1);
          counts[1]++;
          storm_note($sformatf("plane %0d works again", p));
        end
      end

      // a link-up draws a cut soon after it half the time
      for (int p = 0; p < NumPlanes; p++) begin
        if (storm_links[p] != links_seen[p]) begin
          links_seen[p] = storm_links[p];
          if (link_cut_at < 0 && storm_draw() % 2 == 0) link_cut_at = cycle + storm_range(5, 300);
        end
      end
      if (link_cut_at == cycle) begin
        link_cut_at = -1;
        next_event = cycle;
        pick = 0;
      end else if (cycle < next_event) begin
        continue;
      end else begin
        pick = storm_draw() % 100;
      end
      next_event = cycle + storm_gap();
      plane = storm_draw() % NumPlanes;

      // a plane cut both ways takes no further cut, and with both planes
      // cut the event brings one back early
      if (cut[2*plane] && cut[2*plane+1]) plane = 1 - plane;
      if (pick < 45 && cut[2*plane] && cut[2*plane+1]) pick = 45;

      if (pick < 45) begin
        // cut of one way or both ways, by zeros or by noise, for an outage
        mode = storm_draw() % 2;
        case (storm_draw() % 4)
          0: way = 2 * plane;
          1: way = 2 * plane + 1;
          default: way = StormWays;
        endcase
        for (int w = 2 * plane; w < 2 * plane + 2; w++) begin
          if ((way == StormWays || way == w) && !cut[w]) begin
            cut[w] = 1'b1;
            storm_kill(w, mode);
          end
        end
        if (back_at[plane] < 0) back_at[plane] = cycle + storm_outage();
        counts[0]++;
        storm_note($sformatf("plane %0d cut %s by %s until %0d", plane,
                             (way == StormWays) ? "both ways" : (way % 2 == 0) ? "A to B" : "B to A",
                             (mode == KillNoise) ? "noise" : "zeros", back_at[plane]));
      end else if (pick < 60) begin
        // a cut plane back early
        if (!(cut[2*plane] || cut[2*plane+1])) plane = 1 - plane;
        if (back_at[plane] > cycle) back_at[plane] = cycle + 1;
      end else if (pick < 85) begin
        // noise on one way, short enough for replays or long enough to take
        // the plane down
        way = 2 * plane + storm_draw() % 2;
        length = (storm_draw() % 2 == 0) ? storm_range(4, StormShortBurst) :
                                           storm_range(80, StormLongBurst);
        if (!cut[way] && noise_end[way] < 0) begin
          storm_kill(way, KillNoise);
          noise_end[way] = cycle + length;
          counts[2]++;
          storm_note($sformatf("%s noise for %0d cycles", storm_way_name(way), length));
        end
      end else begin
        // dropped flits on one way for a while
        way = 2 * plane + storm_draw() % 2;
        length = storm_range(100, 1_000);
        if (drops_end[way] < 0) begin
          storm_drops(way, storm_range(20_000, 200_000));
          drops_end[way] = cycle + length;
          counts[3]++;
          storm_note($sformatf("%s drops flits for %0d cycles", storm_way_name(way), length));
        end
      end
    end

    // every way back and clean
    for (int w = 0; w < StormWays; w++) begin
      storm_revive(w);
      storm_drops(w, 0);
    end
    $display("storm ends at %0d: %0d cuts, %0d planes back, %0d noise bursts, %0d drop bursts, %0d and %0d link-ups of planes 0 and 1 at socket 0, both planes cut for up to %0d cycles",
             cycle, counts[0], counts[1], counts[2], counts[3], storm_links[0], storm_links[1],
             both_longest);
    stall_limit = StormQuietStall;
    wait_link(2'b11, LinkBound);
    wait_map_home(StormHomeBound, home_at);
    if (home_at < 0)
      problem($sformatf("streams not back on their own planes %0d cycles after both planes linked",
                        StormHomeBound));
    repeat (StormAfter) @(posedge clk);
    storm_armed = 1'b0;
    for (int s = 0; s < NumSockets; s++)
      for (int p = 0; p < NumPlanes; p++)
        $display("socket %0d plane %0d sent %0d tunnel headers, %0d void items, %0d empty items (first sends and replays)",
                 s, p, storm_headers[s][p], storm_voids[s][p], storm_empties[s][p]);
    if (counts[0] == 0) problem("the storm cut no plane");
    close_failover(StormErrors);
  endtask
