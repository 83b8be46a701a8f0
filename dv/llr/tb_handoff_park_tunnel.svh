// =============================================================================
// tb_handoff_park_tunnel.svh : park of a plane lost as the other one links
// =============================================================================

  // ===========================================================================
  // Park and header monitors
  // ===========================================================================

  // the plane whose park and tunnel are watched, and its numbers given since
  // reset, as a count of its sequenced flits
  int unsigned pt_plane;
  int unsigned pt_count        [2];

  // the flit the plane parked while down, and its deliveries at the peer
  int unsigned pt_parks        [2];
  int unsigned pt_park_index   [2];
  slots_t      pt_park_slots   [2];
  int unsigned pt_park_dlv     [2];
  int unsigned pt_park_tunneled[2];

  // first item the other plane takes from the plane's tunnel source after
  // the request
  bit          pt_watch        [2];
  bit          pt_header_seen  [2];
  seq_t        pt_header_good  [2];
  seq_t        pt_header_last  [2];

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (!rst_n) begin
        pt_count[s]         = 0;
        pt_parks[s]         = 0;
        pt_park_dlv[s]      = 0;
        pt_park_tunneled[s] = 0;
        pt_watch[s]         = 1'b0;
        pt_header_seen[s]   = 1'b0;
      end else begin
        if (park[s][pt_plane] && !up[s][pt_plane] && tx_valid[s][pt_plane]
            && tx_ready[s][pt_plane]) begin
          pt_parks[s]++;
          pt_park_index[s] = pt_count[s];
          pt_park_slots[s] = tx_slots[s][pt_plane];
        end
        if (pt_watch[s] && !pt_header_seen[s] && tsrc_valid[s][pt_plane]
            && tin_ready[s][1-pt_plane]) begin
          pt_header_seen[s] = 1'b1;
          pt_header_good[s] = tsrc_slots[s][pt_plane].hdr[0].body.pdown.last_good;
          pt_header_last[s] = tsrc_slots[s][pt_plane].hdr[0].body.pdown.tunnel_last;
        end
        pt_count[s] += int'(tx_valid[s][pt_plane] && tx_ready[s][pt_plane])
              + int'(tsrc_valid[s][1-pt_plane] && tin_ready[s][pt_plane]);
        if (pt_parks[1-s] != 0 && dlv_valid[s][pt_plane]
            && dlv_slots[s][pt_plane] === pt_park_slots[1-s]) begin
          pt_park_dlv[1-s]++;
          if (!dlv_wire[s][pt_plane]) begin
            pt_park_tunneled[1-s]++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  bit   pt_held       [2];
  seq_t pt_from       [2];
  seq_t pt_last_wanted[2];

  // Route's tunnel request of plane pt_plane, which is down, from the
  // peer's last good number, with the flit still offered to the plane
  // counted as its next number. The tunneled plane's flits owed at the
  // request go ahead of every flit given the carrier after it.
  task automatic pt_request();
    for (int s = 0; s < 2; s++) begin
      pt_from[s] = last_good[1-s][pt_plane];
      pt_last_wanted[s] = seq_t'(numbered[s][pt_plane] + int'(tx_valid[s][pt_plane]) - 1);
      tunnel_from[s][pt_plane] = pt_from[s];
      tunnel_expect[s][pt_plane] =
          (numbered[s][pt_plane] + int'(tx_valid[s][pt_plane]) - 1 - pt_from[s]) % 256;
      tunnel_items[s][pt_plane] = 0;
      tunnel_valid[s][pt_plane] = 1'b1;
      pt_watch[s] = 1'b1;
      owed[s] = accepted[s][pt_plane] + int'(tx_valid[s][pt_plane]);
      later_from[s] = accepted[s][1-pt_plane];
    end
    tunnel_plane    = pt_plane;
    tunnel_order_on = 1'b1;
  endtask

  // The parked flit against the tunnel header and the peer's deliveries.
  task automatic pt_check();
    for (int t = 0; t < 2; t++) begin
      $display("%s: side %0d held %0b, parked %0d (plane-%0d flit %0d, seq %0d), tunnel %0d to %0d",
               phase_name, t, pt_held[t], pt_parks[t], pt_plane, pt_park_index[t],
               pt_park_index[t] % 256, pt_from[t], pt_header_last[t]);
      if (!pt_held[t] || pt_parks[t] != 1) begin
        `HANDOFF_FAIL($sformatf("%s: side %0d parked %0d flits, wanted the one offered at the loss",
                                phase_name, t, pt_parks[t]))
      end else if (!pt_header_seen[t] || pt_header_good[t] != pt_from[t]
                   || pt_header_last[t] != pt_last_wanted[t]) begin
        `HANDOFF_FAIL(
            $sformatf("%s: side %0d tunnel header of plane %0d from %0d to %0d, wanted %0d to %0d",
                      phase_name, t, pt_plane, pt_header_good[t], pt_header_last[t], pt_from[t],
                      pt_last_wanted[t]))
      end else if (seq_t'(pt_park_index[t] - pt_from[t]) == '0
                   || seq_t'(pt_park_index[t] - pt_from[t])
                   > seq_t'(pt_header_last[t] - pt_from[t])) begin
        `HANDOFF_FAIL($sformatf("%s: side %0d parked seq %0d outside its tunnel from %0d to %0d",
                                phase_name, t, pt_park_index[t] % 256, pt_from[t],
                                pt_header_last[t]))
      end
      if (pt_park_dlv[t] != 1 || pt_park_tunneled[t] != 1) begin
        `HANDOFF_FAIL(
            $sformatf(
                "%s: side %0d delivered side %0d's parked flit %0d times, %0d of them tunneled",
                phase_name, 1 - t, t, pt_park_dlv[t], pt_park_tunneled[t]))
      end
    end
  endtask

  // Plane 1 fails over to plane 0 and stays down while plane 0 runs at full
  // load. Plane 0 then goes down in the cycle in which plane 1 links again,
  // with a flit offered to it that its link no longer takes. As route does
  // for the first plane back after an outage, the stand-in raises plane 0's
  // park enable two cycles after the loss and requests plane 0's tunnel over
  // plane 1 delay cycles after that. With long_tunnel set, side A's plane-0
  // flits are lost before the loss, so its tunnel carries more than a round
  // trip of flits. Plane 0 comes back only after plane 1 has carried new
  // traffic. The parked flit must be numbered at or below the header's
  // tunnel_last, which must be the last plane-0 number that the bench
  // counted with the offered flit, and must reach the peer once, through
  // the tunnel, ahead of every plane-1 flit given after the request.
  task automatic test_park_at_once(int unsigned delay, bit long_tunnel);
    start_phase($sformatf("park_at_once+%0d%s", delay, long_tunnel ? "_long" : ""));
    pt_plane = 0;
    repeat (400 + $urandom_range(200)) @(posedge clk);
    kill_plane(1, 8);
    wait_done(1);
    for (int s = 0; s < 2; s++) begin
      load_pct[s][0] = 100;
      resume[s][1] <= 1'b1;
    end
    repeat (300 + $urandom_range(100)) @(posedge clk);
    // a long tunnel: side A's plane-0 flits are lost for the last 120 cycles
    if (long_tunnel) begin
      set_drop(0, 0, 100);
      repeat (120) @(posedge clk);
    end

    // plane 0 lost in the cycle plane 1 links, pack keeps its offer
    @(negedge clk);
    for (int s = 0; s < 2; s++) begin
      pt_held[s]     = tx_valid[s][0];
      load_pct[s][0] = 0;
      up[s][0]       = 1'b0;
      freeze[s][0]   = 1'b1;
      resume[s][0]   = 1'b1;
      up[s][1]       = 1'b1;
      freeze[s][1]   = 1'b0;
    end
    repeat (2) @(negedge clk);
    for (int s = 0; s < 2; s++) begin
      park[s][0] = 1'b1;
    end
    repeat (delay) @(negedge clk);
    pt_request();
    wait_done(0);

    // streams released on plane 1, then plane 0 resumes
    @(negedge clk);
    set_drop(0, 0, 0);
    for (int s = 0; s < 2; s++) begin
      offering_on[s][1] = 1'b1;
    end
    repeat (400) @(posedge clk);
    @(negedge clk);
    for (int s = 0; s < 2; s++) begin
      park[s][0]     = 1'b0;
      up[s][0]       = 1'b1;
      freeze[s][0]   = 1'b0;
      load_pct[s][0] = 70;
    end
    repeat (1000) @(posedge clk);
    drain(20000);
    expect_done(0, 1, 1);
    tunnel_order_on = 1'b0;
    pt_check();
  endtask

  // Plane 0 dies with about 120 flits unacknowledged and is tunneled on
  // plane 1, whose own pack flits wait meanwhile. Plane 0 trains during its
  // tunnel, and plane 1 dies while the tunnel still runs. Route then drops
  // the plane-0 tunnel in the cycle after the loss, takes plane 0 as the
  // first plane back and requests plane 1's tunnel over it in the cycle in
  // which plane 1's park enable rises, or delay cycles later. The flit
  // offered to plane 1 is parked behind the plane-0 items plane 1 took, and
  // the same checks as in park_at_once apply to plane 1.
  task automatic test_park_carrier_lost(int unsigned delay);
    int unsigned waited;
    start_phase($sformatf("park_at_once_carrier+%0d", delay));
    pt_plane = 1;
    load_pct[0][0] = 100;
    load_pct[1][0] = 100;
    repeat (800) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 100);
    end
    repeat (120) @(posedge clk);
    kill_plane(0, 8);
    for (int s = 0; s < 2; s++) begin
      resume[s][0] <= 1'b1;
      resume[s][1] <= 1'b1;
    end
    waited = 0;
    while ((tunnel_items[0][0] <= 20 || tunnel_items[1][0] <= 20) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 0);
      up[s][0] <= 1'b1;
    end
    repeat (2) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      freeze[s][0] <= 1'b0;
    end
    repeat (30) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      if (tunnels_done[s][0] != 0) begin
        `HANDOFF_FAIL($sformatf("%s: side %0d tunnel of plane 0 ended before plane 1 died",
                                phase_name, s))
      end
    end

    // plane 1 lost while the tunnel still runs, pack keeps its offer
    @(negedge clk);
    for (int s = 0; s < 2; s++) begin
      pt_held[s]     = tx_valid[s][1];
      load_pct[s][1] = 0;
      up[s][1]       = 1'b0;
      freeze[s][1]   = 1'b1;
    end
    @(negedge clk);
    for (int s = 0; s < 2; s++) begin
      tunnel_valid[s][0] = 1'b0;
    end
    @(negedge clk);
    for (int s = 0; s < 2; s++) begin
      park[s][1] = 1'b1;
    end
    repeat (delay) @(negedge clk);
    pt_request();
    wait_done(1);

    // streams released on plane 0, then plane 1 resumes
    @(negedge clk);
    for (int s = 0; s < 2; s++) begin
      offering_on[s][0] = 1'b1;
      load_pct[s][0]    = 70;
    end
    repeat (400) @(posedge clk);
    @(negedge clk);
    for (int s = 0; s < 2; s++) begin
      park[s][1]     = 1'b0;
      up[s][1]       = 1'b1;
      freeze[s][1]   = 1'b0;
      load_pct[s][1] = 70;
    end
    repeat (1000) @(posedge clk);
    drain(20000);
    expect_done(1, 1, 1);
    tunnel_order_on = 1'b0;
    pt_check();
  endtask

  // The tunnel request in the cycle the park enable rises, as route raises
  // it, and one cycle later: the first plane back after an outage with a
  // short and a long tunnel, and the carrier lost while the tunneled plane
  // has trained.
  task automatic test_park_at_once_sweep();
    for (int unsigned run = 0; run < 4; run++) begin
      test_park_at_once(run % 2, run >= 2);
    end
    test_park_carrier_lost(0);
    test_park_carrier_lost(1);
  endtask
