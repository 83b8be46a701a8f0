// =============================================================================
// tb_handoff_park_tunnel.svh : park of a plane lost as the other one links
// =============================================================================

  // ===========================================================================
  // Plane-0 park and header monitors
  // ===========================================================================

  // plane-0 numbers given since reset, as a count of plane-0 sequenced flits
  int unsigned pt_count        [2];

  // the flit plane 0 parked while down, and its deliveries at the peer
  int unsigned pt_parks        [2];
  int unsigned pt_park_index   [2];
  slots_t      pt_park_slots   [2];
  int unsigned pt_park_dlv     [2];
  int unsigned pt_park_tunneled[2];

  // first item plane 1 takes from plane 0's tunnel source after the request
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
        if (park[s][0] && !up[s][0] && tx_valid[s][0] && tx_ready[s][0]) begin
          pt_parks[s]++;
          pt_park_index[s] = pt_count[s];
          pt_park_slots[s] = tx_slots[s][0];
        end
        if (pt_watch[s] && !pt_header_seen[s] && tsrc_valid[s][0] && tin_ready[s][1]) begin
          pt_header_seen[s] = 1'b1;
          pt_header_good[s] = tsrc_slots[s][0].hdr[0].body.pdown.last_good;
          pt_header_last[s] = tsrc_slots[s][0].hdr[0].body.pdown.tunnel_last;
        end
        pt_count[s] += int'(tx_valid[s][0] && tx_ready[s][0])
              + int'(tsrc_valid[s][1] && tin_ready[s][0]);
        if (pt_parks[1-s] != 0 && dlv_valid[s][0] && dlv_slots[s][0] === pt_park_slots[1-s]) begin
          pt_park_dlv[1-s]++;
          if (!dlv_wire[s][0]) begin
            pt_park_tunneled[1-s]++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Phase
  // ===========================================================================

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
    bit   held       [2];
    seq_t from       [2];
    seq_t last_wanted[2];
    start_phase($sformatf("park_at_once+%0d%s", delay, long_tunnel ? "_long" : ""));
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
      held[s]        = tx_valid[s][0];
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

    // tunnel of plane 0 from the peer's last good number
    for (int s = 0; s < 2; s++) begin
      from[s]             = last_good[1-s][0];
      last_wanted[s]      = seq_t'(numbered[s][0] + int'(tx_valid[s][0]) - 1);
      tunnel_from[s][0]   = from[s];
      tunnel_expect[s][0] = (numbered[s][0] + int'(tx_valid[s][0]) - 1 - from[s]) % 256;
      tunnel_items[s][0]  = 0;
      tunnel_valid[s][0]  = 1'b1;
      pt_watch[s]         = 1'b1;
      owed[s]             = accepted[s][0] + int'(tx_valid[s][0]);
      later_from[s]       = accepted[s][1];
    end
    tunnel_plane    = 0;
    tunnel_order_on = 1'b1;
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

    for (int t = 0; t < 2; t++) begin
      $display("%s: side %0d held %0b, parked %0d (plane-0 flit %0d, seq %0d), tunnel %0d to %0d",
               phase_name, t, held[t], pt_parks[t], pt_park_index[t], pt_park_index[t] % 256,
               from[t], pt_header_last[t]);
      if (!held[t] || pt_parks[t] != 1) begin
        `HANDOFF_FAIL($sformatf("%s: side %0d parked %0d flits, wanted the one offered at the loss",
                                phase_name, t, pt_parks[t]))
      end else if (!pt_header_seen[t] || pt_header_good[t] != from[t]
                   || pt_header_last[t] != last_wanted[t]) begin
        `HANDOFF_FAIL(
            $sformatf("%s: side %0d tunnel header of plane 0 from %0d to %0d, wanted %0d to %0d",
                      phase_name, t, pt_header_good[t], pt_header_last[t], from[t], last_wanted[t]))
      end else if (seq_t'(pt_park_index[t] - from[t]) == '0
                   || seq_t'(pt_park_index[t] - from[t]) > seq_t'(pt_header_last[t] - from[t])) begin
        `HANDOFF_FAIL($sformatf(
                          "%s: side %0d parked plane-0 seq %0d outside its tunnel from %0d to %0d",
                          phase_name, t, pt_park_index[t] % 256, from[t], pt_header_last[t]))
      end
      if (pt_park_dlv[t] != 1 || pt_park_tunneled[t] != 1) begin
        `HANDOFF_FAIL(
            $sformatf(
                "%s: side %0d delivered side %0d's parked flit %0d times, %0d of them tunneled",
                phase_name, 1 - t, t, pt_park_dlv[t], pt_park_tunneled[t]))
      end
    end
  endtask

  // The tunnel request in the cycle the park enable rises, the case of the
  // first plane back, and one cycle later, each with a short and a long
  // tunnel.
  task automatic test_park_at_once_sweep();
    for (int unsigned run = 0; run < 4; run++) begin
      test_park_at_once(run % 2, run >= 2);
    end
  endtask
