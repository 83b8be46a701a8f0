// =============================================================================
// tb_top_reset_cases.svh : die ports, APB and credits across a reset
// =============================================================================

  import "DPI-C" function int thc_top_off_int_enable();
  import "DPI-C" function int thc_top_int_plane_up_mask();

  // ===========================================================================
  // Settings
  // ===========================================================================

  // initial d2b credits of the bridge, Thurso-CCB interface specification,
  // section 3.2, in channel order req, snp, rsp, dat
  localparam int unsigned BridgeCredits [NumChannels] = '{16, 16, 32, 16};

  localparam int unsigned NoiseLength   = 200;
  localparam int unsigned CreditHold    = 4_000;
  localparam int unsigned NoiseTag      = 12'h005;

  // ===========================================================================
  // Common steps
  // ===========================================================================

  // Messages on every lane of every d2b channel and four credits a cycle on
  // every b2d channel, for as long as the die of socket s is in reset. None
  // names a transaction the bridge holds, so any of them taken would reach
  // the peer die unasked or be logged.
  function automatic void arm_reset_noise(int unsigned s);
    fab_dat_t item;
    item = '0;
    item.hdr.op   = FOP_RD_SHARED;
    item.hdr.tag  = NoiseTag;
    item.hdr.addr = homes[1-s].lines[7];
    ports[s].noise[ChReq] = item;
    item.hdr.op   = FOP_SNP_INV;
    item.hdr.addr = homes[s].lines[7];
    ports[s].noise[ChSnp] = item;
    item.hdr.op   = FOP_SNP_RSP;
    item.hdr.tag  = '0;
    ports[s].noise[ChRsp] = item;
    item.hdr.op   = FOP_WB_DATA;
    item.hdr.state = ST_M;
    item.hdr.addr = homes[1-s].lines[7];
    item.data     = {16{32'hA5C3_0F69}};
    ports[s].noise[ChDat] = item;
    ports[s].reset_noise = 1'b1;
  endfunction

  // At rest the die holds exactly the bridge's initial credits, so no
  // message was taken without its credit returned or counted twice.
  task automatic check_rest_credits(input string what);
    string reason;
    drain(reason);
    if (reason != "") problem($sformatf("%s: %s", what, reason));
    repeat (2 * Delay + 200) @(posedge clk);
    for (int s = 0; s < NumSockets; s++) begin
      $display("%s: die %0d holds d2b credits %0d %0d %0d %0d", what, s,
               ports[s].tx_credits[ChReq], ports[s].tx_credits[ChSnp],
               ports[s].tx_credits[ChRsp], ports[s].tx_credits[ChDat]);
      for (int c = 0; c < NumChannels; c++)
        if (ports[s].tx_credits[c] != BridgeCredits[c])
          problem($sformatf("%s: die %0d holds %0d credits of channel %0d at rest, expected %0d",
                            what, s, ports[s].tx_credits[c], c, BridgeCredits[c]));
    end
  endtask

  function automatic void reset_fall(input int unsigned s, input int unsigned length);
    rst_n[s] = 1'b0;
    $display("socket %0d reset at %0d for %0d edges", s, cycle, length);
    ref_model.reset_socket(s);
    ref_model.cleanup_allowed[1-s] = 1'b1;
    ref_model.cleanup_strict = 1'b1;
    homes[1-s].peer_reset();
  endfunction

  // Reset of socket s for length clock edges. An APB write of INT_ENABLE
  // is open in the reset, and a read request waits for the first request
  // credit. The write must complete in the first cycle out of reset (edge 3
  // or 4 after the rise, as release_with_access counts) and take effect.
  // With cut set, the reset falls in the middle of the write's access phase,
  // before any edge of that phase.
  task automatic reset_with_write(input int unsigned s, input int unsigned length, input bit cut,
                                  input int unsigned line, input logic [31:0] enable_value,
                                  output longint rise_at);
    int apb_at;
    int credit_at;
    int send_at;
    int edge_count;
    if (cut) begin
      @(posedge clk);
      psel[s]    <= 1'b1;
      penable[s] <= 1'b0;
      pwrite[s]  <= 1'b1;
      paddr[s]   <= ApbAddrW'(thc_top_off_int_enable());
      pwdata[s]  <= enable_value;
      pstrb[s]   <= 4'hF;
      @(posedge clk);
      penable[s] <= 1'b1;
      @(negedge clk);
      reset_fall(s, length);
      edge_count = 0;
    end else begin
      @(negedge clk);
      reset_fall(s, length);

      // setup phase at the first edge in reset, access phase from the second
      @(posedge clk);
      psel[s]    <= 1'b1;
      penable[s] <= 1'b0;
      pwrite[s]  <= 1'b1;
      paddr[s]   <= ApbAddrW'(thc_top_off_int_enable());
      pwdata[s]  <= enable_value;
      pstrb[s]   <= 4'hF;
      edge_count = 1;
      if (length >= 2) begin
        @(posedge clk);
        penable[s] <= 1'b1;
        edge_count++;
      end
    end
    while (edge_count < int'(length)) begin
      @(posedge clk);
      edge_count++;
      if (pready[s] !== 1'b0) problem($sformatf("socket %0d: pready %b in reset", s, pready[s]));
    end

    @(negedge clk);
    rst_n[s] = 1'b1;
    rise_at = cycle;
    ports[s].reset_noise = 1'b0;
    caches[s].issue(line, FOP_RD_SHARED);
    apb_at = -1;
    credit_at = -1;
    send_at = -1;
    for (int k = 1; k <= 2_000 && (apb_at < 0 || credit_at < 0 || send_at < 0); k++) begin
      @(posedge clk);
      if (k == 1 && length < 2 && !cut) penable[s] <= 1'b1;
      else if (apb_at < 0 && penable[s] && pready[s] === 1'b1) begin
        apb_at = k;
        if (pslverr[s] !== 1'b0) problem($sformatf("socket %0d: INT_ENABLE write answered an error", s));
        psel[s] <= 1'b0;
        penable[s] <= 1'b0;
      end
      if (credit_at < 0 && d2b_req_crd[s] != 0) credit_at = k;
      // the die drives its reset values up to edge 1
      if (send_at < 0 && k >= 2 && d2b_req_valid[s] != 0) send_at = k;
    end
    $display("socket %0d out of reset: INT_ENABLE write done at edge %0d, first request credit at edge %0d, request sent at edge %0d",
             s, apb_at, credit_at, send_at);
    if (apb_at < 0) problem($sformatf("socket %0d: APB write opened in reset never completed", s));
    else if (apb_at != 3 && apb_at != 4)
      problem($sformatf("socket %0d: APB write opened in reset completed at edge %0d after the rise, expected 3 or 4",
                        s, apb_at));
    if (credit_at >= 0 && credit_at < 3)
      problem($sformatf("socket %0d: request credit at edge %0d, still in reset", s, credit_at));
    if (send_at < 0) problem($sformatf("socket %0d: queued request never sent after reset", s));
    else if (send_at != credit_at + 1)
      problem($sformatf("socket %0d: request sent at edge %0d, first credit at %0d", s, send_at,
                        credit_at));
  endtask

  // Die s holds its req and snp credits for a while once its initial grant
  // is out. The bridge may then send no more than that grant, and the
  // fabric fails any message beyond it, so credits the die drove in reset
  // must not have been counted.
  task automatic hold_b2d_credits(input int unsigned s);
    longint start;
    longint taken [NumChannels];
    start = cycle;
    while ((!ports[s].started || ports[s].rx_owed[ChReq] != 0 || ports[s].rx_owed[ChSnp] != 0) &&
           cycle - start < 10_000)
      @(posedge clk);
    foreach (taken[c]) taken[c] = ports[s].taken_per_channel[c];
    ports[s].hold_pct[ChReq] = 100;
    ports[s].hold_pct[ChSnp] = 100;
    repeat (CreditHold) @(posedge clk);
    $display("die %0d held its req and snp credits for %0d cycles: the bridge sent %0d requests and %0d snoops, %0d and %0d credits left",
             s, CreditHold, ports[s].taken_per_channel[ChReq] - taken[ChReq],
             ports[s].taken_per_channel[ChSnp] - taken[ChSnp], ports[s].rx_given[ChReq],
             ports[s].rx_given[ChSnp]);
    if (ports[s].rx_given[ChReq] != 0)
      problem($sformatf("die %0d: the bridge did not use up the req credits during the hold, so the hold checked nothing",
                        s));
    ports[s].hold_pct[ChReq] = 0;
    ports[s].hold_pct[ChSnp] = 0;
  endtask

  // ===========================================================================
  // Reset of one socket with the die ports driven
  // ===========================================================================

  // Socket 1 is reset for length edges, idle or under random traffic, while
  // its die drives messages without credits and returns credits the bridge
  // never earned. Neither side may take any of them: the peer die gets only
  // what section 5.9 gives, socket 1 logs nothing, both dies hold exactly
  // the initial credits at rest, and the bridge sends no more than the die
  // granted after the reset. The INT_ENABLE write opened in reset takes
  // effect, so irq_o follows the PLANEn_UP bits of the relink. With cut set
  // the reset falls in the write's access phase.
  task automatic test_reset_ports(input bit mid_traffic, input int unsigned length, input bit cut);
    logic [31:0] status;
    logic [31:0] value;
    longint start;
    longint rise_at;
    longint relink;
    longint errs_before;
    int unsigned line;
    logic [31:0] enable_value;
    bit slverr;
    if (mid_traffic) profile_random();
    else profile_light();
    reset_all();
    wait_link(2'b11, LinkBound);
    apb_wait_check = 1'b1;
    watch = 1'b1;
    traffic(1'b1);
    repeat (mid_traffic ? 10_000 : 3_000) @(posedge clk);
    if (!mid_traffic) begin
      traffic(1'b0);
      check_rest_credits("before the reset");
    end
    clear_interrupts();

    errs_before = caches[0].errs;
    arm_reset_noise(1);
    enable_value = 32'(thc_top_int_plane_up_mask());
    line = 3;
    traffic(1'b0);
    watch = 1'b0;
    reset_with_write(1, length, cut, line, enable_value, rise_at);

    wait_link(2'b11, LinkBound * 4);
    relink = cycle;
    start = cycle;
    while ((caches[0].open_count != 0 || homes[0].open_count() != 0) && cycle - start < DrainLimit)
      @(posedge clk);
    if (homes[0].open_count() != 0)
      problem($sformatf("%0d home transactions on socket 0 still open after the peer reset", homes[0].open_count()));
    if (caches[0].open_count != 0)
      problem($sformatf("%0d requests from socket 0 still open after the peer reset", caches[0].open_count));
    $display("after the relink at %0d: socket 0 requests ended with ERR %0d, cleanup answers taken %0d",
             relink, caches[0].errs - errs_before, ref_model.cleanup_accepted);
    reg_read(0, thc_top_off_int_status(), value);
    if (!value[ERR_PEER_LOST]) problem("socket 0 logged no ERR_PEER_LOST for the reset peer");
    check_socket_errors(0, ResetErrors | 32'h1 << ERR_PEER_LOST, "relink after the peer reset");
    check_socket_errors(1, '0, "relink after its own reset");
    read_status(0, status);
    if ((status & 32'(thc_top_status_cleanup_mask())) != 0)
      problem("socket 0 still in peer-lost cleanup after the link came back");

    // the write made in reset holds, and irq_o follows it
    reg_read(1, thc_top_off_int_enable(), value);
    if (value != enable_value)
      problem($sformatf("socket 1: INT_ENABLE reads %h after the write made in reset, expected %h",
                        value, enable_value));
    reg_read(1, thc_top_off_int_status(), value);
    $display("socket 1 after the relink: INT_STATUS %h, irq_o %b", value, irq[1]);
    if ((value & enable_value) != enable_value)
      problem($sformatf("socket 1: INT_STATUS %h lacks the PLANEn_UP bits of the relink", value));
    else if (irq[1] !== 1'b1) problem("socket 1: irq_o low with PLANEn_UP set and enabled");
    reg_write(1, thc_top_off_int_enable(), '0);
    repeat (2) @(posedge clk);
    if (irq[1] !== 1'b0) problem("socket 1: irq_o still high with every enable cleared");

    // an address off the word grid is unmapped
    apb(1, 1'b0, thc_top_off_id() + 1, '0, value, slverr);
    if (!slverr || value != '0)
      problem($sformatf("socket 1: read at ID + 1 gave %h, error %b, expected zero with an error",
                        value, slverr));
    apb(1, 1'b1, thc_top_off_int_enable() + 2, 32'hFFFF_FFFF, value, slverr);
    if (!slverr) problem("socket 1: write at INT_ENABLE + 2 answered no error");
    reg_read(1, thc_top_off_int_enable(), value);
    if (value != '0) problem($sformatf("socket 1: INT_ENABLE %h after a write off the word grid", value));

    forget_reset_socket(1, relink);
    start = cycle;
    while (caches[1].busy[line] && cycle - start < 10_000) @(posedge clk);
    if (caches[1].busy[line]) problem("request queued at the release did not complete");
    clear_interrupts();
    watch = 1'b1;
    traffic(1'b1);
    hold_b2d_credits(1);
    repeat (3_000) @(posedge clk);
    traffic(1'b0);
    check_rest_credits("after the reset");
    close_failover('0);
  endtask

  // ===========================================================================
  // One plane disabled with nothing open
  // ===========================================================================

  // PLANE_EN of plane 0 cleared on socket 0 on an idle link. While it is
  // clear, socket 0 drives zero on every lane of the plane in every cycle,
  // ignores the training blocks that socket 1 sends on it (PEER_VALID and
  // TRAINING clear, plane down), and socket 1 keeps training. After the
  // enable the plane links, stream 0 comes home, the disabling side logs
  // nothing and the peer only the plane's loss.
  task automatic test_plane_disable_alone();
    logic [31:0] status;
    logic [31:0] plane_status;
    longint down_at;
    longint home_at;
    longint start;
    int unsigned driven;
    profile_light();
    reset_all();
    wait_link(2'b11, LinkBound);
    apb_wait_check = 1'b1;
    watch = 1'b1;
    traffic(1'b1);
    repeat (3_000) @(posedge clk);
    traffic(1'b0);
    wait_idle(DrainLimit, "before the disable");
    clear_interrupts();
    reg_write(0, thc_top_off_ctrl(), 32'h2);
    poll_down(0, 0, cycle + ResumeWait, down_at);
    $display("plane 0 disabled on socket 0, down in its STATUS at %0d", down_at);
    if (down_at < 0) problem("plane 0 not shown down after PLANE_EN was cleared");

    // every cycle of the disabled time, after the plane is shown down
    driven = 0;
    start = cycle;
    fork
      while (cycle - start < 3 * Settle) begin
        @(posedge clk);
        if (phy_tx[0][0] != '0) driven++;
      end
      repeat (2) begin
        repeat (Settle) @(posedge clk);
        reg_read(0, thc_top_off_plane_status(0), plane_status);
        $display("socket 0 with plane 0 disabled: P0_STATUS %h", plane_status);
        if (plane_status[2:0] != 3'b000)
          problem($sformatf("socket 0: P0_STATUS %h with plane 0 disabled, expected UP, TRAINING and PEER_VALID clear",
                            plane_status));
        reg_read(1, thc_top_off_plane_status(0), plane_status);
        $display("socket 1 facing the disabled plane: P0_STATUS %h", plane_status);
        if (plane_status[0] || !plane_status[1])
          problem($sformatf("socket 1: P0_STATUS %h facing a disabled plane, expected down and training",
                            plane_status));
        read_status(1, status);
        if (status[1:0] != 2'b10)
          problem($sformatf("socket 1: STATUS %h, expected plane 1 up alone", status));
      end
    join
    if (driven != 0) problem($sformatf("socket 0 drove plane 0 in %0d cycles while it was disabled", driven));

    reg_write(0, thc_top_off_ctrl(), 32'h3);
    wait_link(2'b11, LinkBound);
    wait_map_home(4 * ResumeWait, home_at);
    if (home_at < 0) problem("stream 0 not back on plane 0 after the enable");
    check_socket_errors(0, '0, "plane disabled here");
    check_socket_errors(1, 32'h1 << ERR_LINK_DOWN | ResetErrors, "peer of the disabling side");
    clear_interrupts();
    traffic(1'b1);
    repeat (5_000) @(posedge clk);
    traffic(1'b0);
    check_rest_credits("after the plane came back");
    close_failover('0);
  endtask
