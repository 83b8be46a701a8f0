// =============================================================================
// tb_top_cover_cases.svh : directed cases for cover points and SR-8
// =============================================================================

  import "DPI-C" function int thc_top_off_lane_en(int plane);
  import "DPI-C" function int thc_top_off_det_window();
  import "DPI-C" function int thc_top_off_det_threshold();
  import "DPI-C" function int thc_top_off_check_len();
  import "DPI-C" function int thc_top_off_lock_fail(int plane);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned CvClasses    = 5;
  localparam int unsigned CvReq        = 0;
  localparam int unsigned CvSnp        = 1;
  localparam int unsigned CvRsp        = 2;
  localparam int unsigned CvRdat       = 3;
  localparam int unsigned CvWdat       = 4;
  localparam string       CvName[CvClasses] = '{"REQ", "SNP", "RSP", "response data",
                                                  "writeback data"};
`ifdef THC_REDUCED
  localparam int unsigned CvSnpCredits = 8;
`else
  localparam int unsigned CvSnpCredits = 64;
`endif
  localparam int          CvInitial[CvClasses] = '{256, CvSnpCredits, 256, 256, 128};

  localparam int unsigned LanesAll     = 32'h3FFFF;
  localparam longint      TrainWait    = 4_000;
  localparam longint      ExhaustBound = 3_000;
  localparam longint      LaneBound    = 20_000;
  localparam int unsigned LaneFaultPpm = 20_000;
  localparam int unsigned RetryTimeout = 300;
  localparam int unsigned ShortHold    = 250;
  localparam int unsigned LongHold     = 560;
  localparam int unsigned ReadSamples  = 64;
  localparam int          OffsetSpan   = 12;

  localparam logic [31:0] PlaneLossErrors = 32'h1 << ERR_LINK_DOWN | 32'h1 << ERR_UNDECODABLE |
                                            32'h1 << ERR_REPLAY_LIMIT | 32'h1 << ERR_TRAIN;

  // ===========================================================================
  // Flit probe: first sends, link credits and message counts
  // ===========================================================================

  // Decodes with the straight lane map, so only the runs that keep every map
  // straight arm it. It is armed before the first link-up. A sender holds no
  // link credits until the receiver's credit returns in the first flits after
  // a link from empty grant the initial values, so the counts start at zero.
  bit     cv_armed;
  bit     cv_known  [NumSockets][NumPlanes];
  seq_t   cv_high   [NumSockets][NumPlanes];
  int     cv_used   [NumSockets][NumStreams][CvClasses];
  int     cv_peak   [NumSockets][NumStreams][CvClasses];
  longint cv_full_at[NumSockets][NumStreams][CvClasses];
  longint cv_over   [NumSockets][NumStreams][CvClasses];
  longint cv_sent   [NumSockets][NumPlanes][32];
  longint cv_flits  [NumSockets][NumPlanes];

  // link snoop sends of watched lines, per line
  bit     cv_watch   [line_addr_t];
  longint cv_snp_at  [line_addr_t][$];
  int     cv_snp_ep  [line_addr_t][$];
  int     cv_snp_pl  [line_addr_t][$];

  initial cv_armed = 1'b0;

  function automatic int cv_class(msg_type_e mtype);
    case (mtype)
      MSG_RD_SHARED, MSG_RD_UNIQUE, MSG_UPGRADE:                 return CvReq;
      MSG_SNP_SHARED, MSG_SNP_INV:                               return CvSnp;
      MSG_COMP, MSG_COMP_ACK, MSG_SNP_RSP, MSG_SNP_ACK, MSG_ERR_RSP: return CvRsp;
      MSG_COMP_DATA, MSG_SNP_DATA:                               return CvRdat;
      MSG_WB_DATA:                                               return CvWdat;
      default:                                                   return -1;
    endcase
  endfunction

  function automatic void cv_reset();
    for (int s = 0; s < NumSockets; s++) begin
      for (int p = 0; p < NumPlanes; p++) begin
        cv_known[s][p] = 1'b0;
        cv_flits[s][p] = 0;
        for (int t = 0; t < 32; t++) cv_sent[s][p][t] = 0;
      end
      for (int st = 0; st < NumStreams; st++) begin
        for (int c = 0; c < CvClasses; c++) begin
          cv_used[s][st][c] = 0;
          cv_peak[s][st][c] = 0;
          cv_full_at[s][st][c] = -1;
          cv_over[s][st][c] = 0;
        end
      end
    end
    cv_watch.delete();
    cv_snp_at.delete();
    cv_snp_ep.delete();
    cv_snp_pl.delete();
  endfunction

  function automatic bit cv_first(int unsigned s, int unsigned p, seq_t seq);
    if (cv_known[s][p] && seq != seq_t'(cv_high[s][p] + 1)) return 1'b0;
    cv_known[s][p] = 1'b1;
    cv_high[s][p]  = seq;
    return 1'b1;
  endfunction

  // cv_used counts the credits a sender holds: returns add, first sends take
  function automatic void cv_take(int unsigned s, int unsigned st, int unsigned c, int delta);
    cv_used[s][st][c] += delta;
    if (cv_used[s][st][c] > cv_peak[s][st][c]) cv_peak[s][st][c] = cv_used[s][st][c];
    if (cv_used[s][st][c] == 0 && delta < 0 && cv_full_at[s][st][c] < 0) cv_full_at[s][st][c] = cycle;
    if (cv_used[s][st][c] < 0 || cv_used[s][st][c] > CvInitial[c]) cv_over[s][st][c]++;
  endfunction

  always @(posedge clk) begin
    if (cv_armed) begin
      for (int s = 0; s < NumSockets; s++) begin
        for (int p = 0; p < NumPlanes; p++) begin
          payload_t payload;
          if (phy_tx[s][p] == '0 || is_training(phy_tx[s][p])) continue;
          payload = flit_payload(phy_tx[s][p]);
          if (!payload.ctrl.seqd || !cv_first(s, p, payload.ctrl.seq)) continue;
          cv_flits[s][p]++;
          for (int slot = 0; slot < NumHdrSlots; slot++) begin
            hdr_t header;
            int   c;
            header = payload.slots.hdr[slot];
            if (header.mtype == MSG_NONE) continue;
            cv_sent[s][p][int'(header.mtype)]++;

            // credits that socket s returns belong to its peer's counters
            if (header.mtype == MSG_CREDIT) begin
              cv_take(1 - s, header.stream, CvReq, int'(header.body.credit.req));
              cv_take(1 - s, header.stream, CvSnp, int'(header.body.credit.snp));
              cv_take(1 - s, header.stream, CvRsp, int'(header.body.credit.rsp));
              cv_take(1 - s, header.stream, CvRdat, int'(header.body.credit.rdat));
              cv_take(1 - s, header.stream, CvWdat, int'(header.body.credit.wdat));
              continue;
            end
            c = cv_class(header.mtype);
            if (c >= 0) cv_take(s, header.stream, c, -1);
            if (header.mtype inside {MSG_SNP_SHARED, MSG_SNP_INV} &&
                cv_watch.exists(header.body.txn.addr)) begin
              cv_snp_at[header.body.txn.addr].push_back(cycle);
              cv_snp_ep[header.body.txn.addr].push_back(int'(header.body.txn.epoch));
              cv_snp_pl[header.body.txn.addr].push_back(p);
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Common steps
  // ===========================================================================

  task automatic counter_read(input int unsigned s, input int unsigned p, input int unsigned index,
                              output logic [31:0] value);
    reg_read(s, thc_top_off_counter(p, index), value);
  endtask

  // an idle line of the given stream in cache c, or -1
  function automatic int cv_pick(int unsigned c, int unsigned st, int unsigned from);
    for (int k = 0; k < caches[c].lines.size(); k++) begin
      int unsigned n;
      n = (from + k) % caches[c].lines.size();
      if (stream_of(caches[c].lines[n]) != st || caches[c].busy[n]) continue;
      if (homes[1-c].busy[homes[1-c].index_of[caches[c].lines[n]]] != HOME_IDLE) continue;
      return n;
    end
    return -1;
  endfunction

  // cache c reads lines of one stream, up to count of them, two a cycle
  task automatic cv_fill(input int unsigned c, input int unsigned st, input int unsigned count,
                         input fab_op_e op, output int unsigned picked[$]);
    int unsigned from;
    int n;
    from = $urandom_range(caches[c].lines.size() - 1);
    picked.delete();
    n = 0;
    while (picked.size() < count && n >= 0) begin
      for (int l = 0; l < 2 && picked.size() < count && n >= 0; l++) begin
        n = cv_pick(c, st, from);
        if (n < 0) break;
        from = n + 1;
        if (caches[c].state[n] == ST_I) begin
          caches[c].issue(n, op);
          picked.push_back(n);
        end
      end
      @(posedge clk);
    end
    if (picked.size() < count) problem($sformatf("cache %0d: only %0d idle lines of stream %0d",
                                                 c, picked.size(), st));
  endtask

  task automatic wait_lines(input int unsigned c, input int unsigned picked[$], input longint bound,
                            input string what);
    longint start;
    bit open;
    start = cycle;
    do begin
      @(posedge clk);
      open = 1'b0;
      foreach (picked[k]) if (caches[c].busy[picked[k]]) open = 1'b1;
    end while (open && cycle - start < bound);
    if (open) problem($sformatf("%s: requests of cache %0d still open after %0d cycles", what, c,
                                bound));
  endtask

  // the homes of the lines have their COMP_ACK, so the lines may be snooped
  task automatic wait_home_idle(input int unsigned c, input int unsigned picked[$]);
    longint start;
    bit open;
    start = cycle;
    do begin
      @(posedge clk);
      open = 1'b0;
      foreach (picked[k])
        if (homes[1-c].busy[homes[1-c].index_of[caches[c].lines[picked[k]]]] != HOME_IDLE) open = 1'b1;
    end while (open && cycle - start < DrainLimit);
  endtask

  task automatic wait_planes_down(input int unsigned plane, input string what);
    longint at0;
    longint at1;
    poll_down(0, plane, cycle + ResumeWait, at0);
    poll_down(1, plane, cycle + ResumeWait, at1);
    if (at0 < 0 || at1 < 0) problem($sformatf("%s: plane %0d not shown down on both sockets", what,
                                              plane));
  endtask

  task automatic read_map(input int unsigned s, input int unsigned p, output lane_map_t rx,
                          output lane_map_t tx);
    logic [31:0] value;
    reg_read(s, thc_top_off_lane_map(p), value);
    rx = lane_map_t'(value[11:0]);
    tx = lane_map_t'(value[27:16]);
  endtask

  function automatic string map_text(lane_map_t map);
    return $sformatf("spare %0d col %0d half %0d bad %0d", map.spare_used, map.spare_col, map.half,
                     map.half_bad);
  endfunction

  // first error logged by socket s since the last clear, code and context
  task automatic first_error(input int unsigned s, output int unsigned code,
                             output logic [31:0] context_value);
    logic [31:0] value;
    reg_read(s, thc_top_off_err_log(), value);
    reg_read(s, thc_top_off_err_ctx(), context_value);
    code = value[0] ? int'(value[12:8]) : 0;
  endtask

  // ===========================================================================
  // Link credit exhaustion, one class on each stream in turn
  // ===========================================================================

  // Socket 0 sends; the die of socket 1 holds what the class needs, so that
  // socket 1's receive queue of the class fills and socket 0's credits of the
  // class and stream run out. The bench counts the credits from the flits at
  // the PHY: every first send takes one, every credit return gives back what
  // it names. The held die channel or home lines are then released, and
  // every transaction completes once with the model's values.
  task automatic cv_exhaust_stream(input int unsigned cls, input int unsigned st);
    int unsigned picked[$];
    int unsigned extra[$];
    longint start;
    longint full_at;
    $display("credit class %s, stream %0d: start at %0d with %0d of %0d credits", CvName[cls], st,
             cycle, cv_used[0][st][cls], CvInitial[cls]);
    if (cv_used[0][st][cls] != CvInitial[cls])
      problem($sformatf("socket 0 holds %0d %s credits of stream %0d before the hold, %0d granted",
                        cv_used[0][st][cls], CvName[cls], st, CvInitial[cls]));
    cv_full_at[0][st][cls] = -1;
    cv_over[0][st][cls] = 0;
    case (cls)
      CvReq: begin
        ports[1].hold_pct[ChReq] = 100;
        cv_fill(0, st, CvInitial[CvReq] + InReqEntries + 64, FOP_RD_SHARED, picked);
      end
      CvSnp: begin
        // cache 1 first takes shared copies that home 0 can snoop
        cv_fill(1, st, 2 * SnpStreamIds, FOP_RD_SHARED, picked);
        wait_lines(1, picked, DrainLimit, "snoop setup");
        wait_home_idle(1, picked);
        ports[1].hold_pct[ChSnp] = 100;
        begin
          longint snoops_before;
          snoops_before = homes[0].snoops_sent;
          foreach (picked[k]) begin
            int unsigned h;
            h = homes[0].index_of[caches[1].lines[picked[k]]];
            if (homes[0].busy[h] != HOME_IDLE || homes[0].dir[h] == DIR_I) continue;
            homes[0].local_write[h] = 1'b0;
            homes[0].local_ops++;
            homes[0].send_snoop(h, 1'b0);
            if (k % 2 == 1) @(posedge clk);
          end
          $display("credit class SNP, stream %0d: home 0 sent %0d snoops from %0d lines at %0d", st,
                   homes[0].snoops_sent - snoops_before, picked.size(), cycle);
        end
      end
      CvRsp: begin
        // Socket 1's acknowledgement table (256 entries a stream) bounds the
        // COMP_ACK that can wait there, so snoop answers from cache 0 join
        // them: shared copies first, then snoops of them from home 1 and
        // more reads, each COMP_ACK and SNP_RSP waiting at die 1.
        homes[1].grant_e_pct = 0;
        cv_fill(0, st, SnpStreamIds, FOP_RD_SHARED, extra);
        wait_lines(0, extra, DrainLimit, "response setup");
        wait_home_idle(0, extra);
        ports[1].hold_pct[ChRsp] = 100;
        foreach (extra[k]) begin
          int unsigned h;
          h = homes[1].index_of[caches[0].lines[extra[k]]];
          if (homes[1].busy[h] != HOME_IDLE || homes[1].dir[h] != DIR_S) continue;
          homes[1].local_write[h] = 1'b0;
          homes[1].local_ops++;
          homes[1].send_snoop(h, 1'b0);
          if (k % 2 == 1) @(posedge clk);
        end
        cv_fill(0, st, CvInitial[CvRsp] + 96, FOP_RD_SHARED, picked);
      end
      CvRdat: begin
        // Reads of one stream fill at most 256 out_trk entries at socket 1,
        // so snoop data from dirty lines of cache 0 joins the COMP_DATA.
        cv_fill(0, st, SnpStreamIds, FOP_RD_UNIQUE, extra);
        wait_lines(0, extra, DrainLimit, "response data setup");
        wait_home_idle(0, extra);
        foreach (extra[k]) caches[0].store(extra[k]);
        ports[1].hold_pct[ChDat] = 100;
        foreach (extra[k]) begin
          int unsigned h;
          h = homes[1].index_of[caches[0].lines[extra[k]]];
          if (homes[1].busy[h] != HOME_IDLE) continue;
          homes[1].local_write[h] = 1'b1;
          homes[1].local_ops++;
          homes[1].send_snoop(h, 1'b1);
          if (k % 2 == 1) @(posedge clk);
        end
        cv_fill(1, st, CvInitial[CvRdat], FOP_RD_SHARED, picked);
      end
      default: begin
        // dirty lines of socket 0, written back to a home that holds each WB
        cv_fill(0, st, CvInitial[CvWdat] + WrBufLines + 48, FOP_RD_UNIQUE, picked);
        wait_lines(0, picked, DrainLimit, "writeback setup");
        foreach (picked[k]) begin
          caches[0].store(picked[k]);
          homes[1].hold_line[caches[0].lines[picked[k]]] = 1'b1;
        end
        foreach (picked[k]) begin
          caches[0].issue(picked[k], FOP_WB);
          if (k % 2 == 1) @(posedge clk);
        end
      end
    endcase

    start = cycle;
    while (cv_full_at[0][st][cls] < 0 && cycle - start < ExhaustBound) @(posedge clk);
    full_at = cv_full_at[0][st][cls];
    repeat (500) @(posedge clk);
    ports[0].report();
    ports[1].report();
    $display("credit class %s, stream %0d: %0d of %0d credits held, last one used at %0d, %0d counts out of range",
             CvName[cls], st, cv_used[0][st][cls], CvInitial[cls], full_at, cv_over[0][st][cls]);
    $display("credit class %s, stream %0d: socket 0 first sends on plane %0d: %0d flits, %0d RD_SHARED %0d SNP_SHARED %0d COMP_ACK %0d COMP_DATA %0d WB_DATA %0d CREDIT",
             CvName[cls], st, st, cv_flits[0][st], cv_sent[0][st][MSG_RD_SHARED],
             cv_sent[0][st][MSG_SNP_SHARED], cv_sent[0][st][MSG_COMP_ACK],
             cv_sent[0][st][MSG_COMP_DATA], cv_sent[0][st][MSG_WB_DATA], cv_sent[0][st][MSG_CREDIT]);
    if (full_at < 0)
      problem($sformatf("socket 0 %s credits of stream %0d not used up: %0d held", CvName[cls], st,
                        cv_used[0][st][cls]));
    if (cv_over[0][st][cls] != 0)
      problem($sformatf("socket 0 %s credits of stream %0d out of range %0d times (a send without a credit or a return above %0d)",
                        CvName[cls], st, cv_over[0][st][cls], CvInitial[cls]));

    // release, then every transaction ends
    foreach (ports[1].hold_pct[ch]) ports[1].hold_pct[ch] = 0;
    homes[1].release_held();
    wait_idle(DrainLimit, $sformatf("after the %s hold of stream %0d", CvName[cls], st));
    $display("credit class %s, stream %0d: drained at %0d, %0d credits held", CvName[cls], st,
             cycle, cv_used[0][st][cls]);
  endtask

  task automatic test_credit_exhaust(input int unsigned cls);
    profile_light();
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].issue_pct = 0;
      homes[s].snoop_pct = 0;
      foreach (ports[s].rx_initial[ch]) ports[s].rx_initial[ch] = 8;
    end
    cv_reset();
    cv_armed = 1'b1;
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
`ifdef THC_REDUCED
    // The smaller trackers cannot fill 256 or 128 credits of a stream: 64
    // out_trk entries and 16 snoop IDs a stream. Run on the reduced build,
    // credit_rsp had sent 80 reads and had 16 RSP credits in use when the
    // hold ended.
    if (cls != CvSnp) begin
      $display("credit class %s cannot be used up on the reduced build (64 out_trk entries), not run",
               CvName[cls]);
      finish_test($sformatf("class %s is out of reach on the reduced build", CvName[cls]));
    end
