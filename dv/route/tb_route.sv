// =============================================================================
// tb_route.sv : route against two plane models and a peer model
// =============================================================================

`define WAIT_UNTIL(cond, limit, what) \
  begin \
    int waited = 0; \
    while (!(cond) && waited < (limit)) begin \
      @(posedge clk); \
      waited++; \
    end \
    if (!(cond)) fail($sformatf("%s not seen within %0d cycles", what, limit)); \
  end

module tb_route;

  import thc_pkg::*;

  localparam int unsigned Watchdog = 200000;
  localparam int unsigned TrainTime = 40;
  localparam int unsigned TunnelTime = 25;
  localparam int unsigned DrainSettle = 4;
  localparam int unsigned DrainLimit = 300;
  localparam int unsigned DrainBackoff = 100;
  localparam int unsigned DefaultTmo = 4000;
  localparam int unsigned OpenSettleWait = 16;

  // ===========================================================================
  // Clock, reset and counters
  // ===========================================================================

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic   rst_n;
  longint cycle = 0;
  int     errors = 0;
  string  scenario = "";

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d, %s: %s", cycle, scenario, text);
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic        [ NumPlanes-1:0]                plane_up;
  logic        [ NumPlanes-1:0]                link_down;
  logic        [ NumPlanes-1:0]                llr_idle;
  seq_t        [ NumPlanes-1:0]                last_good;
  logic        [ NumPlanes-1:0]                force_down;
  logic                                        state_kept;
  logic                                        peer_lost;
  logic        [ NumPlanes-1:0]                peer_seq_valid;
  seq_t        [ NumPlanes-1:0][NumPlanes-1:0] peer_last_good;
  line_addr_t  [           3:0]                lookup_addr;
  logic        [           3:0]                lookup_stream;
  logic        [           3:0]                lookup_plane;
  logic        [NumStreams-1:0]                stream_plane;
  logic        [NumStreams-1:0]                stream_hold;
  epoch_t                                      epoch;
  logic        [ NumPlanes-1:0]                pdown_valid;
  pdown_body_t [ NumPlanes-1:0]                pdown;
  logic        [ NumPlanes-1:0]                pdown_ready;
  logic        [ NumPlanes-1:0]                pdown_rx_valid;
  pdown_body_t [ NumPlanes-1:0]                pdown_rx;
  logic        [ NumPlanes-1:0]                rx_freeze;
  logic        [ NumPlanes-1:0]                tunnel_valid;
  seq_t        [ NumPlanes-1:0]                tunnel_from;
  logic        [ NumPlanes-1:0]                tunnel_done;
  logic                                        old_open;
  logic        [          23:0]                cfg_recovery_tmo;
  logic                                        recovering;
  logic                                        recovery_done;
  logic                                        err_recovery_tmo;
  logic                                        err_link_down;
  err_info_t                                   err_link_down_info;

  thc_route #(
      .LookupLanes (4),
      .DrainSettle (DrainSettle),
      .DrainLimit  (DrainLimit),
      .DrainBackoff(DrainBackoff)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .plane_up_i          (plane_up),
      .link_down_i         (link_down),
      .llr_idle_i          (llr_idle),
      .last_good_i         (last_good),
      .force_down_o        (force_down),
      .state_kept_i        (state_kept),
      .peer_lost_i         (peer_lost),
      .peer_seq_valid_i    (peer_seq_valid),
      .peer_last_good_i    (peer_last_good),
      .lookup_addr_i       (lookup_addr),
      .lookup_stream_o     (lookup_stream),
      .lookup_plane_o      (lookup_plane),
      .stream_plane_o      (stream_plane),
      .stream_hold_o       (stream_hold),
      .epoch_o             (epoch),
      .pdown_valid_o       (pdown_valid),
      .pdown_o             (pdown),
      .pdown_ready_i       (pdown_ready),
      .pdown_rx_valid_i    (pdown_rx_valid),
      .pdown_rx_i          (pdown_rx),
      .rx_freeze_o         (rx_freeze),
      .tunnel_valid_o      (tunnel_valid),
      .tunnel_from_o       (tunnel_from),
      .tunnel_done_i       (tunnel_done),
      .old_open_i          (old_open),
      .cfg_recovery_tmo_i  (cfg_recovery_tmo),
      .recovering_o        (recovering),
      .recovery_done_o     (recovery_done),
      .err_recovery_tmo_o  (err_recovery_tmo),
      .err_link_down_o     (err_link_down),
      .err_link_down_info_o(err_link_down_info)
  );

  // ===========================================================================
  // Plane models
  // ===========================================================================

  // A plane is up while it is alive and has trained. A kill or a forced
  // retrain drops up, and link_down pulses the cycle after, as the link does.
  // On its own replay or undecodable limit (limit_hit) the link pulses
  // link_down first, with up still high, and the plane then retrains, so up
  // falls one cycle later with no second pulse. The receiver delivers up to
  // one cycle after up falls unless frozen.
  logic [NumPlanes-1:0] alive;
  logic [NumPlanes-1:0] up_q;
  logic [NumPlanes-1:0] up_prev;
  logic [NumPlanes-1:0] limit_hit;
  logic [NumPlanes-1:0] limit_drop;
  logic [NumPlanes-1:0] link_live;
  logic [NumPlanes-1:0] live;
  int                   train_cnt   [NumPlanes];
  int                   retrain_wait[NumPlanes];
  logic [NumPlanes-1:0] idle_knob;
  logic [NumPlanes-1:0] deliver_en;
  logic [NumPlanes-1:0] accept_knob;

  assign plane_up = up_q;
  assign live     = link_live | (up_q & ~up_prev);
  // Link retry is idle an ack round trip after the last flit it took. A
  // plane takes flits while busy_knob is set and a released stream rides it.
  localparam int unsigned AckRtt = 30;

  logic [NumPlanes-1:0] busy_knob;
  int                   quiet_cnt [NumPlanes];

  always @(posedge clk) begin
    for (int p = 0; p < NumPlanes; p++) begin
      logic traffic;
      traffic = 1'b0;
      for (int s = 0; s < NumStreams; s++) begin
        if (!stream_hold[s] && stream_plane[s] == 1'(p) && busy_knob[p]) traffic = 1'b1;
      end
      if (traffic || !up_q[p]) quiet_cnt[p] <= 0;
      else if (quiet_cnt[p] < AckRtt) quiet_cnt[p] <= quiet_cnt[p] + 1;
      llr_idle[p] <= idle_knob[p] && quiet_cnt[p] >= AckRtt;
    end
  end
  assign pdown_ready = accept_knob;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q         <= '0;
      up_prev      <= '0;
      link_down    <= '0;
      limit_drop   <= '0;
      link_live    <= '0;
      train_cnt    <= '{default: 0};
      retrain_wait <= '{default: 0};
      last_good    <= {NumPlanes{8'hFF}};
    end else begin
      up_prev <= up_q;
      for (int p = 0; p < NumPlanes; p++) begin
        // one link_down per link, from the limit or from the fall of up
        link_down[p]  <= 1'b0;
        limit_drop[p] <= 1'b0;
        link_live[p]  <= live[p];
        if (live[p] && limit_hit[p] && up_q[p]) begin
          link_down[p]  <= 1'b1;
          limit_drop[p] <= 1'b1;
          link_live[p]  <= 1'b0;
        end else if (live[p] && up_prev[p] && !up_q[p]) begin
          link_down[p] <= 1'b1;
          link_live[p] <= 1'b0;
        end

        if (force_down[p] && up_q[p]) begin
          retrain_wait[p] <= 2;
        end else if (retrain_wait[p] > 0) begin
          retrain_wait[p] <= retrain_wait[p] - 1;
        end
        if (!alive[p] || retrain_wait[p] == 1 || limit_drop[p]) begin
          up_q[p]      <= 1'b0;
          train_cnt[p] <= 0;
        end else if (!up_q[p]) begin
          if (train_cnt[p] == TrainTime) up_q[p] <= 1'b1;
          else train_cnt[p] <= train_cnt[p] + 1;
        end
        if ((up_q[p] || up_prev[p]) && !rx_freeze[p] && deliver_en[p] && ($urandom % 4) == 0) begin
          last_good[p] <= last_good[p] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Peer, pack and link models
  // ===========================================================================

  typedef struct {
    longint at;
    logic   plane;
    seq_t   g;
  } report_t;

  report_t                 sent         [        $];
  seq_t                    lg_at_freeze [NumPlanes];
  longint                  freeze_at    [NumPlanes];
  longint                  done_at      [NumPlanes];
  longint                  tunnel_at    [NumPlanes];
  logic    [NumPlanes-1:0] auto_tunnel;
  int                      tunnel_count [NumPlanes];
  int                      report_count;
  int                      force_count  [NumPlanes];

  // reports this side sends, as pack takes them
  always @(posedge clk) begin
    if (rst_n) begin
      for (int a = 0; a < NumPlanes; a++) begin
        if (pdown_valid[a] && pdown_ready[a]) begin
          sent.push_back('{at: cycle, plane: pdown[a].plane, g: pdown[a].last_good});
          report_count++;
          if (pdown[a].plane == 1'(a)) fail($sformatf("report for plane %0d sent on itself", a));
          if (pdown[a].tunnel) fail("report sent with tunnel set");
          if (pdown[a].last_good != lg_at_freeze[pdown[a].plane])
            fail($sformatf(
                 "report for plane %0d has g %0d, receiver stopped at %0d",
                 pdown[a].plane,
                 pdown[a].last_good,
                 lg_at_freeze[pdown[a].plane]
                 ));
          if (!up_q[a]) fail($sformatf("report sent on plane %0d, which is down", a));
        end
      end
    end
  end

  // receiver count when the freeze took hold
  always @(posedge clk) begin
    for (int p = 0; p < NumPlanes; p++) begin
      if (rst_n && rx_freeze[p] && freeze_at[p] < 0) begin
        freeze_at[p] = cycle;
        lg_at_freeze[p] = last_good[p];
      end
      if (!rx_freeze[p]) freeze_at[p] = -1;
      if (rst_n && rx_freeze[p] && freeze_at[p] >= 0 && freeze_at[p] < cycle &&
          last_good[p] != lg_at_freeze[p])
        fail($sformatf("plane %0d receiver moved while frozen", p));
    end
  end

  // the link sends the tunnel and reports it done
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tunnel_done <= '0;
    end else begin
      for (int p = 0; p < NumPlanes; p++) begin
        tunnel_done[p] <= 1'b0;
        if (tunnel_valid[p] && !tunnel_done[p]) begin
          if (tunnel_at[p] < 0) begin
            tunnel_at[p] = cycle;
            tunnel_count[p]++;
          end
          // the tunnel makes no progress while its carrier is down
          if (!up_q[1-p]) tunnel_at[p] = tunnel_at[p] + 1;
          if (auto_tunnel[p] && cycle - tunnel_at[p] == TunnelTime) begin
            tunnel_done[p] <= 1'b1;
            done_at[p] = cycle + 1;
          end
        end
        if (!tunnel_valid[p]) tunnel_at[p] = -1;
      end
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NumPlanes; p++) begin
      if (rst_n && force_down[p]) force_count[p]++;
    end
  end

  // Outage count of each plane as the peer keeps it (specification section
  // 5.6): one step at every link-up of the plane, cleared with the peer.
  outage_t [NumPlanes-1:0] peer_outage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_outage <= '0;
    end else if (peer_lost) begin
      peer_outage <= '0;
    end else begin
      for (int p = 0; p < NumPlanes; p++) begin
        if (up_q[p] && !up_prev[p]) peer_outage[p] <= peer_outage[p] + 1'b1;
      end
    end
  end

  task automatic peer_report(input int p, input seq_t g, input logic tunnel = 1'b0,
                             input int outage = -1);
    pdown_rx_valid[1-p] <= 1'b1;
    pdown_rx[1-p] <= '{
        rsvd: '0,
        outage: (outage < 0) ? peer_outage[p] : outage_t'(outage),
        tunnel_last: tunnel ? g + 8'd3 : 8'd0,
        tunnel: tunnel,
        last_good: g,
        plane: 1'(p)
    };
    @(posedge clk);
    pdown_rx_valid[1-p] <= 1'b0;
    pdown_rx[1-p] <= '0;
  endtask

  task automatic link_limit(input int p);
    limit_hit[p] <= 1'b1;
    @(posedge clk);
    limit_hit[p] <= 1'b0;
  endtask

  // ===========================================================================
  // Monitors
  // ===========================================================================

  logic   [NumStreams-1:0] plane_prev;
  epoch_t                  epoch_prev;
  int                      down_for    [NumPlanes];
  logic   [ NumPlanes-1:0] tunnel_seen;
  int                      moves;
  logic                    monitors_on;

  always @(posedge clk) begin
    if (rst_n && monitors_on) begin
      // section 5.1: the epoch moves by one at each map change
      if (stream_plane != plane_prev && epoch != epoch_t'(epoch_prev + 1'b1))
        fail($sformatf(
             "map %b to %b with epoch %0d to %0d", plane_prev, stream_plane, epoch_prev, epoch));
      if (stream_plane == plane_prev && epoch != epoch_prev)
        fail("epoch moved without a map change");
      if (stream_plane != plane_prev) moves++;
      for (int p = 0; p < NumPlanes; p++) begin
        // a tunnel that goes on after its plane trained leaves it open
        if (tunnel_valid[p] && !rx_freeze[p] && !up_q[p] && !up_prev[p])
          fail($sformatf("plane %0d tunnel while not frozen", p));
        if (tunnel_valid[p] && !tunnel_seen[p] && down_for[1-p] >= 3)
          fail($sformatf("plane %0d tunnel started with no carrier", p));
      end
      // no stream rides a plane that has been down for three cycles
      for (int s = 0; s < NumStreams; s++) begin
        if (!stream_hold[s] && down_for[stream_plane[s]] >= 3)
          fail($sformatf("stream %0d released on plane %0d, which is down", s, stream_plane[s]));
      end
      for (int a = 0; a < NumPlanes; a++) begin
        if (pdown_valid[a] && up_q[pdown[a].plane] && force_count[pdown[a].plane] == 0 &&
            retrain_wait[pdown[a].plane] == 0)
          fail($sformatf("report offered for plane %0d, which is up", pdown[a].plane));
      end
    end
    // stream of a line is the XOR of its address bits, on the mapped plane
    if (rst_n) begin
      for (int lane = 0; lane < 4; lane++) begin
        logic stream;
        stream = 1'($countones(lookup_addr[lane]) % 2);
        if (lookup_stream[lane] !== stream || lookup_plane[lane] !== stream_plane[stream])
          fail($sformatf("lookup of %h gave stream %b plane %b", lookup_addr[lane],
                         lookup_stream[lane], lookup_plane[lane]));
      end
    end
    for (int lane = 0; lane < 4; lane++) lookup_addr[lane] <= line_addr_t'({$urandom, $urandom});
    plane_prev <= stream_plane;
    epoch_prev <= epoch;
    for (int p = 0; p < NumPlanes; p++) begin
      down_for[p] <= up_q[p] ? 0 : down_for[p] + 1;
    end
    tunnel_seen <= rst_n ? tunnel_valid : '0;
  end

  // drop, report and error times of each plane
  longint                 fall_at        [NumPlanes];
  longint                 limit_at       [NumPlanes];
  longint                 link_down_at   [NumPlanes];
  longint                 report_rx_at   [NumPlanes];
  longint                 first_offer_at [NumPlanes];
  int                     link_down_count[NumPlanes];
  int                     offer_count    [NumPlanes];
  int                     err_count      [NumPlanes];
  logic   [         31:0] err_ctx        [NumPlanes];
  logic   [NumPlanes-1:0] offer_prev;

  always @(posedge clk) begin
    if (rst_n && monitors_on) begin
      for (int p = 0; p < NumPlanes; p++) begin
        if (up_prev[p] && !up_q[p]) fall_at[p] = cycle;
        if (limit_hit[p]) limit_at[p] = cycle;
        if (link_down[p]) begin
          link_down_at[p] = cycle;
          link_down_count[p]++;
        end
        if (pdown_rx_valid[1-p] && pdown_rx[1-p].plane == 1'(p)) report_rx_at[p] = cycle;
      end
      for (int a = 0; a < NumPlanes; a++) begin
        if (pdown_valid[a] && !offer_prev[a]) begin
          offer_count[pdown[a].plane]++;
          if (first_offer_at[pdown[a].plane] < 0) first_offer_at[pdown[a].plane] = cycle;
        end
      end
      if (err_link_down) begin
        err_count[err_link_down_info.plane]++;
        err_ctx[err_link_down_info.plane] = err_link_down_info.ctx;
      end
    end
    offer_prev <= rst_n ? pdown_valid : '0;
  end

  // Tracker model: one open entry and its epoch. Like the trackers, the
  // old-entry flag reaches route a few cycles after an epoch change.
  localparam int unsigned TrackerLag = 4;

  logic                    entry_open;
  epoch_t                  entry_epoch;
  logic                    entry_old;
  logic   [TrackerLag-1:0] old_pipe;

  assign entry_old = entry_open && entry_epoch != epoch;
  assign old_open  = old_pipe[TrackerLag-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) old_pipe <= '0;
    else old_pipe <= {old_pipe[TrackerLag-2:0], entry_old};
  end

  task automatic open_entry();
    entry_open  <= 1'b1;
    entry_epoch <= epoch;
  endtask

  int done_pulses;
  int tmo_pulses;
  longint tmo_at;
  always @(posedge clk) begin
    if (rst_n && recovery_done) begin
      done_pulses++;
      if (entry_old) fail("recovery done while old entries are open");
    end
    if (rst_n && err_recovery_tmo) begin
      tmo_pulses++;
      tmo_at = cycle;
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================


  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  logic both_up_idle;
  assign both_up_idle = (up_q == 2'b11) && stream_plane == 2'b10 && stream_hold == 2'b00;


  task automatic start(input string name, input logic [23:0] tmo = 24'(DefaultTmo));
    scenario    = name;
    monitors_on = 1'b0;
    rst_n            <= 1'b0;
    alive            <= '0;
    idle_knob        <= '1;
    busy_knob        <= '0;
    deliver_en       <= '1;
    accept_knob      <= '1;
    auto_tunnel      <= '1;
    state_kept       <= 1'b0;
    peer_lost        <= 1'b0;
    peer_seq_valid   <= '0;
    peer_last_good   <= '0;
    pdown_rx_valid   <= '0;
    pdown_rx         <= '0;
    limit_hit        <= '0;
    entry_open       <= 1'b0;
    cfg_recovery_tmo <= tmo;
    sent.delete();
    report_count = 0;
    moves        = 0;
    done_pulses  = 0;
    tmo_pulses   = 0;
    for (int p = 0; p < NumPlanes; p++) begin
      freeze_at[p]    = -1;
      tunnel_at[p]    = -1;
      done_at[p]      = -1;
      tunnel_count[p] = 0;
      force_count[p]  = 0;
    end
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(2);
    monitors_on = 1'b1;
    // bring-up: after reset both streams are held with no plane up
    if (stream_hold != 2'b11) fail("streams not held after reset");
    if (epoch != 0) fail("epoch not zero after reset");
    alive <= 2'b11;
    state_kept <= 1'b0;
    `WAIT_UNTIL(both_up_idle, 400, "both planes up with the home map")
    state_kept <= 1'b1;
    peer_seq_valid <= 2'b11;
    wait_cycles(20);
    force_count = '{default: 0};
    report_count = 0;
    moves = 0;
    done_pulses = 0;
    tmo_pulses = 0;
    for (int p = 0; p < NumPlanes; p++) begin
      fall_at[p]         = -1;
      limit_at[p]        = -1;
      link_down_at[p]    = -1;
      report_rx_at[p]    = -1;
      first_offer_at[p]  = -1;
      link_down_count[p] = 0;
      offer_count[p]     = 0;
      err_count[p]       = 0;
    end
  endtask

  function automatic void expect_map(input logic [1:0] map, input logic [1:0] hold,
                                     input string at);
    if (stream_plane != map) fail($sformatf("%s: map %b, expected %b", at, stream_plane, map));
    if (stream_hold != hold) fail($sformatf("%s: hold %b, expected %b", at, stream_hold, hold));
  endfunction

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  // plane p killed, the peer's report arrives after `delay` cycles from the
  // kill (negative: before this side sees link-down)
  task automatic kill_one(input int p, input int delay);
    int q = 1 - p;
    epoch_t e0;
    seq_t peer_g;
    logic [1:0] map_after;
    peer_g = 8'($urandom);
    e0 = epoch;
    map_after = stream_plane;
    map_after[p] = 1'(q);
    open_entry();
    if (delay < 0) begin
      peer_report(p, peer_g);
      alive[p] <= 1'b0;
    end else begin
      alive[p] <= 1'b0;
      wait_cycles(delay);
      peer_report(p, peer_g);
    end
    wait_cycles(6);
    if (rx_freeze[p] !== 1'b1) fail("receiver not frozen");
    expect_map(map_after, 2'b01 << p, "after plane-down");
    if (epoch != epoch_t'(e0 + 1'b1)) fail("epoch did not advance once");
    if (!recovering) fail("recovering not set");
    `WAIT_UNTIL(tunnel_valid[p], 40, "tunnel request")
    if (tunnel_from[p] != peer_g)
      fail($sformatf("tunnel from %0d, peer reported %0d", tunnel_from[p], peer_g));
    if (stream_hold[p] !== 1'b1) fail("stream released before tunnel_done");
    `WAIT_UNTIL(tunnel_done[p], 2 * TunnelTime, "tunnel done")
    wait_cycles(3);
    expect_map(map_after, 2'b00, "after tunnel_done");
    if (epoch != epoch_t'(e0 + 1'b1)) fail("epoch moved at the handoff");
    if (report_count != 1) fail($sformatf("%0d reports sent, expected 1", report_count));
    if (tunnel_count[p] != 1) fail($sformatf("%0d tunnels, expected 1", tunnel_count[p]));
    if (sent.size() > 0 && sent[0].plane != 1'(p)) fail("report names the wrong plane");
    // recovery completes once the old entries close
    wait_cycles(30);
    if (done_pulses != 0) fail("recovery done while old entries open");
    entry_open <= 1'b0;
    wait_cycles(TrackerLag + 3);
    if (done_pulses != 1) fail($sformatf("%0d recovery done pulses, expected 1", done_pulses));
    if (recovering) fail("recovering still set");
  endtask

  // plane p back after a failover: stream p drains off q and moves home
  task automatic restore(input int p);
    int q = 1 - p;
    epoch_t e0;
    longint t_hold;
    e0 = epoch;
    idle_knob[q] <= 1'b0;
    alive[p] <= 1'b1;
    `WAIT_UNTIL(stream_hold[p], TrainTime + 20, "drain hold")
    t_hold = cycle;
    if (rx_freeze[p]) fail("receiver still frozen with the plane up");
    wait_cycles(40);
    if (stream_plane[p] != 1'(q)) fail("stream moved home before the survivor was idle");
    if (epoch != e0) fail("epoch moved during the drain");
    open_entry();
    idle_knob[q] <= 1'b1;
    wait_cycles(4);
    expect_map(2'b10, 2'b00, "after restore");
    if (epoch != epoch_t'(e0 + 1'b1)) fail("restore did not advance the epoch once");
    wait_cycles(OpenSettleWait);
    if (done_pulses != 0) fail("recovery done with an entry of the old epoch open");
    entry_open <= 1'b0;
    wait_cycles(TrackerLag + 3);
    if (done_pulses != 1) fail("no recovery done after restore");
  endtask

  task automatic scenario_kill(input int p);
    start($sformatf("kill plane %0d", p));
    kill_one(p, 20);
    done_pulses = 0;
    restore(p);
    if (moves != 2) fail($sformatf("%0d map changes, expected 2", moves));
  endtask

  task automatic scenario_in_flight(input int p, input int delay);
    start($sformatf("kill plane %0d, peer report %0d cycles from the kill", p, delay));
    kill_one(p, delay);
    done_pulses = 0;
    restore(p);
  endtask

  // a report for a plane that is up here takes it down
  task automatic scenario_report_up(input int p);
    int q = 1 - p;
    seq_t peer_g;
    epoch_t e0;
    start($sformatf("report for up plane %0d", p));
    e0 = epoch;
    peer_g = 8'($urandom);
    // a tunnel header must be ignored
    peer_report(p, peer_g, 1'b1);
    wait_cycles(5);
    if (force_down != '0 || force_count[p] != 0 || stream_hold != 0) fail("tunnel header acted on");
    // so must a report with the count from before the plane's last training
    peer_report(p, peer_g, 1'b0, int'(outage_t'(peer_outage[p] - 1'b1)));
    wait_cycles(5);
    if (force_down != '0 || force_count[p] != 0 || stream_hold != 0 || err_link_down)
      fail("report with a stale outage count acted on");
    open_entry();
    peer_report(p, peer_g);
    wait_cycles(1);
    if (!err_link_down) fail("ERR_LINK_DOWN not raised");
    else if (err_link_down_info.plane != 1'(p) || err_link_down_info.ctx != 32'(peer_g))
      fail("ERR_LINK_DOWN context wrong");
    wait_cycles(2);
    if (force_count[p] != 1) fail("plane not forced down");
    `WAIT_UNTIL(tunnel_valid[p], 40, "tunnel request")
    if (tunnel_from[p] != peer_g) fail("tunnel from wrong g");
    if (report_count != 1) fail("own report not sent before the tunnel");
    `WAIT_UNTIL(tunnel_done[p], 2 * TunnelTime, "tunnel done")
    wait_cycles(3);
    if (stream_hold != 0 || stream_plane[p] != 1'(q)) fail("stream not released on the survivor");
    entry_open <= 1'b0;
    // the plane retrains by itself and stream p comes home
    `WAIT_UNTIL(up_q[p], 200, "plane back")
    wait_cycles(DrainSettle + 10);
    expect_map(2'b10, 2'b00, "after restore");
    if (epoch != epoch_t'(e0 + 2)) fail("epoch not advanced twice");
  endtask

  // both planes down: first then second, revive `back` first
  task automatic scenario_both(input int first, input logic complete, input int back);
    int   second = 1 - first;
    int   other = 1 - back;
    seq_t peer_g;
    logic expect_tunnel;
    start($sformatf(
          "plane %0d then %0d down, handoff %s, plane %0d back first",
          first,
          second,
          complete ? "complete" : "open",
          back
          ));
    auto_tunnel[first] <= complete;
    peer_g = 8'($urandom);
    alive[first] <= 1'b0;
    wait_cycles(10);
    peer_report(first, peer_g);
    `WAIT_UNTIL(tunnel_valid[first], 40, "tunnel request")
    if (complete) begin
      `WAIT_UNTIL(tunnel_done[first], 2 * TunnelTime, "tunnel done")
      wait_cycles(3);
    end
    alive[second] <= 1'b0;
    wait_cycles(4);
    // section 5.8: a started tunnel waits for its carrier
    if (tunnel_valid != (complete ? 2'b00 : 2'b01 << first))
      fail("tunnel request not kept across the outage");
    if (stream_hold != 2'b11) fail("both streams not held in the outage");
    if (pdown_valid != '0) fail("report offered in the outage");
    auto_tunnel <= '1;
    report_count = 0;
    peer_last_good[back][other] <= 8'($urandom);
    peer_seq_valid <= '1;
    // a tunnel of the other plane is due only if its flits were not all sent
    expect_tunnel = !(complete && other == first);
    alive[back] <= 1'b1;
    `WAIT_UNTIL(up_q[back], TrainTime + 10, "first plane back")
    wait_cycles(3);
    if (stream_plane != {NumStreams{1'(back)}}) fail("streams not moved to the first plane back");
    if (!complete && back == second) begin
      // the interrupted tunnel goes on from where it stopped
      if (!tunnel_valid[first] || tunnel_from[first] != peer_g)
        fail("interrupted tunnel not continued");
      if (stream_hold != 2'b11) fail("streams released before the tunnel ended");
      `WAIT_UNTIL(tunnel_done[first], 2 * TunnelTime, "tunnel done")
      wait_cycles(3);
    end else if (expect_tunnel) begin
      if (!tunnel_valid[other]) fail("no tunnel of the other plane");
      else if (tunnel_from[other] != peer_last_good[back][other]) fail("tunnel from wrong g");
      if (stream_hold != 2'b11) fail("streams released before the replay");
      `WAIT_UNTIL(tunnel_done[other], 2 * TunnelTime, "tunnel done")
      wait_cycles(3);
    end else if (tunnel_valid != '0) begin
      fail("tunnel requested with nothing left to send");
    end
    if (stream_hold != 2'b00) fail("streams still held after the replay");
    if (report_count != 0) fail("report sent after the outage");
    alive[other] <= 1'b1;
    `WAIT_UNTIL(both_up_idle, TrainTime + 60, "both planes home")
  endtask

  // Both planes back in one cycle: each resumes its own flits and neither
  // tunnels. A stream whose handoff the outage abandoned, before its tunnel
  // started, goes back to the plane that holds its flits.
  task automatic scenario_both_at_once(input logic handoff);
    epoch_t e0;
    start($sformatf("both planes down, handoff %s, both back at once", handoff ? "open" : "none"));
    if (handoff) begin
      alive[0] <= 1'b0;
      `WAIT_UNTIL(report_count == 1, 40, "plane-down report")
      wait_cycles(5);
      if (tunnel_valid != 2'b00) fail("tunnel requested before the peer's report");
      alive[1] <= 1'b0;
    end else begin
      alive <= 2'b00;
    end
    wait_cycles(5);
    if (stream_hold != 2'b11) fail("both streams not held in the outage");
    if (stream_plane != (handoff ? 2'b11 : 2'b10)) fail("map before the return");
    e0 = epoch;
    auto_tunnel <= '1;
    peer_last_good[0][1] <= 8'd90;
    alive <= 2'b11;
    `WAIT_UNTIL(up_q == 2'b11, TrainTime + 10, "planes back")
    wait_cycles(3);
    if (tunnel_valid != 2'b00) fail("tunnel requested for a plane that is up");
    if (stream_plane != 2'b10) fail("streams not on the planes that hold their flits");
    if (epoch != epoch_t'(e0 + (handoff ? 1 : 0))) fail("epoch step at the return");
    if (stream_hold != 2'b00) fail("streams still held with both planes up");
    `WAIT_UNTIL(both_up_idle, TrainTime + 100, "both planes home")
  endtask

  // FT-6: plane p trains before its tunnel is requested, because the peer's
  // report has not arrived (held on the survivor). The handoff ends at the
  // training: no tunnel, stream p goes back to plane p at once and the
  // receiver opens. The peer's report, when it then arrives with the count
  // from before the training, is dropped (FT-1).
  task automatic scenario_train_first(input int p);
    int q = 1 - p;
    epoch_t e0;
    seq_t peer_g;
    outage_t old_count;
    logic [1:0] map_home;
    start($sformatf("plane %0d trains before its tunnel is requested", p));
    e0 = epoch;
    map_home = stream_plane;
    old_count = peer_outage[p];
    peer_g = 8'($urandom);
    alive[p] <= 1'b0;
    `WAIT_UNTIL(report_count == 1, 40, "own report")
    wait_cycles(3);
    if (stream_hold[p] !== 1'b1 || stream_plane[p] != 1'(q))
      fail("stream not held on the survivor");
    alive[p] <= 1'b1;
    `WAIT_UNTIL(up_q[p], TrainTime + 10, "plane trained")
    `WAIT_UNTIL(stream_hold == 2'b00, 6, "stream released at the training")
    if (stream_plane != map_home)
      fail($sformatf("map %b after the training, expected %b", stream_plane, map_home));
    if (epoch != epoch_t'(e0 + 2)) fail("epoch not advanced once each way");
    wait_cycles(2);
    if (rx_freeze[p]) fail("receiver still frozen after the training");
    if (tunnel_count[p] != 0) fail("tunnel requested after the training");
    // FT-1: the delayed report carries the old count and takes nothing down
    peer_report(p, peer_g, 1'b0, int'(old_count));
    wait_cycles(8);
    if (force_count[p] != 0) fail("stale report forced the trained plane down");
    if (err_link_down) fail("ERR_LINK_DOWN for a stale report");
    if (stream_hold != 2'b00 || stream_plane != map_home) fail("stale report moved a stream");
    if (tunnel_count[p] != 0) fail("stale report started a tunnel");
    if (report_count != 1) fail($sformatf("%0d reports sent, expected 1", report_count));
  endtask

  // plane p trains while its tunnel is requested and not done: the tunnel
  // runs to its end with the receiver open, the request stays until the
  // carrier is idle, and stream p then comes home by a restore
  task automatic scenario_train_in_tunnel(input int p);
    int q = 1 - p;
    start($sformatf("plane %0d trains during its tunnel", p));
    auto_tunnel[p] <= 1'b0;
    alive[p] <= 1'b0;
    wait_cycles(10);
    peer_report(p, 8'd21);
    `WAIT_UNTIL(tunnel_valid[p], 40, "tunnel request")
    alive[p] <= 1'b1;
    `WAIT_UNTIL(up_q[p], TrainTime + 10, "plane trained")
    wait_cycles(4);
    if (!tunnel_valid[p]) fail("tunnel request dropped at the training");
    if (rx_freeze[p]) fail("receiver frozen during the tunnel after the training");
    if (stream_hold[p] !== 1'b1) fail("stream released before the tunnel ended");
    // the link model counts the tunnel time from here
    tunnel_at[p] = cycle;
    auto_tunnel[p] <= 1'b1;
    idle_knob[q]   <= 1'b0;
    `WAIT_UNTIL(tunnel_done[p], 2 * TunnelTime, "tunnel done")
    wait_cycles(AckRtt + 10);
    if (!tunnel_valid[p]) fail("request dropped before the carrier was idle");
    if (stream_hold[p] !== 1'b1) fail("stream released before the carrier was idle");
    idle_knob[q] <= 1'b1;
    `WAIT_UNTIL(!tunnel_valid[p], AckRtt + 10, "request dropped once the carrier is idle")
    `WAIT_UNTIL(both_up_idle, TrainTime + 60, "both planes home")
    if (force_count[p] != 0) fail("plane forced down");
  endtask

  // The link of plane p reaches its own replay or undecodable limit, and the
  // peer's report for p is taken `offset` cycles from that cycle. A report
  // taken before link_down rises finds the plane in PL_UP and forces it down
  // with ERR_LINK_DOWN. One taken with link_down loses to the plane's own
  // drop, which has priority. Every offset ends in a full handoff and a
  // restore.
  task automatic scenario_limit_report(input int p, input int offset);
    int q = 1 - p;
    epoch_t e0;
    seq_t peer_g;
    logic [1:0] map_after;
    logic reported_up;
    start($sformatf("limit on plane %0d, peer report %0d cycles from it", p, offset));
    e0 = epoch;
    peer_g = 8'($urandom);
    map_after = stream_plane;
    map_after[p] = 1'(q);
    reported_up = offset <= 0;
    fork
      begin
        wait_cycles(offset < 0 ? -offset : 0);
        link_limit(p);
      end
      begin
        wait_cycles(offset > 0 ? offset : 0);
        peer_report(p, peer_g);
      end
    join
    wait_cycles(4);

    // stimulus and link model
    if (report_rx_at[p] - limit_at[p] != offset)
      fail($sformatf("report taken %0d cycles from the limit", report_rx_at[p] - limit_at[p]));
    if (link_down_at[p] != limit_at[p] + 1) fail("link_down not in the cycle after the limit");
    if (fall_at[p] < 0 || fall_at[p] > limit_at[p] + 2)
      fail("plane_up not low two cycles after the limit");

    // error and forced retrain only for a report that found the plane up
    if (err_count[q] != 0) fail("ERR_LINK_DOWN for the carrier");
    if (err_count[p] != int'(reported_up))
      fail($sformatf("ERR_LINK_DOWN %0d times, expected %0d", err_count[p], reported_up));
    else if (reported_up && err_ctx[p] != 32'(peer_g)) fail("ERR_LINK_DOWN context wrong");
    if (force_count[p] != int'(reported_up))
      fail($sformatf("plane forced down %0d times, expected %0d", force_count[p], reported_up));

    // handoff
    `WAIT_UNTIL(offer_count[p] == 1, 40, "own report")
    `WAIT_UNTIL(tunnel_valid[p], 40, "tunnel request")
    if (tunnel_valid[p] && tunnel_from[p] != peer_g)
      fail($sformatf("tunnel from %0d, peer reported %0d", tunnel_from[p], peer_g));
    expect_map(map_after, 2'b01 << p, "at the tunnel request");
    `WAIT_UNTIL(tunnel_done[p], 2 * TunnelTime, "tunnel done")
    wait_cycles(3);
    expect_map(map_after, 2'b00, "after tunnel_done");
    if (epoch != epoch_t'(e0 + 1'b1)) fail("epoch not advanced once at the plane-down");
    if (offer_count[p] != 1 || report_count != 1)
      fail($sformatf("report offered %0d times, taken %0d times", offer_count[p], report_count));
    if (tunnel_count[p] != 1) fail($sformatf("%0d tunnels, expected 1", tunnel_count[p]));

    // plane back, stream home
    `WAIT_UNTIL(both_up_idle, TrainTime + 60, "plane back and stream home")
    if (epoch != epoch_t'(e0 + 2)) fail("epoch not advanced once at the restore");
    if (link_down_count[p] != 1)
      fail($sformatf("%0d link_down pulses, expected 1", link_down_count[p]));
    if (offer_count[p] > 1) fail("report offered again after the restore");
    if (err_count[p] != int'(reported_up)) fail("ERR_LINK_DOWN raised during the handoff");
  endtask

  // The report follows the loss of a plane after the event cycle and two
  // PL_FREEZE cycles, whether the plane dropped through training, was forced
  // down by the peer's report or reached its link limit.
  localparam int unsigned OfferDelay = 3;

  task automatic scenario_drop_delay(input int p);
    longint own;
    longint forced;
    longint limit;

    start($sformatf("plane %0d drops through training", p));
    alive[p] <= 1'b0;
    `WAIT_UNTIL(first_offer_at[p] >= 0 && fall_at[p] >= 0, 40, "own report")
    own = first_offer_at[p] - fall_at[p];
    if (own != OfferDelay)
      fail($sformatf("report %0d cycles after plane_up fell, expected %0d", own, OfferDelay));

    start($sformatf("plane %0d forced down by the peer's report", p));
    peer_report(p, 8'($urandom));
    `WAIT_UNTIL(first_offer_at[p] >= 0 && fall_at[p] >= 0, 40, "own report")
    forced = first_offer_at[p] - fall_at[p];
    if (forced != OfferDelay)
      fail($sformatf("report %0d cycles after plane_up fell, expected %0d", forced, OfferDelay));
    if (forced != own)
      fail($sformatf("report %0d cycles after a forced drop, %0d after its own drop", forced, own));

    start($sformatf("plane %0d reaches its link limit", p));
    link_limit(p);
    `WAIT_UNTIL(first_offer_at[p] >= 0 && link_down_at[p] >= 0, 40, "own report")
    limit = first_offer_at[p] - link_down_at[p];
    if (limit != OfferDelay)
      fail($sformatf("report %0d cycles after link_down, expected %0d", limit, OfferDelay));
    if (link_down_at[p] != limit_at[p] + 1 || fall_at[p] != limit_at[p] + 2)
      fail("link model: link_down and the fall of plane_up not one and two cycles after the limit");
    wait_cycles(10);
    if (link_down_count[p] != 1)
      fail($sformatf("link model: %0d link_down pulses, expected 1", link_down_count[p]));
  endtask

  task automatic scenario_timeout(input int p);
    longint handoff;
    start($sformatf("recovery time-out, plane %0d", p), 24'd200);
    open_entry();
    alive[p] <= 1'b0;
    wait_cycles(10);
    peer_report(p, 8'd7);
    `WAIT_UNTIL(tunnel_done[p], 3 * TunnelTime + 20, "tunnel done")
    handoff = cycle;
    wait_cycles(190);
    if (tmo_pulses != 0) fail("time-out before RECOVERY_TIMEOUT");
    wait_cycles(20);
    if (tmo_pulses != 1) fail($sformatf("%0d time-out pulses, expected 1", tmo_pulses));
    // checked 200 cycles after tunnel_done, raised from a register one later
    else if (tmo_at - handoff != 201)
      fail($sformatf("time-out %0d cycles after the handoff, expected 201", tmo_at - handoff));
    if (!recovering) fail("recovering cleared by the time-out");
    wait_cycles(300);
    if (tmo_pulses != 1) fail("time-out repeated");
    entry_open <= 1'b0;
    wait_cycles(TrackerLag + 3);
    if (done_pulses != 1) fail("no recovery done after the time-out");
  endtask

  task automatic scenario_peer_lost();
    start("peer lost during an outage");
    alive <= 2'b00;
    wait_cycles(10);
    if (stream_hold != 2'b11) fail("streams not held");
    peer_lost <= 1'b1;
    wait_cycles(1);
    peer_lost <= 1'b0;
    state_kept <= 1'b0;
    peer_seq_valid <= '0;
    alive[1] <= 1'b1;
    `WAIT_UNTIL(up_q[1], TrainTime + 10, "plane back")
    wait_cycles(3);
    if (tunnel_valid != '0) fail("tunnel after peer lost");
    expect_map(2'b11, 2'b00, "link from empty");
    alive[0] <= 1'b1;
    `WAIT_UNTIL(both_up_idle, TrainTime + 60, "both planes home")
  endtask

  // the drain gives up when the survivor never idles, and tries again
  task automatic scenario_drain_backoff();
    start("restore without an idle survivor");
    kill_one(0, 20);
    idle_knob[1] <= 1'b0;
    alive[0] <= 1'b1;
    `WAIT_UNTIL(stream_hold[0], TrainTime + 20, "drain hold")
    wait_cycles(10);
    if (stream_hold != 2'b01) fail("first drain round holds more than stream 0");
    wait_cycles(DrainLimit);
    if (stream_hold != 2'b11) fail("second drain round does not hold both streams");
    wait_cycles(DrainLimit);
    if (stream_hold != 2'b00) fail("drain hold did not end at the limit");
    if (stream_plane[0] != 1'b1) fail("stream moved without an idle survivor");
    wait_cycles(DrainBackoff);
    if (!stream_hold[0]) fail("drain not tried again after the back-off");
    idle_knob[1] <= 1'b1;
    wait_cycles(AckRtt + DrainSettle + 4);
    expect_map(2'b10, 2'b00, "after restore");
  endtask

  // steady traffic on the survivor: the second round empties it
  task automatic scenario_restore_load(input int p);
    int q = 1 - p;
    longint t0;
    start($sformatf("restore of plane %0d under steady traffic", p));
    kill_one(p, 20);
    busy_knob[q] <= 1'b1;
    alive[p] <= 1'b1;
    `WAIT_UNTIL(stream_hold[p], TrainTime + 20, "drain hold")
    t0 = cycle;
    wait_cycles(DrainLimit - 10);
    if (stream_plane[p] != 1'(q)) fail("stream moved while the survivor was busy");
    `WAIT_UNTIL(stream_hold == 2'b11, 20, "both streams held")
    `WAIT_UNTIL(stream_plane == 2'b10, AckRtt + DrainSettle + 10, "stream home")
    wait_cycles(1);
    if (stream_hold != 2'b00) fail("streams not released after the move");
    busy_knob[q] <= 1'b0;
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    rst_n <= 1'b0;
    pdown_rx_valid <= '0;
    pdown_rx <= '0;
    limit_hit <= '0;
    for (int p = 0; p < NumPlanes; p++) begin
      scenario_kill(p);
      scenario_in_flight(p, 0);
      scenario_in_flight(p, 1);
      scenario_in_flight(p, -1);
      scenario_report_up(p);
      scenario_timeout(p);
      scenario_train_first(p);
      scenario_train_in_tunnel(p);
      for (int offset = -3; offset <= 3; offset++) scenario_limit_report(p, offset);
      scenario_drop_delay(p);
    end
    scenario_both(0, 1'b0, 1);
    scenario_both(0, 1'b0, 0);
    scenario_both(1, 1'b1, 0);
    scenario_both(1, 1'b1, 1);
    scenario_both(0, 1'b1, 0);
    scenario_both_at_once(1'b1);
    scenario_both_at_once(1'b0);
    scenario_peer_lost();
    scenario_drain_backoff();
    scenario_restore_load(0);
    scenario_restore_load(1);
    if (errors == 0) $display("PASS route");
    else $display("FAIL route: %0d errors", errors);
    $finish;
  end

  initial begin
    wait (cycle == Watchdog);
    $display("FAIL route: watchdog at cycle %0d in %s", cycle, scenario);
    $fatal(1, "watchdog");
  end

endmodule
