// =============================================================================
// tb_handoff_carrier_cut.svh : carrier lost after its tunnel header is taken
// =============================================================================

  // ===========================================================================
  // Plane-1 header and park monitors
  // ===========================================================================

  // plane-1 number of the first tunnel header of plane 0, as a count of
  // plane-1 sequenced flits since reset
  bit              cut_header_seen [2];
  int unsigned     cut_header_index[2];
  int unsigned     cut_plane1_count[2];

  // flits that plane 1 parked while down, and their deliveries at the peer
  int unsigned     cut_parks       [2];
  slots_t          cut_park_slots  [2];
  longint unsigned cut_park_cycle  [2];
  int unsigned     cut_park_index  [2];
  int unsigned     cut_park_dlv    [2];

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (!rst_n) begin
        cut_header_seen[s]  = 1'b0;
        cut_header_index[s] = 0;
        cut_plane1_count[s] = 0;
        cut_parks[s]        = 0;
        cut_park_dlv[s]     = 0;
      end else begin
        if (tsrc_valid[s][0] && tin_ready[s][1] && !cut_header_seen[s]) begin
          cut_header_seen[s]  = 1'b1;
          cut_header_index[s] = cut_plane1_count[s];
        end
        if (park[s][1] && !up[s][1] && tx_valid[s][1] && tx_ready[s][1]) begin
          cut_parks[s]++;
          cut_park_slots[s] = tx_slots[s][1];
          cut_park_cycle[s] = cycle;
          cut_park_index[s] = cut_plane1_count[s];
        end
        cut_plane1_count[s] += int'(tx_valid[s][1] && tx_ready[s][1])
              + int'(tsrc_valid[s][0] && tin_ready[s][1]);
        if (cut_parks[1-s] != 0 && dlv_valid[s][1] && dlv_slots[s][1] === cut_park_slots[1-s]) begin
          cut_park_dlv[1-s]++;
        end
      end
    end
  end

  // ===========================================================================
  // Phase
  // ===========================================================================

  // Plane 0 dies with about 120 flits of each side unacknowledged and is
  // tunneled on plane 1. Plane 1 dies offset cycles after side A's plane 1
  // took the header, while pack still offers a plane-1 flit that the hold
  // kept out. Plane 0 then comes back first, so route drops the plane-0
  // tunnel, plane 1 parks the offered flit behind the items it took, and
  // plane 0 carries plane 1's flits from the peer's last good number as a
  // tunnel. Plane 1 links once that tunnel is done, and traffic on both
  // planes follows. Every flit must be delivered once and in order, the
  // parked one included. A direction hits the case when its receiver took
  // the plane-0 header on plane 1's own link and not every item behind it,
  // and its carrier parked a flit while its tunnel was unfinished.
  task automatic test_carrier_cut(int unsigned offset, ref int unsigned hits[2],
                                  ref int unsigned hit_runs);
    int unsigned     waited;
    string           park_text;
    longint unsigned dropped_at;
    longint unsigned requested_at;
    longint unsigned done_at;
    int unsigned     taken        [2];
    int unsigned     carried      [2];
    bit              header_in    [2];
    bit              unfinished   [2];
    bit              hit          [2];
    start_phase($sformatf("carrier_cut_header+%0d", offset));
    load_pct[0][0] = 100;
    load_pct[1][0] = 100;
    load_pct[0][1] = 100;
    load_pct[1][1] = 100;
    repeat (800) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 100);
    end
    repeat (120) @(posedge clk);
    kill_plane(0, 8);
    waited = 0;
    while (tunnel_items[0][0] == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    repeat (offset) @(posedge clk);

    // carrier down, pack keeps the flit it offers to plane 1
    for (int s = 0; s < 2; s++) begin
      load_pct[s][1] = 0;
      up[s][1]     <= 1'b0;
      freeze[s][1] <= 1'b1;
      park[s][1]   <= 1'b1;
      resume[s][0] <= 1'b1;
      resume[s][1] <= 1'b1;
    end
    repeat (2) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      carried[s]    = tunnel_items[s][0];
      unfinished[s] = tunnels_done[s][0] == 0;
    end
    repeat (40) @(posedge clk);

    // what each receiver took of the other side's plane-0 tunnel
    for (int t = 0; t < 2; t++) begin
      header_in[t] = cut_header_seen[t] && wire_count[1-t][1] > cut_header_index[t];
      taken[t] = header_in[t] ? wire_count[1-t][1] - cut_header_index[t] - 1 : 0;
      if (taken[t] > tunnel_expect[t][0]) begin
        taken[t] = tunnel_expect[t][0];
      end
      if (tunnel_items[t][0] != carried[t]) begin
        `HANDOFF_FAIL($sformatf("%s: side %0d plane 1 took %0d plane-0 tunnel items while down",
                                phase_name, t, tunnel_items[t][0] - carried[t]))
      end
    end

    // plane 0 comes back first, so route drops the plane-0 tunnel
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 0);
      up[s][0]           <= 1'b1;
      tunnel_valid[s][0] <= 1'b0;
    end
    dropped_at = cycle;
    @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      freeze[s][0] <= 1'b0;
    end
    waited = 0;
    while ((cut_parks[0] == 0 || cut_parks[1] == 0) && waited < 20) begin
      @(posedge clk);
      waited++;
    end
    @(posedge clk);

    // plane 1's flits from the peer's last good number, over plane 0
    for (int s = 0; s < 2; s++) begin
      tunnel_from[s][1] <= last_good[1-s][1];
      tunnel_expect[s][1] = (numbered[s][1] - 1 - last_good[1-s][1]) % 256;
      tunnel_items[s][1]  = 0;
      tunnel_valid[s][1] <= 1'b1;
      owed[s]       = accepted[s][1];
      later_from[s] = accepted[s][0];
    end
    tunnel_plane    = 1;
    tunnel_order_on = 1'b1;
    requested_at    = cycle;
    for (int t = 0; t < 2; t++) begin
      hit[t] = header_in[t] && taken[t] < tunnel_expect[t][0] && unfinished[t] && cut_parks[t] != 0;
      park_text = "none";
      if (cut_parks[t] != 0) begin
        park_text = $sformatf(
            "plane-1 flit %0d (seq %0d) in cycle %0d, %0d after the request fell",
            cut_park_index[t],
            cut_park_index[t] % 256,
            cut_park_cycle[t],
            longint'(cut_park_cycle[t]) - longint'(dropped_at)
        );
      end
      $display("%s: side %0d carried %0d of %0d plane-0 items, header at plane-1 flit %0d",
               phase_name, t, carried[t] == 0 ? 0 : carried[t] - 1, tunnel_expect[t][0],
               cut_header_index[t]);
      $display("%s: side %0d took %0s%0d items, side %0d parked %0s%0s", phase_name, 1 - t,
               header_in[t] ? "the header and " : "no header, ", taken[t], t, park_text,
               hit[t] ? ", hit" : "");
      if (hit[t]) begin
        hits[t]++;
      end
    end
    if (hit[0] || hit[1]) begin
      hit_runs++;
    end

    // plane 1 links once its tunnel is done, then both planes carry traffic
    wait_done(1);
    while (tunnel_valid[0][1] || tunnel_valid[1][1]) begin
      @(posedge clk);
    end
    done_at = cycle;
    for (int s = 0; s < 2; s++) begin
      offering_on[s][0] <= 1'b1;
    end
    repeat (200) @(posedge clk);
    $display(
        "%s: plane 0 back in cycle %0d, plane-1 tunnel from cycle %0d to %0d, plane 1 back in cycle %0d",
        phase_name, dropped_at, requested_at, done_at, cycle);
    $display("%s: plane-1 last good at the link-up %0d on side A and %0d on side B", phase_name,
             last_good[0][1], last_good[1][1]);
    for (int s = 0; s < 2; s++) begin
      park[s][1]   <= 1'b0;
      up[s][1]     <= 1'b1;
      freeze[s][1] <= 1'b0;
      load_pct[s][1] = 70;
    end
    repeat (1500) @(posedge clk);
    drain(20000);
    expect_done(1, 1, 1);
    for (int t = 0; t < 2; t++) begin
      if (cut_parks[t] > 1) begin
        `HANDOFF_FAIL($sformatf("%s: side %0d plane 1 parked %0d flits, at most one is built",
                                phase_name, t, cut_parks[t]))
      end
      if (cut_park_dlv[t] != cut_parks[t]) begin
        `HANDOFF_FAIL(
            $sformatf(
                "%s: side %0d parked plane-1 flit %0d (seq %0d) in cycle %0d, side %0d delivered it %0d times",
                phase_name, t, cut_park_index[t], cut_park_index[t] % 256, cut_park_cycle[t], 1 - t,
                cut_park_dlv[t]))
      end
    end
    tunnel_order_on = 1'b0;
  endtask

  // The loss of plane 1 swept over side A's plane-0 tunnel in steps of 10
  // cycles from a random first offset, from before the header reaches side
  // B to past the last item. The sweep fails unless some run hits the case.
  task automatic test_carrier_cut_sweep();
    int unsigned hits[2] = '{0, 0};
    int unsigned hit_runs = 0;
    int unsigned runs = 0;
    for (int unsigned offset = $urandom_range(9); offset <= 170; offset += 10) begin
      test_carrier_cut(offset, hits, hit_runs);
      runs++;
    end
    $display(
        "carrier_cut_header: %0d of %0d runs cut a tunnel after its header was taken (side B %0d, side A %0d)",
        hit_runs, runs, hits[0], hits[1]);
    if (hit_runs == 0) begin
      `HANDOFF_FAIL("carrier_cut_header: no run cut a tunnel after its header was taken")
    end
  endtask
