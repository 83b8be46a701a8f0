// =============================================================================
// tb_top_failover.svh : plane failover, restore and outage tests
// =============================================================================

  import "DPI-C" function int thc_top_off_snp_timeout();
  import "DPI-C" function int thc_top_off_peer_lost_time();
  import "DPI-C" function int thc_top_off_recovery_timeout();
  import "DPI-C" function int thc_top_off_err_ctx();
  import "DPI-C" function int thc_top_status_stream_plane_mask();
  import "DPI-C" function int thc_top_status_stream_plane_shift();
  import "DPI-C" function int thc_top_status_epoch_mask();
  import "DPI-C" function int thc_top_status_epoch_shift();
  import "DPI-C" function int thc_top_status_recovering_mask();
  import "DPI-C" function int thc_top_int_recovery_done_mask();
  import "DPI-C" function int thc_top_ctrl_retrain_shift();
  import "DPI-C" function int thc_top_err_log_valid_mask();
  import "DPI-C" function int thc_top_off_replay_limit();
  import "DPI-C" function int thc_top_off_plane_status(int plane);
  import "DPI-C" function int thc_top_plane_status_idle_mask();
  import "DPI-C" function int thc_top_off_undec_limit();
  import "DPI-C" function int thc_top_off_ack_timeout();
  import "DPI-C" function int thc_top_plane_status_last_good_mask();
  import "DPI-C" function int thc_top_plane_status_last_good_shift();

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam longint      FailoverWarmUp = 5_000;
  localparam longint      ShortWindow    = 5_000;
  localparam longint      LongWindow     = 100_000;
  localparam longint      Settle         = 2_000;
  localparam longint      ResumeWait     = 20_000;
  localparam longint      Outage         = 4_000;
  localparam longint      ShortLost      = 10_000;
  localparam longint      ShortRecovery  = 4_000;
  localparam int unsigned CntStaleRsp    = 6;

  // A failover resumes within 2,000 cycles and an outage here lasts about
  // 4,500, so this much silence with work open is a hang.
  localparam longint      FailoverStall  = 8_000;

  // Bench choice, not a figure of the block: each plane and direction must
  // carry this many data flits in the window after a restore.
  localparam longint unsigned RestoreMinFlits = 1_000;

  localparam logic [31:0] FailoverErrors = 32'h1 << ERR_LINK_DOWN | 32'h1 << ERR_UNDECODABLE |
                                           32'h1 << ERR_REPLAY_LIMIT | 32'h1 << ERR_TRAIN |
                                           32'h1 << ERR_SNP_TIMEOUT | 32'h1 << ERR_STALE_EPOCH;

  // ===========================================================================
  // Backplane control
  // ===========================================================================

  // one_way kills socket 0 to socket 1 only
  function automatic void kill_plane(int unsigned plane, bit one_way);
    if (plane == 0) begin
      u_bp_p0_ab.kill(KillNoise);
      if (!one_way) u_bp_p0_ba.kill(KillNoise);
    end else begin
      u_bp_p1_ab.kill(KillNoise);
      if (!one_way) u_bp_p1_ba.kill(KillNoise);
    end
  endfunction

  function automatic void revive_plane(int unsigned plane);
    if (plane == 0) begin
      u_bp_p0_ab.revive();
      u_bp_p0_ba.revive();
    end else begin
      u_bp_p1_ab.revive();
      u_bp_p1_ba.revive();
    end
  endfunction

  task automatic write_both(input int unsigned addr, input logic [31:0] data);
    for (int s = 0; s < NumSockets; s++) reg_write(s, addr, data);
  endtask

  function automatic int unsigned field(logic [31:0] value, int mask, int shift);
    return int'((value & 32'(mask)) >> shift);
  endfunction

  // ===========================================================================
  // Flit probes on the transmit side
  // ===========================================================================

  // New flits take consecutive numbers and a replay goes back up to 255, so
  // only the number after the highest one seen is a first send.
  bit   seq_known [NumSockets][NumPlanes];
  seq_t seq_high  [NumSockets][NumPlanes];

  function automatic void forget_sequences();
    for (int s = 0; s < NumSockets; s++)
      for (int p = 0; p < NumPlanes; p++) seq_known[s][p] = 1'b0;
  endfunction

  function automatic bit first_send(int unsigned s, int unsigned p, seq_t seq);
    if (seq_known[s][p] && seq != seq_t'(seq_high[s][p] + 1)) return 1'b0;
    seq_known[s][p] = 1'b1;
    seq_high[s][p]  = seq;
    return 1'b1;
  endfunction

  function automatic bit is_txn(hdr_t header);
    return header.mtype inside {[MSG_RD_SHARED : MSG_SNP_INV], [MSG_COMP : MSG_ERR_RSP],
                                [MSG_COMP_DATA : MSG_WB_DATA]};
  endfunction

  // acks each socket receives on each plane, logged when they change
  typedef struct {
    longint at;
    seq_t   ack;
  } ack_event_t;

  bit         ack_logging;
  ack_event_t ack_log [NumSockets][NumPlanes][$];

  function automatic void clear_ack_log();
    for (int s = 0; s < NumSockets; s++)
      for (int p = 0; p < NumPlanes; p++) ack_log[s][p].delete();
  endfunction

  // whether an ack covering seq reached socket s on plane p by cycle by
  function automatic bit ack_covers(int unsigned s, int unsigned p, seq_t seq, longint by);
    for (int n = 0; n < ack_log[s][p].size(); n++) begin
      seq_t distance;
      if (ack_log[s][p][n].at + Delay > by) break;
      distance = ack_log[s][p][n].ack - seq;
      if (distance < 8'd128) return 1'b1;
    end
    return 1'b0;
  endfunction

  // last ack that reached socket s on plane p by cycle by
  function automatic int last_ack(int unsigned s, int unsigned p, longint by);
    int value = -1;
    for (int n = 0; n < ack_log[s][p].size(); n++) begin
      if (ack_log[s][p][n].at + Delay > by) break;
      value = ack_log[s][p][n].ack;
    end
    return value;
  endfunction

  // flits sent again on plane p, and those while the other plane trains
  longint replayed       [NumPlanes];
  longint replay_overlap [NumPlanes];

  // stream map while both planes are up
  bit     map_armed;
  longint map_errors;
  string  map_first;

  // failover: the tunnel and the first new message of the dead plane's stream
  bit     failover_armed;
  int     failover_dead;
  longint failover_tunnel_at  [NumSockets];
  seq_t   failover_tunnel_seq [NumSockets];
  int     failover_tunnel_len [NumSockets];
  bit     failover_past       [NumSockets];
  longint failover_tunneled   [NumSockets];
  longint failover_early_at   [NumSockets];
  longint failover_resume_at  [NumSockets];

  // plane-down reports, per sender and plane
  longint report_at  [NumSockets][NumPlanes];
  seq_t   report_seq [NumSockets][NumPlanes];

  // restore: the move back of the dead plane's stream
  bit     restore_armed;
  bit     restore_revived;
  bit     restore_have_last  [NumSockets];
  seq_t   restore_last_q     [NumSockets];
  longint restore_first_p_at [NumSockets];
  longint restore_late_q_at  [NumSockets];
  bit     restore_ack_ok     [NumSockets];

  // first sends of socket 0 on one plane, and those with data responses
  bit     fill_armed;
  int     fill_plane;
  longint fill_sent;
  longint fill_data_index [$];

  // snoops and their responses, by line
  bit         snooped_armed;
  int         snooped_home;
  bit         snooped_watch   [line_addr_t];
  longint     snooped_send_at [line_addr_t][$];
  epoch_t     snooped_send_ep [line_addr_t][$];
  longint     snooped_rsp_at  [line_addr_t][$];
  int         snooped_send_pl [line_addr_t][$];
  epoch_t     snooped_rsp_ep  [line_addr_t][$];

  // first new stream-0 message on plane 0 once armed, each socket
  bit     resume_armed;
  longint resume_p0_at [NumSockets];

  function automatic void resume_flit(int unsigned s, int unsigned p, payload_t payload);
    if (p != 0 || resume_p0_at[s] >= 0) return;
    for (int slot = 0; slot < NumHdrSlots; slot++) begin
      hdr_t header;
      header = payload.slots.hdr[slot];
      if (is_txn(header) && header.stream == 1'b0 && resume_p0_at[s] < 0) resume_p0_at[s] = cycle;
    end
  endfunction

  // FT-2: socket 1's first sends on plane 1, and on plane 0 the tunnel of
  // plane 1 with the tunnel header of plane 0 nested in it
  typedef struct {
    longint at;
    seq_t   seq;
  } send_event_t;

  bit          nest_armed;
  send_event_t nest_sends [$];
  longint      nest_outer_at;
  longint      nest_inner_at;
  longint      nest_carrier_at;
  seq_t        nest_carrier_seq;
  bit          nest_have_header;
  seq_t        nest_last_good;
  int unsigned nest_carrier_txns;

  function automatic void nest_clear();
    nest_sends.delete();
    nest_outer_at = -1;
    nest_inner_at = -1;
    nest_carrier_at = -1;
    nest_have_header = 1'b0;
  endfunction

  function automatic void nest_flit(int unsigned p, payload_t payload);
    hdr_t header;
    header = payload.slots.hdr[0];
    if (p == 1) begin
      send_event_t event_entry;
      if (header.mtype == MSG_PLANE_DOWN && header.body.pdown.tunnel &&
          header.body.pdown.plane == 1'b0 && !nest_have_header) begin
        nest_have_header = 1'b1;
        nest_last_good = header.body.pdown.last_good;
      end
      event_entry.at = cycle;
      event_entry.seq = payload.ctrl.seq;
      nest_sends.push_back(event_entry);
      return;
    end
    if (header.mtype == MSG_PLANE_DOWN && header.body.pdown.tunnel) begin
      if (header.body.pdown.plane == 1'b1 && nest_outer_at < 0) nest_outer_at = cycle;
      else if (header.body.pdown.plane == 1'b0 && nest_outer_at >= 0 && nest_inner_at < 0)
        nest_inner_at = cycle;
      return;
    end
    if (nest_inner_at >= 0 && nest_carrier_at < 0) begin
      nest_carrier_at = cycle;
      nest_carrier_seq = payload.ctrl.seq;
      nest_carrier_txns = 0;
      for (int slot = 0; slot < NumHdrSlots; slot++)
        if (is_txn(payload.slots.hdr[slot])) nest_carrier_txns++;
    end
  endfunction

  initial begin
    nest_armed = 1'b0;
    resume_armed = 1'b0;
    forget_sequences();
    replay_overlap = '{0, 0};
    replayed = '{0, 0};
    ack_logging = 1'b0;
    map_armed = 1'b0;
    map_errors = 0;
    map_first = "";
    failover_armed = 1'b0;
    restore_armed = 1'b0;
    restore_revived = 1'b0;
    fill_armed = 1'b0;
    snooped_armed = 1'b0;
    for (int s = 0; s < NumSockets; s++)
      for (int p = 0; p < NumPlanes; p++) report_at[s][p] = -1;
  end

  function automatic void failover_arm(int unsigned dead);
    failover_dead = dead;
    for (int s = 0; s < NumSockets; s++) begin
      failover_tunnel_at[s] = -1;
      failover_tunnel_len[s] = 0;
      failover_past[s] = 1'b0;
      failover_tunneled[s] = 0;
      failover_early_at[s] = -1;
      failover_resume_at[s] = -1;
    end
    failover_armed = 1'b1;
  endfunction

  function automatic void restore_arm();
    for (int s = 0; s < NumSockets; s++) begin
      restore_have_last[s] = 1'b0;
      restore_first_p_at[s] = -1;
      restore_late_q_at[s] = -1;
      restore_ack_ok[s] = 1'b0;
    end
    restore_revived = 1'b0;
    restore_armed = 1'b1;
  endfunction

  function automatic void failover_flit(int unsigned s, int unsigned p, payload_t payload);
    int unsigned survivor;
    int unsigned position;
    bit tunneled;
    survivor = 1 - failover_dead;
    if (p != survivor) return;

    // the header opens the tunnel, the flits after it are the dead plane's
    if (failover_tunnel_at[s] < 0) begin
      for (int slot = 0; slot < NumHdrSlots; slot++) begin
        hdr_t header;
        header = payload.slots.hdr[slot];
        if (header.mtype == MSG_PLANE_DOWN && header.body.pdown.tunnel &&
            header.body.pdown.plane == 1'(failover_dead)) begin
          failover_tunnel_at[s]  = cycle;
          failover_tunnel_seq[s] = payload.ctrl.seq;
          failover_tunnel_len[s] = int'(8'(header.body.pdown.tunnel_last - header.body.pdown.last_good));
        end
      end
    end
    tunneled = 1'b0;
    if (failover_tunnel_at[s] >= 0 && !failover_past[s]) begin
      position = int'(8'(payload.ctrl.seq - failover_tunnel_seq[s]));
      if (position >= 1 && position <= failover_tunnel_len[s]) tunneled = 1'b1;
      if (position > failover_tunnel_len[s]) failover_past[s] = 1'b1;
    end
    if (tunneled) failover_tunneled[s]++;

    for (int slot = 0; slot < NumHdrSlots; slot++) begin
      hdr_t header;
      header = payload.slots.hdr[slot];
      if (!is_txn(header) || header.stream != 1'(failover_dead) || tunneled) continue;
      if (!failover_past[s] && failover_early_at[s] < 0) failover_early_at[s] = cycle;
      if (failover_past[s] && failover_resume_at[s] < 0) failover_resume_at[s] = cycle;
    end
  endfunction

  function automatic void restore_flit(int unsigned s, int unsigned p, payload_t payload);
    bit carries;
    carries = 1'b0;
    for (int slot = 0; slot < NumHdrSlots; slot++) begin
      hdr_t header;
      header = payload.slots.hdr[slot];
      if (is_txn(header) && header.stream == 1'(failover_dead)) carries = 1'b1;
    end
    if (!carries) return;
    if (p != failover_dead) begin
      if (restore_first_p_at[s] >= 0 && restore_late_q_at[s] < 0) restore_late_q_at[s] = cycle;
      if (restore_first_p_at[s] < 0) begin
        restore_have_last[s] = 1'b1;
        restore_last_q[s] = payload.ctrl.seq;
      end
    end else if (restore_revived && restore_first_p_at[s] < 0) begin
      restore_first_p_at[s] = cycle;
      restore_ack_ok[s] = !restore_have_last[s] || ack_covers(s, 1 - failover_dead, restore_last_q[s], cycle);
    end
  endfunction

  function automatic void other_flit(int unsigned s, int unsigned p, payload_t payload);
    for (int slot = 0; slot < NumHdrSlots; slot++) begin
      hdr_t header;
      header = payload.slots.hdr[slot];
      if (header.mtype == MSG_PLANE_DOWN && !header.body.pdown.tunnel && report_at[s][p] < 0) begin
        report_at[s][p] = cycle;
        report_seq[s][p] = payload.ctrl.seq;
      end
      if (map_armed && is_txn(header) && header.stream != 1'(p)) begin
        map_errors++;
        if (map_first == "")
          map_first = $sformatf("socket %0d sent a stream-%0d %s on plane %0d at cycle %0d", s,
                                header.stream, header.mtype.name(), p, cycle);
      end
      if (fill_armed && s == 0 && p == fill_plane &&
          header.mtype inside {MSG_COMP_DATA, MSG_SNP_DATA}) fill_data_index.push_back(fill_sent);
      if (snooped_armed && is_txn(header) && snooped_watch.exists(header.body.txn.addr)) begin
        if (s == snooped_home && header.mtype inside {MSG_SNP_SHARED, MSG_SNP_INV}) begin
          snooped_send_at[header.body.txn.addr].push_back(cycle);
          snooped_send_ep[header.body.txn.addr].push_back(header.body.txn.epoch);
          snooped_send_pl[header.body.txn.addr].push_back(p);
        end
        if (s != snooped_home && header.mtype inside {MSG_SNP_RSP, MSG_SNP_DATA}) begin
          snooped_rsp_at[header.body.txn.addr].push_back(cycle);
          snooped_rsp_ep[header.body.txn.addr].push_back(header.body.txn.epoch);
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < NumSockets; s++) begin
      for (int p = 0; p < NumPlanes; p++) begin
        payload_t payload;
        if (phy_tx[s][p] == '0 || is_training(phy_tx[s][p])) continue;
        payload = flit_payload(phy_tx[s][p]);

        // socket s sends the ack that socket 1-s receives
        if (ack_logging && (ack_log[1-s][p].size() == 0 ||
                            ack_log[1-s][p][$].ack != payload.ctrl.ack)) begin
          ack_event_t event_entry;
          event_entry.at = cycle;
          event_entry.ack = payload.ctrl.ack;
          ack_log[1-s][p].push_back(event_entry);
        end

        if (!payload.ctrl.seqd) continue;
        if (!first_send(s, p, payload.ctrl.seq)) begin
          replayed[p]++;
          if (is_training(phy_tx[0][1-p]) || is_training(phy_tx[1][1-p])) replay_overlap[p]++;
          continue;
        end
        if (failover_armed) failover_flit(s, p, payload);
        if (restore_armed) restore_flit(s, p, payload);
        if (fill_armed && s == 0 && p == fill_plane) fill_sent++;
        if (resume_armed) resume_flit(s, p, payload);
        if (nest_armed && s == 1) nest_flit(p, payload);
        other_flit(s, p, payload);
      end
    end
  end

  // ===========================================================================
  // Common steps
  // ===========================================================================

  function automatic void problem(string text);
    $display("cycle %0d: check failed: %s", cycle, text);
    problems.push_back(text);
  endfunction

  // A shortfall is reported only if the end checks find nothing else, so a
  // drain, error-log or reference-model fault is never hidden behind it.
  task automatic close_failover(input logic [31:0] allowed_errors, input string shortfall = "");
    string reason;
    drain(reason);
    print_traffic();
    print_counters();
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
    if (problems.size() > 1) $display("%0d checks failed, the first is reported", problems.size());
    finish_test(problems.size() > 0 ? problems[0] : "");
  endtask

  task automatic poll_down(input int unsigned s, input int unsigned plane, input longint limit,
                           output longint at);
    logic [31:0] status;
    at = -1;
    while (at < 0 && cycle < limit) begin
      reg_read(s, thc_top_off_status(), status);
      if (status[plane] == 1'b0) at = cycle;
    end
  endtask

  // Link-down detection is the first cycle in which a STATUS read of either
  // socket, polled back to back over APB, shows the plane down.
  task automatic detect_down(input int unsigned plane, output longint detected);
    longint at0;
    longint at1;
    longint limit;
    limit = cycle + ResumeWait;
    fork
      poll_down(0, plane, limit, at0);
      poll_down(1, plane, limit, at1);
    join
    $display("plane %0d down in STATUS at %0d on socket 0 and %0d on socket 1", plane, at0, at1);
    if (at0 < 0 || at1 < 0) problem($sformatf("plane %0d not shown down on both sockets", plane));
    detected = (at0 < 0) ? at1 : (at1 < 0) ? at0 : (at0 < at1 ? at0 : at1);
  endtask

  task automatic read_status(input int unsigned s, output logic [31:0] status);
    reg_read(s, thc_top_off_status(), status);
  endtask

  // registers may be written between the two steps
  task automatic reset_full_traffic();
    profile_full();
    stall_limit = FailoverStall;
    ref_model.check_order = 1'b1;
    reset_all();
  endtask

  task automatic run_full_traffic();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    repeat (FailoverWarmUp) @(posedge clk);
  endtask

  task automatic start_full_traffic();
    reset_full_traffic();
    run_full_traffic();
  endtask

  // resume figures after a kill, each socket
  task automatic judge_resume(input longint killed, input longint detected);
    int unsigned survivor;
    survivor = 1 - failover_dead;
    // waits past the bound only long enough to print how late it was
    while ((failover_resume_at[0] < 0 || failover_resume_at[1] < 0) &&
           cycle - (detected < 0 ? killed : detected) < ResumeBound + Settle)
      @(posedge clk);
    $display("link-down detection: first STATUS read showing plane %0d down, cycle %0d (kill at %0d)",
             failover_dead, detected, killed);
    for (int s = 0; s < NumSockets; s++) begin
      $display("socket %0d: tunnel header on plane %0d at %0d (%0d flits, %0d tunneled seen), first new stream-%0d message sent at %0d, at the peer PHY at %0d",
               s, survivor, failover_tunnel_at[s], failover_tunnel_len[s], failover_tunneled[s], failover_dead,
               failover_resume_at[s], failover_resume_at[s] < 0 ? -1 : failover_resume_at[s] + Delay);
      if (failover_early_at[s] >= 0) begin
        problem($sformatf("socket %0d sent a new stream-%0d message on plane %0d at %0d before its tunneled replay ended (tunnel header at %0d)",
                          s, failover_dead, survivor, failover_early_at[s], failover_tunnel_at[s]));
      end
      if (failover_tunnel_at[s] < 0) problem($sformatf("socket %0d sent no tunnel header for plane %0d",
                                                 s, failover_dead));
      if (failover_resume_at[s] < 0) begin
        problem($sformatf("socket %0d: stream %0d did not resume on plane %0d", s, failover_dead,
                          survivor));
      end else begin
        $display("socket %0d: resume %0d cycles after link-down detection, bound %0d", s,
                 failover_resume_at[s] + Delay - detected, ResumeBound);
        if (failover_resume_at[s] + Delay - detected > ResumeBound)
          problem($sformatf("socket %0d: stream %0d resumed %0d cycles after link-down detection, over %0d",
                            s, failover_dead, failover_resume_at[s] + Delay - detected, ResumeBound));
      end
    end
  endtask

  // data slots busy on one plane, each direction, against a floor in percent
  task automatic measure_plane(input int unsigned plane, input longint window,
                               input int unsigned floor_pct, input string what);
    clear_probes();
    measuring = 1'b1;
    repeat (window) @(posedge clk);
    measuring = 1'b0;
    for (int s = 0; s < NumSockets; s++) begin
      $display("%s: data slots busy, socket %0d to %0d on plane %0d: %0d.%0d%% (%0d of %0d flits, %0d training) over %0d cycles",
               what, s, 1 - s, plane, busy_permille(s, plane) / 10, busy_permille(s, plane) % 10,
               probe_busy[s][plane], probe_cycles[s][plane], probe_training[s][plane], window);
      if (floor_pct != 0 && busy_permille(s, plane) < floor_pct * 10)
        problem($sformatf("%s: socket %0d to %0d data slots busy %0d.%0d%%, below %0d%%", what, s,
                          1 - s, busy_permille(s, plane) / 10, busy_permille(s, plane) % 10,
                          floor_pct));
      if (floor_pct != 0 && probe_training[s][plane] != 0)
        problem($sformatf("%s: plane %0d retrained in the window", what, plane));
    end
  endtask

  // ===========================================================================
  // Target 2
  // ===========================================================================

  // Target-1 traffic on both planes, then a kill of one plane or of one
  // direction. The control run arms the same probes and kills nothing. Runs
  // with the short window only print the survivor figure, to keep the run
  // time down, and the long runs check it against the target.
  task automatic test_target2(input int unsigned dead, input bit one_way, input longint window,
                              input bit kill_it);
    longint killed;
    longint detected;
    start_full_traffic();
    failover_arm(dead);
    if (!kill_it) begin
      map_armed = 1'b1;
      repeat (Settle) @(posedge clk);
      measure_plane(1 - dead, window, 0, "control, both planes up");
      map_armed = 1'b0;
      if (map_errors != 0) problem($sformatf("%0d messages off their stream's plane, first: %s",
                                             map_errors, map_first));
      for (int s = 0; s < NumSockets; s++) begin
        if (failover_early_at[s] >= 0 || failover_tunnel_at[s] >= 0)
          problem($sformatf("socket %0d: failover probe fired without a kill", s));
      end
      close_failover('0);
      return;
    end

    killed = cycle;
    kill_plane(dead, one_way);
    $display("plane %0d killed at %0d, %s", dead, killed,
             one_way ? "socket 0 to 1 only" : "both directions");
    detect_down(dead, detected);
    judge_resume(killed, detected);
    measure_plane(1 - dead, window, window >= LongWindow ? FailoverPct : 0,
                  window >= LongWindow ? "survivor" : "survivor, short window not checked");
    close_failover(FailoverErrors);
  endtask

  // ===========================================================================
  // Restore under traffic
  // ===========================================================================

  task automatic test_restore();
    logic [31:0] status [NumSockets];
    int unsigned epoch_before [NumSockets];
    longint killed;
    longint detected;
    longint start;
    start_full_traffic();
    for (int s = 0; s < NumSockets; s++) begin
      read_status(s, status[s]);
      epoch_before[s] = field(status[s], thc_top_status_epoch_mask(), thc_top_status_epoch_shift());
    end

    failover_arm(0);
    restore_arm();
    ack_logging = 1'b1;
    clear_ack_log();
    killed = cycle;
    kill_plane(0, 1'b0);
    detect_down(0, detected);
    judge_resume(killed, detected);
    repeat (Settle) @(posedge clk);

    // plane 0 back, stream 0 moves back behind the plane-1 ack
    revive_plane(0);
    restore_revived = 1'b1;
    $display("plane 0 revived at %0d", cycle);
    wait_link(2'b11, LinkBound);
    start = cycle;
    while ((restore_first_p_at[0] < 0 || restore_first_p_at[1] < 0) && cycle - start < ResumeWait)
      @(posedge clk);
    clear_probes();
    measuring = 1'b1;
    repeat (10_000) @(posedge clk);
    measuring = 1'b0;

    for (int s = 0; s < NumSockets; s++) begin
      int unsigned map;
      int unsigned epoch;
      read_status(s, status[s]);
      map = field(status[s], thc_top_status_stream_plane_mask(), thc_top_status_stream_plane_shift());
      epoch = field(status[s], thc_top_status_epoch_mask(), thc_top_status_epoch_shift());
      $display("socket %0d: stream 0 back on plane 0 at %0d, last stream-0 flit on plane 1 seq %0d%s, acked first %s, stream map %b, epoch %0d (was %0d)",
               s, restore_first_p_at[s], restore_last_q[s], restore_have_last[s] ? "" : " (none)",
               restore_ack_ok[s] ? "yes" : "no", map[1:0], epoch, epoch_before[s]);
      if (restore_first_p_at[s] < 0) problem($sformatf("socket %0d: stream 0 did not move back to plane 0", s));
      else if (!restore_ack_ok[s])
        problem($sformatf("socket %0d: stream 0 sent on plane 0 at %0d before the plane-1 ack covered seq %0d",
                          s, restore_first_p_at[s], restore_last_q[s]));
      if (restore_late_q_at[s] >= 0)
        problem($sformatf("socket %0d: stream 0 sent on plane 1 at %0d after it moved back", s,
                          restore_late_q_at[s]));
      if (map[1:0] != 2'b10) problem($sformatf("socket %0d: STATUS.STREAM_PLANE %b after restore", s, map[1:0]));
      if (epoch != ((epoch_before[s] + 2) % 16))
        problem($sformatf("socket %0d: epoch %0d after failover and restore, expected %0d", s,
                          epoch, (epoch_before[s] + 2) % 16));
      for (int p = 0; p < NumPlanes; p++) begin
        $display("after restore: socket %0d to %0d on plane %0d, %0d data flits of %0d", s, 1 - s, p,
                 probe_busy[s][p], probe_cycles[s][p]);
        if (probe_busy[s][p] < RestoreMinFlits)
          problem($sformatf("plane %0d carries %0d data flits from socket %0d after restore", p,
                            probe_busy[s][p], s));
      end
    end
    restore_armed = 1'b0;
    ack_logging = 1'b0;
    close_failover(FailoverErrors);
  endtask

  // ===========================================================================
  // Both planes down
  // ===========================================================================

  // at_report: the second plane dies with the first plane-down report on it
  task automatic test_both_down(input int unsigned first, input bit at_report,
                                input int unsigned back_first);
    int unsigned second;
    longint start;
    second = 1 - first;
    start_full_traffic();
    for (int s = 0; s < NumSockets; s++)
      for (int p = 0; p < NumPlanes; p++) report_at[s][p] = -1;
    kill_plane(first, 1'b0);
    $display("plane %0d killed at %0d", first, cycle);
    if (at_report) begin
      start = cycle;
      while (report_at[0][second] < 0 && report_at[1][second] < 0 && cycle - start < ResumeWait)
        @(posedge clk);
      if (report_at[0][second] < 0 && report_at[1][second] < 0)
        problem($sformatf("no plane-down report sent on plane %0d", second));
      else
        $display("first plane-down report on plane %0d sent at %0d (sockets: %0d %0d)", second, cycle,
                 report_at[0][second], report_at[1][second]);
    end else begin
      repeat (3_000) @(posedge clk);
    end
    kill_plane(second, 1'b0);
    $display("plane %0d killed at %0d, both down for %0d cycles", second, cycle, Outage);
    repeat (Outage) @(posedge clk);

    revive_plane(back_first);
    $display("plane %0d revived at %0d", back_first, cycle);
    wait_link(2'b01 << back_first, LinkBound);
    repeat (1_000) @(posedge clk);
    revive_plane(1 - back_first);
    $display("plane %0d revived at %0d", 1 - back_first, cycle);
    wait_link(2'b11, LinkBound);
    repeat (5_000) @(posedge clk);
    close_failover(FailoverErrors);
  endtask

  // ===========================================================================
  // Peer lost
  // ===========================================================================

  task automatic test_peer_lost();
    logic [31:0] status [NumSockets];
    logic [31:0] value;
    longint start;
    longint killed;
    int unsigned errs_before;
    reset_full_traffic();
    write_both(thc_top_off_peer_lost_time(), 32'(ShortLost));
    run_full_traffic();

    killed = cycle;
    kill_plane(0, 1'b0);
    kill_plane(1, 1'b0);
    traffic(1'b0);
    watch = 1'b0;
    ref_model.cleanup_allowed[0] = 1'b1;
    ref_model.cleanup_allowed[1] = 1'b1;
    $display("both planes killed at %0d, peer-lost time %0d", killed, ShortLost);

    // The homes will take the peer as holding no copy, so the copies across
    // the link are given up now and dirty data in them is lost. A line with
    // a request open keeps its state in the cache until the answer.
    for (int s = 0; s < NumSockets; s++) begin
      foreach (caches[s].lines[n]) begin
        if (caches[s].state[n] != ST_I) begin
          if (is_dirty(caches[s].state[n])) ref_model.forget(caches[s].lines[n]);
          if (caches[s].busy[n]) ref_model.set_held(s, caches[s].lines[n], ST_I);
          else caches[s].set_state(n, ST_I);
        end
      end
    end

    // both sides clean up and answer their own dies
    start = cycle;
    forever begin
      for (int s = 0; s < NumSockets; s++) read_status(s, status[s]);
      if (field(status[0], thc_top_status_peer_state_mask(), thc_top_status_peer_state_shift()) == 3 &&
          field(status[1], thc_top_status_peer_state_mask(), thc_top_status_peer_state_shift()) == 3 &&
          (status[0] & 32'(thc_top_status_cleanup_mask())) == 0 &&
          (status[1] & 32'(thc_top_status_cleanup_mask())) == 0) break;
      if (cycle - start > 4 * ShortLost) begin
        problem($sformatf("peer lost not reported %0d cycles after the kill (status %h %h)",
                          cycle - killed, status[0], status[1]));
        break;
      end
      repeat (100) @(posedge clk);
    end
    $display("peer lost and cleanup done on both sockets by %0d (%0d cycles after the kill)", cycle,
             cycle - killed);
    if (cycle - killed < ShortLost) problem("peer declared lost before PEER_LOST_TIME");

    start = cycle;
    while ((caches[0].open_count + caches[1].open_count + homes[0].open_count() +
            homes[1].open_count() + ports[0].queued() + ports[1].queued()) != 0 &&
           cycle - start < DrainLimit) @(posedge clk);
    $display("after cleanup: cache errors %0d %0d, open cache requests %0d %0d, open home transactions %0d %0d",
             caches[0].errs, caches[1].errs, caches[0].open_count, caches[1].open_count,
             homes[0].open_count(), homes[1].open_count());
    if (caches[0].open_count + caches[1].open_count != 0)
      problem("cache requests still open after peer-lost cleanup");
    if (homes[0].open_count() + homes[1].open_count() != 0)
      problem("home transactions still open after peer-lost cleanup");

    // A request while the peer is lost completes with ERR.
    errs_before = caches[0].errs;
    for (int n = 0; n < 64; n++) begin
      if (!caches[0].busy[n] && caches[0].state[n] == ST_I) begin
        caches[0].issue(n, FOP_RD_SHARED);
        break;
      end
    end
    start = cycle;
    while (caches[0].open_count != 0 && cycle - start < 5_000) @(posedge clk);
    if (caches[0].errs != errs_before + 1) problem("request during peer lost did not complete with ERR");

    // both sides empty: every copy across the link is gone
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
      read_status(s, status[s]);
      value = field(status[s], thc_top_status_peer_state_mask(), thc_top_status_peer_state_shift());
      $display("socket %0d after relink: status %h, peer state %0d", s, status[s], value);
      if (value == 3) problem($sformatf("socket %0d: peer state still lost after relink", s));
      homes[s].peer_down = 1'b0;
      ref_model.cleanup_allowed[s] = 1'b0;
    end
    watch = 1'b1;
    traffic(1'b1);
    repeat (5_000) @(posedge clk);
    close_failover(FailoverErrors | 32'h1 << ERR_PEER_LOST);
  endtask

  // ===========================================================================
  // Recovery time-out
  // ===========================================================================

  // One read from socket 0 on stream 0 held at the home across a plane-0 kill
  task automatic test_recovery_timeout();
    logic [31:0] value;
    logic [31:0] status;
    longint killed;
    longint detected;
    longint start;
    longint logged [NumSockets];
    int unsigned n;
    profile_light();
    reset_all();
    write_both(thc_top_off_recovery_timeout(), 32'(ShortRecovery));
    wait_link(2'b11, LinkBound);
    watch = 1'b1;

    n = 0;
    while (stream_of(caches[0].lines[n]) != 1'b0) n++;
    homes[1].hold_line[caches[0].lines[n]] = 1'b1;
    caches[0].issue(n, FOP_RD_SHARED);
    start = cycle;
    while (homes[1].held_requests.size() == 0 && cycle - start < 5_000) @(posedge clk);
    if (homes[1].held_requests.size() == 0) finish_test("held read never reached the home");
    $display("read of line %h held at home 1 from %0d", caches[0].lines[n], cycle);

    // the watchdog would call the held read a hang
    watch = 1'b0;
    killed = cycle;
    kill_plane(0, 1'b0);
    detect_down(0, detected);
    for (int s = 0; s < NumSockets; s++) begin
      reg_write(s, thc_top_off_err_log(), 32'(thc_top_err_log_valid_mask()));
      reg_write(s, thc_top_off_int_status(), 32'hFFFF_FFFF);
      logged[s] = -1;
    end

    start = cycle;
    while ((logged[0] < 0 || logged[1] < 0) && cycle - start < ShortRecovery + 2 * ResumeBound + 1_000) begin
      for (int s = 0; s < NumSockets; s++) begin
        if (logged[s] < 0) begin
          reg_read(s, thc_top_off_int_status(), value);
          if (value[ERR_RECOVERY_TMO]) logged[s] = cycle;
        end
      end
    end
    for (int s = 0; s < NumSockets; s++) begin
      $display("socket %0d: ERR_RECOVERY_TMO seen at %0d, %0d cycles after link-down detection (RECOVERY_TIMEOUT %0d)",
               s, logged[s], logged[s] < 0 ? -1 : logged[s] - detected, ShortRecovery);
      if (logged[s] < 0) problem($sformatf("socket %0d logged no ERR_RECOVERY_TMO", s));
      else if (logged[s] - killed < ShortRecovery)
        problem($sformatf("socket %0d logged ERR_RECOVERY_TMO %0d cycles after the kill, before RECOVERY_TIMEOUT",
                          s, logged[s] - killed));
      reg_read(s, thc_top_off_err_log(), value);
      if (field(value, thc_top_err_log_code_mask(), thc_top_err_log_code_shift()) == ERR_RECOVERY_TMO) begin
        logic [31:0] context_value;
        reg_read(s, thc_top_off_err_ctx(), context_value);
        $display("socket %0d: ERR_LOG %h ERR_CTX %h", s, value, context_value);
        if (context_value[9:0] == 0) problem($sformatf("socket %0d: ERR_CTX counts no open entry", s));
      end else begin
        $display("socket %0d: first error after the clear is not the time-out (ERR_LOG %h)", s, value);
      end
      reg_read(s, thc_top_off_int_status(), value);
      read_status(s, status);
      if ((value & 32'(thc_top_int_recovery_done_mask())) != 0)
        problem($sformatf("socket %0d: RECOVERY_DONE with an old-epoch entry open", s));
      if ((status & 32'(thc_top_status_recovering_mask())) == 0)
        problem($sformatf("socket %0d: STATUS.RECOVERING clear with an old-epoch entry open", s));
    end
    if (caches[0].open_count != 1) problem("the held read did not stay open");

    // the entry was kept, so the read completes once the home answers
    homes[1].release_held();
    watch = 1'b1;
    start = cycle;
    while (caches[0].open_count != 0 && cycle - start < 5_000) @(posedge clk);
    if (caches[0].open_count != 0) problem("the held read did not complete after its release");
    if (caches[0].errs != 0) problem("the held read completed with ERR");
    repeat (1_000) @(posedge clk);
    for (int s = 0; s < NumSockets; s++) begin
      reg_read(s, thc_top_off_int_status(), value);
      if ((value & 32'(thc_top_int_recovery_done_mask())) == 0)
        problem($sformatf("socket %0d: no RECOVERY_DONE after the last old-epoch entry closed", s));
    end
    close_failover(FailoverErrors | 32'h1 << ERR_RECOVERY_TMO);
  endtask

  // ===========================================================================
  // Requests before the first link-up and during an outage of both planes
  // ===========================================================================

  task automatic test_prelink();
    longint sent;
    longint start;
    bit training;
    int unsigned n;
    int unsigned m;
    profile_light();
    reset_all();

    // issued at reset release, accepted by the bridge while both planes train
    n = 5;
    caches[0].issue(n, FOP_RD_SHARED);
    sent = -1;
    training = 1'b0;
    start = cycle;
    while (sent < 0 && cycle - start < 2_000) begin
      @(posedge clk);
      if (d2b_req_valid[0] != 0) begin
        sent = cycle;
        training = phy_tx[0][0] == '0 || is_training(phy_tx[0][0]);
        training &= phy_tx[0][1] == '0 || is_training(phy_tx[0][1]);
      end
    end
    $display("request sent to the bridge at %0d, planes %s", sent,
             training ? "still training" : "already up");
    if (sent < 0) problem("request not taken before link-up");
    else if (!training) problem("planes came up before the request was sent, case not reached");
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    start = cycle;
    while (caches[0].open_count != 0 && cycle - start < 10_000) @(posedge clk);
    if (caches[0].open_count != 0 || caches[0].done[int'(FOP_RD_SHARED)] != 1 || caches[0].errs != 0)
      problem("request from before link-up did not complete normally");
    repeat (500) @(posedge clk);

    // short outage of both planes with nothing in flight
    kill_plane(0, 1'b0);
    kill_plane(1, 1'b0);
    watch = 1'b0;
    fork
      begin
        longint at;
        poll_down(0, 0, cycle + ResumeWait, at);
        poll_down(0, 1, cycle + ResumeWait, at);
      end
      begin
        longint at;
        poll_down(1, 0, cycle + ResumeWait, at);
        poll_down(1, 1, cycle + ResumeWait, at);
      end
    join
    m = 9;
    caches[0].issue(m, FOP_RD_UNIQUE);
    caches[1].issue(m, FOP_RD_SHARED);
    $display("requests issued at %0d with both planes down", cycle);
    repeat (2_000) @(posedge clk);
    if (caches[0].open_count + caches[1].open_count != 2)
      problem("request completed while both planes were down");
    revive_plane(0);
    revive_plane(1);
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    start = cycle;
    while (caches[0].open_count + caches[1].open_count != 0 && cycle - start < 10_000) @(posedge clk);
    if (caches[0].open_count + caches[1].open_count != 0 || caches[0].errs + caches[1].errs != 0)
      problem("requests from the outage did not complete normally");
    close_failover(32'h1 << ERR_LINK_DOWN | 32'h1 << ERR_UNDECODABLE | 32'h1 << ERR_REPLAY_LIMIT |
                   32'h1 << ERR_TRAIN);
  endtask

  // ===========================================================================
  // Replay buffer full at the kill
  // ===========================================================================

  // Socket 0 stops hearing acks on plane 0 (every flit to it fails its CRC
  // but passes the code) and fills its replay buffer; then the plane dies.
  task automatic test_replay_full();
    longint quiet;
    longint start;
    int acked;
    int unsigned unacked;
    int unsigned carried;
    start_full_traffic();
    ack_logging = 1'b1;
    clear_ack_log();
    fill_plane = 0;
    fill_sent = 0;
    fill_data_index.delete();
    fill_armed = 1'b1;
    repeat (1_000) @(posedge clk);

    quiet = cycle;
    u_bp_p0_ba.set_crc_spoil(1'b1);
    acked = last_ack(0, 0, quiet);
    start = cycle;
    unacked = 0;
    while (unacked < 255 && cycle - start < 2_000) begin
      @(posedge clk);
      unacked = int'(8'(seq_high[0][0] - 8'(acked)));
    end
    carried = 0;
    foreach (fill_data_index[k]) if (fill_data_index[k] > fill_sent - unacked) carried++;
    $display("plane 0 acks to socket 0 cut at %0d (last ack %0d): %0d flits unacknowledged at %0d, %0d of them with data responses",
             quiet, acked, unacked, cycle, carried);
    if (acked < 0) problem("no ack seen before the cut");
    if (unacked < 255) problem($sformatf("replay buffer not full: %0d unacknowledged", unacked));
    if (carried == 0) problem("no data response among the unacknowledged flits");
    kill_plane(0, 1'b0);
    u_bp_p0_ba.set_crc_spoil(1'b0);
    fill_armed = 1'b0;
    ack_logging = 1'b0;
    $display("plane 0 killed both ways at %0d", cycle);
    repeat (5_000) @(posedge clk);
    close_failover(FailoverErrors);
  endtask

  // ===========================================================================
  // Writeback crossing a snoop to the same line during failover
  // ===========================================================================

  // In one cycle socket 0 writes back each of its dirty stream-0 lines and
  // the local agent of home 1 reads the same line unique, which sends SNP_INV
  // to socket 0. Plane 0 dies while the snoops and the WB_DATA cross on it.
  task automatic test_wb_snoop_failover();
    int unsigned picked [$];
    longint start;
    longint killed;
    longint crossings;
    longint early;
    longint answered;
    longint stale;
    longint live;
    longint total;
    profile_full();
    for (int s = 0; s < NumSockets; s++) caches[s].keep_owned_pct = 0;
    stall_limit = FailoverStall;
    ref_model.check_order = 1'b1;
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    total = 0;

    for (int round = 0; round < 4; round++) begin
      picked.delete();

      // dirty stream-0 lines of socket 0, homed on socket 1
      for (int n = round * 2000; n < (round + 1) * 2000 && picked.size() < 24; n++)
        if (stream_of(caches[0].lines[n]) == 1'b0) picked.push_back(n);
      foreach (picked[k]) caches[0].issue(picked[k], FOP_RD_UNIQUE);
      start = cycle;
      while ((caches[0].open_count != 0 || homes[1].open_count() != 0) && cycle - start < 20_000)
        @(posedge clk);
      foreach (picked[k]) caches[0].store(picked[k]);

      // writeback and read unique of each line in the same cycle, then the kill
      crossings = caches[0].wb_crossings;
      early = caches[0].wb_early_snoops;
      answered = caches[0].snoop_data;
      stale = homes[1].stale_wbs;
      live = homes[1].live_wbs;
      foreach (picked[k]) begin
        homes[1].local_write[picked[k]] = 1'b1;
        homes[1].send_snoop(picked[k], 1'b1);
        caches[0].issue(picked[k], FOP_WB);
      end
      repeat (20 + 40 * round) @(posedge clk);
      killed = cycle;
      kill_plane(0, 1'b0);
      start = cycle;
      while ((caches[0].open_count != 0 || homes[1].open_count() != 0) && cycle - start < 20_000)
        @(posedge clk);
      $display("round %0d: %0d writebacks and read uniques, plane 0 killed at %0d; at the cache %0d snoops met an open writeback after its WB_DATA and %0d before its grant, %0d answered with data; home 1 completed %0d writebacks without a write and %0d with one",
               round, picked.size(), killed, caches[0].wb_crossings - crossings,
               caches[0].wb_early_snoops - early, caches[0].snoop_data - answered,
               homes[1].stale_wbs - stale, homes[1].live_wbs - live);
      total += caches[0].wb_crossings - crossings;
      if (caches[0].wb_crossings == crossings)
        problem($sformatf("round %0d: no snoop met an open writeback at the cache", round));
      revive_plane(0);
      wait_link(2'b11, LinkBound);

      // each line read back from its home holds the local agent's write
      foreach (picked[k]) caches[0].issue(picked[k], FOP_RD_SHARED);
      start = cycle;
      while ((caches[0].open_count != 0 || homes[1].open_count() != 0) && cycle - start < 20_000)
        @(posedge clk);
      if (caches[0].open_count != 0) problem($sformatf("round %0d: read-back not complete", round));
    end
    $display("%0d snoops met an open writeback in all", total);
    close_failover(FailoverErrors);
  endtask

  // ===========================================================================
  // Retraining of one plane while the other replays
  // ===========================================================================

  // Every flit from socket 1 on plane 1 fails its CRC for a while, so both
  // sides replay on plane 1 (NAK, then ack time-outs) while plane 0 retrains.
  task automatic test_retrain_replay();
    logic [31:0] replays_before [NumSockets];
    logic [31:0] replays_after [NumSockets];
    longint trained_cycles;
    start_full_traffic();
    for (int s = 0; s < NumSockets; s++)
      reg_read(s, thc_top_off_counter(1, CntReplays), replays_before[s]);

    u_bp_p1_ba.set_crc_spoil(1'b1);
    repeat (20) @(posedge clk);
    replay_overlap = '{0, 0};
    replayed = '{0, 0};
    reg_write(0, thc_top_off_ctrl(), 32'h3 | 32'h1 << (thc_top_ctrl_retrain_shift() + 0));
    $display("plane 0 retrain requested at %0d with plane 1 failing its CRC from socket 1", cycle);
    trained_cycles = 0;
    repeat (1_200) begin
      @(posedge clk);
      if (is_training(phy_tx[0][0])) trained_cycles++;
    end
    u_bp_p1_ba.set_crc_spoil(1'b0);
    for (int s = 0; s < NumSockets; s++)
      reg_read(s, thc_top_off_counter(1, CntReplays), replays_after[s]);
    $display("plane 0 training for %0d of 1200 cycles; plane 1 replays %0d and %0d, %0d flits sent again on plane 1, %0d of them while plane 0 trained",
             trained_cycles, replays_after[0] - replays_before[0],
             replays_after[1] - replays_before[1], replayed[1], replay_overlap[1]);
    if (trained_cycles == 0) problem("plane 0 did not retrain");
    if (replay_overlap[1] == 0) problem("plane 1 did not replay while plane 0 trained");
    wait_link(2'b11, LinkBound);
    repeat (5_000) @(posedge clk);
    close_failover(FailoverErrors);
  endtask

  // ===========================================================================
  // Snoop time-out meeting its late response
  // ===========================================================================

  // One snoop's outcome from the wire: the home's answer must follow a
  // response that carries the epoch of the latest send before it.
  function automatic void judge_snoop(line_addr_t addr, longint answered, output int retries,
                                      output int responses, output string fault);
    epoch_t seen [$];
    epoch_t latest;
    bit     found;
    fault = "";
    retries = -1;
    for (int k = 0; k < snooped_send_ep[addr].size(); k++)
      if (!(snooped_send_ep[addr][k] inside {seen})) seen.push_back(snooped_send_ep[addr][k]);
    retries = seen.size() - 1;
    seen.delete();
    for (int k = 0; k < snooped_rsp_ep[addr].size(); k++)
      if (!(snooped_rsp_ep[addr][k] inside {seen})) seen.push_back(snooped_rsp_ep[addr][k]);
    responses = seen.size();
    if (retries < 0) begin
      fault = $sformatf("snoop of line %h never seen on the link", addr);
      return;
    end
    for (int k = 0; k < snooped_send_at[addr].size(); k++)
      if (snooped_send_at[addr][k] < answered) latest = snooped_send_ep[addr][k];
    found = 1'b0;
    for (int k = 0; k < snooped_rsp_at[addr].size(); k++)
      if (snooped_rsp_ep[addr][k] == latest && snooped_rsp_at[addr][k] + Delay < answered) found = 1'b1;
    if (!found)
      fault = $sformatf("home answered for line %h at %0d before a response with epoch %0d, the latest send, reached the bridge",
                        addr, answered, latest);
  endfunction

  function automatic void watch_line(line_addr_t addr);
    snooped_watch[addr] = 1'b1;
    snooped_send_at[addr].delete();
    snooped_send_ep[addr].delete();
    snooped_send_pl[addr].delete();
    snooped_rsp_at[addr].delete();
    snooped_rsp_ep[addr].delete();
  endfunction

  task automatic snoop_counters(output longint retries, output longint stale);
    logic [31:0] value;
    retries = 0;
    stale = 0;
    for (int p = 0; p < NumPlanes; p++) begin
      reg_read(0, thc_top_off_counter(p, CntSnpRetries), value);
      retries += value;
      reg_read(0, thc_top_off_counter(p, CntStaleRsp), value);
      stale += value;
    end
  endtask

  task automatic settle_snoops();
    longint start;
    start = cycle;
    while (open_total() != 0 && cycle - start < 50_000) @(posedge clk);
    repeat (2 * Delay + 200) @(posedge clk);
  endtask

  // One snoop from home 0 to the caches of socket 1 whose answer the die
  // holds for delay cycles. Returns whether the bridge retried it.
  task automatic snoop_sample(input int unsigned n, input bit dirty, input int unsigned delay,
                              input int unsigned timeout, output int retries);
    longint start;
    longint answered;
    longint retries_before;
    longint stale_before;
    longint retries_after;
    longint stale_after;
    int responses;
    int unsigned c;
    line_addr_t addr;
    string fault;
    addr = homes[0].lines[n];
    c = caches[1].index_of[addr];
    if (dirty) begin
      caches[1].issue(c, FOP_RD_UNIQUE);
      settle_snoops();
      caches[1].store(c);
    end
    snoop_counters(retries_before, stale_before);
    watch_line(addr);
    caches[1].answer_delay[addr] = delay;
    homes[0].local_write[n] = 1'b1;
    homes[0].send_snoop(n, 1'b1);
    start = cycle;
    while (homes[0].busy[n] == HOME_WAIT_SNOOP && cycle - start < 20 * timeout) @(posedge clk);
    answered = cycle;
    settle_snoops();
    snoop_counters(retries_after, stale_after);
    judge_snoop(addr, answered, retries, responses, fault);
    $display("snoop %s line %h, die answer after %0d: %0d retries, %0d responses, counters %0d retries %0d stale",
             dirty ? "dirty" : "clean", addr, delay, retries, responses,
             retries_after - retries_before, stale_after - stale_before);
    if (homes[0].busy[n] == HOME_WAIT_SNOOP) problem($sformatf("snoop of line %h never answered", addr));
    if (fault != "") problem(fault);
    if (retries_after - retries_before != retries)
      problem($sformatf("line %h: %0d retries on the wire, SNP_RETRIES counted %0d", addr, retries,
                        retries_after - retries_before));
    if (stale_after - stale_before != responses - 1)
      problem($sformatf("line %h: %0d responses for one answer, STALE_RSP counted %0d", addr,
                        responses, stale_after - stale_before));
  endtask

  // Pipeline figures of the snoop retry window, Thurso-CCB interface
  // specification, section 3.5: allocation or retry to the snoop's flit at
  // the PHY, and response flit at the PHY to its check.
  localparam int SnpSendFigure  = 10;
  localparam int SnpCheckFigure = 15;

  // Sweep the die's answer delay one cycle at a time across the end of the
  // retry window. A response that reaches the bridge's PHY no later than
  // T + 1 - D_tx - D_rx cycles after the send is accepted and no retry is
  // sent. One that reaches it later is dropped as stale, and every retry
  // leaves exactly T + 1 cycles after the send before it.
  task automatic test_snoop_race(input bit dirty);
    int unsigned timeout;
    int unsigned n;
    int retries;
    int round_trip;
    int last_in;
    int centre;
    int answered_count;
    int retried_count;
    bit edge_in;
    bit edge_out;
    int unsigned sweep_timeout;
    int gap_low;
    int gap_high;
    int gap_min;
    int gap_max;
    int gap_count;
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

    // round trip without a hold, then a time-out a little above it
    snoop_sample(n, 1'b0, 0, 16384, retries);
    round_trip = int'(snooped_rsp_at[addr][0] + Delay - snooped_send_at[addr][0]);
    timeout = round_trip + 80;
    reg_write(0, thc_top_off_snp_timeout(), 32'(timeout));
    last_in = int'(timeout) + 1 - SnpSendFigure - SnpCheckFigure;
    centre = last_in - round_trip;
    $display("snoop round trip %0d cycles, time-out %0d, last accepted arrival %0d, holds from %0d to %0d",
             round_trip, timeout, last_in, centre - 20, centre + 20);
    if (retries != 0) problem("snoop retried without a hold");

    answered_count = 0;
    retried_count = 0;
    edge_in = 1'b0;
    edge_out = 1'b0;
    for (int delay = centre - 20; delay <= centre + 20; delay++) begin
      int arrival;
      int retry_at;
      int previous;
      snoop_sample(n, dirty, delay, timeout, retries);
      arrival = int'(snooped_rsp_at[addr][0] + Delay - snooped_send_at[addr][0]);
      retry_at = -1;
      previous = 0;
      for (int k = 1; k < snooped_send_at[addr].size(); k++) begin
        if (snooped_send_ep[addr][k] != snooped_send_ep[addr][previous]) begin
          int gap;
          gap = int'(snooped_send_at[addr][k] - snooped_send_at[addr][previous]);
          if (retry_at < 0) retry_at = gap;
          if (gap != int'(timeout) + 1)
            problem($sformatf("line %h: retry %0d cycles after the send before it, expected %0d",
                              addr, gap, timeout + 1));
          previous = k;
        end
      end
      $display("  hold %0d: response at the bridge %0d cycles after the send, retry sent at %0d",
               delay, arrival, retry_at);
      if (arrival <= last_in) begin
        answered_count++;
        if (arrival == last_in) edge_in = 1'b1;
        if (retries != 0)
          problem($sformatf("line %h: response %0d cycles after the send, inside the window, retried at %0d",
                            addr, arrival, retry_at));
      end else begin
        retried_count++;
        if (arrival == last_in + 1) edge_out = 1'b1;
        if (retries == 0)
          problem($sformatf("line %h: response %0d cycles after the send, past the window, accepted",
                            addr, arrival));
      end
    end
    $display("%s snoops, time-out %0d: %0d answered, %0d retried, last accepted arrival %0d",
             dirty ? "dirty" : "clean", timeout, answered_count, retried_count, last_in);
    if (!edge_in || !edge_out)
      problem($sformatf("no response reached the bridge %0d or %0d cycles after the send", last_in,
                        last_in + 1));

    // Below SnpIds/4 + 3 cycles the sweep sends every retry whose first pass
    // after the send does not place it in the wheel, and it leaves between
    // T + 1 and T + SnpIds/4 cycles after the send before it. The answer is
    // held past all 15 retries, so the pass phase of each send varies.
    sweep_timeout = SnpIds / 4 - 24;
    reg_write(0, thc_top_off_snp_timeout(), 32'(sweep_timeout));
    gap_low = int'(sweep_timeout) + 1;
    gap_high = int'(sweep_timeout + SnpIds / 4);
    gap_min = gap_high + 1;
    gap_max = 0;
    gap_count = 0;
    for (int sample = 0; sample < 4; sample++) begin
      int previous;
      snoop_sample(n, dirty, 16 * gap_high + 100, 2 * gap_high, retries);
      previous = 0;
      for (int k = 1; k < snooped_send_at[addr].size(); k++) begin
        if (snooped_send_ep[addr][k] != snooped_send_ep[addr][previous]) begin
          int gap;
          gap = int'(snooped_send_at[addr][k] - snooped_send_at[addr][previous]);
          gap_count++;
          if (gap < gap_min) gap_min = gap;
          if (gap > gap_max) gap_max = gap;
          if (gap < gap_low || gap > gap_high)
            problem($sformatf("line %h: retry %0d cycles after the send before it, outside %0d to %0d",
                              addr, gap, gap_low, gap_high));
          previous = k;
        end
      end
      if (retries != 15)
        problem($sformatf("line %h: %0d retries with the answer held past every time-out, expected 15",
                          addr, retries));
    end
    $display("%s snoops, time-out %0d: %0d retries from %0d to %0d cycles after the send before them, window %0d to %0d",
             dirty ? "dirty" : "clean", sweep_timeout, gap_count, gap_min, gap_max, gap_low,
             gap_high);
    if (gap_count == 0) problem("no retry at the short time-out");
    reg_write(0, thc_top_off_snp_timeout(), 32'(timeout));
    snooped_armed = 1'b0;
    close_failover(32'h1 << ERR_SNP_TIMEOUT | 32'h1 << ERR_STALE_EPOCH);
  endtask

  // Snoops on stream 0 sent densely across a plane-0 kill, with a time-out
  // a little above the round trip, so that held and tunneled responses meet
  // expiries at every offset.
  task automatic test_snoop_race_failover();
    int unsigned timeout;
    int unsigned picked [$];
    int unsigned sent;
    int unsigned answered;
    int unsigned retried;
    longint start;
    longint killed;
    longint detected;
    longint retries_before;
    longint stale_before;
    longint retries_after;
    longint stale_after;
    longint total_retries;
    longint total_stale;
    int retries;
    int responses;
    string fault;
    longint answered_at [int unsigned];
    set_straight_all();
    profile_light();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    snooped_home = 0;
    snooped_armed = 1'b1;
    for (int n = 0; n < homes[0].lines.size() && picked.size() < 601; n++)
      if (stream_of(homes[0].lines[n]) == 1'b0) picked.push_back(n);

    // time-out a little above the round trip of one snoop
    snoop_sample(picked[0], 1'b0, 0, 16384, retries);
    timeout = 100 + int'(snooped_rsp_at[homes[0].lines[picked[0]]][0] + Delay -
                         snooped_send_at[homes[0].lines[picked[0]]][0]);
    void'(picked.pop_front());
    reg_write(0, thc_top_off_snp_timeout(), 32'(timeout));
    $display("snoop time-out set to %0d cycles", timeout);
    foreach (picked[k]) watch_line(homes[0].lines[picked[k]]);
    snoop_counters(retries_before, stale_before);

    // one snoop every four cycles, the kill after the first hundred
    sent = 0;
    killed = -1;
    fork
      begin
        foreach (picked[k]) begin
          homes[0].local_write[picked[k]] = 1'b1;
          homes[0].send_snoop(picked[k], 1'b1);
          sent++;
          repeat (4) @(posedge clk);
          if (sent == 100) begin
            killed = cycle;
            kill_plane(0, 1'b0);
          end
        end
      end
      begin
        wait (killed >= 0);
        detect_down(0, detected);
      end
      begin
        // the home's answer for each line, as it happens
        int unsigned pending [$];
        pending = picked;
        start = cycle;
        while (pending.size() > 0 && cycle - start < 200_000) begin
          @(posedge clk);
          for (int k = pending.size() - 1; k >= 0; k--) begin
            if (homes[0].busy[pending[k]] == HOME_IDLE && snooped_send_at[homes[0].lines[pending[k]]].size() > 0) begin
              answered_at[pending[k]] = cycle;
              pending.delete(k);
            end
          end
        end
      end
    join
    settle_snoops();
    snoop_counters(retries_after, stale_after);

    answered = 0;
    retried = 0;
    total_retries = 0;
    total_stale = 0;
    foreach (picked[k]) begin
      line_addr_t addr;
      addr = homes[0].lines[picked[k]];
      if (!answered_at.exists(picked[k])) begin
        problem($sformatf("snoop of line %h never answered", addr));
        continue;
      end
      answered++;
      judge_snoop(addr, answered_at[picked[k]], retries, responses, fault);
      if (fault != "") problem(fault);
      if (retries > 0) retried++;
      total_retries += retries;
      total_stale += responses - 1;
    end
    $display("%0d snoops across the kill at %0d: %0d answered, %0d retried, %0d retries and %0d late responses on the wire; counters %0d and %0d",
             picked.size(), killed, answered, retried, total_retries, total_stale,
             retries_after - retries_before, stale_after - stale_before);
    if (retried == 0 || retried == answered) problem("time-outs did not straddle the failover");
    if (retries_after - retries_before != total_retries)
      problem($sformatf("%0d retries on the wire, SNP_RETRIES counted %0d", total_retries,
                        retries_after - retries_before));
    if (stale_after - stale_before != total_stale)
      problem($sformatf("%0d late responses on the wire, STALE_RSP counted %0d", total_stale,
                        stale_after - stale_before));
    snooped_armed = 1'b0;
    close_failover(FailoverErrors);
  endtask

  // ===========================================================================
  // Directed tests of the failover model
  // ===========================================================================

  // Socket 0 is side A of the tests and socket 1 side B.

  localparam longint ReadBound   = 5_000;
  localparam longint TunnelBound = 2 * ResumeBound;

  // events that wait_both looks for
  localparam int unsigned EvTrainStart = 0;
  localparam int unsigned EvTrainEnd   = 1;
  localparam int unsigned EvReport     = 2;
  localparam int unsigned EvTunnel     = 3;

  // training starts and ends of each transmitter, once armed
  bit     plane_watch;
  bit     plane_training [NumSockets][NumPlanes];
  longint train_start    [NumSockets][NumPlanes][$];
  longint train_end      [NumSockets][NumPlanes][$];

  initial plane_watch = 1'b0;

  always @(posedge clk) begin
    if (plane_watch) begin
      for (int s = 0; s < NumSockets; s++) begin
        for (int p = 0; p < NumPlanes; p++) begin
          bit training;
          training = is_training(phy_tx[s][p]);
          if (training && !plane_training[s][p]) train_start[s][p].push_back(cycle);
          if (!training && plane_training[s][p] && phy_tx[s][p] != '0)
            train_end[s][p].push_back(cycle);
          if (training || phy_tx[s][p] != '0) plane_training[s][p] = training;
        end
      end
    end
  end

  function automatic void ft_arm();
    for (int s = 0; s < NumSockets; s++) begin
      for (int p = 0; p < NumPlanes; p++) begin
        plane_training[s][p] = 1'b0;
        train_start[s][p].delete();
        train_end[s][p].delete();
        report_at[s][p] = -1;
      end
      resume_p0_at[s] = -1;
    end
    plane_watch = 1'b1;
    failover_arm(0);
  endfunction

  function automatic longint first_after(longint events[$], longint after);
    foreach (events[k]) if (events[k] > after) return events[k];
    return -1;
  endfunction

  // wait until both sockets show an event of plane 0 after a cycle, or the
  // bound passes
  task automatic wait_both(input int unsigned kind, input longint after, input longint bound,
                           output longint at [NumSockets]);
    longint start;
    start = cycle;
    forever begin
      for (int s = 0; s < NumSockets; s++) begin
        case (kind)
          EvTrainStart: at[s] = first_after(train_start[s][0], after);
          EvTrainEnd:   at[s] = first_after(train_end[s][0], after);
          EvReport:     at[s] = (report_at[s][1] > after) ? report_at[s][1] : -1;
          default:      at[s] = (failover_tunnel_at[s] > after) ? failover_tunnel_at[s] : -1;
        endcase
      end
      if ((at[0] >= 0 && at[1] >= 0) || cycle - start > bound) break;
      @(posedge clk);
    end
  endtask

  // Whether an ack that socket s received on plane p by cycle by covers seq,
  // sent at cycle sent. Acks are counted on from the last one received
  // before the send, so a window of more than 128 flits does not alias.
  function automatic bit ack_passes(int unsigned s, int unsigned p, seq_t seq, longint sent,
                                    longint by);
    seq_t base;
    seq_t need;
    int   n;
    base = 8'hFF;
    n = 0;
    while (n < ack_log[s][p].size() && ack_log[s][p][n].at + Delay <= sent) begin
      base = ack_log[s][p][n].ack;
      n++;
    end
    need = seq - base;
    if (need == 0) return 1'b1;
    for (; n < ack_log[s][p].size(); n++) begin
      if (ack_log[s][p][n].at + Delay > by) break;
      if (seq_t'(ack_log[s][p][n].ack - base) >= need) return 1'b1;
    end
    return 1'b0;
  endfunction

  // the peer's ack on plane 1 covers socket s's plane-down report by a cycle
  function automatic bit report_acked(int unsigned s, longint by);
    return report_at[s][1] >= 0 && ack_passes(s, 1, report_seq[s][1], report_at[s][1], by);
  endfunction

  // Open work drains within a bound, else the test ends here rather than
  // after the long drain of close_failover.
  task automatic ft_drain(input string what);
    longint start;
    traffic(1'b0);
    start = cycle;
    while (open_total() != 0 && cycle - start < 2 * ReadBound) @(posedge clk);
    if (open_total() != 0) begin
      problem($sformatf("%s: %0d transactions still open %0d cycles later", what, open_total(),
                        2 * ReadBound));
      report_state();
      ref_model.report_flight(10);
      finish_test(problems[0]);
    end
  endtask

  task automatic clear_interrupts();
    for (int s = 0; s < NumSockets; s++) begin
      reg_write(s, thc_top_off_err_log(), 32'(thc_top_err_log_valid_mask()));
      reg_write(s, thc_top_off_int_status(), 32'hFFFF_FFFF);
    end
  endtask

  // plane 0 down again after its retraining, and ERR_LINK_DOWN since then
  task automatic check_plane0_stays_up(input longint retrained);
    logic [31:0] value;
    for (int s = 0; s < NumSockets; s++) begin
      longint again;
      again = first_after(train_start[s][0], retrained);
      if (again >= 0)
        problem($sformatf("socket %0d took plane 0 down again at %0d after its retraining at %0d",
                          s, again, retrained));
      reg_read(s, thc_top_off_int_status(), value);
      if (value[ERR_LINK_DOWN]) begin
        logic [31:0] context_value;
        reg_read(s, thc_top_off_err_log(), value);
        reg_read(s, thc_top_off_err_ctx(), context_value);
        problem($sformatf("socket %0d logged ERR_LINK_DOWN after plane 0 retrained (ERR_LOG %h, ERR_CTX %h)",
                          s, value, context_value));
      end
    end
  endtask

  // stream map of both sockets back to stream s on plane s
  task automatic wait_map_home(input longint bound, output longint at);
    logic [31:0] status [NumSockets];
    longint start;
    start = cycle;
    at = -1;
    while (at < 0 && cycle - start < bound) begin
      for (int s = 0; s < NumSockets; s++) read_status(s, status[s]);
      if (field(status[0], thc_top_status_stream_plane_mask(), thc_top_status_stream_plane_shift()) == 2 &&
          field(status[1], thc_top_status_stream_plane_mask(), thc_top_status_stream_plane_shift()) == 2 &&
          status[0][1:0] == 2'b11 && status[1][1:0] == 2'b11)
        at = cycle;
      else repeat (50) @(posedge clk);
    end
    for (int s = 0; s < NumSockets; s++)
      $display("socket %0d: STATUS %h (planes up %b, stream map %b, recovering %0d)", s, status[s],
               status[s][1:0], 2'(field(status[s], thc_top_status_stream_plane_mask(),
                                        thc_top_status_stream_plane_shift())),
               (status[s] & 32'(thc_top_status_recovering_mask())) != 0);
  endtask

  // FT-1: side A's plane-down report held on plane 1 until plane 0 has
  // retrained and B's pending plane-0 flits are acknowledged there. Plane 0
  // dies from B to A only, so A detects it first and B follows on A's
  // training blocks.
  task automatic test_ft1_held_report();
    longint killed;
    longint detected [NumSockets];
    longint reported [NumSockets];
    longint retrained [NumSockets];
    longint tunnel [NumSockets];
    longint trained;
    longint covered;
    longint released;
    longint home_at;
    longint start;
    seq_t   pending;
    int     acked;
    profile_random();
    stall_limit = FailoverStall;
    ref_model.check_order = 1'b1;
    reset_all();
    write_both(thc_top_off_replay_limit(), 32'd255);
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    repeat (FailoverWarmUp) @(posedge clk);

    // acks from a little before the kill, enough to know what was pending
    ack_logging = 1'b1;
    clear_ack_log();
    repeat (4 * Delay) @(posedge clk);

    // The link holds up to 255 replays on plane 1, about 130,000 cycles,
    // so only the report is held and plane 1 stays up.
    ft_arm();
    watch = 1'b0;
    killed = cycle;
    u_bp_p0_ba.kill(KillNoise);
    u_bp_p1_ab.set_crc_spoil(1'b1);
    pending = seq_high[1][0];
    acked = last_ack(1, 0, killed);
    $display("FT-1: plane 0 from socket 1 to socket 0 killed and plane 1 from socket 0 to socket 1 failing its CRC at %0d; socket 1 last sent plane-0 seq %0d, last ack received %0d",
             killed, pending, acked);
    if (ack_passes(1, 0, pending, killed, killed)) problem("FT-1 stimulus: socket 1 had no unacknowledged plane-0 flit at the kill");

    wait_both(EvTrainStart, killed, ResumeWait, detected);
    wait_both(EvReport, killed, ResumeWait, reported);
    $display("FT-1: plane 0 taken down by socket 0 at %0d and socket 1 at %0d; plane-down reports on plane 1 sent at %0d and %0d",
             detected[0], detected[1], reported[0], reported[1]);
    if (detected[0] < 0 || detected[1] < 0) problem("FT-1 stimulus: plane 0 not taken down on both sides");
    else if (detected[0] > detected[1]) problem("FT-1 stimulus: socket 1 detected the loss of plane 0 first");
    if (reported[0] < 0) problem("FT-1 stimulus: socket 0 sent no plane-down report on plane 1");

    u_bp_p0_ba.revive();
    $display("FT-1: plane 0 revived at %0d", cycle);
    wait_both(EvTrainEnd, killed, LinkBound, retrained);
    trained = (retrained[0] > retrained[1]) ? retrained[0] : retrained[1];
    $display("FT-1: plane 0 retrained, first flits sent by socket 0 at %0d and socket 1 at %0d",
             retrained[0], retrained[1]);
    if (retrained[0] < 0 || retrained[1] < 0) begin
      problem("FT-1: plane 0 did not retrain with plane 1 held");
      report_state();
      finish_test(problems[0]);
    end
    clear_interrupts();

    // socket 1's plane-0 flits from before the kill, acknowledged on plane 0
    start = cycle;
    covered = -1;
    while (covered < 0 && cycle - start < ResumeWait) begin
      @(posedge clk);
      if (ack_passes(1, 0, pending, killed, cycle)) covered = cycle;
    end
    $display("FT-1: socket 1 plane-0 seq %0d acknowledged on plane 0 by %0d; no tunnel header yet from socket 1 (%0d)",
             pending, covered, failover_tunnel_at[1]);
    if (covered < 0) problem("FT-1 stimulus: socket 1's plane-0 flits not acknowledged after the retraining");
    if (report_acked(0, cycle)) problem("FT-1 stimulus: socket 0's report reached socket 1 before the release");

    // the held report and what followed it reach socket 1
    u_bp_p1_ab.set_crc_spoil(1'b0);
    released = cycle;
    resume_armed = 1'b1;
    for (int s = 0; s < NumSockets; s++) resume_p0_at[s] = -1;
    $display("FT-1: plane 1 from socket 0 clean again at %0d", released);
    wait_map_home(TunnelBound, home_at);
    start = cycle;
    while ((resume_p0_at[0] < 0 || resume_p0_at[1] < 0) && cycle - start < TunnelBound) @(posedge clk);
    wait_both(EvTunnel, killed, 0, tunnel);

    // The stream map can come home before the held report is replayed on
    // plane 1, so wait for the report before judging what it did.
    start = cycle;
    while (!report_acked(0, cycle) && cycle - start < TunnelBound) @(posedge clk);
    $display("FT-1: tunnel headers for plane 0 sent on plane 1 by socket 0 at %0d and socket 1 at %0d; socket 0's report acknowledged by socket 1: %0d",
             failover_tunnel_at[0], failover_tunnel_at[1], report_acked(0, cycle));
    if (!report_acked(0, cycle)) problem("FT-1 stimulus: socket 0's report never reached socket 1");
    $display("FT-1: stream map home on both sides at %0d; first new stream-0 message on plane 0 after the release from socket 0 at %0d, socket 1 at %0d",
             home_at, resume_p0_at[0], resume_p0_at[1]);
    for (int s = 0; s < NumSockets; s++)
      $display("FT-1: socket %0d trained plane 0 at %p and sent flits again at %p", s,
               train_start[s][0], train_end[s][0]);
    check_plane0_stays_up(trained);
    if (home_at < 0) problem("FT-1: stream 0 not back on plane 0 on both sides");
    for (int s = 0; s < NumSockets; s++)
      if (resume_p0_at[s] < 0) problem($sformatf("FT-1: socket %0d sent no new stream-0 message on plane 0", s));
    resume_armed = 1'b0;
    ack_logging = 1'b0;
    ft_drain("FT-1");
    watch = 1'b1;
    close_failover(FailoverErrors);
  endtask

  // FT-6: both plane-down reports held on plane 1 until plane 0 has
  // retrained, with no flit outstanding on plane 0 at the kill. Plane 0 dies
  // from B to A only. B cannot follow on A's report, which plane 1 holds, so
  // it detects the loss itself on A's training blocks.
  task automatic test_ft6_early_retrain();
    string  reason;
    longint killed;
    longint detected [NumSockets];
    longint reported [NumSockets];
    longint retrained [NumSockets];
    longint tunnel [NumSockets];
    longint trained;
    longint released;
    longint home_at;
    longint start;
    logic [31:0] value [NumSockets];
    int unsigned picked [NumSockets][$];
    profile_light();
    stall_limit = FailoverStall;
    ref_model.check_order = 1'b1;
    reset_all();
    write_both(thc_top_off_replay_limit(), 32'd255);
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    repeat (2_000) @(posedge clk);
    drain(reason);
    if (reason != "") problem(reason);

    // nothing outstanding on plane 0
    start = cycle;
    forever begin
      for (int s = 0; s < NumSockets; s++) reg_read(s, thc_top_off_plane_status(0), value[s]);
      if ((value[0] & value[1] & 32'(thc_top_plane_status_idle_mask())) != 0) break;
      if (cycle - start > 5_000) begin
        problem($sformatf("FT-6 stimulus: plane 0 not idle (P0_STATUS %h %h)", value[0], value[1]));
        break;
      end
    end

    ft_arm();
    ack_logging = 1'b1;
    clear_ack_log();
    watch = 1'b0;
    u_bp_p1_ab.set_crc_spoil(1'b1);
    u_bp_p1_ba.set_crc_spoil(1'b1);
    repeat (4) @(posedge clk);
    killed = cycle;
    u_bp_p0_ba.kill(KillNoise);
    $display("FT-6: plane 1 failing its CRC both ways, plane 0 from socket 1 to socket 0 killed at %0d with both sides idle on plane 0",
             killed);
    wait_both(EvTrainStart, killed, ResumeWait, detected);
    wait_both(EvReport, killed, ResumeWait, reported);
    $display("FT-6: plane 0 taken down by socket 0 at %0d and socket 1 at %0d; plane-down reports on plane 1 sent at %0d and %0d",
             detected[0], detected[1], reported[0], reported[1]);
    if (detected[0] < 0 || detected[1] < 0) problem("FT-6 stimulus: plane 0 not taken down on both sides");
    if (reported[0] < 0 || reported[1] < 0) problem("FT-6 stimulus: a plane-down report was not sent");

    u_bp_p0_ba.revive();
    $display("FT-6: plane 0 revived at %0d", cycle);
    wait_both(EvTrainEnd, killed, LinkBound, retrained);
    trained = (retrained[0] > retrained[1]) ? retrained[0] : retrained[1];
    $display("FT-6: plane 0 retrained, first flits sent by socket 0 at %0d and socket 1 at %0d; tunnel headers so far %0d %0d",
             retrained[0], retrained[1], failover_tunnel_at[0], failover_tunnel_at[1]);
    if (retrained[0] < 0 || retrained[1] < 0) begin
      problem("FT-6: plane 0 did not retrain with plane 1 held");
      report_state();
      finish_test(problems[0]);
    end
    for (int s = 0; s < NumSockets; s++) begin
      if (failover_tunnel_at[s] >= 0)
        problem($sformatf("FT-6 stimulus: socket %0d sent its tunnel header at %0d, before plane 0 retrained",
                          s, failover_tunnel_at[s]));
      if (report_acked(s, cycle))
        problem($sformatf("FT-6 stimulus: socket %0d's report crossed before plane 0 retrained", s));
    end
    clear_interrupts();

    // the reports cross, then one remote read unique on each line
    repeat (200) @(posedge clk);
    u_bp_p1_ab.set_crc_spoil(1'b0);
    u_bp_p1_ba.set_crc_spoil(1'b0);
    released = cycle;
    $display("FT-6: plane 1 clean again at %0d", released);
    wait_both(EvTunnel, killed, TunnelBound, tunnel);
    $display("FT-6: tunnel headers for plane 0 sent on plane 1 by socket 0 at %0d and socket 1 at %0d; reports acknowledged on plane 1: %0d %0d",
             tunnel[0], tunnel[1], report_acked(0, cycle), report_acked(1, cycle));
    for (int s = 0; s < NumSockets; s++)
      if (!report_acked(s, cycle)) problem($sformatf("FT-6 stimulus: socket %0d's report never crossed plane 1", s));
    for (int s = 0; s < NumSockets; s++) begin
      for (int st = 0; st < NumStreams; st++) begin
        for (int n = 0; n < caches[s].lines.size(); n++) begin
          if (stream_of(caches[s].lines[n]) == 1'(st) && caches[s].state[n] == ST_I &&
              !caches[s].busy[n]) begin
            picked[s].push_back(n);
            break;
          end
        end
      end
      for (int k = 0; k < picked[s].size(); k++) caches[s].issue(picked[s][k], FOP_RD_UNIQUE);
    end
    $display("FT-6: RD_UNIQUE of one stream-0 and one stream-1 line from each socket at %0d", cycle);
    start = cycle;
    while (caches[0].open_count + caches[1].open_count != 0 && cycle - start < ReadBound)
      @(posedge clk);
    for (int s = 0; s < NumSockets; s++) begin
      for (int k = 0; k < picked[s].size(); k++) begin
        $display("FT-6: socket %0d RD_UNIQUE of stream-%0d line %h %s", s,
                 stream_of(caches[s].lines[picked[s][k]]), caches[s].lines[picked[s][k]],
                 caches[s].busy[picked[s][k]] ? "still open" : "completed");
        if (caches[s].busy[picked[s][k]])
          problem($sformatf("FT-6: RD_UNIQUE of stream-%0d line %h from socket %0d open %0d cycles after it was issued (plane 0 retrained at %0d, tunnel headers %0d %0d)",
                            stream_of(caches[s].lines[picked[s][k]]), caches[s].lines[picked[s][k]],
                            s, cycle - start, trained, tunnel[0], tunnel[1]));
      end
    end
    wait_map_home(TunnelBound, home_at);
    for (int s = 0; s < NumSockets; s++)
      $display("FT-6: socket %0d trained plane 0 at %p and sent flits again at %p", s,
               train_start[s][0], train_end[s][0]);
    // Both reports cross only after the retraining, so they are stale, and
    // whether a tunnel header follows them is not judged.
    if (tunnel[0] < 0 || tunnel[1] < 0) $display("FT-6: a side sent no tunnel header for plane 0");
    if (home_at < 0) problem("FT-6: stream map not back to stream s on plane s on both sides");
    check_plane0_stays_up(trained);
    ack_logging = 1'b0;

    // a stuck read would hold the drain for its whole limit
    if (caches[0].open_count + caches[1].open_count != 0) begin
      report_state();
      finish_test(problems[0]);
    end
    ft_drain("FT-6");
    watch = 1'b1;
    close_failover(FailoverErrors);
  endtask

  // snoop time-out of FT-4, about the round trip of an undisturbed snoop
  localparam int unsigned Ft4Timeout = 200;

  // A restore that cannot drain holds stream p, then both streams, for 2,048
  // cycles each, and then releases both on their planes for 2,048 cycles.
  localparam longint RestoreGiveUp = 2 * 2_048 + 200;

  // snoops of one line as they reach socket 1's PHY, by epoch, first arrival
  bit         arrive_armed;
  line_addr_t arrive_line;
  longint     arrive_at [epoch_t];

  initial arrive_armed = 1'b0;

  always @(posedge clk) begin
    if (arrive_armed) begin
      for (int p = 0; p < NumPlanes; p++) begin
        if (is_training(phy_rx[1][p]) || !is_sequenced(phy_rx[1][p])) continue;
        for (int slot = 0; slot < NumHdrSlots; slot++) begin
          hdr_t header;
          header = header_at(phy_rx[1][p], slot);
          if (header.mtype inside {MSG_SNP_SHARED, MSG_SNP_INV} &&
              header.body.txn.addr == arrive_line && !arrive_at.exists(header.body.txn.epoch))
            arrive_at[header.body.txn.epoch] = cycle;
        end
      end
    end
  end

  // FT-4: a stream-0 snoop sent on plane 1 while plane 0 has retrained but
  // stream 0 is not yet restored, lost with plane 1, then timed out
  task automatic test_ft4_snoop_retry();
    longint killed;
    longint handed;
    longint retrained [NumSockets];
    longint sent;
    longint lost;
    longint start;
    longint answered;
    longint detected;
    longint tunnel [NumSockets];
    logic [31:0] status;
    epoch_t first;
    int unsigned n;
    int unsigned m;
    line_addr_t addr;
    set_straight_all();
    profile_light();
    stall_limit = FailoverStall;
    ref_model.check_order = 1'b1;
    reset_all();
    write_both(thc_top_off_replay_limit(), 32'd255);
    reg_write(0, thc_top_off_snp_timeout(), 32'(Ft4Timeout));
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    n = 0;
    while (stream_of(homes[0].lines[n]) != 1'b0) n++;
    addr = homes[0].lines[n];
    m = 0;
    while (stream_of(caches[0].lines[m]) != 1'b1) m++;
    snooped_home = 0;
    watch_line(addr);
    snooped_armed = 1'b1;

    // plane 0 fails over to plane 1
    ft_arm();
    killed = cycle;
    kill_plane(0, 1'b0);
    wait_both(EvTunnel, killed, ResumeWait, tunnel);
    repeat (Settle) @(posedge clk);
    handed = cycle;
    $display("FT-4: plane 0 killed at %0d, tunnel headers on plane 1 at %0d and %0d", killed,
             tunnel[0], tunnel[1]);
    if (tunnel[0] < 0 || tunnel[1] < 0) problem("FT-4 stimulus: plane 0 did not fail over");

    // Acks to socket 0 on plane 1 are lost, and one request leaves a flit
    // unacknowledged there, so stream 0 cannot be restored.
    watch = 1'b0;
    u_bp_p1_ba.set_crc_spoil(1'b1);
    caches[0].issue(m, FOP_RD_SHARED);
    repeat (2 * Delay) @(posedge clk);
    revive_plane(0);
    wait_both(EvTrainEnd, handed, LinkBound, retrained);
    $display("FT-4: plane 0 retrained, first flits from socket 0 at %0d and socket 1 at %0d",
             retrained[0], retrained[1]);

    // the restore gives up and releases stream 0 on plane 1
    while (cycle < retrained[0] + RestoreGiveUp) @(posedge clk);
    read_status(0, status);
    $display("FT-4: socket 0 STATUS %h before the snoop", status);
    if (status[0] != 1'b1) problem("FT-4 stimulus: plane 0 not up on socket 0");
    if (field(status, thc_top_status_stream_plane_mask(), thc_top_status_stream_plane_shift()) != 3)
      problem("FT-4 stimulus: stream 0 restored before the snoop");

    // the snoop goes out on plane 1, which dies before delivering it
    arrive_line = addr;
    arrive_at.delete();
    arrive_armed = 1'b1;
    homes[0].local_write[n] = 1'b1;
    homes[0].send_snoop(n, 1'b1);
    start = cycle;
    while (snooped_send_at[addr].size() == 0 && cycle - start < 1_500) @(posedge clk);
    kill_plane(1, 1'b0);
    u_bp_p1_ba.set_crc_spoil(1'b0);
    lost = cycle;
    first = '0;
    sent = -1;
    if (snooped_send_at[addr].size() > 0) begin
      first = snooped_send_ep[addr][0];
      sent = snooped_send_at[addr][0];
    end
    $display("FT-4: snoop of line %h issued at %0d, first sent at %0d (epoch %0d) on plane %0d, plane 1 killed at %0d",
             addr, start, sent, first, (sent < 0) ? -1 : snooped_send_pl[addr][0], lost);
    if (sent < 0) problem("FT-4 stimulus: the snoop was not sent");
    else if (snooped_send_pl[addr][0] != 1) problem("FT-4 stimulus: the snoop was not sent on plane 1");
    else if (arrive_at.exists(first)) problem("FT-4 stimulus: the snoop reached socket 1 before plane 1 died");
    detect_down(1, detected);

    // the home's one answer, then plane 1 back
    start = cycle;
    while (homes[0].busy[n] == HOME_WAIT_SNOOP && cycle - start < ResumeWait) @(posedge clk);
    answered = cycle;
    repeat (2 * Delay) @(posedge clk);
    $display("FT-4: home 0 answered at %0d; sends of the snoop at %p with epochs %p", answered,
             snooped_send_at[addr], snooped_send_ep[addr]);
    foreach (arrive_at[e]) $display("FT-4: epoch %0d first reached socket 1 at %0d", e, arrive_at[e]);
    if (homes[0].busy[n] == HOME_WAIT_SNOOP) problem("FT-4: the snoop was never answered");
    if (!arrive_at.exists(first)) problem("FT-4: the original snoop never reached socket 1");
    foreach (arrive_at[e]) begin
      if (e != first && (!arrive_at.exists(first) || arrive_at[e] < arrive_at[first]))
        problem($sformatf("FT-4: the retry with epoch %0d reached socket 1 at %0d, before the original snoop (epoch %0d, %0d)",
                          e, arrive_at[e], first, arrive_at.exists(first) ? arrive_at[first] : -1));
    end
    if (arrive_at.size() < 2) problem("FT-4 stimulus: the snoop did not time out before its answer");
    arrive_armed = 1'b0;
    snooped_armed = 1'b0;

    revive_plane(1);
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    close_failover(FailoverErrors);
  endtask

  // The carrier of the nested copy of plane-0 flit g+1 is numbered K + G + 1
  // after it on plane 0, for K tunneled flits and G plane-1 flits from the
  // last one socket 0 took on plane 1 up to the nested tunnel header.
  localparam int unsigned NestOffset = 255;

  // ack time-out of socket 1 in FT-2, so that its plane-1 replays come soon
  localparam int unsigned NestAckTimeout = 100;

  // Socket 0 stops taking socket 1's plane-1 flits this long after the kill:
  // early enough to leave the target among those not yet taken, late enough
  // that socket 1's plane-1 window does not fill before its tunnel header.
  localparam int unsigned NestHoldLead = 40;

  // FT-2: socket 1 tunnels its undelivered plane-0 flits on plane 1, plane 1
  // dies before socket 0 takes them, and plane 0 comes back first
  task automatic test_ft2_nested_copy();
    longint killed;
    longint detected [NumSockets];
    longint held;
    longint released;
    longint resent;
    longint lost;
    longint start;
    longint retrained [NumSockets];
    logic [31:0] value;
    int unsigned tunneled;
    int unsigned gap;
    int unsigned offset;
    seq_t   header_seq;
    seq_t   target;
    seq_t   seen_p0;
    seq_t   seen_p1;
    reset_full_traffic();
    write_both(thc_top_off_replay_limit(), 32'd255);
    reg_write(1, thc_top_off_ack_timeout(), 32'(NestAckTimeout));
    run_full_traffic();

    // plane 0 dies from socket 1; socket 0 then stops taking socket 1's
    // plane-1 flits, so that it can be brought to any of them later
    ft_arm();
    nest_clear();
    nest_armed = 1'b1;
    watch = 1'b0;
    killed = cycle;
    u_bp_p0_ba.kill(KillNoise);
    repeat (NestHoldLead) @(posedge clk);
    u_bp_p1_ba.set_crc_spoil(1'b1);
    held = cycle;
    wait_both(EvTrainStart, killed, ResumeWait, detected);
    start = cycle;
    while (failover_tunnel_at[1] < 0 && cycle - start < ResumeWait) @(posedge clk);
    $display("FT-2: plane 0 from socket 1 to socket 0 killed at %0d; taken down by socket 0 at %0d and socket 1 at %0d; plane 1 from socket 1 failing its CRC from %0d; socket 1 tunnel header on plane 1 at %0d",
             killed, detected[0], detected[1], held, failover_tunnel_at[1]);

    // Socket 0 takes socket 1's plane-1 flits up to the target in the next
    // replay, and plane 1 dies as the target reaches it: one backplane delay
    // and the deskew of the slowest lane after the send.
    tunneled = failover_tunnel_len[1];
    header_seq = failover_tunnel_seq[1];
    gap = (NestOffset - 1 > tunneled) ? NestOffset - 1 - tunneled : 0;
    target = seq_t'(header_seq - gap);
    repeat (8) @(posedge clk);
    u_bp_p1_ba.set_crc_spoil(1'b0);
    released = cycle;
    resent = -1;
    while (resent < 0 && cycle - released < 4 * NestAckTimeout) begin
      @(posedge clk);
      if (phy_tx[1][1] != '0 && !is_training(phy_tx[1][1]) && is_sequenced(phy_tx[1][1]) &&
          flit_payload(phy_tx[1][1]).ctrl.seq == target)
        resent = cycle;
    end
    while (resent >= 0 && cycle < resent + Delay + 1 + u_bp_p1_ba.skew_max) @(posedge clk);
    kill_plane(1, 1'b0);
    lost = cycle;
    $display("FT-2: %0d plane-0 flits tunneled behind plane-1 seq %0d; plane 1 clean from %0d, seq %0d sent again at %0d, plane 1 killed at %0d",
             tunneled, header_seq, released, target, resent, lost);
    if (failover_tunnel_at[1] < 0) problem("FT-2 stimulus: socket 1 sent no tunnel header on plane 1");
    else if (tunneled == 0 || gap == 0) problem($sformatf("FT-2 stimulus: %0d tunneled flits, no plane-1 gap fits", tunneled));
    else if (resent < 0) problem($sformatf("FT-2 stimulus: plane-1 seq %0d not sent again", target));
    repeat (2 * Delay) @(posedge clk);
    reg_read(0, thc_top_off_plane_status(0), value);
    seen_p0 = seq_t'(field(value, thc_top_plane_status_last_good_mask(), thc_top_plane_status_last_good_shift()));
    reg_read(0, thc_top_off_plane_status(1), value);
    seen_p1 = seq_t'(field(value, thc_top_plane_status_last_good_mask(), thc_top_plane_status_last_good_shift()));
    $display("FT-2: socket 0 last good on plane 0 %0d, on plane 1 %0d (wanted %0d)", seen_p0,
             seen_p1, target);
    if (seen_p1 != target) problem($sformatf("FT-2 stimulus: socket 0 took plane-1 seq %0d, not %0d", seen_p1, target));

    // plane 0 back first, then the nested copy on it
    repeat (Outage) @(posedge clk);
    revive_plane(0);
    $display("FT-2: plane 0 revived at %0d", cycle);
    wait_both(EvTrainEnd, lost, LinkBound, retrained);
    start = cycle;
    while (nest_carrier_at < 0 && cycle - start < ResumeWait) @(posedge clk);
    offset = int'(seq_t'(nest_carrier_seq - seq_t'(nest_last_good + 1)));
    $display("FT-2: plane 0 retrained at %0d and %0d; socket 1 tunnel of plane 1 on plane 0 at %0d, nested tunnel header at %0d, carrier of the nested copy of plane-0 seq %0d at %0d with seq %0d, %0d after it",
             retrained[0], retrained[1], nest_outer_at, nest_inner_at,
             seq_t'(nest_last_good + 1), nest_carrier_at, nest_carrier_seq, offset);
    if (seen_p0 != nest_last_good)
      problem($sformatf("FT-2: socket 0 shows last good %0d on plane 0, the tunnel header %0d",
                        seen_p0, nest_last_good));
    if (nest_carrier_at < 0) problem("FT-2 stimulus: no nested copy seen on plane 0");
    else if (offset != NestOffset)
      problem($sformatf("FT-2 stimulus: nested copy carried %0d after its original, not %0d", offset,
                        NestOffset));
    else if (nest_carrier_txns == 0)
      problem("FT-2 stimulus: the nested copy holds no transaction message, so the reference model could not see it twice");
    $display("FT-2: the nested copy holds %0d transaction messages", nest_carrier_txns);
    nest_armed = 1'b0;
    repeat (Settle) @(posedge clk);
    revive_plane(1);
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    ft_drain("FT-2");
    close_failover(FailoverErrors);
  endtask

  // ===========================================================================
  // FT-3: a tunneled copy outlives the retraining of its plane
  // ===========================================================================

  // FT-3 steering at the falling edge, so that a knob set from a flit on
  // phy_tx acts on that same flit when the backplane samples it. Only socket
  // 0's tunnel of plane 1 on plane 0 fails its CRC, so plane 0 keeps
  // carrying acks while the copies stay undelivered.
  bit          copy_hold;
  bit          copy_seen;
  longint      copy_header_at;
  seq_t        copy_header_seq;
  int unsigned copy_count;
  seq_t        copy_last_good;
  seq_t        copy_tunnel_last;
  int          copy_position;
  int unsigned copy_txns;

  initial copy_hold = 1'b0;

  always @(negedge clk) begin
    if (copy_hold) begin
      bit spoil;
      spoil = 1'b0;
      if (phy_tx[0][0] != '0 && !is_training(phy_tx[0][0]) && is_sequenced(phy_tx[0][0])) begin
        payload_t payload;
        hdr_t     header;
        int       position;
        payload = flit_payload(phy_tx[0][0]);
        header  = payload.slots.hdr[0];
        if (!copy_seen && header.mtype == MSG_PLANE_DOWN && header.body.pdown.tunnel &&
            header.body.pdown.plane == 1'b1) begin
          copy_seen        = 1'b1;
          copy_header_at   = cycle;
          copy_header_seq  = payload.ctrl.seq;
          copy_last_good   = header.body.pdown.last_good;
          copy_tunnel_last = header.body.pdown.tunnel_last;
          copy_count       = int'(8'(copy_tunnel_last - copy_last_good));
          copy_position    = 0;
          copy_txns        = 0;
        end
        if (copy_seen) begin
          position = int'(8'(payload.ctrl.seq - copy_header_seq));
          if (position <= copy_count) begin
            spoil = 1'b1;
            if (position > copy_position) begin
              copy_position = position;
              for (int slot = 0; slot < NumHdrSlots; slot++)
                if (is_txn(payload.slots.hdr[slot])) copy_txns++;
            end
          end
        end
      end
      u_bp_p0_ab.set_crc_spoil(spoil);
    end
  end

  // How far socket 0's last plane-0 ack by a cycle has come from the flit
  // before the tunnel header. Every flit before the header is acknowledged
  // long before these are asked, so the distance never counts backwards.
  function automatic int copy_ack_progress(longint by);
    int ack;
    ack = last_ack(0, 0, by);
    return (ack < 0) ? 0 : int'(8'(8'(ack) - copy_header_seq + 8'd1));
  endfunction

  function automatic bit copies_unacked(longint by);
    return copy_ack_progress(by) == 0;
  endfunction

  function automatic bit copies_acked(seq_t seq, longint by);
    return copy_ack_progress(by) >= int'(8'(seq - copy_header_seq + 8'd1));
  endfunction

  task automatic receive_count(input int unsigned s, input int unsigned plane, output seq_t count);
    logic [31:0] value;
    reg_read(s, thc_top_off_plane_status(plane), value);
    count = seq_t'(field(value, thc_top_plane_status_last_good_mask(),
                         thc_top_plane_status_last_good_shift()));
  endtask

  // first cycle after a given one in which both sockets send flits again on
  // a plane after training, or -1 each
  task automatic wait_trained(input int unsigned plane, input longint after, input longint bound,
                              output longint at [NumSockets]);
    longint start;
    start = cycle;
    forever begin
      for (int s = 0; s < NumSockets; s++) at[s] = first_after(train_end[s][plane], after);
      if ((at[0] >= 0 && at[1] >= 0) || cycle - start > bound) break;
      @(posedge clk);
    end
  endtask

  // Plane numbers that socket 0 gives, counted from reset on the word that
  // each backplane model takes from it. A flit is sequenced when the seqd
  // bit of its control field (payload bit 16) is set. Under the straight
  // lane map of these runs that bit is row 1 of lane 0, and a training
  // block is told by its marker. Only the number after the highest one
  // given is new. A tunnel header of a plane, carried on the other plane,
  // also gives that plane's numbers up to its tunnel_last.
  typedef struct {
    longint at;
    seq_t   seq;
    bit     fresh;
  } number_event_t;

  bit            number_armed;
  seq_t          number_high  [NumPlanes];
  longint        number_total [NumPlanes];

  // socket 0's sequenced plane-1 flits once armed, and the first nested
  // tunnel header of plane 1 among them
  bit            plane1_log_on;
  number_event_t plane1_log [$];
  longint        nested_at;

  // socket 0's first tunnel header of plane 0 on plane 1 once armed
  longint        tunnel0_at;
  seq_t          tunnel0_last_good;
  seq_t          tunnel0_last;

  initial begin
    number_armed = 1'b0;
    plane1_log_on = 1'b0;
  end

  function automatic void number_arm();
    for (int p = 0; p < NumPlanes; p++) begin
      number_high[p]  = 8'hFF;
      number_total[p] = 0;
    end
    number_armed = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (number_armed) begin
      for (int p = 0; p < NumPlanes; p++) begin
        phy_word_t word;
        payload_t  payload;
        hdr_t      header;
        bit        fresh;
        word = phy_tx[0][p];
        if (word == '0 || is_training(word) || !is_sequenced(word)) continue;
        payload = flit_payload(word);
        header  = payload.slots.hdr[0];
        fresh   = payload.ctrl.seq == seq_t'(number_high[p] + 1);
        if (fresh) begin
          number_high[p] = payload.ctrl.seq;
          number_total[p]++;
        end
        if (header.mtype == MSG_PLANE_DOWN && header.body.pdown.tunnel &&
            header.body.pdown.plane != 1'(p)) begin
          int unsigned other;
          int unsigned ahead;
          other = 1 - p;
          ahead = int'(8'(header.body.pdown.tunnel_last - number_high[other]));
          if (ahead > 0 && ahead < 128) begin
            number_high[other] = header.body.pdown.tunnel_last;
            number_total[other] += ahead;
          end
        end
        if (p == 1 && plane1_log_on) begin
          number_event_t entry;
          entry.at    = cycle;
          entry.seq   = payload.ctrl.seq;
          entry.fresh = fresh;
          plane1_log.push_back(entry);
          if (header.mtype == MSG_PLANE_DOWN && header.body.pdown.tunnel &&
              header.body.pdown.plane == 1'b1 && nested_at < 0)
            nested_at = cycle;
          if (header.mtype == MSG_PLANE_DOWN && header.body.pdown.tunnel &&
              header.body.pdown.plane == 1'b0 && tunnel0_at < 0) begin
            tunnel0_at        = cycle;
            tunnel0_last_good = header.body.pdown.last_good;
            tunnel0_last      = header.body.pdown.tunnel_last;
          end
        end
      end
    end
  end

  // sequenced plane-1 flits of socket 0 from one cycle to another, both
  // included, and the first of them
  function automatic int unsigned plane1_sent(longint from, longint to,
                                              output number_event_t first);
    int unsigned n;
    n = 0;
    first.at = -1;
    foreach (plane1_log[k]) begin
      if (plane1_log[k].at < from || plane1_log[k].at > to) continue;
      if (n == 0) first = plane1_log[k];
      n++;
    end
    return n;
  endfunction

  // Socket 1's receive count of each plane, polled over its APB port while
  // the tests run, on the scale of number_total. A count moving back, or
  // past the numbers socket 0 has given, fails. Nothing else may use socket
  // 1's APB port while the poll runs.
  bit     count_on;
  bit     count_running;
  seq_t   count_last    [NumPlanes];
  longint count_total   [NumPlanes];
  longint count_samples;
  int     count_faults;

  initial begin
    count_on = 1'b0;
    count_running = 1'b0;
  end

  function automatic void count_fault(string text);
    if (count_faults < 4) problem(text);
    count_faults++;
  endfunction

  task automatic count_start();
    for (int p = 0; p < NumPlanes; p++) begin
      receive_count(1, p, count_last[p]);
      count_total[p] = number_total[p] - longint'(8'(number_high[p] - count_last[p]));
    end
    count_samples = 0;
    count_faults = 0;
    count_on = 1'b1;
    count_running = 1'b1;
    fork
      begin
        while (count_on) begin
          for (int p = 0; p < NumPlanes; p++) begin
            seq_t        value;
            int unsigned step;
            receive_count(1, p, value);
            step = int'(8'(value - count_last[p]));
            if (step >= 128) begin
              count_fault($sformatf("socket 1's plane-%0d receive count went back from %0d to %0d",
                                    p, count_last[p], value));
            end else begin
              count_total[p] += step;
              if (count_total[p] > number_total[p])
                count_fault($sformatf("socket 1's plane-%0d receive count %0d is past socket 0's last plane-%0d number %0d",
                                      p, value, p, number_high[p]));
            end
            count_last[p] = value;
            count_samples++;
          end
        end
        count_running = 1'b0;
      end
    join_none
  endtask

  task automatic count_stop();
    count_on = 1'b0;
    wait (!count_running);
  endtask

  // Every number given is delivered once when the counts meet socket 0's
  // totals, after the last flits have had time to cross.
  task automatic count_close(input string name);
    longint start;
    start = cycle;
    while ((count_total[0] != number_total[0] || count_total[1] != number_total[1]) &&
           cycle - start < Settle)
      @(posedge clk);
    count_stop();
    for (int p = 0; p < NumPlanes; p++) begin
      $display("%s: plane %0d: socket 0 gave %0d numbers since reset, last %0d; socket 1 delivered up to %0d of them, receive count %0d (%0d samples in all)",
               name, p, number_total[p], number_high[p], count_total[p], count_last[p],
               count_samples);
      if (count_total[p] != number_total[p])
        problem($sformatf("%s: socket 1 delivered %0d plane-%0d flits since reset, socket 0 numbered %0d",
                          name, count_total[p], p, number_total[p]));
    end
  endtask

  // cycles the copies are held open with plane 1 running, two and one
  // restore rounds of 2,048 cycles, and the traffic kept after the wait
  localparam longint Ft3Hold  = 4_096;
  localparam longint Ft3bHold = 2_048;
  localparam longint Ft3After = 2_000;

  // Stream 1's restore after the wait may hold it for 2,048 cycles and then
  // both streams for 2,048 more (specification section 5.7), then back off
  // 2,048 and try again, so the first new plane-1 number is waited for over
  // two such rounds before the traffic window starts.
  localparam longint Ft3Restore = 8_192;

  // times shared by FT-3 and FT-3b
  longint ft3_killed;
  longint ft3_revived;
  longint ft3_trained;
  longint ft3_both_trained;

  // Plane 1 fails over onto plane 0 under traffic, socket 0's tunnel of it
  // fails its CRC on plane 0, and plane 1 retrains while the copies are
  // open. Socket 0 is side A.
  task automatic ft3_reach_wait(input string name);
    longint sent_all;
    longint start;
    longint retrained [NumSockets];
    logic [31:0] map;
    profile_random();
    stall_limit = FailoverStall;
    ref_model.check_order = 1'b1;
    reset_all();
    number_arm();
    write_both(thc_top_off_replay_limit(), 32'd255);
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    repeat (FailoverWarmUp) @(posedge clk);
    reg_read(0, thc_top_off_lane_map(1), map);
    if ((map & 32'(thc_top_lane_map_tx_mask())) != 0)
      problem($sformatf("%s: socket 0's plane-1 transmit map is not straight (LANE_MAP %h), so seqd is not read from lane 0",
                        name, map));

    // plane 1 fails over, socket 0's tunnel on plane 0 fails its CRC
    ft_arm();
    failover_arm(1);
    ack_logging = 1'b1;
    clear_ack_log();
    watch = 1'b0;
    copy_seen = 1'b0;
    copy_hold = 1'b1;
    plane1_log.delete();
    nested_at = -1;
    tunnel0_at = -1;
    count_start();
    ft3_killed = cycle;
    kill_plane(1, 1'b0);
    start = cycle;
    while ((!copy_seen || copy_position < copy_count) && cycle - start < ResumeWait) @(posedge clk);
    sent_all = cycle;
    $display("%s: plane 1 killed at %0d; socket 0 tunnel header on plane 0 at %0d (plane-0 seq %0d), plane-1 flits %0d to %0d (%0d copies, %0d transaction messages), all sent by %0d; socket 1 tunnel header at %0d",
             name, ft3_killed, copy_header_at, copy_header_seq, seq_t'(copy_last_good + 1),
             copy_tunnel_last, copy_count, copy_txns, sent_all, failover_tunnel_at[1]);
    if (!copy_seen) begin
      problem($sformatf("%s stimulus: socket 0 sent no tunnel header for plane 1", name));
      report_state();
      finish_test(problems[0]);
    end
    if (copy_count == 0 || copy_position < copy_count) begin
      problem($sformatf("%s stimulus: only %0d of %0d copies sent", name, copy_position, copy_count));
      report_state();
      finish_test(problems[0]);
    end
    if (copy_txns == 0)
      problem($sformatf("%s stimulus: the copies hold no transaction message, so the reference model could not see one twice",
                        name));

    // plane 1 back after the handoff, with the copies still open
    repeat (Settle) @(posedge clk);
    plane1_log_on = 1'b1;
    revive_plane(1);
    ft3_revived = cycle;
    wait_trained(1, ft3_revived, LinkBound, retrained);
    ft3_trained = retrained[0];
    ft3_both_trained = (retrained[0] > retrained[1]) ? retrained[0] : retrained[1];
    $display("%s: plane 1 revived at %0d, first flits after training from socket 0 at %0d and socket 1 at %0d; socket 0's last plane-0 ack by then %0d, copies acknowledged: %0d; socket 1 plane-1 receive count %0d, socket 0's last plane-1 number %0d, so %0d plane-1 flits are owed on plane 1",
             name, ft3_revived, retrained[0], retrained[1], last_ack(0, 0, ft3_both_trained),
             !copies_unacked(ft3_both_trained), count_last[1], number_high[1],
             int'(8'(number_high[1] - count_last[1])));
    if (retrained[0] < 0 || retrained[1] < 0) begin
      problem($sformatf("%s: plane 1 did not retrain", name));
      report_state();
      finish_test(problems[0]);
    end
    if (!copies_unacked(ft3_both_trained))
      problem($sformatf("%s: case not reached, the copies were acknowledged on plane 0 before plane 1 retrained",
                        name));
  endtask

  // The copies are still open on plane 0 at the end of the hold, plane 0
  // stayed up and socket 1 took none of the copied flits yet.
  task automatic ft3_check_hold(input string name, input longint held);
    for (int s = 0; s < NumSockets; s++) begin
      longint again;
      again = first_after(train_start[s][0], ft3_killed);
      if (again >= 0)
        problem($sformatf("%s: case not reached, socket %0d took plane 0 down at %0d during the hold",
                          name, s, again));
      again = first_after(train_start[s][1], ft3_both_trained);
      if (again >= 0)
        problem($sformatf("%s: socket %0d took plane 1 down again at %0d during the copy wait", name,
                          s, again));
    end
    if (!copies_unacked(held))
      problem($sformatf("%s: case not reached, the copies were acknowledged on plane 0 during the hold",
                        name));
    if (count_last[1] != copy_last_good)
      problem($sformatf("%s: socket 1's plane-1 receive count moved to %0d during the copy wait, from %0d",
                        name, count_last[1], copy_last_good));
  endtask

  // FT-3: socket 0's copies stay open on plane 0 for a while after plane 1
  // retrains, then plane 0 recovers
  task automatic test_ft3_stale_copy();
    longint held;
    longint released;
    longint acked;
    longint caught_up;
    longint start;
    longint numbers_at_wait;
    seq_t   last_copy;
    number_event_t first;
    number_event_t after_wait;
    int unsigned during;
    int unsigned resent;
    ft3_reach_wait("FT-3");

    // copy wait: plane 1 runs and sends idle flits only
    while (cycle - ft3_both_trained < Ft3Hold) @(posedge clk);
    held = cycle;
    ft3_check_hold("FT-3", held);

    // plane 0 recovers and delivers the copies
    copy_hold = 1'b0;
    u_bp_p0_ab.set_crc_spoil(1'b0);
    released = cycle;
    last_copy = seq_t'(copy_header_seq + copy_count);
    acked = -1;
    while (acked < 0 && cycle - released < ResumeWait) begin
      @(posedge clk);
      if (copies_acked(last_copy, cycle)) acked = cycle;
    end
    if (acked < 0) begin
      problem("FT-3: the copies were not acknowledged on plane 0 after it recovered");
      report_state();
      finish_test(problems[0]);
    end
    watch = 1'b1;
    numbers_at_wait = number_total[1];
    during = plane1_sent(ft3_revived, acked, first);
    $display("FT-3: plane 0 clean from %0d, the ack covering the last copy (plane-0 seq %0d) reached socket 0 at %0d; copy wait %0d cycles from socket 0's first plane-1 flit after training; %0d copies and the tunnel header open on plane 0 until then",
             released, last_copy, acked, acked - ft3_trained, copy_count);
    if (during != 0)
      problem($sformatf("FT-3: socket 0 sent %0d sequenced plane-1 flits while its copies were open on plane 0, the first at %0d with seq %0d",
                        during, first.at, first.seq));

    // the copies, then new plane-1 numbers
    start = cycle;
    caught_up = -1;
    while (caught_up < 0 && cycle - start < ResumeWait) begin
      @(posedge clk);
      if (int'(8'(count_last[1] - copy_last_good)) >= copy_count) caught_up = cycle;
    end
    if (caught_up < 0)
      problem($sformatf("FT-3: socket 1's plane-1 receive count stayed at %0d after the copies were acknowledged, not %0d",
                        count_last[1], copy_tunnel_last));
    start = cycle;
    while (number_total[1] == numbers_at_wait && cycle - start < Ft3Restore) @(posedge clk);
    $display("FT-3: first new plane-1 number %0d cycles after the copies were acknowledged", cycle - acked);
    repeat (Ft3After) @(posedge clk);
    resent = 0;
    after_wait.at = -1;
    foreach (plane1_log[k]) begin
      if (plane1_log[k].at <= acked) continue;
      if (after_wait.at < 0) after_wait = plane1_log[k];
      if (!plane1_log[k].fresh) resent++;
    end
    $display("FT-3: socket 1's plane-1 receive count reached %0d at %0d; after the wait socket 0 sent its first sequenced plane-1 flit at %0d (seq %0d), then %0d new plane-1 numbers and %0d flits again by %0d cycles after the first",
             copy_tunnel_last, caught_up, after_wait.at, after_wait.seq,
             number_total[1] - numbers_at_wait, resent, Ft3After);
    if (number_total[1] == numbers_at_wait)
      problem("FT-3: socket 0 numbered no new plane-1 flit after the copy wait");

    plane1_log_on = 1'b0;
    ft_drain("FT-3");
    count_close("FT-3");
    ack_logging = 1'b0;
    close_failover(FailoverErrors);
  endtask

  // FT-3b: as FT-3 until the copy wait, then plane 0, which carries the
  // copies, dies during the wait and retrains later
  task automatic test_ft3b_carrier_down();
    longint held;
    longint killed;
    longint down [NumSockets];
    longint resumed;
    longint caught_up;
    longint tunnel_done;
    longint revived;
    longint retrained [NumSockets];
    longint start;
    longint numbers_at_wait;
    number_event_t first;
    int unsigned during;
    ft3_reach_wait("FT-3b");
    while (cycle - ft3_both_trained < Ft3bHold) @(posedge clk);
    held = cycle;
    ft3_check_hold("FT-3b", held);

    // plane 0 dies with the copies open on it
    copy_hold = 1'b0;
    u_bp_p0_ab.set_crc_spoil(1'b0);
    failover_arm(0);
    numbers_at_wait = number_total[1];
    killed = cycle;
    kill_plane(0, 1'b0);
    start = cycle;
    resumed = -1;
    forever begin
      for (int s = 0; s < NumSockets; s++) down[s] = first_after(train_start[s][0], killed);
      if (resumed < 0) begin
        foreach (plane1_log[k])
          if (plane1_log[k].at > killed) begin
            resumed = plane1_log[k].at;
            break;
          end
      end
      if ((down[0] >= 0 && down[1] >= 0 && resumed >= 0) || cycle - start > ResumeWait) break;
      @(posedge clk);
    end
    $display("FT-3b: plane 0 killed at %0d with %0d copies and the tunnel header open on it; taken down by socket 0 at %0d and socket 1 at %0d; copy wait %0d cycles from socket 0's first plane-1 flit after training to its plane-0 link-down; first sequenced plane-1 flit after it at %0d",
             killed, copy_count, down[0], down[1], down[0] - ft3_trained, resumed);
    if (down[0] < 0 || down[1] < 0) begin
      problem("FT-3b: plane 0 was not taken down on both sides after its kill");
      report_state();
      finish_test(problems[0]);
    end
    if (!copies_unacked(down[0]))
      problem("FT-3b: case not reached, the copies were acknowledged on plane 0 before it went down");
    during = plane1_sent(ft3_revived, down[0] - 1, first);
    if (during != 0)
      problem($sformatf("FT-3b: socket 0 sent %0d sequenced plane-1 flits while its copies were open on plane 0, the first at %0d with seq %0d",
                        during, first.at, first.seq));
    if (resumed < 0) problem("FT-3b: socket 0 sent no sequenced plane-1 flit after plane 0 went down");
    watch = 1'b1;

    // plane 1's own flits on plane 1, and plane 0 tunneled behind them
    start = cycle;
    caught_up = -1;
    tunnel_done = -1;
    while ((caught_up < 0 || tunnel_done < 0) && cycle - start < ResumeWait) begin
      @(posedge clk);
      if (caught_up < 0 && int'(8'(count_last[1] - copy_last_good)) >= copy_count)
        caught_up = cycle;
      if (tunnel_done < 0 && tunnel0_at >= 0 &&
          int'(8'(count_last[0] - tunnel0_last_good)) >= int'(8'(tunnel0_last - tunnel0_last_good)))
        tunnel_done = cycle;
    end
    $display("FT-3b: socket 1's plane-1 receive count reached %0d at %0d; socket 0 tunnel header of plane 0 on plane 1 at %0d (last_good %0d, tunnel_last %0d), nested tunnel header of plane 1 in it at %0d; socket 1's plane-0 receive count %0d at %0d",
             copy_tunnel_last, caught_up, tunnel0_at, tunnel0_last_good, tunnel0_last, nested_at,
             count_last[0], cycle);
    if (caught_up < 0)
      problem($sformatf("FT-3b: socket 1's plane-1 receive count stayed at %0d, not %0d", count_last[1],
                        copy_tunnel_last));
    if (tunnel0_at < 0) problem("FT-3b: socket 0 sent no tunnel of plane 0 on plane 1");
    else if (tunnel_done < 0)
      problem($sformatf("FT-3b: socket 1's plane-0 receive count stayed at %0d in the tunnel up to %0d",
                        count_last[0], tunnel0_last));
    if (nested_at >= 0)
      $display("FT-3b: the open copies went in plane 0's tunnel on plane 1 as nested copies");
    else $display("FT-3b: no nested tunnel header seen, the open copies stay with plane 0's own link");

    // plane 0 back, traffic on both planes
    repeat (Settle) @(posedge clk);
    revive_plane(0);
    revived = cycle;
    wait_trained(0, revived, LinkBound, retrained);
    $display("FT-3b: plane 0 revived at %0d, first flits after training from socket 0 at %0d and socket 1 at %0d; socket 1's plane-0 receive count %0d",
             revived, retrained[0], retrained[1], count_last[0]);
    if (retrained[0] < 0 || retrained[1] < 0) problem("FT-3b: plane 0 did not retrain");
    repeat (Ft3After) @(posedge clk);
    $display("FT-3b: socket 0 numbered %0d new plane-1 flits from the kill of plane 0 to %0d",
             number_total[1] - numbers_at_wait, cycle);

    plane1_log_on = 1'b0;
    ft_drain("FT-3b");
    count_close("FT-3b");
    ack_logging = 1'b0;
    close_failover(FailoverErrors);
  endtask

  // ===========================================================================
  // FT-5: a snoop retry racing a tunneled original
  // ===========================================================================

  // snoops of one line at socket 1's die port
  bit         die_snoop_armed;
  line_addr_t die_snoop_line;
  longint     die_snoop_at [$];

  // flits holding a snoop of the line, as socket 0 sends them and as they
  // reach socket 1's PHY, replays included
  typedef struct {
    longint at;
    int     plane;
    seq_t   seq;
    epoch_t epoch;
  } snoop_flit_t;

  snoop_flit_t snoop_tx [$];
  snoop_flit_t snoop_rx [$];

  initial die_snoop_armed = 1'b0;

  function automatic void snoop_flit_note(phy_word_t word, int unsigned plane, ref snoop_flit_t log[$]);
    if (word == '0 || is_training(word) || !is_sequenced(word)) return;
    for (int slot = 0; slot < NumHdrSlots; slot++) begin
      hdr_t header;
      header = header_at(word, slot);
      if (header.mtype inside {MSG_SNP_SHARED, MSG_SNP_INV} && header.body.txn.addr == die_snoop_line) begin
        snoop_flit_t entry;
        entry.at = cycle;
        entry.plane = plane;
        entry.seq = flit_payload(word).ctrl.seq;
        entry.epoch = header.body.txn.epoch;
        log.push_back(entry);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (die_snoop_armed) begin
      for (int lane = 0; lane < SnpLanes; lane++)
        if (b2d_snp_valid[1][lane] && b2d_snp[1][lane].addr == die_snoop_line)
          die_snoop_at.push_back(cycle);
      for (int p = 0; p < NumPlanes; p++) begin
        snoop_flit_note(phy_tx[0][p], p, snoop_tx);
        snoop_flit_note(phy_rx[1][p], p, snoop_rx);
      end
    end
  end

  function automatic void print_snoop_flits(string what, snoop_flit_t log[$], longint after);
    foreach (log[k])
      if (log[k].at > after)
        $display("FT-5: %s at %0d on plane %0d, seq %0d, epoch %0d", what, log[k].at, log[k].plane,
                 log[k].seq, log[k].epoch);
  endfunction

  // snoop time-out of FT-5, past the outage and both trainings, so that the
  // retry follows the retraining of plane 0
  localparam int unsigned Ft5Timeout = 2_000;

  // FT-5: a stream-0 snoop lost with plane 0 after plane 1 has failed over,
  // tunneled onto plane 1 when plane 1 returns first, then timed out. Socket
  // 0 is side A and its home sends the snoop.
  task automatic test_ft5_retry_order();
    longint killed;
    longint lost;
    longint sent;
    longint copied;
    longint retried;
    longint released_p1;
    longint released_p0;
    longint answered;
    longint start;
    longint tunnel [NumSockets];
    longint detected [NumSockets];
    longint trained_p1 [NumSockets];
    longint trained_p0 [NumSockets];
    longint trained;
    logic [31:0] status;
    logic [31:0] value;
    seq_t   count_p0;
    epoch_t first;
    epoch_t retry_epoch;
    int     copy_index;
    int     retry_index;
    int unsigned n;
    line_addr_t addr;
    set_straight_all();
    profile_light();
    stall_limit = FailoverStall;
    ref_model.check_order = 1'b1;
    reset_all();
    write_both(thc_top_off_replay_limit(), 32'd255);
    reg_write(0, thc_top_off_snp_timeout(), 32'(Ft5Timeout));
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    n = 0;
    while (stream_of(homes[0].lines[n]) != 1'b0) n++;
    addr = homes[0].lines[n];
    snooped_home = 0;
    watch_line(addr);
    snooped_armed = 1'b1;
    die_snoop_line = addr;
    die_snoop_at.delete();
    snoop_tx.delete();
    snoop_rx.delete();
    die_snoop_armed = 1'b1;

    // plane 1 fails over to plane 0
    ft_arm();
    failover_arm(1);
    killed = cycle;
    kill_plane(1, 1'b0);
    start = cycle;
    while ((failover_tunnel_at[0] < 0 || failover_tunnel_at[1] < 0) && cycle - start < ResumeWait)
      @(posedge clk);
    repeat (Settle) @(posedge clk);
    read_status(0, status);
    $display("FT-5: plane 1 killed at %0d, tunnel headers on plane 0 at %0d and %0d; socket 0 STATUS %h",
             killed, failover_tunnel_at[0], failover_tunnel_at[1], status);
    if (failover_tunnel_at[0] < 0 || failover_tunnel_at[1] < 0)
      problem("FT-5 stimulus: plane 1 did not fail over");

    // the snoop goes out on plane 0, which dies before delivering it
    watch = 1'b0;
    homes[0].local_write[n] = 1'b1;
    homes[0].send_snoop(n, 1'b1);
    start = cycle;
    while (snooped_send_at[addr].size() == 0 && cycle - start < 1_500) @(posedge clk);
    kill_plane(0, 1'b0);
    lost = cycle;
    sent = -1;
    first = '0;
    if (snooped_send_at[addr].size() > 0) begin
      sent = snooped_send_at[addr][0];
      first = snooped_send_ep[addr][0];
    end
    $display("FT-5: snoop of line %h issued at %0d, first sent at %0d (epoch %0d) on plane %0d, plane 0 killed at %0d",
             addr, start, sent, first, (sent < 0) ? -1 : snooped_send_pl[addr][0], lost);
    if (sent < 0) begin
      problem("FT-5 stimulus: the snoop was not sent");
      report_state();
      finish_test(problems[0]);
    end
    if (snooped_send_pl[addr][0] != 0) problem("FT-5 stimulus: the snoop was not sent on plane 0");
    wait_both(EvTrainStart, lost, ResumeWait, detected);
    $display("FT-5: plane 0 taken down by socket 0 at %0d and socket 1 at %0d", detected[0],
             detected[1]);

    // Plane 1 returns first. Its flits from socket 0 fail their CRC, so the
    // tunneled copy of the snoop stays undelivered.
    failover_arm(0);
    u_bp_p1_ab.set_crc_spoil(1'b1);
    revive_plane(1);
    wait_trained(1, lost, LinkBound, trained_p1);
    start = cycle;
    while ((failover_tunnel_at[0] < 0 || snooped_send_at[addr].size() < 2) &&
           cycle - start < ResumeWait)
      @(posedge clk);
    copy_index = -1;
    for (int k = 1; k < snooped_send_at[addr].size(); k++)
      if (copy_index < 0 && snooped_send_pl[addr][k] == 1 && snooped_send_ep[addr][k] == first)
        copy_index = k;
    copied = (copy_index < 0) ? -1 : snooped_send_at[addr][copy_index];
    $display("FT-5: plane 1 retrained, first flits from socket 0 at %0d and socket 1 at %0d; socket 0 tunnel header for plane 0 on plane 1 at %0d, copy of the snoop sent on plane 1 at %0d",
             trained_p1[0], trained_p1[1], failover_tunnel_at[0], copied);
    if (trained_p1[0] < 0 || trained_p1[1] < 0) begin
      problem("FT-5: plane 1 did not retrain");
      report_state();
      finish_test(problems[0]);
    end
    if (failover_tunnel_at[0] < 0 || copied < 0)
      problem("FT-5 stimulus: socket 0 did not tunnel the snoop onto plane 1");

    // Plane 0 returns while the copy waits. Its flits from socket 0 fail
    // too, so that plane 0's link retry sends the original only later.
    u_bp_p0_ab.set_crc_spoil(1'b1);
    revive_plane(0);
    wait_trained(0, trained_p1[0] > trained_p1[1] ? trained_p1[0] : trained_p1[1], LinkBound,
                 trained_p0);
    trained = (trained_p0[0] > trained_p0[1]) ? trained_p0[0] : trained_p0[1];
    $display("FT-5: plane 0 retrained, first flits from socket 0 at %0d and socket 1 at %0d",
             trained_p0[0], trained_p0[1]);
    if (trained_p0[0] < 0 || trained_p0[1] < 0) begin
      problem("FT-5: plane 0 did not retrain");
      report_state();
      finish_test(problems[0]);
    end
    clear_interrupts();

    // the time-out, and its retry on plane 1 behind the copy
    start = cycle;
    retry_index = -1;
    while (retry_index < 0 && cycle - start < Ft5Timeout + RestoreGiveUp + 2 * 2_048) begin
      @(posedge clk);
      for (int k = 1; k < snooped_send_at[addr].size(); k++)
        if (retry_index < 0 && snooped_send_ep[addr][k] != first) retry_index = k;
    end
    retried = (retry_index < 0) ? -1 : snooped_send_at[addr][retry_index];
    retry_epoch = (retry_index < 0) ? '0 : snooped_send_ep[addr][retry_index];
    reg_read(0, thc_top_off_int_status(), value);
    $display("FT-5: retry sent at %0d (epoch %0d) on plane %0d, %0d cycles after the first send; socket 0 ERR_SNP_TIMEOUT %0d",
             retried, retry_epoch, (retry_index < 0) ? -1 : snooped_send_pl[addr][retry_index],
             retried - sent, value[ERR_SNP_TIMEOUT]);
    if (retry_index < 0 || !value[ERR_SNP_TIMEOUT]) begin
      problem("FT-5 stimulus: the snoop did not time out");
      report_state();
      finish_test(problems[0]);
    end
    if (snooped_send_pl[addr][retry_index] != 1)
      problem("FT-5 stimulus: the retry was not sent on plane 1, so stream 0 was not released there");

    // plane 1 clean: the copy and the retry reach socket 1
    repeat (2 * Delay) @(posedge clk);
    u_bp_p1_ab.set_crc_spoil(1'b0);
    released_p1 = cycle;
    start = cycle;
    while (homes[0].busy[n] == HOME_WAIT_SNOOP && cycle - start < Ft5Timeout) @(posedge clk);
    answered = (homes[0].busy[n] == HOME_WAIT_SNOOP) ? -1 : cycle;
    repeat (4 * Delay) @(posedge clk);
    receive_count(1, 0, count_p0);
    $display("FT-5: plane 1 from socket 0 clean at %0d; home 0 answered at %0d; socket 1 plane-0 receive count %0d",
             released_p1, answered, count_p0);

    // plane 0 clean: its link retry delivers or drops the original
    u_bp_p0_ab.set_crc_spoil(1'b0);
    released_p0 = cycle;
    start = cycle;
    while (homes[0].busy[n] == HOME_WAIT_SNOOP && cycle - start < ResumeWait) @(posedge clk);
    if (answered < 0 && homes[0].busy[n] != HOME_WAIT_SNOOP) answered = cycle;
    repeat (ResumeWait / 4) @(posedge clk);
    $display("FT-5: plane 0 from socket 0 clean at %0d, home 0 answered at %0d", released_p0,
             answered);
    $display("FT-5: sends of the snoop at %p on planes %p with epochs %p", snooped_send_at[addr],
             snooped_send_pl[addr], snooped_send_ep[addr]);
    $display("FT-5: socket 1 answers at %p with epochs %p; snoops of the line at socket 1's die at %p",
             snooped_rsp_at[addr], snooped_rsp_ep[addr], die_snoop_at);
    print_snoop_flits("sent by socket 0", snoop_tx, released_p1 - 1);
    print_snoop_flits("at socket 1's PHY", snoop_rx, released_p1 + Delay + 1);

    // what socket 1 saw, in order
    if (homes[0].busy[n] == HOME_WAIT_SNOOP) problem("FT-5: the snoop was never answered");
    if (die_snoop_at.size() == 0) problem("FT-5: the snoop never reached socket 1's die");
    foreach (die_snoop_at[k])
      if (answered >= 0 && die_snoop_at[k] > answered)
        problem($sformatf("FT-5: socket 1's die got a snoop of line %h at %0d, after home 0 had its answer at %0d, so the original was taken after its retry",
                          addr, die_snoop_at[k], answered));
    for (int k = 1; k < snooped_rsp_ep[addr].size(); k++)
      if (snooped_rsp_ep[addr][k] == first && snooped_rsp_ep[addr][k-1] != first)
        problem($sformatf("FT-5: socket 1 answered with the original's epoch %0d at %0d, after an answer with epoch %0d",
                          first, snooped_rsp_at[addr][k], snooped_rsp_ep[addr][k-1]));
    // on the wire: the first clean arrival of each epoch at socket 1
    begin
      longint original_at;
      longint retry_at;
      longint next_at;
      epoch_t retry_first;
      bit     answered_retry;
      original_at = -1;
      retry_at = -1;
      next_at = -1;
      retry_first = '0;
      foreach (snoop_rx[k]) begin
        longint clean_from;
        clean_from = ((snoop_rx[k].plane == 1) ? released_p1 : released_p0) + Delay + 1;
        if (snoop_rx[k].at < clean_from) continue;
        if (snoop_rx[k].epoch == first) begin
          if (original_at < 0) original_at = snoop_rx[k].at;
        end else if (retry_at < 0) begin
          retry_at = snoop_rx[k].at;
          retry_first = snoop_rx[k].epoch;
        end else if (next_at < 0 && snoop_rx[k].at > retry_at) begin
          next_at = snoop_rx[k].at;
        end
      end
      $display("FT-5: first clean arrival at socket 1's PHY of the original at %0d, of the retry (epoch %0d) at %0d, of a later send at %0d",
               original_at, retry_first, retry_at, next_at);
      if (original_at < 0 || retry_at < 0)
        problem("FT-5 stimulus: the original or its retry never reached socket 1's PHY clean");
      else if (retry_at < original_at)
        problem($sformatf("FT-5: the retry reached socket 1's PHY at %0d, before the original at %0d",
                          retry_at, original_at));

      // A retry taken after its original is suppressed into the active entry,
      // whose answer then carries the retry's epoch, or snoops the die again.
      answered_retry = 1'b0;
      for (int k = 0; k < snooped_rsp_at[addr].size(); k++)
        if (snooped_rsp_at[addr][k] > retry_at && (next_at < 0 || snooped_rsp_at[addr][k] < next_at) &&
            snooped_rsp_ep[addr][k] != first)
          answered_retry = 1'b1;
      if (retry_at >= 0 && !answered_retry)
        problem($sformatf("FT-5: socket 1 sent no answer with a retry's epoch between the retry's arrival at %0d and the next send's at %0d, so the retry was not taken after the original",
                          retry_at, next_at));
    end
    for (int s = 0; s < NumSockets; s++) begin
      logic [31:0] log_value;
      logic [31:0] context_value;
      reg_read(s, thc_top_off_err_log(), log_value);
      reg_read(s, thc_top_off_err_ctx(), context_value);
      $display("FT-5: socket %0d ERR_LOG %h ERR_CTX %h since plane 0 retrained", s, log_value,
               context_value);
    end
    snooped_armed = 1'b0;
    die_snoop_armed = 1'b0;
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    close_failover(FailoverErrors);
  endtask

  // ===========================================================================
  // Both planes back in one cycle with a tunnel started
  // ===========================================================================

  // Plane first dies under traffic, and plane other dies once both sockets
  // have started plane first's tunnel on it. Both planes are revived in one
  // cycle after the outage and must train in the same cycle on each socket.
  // The tunnel is then finished on plane other while plane first's link
  // runs and its transmitter yields, and every transaction completes once.
  task automatic test_both_back_cut(input int unsigned first);
    int unsigned other;
    longint start;
    longint killed;
    longint up_at [NumSockets][NumPlanes];
    bit yielded [NumSockets];
    other = 1 - first;
    start_full_traffic();
    kill_plane(first, 1'b0);
    killed = cycle;
    $display("plane %0d killed at %0d", first, cycle);

    start = cycle;
    while (!(u_dut0.u_route.tunnel_valid_o[first] && u_dut1.u_route.tunnel_valid_o[first]) &&
           cycle - start < ResumeWait)
      @(posedge clk);
    repeat (16) @(posedge clk);
    if (!(u_dut0.u_route.tunnel_valid_o[first] && u_dut1.u_route.tunnel_valid_o[first]))
      problem($sformatf("both-back stimulus: plane %0d's tunnel not open on both sockets %0d cycles after the kill",
                        first, cycle - killed));
    kill_plane(other, 1'b0);
    $display("plane %0d killed at %0d with plane %0d's tunnel open on it, both down for %0d cycles",
             other, cycle, first, Outage);
    repeat (Outage) @(posedge clk);

    for (int s = 0; s < NumSockets; s++) begin
      yielded[s] = 1'b0;
      for (int p = 0; p < NumPlanes; p++) up_at[s][p] = -1;
    end
    revive_plane(0);
    revive_plane(1);
    $display("planes revived at %0d", cycle);
    start = cycle;
    while (cycle - start < LinkBound) begin
      @(posedge clk);
      for (int p = 0; p < NumPlanes; p++) begin
        if (up_at[0][p] < 0 && u_dut0.u_route.plane_up_i[p]) up_at[0][p] = cycle;
        if (up_at[1][p] < 0 && u_dut1.u_route.plane_up_i[p]) up_at[1][p] = cycle;
      end
      if (u_dut0.u_route.plane_up_i[first] && u_dut0.u_route.tunnel_valid_o[first]) yielded[0] = 1'b1;
      if (u_dut1.u_route.plane_up_i[first] && u_dut1.u_route.tunnel_valid_o[first]) yielded[1] = 1'b1;
      if (up_at[0][0] >= 0 && up_at[0][1] >= 0 && up_at[1][0] >= 0 && up_at[1][1] >= 0 &&
          !u_dut0.u_route.tunnel_valid_o[first] && !u_dut1.u_route.tunnel_valid_o[first])
        break;
    end
    for (int s = 0; s < NumSockets; s++) begin
      $display("socket %0d: plane 0 up at %0d, plane 1 up at %0d, plane %0d's tunnel held with the plane up: %0d",
               s, up_at[s][0], up_at[s][1], first, yielded[s]);
      if (up_at[s][0] < 0 || up_at[s][0] != up_at[s][1])
        problem($sformatf("both-back: case not reached, socket %0d's planes did not train in one cycle", s));
      if (!yielded[s])
        problem($sformatf("both-back: socket %0d never held plane %0d's tunnel while the plane was up", s,
                          first));
    end
    wait_link(2'b11, LinkBound);
    repeat (5_000) @(posedge clk);
    close_failover(FailoverErrors);
  endtask
