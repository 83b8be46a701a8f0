// =============================================================================
// tb_handoff_empty_replay.svh : empty items replayed on their own link
// =============================================================================

  // ===========================================================================
  // Monitors
  // ===========================================================================

  // Empty items that each side's plane 1 sends on its own link while the
  // peer's plane-0 receiver counts plane 1's tunnel, and the counts that
  // the peer's plane-0 receiver holds when plane 0 links again
  bit          erep_watch;
  int unsigned erep_own_empties[2];
  int unsigned erep_open_at_link[2];

  // either form of an empty item of plane 0: no last_good, no tunnel_last, not void
  function automatic bit erep_is_empty(payload_t payload);
    return payload.ctrl.seqd && payload.slots.hdr[0].mtype == MSG_PLANE_DOWN
        && payload.slots.hdr[0].body.pdown.tunnel && payload.slots.hdr[0].body.pdown.plane == 1'b0
        && payload.slots.hdr[0].body.pdown.last_good == '0
        && payload.slots.hdr[0].body.pdown.tunnel_last == '0
        && payload.slots.hdr[0].body.pdown.outage != 8'hFF;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !erep_watch) begin
      erep_own_empties = '{0, 0};
    end else begin
      if (out_valid[0][1] && lane_ready[0][1] && erep_is_empty(out_payload[0][1])
          && g_side[1].g_plane[0].u_llr.u_core.u_rx.in_tunnel_q) begin
        erep_own_empties[0]++;
      end
      if (out_valid[1][1] && lane_ready[1][1] && erep_is_empty(out_payload[1][1])
          && g_side[0].g_plane[0].u_llr.u_core.u_rx.in_tunnel_q) begin
        erep_own_empties[1]++;
      end
    end
  end

  // ===========================================================================
  // Phase
  // ===========================================================================

  // Plane 0 dies first and its tunnel goes over plane 1, of which each
  // receiver takes the header and a few items before plane 1's flits are
  // dropped both ways, so the carrier holds the rest. Plane 1 takes new
  // flits and dies. Plane 0 comes back first, resumes and carries plane 1's
  // flits from the peer's last good number, so plane 1's held items go as
  // empty items. Each receiver takes the tunnel header and a few items
  // before plane 0's flits are dropped. Plane 1 links again and waits for
  // its copies, and plane 0 dies, which ends the wait: plane 1 replays its
  // own flits, the held items as empty items, while the peer still counts
  // plane 1's tunnel on plane 0. Plane 0 then links again and resumes the
  // rest of that tunnel. Every flit of both planes must be delivered once
  // and in order on both sides.
  task automatic test_empty_replay();
    int unsigned waited;
    start_phase("empty_replay");
    replay_limit = 8'd255;
    erep_watch   = 1'b1;
    repeat (800) @(posedge clk);

    // plane 0 fails first, with flits of both sides unacknowledged
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 100);
    end
    repeat (150) @(posedge clk);
    kill_plane(0, 8);
    waited = 0;
    while ((forwarded[0][1] == 0 || forwarded[1][1] == 0) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 1, 100);
    end
    wait_done(0);
    for (int s = 0; s < 2; s++) begin
      if (forwarded[s][1] == 0 || forwarded[s][1] >= tunnel_expect[1-s][0]) begin
        `HANDOFF_FAIL($sformatf("%s: side %0d forwarded %0d of %0d plane-0 flits, wanted part",
                                phase_name, s, forwarded[s][1], tunnel_expect[1-s][0]))
      end
    end

    // plane 1 takes new flits, then dies holding the items
    repeat (60) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      offering_on[s][1] <= 1'b0;
      up[s][1]          <= 1'b0;
      freeze[s][1]      <= 1'b1;
      resume[s][0]      <= 1'b1;
      resume[s][1]      <= 1'b1;
    end
    repeat (50) @(posedge clk);

    // plane 0 back first, resumes, then carries plane 1's flits, of which
    // each receiver takes only the first few
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 0);
      freeze[s][0] <= 1'b0;
      up[s][0]     <= 1'b1;
    end
    repeat (30) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      forwarded[s][0]     = 0;
      tunnel_from[s][1]  <= last_good[1-s][1];
      tunnel_expect[s][1] = (numbered[s][1] - 1 - last_good[1-s][1]) % 256;
      tunnel_items[s][1]  = 0;
      tunnels_done[s][1]  = 0;
      tunnel_valid[s][1] <= 1'b1;
    end
    waited = 0;
    while ((forwarded[0][0] == 0 || forwarded[1][0] == 0) && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 100);
    end
    wait_done(1);
    for (int s = 0; s < 2; s++) begin
      if (forwarded[s][0] == 0 || forwarded[s][0] >= tunnel_expect[1-s][1]) begin
        `HANDOFF_FAIL($sformatf("%s: side %0d forwarded %0d of %0d plane-1 flits, wanted part",
                                phase_name, s, forwarded[s][0], tunnel_expect[1-s][1]))
      end
    end

    // plane 1 links and waits for its copies, until plane 0 dies
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 1, 0);
      freeze[s][1] <= 1'b0;
      up[s][1]     <= 1'b1;
    end
    repeat (200) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      up[s][0]     <= 1'b0;
      freeze[s][0] <= 1'b1;
    end
    repeat (600) @(posedge clk);

    // plane 0 comes back and resumes the rest of plane 1's tunnel
    erep_open_at_link[0] = int'(g_side[0].g_plane[0].u_llr.u_core.u_rx.sink_left_q);
    erep_open_at_link[1] = int'(g_side[1].g_plane[0].u_llr.u_core.u_rx.sink_left_q);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 0);
      freeze[s][0]      <= 1'b0;
      up[s][0]          <= 1'b1;
      offering_on[s][0] <= 1'b1;
      offering_on[s][1] <= 1'b1;
    end
    repeat (1000) @(posedge clk);
    drain(20000);
    expect_done(1, 1, 1);
    for (int s = 0; s < 2; s++) begin
      $display("%s: side %0d plane 1 sent %0d empty items on its own link into the peer's count, which held %0d items when plane 0 linked",
               phase_name, s, erep_own_empties[s], erep_open_at_link[1-s]);
      if (erep_own_empties[s] == 0) begin
        `HANDOFF_FAIL($sformatf(
                          "%s: side %0d plane 1 replayed no empty item while the peer counted its tunnel",
                          phase_name, s))
      end
      // the tunnel count ends only with plane 1's items on plane 0
      if (erep_open_at_link[1-s] == 0) begin
        `HANDOFF_FAIL($sformatf(
                          "%s: side %0d plane 0 held no count of plane 1's tunnel when plane 0 linked again",
                          phase_name, 1 - s))
      end
    end
    erep_watch   = 1'b0;
    replay_limit = 8'd8;
  endtask
