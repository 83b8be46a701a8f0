// =============================================================================
// tb_top_train_cases.svh : both planes up after resets, swept over wirings
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  // Both planes come up about 140 cycles after the release when the two
  // sides decide together. A plane that trains again once adds the peer's
  // undecodable run (UNDEC_LIMIT, 64 flits) and a second training, a few
  // hundred cycles, so 2,000 cycles leaves room for that and no more. The
  // planes must then stay up to the end of the window, both counted from
  // the release or from the end of the peer-lost cleanup.
  localparam longint      TrainLimit     = 2_000;
  localparam longint      TrainWindow    = 4_000;
  localparam longint      TrainCleanup   = 10_000;

  // A half-up plane under traffic reaches its replay limit 4,800 to 5,400
  // cycles after the reset, inside this window.
  localparam longint      TrafficWindow  = 6_000;

  // Reset edges per wiring. The ring of the backplane is 86 words deep, so
  // every word from before the reset has left it by the release.
  localparam int unsigned TrainHold      = 100;

  localparam int unsigned WireDelayMin   = 2;
  localparam int unsigned WireDelayMax   = 13;
  localparam int unsigned LaneLagMax     = 6 * UiPerFlit;
  localparam int unsigned SweepWirings   = 40;
  localparam int unsigned TrafficWirings = 4;
  localparam int unsigned RelinkWirings  = 12;
  localparam int unsigned TimelineCap    = 24;

  // register fields that the bench has no mask for
  localparam int unsigned StateKeptBit   = 16;
  localparam int unsigned TrainingBit    = 1;

  // training block fields on lane 0
  localparam int unsigned AckSeenBit     = 21;
  localparam int unsigned ReadyBit       = 22;
  localparam int unsigned BlockKeptBit   = 23;

  localparam int unsigned NumDirs = 4;
  localparam string DirName[NumDirs] = '{"plane 0 toward socket 1", "plane 0 toward socket 0",
      "plane 1 toward socket 1", "plane 1 toward socket 0"};

  // verdicts of one link-up, in the order the problems are listed, and the
  // replay limit under traffic, counted beside them
  localparam int unsigned VerdictPass    = 0;
  localparam int unsigned VerdictNotUp   = 1;
  localparam int unsigned VerdictDropped = 2;
  localparam int unsigned VerdictRegs    = 3;
  localparam int unsigned VerdictErrors  = 4;
  localparam int unsigned VerdictReplay  = 5;
  localparam int unsigned NumVerdicts    = 6;

  // ===========================================================================
  // Wirings
  // ===========================================================================

  // One wiring per index, drawn from the wiring seed alone, so a wiring
  // printed by one run is rebuilt by +wiring_seed and +wiring_first in another.
  int unsigned wire_seed;
  int unsigned wire_state;
  int unsigned wire_delay    [NumDirs];
  bit          wire_reversed [NumDirs];
  int unsigned wire_spread   [NumDirs];
  int unsigned wire_lag      [NumDirs][NumLanes];

  function automatic int unsigned wire_draw();
    wire_state ^= wire_state << 13;
    wire_state ^= wire_state >> 17;
    wire_state ^= wire_state << 5;
    return wire_state;
  endfunction

  // Delays differ on all four directions. Lane lags are in UIs up to the
  // direction's spread, which reaches six cycles at most, and one lane sits
  // at each end of it.
  function automatic void wiring_make(int unsigned index);
    int unsigned pool[$];
    int unsigned pick;
    int unsigned low;
    int unsigned high;
    wire_state = (wire_seed * 32'h9E37_79B9) ^ ((index + 1) * 32'h85EB_CA6B) ^ 32'h2545_F491;
    if (wire_state == 0) wire_state = 1;
    repeat (8) void'(wire_draw());
    for (int d = WireDelayMin; d <= WireDelayMax; d++) pool.push_back(d);
    for (int dir = 0; dir < NumDirs; dir++) begin
      pick = wire_draw() % pool.size();
      wire_delay[dir] = pool[pick];
      pool.delete(pick);
      wire_reversed[dir] = (wire_draw() >> 7) % 2;
      wire_spread[dir] = wire_draw() % (LaneLagMax + 1);
      for (int lane = 0; lane < NumLanes; lane++)
        wire_lag[dir][lane] = wire_draw() % (wire_spread[dir] + 1);
      low  = wire_draw() % NumLanes;
      high = (low + 1 + wire_draw() % (NumLanes - 1)) % NumLanes;
      wire_lag[dir][low]  = 0;
      wire_lag[dir][high] = wire_spread[dir];
    end
  endfunction

  // while both bridges are in reset, so the ring holds zeros only
  function automatic void wiring_apply();
    int unsigned lags [NumLanes];
    for (int dir = 0; dir < NumDirs; dir++) begin
      for (int lane = 0; lane < NumLanes; lane++) lags[lane] = wire_lag[dir][lane];
      case (dir)
        0: begin
          u_bp_p0_ab.set_delay(wire_delay[dir]);
          u_bp_p0_ab.set_reversed(wire_reversed[dir]);
          u_bp_p0_ab.pin_lanes(lags);
          u_bp_p0_ab.reseat();
        end
        1: begin
          u_bp_p0_ba.set_delay(wire_delay[dir]);
          u_bp_p0_ba.set_reversed(wire_reversed[dir]);
          u_bp_p0_ba.pin_lanes(lags);
          u_bp_p0_ba.reseat();
        end
        2: begin
          u_bp_p1_ab.set_delay(wire_delay[dir]);
          u_bp_p1_ab.set_reversed(wire_reversed[dir]);
          u_bp_p1_ab.pin_lanes(lags);
          u_bp_p1_ab.reseat();
        end
        default: begin
          u_bp_p1_ba.set_delay(wire_delay[dir]);
          u_bp_p1_ba.set_reversed(wire_reversed[dir]);
          u_bp_p1_ba.pin_lanes(lags);
          u_bp_p1_ba.reseat();
        end
      endcase
    end
  endfunction

  // the lag that a backplane applies on a lane, read back from the model
  function automatic int unsigned wiring_taken(int unsigned dir, int unsigned lane);
    case (dir)
      0: return u_bp_p0_ab.skew[lane] * UiPerFlit + u_bp_p0_ab.offset[lane];
      1: return u_bp_p0_ba.skew[lane] * UiPerFlit + u_bp_p0_ba.offset[lane];
      2: return u_bp_p1_ab.skew[lane] * UiPerFlit + u_bp_p1_ab.offset[lane];
      default: return u_bp_p1_ba.skew[lane] * UiPerFlit + u_bp_p1_ba.offset[lane];
    endcase
  endfunction

  function automatic bit wiring_check();
    bit good;
    good = u_bp_p0_ab.delay_now == wire_delay[0] && u_bp_p0_ba.delay_now == wire_delay[1] &&
           u_bp_p1_ab.delay_now == wire_delay[2] && u_bp_p1_ba.delay_now == wire_delay[3] &&
           u_bp_p0_ab.reversed == wire_reversed[0] && u_bp_p0_ba.reversed == wire_reversed[1] &&
           u_bp_p1_ab.reversed == wire_reversed[2] && u_bp_p1_ba.reversed == wire_reversed[3];
    for (int dir = 0; dir < NumDirs; dir++)
      for (int lane = 0; lane < NumLanes; lane++)
        if (wiring_taken(dir, lane) != wire_lag[dir][lane]) good = 1'b0;
    return good;
  endfunction

  function automatic void wiring_print(string name);
    string lanes;
    $display("%s: wire delays %0d %0d %0d %0d, reversed %0d %0d %0d %0d, lag spreads %0d %0d %0d %0d UI (plane 0 toward socket 1, toward socket 0, plane 1 toward socket 1, toward socket 0)",
             name, wire_delay[0], wire_delay[1], wire_delay[2], wire_delay[3], wire_reversed[0],
             wire_reversed[1], wire_reversed[2], wire_reversed[3], wire_spread[0],
             wire_spread[1], wire_spread[2], wire_spread[3]);
    for (int dir = 0; dir < NumDirs; dir++) begin
      lanes = "";
      for (int lane = 0; lane < NumLanes; lane++) lanes = {lanes, $sformatf(" %0d", wire_lag[dir][lane])};
      $display("%s: %s, lag in UI of transmit lanes 0 to 17 (64 a cycle):%s", name, DirName[dir],
               lanes);
    end
  endfunction

  // ===========================================================================
  // Handshake probe at the transmit ports
  // ===========================================================================

  // Per socket and plane: 0 before a training block since the arm, 1 while
  // training, 2 once flits follow. Training after flits is a drop. The
  // lane 0 fields of each block make the timeline printed for a failure.
  bit          hs_armed;
  longint      hs_from;
  int unsigned hs_state  [NumSockets][NumPlanes];
  longint      hs_up_at  [NumSockets][NumPlanes];
  int unsigned hs_drops  [NumSockets][NumPlanes];
  logic [63:0] hs_block  [NumSockets][NumPlanes];
  string       hs_events [NumSockets][NumPlanes][$];

  function automatic void hs_arm();
    for (int s = 0; s < NumSockets; s++) begin
      for (int p = 0; p < NumPlanes; p++) begin
        hs_state[s][p] = 0;
        hs_up_at[s][p] = -1;
        hs_drops[s][p] = 0;
        hs_block[s][p] = '0;
        hs_events[s][p].delete();
      end
    end
    hs_from  = cycle;
    hs_armed = 1'b1;
  endfunction

  function automatic void hs_note(int unsigned s, int unsigned p, string text);
    if (hs_events[s][p].size() < TimelineCap)
      hs_events[s][p].push_back($sformatf("%0d %s", cycle - hs_from, text));
    else if (hs_events[s][p].size() == TimelineCap) hs_events[s][p].push_back("...");
  endfunction

  // Started by the train tests alone, so that the other tests keep the
  // process seeds they had.
  task automatic hs_watch();
    forever begin
      @(posedge clk);
      if (hs_armed) begin
        for (int s = 0; s < NumSockets; s++) begin
          for (int p = 0; p < NumPlanes; p++) begin
            logic [63:0] block;
            block = phy_tx[s][p][0];
            if (is_training(phy_tx[s][p])) begin
              if (hs_state[s][p] != 1) begin
                if (hs_state[s][p] == 2) begin
                  hs_drops[s][p]++;
                  hs_note(s, p, "training again");
                end
                hs_note(s, p, $sformatf("blocks: ready %0d ack_seen %0d state_kept %0d",
                                        block[ReadyBit], block[AckSeenBit], block[BlockKeptBit]));
                hs_state[s][p] = 1;
              end else begin
                if (block[ReadyBit] != hs_block[s][p][ReadyBit])
                  hs_note(s, p, $sformatf("ready %0d", block[ReadyBit]));
                if (block[AckSeenBit] != hs_block[s][p][AckSeenBit])
                  hs_note(s, p, block[AckSeenBit] ? "ack_seen 1" : "ack_seen withdrawn");
                if (block[BlockKeptBit] != hs_block[s][p][BlockKeptBit])
                  hs_note(s, p, $sformatf("state_kept %0d", block[BlockKeptBit]));
              end
              if (block[15:0] == ~TrainMarker) hs_note(s, p, "go block");
              hs_block[s][p] = block;
            end else if (phy_tx[s][p] != '0 && hs_state[s][p] == 1) begin
              hs_state[s][p] = 2;
              if (hs_up_at[s][p] < 0) hs_up_at[s][p] = cycle;
              hs_note(s, p, "first flit");
            end
          end
        end
      end
    end
  endtask

  function automatic bit hs_all_up();
    for (int s = 0; s < NumSockets; s++)
      for (int p = 0; p < NumPlanes; p++) if (hs_state[s][p] != 2) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int unsigned hs_drop_count();
    int unsigned count = 0;
    for (int s = 0; s < NumSockets; s++) for (int p = 0; p < NumPlanes; p++) count += hs_drops[s][p];
    return count;
  endfunction

  function automatic string hs_up_text();
    string text;
    text = "";
    for (int s = 0; s < NumSockets; s++)
      for (int p = 0; p < NumPlanes; p++)
        text = {text, $sformatf(" s%0dp%0d %0d", s, p, hs_up_at[s][p] < 0 ? -1 : hs_up_at[s][p] - hs_from)};
    return text;
  endfunction

  function automatic void hs_print(string name);
    string text;
    for (int s = 0; s < NumSockets; s++) begin
      for (int p = 0; p < NumPlanes; p++) begin
        text = "";
        foreach (hs_events[s][p][k]) text = {text, (k == 0) ? "" : ", ", hs_events[s][p][k]};
        $display("%s: socket %0d plane %0d sends, cycles from %0d: %s", name, s, p, hs_from, text);
      end
    end
  endfunction

  // ===========================================================================
  // Steps of one wiring
  // ===========================================================================

  // tallies of the link-ups after a reset of both and after a peer reset
  localparam int unsigned TallyReset  = 0;
  localparam int unsigned TallyRelink = 1;
  localparam int unsigned NumTallies  = 2;

  int unsigned tally_count   [NumTallies][NumVerdicts];
  int unsigned tally_first   [NumTallies][NumVerdicts];
  int unsigned tally_judged  [NumTallies];
  longint      tally_fastest [NumTallies];
  longint      tally_slowest [NumTallies];

  function automatic void tally_clear();
    for (int t = 0; t < NumTallies; t++) begin
      for (int k = 0; k < NumVerdicts; k++) begin
        tally_count[t][k] = 0;
        tally_first[t][k] = 0;
      end
      tally_judged[t]  = 0;
      tally_fastest[t] = -1;
      tally_slowest[t] = -1;
    end
  endfunction

  function automatic void tally_mark(int unsigned t, int unsigned kind, int unsigned index);
    if (tally_count[t][kind] == 0) tally_first[t][kind] = index;
    tally_count[t][kind]++;
  endfunction

  function automatic void tally_add(int unsigned t, int unsigned verdict, int unsigned index,
                                    string name, bit replay = 1'b0);
    $display("%s: %s", name, (verdict == VerdictPass && !replay) ? "pass" : "FAIL");
    tally_mark(t, verdict, index);
    if (replay) tally_mark(t, VerdictReplay, index);
    tally_judged[t]++;
  endfunction

  // Both bridges and their dies in reset, the wiring set, then one release.
  task automatic train_reset_both(input int unsigned index, input string name,
                                  output longint rise);
    @(negedge clk);
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
    hs_armed = 1'b0;
    wiring_make(index);
    wiring_apply();
    repeat (TrainHold) @(posedge clk);
    wiring_print(name);
    if (!wiring_check()) problem($sformatf("%s: the backplane did not take the wiring", name));
    @(negedge clk);
    hs_arm();
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
    rise = cycle;
  endtask

  // STATUS of both sockets until both show both planes up. With cleanup
  // set, socket 0's peer-lost cleanup moves the start of the limit to the
  // first read after it.
  task automatic train_wait_up(input longint from, input bit cleanup, output longint start,
                               output longint up_at, output logic [31:0] status [NumSockets]);
    start = from;
    up_at = -1;
    forever begin
      read_status(0, status[0]);
      if (cleanup && (status[0] & 32'(thc_top_status_cleanup_mask())) != 0) start = cycle + 1;
      read_status(1, status[1]);
      if ((status[0] & status[1] & 32'(thc_top_status_plane_up_mask())) == 2'b11) begin
        up_at = cycle;
        break;
      end
      if (cycle - start > TrainLimit || cycle - from > TrainCleanup + TrainLimit) break;
      repeat (4) @(posedge clk);
    end
  endtask

  // Both planes up on both sides: each socket kept, no cleanup, the peer
  // reported and not lost, and each plane up and not training. At the end
  // of the window the streams are home too.
  task automatic train_regs(input string name, input bit at_end, output string fault);
    logic [31:0] status;
    logic [31:0] plane_status [NumPlanes];
    fault = "";
    for (int s = 0; s < NumSockets; s++) begin
      read_status(s, status);
      for (int p = 0; p < NumPlanes; p++)
        reg_read(s, thc_top_off_plane_status(p), plane_status[p]);
      $display("%s: socket %0d STATUS %h (peer state %0d) P0_STATUS %h P1_STATUS %h", name, s,
               status, peer_state_of(status), plane_status[0], plane_status[1]);
      if (fault != "") continue;
      if ((status & 32'(thc_top_status_plane_up_mask())) != 2'b11)
        fault = $sformatf("socket %0d STATUS %h shows planes %b up", s, status, status[1:0]);
      else if (!status[StateKeptBit])
        fault = $sformatf("socket %0d STATUS %h not kept with both planes up", s, status);
      else if ((status & 32'(thc_top_status_cleanup_mask())) != 0)
        fault = $sformatf("socket %0d STATUS %h in cleanup with both planes up", s, status);
      else if (!(peer_state_of(status) inside {1, 2}))
        fault = $sformatf("socket %0d STATUS %h peer state %0d with both planes up", s, status,
                          peer_state_of(status));
      else if (at_end && field(status, thc_top_status_stream_plane_mask(),
                               thc_top_status_stream_plane_shift()) != 2'b10)
        fault = $sformatf("socket %0d STATUS %h streams not on their own planes", s, status);
      for (int p = 0; p < NumPlanes && fault == ""; p++)
        if (!plane_status[p][0] || plane_status[p][TrainingBit])
          fault = $sformatf("socket %0d P%0d_STATUS %h not up, or training", s, p,
                            plane_status[p]);
    end
  endtask

  // One link-up from start: both planes up on both sides within TrainLimit,
  // then held to the end of the window. A plane may train again before both
  // are up, but not after. With errors_too, INT_STATUS is
  // cleared at the link-up and must show no error and no plane coming up
  // again at the end.
  task automatic train_judge(input string name, input int unsigned t, input longint from,
                             input bit cleanup,
                             input longint window, input bit errors_too,
                             output int unsigned verdict, output longint start);
    logic [31:0] status [NumSockets];
    logic [31:0] value;
    longint up_at;
    int unsigned drops;
    string fault;
    train_wait_up(from, cleanup, start, up_at, status);
    if (up_at < 0) begin
      $display("%s: planes not up on both sides %0d cycles after cycle %0d: socket 0 STATUS %h, socket 1 STATUS %h, first flits at%s",
               name, TrainLimit, start, status[0], status[1], hs_up_text());
      train_regs(name, 1'b0, fault);
      hs_print(name);
      verdict = VerdictNotUp;
      return;
    end
    if (tally_fastest[t] < 0 || up_at - start < tally_fastest[t]) tally_fastest[t] = up_at - start;
    if (up_at - start > tally_slowest[t]) tally_slowest[t] = up_at - start;
    drops = hs_drop_count();
    train_regs(name, 1'b0, fault);
    if (errors_too) clear_interrupts();
    while (cycle < start + window) @(posedge clk);
    if (fault == "") train_regs(name, 1'b1, fault);
    verdict = VerdictPass;
    if (hs_drop_count() != drops || !hs_all_up()) begin
      $display("%s: a plane went down after both were up, first flits at%s", name, hs_up_text());
      hs_print(name);
      verdict = VerdictDropped;
    end else if (fault != "") begin
      $display("%s: %s", name, fault);
      verdict = VerdictRegs;
    end
    for (int s = 0; s < NumSockets && errors_too; s++) begin
      reg_read(s, thc_top_off_int_status(), value);
      if (verdict == VerdictPass &&
          (value & (32'(thc_top_int_err_mask()) | 32'(thc_top_int_plane_up_mask()))) != 0) begin
        $display("%s: socket %0d INT_STATUS %h after both planes were up", name, s, value);
        verdict = VerdictErrors;
      end
    end
    $display("%s: planes up on both sides %0d cycles after cycle %0d, first flits at%s", name,
             up_at - start, start, hs_up_text());
  endtask

  // the problems of one tally, one line per kind, in a fixed order
  function automatic void tally_report(int unsigned t, string what);
    string text [NumVerdicts];
    text[VerdictNotUp]   = $sformatf("without both planes up on both sides within %0d cycles",
                                     TrainLimit);
    text[VerdictDropped] = "with a plane down again once both were up";
    text[VerdictRegs]    = "with both planes up and the status registers wrong";
    text[VerdictErrors]  = "with an error or a new link-up logged after both planes were up";
    text[VerdictReplay]  = "with ERR_REPLAY_LIMIT logged";
    $display("%s: %0d of %0d link-ups passed, both planes up on both sides after %0d to %0d cycles",
             what, tally_count[t][VerdictPass], tally_judged[t], tally_fastest[t],
             tally_slowest[t]);
    for (int k = VerdictNotUp; k < NumVerdicts; k++)
      if (tally_count[t][k] != 0)
        problem($sformatf("%0d of %0d wirings %s %s, first wiring %0d", tally_count[t][k],
                          tally_judged[t], text[k], what, tally_first[t][k]));
  endfunction

  task automatic train_begin(input int unsigned count_default, output int unsigned first,
                             output int unsigned count);
    if (!$value$plusargs("wiring_seed=%d", wire_seed)) wire_seed = $urandom;
    if (!$value$plusargs("wiring_first=%d", first)) first = 0;
    if (!$value$plusargs("wiring_count=%d", count)) count = count_default;
    $display("wiring seed %0d, wirings %0d to %0d", wire_seed, first, first + count - 1);
    hs_armed = 1'b0;
    fork
      hs_watch();
    join_none
    tally_clear();
    repeat (4) @(posedge clk);
    por_n = 1'b1;
  endtask

  // ===========================================================================
  // Sweep at reset, no traffic
  // ===========================================================================

  // Both bridges are reset together on each wiring with nothing to send.
  // Both planes must come up on both sides and stay up with nothing logged.
  task automatic test_train_sweep();
    int unsigned first;
    int unsigned count;
    int unsigned verdict;
    longint rise;
    longint start;
    string name;
    train_begin(SweepWirings, first, count);
    for (int unsigned index = first; index < first + count; index++) begin
      name = $sformatf("wiring %0d", index);
      train_reset_both(index, name, rise);
      train_judge(name, TallyReset, rise, 1'b0, TrainWindow, 1'b1, verdict, start);
      tally_add(TallyReset, verdict, index, name);
    end
    tally_report(TallyReset, "after the reset of both");
    finish_test("");
  endtask

  // ===========================================================================
  // Light traffic from reset
  // ===========================================================================

  // Reads and writebacks wait in the trackers from the release. Both planes
  // must come up as without traffic, every transaction completes once, and
  // no plane reaches its replay limit. Between wirings the traffic drains
  // and both dies lose their copies with the reset.
  task automatic test_train_traffic();
    int unsigned first;
    int unsigned count;
    int unsigned verdict;
    bit replay;
    longint rise;
    longint start;
    logic [31:0] value;
    string name;
    train_begin(TrafficWirings, first, count);
    profile_light();
    for (int s = 0; s < NumSockets; s++) caches[s].issue_pct = 20;
    for (int unsigned index = first; index < first + count; index++) begin
      name = $sformatf("wiring %0d", index);
      traffic(1'b1);
      watch = 1'b1;
      train_reset_both(index, name, rise);
      train_judge(name, TallyReset, rise, 1'b0, TrafficWindow, 1'b0, verdict, start);
      traffic(1'b0);
      wait_idle(DrainLimit, name);
      replay = 1'b0;
      for (int s = 0; s < NumSockets; s++) begin
        reg_read(s, thc_top_off_int_status(), value);
        $display("%s: socket %0d INT_STATUS %h at the end", name, s, value);
        if (value[ERR_REPLAY_LIMIT]) replay = 1'b1;
      end
      $display("%s: traffic since the start of the run", name);
      print_traffic();
      tally_add(TallyReset, verdict, index, name, replay);

      // the dies lose their copies with the next reset, and memory holds
      // the last value written back
      watch = 1'b0;
      @(negedge clk);
      rst_n[0] = 1'b0;
      rst_n[1] = 1'b0;
      @(posedge clk);
      for (int s = 0; s < NumSockets; s++) begin
        ref_model.drop_socket(s);
        foreach (homes[s].lines[n])
          if (ref_model.value[homes[s].lines[n]] != homes[s].memory[n])
            ref_model.forget(homes[s].lines[n]);
      end
    end
    tally_report(TallyReset, "after the reset of both, under traffic");
    if (ref_model.completions == 0) problem("no transaction completed");
    finish_test("");
  endtask

  // ===========================================================================
  // Relink after a peer reset
  // ===========================================================================

  // On each wiring both bridges are reset together and link, then socket 1
  // and its die are reset alone with nothing open. Socket 0 takes its planes
  // down, cleans up and links again from empty. Both planes must come up
  // on both sides within the limit after the cleanup and stay up.
  task automatic test_train_relink();
    int unsigned first;
    int unsigned count;
    int unsigned verdict;
    longint rise;
    longint start;
    string name;
    train_begin(RelinkWirings, first, count);
    stall_limit = FailoverStall;
    for (int unsigned index = first; index < first + count; index++) begin
      name = $sformatf("wiring %0d", index);
      train_reset_both(index, name, rise);
      train_judge(name, TallyReset, rise, 1'b0, TrainWindow, 1'b1, verdict, start);
      tally_add(TallyReset, verdict, index, name);

      name = $sformatf("wiring %0d relink", index);
      reset_socket1(ResetLength);
      hs_arm();
      train_judge(name, TallyRelink, cycle, 1'b1, TrainWindow, 1'b1, verdict, start);
      $display("%s: limit counted from cycle %0d, %0d cycles after socket 1's release", name,
               start, start - hs_from);
      forget_reset_socket(1, cycle);
      tally_add(TallyRelink, verdict, index, name);
    end
    tally_report(TallyReset, "after the reset of both");
    tally_report(TallyRelink, "at the relink after a peer reset");
    finish_test("");
  endtask
