// =============================================================================
// tb_top_relink_cases.svh : relinks after tunnels, peer loss and resets
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam longint      RelinkLostTime  = 1_500;
  localparam longint      RelinkAckTime   = 60_000;
  localparam longint      RelinkFirst     = 120;
  localparam longint      RelinkLast      = 440;
  localparam longint      RelinkStep      = 20;
  localparam int unsigned RelinkAckMin    = 300;
  localparam int unsigned RelinkAckMax    = 900;
  localparam int unsigned RelinkReads     = 8;
  localparam longint      RelinkQuiet     = 3_000;
  localparam int unsigned RelinkRounds    = 4;
  localparam int unsigned StaleReads      = 240;
  localparam longint      StaleReadBound  = 20_000;
  localparam longint      StaleSettle     = 500;
  localparam int unsigned DieRspCredits   = 32;
  localparam int unsigned PeerValidBit    = 2;

  // The cleanup waits only for the die. The bench's homes answer within their
  // 64-cycle latency and sink every answer at once, and at most 768 ERR and
  // COMP_ACK messages leave on four rsp lanes, so 10,000 cycles after the
  // declaration is a wide margin.
  localparam longint      CleanupBound    = 10_000;

  localparam int unsigned ResetEdges [4] = '{1, 200, 3_000, 5_800};

  // ===========================================================================
  // Probes
  // ===========================================================================

  // link-up of each plane at each transmitter: the first flit after training
  bit          up_armed;
  int unsigned up_state [NumSockets][NumPlanes];
  longint      up_at    [NumSockets][NumPlanes];

  function automatic void up_arm();
    for (int s = 0; s < NumSockets; s++) begin
      for (int p = 0; p < NumPlanes; p++) begin
        up_state[s][p] = 0;
        up_at[s][p] = -1;
      end
    end
    up_armed = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (up_armed) begin
      for (int s = 0; s < NumSockets; s++) begin
        for (int p = 0; p < NumPlanes; p++) begin
          if (up_state[s][p] == 0 && is_training(phy_tx[s][p])) up_state[s][p] = 1;
          if (up_state[s][p] == 1 && !is_training(phy_tx[s][p]) && phy_tx[s][p] != '0) begin
            up_state[s][p] = 2;
            up_at[s][p] = cycle;
          end
        end
      end
    end
  end

  // the first tunnel of plane 0 that each socket sends on plane 1
  bit          tun_armed;
  longint      tun_header_at [NumSockets];
  longint      tun_last_at   [NumSockets];
  seq_t        tun_seq       [NumSockets];
  int unsigned tun_len       [NumSockets];
  seq_t        tun_good      [NumSockets];

  function automatic void tun_arm();
    for (int s = 0; s < NumSockets; s++) begin
      tun_header_at[s] = -1;
      tun_last_at[s] = -1;
      tun_len[s] = 0;
    end
    tun_armed = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (tun_armed) begin
      for (int s = 0; s < NumSockets; s++) begin
        payload_t payload;
        hdr_t     header;
        if (phy_tx[s][1] == '0 || is_training(phy_tx[s][1])) continue;
        payload = flit_payload(phy_tx[s][1]);
        if (!payload.ctrl.seqd) continue;
        header = payload.slots.hdr[0];
        if (tun_header_at[s] < 0) begin
          if (header.mtype == MSG_PLANE_DOWN && header.body.pdown.tunnel &&
              header.body.pdown.plane == 1'b0 && header.body.pdown.outage == '0) begin
            tun_header_at[s] = cycle;
            tun_seq[s] = payload.ctrl.seq;
            tun_good[s] = header.body.pdown.last_good;
            tun_len[s] = int'(8'(header.body.pdown.tunnel_last - header.body.pdown.last_good));
            if (tun_len[s] == 0) tun_last_at[s] = cycle;
          end
        end else if (tun_last_at[s] < 0 && int'(8'(payload.ctrl.seq - tun_seq[s])) == tun_len[s]) begin
          tun_last_at[s] = cycle;
        end
      end
    end
  end

  // COMP_ACKs leaving socket 0 on either plane and reaching socket 1's die
  bit     acks_armed;
  longint acks_link;
  longint acks_die;
  longint acks_first;

  always @(posedge clk) begin
    if (acks_armed) begin
      for (int p = 0; p < NumPlanes; p++) begin
        payload_t payload;
        if (phy_tx[0][p] == '0 || is_training(phy_tx[0][p])) continue;
        payload = flit_payload(phy_tx[0][p]);
        if (!payload.ctrl.seqd) continue;
        for (int slot = 0; slot < NumHdrSlots; slot++) begin
          if (payload.slots.hdr[slot].mtype == MSG_COMP_ACK) begin
            acks_link++;
            if (acks_first < 0) acks_first = cycle;
            $display("cycle %0d: socket 0 sends COMP_ACK id_a %0d on plane %0d (seq %0d)", cycle,
                     payload.slots.hdr[slot].body.txn.id_a, p, payload.ctrl.seq);
          end
        end
      end
      for (int l = 0; l < RspLanes; l++) begin
        if (b2d_rsp_valid[1][l] && b2d_rsp[1][l].op == FOP_COMP_ACK) begin
          acks_die++;
          $display("cycle %0d: socket 1's die gets COMP_ACK tag %h line %h", cycle,
                   b2d_rsp[1][l].tag, b2d_rsp[1][l].addr);
        end
      end
    end
  end

  // ===========================================================================
  // Common steps
  // ===========================================================================

  function automatic void set_plane_delays(int unsigned plane0, int unsigned plane1);
    u_bp_p0_ab.set_delay(plane0);
    u_bp_p0_ba.set_delay(plane0);
    u_bp_p1_ab.set_delay(plane1);
    u_bp_p1_ba.set_delay(plane1);
  endfunction

  function automatic void print_link_ups(string what);
    for (int s = 0; s < NumSockets; s++)
      $display("%s: socket %0d first flit on plane 0 at %0d, on plane 1 at %0d", what, s,
               up_at[s][0], up_at[s][1]);
  endfunction

  function automatic longint first_link_up();
    longint at;
    at = -1;
    for (int s = 0; s < NumSockets; s++)
      for (int p = 0; p < NumPlanes; p++)
        if (up_at[s][p] >= 0 && (at < 0 || up_at[s][p] < at)) at = up_at[s][p];
    return at < 0 ? cycle : at;
  endfunction

  task automatic wait_planes(input int unsigned s, input logic [1:0] planes, input longint bound,
                             input string what);
    logic [31:0] status;
    longint start;
    start = cycle;
    do begin
      read_status(s, status);
      if (status[1:0] != planes) repeat (20) @(posedge clk);
    end while (status[1:0] != planes && cycle - start < bound);
    if (status[1:0] != planes)
      problem($sformatf("%s: socket %0d planes %b after %0d cycles, expected %b", what, s,
                        status[1:0], bound, planes));
  endtask

  // Both dies have nothing open. Messages that were on the dead planes stay in
  // the reference model until the caller drops them.
  task automatic wait_dies(input longint bound, input string what);
    longint start;
    int unsigned open;
    start = cycle;
    do begin
      open = caches[0].open_count + caches[1].open_count + homes[0].open_count() +
             homes[1].open_count() + ports[0].queued() + ports[1].queued();
      if (open != 0) @(posedge clk);
    end while (open != 0 && cycle - start < bound);
    if (open != 0)
      problem($sformatf("%s: %0d transactions open at the dies after %0d cycles (die 0 holds %0d rsp credits with %0d rsp messages waiting, die 1 %0d with %0d)",
                        what, open, bound, ports[0].tx_credits[ChRsp], ports[0].tx_queue[ChRsp].size(),
                        ports[1].tx_credits[ChRsp], ports[1].tx_queue[ChRsp].size()));
  endtask

  // peer lost and cleanup done on socket s, by a deadline
  task automatic wait_cleanup(input int unsigned s, input longint deadline, output longint done_at);
    logic [31:0] status;
    done_at = -1;
    forever begin
      read_status(s, status);
      if (peer_state_of(status) == 3 && (status & 32'(thc_top_status_cleanup_mask())) == 0) begin
        done_at = cycle;
        break;
      end
      if (cycle > deadline) begin
        problem($sformatf("socket %0d: peer-lost cleanup not done by cycle %0d (STATUS %h, die rsp credits %0d, %0d rsp messages waiting at the die)",
                          s, deadline, status, ports[s].tx_credits[ChRsp],
                          ports[s].tx_queue[ChRsp].size()));
        break;
      end
      repeat (50) @(posedge clk);
    end
  endtask

  // first error after a cleanup by time-out, and LAST_GOOD of both planes
  task automatic check_after_cleanup(input int unsigned s, input bit last_good_too);
    logic [31:0] value;
    logic [31:0] context_value;
    reg_read(s, thc_top_off_int_status(), value);
    if (!value[ERR_PEER_LOST]) problem($sformatf("socket %0d: no ERR_PEER_LOST after the cleanup", s));
    reg_read(s, thc_top_off_err_log(), value);
    reg_read(s, thc_top_off_err_ctx(), context_value);
    $display("socket %0d after the cleanup: ERR_LOG %h ERR_CTX %h", s, value, context_value);
    if (field(value, thc_top_err_log_code_mask(), thc_top_err_log_code_shift()) == ERR_PEER_LOST &&
        context_value[0] != 1'b0)
      problem($sformatf("socket %0d: ERR_PEER_LOST by time-out logged with ERR_CTX %h", s,
                        context_value));
    for (int p = 0; p < NumPlanes && last_good_too; p++) begin
      int unsigned last_good;
      reg_read(s, thc_top_off_plane_status(p), value);
      last_good = field(value, thc_top_plane_status_last_good_mask(),
                        thc_top_plane_status_last_good_shift());
      $display("socket %0d after the cleanup: P%0d_STATUS %h, LAST_GOOD %0d", s, p, value,
               last_good);
      if (last_good != 8'hFF)
        problem($sformatf("socket %0d: P%0d_STATUS.LAST_GOOD reads %0d after the peer-lost cleanup, expected 255",
                          s, p, last_good));
    end
  endtask

  // Both sockets lose each other. The homes take the peer as holding no
  // copy, so copies across the link are given up and dirty data in them is
  // lost. A line with a request open keeps its state until the answer.
  function automatic void give_up_copies();
    for (int s = 0; s < NumSockets; s++) begin
      ref_model.cleanup_allowed[s] = 1'b1;
      foreach (caches[s].lines[n]) begin
        if (caches[s].state[n] != ST_I) begin
          if (is_dirty(caches[s].state[n])) ref_model.forget(caches[s].lines[n]);
          if (caches[s].busy[n]) ref_model.set_held(s, caches[s].lines[n], ST_I);
          else caches[s].set_state(n, ST_I);
        end
      end
    end
  endfunction

  // after both cleanups: both sides are empty and nothing sent before crosses
  function automatic void both_empty();
    ref_model.drop_socket(0);
    ref_model.drop_socket(1);
    for (int s = 0; s < NumSockets; s++) begin
      foreach (caches[s].lines[n]) caches[s].set_state(n, ST_I);
      homes[s].peer_reset();
      foreach (homes[s].lines[n])
        if (ref_model.value[homes[s].lines[n]] != homes[s].memory[n])
          ref_model.forget(homes[s].lines[n]);
    end
  endfunction

  function automatic void both_relinked();
    for (int s = 0; s < NumSockets; s++) begin
      homes[s].peer_down = 1'b0;
      ref_model.cleanup_allowed[s] = 1'b0;
    end
  endfunction

  // socket 1 and its die reset for a number of clock edges
  task automatic reset_socket1(input int unsigned edges);
    @(negedge clk);
    rst_n[1] = 1'b0;
    ref_model.reset_socket(1);
    ref_model.cleanup_allowed[0] = 1'b1;
    ref_model.cleanup_strict = 1'b1;
    homes[0].peer_reset();
    repeat (edges) @(posedge clk);
    @(negedge clk);
    rst_n[1] = 1'b1;
  endtask

  // ===========================================================================
  // Plane 0 links again while its tunnel arrives
  // ===========================================================================

  // Plane 0 carries noise both ways until both sides take it down, and each
  // tunnels plane 0 on plane 1 under full traffic. Plane 0 is clean again
  // after a delay swept over the tunnel, so its link-up falls among the last
  // tunneled flits at the peer in some rounds. Every transaction completes
  // once, and requests and snoops of a stream keep their order at the dies.
  task automatic test_relink_tunnel();
    int unsigned hits;
    int unsigned rounds;
    longint killed;
    longint home_at;
    longint first;
    longint last;
    longint step;
    int unsigned plane0_delay;
    if (!$value$plusargs("relink_first=%d", first)) first = RelinkFirst;
    if (!$value$plusargs("relink_last=%d", last)) last = RelinkLast;
    if (!$value$plusargs("relink_step=%d", step)) step = RelinkStep;

    // A shorter plane 0 trains sooner, which moves its link-up into a short
    // tunnel, as in the reduced build.
    if ($value$plusargs("plane0_delay=%d", plane0_delay)) set_plane_delays(plane0_delay, Delay);
    reset_full_traffic();
    ref_model.check_snoop_order = 1'b1;
    run_full_traffic();
    hits = 0;
    rounds = 0;
    for (longint after = first; after <= last; after += step) begin
      tun_arm();
      up_arm();
      killed = cycle;
      kill_plane(0, 1'b0);
      repeat (after) @(posedge clk);
      revive_plane(0);
      // a side that sees plane 0 up before it asks for the tunnel sends none
      while ((up_at[0][0] < 0 || up_at[1][0] < 0 || tun_last_at[0] < 0 || tun_last_at[1] < 0) &&
             cycle - killed < ResumeWait &&
             !(up_at[0][0] >= 0 && up_at[1][0] >= 0 && cycle - up_at[0][0] > Settle &&
               cycle - up_at[1][0] > Settle)) @(posedge clk);
      tun_armed = 1'b0;
      up_armed = 1'b0;
      rounds++;
      for (int s = 0; s < NumSockets; s++) begin
        int unsigned r;
        bit hit;
        r = 1 - s;
        // at the receiving socket: the tunnel arrives one backplane delay
        // after it was sent, and its own plane 0 starts with its first flit
        hit = tun_header_at[s] >= 0 && tun_last_at[s] >= 0 && up_at[r][0] >= 0 &&
              up_at[r][0] > tun_header_at[s] + Delay && up_at[r][0] <= tun_last_at[s] + Delay;
        if (hit) hits++;
        $display("relink %0d cycles after the fault at %0d: tunnel from socket %0d (last_good %0d, %0d flits) at socket %0d from %0d to %0d, plane 0 up there at %0d (first flit from socket %0d there at %0d)%s",
                 after, killed, s, tun_good[s], tun_len[s], r,
                 tun_header_at[s] < 0 ? -1 : tun_header_at[s] + Delay,
                 tun_last_at[s] < 0 ? -1 : tun_last_at[s] + Delay, up_at[r][0], s,
                 up_at[s][0] < 0 ? -1 : up_at[s][0] + u_bp_p0_ab.delay_now,
                 hit ? ", inside the tunnel" : "");
      end
      if (up_at[0][0] < 0 || up_at[1][0] < 0) begin
        problem($sformatf("plane 0 did not link again within %0d cycles of the fault at %0d",
                          ResumeWait, killed));
        break;
      end
      wait_map_home(4 * ResumeWait, home_at);
      if (home_at < 0) begin
        problem($sformatf("stream 0 not back on plane 0 after the relink at %0d", up_at[0][0]));
        break;
      end
      if (problems.size() > 0 || ref_model.errors != 0) break;
      repeat (Settle) @(posedge clk);
    end
    $display("%0d of %0d tunnels had plane 0 link up at their receiver while they arrived",
             hits, 2 * rounds);
    if (hits == 0 && problems.size() == 0 && ref_model.errors == 0)
      problem("no relink fell inside a tunnel, the case missed its window");
    close_failover(FailoverErrors);
  endtask

  // ===========================================================================
  // Peer lost by time-out, planes back one after the other
  // ===========================================================================

  // With both: both sockets lose each other under traffic. Otherwise traffic
  // drains, socket 0 alone loses socket 1, and socket 1 comes back reset.
  // Plane first links from empty, and the other plane gap cycles later with
  // both sides kept. Link retry of both planes starts again from nothing.
  task automatic test_lost_relink(input int unsigned first, input longint gap, input bit both);
    longint killed;
    longint done_at [NumSockets];
    longint relink;
    profile_random();
    stall_limit = FailoverStall;
    ref_model.check_order = 1'b1;
    ref_model.check_snoop_order = 1'b1;
    reset_all();
    wait_link(2'b11, LinkBound);
    reg_write(0, thc_top_off_peer_lost_time(), 32'(RelinkLostTime));
    if (both) reg_write(1, thc_top_off_peer_lost_time(), 32'(RelinkLostTime));
    watch = 1'b1;
    traffic(1'b1);
    repeat (5_000) @(posedge clk);
    if (!both) begin
      traffic(1'b0);
      wait_idle(DrainLimit, "before the outage");
    end

    killed = cycle;
    kill_plane(0, 1'b0);
    kill_plane(1, 1'b0);
    traffic(1'b0);
    watch = 1'b0;
    if (both) give_up_copies();
    else begin
      ref_model.cleanup_allowed[0] = 1'b1;
      ref_model.cleanup_strict = 1'b1;
      homes[0].peer_reset();
    end
    $display("both planes killed at %0d, peer-lost time %0d on socket 0%s", killed,
             RelinkLostTime, both ? " and socket 1" : "");

    // the first error after the planes went down is the loss
    for (int s = 0; s <= int'(both); s++) wait_planes(s, 2'b00, ResumeWait, "after the kill");
    for (int s = 0; s <= int'(both); s++)
      reg_write(s, thc_top_off_err_log(), 32'(thc_top_err_log_valid_mask()));
    for (int s = 0; s <= int'(both); s++) begin
      wait_cleanup(s, killed + RelinkLostTime + CleanupBound, done_at[s]);
      $display("socket %0d: cleanup done by %0d, %0d cycles after the kill", s, done_at[s],
               done_at[s] - killed);
      if (done_at[s] >= 0 && done_at[s] - killed < RelinkLostTime)
        problem($sformatf("socket %0d declared the peer lost before PEER_LOST_TIME", s));
      check_after_cleanup(s, 1'b1);
    end

    if (both) begin
      wait_dies(DrainLimit, "after both cleanups");
      both_empty();
    end else begin
      reset_socket1(ResetLength);
    end

    up_arm();
    revive_plane(first);
    repeat (gap) @(posedge clk);
    revive_plane(1 - first);
    wait_link(2'b11, LinkBound);
    print_link_ups("relink after the loss");
    relink = first_link_up();
    if (both) both_relinked();
    else forget_reset_socket(1, relink);
    forget_sequences();
    watch = 1'b1;
    traffic(1'b1);
    repeat (10_000) @(posedge clk);
    close_failover(FailoverErrors | 32'h1 << ERR_PEER_LOST);
  endtask

  // ===========================================================================
  // Reset of one socket, planes linking one cycle apart
  // ===========================================================================

  // Plane 1's backplane is one cycle longer than plane 0's, with no skew, so
  // the planes link from empty one cycle apart after each reset of socket 1.
  // The make check fails the run on any assertion of the design.
  task automatic test_reset_skew();
    int unsigned delay;
    int unsigned apart;
    longint relink;
    logic [31:0] status;
    if (!$value$plusargs("skew_delay=%d", delay)) delay = 12;
    set_plane_delays(delay, delay + 1);
    set_straight_all();
    profile_light();
    stall_limit = FailoverStall;
    reset_all();
    wait_link(2'b11, LinkBound);
    apart = 0;
    foreach (ResetEdges[k]) begin
      watch = 1'b1;
      traffic(1'b1);
      repeat (3_000) @(posedge clk);
      clear_interrupts();
      up_arm();
      traffic(1'b0);
      watch = 1'b0;
      $display("socket 1 reset at %0d for %0d clock edges, backplane delays %0d and %0d", cycle,
               ResetEdges[k], delay, delay + 1);
      reset_socket1(ResetEdges[k]);
      wait_link(2'b11, LinkBound * 4);
      relink = cycle;
      while ((up_at[0][0] < 0 || up_at[0][1] < 0 || up_at[1][0] < 0 || up_at[1][1] < 0) &&
             cycle - relink < 1_000) @(posedge clk);
      print_link_ups($sformatf("after the reset of %0d edges", ResetEdges[k]));
      for (int s = 0; s < NumSockets; s++)
        if (up_at[s][0] >= 0 && up_at[s][1] == up_at[s][0] + 1) apart++;
      relink = first_link_up();
      up_armed = 1'b0;
      wait_dies(DrainLimit, "after the relink");
      read_status(0, status);
      if ((status & 32'(thc_top_status_cleanup_mask())) != 0)
        problem("socket 0 still in peer-lost cleanup after the link came back");
      check_socket_errors(0, ResetErrors | 32'h1 << ERR_PEER_LOST, "relink after the reset");
      check_socket_errors(1, '0, "relink after its own reset");
      forget_reset_socket(1, relink);
    end
    $display("%0d of %0d link-ups had plane 1 one cycle after plane 0", apart, 2 * $size(ResetEdges));
    if (apart == 0) problem("the planes never linked one cycle apart, the case missed its window");
    clear_interrupts();
    watch = 1'b1;
    traffic(1'b1);
    repeat (3_000) @(posedge clk);
    close_failover('0);
  endtask

  // ===========================================================================
  // COMP_ACKs across the peer-lost cleanup
  // ===========================================================================

  // Plane 1 carries both streams and socket 1 stops acknowledging socket 0's
  // flits on it (every flit to socket 1 fails its CRC, and ACK_TIMEOUT is
  // long, so nothing is replayed), plane 0 links and waits
  // for its restore, and socket 0's caches hold their COMP_ACKs for a while.
  // Then both planes die and both sockets lose each other. The cleanup of
  // each must end, which needs the die's answers for in_trk, and the link
  // must come back.
  task automatic test_ack_hang();
    longint killed;
    longint start;
    longint done_at [NumSockets];
    profile_random();
    stall_limit = FailoverStall;
    ref_model.check_order = 1'b1;
    reset_all();
    wait_link(2'b11, LinkBound);
    write_both(thc_top_off_ack_timeout(), 32'(RelinkAckTime));
    write_both(thc_top_off_peer_lost_time(), 32'(RelinkLostTime));
    caches[0].ack_hold_min = RelinkAckMin;
    caches[0].ack_hold_max = RelinkAckMax;
    watch = 1'b1;
    traffic(1'b1);
    repeat (3_000) @(posedge clk);

    // both streams on plane 1
    kill_plane(0, 1'b0);
    for (int s = 0; s < NumSockets; s++) wait_planes(s, 2'b10, ResumeWait, "plane 0 killed");
    repeat (Settle) @(posedge clk);

    // no acks to socket 0 on plane 1, and plane 0 back
    watch = 1'b0;
    u_bp_p1_ab.set_crc_spoil(1'b1);
    revive_plane(0);
    $display("acks to socket 0 on plane 1 stopped and plane 0 revived at %0d", cycle);
    for (int s = 0; s < NumSockets; s++) wait_planes(s, 2'b11, ResumeWait, "plane 0 revived");
    start = cycle;
    while (!(ports[0].tx_credits[ChRsp] == 0 && ports[0].tx_queue[ChRsp].size() > 0) &&
           cycle - start < 2 * RelinkAckMax) @(posedge clk);
    repeat (RelinkAckMax) @(posedge clk);
    begin
      int unsigned acks;
      acks = 0;
      for (int k = 0; k < ports[0].tx_queue[ChRsp].size(); k++)
        if (ports[0].tx_queue[ChRsp][k].msg.hdr.op == FOP_COMP_ACK) acks++;
      $display("at %0d die 0 holds %0d rsp credits with %0d rsp messages waiting, %0d of them COMP_ACK",
               cycle, ports[0].tx_credits[ChRsp], ports[0].tx_queue[ChRsp].size(), acks);
    end

    killed = cycle;
    kill_plane(0, 1'b0);
    kill_plane(1, 1'b0);
    u_bp_p1_ab.set_crc_spoil(1'b0);
    traffic(1'b0);
    give_up_copies();
    $display("both planes killed at %0d", killed);
    for (int s = 0; s < NumSockets; s++) begin
      wait_cleanup(s, killed + RelinkLostTime + CleanupBound, done_at[s]);
      $display("socket %0d: cleanup done by %0d, %0d cycles after the kill", s, done_at[s],
               done_at[s] - killed);
    end
    if (problems.size() != 0) begin
      report_state();
      finish_test(problems[0]);
    end
    caches[0].ack_hold_max = 0;
    wait_dies(CleanupBound, "after both cleanups");
    both_empty();
    revive_plane(0);
    revive_plane(1);
    wait_link(2'b11, LinkBound);
    both_relinked();
    forget_sequences();
    watch = 1'b1;
    traffic(1'b1);
    repeat (5_000) @(posedge clk);
    close_failover(FailoverErrors | 32'h1 << ERR_PEER_LOST);
  endtask

  // Random traffic, then both planes die while the dies go on answering, and
  // both sockets lose each other; several rounds, every second one with
  // socket 0's COMP_ACKs held. Each cleanup ends and the link comes back.
  task automatic test_ack_hang_both();
    longint killed;
    longint done_at [NumSockets];
    profile_random();
    stall_limit = FailoverStall;
    ref_model.check_order = 1'b1;
    reset_all();
    wait_link(2'b11, LinkBound);
    write_both(thc_top_off_peer_lost_time(), 32'(RelinkLostTime));
    for (int round = 0; round < RelinkRounds; round++) begin
      caches[0].ack_hold_min = (round % 2 == 1) ? RelinkAckMin : 0;
      caches[0].ack_hold_max = (round % 2 == 1) ? RelinkAckMax : 0;
      watch = 1'b1;
      traffic(1'b1);
      repeat (3_000) @(posedge clk);
      killed = cycle;
      kill_plane(0, 1'b0);
      kill_plane(1, 1'b0);
      traffic(1'b0);
      watch = 1'b0;
      give_up_copies();
      $display("round %0d: both planes killed at %0d%s", round, killed,
               caches[0].ack_hold_max != 0 ? ", socket 0's COMP_ACKs held" : "");
      for (int s = 0; s < NumSockets; s++) begin
        wait_cleanup(s, killed + RelinkLostTime + CleanupBound, done_at[s]);
        $display("round %0d: socket %0d cleanup done by %0d, %0d cycles after the kill", round, s,
                 done_at[s], done_at[s] - killed);
      end
      if (problems.size() != 0) begin
        report_state();
        finish_test(problems[0]);
      end
      caches[0].ack_hold_max = 0;
      wait_dies(CleanupBound, "after both cleanups");
      both_empty();
      revive_plane(0);
      revive_plane(1);
      wait_link(2'b11, LinkBound);
      both_relinked();
      forget_sequences();
    end
    watch = 1'b1;
    traffic(1'b1);
    repeat (3_000) @(posedge clk);
    close_failover(FailoverErrors | 32'h1 << ERR_PEER_LOST);
  endtask

  // Reads of socket 0 complete and the cache keeps their COMP_ACKs. Socket 0
  // loses socket 1 by time-out and cleans up, then the cache sends the
  // COMP_ACKs, socket 1 comes back reset and the planes link. No COMP_ACK
  // leaves socket 0 before new traffic starts.
  task automatic test_ack_cross();
    int unsigned issued;
    longint killed;
    longint done_at;
    longint relink;
    longint start;
    profile_light();
    stall_limit = FailoverStall;
    reset_all();
    wait_link(2'b11, LinkBound);
    reg_write(0, thc_top_off_peer_lost_time(), 32'(RelinkLostTime));

    caches[0].ack_keep = 1'b1;
    issued = 0;
    foreach (caches[0].lines[n]) begin
      if (issued < RelinkReads && caches[0].state[n] == ST_I && !caches[0].busy[n]) begin
        caches[0].issue(n, FOP_RD_SHARED);
        issued++;
      end
    end
    start = cycle;
    while (caches[0].open_count != 0 && cycle - start < 5_000) @(posedge clk);
    $display("%0d reads of socket 0 completed by %0d, %0d COMP_ACKs kept by the cache", issued,
             cycle, caches[0].kept_acks.size());
    if (caches[0].kept_acks.size() != RelinkReads) problem("the reads did not all complete");

    killed = cycle;
    kill_plane(0, 1'b0);
    kill_plane(1, 1'b0);
    ref_model.cleanup_allowed[0] = 1'b1;
    ref_model.cleanup_strict = 1'b1;
    homes[0].peer_reset();
    wait_planes(0, 2'b00, ResumeWait, "after the kill");
    reg_write(0, thc_top_off_err_log(), 32'(thc_top_err_log_valid_mask()));
    wait_cleanup(0, killed + RelinkLostTime + CleanupBound, done_at);
    $display("socket 0: cleanup done by %0d, %0d cycles after the kill", done_at, done_at - killed);
    check_after_cleanup(0, 1'b0);

    // the COMP_ACKs now reach socket 0, which must take them and return their credits
    caches[0].ack_keep = 1'b0;
    caches[0].release_acks();
    start = cycle;
    while (ports[0].tx_queue[ChRsp].size() != 0 && cycle - start < 1_000) @(posedge clk);
    if (ports[0].tx_queue[ChRsp].size() != 0)
      problem($sformatf("socket 0 took no COMP_ACK after the cleanup, %0d wait at the die",
                        ports[0].tx_queue[ChRsp].size()));
    repeat (100) @(posedge clk);

    reset_socket1(ResetLength);
    acks_link = 0;
    acks_die = 0;
    acks_first = -1;
    acks_armed = 1'b1;
    up_arm();
    revive_plane(0);
    revive_plane(1);
    wait_link(2'b11, LinkBound);
    print_link_ups("relink after the loss");
    relink = first_link_up();
    repeat (RelinkQuiet) @(posedge clk);
    acks_armed = 1'b0;
    $display("in %0d cycles from the relink at %0d with no traffic: %0d COMP_ACKs sent by socket 0 (first at %0d), %0d at socket 1's die",
             cycle - relink, relink, acks_link, acks_first, acks_die);
    if (acks_link != 0 || acks_die != 0)
      problem($sformatf("COMP_ACK from before the peer loss sent to the new peer after the relink at %0d (%0d on the link, first at %0d, %0d at its die)",
                        relink, acks_link, acks_first, acks_die));
    forget_reset_socket(1, relink);
    watch = 1'b1;
    traffic(1'b1);
    repeat (5_000) @(posedge clk);
    close_failover(FailoverErrors | 32'h1 << ERR_PEER_LOST);
  endtask

  // Socket 0 reads lines of socket 1 and keeps every COMP_ACK. Socket 0
  // loses socket 1 by time-out and cleans up, and socket 1 comes back reset
  // on plane 0. From the cycle socket 0 sees its training blocks, the cache
  // sends the COMP_ACKs one a cycle while plane 0 links. None may reach
  // socket 1, and every credit comes back. Fresh reads of the same lines then
  // complete with their COMP_ACKs at socket 1's home.
  task automatic test_ack_stale_release();
    int unsigned issued;
    longint killed;
    longint done_at;
    longint revived;
    longint peer_seen;
    longint start;
    longint lost_seen;
    longint up_seen;
    longint released_at [$];
    int unsigned before_lost;
    int unsigned reused;
    int unsigned fresh_acks;
    bit stale_tag [fab_tag_t];
    logic [31:0] status;
    logic [31:0] value;
    profile_light();
    stall_limit = FailoverStall;
    reset_all();
    wait_link(2'b11, LinkBound);
    reg_write(0, thc_top_off_peer_lost_time(), 32'(RelinkLostTime));

    // reads, two a cycle, COMP_ACKs kept
    caches[0].ack_keep = 1'b1;
    issued = 0;
    foreach (caches[0].lines[n]) begin
      if (issued == StaleReads) break;
      if (caches[0].state[n] != ST_I || caches[0].busy[n]) continue;
      caches[0].issue(n, FOP_RD_SHARED);
      issued++;
      if (issued % 2 == 0) @(posedge clk);
    end
    start = cycle;
    while (caches[0].open_count != 0 && cycle - start < StaleReadBound) @(posedge clk);
    $display("%0d reads of socket 0 completed by %0d, %0d COMP_ACKs kept by the cache", issued,
             cycle, caches[0].kept_acks.size());
    if (caches[0].kept_acks.size() != StaleReads)
      problem($sformatf("%0d of %0d reads completed before the outage",
                        caches[0].kept_acks.size(), StaleReads));
    foreach (caches[0].kept_acks[k]) stale_tag[caches[0].kept_acks[k].hdr.tag] = 1'b1;

    // socket 1 stops, socket 0 declares it lost and cleans up
    killed = cycle;
    kill_plane(0, 1'b0);
    kill_plane(1, 1'b0);
    ref_model.cleanup_allowed[0] = 1'b1;
    ref_model.cleanup_strict = 1'b1;
    homes[0].peer_reset();
    wait_planes(0, 2'b00, ResumeWait, "after the kill");
    reg_write(0, thc_top_off_err_log(), 32'(thc_top_err_log_valid_mask()));
    wait_cleanup(0, killed + RelinkLostTime + CleanupBound, done_at);
    $display("socket 0: cleanup done by %0d, %0d cycles after the kill", done_at, done_at - killed);
    check_after_cleanup(0, 1'b0);

    // socket 1 back empty on plane 0, COMP_ACKs released one a cycle
    reset_socket1(ResetLength);
    reg_write(1, thc_top_off_err_log(), 32'(thc_top_err_log_valid_mask()));
    reg_write(1, thc_top_off_int_status(), 32'hFFFF_FFFF);
    acks_link = 0;
    acks_die = 0;
    acks_first = -1;
    acks_armed = 1'b1;
    up_arm();
    revive_plane(0);
    revived = cycle;
    do reg_read(0, thc_top_off_plane_status(0), value);
    while (!value[PeerValidBit] && cycle - revived < ResumeWait);
    peer_seen = cycle;
    lost_seen = -1;
    up_seen = -1;
    fork
      begin
        while (caches[0].kept_acks.size() > 0) begin
          ports[0].push(caches[0].kept_acks.pop_front());
          released_at.push_back(cycle);
          @(posedge clk);
        end
      end
      begin
        do begin
          read_status(0, status);
          if (peer_state_of(status) == 3) lost_seen = cycle;
          if (up_seen < 0 && status[0]) up_seen = cycle;
        end while ((up_seen < 0 || caches[0].kept_acks.size() > 0) && cycle - revived < ResumeWait);
      end
    join
    caches[0].ack_keep = 1'b0;
    before_lost = 0;
    foreach (released_at[k]) if (released_at[k] < lost_seen - 1) before_lost++;
    $display("plane 0 revived at %0d, socket 1's training blocks seen at %0d, STATUS last showed PEER_STATE 3 at %0d and plane 0 up at %0d",
             revived, peer_seen, lost_seen, up_seen);
    $display("%0d of %0d COMP_ACKs released from %0d to %0d, %0d of them before %0d",
             released_at.size(), StaleReads, released_at[0], released_at[$], before_lost,
             lost_seen - 1);
    if (up_seen < 0)
      problem($sformatf("plane 0 not up within %0d cycles of its revival", ResumeWait));
    else if (before_lost == released_at.size())
      problem("every COMP_ACK was released before the link-up, the case missed its window");

    // nothing crossed, and every credit is back
    start = cycle;
    while (ports[0].tx_queue[ChRsp].size() != 0 && cycle - start < StaleSettle) @(posedge clk);
    repeat (StaleSettle) @(posedge clk);
    acks_armed = 1'b0;
    reg_read(1, thc_top_off_int_status(), value);
    $display("after the release: %0d COMP_ACKs sent by socket 0 (first at %0d), %0d at socket 1's die, socket 1 INT_STATUS %h, die 0 holds %0d rsp credits with %0d rsp messages waiting",
             acks_link, acks_first, acks_die, value, ports[0].tx_credits[ChRsp],
             ports[0].tx_queue[ChRsp].size());
    if (acks_link != 0 || acks_die != 0 || value[ERR_UNKNOWN_ID])
      problem($sformatf("COMP_ACKs from before the peer loss reached the new peer: %0d sent by socket 0 from %0d, %0d at socket 1's die, socket 1 ERR_UNKNOWN_ID %0d",
                        acks_link, acks_first, acks_die, value[ERR_UNKNOWN_ID]));
    if (ports[0].tx_credits[ChRsp] != DieRspCredits || ports[0].tx_queue[ChRsp].size() != 0)
      problem($sformatf("die 0 holds %0d of %0d rsp credits with %0d rsp messages waiting after the release",
                        ports[0].tx_credits[ChRsp], DieRspCredits, ports[0].tx_queue[ChRsp].size()));

    // Socket 1's error log is cleared once read, so the end checks judge the
    // fresh reads alone.
    reg_write(1, thc_top_off_err_log(), 32'(thc_top_err_log_valid_mask()));
    reg_write(1, thc_top_off_int_status(), 32'hFFFF_FFFF);
    revive_plane(1);
    wait_link(2'b11, LinkBound);
    forget_reset_socket(1, first_link_up());
    forget_sequences();

    // fresh reads, their COMP_ACKs kept until all complete
    caches[0].ack_keep = 1'b1;
    issued = 0;
    foreach (caches[0].lines[n]) begin
      if (issued == StaleReads) break;
      if (caches[0].state[n] != ST_I || caches[0].busy[n]) continue;
      caches[0].issue(n, FOP_RD_SHARED);
      issued++;
      if (issued % 2 == 0) @(posedge clk);
    end
    start = cycle;
    while (caches[0].open_count != 0 && cycle - start < StaleReadBound) @(posedge clk);
    reused = 0;
    foreach (caches[0].kept_acks[k]) if (stale_tag.exists(caches[0].kept_acks[k].hdr.tag)) reused++;
    fresh_acks = caches[0].kept_acks.size();
    $display("%0d fresh reads completed by %0d, %0d of their COMP_ACK tags also given before the loss",
             fresh_acks, cycle, reused);
    if (fresh_acks != StaleReads)
      problem($sformatf("%0d of %0d fresh reads completed after the relink", fresh_acks,
                        StaleReads));
    acks_die = 0;
    acks_armed = 1'b1;
    caches[0].ack_keep = 1'b0;
    caches[0].release_acks();
    wait_dies(DrainLimit, "after the fresh COMP_ACKs");
    acks_armed = 1'b0;
    if (acks_die != fresh_acks)
      problem($sformatf("%0d of %0d fresh COMP_ACKs reached socket 1's die", acks_die, fresh_acks));

    watch = 1'b1;
    traffic(1'b1);
    repeat (5_000) @(posedge clk);
    close_failover(FailoverErrors | 32'h1 << ERR_PEER_LOST);
  endtask