`endif
    for (int st = 0; st < NumStreams; st++) cv_exhaust_stream(cls, st);
    cv_armed = 1'b0;
    close_failover('0);
  endtask

  // ===========================================================================
  // Error responses
  // ===========================================================================

  // Each home refuses reads of four lines of each stream with rsp ERR. The
  // requesting cache gets ERR (tag t), the link carries ERR_RSP on the
  // stream's plane, nothing is logged, and the same lines read again
  // complete normally.
  task automatic test_err_rsp();
    int unsigned picked [NumSockets][$];
    int unsigned refused [NumSockets];
    longint errs_before [NumSockets];
    longint start;
    bit open;
    profile_light();
    cv_reset();
    cv_armed = 1'b1;
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    clear_interrupts();

    for (int c = 0; c < NumSockets; c++) begin
      errs_before[c] = caches[c].errs;
      refused[1-c] = 0;
      for (int st = 0; st < NumStreams; st++) begin
        int unsigned taken;
        taken = 0;
        while (taken < 4) begin
          int n;
          n = cv_pick(c, st, $urandom_range(caches[c].lines.size() - 1));
          if (n < 0 || caches[c].state[n] != ST_I) continue;
          homes[1-c].hold_line[caches[c].lines[n]] = 1'b1;
          caches[c].issue(n, taken % 2 ? FOP_RD_UNIQUE : FOP_RD_SHARED);
          picked[c].push_back(n);
          taken++;
          @(posedge clk);
        end
      end
    end

    // the homes answer every held request with ERR
    start = cycle;
    do begin
      @(posedge clk);
      for (int h = 0; h < NumSockets; h++) begin
        while (homes[h].held_requests.size() > 0) begin
          fab_dat_t item;
          fab_dat_t answer;
          item = homes[h].held_requests.pop_front();
          answer = make_msg(FOP_ERR, item.hdr.addr, item.hdr.tag, '0, ST_I, '0);
          homes[h].reply(answer, ST_I, '0, 1'b0);
          refused[h]++;
        end
      end
      open = 1'b0;
      for (int c = 0; c < NumSockets; c++) foreach (picked[c, k]) if (caches[c].busy[picked[c][k]]) open = 1'b1;
    end while (open && cycle - start < 5_000);
    for (int h = 0; h < NumSockets; h++) homes[h].hold_line.delete();

    for (int c = 0; c < NumSockets; c++) begin
      $display("cache %0d: %0d requests refused by home %0d, %0d ERR answers taken", c,
               refused[1-c], 1 - c, caches[c].errs - errs_before[c]);
      if (open) problem("refused requests still open");
      if (refused[1-c] != 8) problem($sformatf("home %0d saw %0d of the 8 requests", 1 - c, refused[1-c]));
      if (caches[c].errs - errs_before[c] != 8)
        problem($sformatf("cache %0d took %0d ERR answers, 8 sent", c, caches[c].errs - errs_before[c]));
      for (int p = 0; p < NumPlanes; p++) begin
        $display("socket %0d plane %0d: %0d ERR_RSP sent", 1 - c, p, cv_sent[1-c][p][MSG_ERR_RSP]);
        if (cv_sent[1-c][p][MSG_ERR_RSP] != 4)
          problem($sformatf("socket %0d sent %0d ERR_RSP on plane %0d, 4 expected", 1 - c,
                            cv_sent[1-c][p][MSG_ERR_RSP], p));
      end
    end
    check_socket_errors(0, '0, "after the refused requests");
    check_socket_errors(1, '0, "after the refused requests");

    // the same lines again, answered normally this time
    for (int c = 0; c < NumSockets; c++) begin
      errs_before[c] = caches[c].errs;
      foreach (picked[c, k]) if (!caches[c].busy[picked[c][k]]) caches[c].issue(picked[c][k], FOP_RD_SHARED);
    end
    for (int c = 0; c < NumSockets; c++) wait_lines(c, picked[c], DrainLimit, "reads after the refusal");
    for (int c = 0; c < NumSockets; c++)
      if (caches[c].errs != errs_before[c]) problem($sformatf("cache %0d: a later read was refused", c));
    cv_armed = 1'b0;
    traffic(1'b1);
    repeat (2_000) @(posedge clk);
    close_failover('0);
  endtask

  // ===========================================================================
  // Replay limit
  // ===========================================================================

  // Flits from socket 0 on plane 0 fail their CRC but pass the code, so
  // socket 1 answers with NAKs and no undecodable run builds up. Socket 0
  // must take plane 0 down after REPLAY_LIMIT replays, log
  // ERR_REPLAY_LIMIT first, fail over, retrain once the fault is gone and
  // bring stream 0 home, with every transaction once.
  task automatic test_replay_limit();
    logic [31:0] count_before;
    logic [31:0] count_after;
    logic [31:0] context_value;
    int unsigned code;
    longint spoiled;
    longint down_at;
    longint home_at;
    localparam int unsigned Limit = 4;
    profile_light();
    reset_all();
    wait_link(2'b11, LinkBound);
    reg_write(0, thc_top_off_ack_timeout(), 384);
    reg_write(0, thc_top_off_replay_limit(), Limit);
    watch = 1'b1;
    stall_limit = FailoverStall;
    traffic(1'b1);
    repeat (2_000) @(posedge clk);
    clear_interrupts();
    counter_read(0, 0, CntReplays, count_before);

    spoiled = cycle;
    u_bp_p0_ab.set_crc_spoil(1'b1);
    poll_down(0, 0, cycle + ResumeWait, down_at);
    counter_read(0, 0, CntReplays, count_after);
    u_bp_p0_ab.set_crc_spoil(1'b0);
    first_error(0, code, context_value);
    $display("plane 0 spoiled from socket 0 at %0d, down in its STATUS at %0d after %0d replays, first error %0d context %h",
             spoiled, down_at, count_after - count_before, code, context_value);
    if (down_at < 0) problem("plane 0 did not go down under failing CRCs");
    if (count_after - count_before != Limit)
      problem($sformatf("%0d replays before the plane went down, REPLAY_LIMIT %0d", count_after - count_before, Limit));
    if (code != ERR_REPLAY_LIMIT)
      problem($sformatf("socket 0 logged error %0d first, ERR_REPLAY_LIMIT expected", code));
    if (context_value[31:8] != 0) problem($sformatf("ERR_CTX %h has bits above the sequence number",
                                                    context_value));

    wait_link(2'b11, LinkBound);
    wait_map_home(4 * ResumeWait, home_at);
    if (home_at < 0) problem("stream 0 not back on plane 0 after the retraining");
    check_socket_errors(0, PlaneLossErrors, "replay limit side");
    check_socket_errors(1, PlaneLossErrors, "peer of the replay limit side");
    clear_interrupts();
    repeat (3_000) @(posedge clk);
    close_failover('0);
  endtask

  // ===========================================================================
  // Lane failures at training
  // ===========================================================================

  // Plane 0 trains again with lanes disabled at socket 0, which drives zero
  // on them: three lanes give a training error on both sides, one lane moves
  // to the spare, and with the spare lane also off the plane runs in half
  // width without the spared lane. Socket 1 reports each newly failed lane,
  // socket 0 none, because its failed lanes are disabled.
  task automatic lane_retrain(input logic [31:0] lanes);
    write_both(thc_top_off_ctrl(), 32'h2);
    wait_planes_down(0, "plane 0 disabled");
    repeat (50) @(posedge clk);
    reg_write(0, thc_top_off_lane_en(0), lanes);
    clear_interrupts();
    write_both(thc_top_off_ctrl(), 32'h3);
  endtask

  task automatic expect_lane_fault(input int unsigned s, input int unsigned lane, input bit half,
                                   input bit at_training, input string what);
    int unsigned code;
    logic [31:0] context_value;
    first_error(s, code, context_value);
    $display("%s: socket %0d first error %0d context %h", what, s, code, context_value);
    if (code != ERR_LANE_FAULT || context_value[4:0] != lane || context_value[8] != half ||
        context_value[9] != at_training || context_value[31:10] != 0 || context_value[7:5] != 0)
      problem($sformatf("%s: socket %0d logged code %0d context %h, ERR_LANE_FAULT lane %0d half %0d training %0d expected",
                        what, s, code, context_value, lane, half, at_training));
  endtask

  // With report set, the run checks the ERR_LANE_FAULT that socket 1 must
  // log for the lane newly failed at training and ends after the spare step.
  task automatic test_lane_train(input bit report);
    logic [31:0] value;
    logic [31:0] fail;
    lane_map_t rx [NumSockets];
    lane_map_t tx [NumSockets];
    int unsigned code;
    logic [31:0] context_value;
    longint home_at;
    localparam logic [31:0] Three = 32'h1 << 2 | 32'h1 << 9 | 32'h1 << 12;
    profile_light();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    repeat (1_000) @(posedge clk);

    // three lanes: a training error on each side, and the plane stays down
    lane_retrain(LanesAll & ~Three);
    repeat (TrainWait) @(posedge clk);
    for (int s = 0; s < NumSockets; s++) begin
      read_status(s, value);
      reg_read(s, thc_top_off_lock_fail(0), fail);
      first_error(s, code, context_value);
      $display("three lanes off: socket %0d STATUS %h LOCK_FAIL %h first error %0d context %h", s,
               value, fail, code, context_value);
      if (value[0]) problem($sformatf("socket %0d: plane 0 up with three lanes off", s));
      if (fail != Three) problem($sformatf("socket %0d: P0_LOCK_FAIL %h, %h expected", s, fail, Three));
      if (code != ERR_TRAIN || context_value != Three)
        problem($sformatf("socket %0d: first error %0d context %h, ERR_TRAIN with %h expected", s,
                          code, context_value, Three));
      check_socket_errors(s, 32'h1 << ERR_TRAIN, "three lanes off");
    end

    // one lane: column 5 on the spare
    lane_retrain(LanesAll & ~(32'h1 << 5));
    wait_link(2'b11, LinkBound);
    for (int s = 0; s < NumSockets; s++) begin
      read_map(s, 0, rx[s], tx[s]);
      $display("lane 5 off: socket %0d rx %s, tx %s", s, map_text(rx[s]), map_text(tx[s]));
      if (!rx[s].spare_used || rx[s].spare_col != 5 || rx[s].half || rx[s].half_bad != 0 ||
          tx[s] != rx[s])
        problem($sformatf("socket %0d: maps rx %h tx %h after lane 5 failed, spare of column 5 expected",
                          s, rx[s], tx[s]));
    end
    if (report) expect_lane_fault(1, 5, 1'b0, 1'b1, "lane 5 off");
    check_socket_errors(0, '0, "lane 5 off, disabling side");
    check_socket_errors(1, 32'h1 << ERR_LANE_FAULT, "lane 5 off, peer");
    wait_map_home(4 * ResumeWait, home_at);
    if (home_at < 0) problem("stream 0 not back on plane 0 with the spare in use");
    if (report) begin
      clear_interrupts();
      repeat (1_000) @(posedge clk);
      close_failover('0);
      return;
    end
    repeat (1_000) @(posedge clk);

    // the spare lane too: half width without lane 5, the spare released
    lane_retrain(LanesAll & ~(32'h1 << 5 | 32'h1 << SpareLane));
    wait_link(2'b11, LinkBound);
    for (int s = 0; s < NumSockets; s++) begin
      read_map(s, 0, rx[s], tx[s]);
      reg_read(s, thc_top_off_plane_status(0), value);
      $display("lanes 5 and 17 off: socket %0d rx %s, tx %s, P0_STATUS %h", s, map_text(rx[s]),
               map_text(tx[s]), value);
      if (rx[s].spare_used || !rx[s].half || rx[s].half_bad != 5 || tx[s] != rx[s])
        problem($sformatf("socket %0d: maps rx %h tx %h after lanes 5 and 17 failed, half width without lane 5 expected",
                          s, rx[s], tx[s]));
      if (value[6:5] != 2'b11) problem($sformatf("socket %0d: P0_STATUS %h, HALF_RX and HALF_TX expected", s, value));
    end
    check_socket_errors(0, '0, "lanes 5 and 17 off, disabling side");
    check_socket_errors(1, 32'h1 << ERR_LANE_FAULT, "lanes 5 and 17 off, peer");
    wait_map_home(4 * ResumeWait, home_at);
    if (home_at < 0) problem("stream 0 not back on plane 0 in half width");
    clear_interrupts();
    repeat (2_000) @(posedge clk);
    close_failover('0);
  endtask

  // ===========================================================================
  // Lane faults under traffic: spare and half width, kept and returned
  // ===========================================================================

  // A ones fault on lane 5 from socket 0 moves column 5 to the spare. While
  // the fault stops as soon as the map changes, the lane passes its check
  // and is returned (LC_UNSPARE) without an error; kept on, it is confirmed
  // (ERR_LANE_FAULT). A second fault on lane 11 then asks for half width,
  // which is returned (LC_FULL) in the same way and then confirmed.
  task automatic wait_rx_map(input bit spare, input bit half, input string what,
                             output lane_map_t map);
    lane_map_t tx;
    longint start;
    start = cycle;
    do read_map(1, 0, map, tx);
    while ((map.spare_used != spare || map.half != half) && cycle - start < LaneBound);
    $display("%s at %0d: socket 1 plane 0 rx %s", what, cycle, map_text(map));
    if (map.spare_used != spare || map.half != half)
      problem($sformatf("%s: rx map %h after %0d cycles", what, map, LaneBound));
  endtask

  // window is socket 1's DET_WINDOW in flits
  task automatic test_lane_detect(input int unsigned window);
    lane_map_t map;
    lane_map_t tx_map;
    int unsigned code;
    logic [31:0] context_value;
    profile_light();
    for (int s = 0; s < NumSockets; s++) caches[s].issue_pct = 20;
    reset_all();
    wait_link(2'b11, LinkBound);
    reg_write(1, thc_top_off_det_window(), window);
    reg_write(1, thc_top_off_check_len(), 512);
    watch = 1'b1;
    traffic(1'b1);
    repeat (1_000) @(posedge clk);
    clear_interrupts();

    // spare, returned
    u_bp_p0_ab.set_fault(FaultOnes, 5, LaneFaultPpm);
    wait_rx_map(1'b1, 1'b0, "lane 5 fault, spare", map);
    u_bp_p0_ab.set_fault(0, 0, 0);
    if (!map.spare_used) begin
      close_failover('0);
      return;
    end
    if (map.spare_col != 5) problem($sformatf("column %0d spared, 5 expected", map.spare_col));
    wait_rx_map(1'b0, 1'b0, "lane 5 fault gone, spare returned", map);
    first_error(1, code, context_value);
    if (code != 0) problem($sformatf("socket 1 logged error %0d for a lane that passed its check", code));

    // spare, kept
    u_bp_p0_ab.set_fault(FaultOnes, 5, LaneFaultPpm);
    wait_rx_map(1'b1, 1'b0, "lane 5 fault again, spare", map);
    repeat (3_000) @(posedge clk);
    expect_lane_fault(1, 5, 1'b0, 1'b0, "lane 5 confirmed");
    clear_interrupts();

    // half width, returned
    u_bp_p0_ab.set_fault2(FaultOnes, 11, LaneFaultPpm);
    wait_rx_map(1'b1, 1'b1, "lane 11 fault, half width", map);
    u_bp_p0_ab.set_fault2(0, 0, 0);
    if (map.half_bad != 11) problem($sformatf("half width without lane %0d, 11 expected", map.half_bad));
    wait_rx_map(1'b1, 1'b0, "lane 11 fault gone, full width again", map);
    first_error(1, code, context_value);
    if (code != 0) problem($sformatf("socket 1 logged error %0d for a lane that passed its check", code));

    // half width, kept
    u_bp_p0_ab.set_fault2(FaultOnes, 11, LaneFaultPpm);
    wait_rx_map(1'b1, 1'b1, "lane 11 fault again, half width", map);
    repeat (3_000) @(posedge clk);
    expect_lane_fault(1, 11, 1'b1, 1'b0, "lane 11 confirmed");
    read_map(1, 0, map, tx_map);
    if (!map.half || !map.spare_used) problem($sformatf("rx map %h after lane 11 was confirmed", map));
    u_bp_p0_ab.set_fault(0, 0, 0);
    u_bp_p0_ab.set_fault2(0, 0, 0);
    check_socket_errors(0, '0, "lane faults, transmitting side");
    check_socket_errors(1, 32'h1 << ERR_LANE_FAULT, "lane faults, receiving side");
    clear_interrupts();
    repeat (2_000) @(posedge clk);
    close_failover('0);
  endtask

  // ===========================================================================
  // Snoop retries on each plane
  // ===========================================================================

  // Home 1 snoops lines that cache 0 holds, and cache 0 holds its answers.
  // With both planes up a snoop of each stream is sent twice more before its
  // answer is taken, on its own plane. With one plane disabled, two snoops
  // of different streams leave home 1 in one cycle and are retried once
  // each on the remaining plane. Each case checks SNP_RETRIES on both
  // planes, the epochs of the sends at the PHY, one answer at the home and
  // one snoop at the die.
  task automatic snoop_lines(input int unsigned planes_up, input int unsigned hold,
                             input int unsigned retries, input string what);
    int unsigned picked[$];
    int unsigned lines[$];
    logic [31:0] count_before [NumPlanes];
    logic [31:0] count_after [NumPlanes];
    logic [31:0] stale [NumPlanes];
    longint snooped;
    longint start;
    bit open;
    for (int st = 0; st < NumStreams; st++) begin
      int unsigned one[$];
      cv_fill(0, st, 1, FOP_RD_UNIQUE, one);
      picked.push_back(one[0]);
    end
    wait_lines(0, picked, DrainLimit, what);
    wait_home_idle(0, picked);
    for (int p = 0; p < NumPlanes; p++) counter_read(1, p, CntSnpRetries, count_before[p]);
    snooped = caches[0].snoops;
    foreach (picked[k]) begin
      line_addr_t addr;
      addr = caches[0].lines[picked[k]];
      cv_watch[addr] = 1'b1;
      caches[0].answer_delay[addr] = hold;
      lines.push_back(homes[1].index_of[addr]);
    end

    // both snoops join the port queue in one cycle
    foreach (lines[k]) begin
      homes[1].local_write[lines[k]] = 1'b1;
      homes[1].local_ops++;
      homes[1].send_snoop(lines[k], 1'b1);
    end
    start = cycle;
    do begin
      @(posedge clk);
      open = 1'b0;
      foreach (lines[k]) if (homes[1].busy[lines[k]] != HOME_IDLE) open = 1'b1;
    end while (open && cycle - start < 10_000);
    if (open) problem($sformatf("%s: snoops not answered", what));
    repeat (200) @(posedge clk);
    for (int p = 0; p < NumPlanes; p++) begin
      counter_read(1, p, CntSnpRetries, count_after[p]);
      counter_read(1, p, CntStaleRsp, stale[p]);
    end
    $display("%s: socket 1 SNP_RETRIES plane 0 +%0d plane 1 +%0d, STALE_RSP %0d %0d, die 0 snooped %0d times",
             what, count_after[0] - count_before[0], count_after[1] - count_before[1], stale[0], stale[1],
             caches[0].snoops - snooped);
    if (caches[0].snoops - snooped != 2)
      problem($sformatf("%s: die 0 snooped %0d times for 2 snoops", what, caches[0].snoops - snooped));
    for (int p = 0; p < NumPlanes; p++) begin
      int unsigned want;
      want = (planes_up == 2'b11) ? retries : ((planes_up == (1 << p)) ? 2 * retries : 0);
      if (count_after[p] - count_before[p] != want)
        problem($sformatf("%s: socket 1 plane %0d SNP_RETRIES +%0d, +%0d expected", what, p,
                          count_after[p] - count_before[p], want));
    end

    // sends at the PHY: the first and each retry, the epoch one up each time
    foreach (picked[k]) begin
      line_addr_t addr;
      addr = caches[0].lines[picked[k]];
      if (!cv_snp_at.exists(addr)) begin
        problem($sformatf("%s: no snoop of line %h seen at the PHY", what, addr));
        continue;
      end
      for (int n = 0; n < cv_snp_at[addr].size(); n++) begin
        $display("%s: line %h stream %0d send %0d at %0d on plane %0d epoch %0d", what, addr,
                 stream_of(addr), n, cv_snp_at[addr][n], cv_snp_pl[addr][n], cv_snp_ep[addr][n]);
        if (n > 0 && cv_snp_ep[addr][n] != (cv_snp_ep[addr][n-1] + 1) % 16)
          problem($sformatf("%s: retry %0d of line %h has epoch %0d after %0d", what, n, addr,
                            cv_snp_ep[addr][n], cv_snp_ep[addr][n-1]));
        if (n > 0 && cv_snp_at[addr][n] - cv_snp_at[addr][n-1] < RetryTimeout + 1)
          problem($sformatf("%s: retry %0d of line %h left %0d cycles after the previous send", what,
                            n, addr, cv_snp_at[addr][n] - cv_snp_at[addr][n-1]));
      end
      if (cv_snp_at[addr].size() != retries + 1)
        problem($sformatf("%s: line %h sent %0d times on the link, %0d expected", what, addr,
                          cv_snp_at[addr].size(), retries + 1));
    end
    if (planes_up != 2'b11 && cv_snp_at.exists(caches[0].lines[picked[0]]) &&
        cv_snp_at.exists(caches[0].lines[picked[1]]))
      $display("%s: retries at %0d and %0d", what, cv_snp_at[caches[0].lines[picked[0]]][$],
               cv_snp_at[caches[0].lines[picked[1]]][$]);
    cv_watch.delete();
    cv_snp_at.delete();
    cv_snp_ep.delete();
    cv_snp_pl.delete();
  endtask

  task automatic test_snoop_retry_planes();
    longint home_at;
    profile_light();
    cv_reset();
    cv_armed = 1'b1;
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    write_both(thc_top_off_snp_timeout(), RetryTimeout);
    clear_interrupts();

    snoop_lines(2'b11, LongHold, 2, "both planes up");

    write_both(thc_top_off_ctrl(), 32'h1);
    wait_planes_down(1, "plane 1 disabled");
    repeat (Settle) @(posedge clk);
    snoop_lines(2'b01, ShortHold, 1, "plane 1 disabled");

    write_both(thc_top_off_ctrl(), 32'h3);
    wait_link(2'b11, LinkBound);
    write_both(thc_top_off_ctrl(), 32'h2);
    wait_planes_down(0, "plane 0 disabled");
    repeat (Settle) @(posedge clk);
    snoop_lines(2'b10, ShortHold, 1, "plane 0 disabled");

    write_both(thc_top_off_ctrl(), 32'h3);
    wait_link(2'b11, LinkBound);
    wait_map_home(4 * ResumeWait, home_at);
    if (home_at < 0) problem("streams not back on their planes");
    cv_armed = 1'b0;
    check_socket_errors(0, PlaneLossErrors, "snoop retries, snooped side");
    check_socket_errors(1, PlaneLossErrors | 32'h1 << ERR_SNP_TIMEOUT | 32'h1 << ERR_STALE_EPOCH,
                        "snoop retries, home side");
    write_both(thc_top_off_snp_timeout(), 32'h4000);
    clear_interrupts();
    traffic(1'b1);
    repeat (2_000) @(posedge clk);
    close_failover('0);
  endtask

  // ===========================================================================
  // Plane 1 killed with flits in flight
  // ===========================================================================

  // Random traffic on both planes, then plane 1 dies both ways. Each socket
  // must send its tunnel header for plane 1 on plane 0, carry stream 1 on
  // plane 0 after the tunnel within the resume bound, and bring stream 1
  // home once plane 1 is revived, with every transaction once.
  task automatic test_tunnel_p1();
    longint killed;
    longint detected;
    longint home_at;
    profile_random();
    stall_limit = FailoverStall;
    ref_model.check_order = 1'b1;
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    repeat (3_000) @(posedge clk);
    failover_arm(1);
    killed = cycle;
    kill_plane(1, 1'b0);
    $display("plane 1 killed at %0d", killed);
    detect_down(1, detected);
    judge_resume(killed, detected);
    for (int s = 0; s < NumSockets; s++) begin
      $display("socket %0d: tunnel of %0d flits, %0d tunneled flits seen", s,
               failover_tunnel_len[s], failover_tunneled[s]);
      if (failover_tunnel_at[s] >= 0 && failover_tunneled[s] != failover_tunnel_len[s])
        problem($sformatf("socket %0d: tunnel header announced %0d flits, %0d followed", s,
                          failover_tunnel_len[s], failover_tunneled[s]));
    end
    failover_armed = 1'b0;
    repeat (1_000) @(posedge clk);
    revive_plane(1);
    wait_link(2'b11, LinkBound);
    wait_map_home(4 * ResumeWait, home_at);
    if (home_at < 0) problem("stream 1 not back on plane 1 after the revival");
    repeat (2_000) @(posedge clk);
    close_failover(FailoverErrors);
  endtask

  // ===========================================================================
  // SR-8: interrupt timing, counter reads, read data outside a read, RETRAIN
  // with PLANE_EN clear
  // ===========================================================================

  // APB cycles of socket 0 as the port sees them at each edge: 0 idle, 1
  // setup, 2 read access, 3 write access
  localparam int unsigned ApbKinds = 4;
  localparam string       ApbKindName[ApbKinds] = '{"idle", "setup", "read access", "write access"};

  typedef struct {
    longint      edge_at;
    int unsigned socket;
    bit          write;
    int unsigned addr;
    logic [31:0] wdata;
    logic [31:0] rdata;
  } sr_access_t;

  bit          sr_armed;
  longint      sr_edge;
  sr_access_t  sr_accesses [$];
  bit          sr_irq_at [longint];
  longint      sr_access_edge;
  bit          sr_access_write;
  logic [31:0] sr_last_read;
  longint      sr_kind_cycles [ApbKinds];
  longint      sr_kind_nonzero [ApbKinds];
  longint      sr_kind_held [ApbKinds];
  longint      sr_kind_slverr [ApbKinds];
  longint      sr_kind_ready [ApbKinds];
  bit          sr_irq_last;
  longint      sr_irq_edge;
  longint      sr_bad_edge;
  longint      sr_tx_count;
  longint      sr_rx_count;
  longint      sr_tx_at [longint];
  longint      sr_rx_at [longint];
  bit          sr_rx_known;
  seq_t        sr_rx_high;

  initial begin
    sr_armed = 1'b0;
    sr_edge = 0;
  end

  function automatic void sr_clear();
    for (int k = 0; k < ApbKinds; k++) begin
      sr_kind_cycles[k] = 0;
      sr_kind_nonzero[k] = 0;
      sr_kind_held[k] = 0;
      sr_kind_slverr[k] = 0;
      sr_kind_ready[k] = 0;
    end
    sr_access_edge = -1;
    sr_irq_edge = -1;
    sr_bad_edge = -1;
    sr_last_read = '0;
    sr_tx_count = 0;
    sr_rx_count = 0;
    sr_tx_at.delete();
    sr_rx_at.delete();
    sr_rx_known = 1'b0;
    sr_accesses.delete();
    sr_irq_at.delete();
  endfunction

  // the last access of socket s to addr, written or read, before the end of the log
  function automatic int sr_find(int unsigned s, int unsigned addr, bit write);
    for (int k = sr_accesses.size() - 1; k >= 0; k--)
      if (sr_accesses[k].socket == s && sr_accesses[k].addr == addr && sr_accesses[k].write == write)
        return k;
    return -1;
  endfunction

  // edges from edge `from` to the first edge that sees irq_o at level
  function automatic longint sr_irq_delay(longint from, bit level);
    for (longint e = from + 1; e <= sr_edge && e <= from + 200; e++)
      if (sr_irq_at.exists(e) && sr_irq_at[e] == level) return e - from;
    return -1;
  endfunction

  // Each edge sees the values of the cycle that it ends. Socket 0's new
  // sequenced flits at phy_tx_o on plane 0 and socket 1's at phy_rx_i on
  // plane 0 are counted per edge.
  always @(posedge clk) begin
    sr_edge++;
    if (sr_armed) begin
      int unsigned kind;
      if (!psel[0]) kind = 0;
      else if (!penable[0]) kind = 1;
      else kind = pwrite[0] ? 3 : 2;
      sr_kind_cycles[kind]++;
      if (pready[0] === 1'b1) sr_kind_ready[kind]++;
      if (pslverr[0] === 1'b1) sr_kind_slverr[kind]++;
      if (kind != 2 && prdata[0] != '0) begin
        sr_kind_nonzero[kind]++;
        if (prdata[0] == sr_last_read) sr_kind_held[kind]++;
      end
      if (kind >= 2 && pready[0] === 1'b1) begin
        sr_access_edge = sr_edge;
        sr_access_write = kind == 3;
        if (kind == 2) sr_last_read = prdata[0];
      end
      for (int s = 0; s < NumSockets; s++) begin
        if (psel[s] && penable[s] && pready[s] === 1'b1) begin
          sr_access_t entry;
          entry.edge_at = sr_edge;
          entry.socket = s;
          entry.write = pwrite[s];
          entry.addr = int'(paddr[s]);
          entry.wdata = pwdata[s];
          entry.rdata = prdata[s];
          sr_accesses.push_back(entry);
        end
      end
      sr_irq_at[sr_edge] = irq[0] === 1'b1;
      for (int l = 0; l < ReqLanes; l++)
        if (d2b_req_valid[0][l] && d2b_req[0][l].op == 4'hF && sr_bad_edge < 0) sr_bad_edge = sr_edge;

      if (!is_training(phy_tx[0][0]) && phy_tx[0][0] != '0) begin
        payload_t payload;
        payload = flit_payload(phy_tx[0][0]);
        if (payload.ctrl.seqd && cv_first(0, 0, payload.ctrl.seq)) sr_tx_count++;
      end
      if (!is_training(phy_rx[1][0]) && phy_rx[1][0] != '0) begin
        payload_t payload;
        payload = flit_payload(phy_rx[1][0]);
        if (payload.ctrl.seqd && (!sr_rx_known || payload.ctrl.seq == seq_t'(sr_rx_high + 1))) begin
          sr_rx_known = 1'b1;
          sr_rx_high = payload.ctrl.seq;
          sr_rx_count++;
        end
      end
      sr_tx_at[sr_edge] = sr_tx_count;
      sr_rx_at[sr_edge] = sr_rx_count;
    end
  end

  // a die message with opcode 15 on socket 0's request channel, which the
  // bridge drops as a bad opcode
  task automatic send_bad_opcode();
    timed_msg_t entry;
    entry.msg = make_msg(fab_op_e'(4'hF), caches[0].lines[1], '0, '0, ST_I, '0);
    entry.ready = ports[0].now;
    sr_bad_edge = -1;
    ports[0].tx_queue[ChReq].push_back(entry);
  endtask

  // edges from the access that wrote addr to the first edge with irq_o at level
  task automatic irq_after_write(input int unsigned addr, input bit level, input string what,
                                 output longint delay);
    int k;
    repeat (40) @(posedge clk);
    k = sr_find(0, addr, 1'b1);
    delay = (k < 0) ? -1 : sr_irq_delay(sr_accesses[k].edge_at, level);
    $display("SR-8 irq: %s at edge %0d, irq_o %0d from %0d edges after it", what,
             (k < 0) ? -1 : sr_accesses[k].edge_at, level, delay);
  endtask

  task automatic test_sr8_apb();
    logic [31:0] value;
    logic [31:0] status;
    longint delay [4];
    longint reads_at [ReadSamples];
    longint reads_rx_at [ReadSamples];
    logic [31:0] reads_tx [ReadSamples];
    logic [31:0] reads_rx [ReadSamples];
    int tx_fit [$];
    int rx_fit [$];
    longint down_at;
    longint home_at;
    longint start;
    bit driven;
    localparam logic [31:0] BadBit = 32'h1 << ERR_BAD_OPCODE;
    // straight lanes, so that phy_rx_i decodes as it arrives
    set_straight_all();
    profile_light();
    sr_clear();
    cv_reset();
    reset_all();
    sr_irq_last = 1'b0;
    sr_armed = 1'b1;
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    apb_wait_check = 1'b1;
    reg_write(0, thc_top_off_int_enable(), '0);
    clear_interrupts();

    // status set with the enable clear: no interrupt
    send_bad_opcode();
    start = cycle;
    do reg_read(0, thc_top_off_int_status(), status); while ((status & BadBit) == 0 && cycle - start < 1_000);
    if ((status & BadBit) == 0) problem("the bad opcode set no INT_STATUS bit");
    if (irq[0] !== 1'b0) problem("irq_o high with INT_ENABLE clear");

    // enable written while the status bit is set, then the status cleared
    reg_write(0, thc_top_off_int_enable(), BadBit);
    irq_after_write(thc_top_off_int_enable(), 1'b1, "INT_ENABLE write", delay[0]);
    reg_write(0, thc_top_off_int_status(), BadBit);
    irq_after_write(thc_top_off_int_status(), 1'b0, "INT_STATUS clear", delay[1]);

    // the event with the enable set, counted from its cycle at d2b_req_i
    send_bad_opcode();
    start = cycle;
    while (sr_bad_edge < 0 && cycle - start < 2_000) @(posedge clk);
    repeat (40) @(posedge clk);
    delay[2] = (sr_bad_edge < 0) ? -1 : sr_irq_delay(sr_bad_edge, 1'b1);
    $display("SR-8 irq: bad opcode at d2b_req_i in the cycle of edge %0d, irq_o 1 from %0d edges after it",
             sr_bad_edge, delay[2]);
    reg_write(0, thc_top_off_int_enable(), '0);
    irq_after_write(thc_top_off_int_enable(), 1'b0, "INT_ENABLE clear", delay[3]);
    reg_read(0, thc_top_off_err_log(), value);
    $display("SR-8 irq: ERR_LOG %h", value);
    // section 7.7: the cycle after a write's access phase, the second after a bad die opcode
    foreach (delay[k]) begin
      if (delay[k] != ((k == 2) ? 2 : 1))
        problem($sformatf("SR-8 irq case %0d: irq_o followed after %0d edges, %0d expected", k,
                          delay[k], (k == 2) ? 2 : 1));
    end
    clear_interrupts();

    // counters read back to back under traffic
    begin
      int unsigned first;
      int unsigned taken_tx;
      int unsigned taken_rx;
      first = sr_accesses.size();
      for (int k = 0; k < ReadSamples; k++) begin
        counter_read(0, 0, CntTxFlits, reads_tx[k]);
        counter_read(1, 0, 1, reads_rx[k]);
      end
      repeat (2) @(posedge clk);
      taken_tx = 0;
      taken_rx = 0;
      for (int k = first; k < sr_accesses.size(); k++) begin
        if (sr_accesses[k].socket == 0 && sr_accesses[k].addr == thc_top_off_counter(0, CntTxFlits) &&
            taken_tx < ReadSamples) begin
          reads_at[taken_tx] = sr_accesses[k].edge_at;
          taken_tx++;
        end
        if (sr_accesses[k].socket == 1 && sr_accesses[k].addr == thc_top_off_counter(0, 1) &&
            taken_rx < ReadSamples) begin
          reads_rx_at[taken_rx] = sr_accesses[k].edge_at;
          taken_rx++;
        end
      end
      if (taken_tx != ReadSamples || taken_rx != ReadSamples)
        problem($sformatf("counter reads logged %0d and %0d of %0d", taken_tx, taken_rx, ReadSamples));
    end
    for (int d = -4 * OffsetSpan; d <= OffsetSpan; d++) begin
      bit tx_ok;
      bit rx_ok;
      tx_ok = 1'b1;
      rx_ok = 1'b1;
      for (int k = 0; k < ReadSamples; k++) begin
        if (!sr_tx_at.exists(reads_at[k] + d) || sr_tx_at[reads_at[k] + d] != reads_tx[k]) tx_ok = 1'b0;
        if (!sr_rx_at.exists(reads_rx_at[k] + d) || sr_rx_at[reads_rx_at[k] + d] != reads_rx[k]) rx_ok = 1'b0;
      end
      if (tx_ok) tx_fit.push_back(d);
      if (rx_ok) rx_fit.push_back(d);
    end
    $display("SR-8 counters: first samples TX_FLITS %0d (bench %0d) RX_FLITS %0d (bench %0d)",
             reads_tx[0], sr_tx_at[reads_at[0]], reads_rx[0], sr_rx_at[reads_rx_at[0]]);
    $display("SR-8 counters: TX_FLITS fits the flits at phy_tx_o up to the access edge plus %p", tx_fit);
    $display("SR-8 counters: RX_FLITS fits the flits at phy_rx_i up to the access edge plus %p", rx_fit);
    for (int k = 0; k < 4; k++) begin
      string text;
      text = "";
      for (int d = -6; d <= 6; d++)
        text = {text, $sformatf(" %0d", sr_tx_at.exists(reads_at[k] + d) ? sr_tx_at[reads_at[k] + d] : -1)};
      $display("SR-8 counters: TX_FLITS read %0d at edge %0d, bench counts from edge -6 to +6:%s",
               reads_tx[k], reads_at[k], text);
      text = "";
      for (int d = -6; d <= 6; d++)
        text = {text, $sformatf(" %0d", sr_rx_at.exists(reads_rx_at[k] + d) ? sr_rx_at[reads_rx_at[k] + d] : -1)};
      $display("SR-8 counters: RX_FLITS read %0d at edge %0d, bench counts from edge -6 to +6:%s",
               reads_rx[k], reads_rx_at[k], text);
    end
    // section 7.8: four cycles ahead of phy_tx_o, fourteen behind phy_rx_i
    if (tx_fit.size() != 1 || tx_fit[0] != 4)
      problem($sformatf("TX_FLITS reads fit offsets %p, only +4 expected", tx_fit));
    if (rx_fit.size() != 1 || rx_fit[0] != -14)
      problem($sformatf("RX_FLITS reads fit offsets %p, only -14 expected", rx_fit));

    // read data and error outside a read
    begin
      bit slverr;
      apb(0, 1'b0, 12'h00C, '0, value, slverr);
      if (!slverr || value != '0) problem($sformatf("unmapped read: pslverr %0d data %h", slverr, value));
    end
    reg_read(0, thc_top_off_id(), value);
    repeat (20) @(posedge clk);
    reg_write(0, thc_top_off_int_enable(), '0);
    for (int k = 0; k < ApbKinds; k++)
      $display("SR-8 APB: %s, %0d cycles: prdata nonzero %0d (last read value %0d), pslverr %0d, pready %0d",
               ApbKindName[k], sr_kind_cycles[k], sr_kind_nonzero[k], sr_kind_held[k],
               sr_kind_slverr[k], sr_kind_ready[k]);

    // section 7.1: outside an access phase nothing is driven, and a write reads zero
    for (int k = 0; k < ApbKinds; k++) begin
      if (k != 2 && sr_kind_nonzero[k] != 0)
        problem($sformatf("SR-8 APB: prdata_o nonzero in %0d %s cycles", sr_kind_nonzero[k], ApbKindName[k]));
      if (k != 2 && sr_kind_slverr[k] != 0)
        problem($sformatf("SR-8 APB: pslverr_o high in %0d %s cycles", sr_kind_slverr[k], ApbKindName[k]));
      if (k < 2 && sr_kind_ready[k] != 0)
        problem($sformatf("SR-8 APB: pready_o high in %0d %s cycles", sr_kind_ready[k], ApbKindName[k]));
      if (k >= 2 && sr_kind_ready[k] != sr_kind_cycles[k])
        problem($sformatf("SR-8 APB: a wait state in %0d %s cycles", sr_kind_cycles[k] - sr_kind_ready[k],
                          ApbKindName[k]));
    end

    // RETRAIN with PLANE_EN clear in one write: down, and kept down
    clear_interrupts();
    reg_write(0, thc_top_off_ctrl(), 32'h2 | 32'h1 << thc_top_ctrl_retrain_shift());
    poll_down(0, 0, cycle + ResumeWait, down_at);
    if (down_at < 0) problem("plane 0 not down after CTRL with PLANE_EN clear and RETRAIN set");
    repeat (200) @(posedge clk);
    driven = 1'b0;
    start = cycle;
    while (cycle - start < TrainWait) begin
      @(posedge clk);
      if (phy_tx[0][0] != '0) driven = 1'b1;
    end
    read_status(0, status);
    reg_read(0, thc_top_off_plane_status(0), value);
    $display("SR-8 CTRL: RETRAIN with PLANE_EN clear: plane 0 down at %0d, driven afterwards %0d, STATUS %h P0_STATUS %h",
             down_at, driven, status, value);
    if (driven) problem("socket 0 drove plane 0 after RETRAIN with PLANE_EN clear");
    if (status[0] || value[1:0] != 2'b00) problem("plane 0 up or training after RETRAIN with PLANE_EN clear");

    // RETRAIN of a plane that trains: socket 1's plane 0 has no peer
    reg_read(1, thc_top_off_plane_status(0), value);
    $display("SR-8 CTRL: socket 1 P0_STATUS %h before RETRAIN of its training plane", value);
    if (value[1:0] != 2'b10) problem("socket 1 plane 0 not training while its peer keeps it disabled");
    reg_write(1, thc_top_off_ctrl(), 32'h3 | 32'h1 << thc_top_ctrl_retrain_shift());
    repeat (500) @(posedge clk);
    reg_read(1, thc_top_off_plane_status(0), value);
    $display("SR-8 CTRL: socket 1 P0_STATUS %h after RETRAIN of its training plane", value);
    if (value[1:0] != 2'b10) problem("socket 1 plane 0 not training after RETRAIN");
    check_socket_errors(0, '0, "RETRAIN with PLANE_EN clear");
    check_socket_errors(1, PlaneLossErrors, "peer of RETRAIN with PLANE_EN clear");

    reg_write(0, thc_top_off_ctrl(), 32'h3);
    wait_link(2'b11, LinkBound);
    wait_map_home(4 * ResumeWait, home_at);
    if (home_at < 0) problem("stream 0 not back on plane 0 after the enable");
    sr_armed = 1'b0;
    clear_interrupts();
    repeat (1_000) @(posedge clk);
    close_failover('0);
  endtask

  // ===========================================================================
  // SR-8: DET_THRESHOLD of zero
  // ===========================================================================

  // Socket 1 runs plane 0's detector with a threshold of zero on a clean
  // link. The map changes of its receive map are logged for several windows.
  task automatic test_sr8_det_zero();
    lane_map_t rx;
    lane_map_t tx;
    lane_map_t last;
    int unsigned changes;
    int unsigned spared;
    int unsigned halved;
    longint start;
    logic [31:0] value;
    profile_light();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    traffic(1'b1);
    reg_write(1, thc_top_off_det_window(), 1024);
    reg_write(1, thc_top_off_check_len(), 256);
    reg_write(1, thc_top_off_det_threshold(), 0);
    clear_interrupts();
    last = '0;
    changes = 0;
    spared = 0;
    halved = 0;
    start = cycle;
    while (cycle - start < 6 * 1024) begin
      read_map(1, 0, rx, tx);
      if (rx != last) begin
        $display("SR-8 DET_THRESHOLD 0: cycle %0d socket 1 plane 0 rx %s", cycle, map_text(rx));
        changes++;
        if (rx.spare_used && !last.spare_used) spared++;
        if (rx.half && !last.half) halved++;
        last = rx;
      end
      repeat (8) @(posedge clk);
    end
    $display("SR-8 DET_THRESHOLD 0: clean plane, %0d map changes, %0d to the spare, %0d to half width",
             changes, spared, halved);
    if (changes != 0) problem("a lane was isolated on a clean plane with DET_THRESHOLD 0");

    // a rare fault on lane 7, about one failing flit in each window
    u_bp_p0_ab.set_fault(FaultOnes, 7, 1_000);
    start = cycle;
    do read_map(1, 0, rx, tx); while (!rx.spare_used && cycle - start < LaneBound);
    u_bp_p0_ab.set_fault(0, 0, 0);
    $display("SR-8 DET_THRESHOLD 0: rare fault on lane 7 from %0d, rx %s at %0d", start,
             map_text(rx), cycle);
    if (!rx.spare_used || rx.spare_col != 7)
      problem($sformatf("rare fault on lane 7 with DET_THRESHOLD 0: rx map %h", rx));
    start = cycle;
    do read_map(1, 0, rx, tx); while (rx != '0 && cycle - start < LaneBound);
    $display("SR-8 DET_THRESHOLD 0: rx %s at %0d after the fault stopped", map_text(rx), cycle);
    if (rx != '0) problem("lane 7 not returned after the fault stopped");
    reg_write(1, thc_top_off_det_threshold(), 4);
    reg_read(1, thc_top_off_int_status(), value);
    $display("SR-8 DET_THRESHOLD 0: INT_STATUS %h", value);
    check_socket_errors(0, '0, "DET_THRESHOLD 0, transmitting side");
    check_socket_errors(1, '0, "DET_THRESHOLD 0, receiving side");
    repeat (1_000) @(posedge clk);
    close_failover('0);
  endtask
