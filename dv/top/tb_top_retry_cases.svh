// =============================================================================
// tb_top_retry_cases.svh : snoop retries crossing data answers
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned RetrySnoopTimeout = 67;
  localparam longint      RetryWindow       = 8_000;
  localparam longint      RetrySettle       = 4_000;

  // retained lines of one stream at the peer (Inbound tracker and snoop
  // retry, section 1, sizes per half)
`ifdef THC_REDUCED
  localparam int unsigned RetryLines        = 4;
`else
  localparam int unsigned RetryLines        = 32;
`endif

  // ===========================================================================
  // Retries of data answers at a short timeout
  // ===========================================================================

  // Socket 1 keeps taking home 0's lines and storing to them while home 0
  // snoops them, and nothing else loads the link. At a short SNP_TIMEOUT (67, the full build's
  // minimum, unless +snoop_timeout gives another) a retry often leaves after
  // socket 1 has sent its SNP_DATA, so that answer is dropped as stale and
  // its retained line waits for the retry to be answered again. Once the
  // load stops every snoop must still be answered.
  task automatic test_retry_snoop_hold();
    longint start;
    longint settle;
    logic [31:0] retries;
    logic [31:0] value;
    reset_full_traffic();
    void'($value$plusargs("stall_limit=%d", stall_limit));
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].issue_pct = 0;
      caches[s].max_open = BehindOpen;
      caches[s].queue_cap = BehindOpen;
      homes[s].snoop_pct = 0;
      homes[s].grant_e_pct = 0;
      for (int c = 0; c < NumChannels; c++) ports[s].hold_pct[c] = 0;
      caches[s].ack_hold_min = DirtyAnswerMin;
      caches[s].ack_hold_max = DirtyAnswerMax;
    end
    g_socket[0].u_fabric.snoop_answer_min = DirtyAnswerMin;
    g_socket[0].u_fabric.snoop_answer_max = DirtyAnswerMax;
    g_socket[1].u_fabric.snoop_answer_min = DirtyAnswerMin;
    g_socket[1].u_fabric.snoop_answer_max = DirtyAnswerMax;
    behind_make_lines();
    answer_clear();
    if (!$value$plusargs("snoop_timeout=%d", answer_limit)) answer_limit = RetrySnoopTimeout;
    write_both(thc_top_off_snp_timeout(), 32'(answer_limit));
    set_planes(2'b01);
    wait_link(2'b01, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    answer_watch = 1'b1;

    // socket 1 takes home 0's lines and stores to them
    behind_on = 1'b1;
    start = cycle;
    while (behind_held() < BehindHeld && cycle - start < BehindFillBound) repeat (100) @(posedge clk);
    $display("socket 1 holds %0d of home 0's lines exclusive or dirty after %0d cycles", behind_held(),
             cycle - start);
    if (behind_held() < BehindHeld) problem($sformatf("socket 1 holds fewer than %0d lines", BehindHeld));

    // snoops from home 0 only
    behind_snooping = 1'b1;
    $display("home 0 snoops at %0d%% a cycle, SNP_TIMEOUT %0d", BehindSnoopPct, answer_limit);
    repeat (RetryWindow) @(posedge clk);
    $display("socket 1: RD_UNIQUE %0d, upgrades %0d, snoops answered %0d with data %0d",
             caches[1].done[1], caches[1].done[2], caches[1].snoops, caches[1].snoop_data);
    behind_on = 1'b0;
    behind_snooping = 1'b0;

    // retries seen, so the case covers the crossing
    retries = 0;
    for (int p = 0; p < NumPlanes; p++) begin
      reg_read(0, thc_top_off_counter(p, CntSnpRetries), value);
      retries += value;
    end
    $display("socket 0 snoop retries %0d", retries);
    if (retries == 0) problem("socket 0 sent no snoop retry");

    // A snoop sends at most 15 retries, each within T + SnpIds/4 + 1 cycles
    // of the send before it while no pass of the sweep is lost, and the
    // answer to its last send arrives within one round trip. A SNP_DATA
    // answer holds one of the peer's retained lines for that whole life. Once
    // the load stops a stream holds at most SnpIds/2 open snoops, so they
    // pass the peer's lines in SnpIds/2 divided by RetryLines rounds.
    traffic(1'b0);
    settle = RetrySettle + longint'((SnpIds / 2 + RetryLines - 1) / RetryLines) *
             (16 * (longint'(answer_limit) + SnpIds / 4 + 1) + 2 * (Delay + LatencyBudget) +
              DirtyAnswerMax);
    start = cycle;
    while (open_total() != 0 && cycle - start < settle) @(posedge clk);
    if (open_total() != 0) begin
      report_state();
      problem($sformatf("%0d transactions open %0d cycles after the snoops stopped, home 0 with %0d snoops open",
                        open_total(), settle, homes[0].open_snoops));
    end
    answer_close(32'h1 << ERR_SNP_TIMEOUT | 32'h1 << ERR_STALE_EPOCH, "");
  endtask
