// =============================================================================
// tb_link_width_turns.svh : changes of width under traffic, map of every flit
// =============================================================================

  // ===========================================================================
  // Switch-point model, a to b direction
  // ===========================================================================

  // The model follows the handshake of the link specification from the codes
  // a receives and the flits a sends. S-1 is the first never-sent sequenced
  // flit that a sends with LC_GO. Flits numbered S-1 or lower keep the old
  // map, later flits and idle flits take the new one, and the ACK ends the
  // change. Every flit a hands to its lane is compared with the map the lane
  // applies and with the width it takes on the wire, one cycle for a full-width
  // flit and two for a half-width one.
  typedef enum int unsigned {
    TurnNone,
    TurnWait,
    TurnSwitch
  } turn_state_e;

  bit              turn_watch       = 1'b0;
  turn_state_e     turn_state       = TurnNone;
  lane_map_t       turn_old_map     = LaneMapStraight;
  lane_map_t       turn_new_map     = LaneMapStraight;
  seq_t            turn_next        = '0;
  seq_t            turn_s1          = '0;
  int unsigned     turn_changes     = 0;
  int unsigned     turn_after       = 0;
  int unsigned     turn_after_idle  = 0;
  int unsigned     turn_checked     = 0;
  int unsigned     turn_misses      = 0;
  bit              turn_half_due    = 1'b0;
  bit              turn_full_due    = 1'b0;
  longint unsigned turn_take_cycle  = 0;

  function automatic void turn_miss(string message);
    turn_misses++;
    if (turn_misses <= 20) fail(message);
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

    // width on the wire of the flit taken one cycle earlier
    if (turn_watch && (turn_half_due || turn_full_due)) begin
      if (turn_half_due && u_a.lane_tx_ready !== 1'b0) begin
        turn_miss($sformatf("flit taken at %0d was due in half width and left in one cycle",
                            turn_take_cycle));
      end
      if (turn_full_due && u_a.lane_tx_ready !== 1'b1) begin
        turn_miss($sformatf("flit taken at %0d was due in full width and took two cycles",
                            turn_take_cycle));
      end
    end
    turn_half_due = 1'b0;
    turn_full_due = 1'b0;

    fresh      = take && flit.ctrl.seqd && (flit.ctrl.seq == turn_next);
    next_after = fresh ? seq_t'(turn_next + 1'b1) : turn_next;

    if (!turn_watch) begin
      turn_state   = TurnNone;
      turn_old_map = u_a.tx_map;
    end else if (take) begin
      want = turn_old_map;

      if (turn_state == TurnWait && fresh && flit.ctrl.lane_code == LaneCodeW'(LC_GO)) begin
        turn_s1    = flit.ctrl.seq;
        turn_state = TurnSwitch;
        $display("%0d: change %0d, S-1 is flit %0d", cycle, turn_changes + 1, turn_s1);
      end else if (turn_state == TurnSwitch) begin
        later = !flit.ctrl.seqd || ((seq_t'(flit.ctrl.seq - turn_s1) != '0) &&
                                    (seq_t'(flit.ctrl.seq - turn_s1) < seq_t'(next_after - turn_s1)));
        if (flit.ctrl.seqd && !later && flit.ctrl.seq == turn_s1 &&
            flit.ctrl.lane_code != LaneCodeW'(LC_GO)) begin
          fail("a copy of S-1 left without LC_GO, which this case does not provoke");
        end
        if (later) begin
          want = turn_new_map;
          turn_after++;
          if (!flit.ctrl.seqd) turn_after_idle++;
        end
      end

      turn_checked++;
      if (u_a.u_lane.u_ctl.tx_flit_map_o != want) begin
        turn_miss($sformatf("%s flit %0d (S-1 %0d, next new %0d) left under %s, wanted %s",
                            flit.ctrl.seqd ? "sequenced" : "idle", flit.ctrl.seq, turn_s1,
                            next_after, map_text(u_a.u_lane.u_ctl.tx_flit_map_o), map_text(want)));
      end
      turn_half_due   = want.half;
      turn_full_due   = !want.half;
      turn_take_cycle = cycle;
    end

    // codes from b, after the flit of this cycle
    if (turn_watch && u_a.lc_rx_valid) begin
      if (turn_state == TurnNone && u_a.lc_rx >= LaneCodeW'(LC_HALF_BASE) &&
          u_a.lc_rx <= LaneCodeW'(LcHalfLast)) begin
        turn_new_map          = turn_old_map;
        turn_new_map.half     = 1'b1;
        turn_new_map.half_bad = LaneIdxW'(u_a.lc_rx - LaneCodeW'(LC_HALF_BASE));
        turn_state            = TurnWait;
      end else if (turn_state == TurnNone && u_a.lc_rx == LaneCodeW'(LC_FULL)) begin
        turn_new_map          = turn_old_map;
        turn_new_map.half     = 1'b0;
        turn_new_map.half_bad = '0;
        turn_state            = TurnWait;
      end else if (turn_state == TurnWait && u_a.lc_rx == LaneCodeW'(LC_ACK)) begin
        fail("LC_ACK before a sent S-1");
      end else if (turn_state == TurnSwitch && u_a.lc_rx == LaneCodeW'(LC_ACK)) begin
        turn_changes++;
        turn_old_map = turn_new_map;
        turn_state   = TurnNone;
        $display("%0d: change %0d done, a transmits %s", cycle, turn_changes,
                 map_text(turn_old_map));
      end
    end

    // the model restarts its count with every link
    turn_next = next_after;
    if (u_a.up && !u_a.up_q) turn_next = '0;
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  localparam int unsigned TurnRounds = 4;

  // Column 3 is on the spare both ways from training. The detector of b is
  // made to name a lane without fault, so b asks for half width without it
  // and, after the check, for full width again. Four rounds on four lanes
  // give eight changes under 70% traffic, which leaves room for idle flits
  // among the sequenced ones.
  task automatic test_width_turns();
    int unsigned     lanes[TurnRounds] = '{9, 5, 14, 1};
    int unsigned     downs;
    longint unsigned start;
    spare_code_check = 1'b1;
    u_ab.set_fault(FaultOnes, WidthSpareLane, 1_000_000);
    u_ba.set_fault(FaultOnes, WidthSpareLane, 1_000_000);
    power_up(1'b0, 4);
    traffic(70, PatternRandom);
    settle();
    tick(1000);
    if (!(u_b.rx_map.spare_used && u_b.rx_map.spare_col == LaneIdxW'(WidthSpareLane))) begin
      fail($sformatf("column %0d not on the spare after training: %s", WidthSpareLane,
                     map_text(u_b.rx_map)));
      return;
    end
    downs = u_a.n_link_down + u_b.n_link_down;
    @(negedge clk);
    turn_watch = 1'b1;

    for (int round = 0; round < TurnRounds; round++) begin
      @(negedge clk);
      force u_b.u_lane.u_health.suspect_valid_o = 1'b1;
      force u_b.u_lane.u_health.suspect_lane_o = LaneIdxW'(lanes[round]);
      force u_b.u_lane.u_health.suspect_vec_o = lane_vec_t'(1) << lanes[round];
      @(negedge clk);
      release u_b.u_lane.u_health.suspect_valid_o;
      release u_b.u_lane.u_health.suspect_lane_o;
      release u_b.u_lane.u_health.suspect_vec_o;
      $display("%0d: b asks for half width without lane %0d", cycle, lanes[round]);

      // half width, then the check and the return to full width
      start = cycle;
      while (turn_changes < 2 * (round + 1) || u_b.rx_map.half ||
             u_b.u_lane.u_ctl.rx_state_q != 0) begin
        if (cycle - start > 4 * StallBound) begin
          fail($sformatf("round %0d: %0d changes done, b receives %s", round, turn_changes,
                         map_text(u_b.rx_map)));
          turn_watch = 1'b0;
          return;
        end
        @(posedge clk);
      end
      tick(200);
    end
    turn_watch = 1'b0;

    $display("%0d changes, %0d flits checked, %0d after S-1 before the ACK (%0d idle), %0d misses",
             turn_changes, turn_checked, turn_after, turn_after_idle, turn_misses);
    if (turn_changes != 2 * TurnRounds) fail($sformatf("%0d changes of width, %0d wanted",
                                                      turn_changes, 2 * TurnRounds));
    if (turn_after == 0) fail("no flit after S-1 was sent before an ACK");
    if (turn_after_idle == 0) fail("no idle flit after S-1 was sent before an ACK");
    if (u_a.n_link_down + u_b.n_link_down != downs) begin
      fail($sformatf("%0d link-downs during the changes of width",
                     u_a.n_link_down + u_b.n_link_down - downs));
    end
    drain();
    if (u_a.tx_map != u_b.rx_map) fail("a transmit map and b receive map differ");
    if (u_b.tx_map != u_a.rx_map) fail("b transmit map and a receive map differ");
    expect_delivered(1000);
  endtask
