// =============================================================================
// tb_handoff_renew.svh : a new tunnel header inside an abandoned count
// =============================================================================

  // ===========================================================================
  // Monitor
  // ===========================================================================

  // Plane-1 tunnel headers that each side's plane 0 sends while the peer's
  // plane-0 receiver still counts the items of an earlier plane-1 tunnel
  bit          renew_watch;
  int unsigned renew_inside[2];

  function automatic bit renew_is_header(payload_t payload);
    return payload.ctrl.seqd && payload.slots.hdr[0].mtype == MSG_PLANE_DOWN
        && payload.slots.hdr[0].body.pdown.tunnel && payload.slots.hdr[0].body.pdown.plane == 1'b1
        && payload.slots.hdr[0].body.pdown.outage == '0
        && payload.slots.hdr[0].body.pdown.tunnel_last != payload.slots.hdr[0].body.pdown.last_good;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !renew_watch) begin
      renew_inside = '{0, 0};
    end else begin
      if (out_valid[0][0] && lane_ready[0][0] && renew_is_header(out_payload[0][0])
          && g_side[1].g_plane[0].u_llr.u_core.u_rx.in_tunnel_q) begin
        renew_inside[0]++;
      end
      if (out_valid[1][0] && lane_ready[1][0] && renew_is_header(out_payload[1][0])
          && g_side[0].g_plane[0].u_llr.u_core.u_rx.in_tunnel_q) begin
        renew_inside[1]++;
      end
    end
  end

  // ===========================================================================
  // Phase
  // ===========================================================================

  // Plane 1 dies with many flits of both sides unacknowledged and is
  // tunneled over plane 0. Once each receiver has taken a few items, plane
  // 0 dies and plane 1 links again, so the tunnel is abandoned with most of
  // its items never carried, while each receiver still counts them. Plane 1
  // resumes and carries new flits, then dies. Plane 0 comes back, resumes,
  // and carries a new tunnel of plane 1 from the peer's last good number,
  // whose header meets the open count of the abandoned one. Plane 1 then
  // comes back. Every flit of both planes must be delivered once and in
  // order on both sides.
  task automatic test_abandoned_renew();
    int unsigned waited;
    start_phase("abandoned_renew");
    replay_limit = 8'd255;
    renew_watch  = 1'b1;
    repeat (800) @(posedge clk);

    // plane 1 fails with flits of both sides unacknowledged
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 1, 100);
    end
    repeat (150) @(posedge clk);
    kill_plane(1, 8);
    for (int s = 0; s < 2; s++) begin
      resume[s][0] <= 1'b1;
      resume[s][1] <= 1'b1;
    end
    waited = 0;
    while ((forwarded[0][0] < 8 || forwarded[1][0] < 8) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end

    // The carrier dies and the tunneled plane links: the tunnel is
    // abandoned. Plane 0 takes no new flit until its next tunnel has
    // ended, as route holds both streams for the first plane back.
    for (int s = 0; s < 2; s++) begin
      offering_on[s][0]  <= 1'b0;
      up[s][0]           <= 1'b0;
      freeze[s][0]       <= 1'b1;
      tunnel_valid[s][1] <= 1'b0;
      set_drop(s, 1, 0);
      freeze[s][1]       <= 1'b0;
      up[s][1]           <= 1'b1;
    end
    repeat (200) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      if (tunnels_done[s][1] != 0 || tunnel_items[s][1] > tunnel_expect[s][1] / 2) begin
        `HANDOFF_FAIL($sformatf("%s: side %0d carried %0d of %0d plane-1 flits, wanted few",
                                phase_name, s, tunnel_items[s][1], tunnel_expect[s][1]))
      end
      offering_on[s][1] <= 1'b1;
    end
    repeat (300) @(posedge clk);

    // plane 1 dies, plane 0 comes back and carries a new tunnel of plane 1
    for (int s = 0; s < 2; s++) begin
      offering_on[s][1] <= 1'b0;
      up[s][1]          <= 1'b0;
      freeze[s][1]      <= 1'b1;
    end
    repeat (50) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      freeze[s][0] <= 1'b0;
      up[s][0]     <= 1'b1;
    end
    repeat (30) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      tunnel_from[s][1]  <= last_good[1-s][1];
      tunnel_expect[s][1] = (numbered[s][1] - 1 - last_good[1-s][1]) % 256;
      tunnel_items[s][1]  = 0;
      tunnels_done[s][1]  = 0;
      tunnel_valid[s][1] <= 1'b1;
    end
    wait_done(1);
    repeat (20) @(posedge clk);

    // plane 1 comes back, and both planes carry traffic
    for (int s = 0; s < 2; s++) begin
      freeze[s][1]      <= 1'b0;
      up[s][1]          <= 1'b1;
      offering_on[s][0] <= 1'b1;
      offering_on[s][1] <= 1'b1;
    end
    repeat (1000) @(posedge clk);
    drain(20000);
    expect_done(1, 1, 1);
    for (int s = 0; s < 2; s++) begin
      $display("%s: side %0d plane 0 sent %0d plane-1 tunnel headers into the peer's open count",
               phase_name, s, renew_inside[s]);
      if (renew_inside[s] == 0) begin
        `HANDOFF_FAIL($sformatf(
                          "%s: side %0d sent no tunnel header into the count of an abandoned tunnel",
                          phase_name, s))
      end
    end
    renew_watch  = 1'b0;
    replay_limit = 8'd8;
  endtask
