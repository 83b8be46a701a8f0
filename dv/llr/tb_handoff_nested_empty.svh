// =============================================================================
// tb_handoff_nested_empty.svh : empty items carried again in a nested run
// =============================================================================

  // ===========================================================================
  // Tunnel item monitors
  // ===========================================================================

  // Empty items in each side's plane-0 tunnel, and in its later plane-1
  // tunnel the header of that plane-0 tunnel and the empty items behind it
  bit          nest_watch;
  int unsigned nest_t0_empties [2];
  int unsigned nest_t1_headers [2];
  int unsigned nest_t1_empties [2];
  // counts of plane-1 items on plane 0 that each receiver ended at an empty item
  int unsigned nest_cuts       [2];

  function automatic bit nest_is_empty(slots_t slots);
    return slots.hdr[0].mtype == MSG_PLANE_DOWN && slots.hdr[0].body.pdown.tunnel
        && slots.hdr[0].body.pdown.last_good == '0 && slots.hdr[0].body.pdown.tunnel_last == '0
        && slots.hdr[0].body.pdown.outage == 8'hFE;
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (!rst_n || !nest_watch) begin
        nest_t0_empties[s] = 0;
        nest_t1_headers[s] = 0;
        nest_t1_empties[s] = 0;
        nest_cuts[s]       = 0;
      end else begin
        if (tsrc_valid[s][0] && tin_ready[s][1] && nest_is_empty(tsrc_slots[s][0])) begin
          nest_t0_empties[s]++;
        end
        if (tsrc_valid[s][1] && tin_ready[s][0]) begin
          if (tsrc_slots[s][1].hdr[0].mtype == MSG_PLANE_DOWN
              && tsrc_slots[s][1].hdr[0].body.pdown.tunnel
              && tsrc_slots[s][1].hdr[0].body.pdown.plane == 1'b0
              && tsrc_slots[s][1].hdr[0].body.pdown.tunnel_last
                 != tsrc_slots[s][1].hdr[0].body.pdown.last_good) begin
            nest_t1_headers[s]++;
          end else if (nest_t1_headers[s] != 0 && nest_is_empty(tsrc_slots[s][1])) begin
            nest_t1_empties[s]++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && nest_watch) begin
      nest_cuts[0] += int'(g_side[0].g_plane[0].u_llr.u_core.u_rx.cut_take);
      nest_cuts[1] += int'(g_side[1].g_plane[0].u_llr.u_core.u_rx.cut_take);
    end
  end

  // ===========================================================================
  // Phase
  // ===========================================================================

  // A storm of plane losses. Plane 1 dies and its tunnel goes over plane 0,
  // of which each receiver takes the header and part of the items before
  // plane 0's flits are dropped both ways, so the carrier holds every item.
  // Plane 0 dies. Plane 1 comes back first, resumes with its flits dropped,
  // and carries plane 0's tunnel, which starts after the held header, so
  // the held items go as empty items and plane 1 keeps them in its replay
  // RAM. Plane 1 takes new flits and dies. Plane 0 comes back first,
  // resumes, and carries plane 1's flits from the peer's last good number:
  // the plane-0 tunnel header, its items with the empty items among them,
  // and plane 1's new flits. Plane 1 then comes back. Every flit of both
  // planes must be delivered once and in order on both sides.
  task automatic test_nested_empty();
    int unsigned waited;
    start_phase("nested_empty");
    replay_limit = 8'd255;
    nest_watch   = 1'b1;
    repeat (800) @(posedge clk);

    // plane 1 fails first, with flits of both sides unacknowledged
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 1, 100);
    end
    repeat (120) @(posedge clk);
    kill_plane(1, 8);
    waited = 0;
    while ((tunnel_items[0][1] <= 20 || tunnel_items[1][1] <= 20) && waited < 2000) begin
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

    // the carrier dies holding the items
    for (int s = 0; s < 2; s++) begin
      offering_on[s][0] <= 1'b0;
      up[s][0]          <= 1'b0;
      freeze[s][0]      <= 1'b1;
      resume[s][0]      <= 1'b1;
      resume[s][1]      <= 1'b1;
    end
    repeat (50) @(posedge clk);

    // plane 1 back first, its flits still dropped, carries plane 0's tunnel
    for (int s = 0; s < 2; s++) begin
      freeze[s][1] <= 1'b0;
      up[s][1]     <= 1'b1;
    end
    repeat (30) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      tunnel_from[s][0] <= last_good[1-s][0];
      tunnel_expect[s][0] = (numbered[s][0] - 1 - last_good[1-s][0]) % 256;
      tunnel_items[s][0]  = 0;
      tunnels_done[s][0]  = 0;
      tunnel_valid[s][0] <= 1'b1;
    end
    wait_done(0);
    for (int s = 0; s < 2; s++) begin
      offering_on[s][1] <= 1'b1;
    end
    repeat (60) @(posedge clk);

    // plane 1 dies with the empty items in its replay RAM
    for (int s = 0; s < 2; s++) begin
      offering_on[s][1] <= 1'b0;
      up[s][1]          <= 1'b0;
      freeze[s][1]      <= 1'b1;
    end
    repeat (50) @(posedge clk);

    // plane 0 back first, resumes, then carries plane 1's flits
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 0);
      freeze[s][0] <= 1'b0;
      up[s][0]     <= 1'b1;
    end
    repeat (30) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      tunnel_from[s][1] <= last_good[1-s][1];
      tunnel_expect[s][1] = (numbered[s][1] - 1 - last_good[1-s][1]) % 256;
      tunnel_items[s][1]  = 0;
      tunnels_done[s][1]  = 0;
      tunnel_valid[s][1] <= 1'b1;
    end
    wait_done(1);
    repeat (20) @(posedge clk);

    // plane 1 comes back, and both planes carry traffic
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 1, 0);
      freeze[s][1]      <= 1'b0;
      up[s][1]          <= 1'b1;
      offering_on[s][0] <= 1'b1;
      offering_on[s][1] <= 1'b1;
    end
    repeat (1000) @(posedge clk);
    drain(20000);
    expect_done(1, 1, 1);
    for (int s = 0; s < 2; s++) begin
      $display("%s: side %0d sent %0d empty items in its plane-0 tunnel, then %0d behind %0d plane-0 headers in its plane-1 tunnel",
               phase_name, s, nest_t0_empties[s], nest_t1_empties[s], nest_t1_headers[s]);
      $display("%s: side %0d plane 0 ended %0d counts at an empty item", phase_name, 1 - s,
               nest_cuts[1-s]);
      if (nest_t0_empties[s] == 0 || nest_t1_headers[s] == 0 || nest_t1_empties[s] == 0) begin
        `HANDOFF_FAIL($sformatf(
                          "%s: side %0d carried no empty item behind a nested plane-0 header",
                          phase_name, s))
      end
      // the plane-0 resume replays the held items as empty items into the
      // count of the plane-1 tunnel that the peer still holds
      if (nest_cuts[1-s] != 1) begin
        `HANDOFF_FAIL($sformatf("%s: side %0d plane 0 ended %0d counts at an empty item, expected one",
                                phase_name, 1 - s, nest_cuts[1-s]))
      end
    end
    nest_watch   = 1'b0;
    replay_limit = 8'd8;
  endtask
