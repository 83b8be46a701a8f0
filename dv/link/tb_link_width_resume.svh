// =============================================================================
// tb_link_width_resume.svh : change of width during the resume replay
// =============================================================================

  // ===========================================================================
  // Switch-point model of a resumed link, a to b direction
  // ===========================================================================

  // The count of numbers never sent is the bench's own. It starts at zero
  // with the llr reset and runs on across a resumed link, and a sequenced
  // flit is new only when it carries that number. Every flit a hands to its
  // lane is checked against the map of the handshake on the lane control's
  // flit map, on the width it takes on the wire and on the lanes themselves.
  typedef enum int unsigned {
    ResumeNone,
    ResumeWait,
    ResumeSwitch
  } resume_state_e;

  localparam int unsigned ResumeLatency = 2;

  bit              resume_watch       = 1'b0;
  resume_state_e   resume_state       = ResumeNone;
  lane_map_t       resume_old_map     = LaneMapStraight;
  lane_map_t       resume_new_map     = LaneMapStraight;
  seq_t            resume_next        = '0;
  seq_t            resume_s1          = '0;
  bit              resume_link_start  = 1'b1;
  bit              resume_seq_pending = 1'b0;
  bit              resume_seq_replay  = 1'b0;
  longint unsigned resume_go_cycle    = 0;
  longint unsigned resume_s1_cycle    = 0;
  int unsigned     resume_changes     = 0;
  int unsigned     resume_held        = 0;
  int unsigned     resume_replays     = 0;
  int unsigned     resume_after       = 0;
  int unsigned     resume_checked     = 0;
  int unsigned     resume_wire        = 0;
  int unsigned     resume_misses      = 0;
  bit              resume_half_due    = 1'b0;
  bit              resume_full_due    = 1'b0;
  longint unsigned resume_take_cycle  = 0;

  // flits taken in the last cycles, index k taken k + 1 cycles before the
  // cycle that reads it
  bit              resume_took     [ResumeLatency+1];
  payload_t        resume_flit     [ResumeLatency+1];
  lane_map_t       resume_want     [ResumeLatency+1];
  longint unsigned resume_when     [ResumeLatency+1];

  function automatic void resume_miss(string message);
    resume_misses++;
    if (resume_misses <= 20) fail(message);
  endfunction

  // lanes of one cycle against the flit's code under a map
  function automatic bit resume_lanes_match(phy_word_t lanes, lane_map_t map, payload_t flit,
                                            bit second);
    code_word_t  code;
    int unsigned lane;
    code = reference_code(flit);
    if (map.half) return half_match(lanes, map, code, second);
    for (int c = 0; c < NumCols; c++) begin
      lane = (map.spare_used && c == int'(map.spare_col)) ? SpareLane : c;
      if (lanes[lane] !== code[c]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string resume_flit_text(payload_t flit);
    return flit.ctrl.seqd ? $sformatf("sequenced flit %0d", flit.ctrl.seq) :
                            $sformatf("idle flit (seq field %0d)", flit.ctrl.seq);
  endfunction

  always @(posedge clk) begin
    logic      take;
    payload_t  flit;
    lane_map_t want;
    seq_t      next_after;
    bit        fresh;
    bit        later;

    take = u_a.llr_rst_n && u_a.llr_tx_valid && u_a.lane_tx_ready;
    flit = u_a.llr_tx_payload;

    // wire of the flits taken two and three cycles ago
    if (resume_watch && resume_took[ResumeLatency-1]) begin
      resume_wire++;
      if (!resume_lanes_match(u_a.lane_tx, resume_want[ResumeLatency-1],
                              resume_flit[ResumeLatency-1], 1'b0)) begin
        resume_miss($sformatf("%s taken at %0d: lane_tx_o differs from its code under %s",
                              resume_flit_text(resume_flit[ResumeLatency-1]),
                              resume_when[ResumeLatency-1],
                              map_text(resume_want[ResumeLatency-1])));
      end
    end
    if (resume_watch && resume_took[ResumeLatency] && resume_want[ResumeLatency].half) begin
      if (!resume_lanes_match(u_a.lane_tx, resume_want[ResumeLatency], resume_flit[ResumeLatency],
                              1'b1)) begin
        resume_miss($sformatf("%s taken at %0d: second cycle differs from its code under %s",
                              resume_flit_text(resume_flit[ResumeLatency]),
                              resume_when[ResumeLatency], map_text(resume_want[ResumeLatency])));
      end
    end

    // width of the flit taken one cycle earlier
    if (resume_watch && resume_half_due && u_a.lane_tx_ready !== 1'b0) begin
      resume_miss($sformatf("flit taken at %0d was due in half width and left in one cycle",
                            resume_take_cycle));
    end
    if (resume_watch && resume_full_due && u_a.lane_tx_ready !== 1'b1) begin
      resume_miss($sformatf("flit taken at %0d was due in full width and took two cycles",
                            resume_take_cycle));
    end
    resume_half_due = 1'b0;
    resume_full_due = 1'b0;

    fresh      = take && flit.ctrl.seqd && (flit.ctrl.seq == resume_next);
    next_after = fresh ? seq_t'(resume_next + 1'b1) : resume_next;
    want       = resume_old_map;

    // first flit of each link, and the first sequenced one of a resumed link
    if (take && resume_link_start) begin
      if (resume_watch) begin
        $display("%0d: first flit of the resumed link is %s, %0d never sent, %0d outstanding",
                 cycle, resume_flit_text(flit), resume_next, sb_ab.outstanding());
      end
      // the first flit was composed before the edge, idle with the kept number
      if (resume_watch && flit.ctrl.seqd) begin
        fail($sformatf("first flit of the resumed link is sequenced flit %0d, not idle",
                       flit.ctrl.seq));
      end else if (resume_watch && flit.ctrl.seq != resume_next) begin
        fail($sformatf("first idle flit of the resumed link carries seq %0d, %0d never sent",
                       flit.ctrl.seq, resume_next));
      end
    end
    if (take && flit.ctrl.seqd && resume_seq_pending) begin
      resume_seq_pending = 1'b0;
      resume_seq_replay  = !fresh;
      $display("%0d: first sequenced flit of the resumed link is %0d, %s", cycle, flit.ctrl.seq,
               fresh ? "new" : $sformatf("a replay (%0d never sent)", resume_next));
    end

    if (!resume_watch) begin
      resume_state   = ResumeNone;
      resume_old_map = u_a.tx_map;
    end else if (take) begin
      if (!fresh && flit.ctrl.seqd) resume_replays++;

      if (resume_state == ResumeWait && flit.ctrl.lane_code == LaneCodeW'(LC_GO)) begin
        if (resume_go_cycle == 0) resume_go_cycle = cycle;
        if (fresh) begin
          resume_s1       = flit.ctrl.seq;
          resume_s1_cycle = cycle;
          resume_state    = ResumeSwitch;
          $display("%0d: S-1 is flit %0d, after %0d replays with LC_GO", cycle, resume_s1,
                   resume_held);
        end else if (flit.ctrl.seqd) begin
          resume_held++;
        end
      end else if (resume_state == ResumeSwitch) begin
        later = !flit.ctrl.seqd || ((seq_t'(flit.ctrl.seq - resume_s1) != '0) &&
                                    (seq_t'(flit.ctrl.seq - resume_s1) <
                                     seq_t'(next_after - resume_s1)));
        if (flit.ctrl.seqd && flit.ctrl.seq == resume_s1 &&
            flit.ctrl.lane_code != LaneCodeW'(LC_GO)) begin
          fail("a copy of S-1 left without LC_GO, which this case does not provoke");
        end
        if (later) begin
          want = resume_new_map;
          resume_after++;
        end
      end

      resume_checked++;
      if (u_a.u_lane.u_ctl.tx_flit_map_o != want) begin
        resume_miss($sformatf("%s (S-1 %s, %0d never sent) left under %s, wanted %s",
                              resume_flit_text(flit),
                              (resume_state == ResumeSwitch) ?
                                  $sformatf("%0d", resume_s1) : "not sent",
                              next_after, map_text(u_a.u_lane.u_ctl.tx_flit_map_o),
                              map_text(want)));
      end
      resume_half_due   = want.half;
      resume_full_due   = !want.half;
      resume_take_cycle = cycle;
    end

    for (int k = ResumeLatency; k > 0; k--) begin
      resume_took[k] = resume_took[k-1];
      resume_flit[k] = resume_flit[k-1];
      resume_want[k] = resume_want[k-1];
      resume_when[k] = resume_when[k-1];
    end
    resume_took[0] = resume_watch && take;
    resume_flit[0] = flit;
    resume_want[0] = want;
    resume_when[0] = cycle;

    // codes from b, after the flit of this cycle
    if (resume_watch && u_a.lc_rx_valid) begin
      if (resume_state == ResumeNone && u_a.lc_rx >= LaneCodeW'(LC_HALF_BASE) &&
          u_a.lc_rx <= LaneCodeW'(LcHalfLast)) begin
        resume_new_map          = resume_old_map;
        resume_new_map.half     = 1'b1;
        resume_new_map.half_bad = LaneIdxW'(u_a.lc_rx - LaneCodeW'(LC_HALF_BASE));
        resume_state            = ResumeWait;
        $display("%0d: a receives %s", cycle, map_text(resume_new_map));
      end else if (resume_state == ResumeWait && u_a.lc_rx == LaneCodeW'(LC_ACK)) begin
        fail("LC_ACK before a sent S-1");
      end else if (resume_state == ResumeSwitch && u_a.lc_rx == LaneCodeW'(LC_ACK)) begin
        resume_changes++;
        resume_old_map = resume_new_map;
        resume_state   = ResumeNone;
        $display("%0d: change done, a transmits %s", cycle, map_text(resume_old_map));
      end
    end

    // the count restarts only with the llr
    resume_next       = next_after;
    resume_link_start = resume_link_start ? !take : !u_a.llr_tx_valid;
    if (!u_a.llr_rst_n) resume_next = '0;
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  // request delays after b's first flit of the resumed link, in cycles
  localparam int unsigned ResumeRounds = 8;
  localparam int unsigned ResumeOffsets[ResumeRounds] = '{0, 12, 24, 36, 48, 60, 72, 84};

  // Column 3 is on the spare both ways from training. In each round the a to
  // b direction dies with flits outstanding and comes back through training
  // with both sides kept, so a's link starts with the go-back-N replay from
  // b's last good number. b's detector is made to name lane 9 some cycles
  // after the link is up, so b asks for half width while a still replays.
  task automatic test_width_resume();
    int unsigned     windows[ResumeRounds];
    int unsigned     hits;
    int unsigned     total;
    int unsigned     downs;
    int unsigned     checked_start;
    int unsigned     replays_start;
    longint unsigned start;
    longint unsigned up_cycle;

    spare_code_check = 1'b1;
    u_ab.set_fault(FaultOnes, WidthSpareLane, 1_000_000);
    u_ba.set_fault(FaultOnes, WidthSpareLane, 1_000_000);
    hits  = 0;
    total = 0;

    for (int round = 0; round < ResumeRounds; round++) begin
      power_up(1'b0, 4);
      traffic(100, PatternRandom);
      settle();
      tick(1000 + 37 * round);
      if (!(u_b.rx_map.spare_used && u_b.rx_map.spare_col == LaneIdxW'(WidthSpareLane))) begin
        fail($sformatf("column %0d not on the spare after training: %s", WidthSpareLane,
                       map_text(u_b.rx_map)));
        return;
      end

      // Zeros from a fail only the CRC at b, so b stays up and keeps
      // acknowledging what it delivered. a fills its window with flits that
      // b never delivers and goes down at its replay limit. b goes down on
      // a's training blocks once the plane is back.
      downs = u_a.n_link_down + u_b.n_link_down;
      u_ab.kill(KillZero);
      start = cycle;
      $display("%0d: round %0d, plane a to b killed, %0d flits outstanding", cycle, round,
               sb_ab.outstanding());
      wait_down("a", u_a.n_link_down, FarDownBound, start);
      tick(2 * Delay);
      $display("%0d: %0d flits outstanding a to b", cycle, sb_ab.outstanding());
      resume_watch       = 1'b1;
      resume_seq_pending = 1'b1;
      resume_go_cycle    = 0;
      resume_held        = 0;
      checked_start      = resume_checked;
      replays_start      = resume_replays;
      u_ab.revive();
      start = cycle;
      wait_down("b", u_b.n_link_down, NearDownBound, start);
      wait_up("resume");
      downs += 2;
      if (u_a.n_link_down + u_b.n_link_down != downs) begin
        fail($sformatf("round %0d: %0d link-downs for one kill", round,
                       u_a.n_link_down + u_b.n_link_down - downs + 2));
      end

      // b takes a request only once flits from a arrive
      start = cycle;
      while (u_b.lane_rx_valid !== 1'b1) begin
        if (cycle - start > 4 * Delay) begin
          fail($sformatf("round %0d: no flit from a at b after the resume", round));
          return;
        end
        @(posedge clk);
      end
      up_cycle = cycle;
      if (u_a.n_cleanup + u_b.n_cleanup != 0) begin
        fail("peer-lost cleanup after a plane kill, the link did not resume");
        return;
      end

      // request at the round's offset
      tick(ResumeOffsets[round]);
      @(negedge clk);
      force u_b.u_lane.u_health.suspect_valid_o = 1'b1;
      force u_b.u_lane.u_health.suspect_lane_o = LaneIdxW'(WidthHalfLane);
      force u_b.u_lane.u_health.suspect_vec_o = lane_vec_t'(1) << WidthHalfLane;
      @(negedge clk);
      release u_b.u_lane.u_health.suspect_valid_o;
      release u_b.u_lane.u_health.suspect_lane_o;
      release u_b.u_lane.u_health.suspect_vec_o;
      $display("%0d: b asks for half width without lane %0d, %0d cycles after its first flit",
               cycle, WidthHalfLane, cycle - up_cycle);

      start = cycle;
      while (!(resume_changes == round + 1 && u_b.rx_map.half && u_a.tx_map == u_b.rx_map)) begin
        if (cycle - start > StallBound) begin
          fail($sformatf("round %0d: change of width not finished, b receives %s, a transmits %s",
                         round, map_text(u_b.rx_map), map_text(u_a.tx_map)));
          resume_watch = 1'b0;
          return;
        end
        @(posedge clk);
      end
      tick(200);
      resume_watch = 1'b0;

      windows[round] = resume_held;
      total += windows[round];
      if (windows[round] != 0) hits++;
      $display("round %0d: offset %0d, LC_GO from cycle %0d, S-1 %0d at cycle %0d", round,
               ResumeOffsets[round], resume_go_cycle - up_cycle, resume_s1,
               resume_s1_cycle - up_cycle);
      $display("round %0d: %0d replays, %0d of them with LC_GO before S-1, %0d flits checked",
               round, resume_replays - replays_start, windows[round],
               resume_checked - checked_start);
      if (!resume_seq_replay) begin
        fail($sformatf("round %0d: the resumed link did not start with a replay", round));
      end
      if (u_a.n_link_down + u_b.n_link_down != downs) begin
        fail($sformatf("round %0d: %0d link-downs after the resume", round,
                       u_a.n_link_down + u_b.n_link_down - downs));
      end

      drain();
      if (u_a.tx_map != u_b.rx_map) fail("a transmit map and b receive map differ");
      if (u_b.tx_map != u_a.rx_map) fail("b transmit map and a receive map differ");
    end

    $display("%0d changes, %0d flits checked, %0d on the wire, %0d after S-1 before the ACK",
             resume_changes, resume_checked, resume_wire, resume_after);
    $display("%0d flits under another map than the handshake gives", resume_misses);
    $display("replays with LC_GO before S-1: %0d in %0d of %0d rounds", total, hits, ResumeRounds);
    if (resume_changes != ResumeRounds) begin
      fail($sformatf("%0d changes of width, %0d wanted", resume_changes, ResumeRounds));
    end
    if (total == 0) fail("no replay of a resumed link was sent with LC_GO before S-1");
    if (resume_after == 0) fail("no flit after S-1 was sent before an ACK");
    expect_delivered(1000);
  endtask
