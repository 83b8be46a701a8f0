// =============================================================================
// tb_top_error_cases.svh : error log fields and zero-load latency
// =============================================================================

  // ===========================================================================
  // Error log rows
  // ===========================================================================

  localparam int unsigned ErrLogWait  = 3_000;
  localparam int unsigned SkewTrainWait   = 40_000;
  localparam int unsigned SkewLane    = 3;
  localparam logic [31:0] DieBit      = 32'h8000_0000;
  localparam logic [31:0] ReturnBit   = 32'h4000_0000;
  localparam logic [31:0] PoolBit     = 32'h0000_0008;
  localparam int unsigned LinkGhostId = 37;
  localparam int unsigned SnoopFill   = 400;
  localparam int unsigned BadTypes [10] = '{3, 7, 10, 11, 14, 18, 19, 23, 24, 31};

  int unsigned el_rows;
  int unsigned el_failed;
  string       el_first;

  // RD_SHARED of socket 1 seen at its PHY, for the duplicate rows
  bit          el_watch;
  line_addr_t  el_watch_addr;
  bit          el_seen_valid;
  hdr_t        el_seen;

  always @(posedge clk) begin
    if (el_watch && !el_seen_valid) begin
      for (int p = 0; p < NumPlanes; p++) begin
        if (is_sequenced(phy_tx[1][p]) && !is_training(phy_tx[1][p])) begin
          for (int slot = 0; slot < NumHdrSlots; slot++) begin
            hdr_t header;
            header = header_at(phy_tx[1][p], slot);
            if (header.mtype == MSG_RD_SHARED && header.body.txn.addr == el_watch_addr) begin
              el_seen = header;
              el_seen_valid = 1'b1;
            end
          end
        end
      end
    end
  end

  function automatic logic [31:0] log_word(err_code_e code, int unsigned plane,
                                           int unsigned stream, int unsigned mtype);
    return 32'h1 | 32'(code) << 8 | 32'(plane) << 16 | 32'(stream) << 20 | 32'(mtype) << 24;
  endfunction

  function automatic string log_text(logic [31:0] value, logic [31:0] context_value);
    return $sformatf("ERR_LOG %h (code %0d plane %0d stream %0d mtype %0d more %0d) ERR_CTX %h",
                     value, value[12:8], value[16], value[20], value[28:24], value[1],
                     context_value);
  endfunction

  task automatic el_clear(input int unsigned s);
    reg_write(s, thc_top_off_err_log(), 32'(thc_top_err_log_valid_mask()));
  endtask

  // The log holds its first error, so the row waits for VALID and then
  // compares every field but MORE, which a row does not define.
  task automatic el_check(input string row, input int unsigned s, input logic [31:0] want_log,
                          input logic [31:0] want_ctx, input longint bound = ErrLogWait);
    logic [31:0] value;
    logic [31:0] context_value;
    longint start;
    start = cycle;
    do begin
      repeat (10) @(posedge clk);
      reg_read(s, thc_top_off_err_log(), value);
    end while (!value[0] && cycle - start < bound);
    reg_read(s, thc_top_off_err_ctx(), context_value);
    el_rows++;
    if ((value & ~32'h2) == want_log && context_value == want_ctx) begin
      $display("PASS row %s: socket %0d %s", row, s, log_text(value, context_value));
    end else begin
      el_failed++;
      if (el_first == "") el_first = row;
      $display("FAIL row %s: socket %0d %s, expected %s", row, s, log_text(value, context_value),
               log_text(want_log, want_ctx));
    end
  endtask

  function automatic fab_dat_t el_die_msg(int unsigned op, line_addr_t addr, fab_tag_t tag);
    fab_dat_t item;
    item = '0;
    item.hdr.op   = fab_op_e'(4'(op));
    item.hdr.addr = addr;
    item.hdr.tag  = tag;
    return item;
  endfunction

  // a line of the given stream homed on socket h
  function automatic line_addr_t el_line(int unsigned h, int unsigned st);
    foreach (homes[h].lines[n]) if (stream_of(homes[h].lines[n]) == st) return homes[h].lines[n];
    return '0;
  endfunction

  // the cache request of a line and its home's work have ended
  task automatic zl_settle_line(input int unsigned c, input int unsigned n);
    longint start;
    int unsigned h;
    h = homes[1-c].index_of[caches[c].lines[n]];
    start = cycle;
    do @(posedge clk);
    while ((caches[c].busy[n] || homes[1-c].busy[h] != HOME_IDLE) && cycle - start < ErrLogWait);
    repeat (200) @(posedge clk);
  endtask

  // one die message on socket 0, taken with a credit unless told
  task automatic el_die_row(input string row, input int unsigned channel, input int unsigned op,
                            input int unsigned st, input fab_tag_t tag, input bit credited,
                            input logic [31:0] want_log, input logic [31:0] want_ctx);
    el_clear(0);
    ports[0].force_msg(channel, el_die_msg(op, el_line(0, st), tag), credited);
    el_check(row, 0, want_log, want_ctx);
  endtask

  function automatic hdr_t el_txn(int unsigned mtype, bit has_data, line_addr_t addr,
                                  int unsigned id_a, int unsigned epoch);
    hdr_t header;
    header = '0;
    header.mtype = msg_type_e'(5'(mtype));
    header.stream = stream_of(addr);
    header.has_data = has_data;
    header.body.txn.id_a = msg_id_t'(id_a);
    header.body.txn.epoch = epoch_t'(epoch);
    header.body.txn.addr = addr;
    return header;
  endfunction

  function automatic hdr_t el_credit(int unsigned st, int unsigned cls, bit writeback);
    hdr_t header;
    header = '0;
    header.mtype = MSG_CREDIT;
    header.stream = 1'(st);
    case (cls)
      CLS_REQ: header.body.credit.req = 8'd1;
      CLS_SNP: header.body.credit.snp = 8'd1;
      CLS_RSP: header.body.credit.rsp = 8'd1;
      default: begin
        if (writeback) header.body.credit.wdat = 8'd1;
        else header.body.credit.rdat = 8'd1;
      end
    endcase
    return header;
  endfunction

  // Socket 1 reads a line of stream p, so that a sequenced flit leaves it on
  // plane p; the backplane puts the header into the first one with room.
  task automatic el_inject(input int unsigned p, input hdr_t header, output bit placed);
    longint unsigned injected_before;
    longint start;
    int n;
    injected_before = (p == 0) ? u_bp_p0_ba.cnt_injected : u_bp_p1_ba.cnt_injected;
    if (p == 0) u_bp_p0_ba.inject_header(header);
    else u_bp_p1_ba.inject_header(header);
    n = -1;
    for (int attempt = 0; attempt < 64 && n < 0; attempt++) begin
      n = cv_pick(1, p, $urandom_range(caches[1].lines.size() - 1));
      if (n >= 0 && caches[1].state[n] != ST_I) n = -1;
    end
    if (n >= 0) caches[1].issue(n, FOP_RD_SHARED);
    start = cycle;
    placed = 1'b0;
    while (!placed && cycle - start < ErrLogWait) begin
      @(posedge clk);
      placed = ((p == 0) ? u_bp_p0_ba.cnt_injected : u_bp_p1_ba.cnt_injected) != injected_before;
    end
  endtask

  task automatic el_link_row(input string row, input int unsigned p, input hdr_t header,
                             input logic [31:0] want_log, input logic [31:0] want_ctx,
                             input bit settle = 1'b1);
    bit placed;
    el_clear(0);
    el_inject(p, header, placed);
    if (!placed) begin
      el_rows++;
      el_failed++;
      if (el_first == "") el_first = row;
      $display("FAIL row %s: no flit on plane %0d carried the header", row, p);
      return;
    end
    el_check(row, 0, want_log, want_ctx);
    if (settle) wait_idle(DrainLimit, row);
  endtask

  // The exactly-once checker and in_trk's snoop-answer check assume a die
  // and a peer that name only open entries, so they are off while the rows
  // send answers for no entry.
  task automatic el_checks(input bit on);
    if (on) begin
      $asserton(0, u_dut0.u_txn.u_out_trk.u_once_check);
      $asserton(0, u_dut0.u_txn.u_in_trk.g_half[0].u_half.u_snp.snp_resp_known);
      $asserton(0, u_dut0.u_txn.u_in_trk.g_half[1].u_half.u_snp.snp_resp_known);
    end else begin
      $assertoff(0, u_dut0.u_txn.u_out_trk.u_once_check);
      $assertoff(0, u_dut0.u_txn.u_in_trk.g_half[0].u_half.u_snp.snp_resp_known);
      $assertoff(0, u_dut0.u_txn.u_in_trk.g_half[1].u_half.u_snp.snp_resp_known);
    end
  endtask

  task automatic test_err_log();
    logic [31:0] value;
    line_addr_t held;
    int n;
    el_rows = 0;
    el_failed = 0;
    el_first = "";
    profile_light();
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].issue_pct = 0;
      homes[s].snoop_pct = 0;
      ports[s].rx_initial[ChRsp] = CreditMax;
    end
    ports[0].rx_initial[ChSnp] = 1;
    set_straight_all();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;

    // the injector's CRC against the two values of the specification
    if (u_bp_p1_ba.crc_of('0) != 32'h2BCC_01E5 || u_bp_p1_ba.crc_of(crc_msg_t'(24'h01052A)) != 32'hCEEA_131C)
      finish_test("the backplane's CRC-32 does not give the values of the specification");

    el_checks(1'b0);

    // die credit return above 255
    while (ports[0].rx_given[ChRsp] != CreditMax) @(posedge clk);
    el_clear(0);
    ports[0].surplus[ChRsp] = 1;
    el_check("die rsp credit return above 255", 0, log_word(ERR_CREDIT_OVF, 0, 0, 0),
             DieBit | ReturnBit | 32'd2);

    // die opcodes not allowed on their channel, on lines of stream 1
    el_die_row("die COMP on req", ChReq, FOP_COMP, 1, 12'h001, 1'b1,
               log_word(ERR_BAD_OPCODE, 0, 0, 0), DieBit | 32'(FOP_COMP));
    el_die_row("die opcode 14 on req", ChReq, 14, 1, 12'h001, 1'b1,
               log_word(ERR_BAD_OPCODE, 0, 0, 0), DieBit | 32'd14);
    el_die_row("die opcode 15 on req", ChReq, 15, 1, 12'h001, 1'b1,
               log_word(ERR_BAD_OPCODE, 0, 0, 0), DieBit | 32'd15);
    el_die_row("die opcode 14 on rsp", ChRsp, 14, 1, 12'h001, 1'b1,
               log_word(ERR_BAD_OPCODE, 0, 0, 0), DieBit | 32'd14);
    el_die_row("die opcode 15 on rsp", ChRsp, 15, 1, 12'h001, 1'b1,
               log_word(ERR_BAD_OPCODE, 0, 0, 0), DieBit | 32'd15);
    el_die_row("die RD_SHARED on snp", ChSnp, FOP_RD_SHARED, 1, 12'h801, 1'b1,
               log_word(ERR_BAD_OPCODE, 0, 0, 0), DieBit | 32'(FOP_RD_SHARED));
    el_die_row("die SNP_INV on rsp", ChRsp, FOP_SNP_INV, 1, 12'h801, 1'b1,
               log_word(ERR_BAD_OPCODE, 0, 0, 0), DieBit | 32'(FOP_SNP_INV));
    el_die_row("die COMP_DATA on rsp", ChRsp, FOP_COMP_DATA, 1, 12'h001, 1'b1,
               log_word(ERR_BAD_OPCODE, 0, 0, 0), DieBit | 32'(FOP_COMP_DATA));
    el_die_row("die WB_GRANT on dat", ChDat, FOP_WB_GRANT, 1, 12'h001, 1'b1,
               log_word(ERR_BAD_OPCODE, 0, 0, 0), DieBit | 32'(FOP_WB_GRANT));

    // die answers and writeback data for no entry, lines of stream 1
    el_die_row("die COMP tag 0x05", ChRsp, FOP_COMP, 1, 12'h005, 1'b1,
               log_word(ERR_UNKNOWN_ID, 0, 1, FOP_COMP), DieBit | 32'h005);
    el_die_row("die SNP_RSP tag 0x25", ChRsp, FOP_SNP_RSP, 1, 12'h025, 1'b1,
               log_word(ERR_UNKNOWN_ID, 0, 1, FOP_SNP_RSP), DieBit | 32'h025);
    el_die_row("die SNP_DATA tag 0x25", ChDat, FOP_SNP_DATA, 1, 12'h025, 1'b1,
               log_word(ERR_UNKNOWN_ID, 0, 1, FOP_SNP_DATA), DieBit | 32'h025);
    el_die_row("die WB_DATA tag 0x11", ChDat, FOP_WB_DATA, 1, 12'h011, 1'b1,
               log_word(ERR_UNKNOWN_ID, 0, 1, FOP_WB_DATA), DieBit | 32'h011);

    // link headers outside section 4.5, on plane 1 from socket 1
    for (int k = 0; k < 10; k++) begin
      el_link_row($sformatf("link type %0d", BadTypes[k]), 1,
                  el_txn(BadTypes[k], 1'b0, el_line(0, 1), 1, 0),
                  log_word(ERR_BAD_OPCODE, 0, 0, 0), 32'(BadTypes[k]));
    end
    el_link_row("link RD_SHARED with has_data", 1, el_txn(MSG_RD_SHARED, 1'b1, el_line(0, 1), 1, 0),
                log_word(ERR_BAD_OPCODE, 0, 0, 0), 32'(MSG_RD_SHARED));
    el_link_row("link COMP_DATA without has_data", 1,
                el_txn(MSG_COMP_DATA, 1'b0, el_line(1, 1), LinkGhostId, 0),
                log_word(ERR_BAD_OPCODE, 0, 0, 0), 32'(MSG_COMP_DATA));

    // link answers for no entry, stream 1 on plane 1
    el_link_row("link COMP id 37", 1, el_txn(MSG_COMP, 1'b0, el_line(1, 1), LinkGhostId, 0),
                log_word(ERR_UNKNOWN_ID, 1, 1, MSG_COMP), 32'(LinkGhostId));
    el_link_row("link COMP_DATA id 37", 1,
                el_txn(MSG_COMP_DATA, 1'b1, el_line(1, 1), LinkGhostId, 0),
                log_word(ERR_UNKNOWN_ID, 1, 1, MSG_COMP_DATA), 32'(LinkGhostId));
    el_link_row("link ERR_RSP id 37", 1, el_txn(MSG_ERR_RSP, 1'b0, el_line(1, 1), LinkGhostId, 0),
                log_word(ERR_UNKNOWN_ID, 1, 1, MSG_ERR_RSP), 32'(LinkGhostId));
    el_link_row("link COMP_ACK for no acknowledgement entry", 1,
                el_txn(MSG_COMP_ACK, 1'b0, el_line(0, 1), 32'h107, 0),
                log_word(ERR_UNKNOWN_ID, 1, 1, MSG_COMP_ACK), 32'h107);
    el_link_row("link SNP_ACK for no retained line", 1,
                el_txn(MSG_SNP_ACK, 1'b0, el_line(1, 1), 32'h1 << (SnpIdW - 1) | 32'h3, 0),
                log_word(ERR_UNKNOWN_ID, 1, 1, MSG_SNP_ACK), 32'h1 << (SnpIdW - 1) | 32'h3);

    // credit returns above the initial counts
    el_link_row("link REQ credit return above 256, stream 1", 1, el_credit(1, CLS_REQ, 1'b0),
                log_word(ERR_CREDIT_OVF, 0, 1, 0), ReturnBit | 32'(CLS_REQ));
    el_link_row("link RSP credit return above 256, stream 1", 1, el_credit(1, CLS_RSP, 1'b0),
                log_word(ERR_CREDIT_OVF, 0, 1, 0), ReturnBit | 32'(CLS_RSP));
    el_link_row("link writeback-line credit return above 128, stream 1", 1,
                el_credit(1, CLS_DAT, 1'b1), log_word(ERR_CREDIT_OVF, 0, 1, 0),
                ReturnBit | PoolBit | 32'(CLS_DAT));

    // requests with the requester ID of an open in_trk entry: socket 1's read
    // of a stream-1 line is held at home 0 while the copies arrive
    n = -1;
    for (int attempt = 0; attempt < 64 && n < 0; attempt++) begin
      n = cv_pick(1, 1, $urandom_range(caches[1].lines.size() - 1));
      if (n >= 0 && caches[1].state[n] != ST_I) n = -1;
    end
    held = caches[1].lines[n];
    homes[0].hold_line[held] = 1'b1;
    el_seen_valid = 1'b0;
    el_watch_addr = held;
    el_watch = 1'b1;
    caches[1].issue(n, FOP_RD_SHARED);
    begin
      longint start;
      start = cycle;
      while ((!el_seen_valid || homes[0].held_requests.size() == 0) && cycle - start < ErrLogWait)
        @(posedge clk);
    end
    el_watch = 1'b0;
    if (!el_seen_valid || homes[0].held_requests.size() == 0) begin
      problem("the read for the duplicate rows did not reach home 0");
    end else begin
      $display("held read: id_a %0d epoch %0d on plane %0d", el_seen.body.txn.id_a,
               el_seen.body.txn.epoch, 1);
      el_link_row("link RD_SHARED with an open requester ID", 1,
                  el_txn(MSG_RD_SHARED, 1'b0, held, el_seen.body.txn.id_a, el_seen.body.txn.epoch),
                  log_word(ERR_DUP_REQ, 1, 1, MSG_RD_SHARED),
                  32'(el_seen.body.txn.id_a) | 32'(el_seen.body.txn.epoch) << 16, 1'b0);
    end
    if (el_seen_valid && homes[0].held_requests.size() != 0) begin
      hdr_t header;
      header = el_txn(MSG_WB_DATA, 1'b1, held, el_seen.body.txn.id_a, el_seen.body.txn.epoch);
      header.body.txn.state = ST_M;
      el_clear(0);
      begin
        bit placed;
        el_inject(1, header, placed);
        if (placed) begin
          el_check("link WB_DATA with an open requester ID", 0, log_word(ERR_DUP_REQ, 1, 1, MSG_WB_DATA),
                   32'(el_seen.body.txn.id_a) | 32'(el_seen.body.txn.epoch) << 16);
        end else begin
          el_rows++;
          el_failed++;
          if (el_first == "") el_first = "link WB_DATA with an open requester ID";
          $display("FAIL row link WB_DATA with an open requester ID: no flit carried the header");
        end
      end
    end
    homes[0].release_held();
    wait_idle(DrainLimit, "after the duplicate rows");
    el_checks(1'b1);

    // Lane 3 of plane 1 into socket 1 arrives late, so the frame blocks of
    // the retrained plane cannot line up.
    for (int late = 7; late <= 9; late++) begin
      u_bp_p1_ab.set_late_lane(SkewLane, late);
      el_clear(1);
      reg_write(1, thc_top_off_ctrl(), 32'h3 | 32'h1 << (thc_top_ctrl_retrain_shift() + 1));
      el_check($sformatf("plane 1 lane %0d %0d cycles late", SkewLane, late), 1,
               log_word(ERR_TRAIN, 1, 0, 0), 32'h8000_0000, SkewTrainWait);
      u_bp_p1_ab.set_late_lane(SkewLane, 0);
      wait_link(2'b11, LinkBound);
    end

    // A snoop of stream 1 into a full snoop queue. Die 0 gives one snoop
    // credit, which a snoop of home 1 takes, and returns none. The first
    // injected snoop therefore waits for die room in the wait queue, and
    // every later one names the same ID under the other generation, so it
    // waits at the head of the link snoop queue (section 3.7) and the ones
    // behind it fill the queue.
    begin
      longint at;
      wait_map_home(LinkBound, at);
      if (at < 0) problem("the stream map did not return home after the late-lane rows");
    end
    n = -1;
    for (int attempt = 0; attempt < 64 && n < 0; attempt++) begin
      n = cv_pick(0, 1, $urandom_range(caches[0].lines.size() - 1));
      if (n >= 0 && caches[0].state[n] != ST_I) n = -1;
    end
    caches[0].issue(n, FOP_RD_SHARED);
    zl_settle_line(0, n);
    ports[0].hold_pct[ChSnp] = 100;
    begin
      int home_index;
      home_index = homes[1].index_of[caches[0].lines[n]];
      homes[1].local_write[home_index] = 1'b0;
      homes[1].local_ops++;
      homes[1].send_snoop(home_index, 1'b0);
      zl_settle_line(0, n);
    end
    if (ports[0].rx_given[ChSnp] != 0) begin
      problem($sformatf("die 0 still gives %0d snoop credits", ports[0].rx_given[ChSnp]));
    end else begin
      bit placed;
      int unsigned sent;
      el_clear(0);
      value = '0;
      sent = 0;
      while (!value[0] && sent < SnoopFill) begin
        hdr_t snoop;
        snoop = el_txn(MSG_SNP_SHARED, 1'b0, el_line(1, 1), 32'h1 << (SnpIdW - 1), 0);
        snoop.body.txn.gen = (sent != 0);
        el_inject(1, snoop, placed);
        if (placed) sent++;
        reg_read(0, thc_top_off_err_log(), value);
      end
      $display("%0d snoops of stream 1 injected into a queue that takes none", sent);
      el_check("link snoop of stream 1 into a full queue", 0, log_word(ERR_CREDIT_OVF, 0, 1, 0),
               32'(CLS_SNP));
    end

    $display("error log: %0d of %0d rows passed", el_rows - el_failed, el_rows);
    if (el_failed != 0)
      problem($sformatf("%0d of %0d error-log rows failed, first: %s", el_failed, el_rows, el_first));
    traffic(1'b1);
    repeat (2_000) @(posedge clk);
    close_failover(32'h1 << ERR_DUP_REQ | 32'h1 << ERR_UNKNOWN_ID | 32'h1 << ERR_CREDIT_OVF |
                   32'h1 << ERR_BAD_OPCODE | 32'h1 << ERR_TRAIN | 32'h1 << ERR_LINK_DOWN |
                   32'h1 << ERR_UNDECODABLE | 32'h1 << ERR_REPLAY_LIMIT | 32'h1 << ERR_LANE_FAULT |
                   32'h1 << ERR_RECOVERY_TMO);
  endtask

  // ===========================================================================
  // Zero-load latency of every message kind
  // ===========================================================================

  localparam int unsigned ZlKinds   = 13;
  localparam int unsigned ZlSamples = 2;
  localparam int unsigned ZlWait    = 5_000;

  // first cycle of each opcode on the die ports and each type at the PHY,
  // for one line, per socket
  bit         zl_armed;
  line_addr_t zl_addr;
  longint     zl_d2b [NumSockets][16];
  longint     zl_b2d [NumSockets][16];
  longint     zl_tx  [NumSockets][32];
  longint     zl_rx  [NumSockets][32];

  // worst figure per kind
  string      zl_name  [ZlKinds] = '{"RD_SHARED", "RD_UNIQUE", "UPGRADE", "WB", "COMP_DATA",
                                     "COMP", "COMP of a WB", "COMP_ACK", "SNP_SHARED", "SNP_INV",
                                     "SNP_RSP", "SNP_DATA", "ERR"};
  longint     zl_worst [ZlKinds];
  int unsigned zl_count [ZlKinds];
  int unsigned zl_missing [ZlKinds];

  function automatic string zl_pad(string text);
    while (text.len() < 14) text = {text, " "};
    return text;
  endfunction

  function automatic void zl_note(ref longint at [NumSockets][16], input int unsigned s,
                                  input fab_msg_t msg);
    if (msg.addr == zl_addr && at[s][msg.op] < 0) at[s][msg.op] = cycle;
  endfunction

  always @(posedge clk) begin
    if (zl_armed) begin
      for (int s = 0; s < NumSockets; s++) begin
        for (int l = 0; l < ReqLanes; l++) begin
          if (d2b_req_valid[s][l]) zl_note(zl_d2b, s, d2b_req[s][l]);
          if (b2d_req_valid[s][l]) zl_note(zl_b2d, s, b2d_req[s][l]);
        end
        for (int l = 0; l < SnpLanes; l++) begin
          if (d2b_snp_valid[s][l]) zl_note(zl_d2b, s, d2b_snp[s][l]);
          if (b2d_snp_valid[s][l]) zl_note(zl_b2d, s, b2d_snp[s][l]);
        end
        for (int l = 0; l < RspLanes; l++) begin
          if (d2b_rsp_valid[s][l]) zl_note(zl_d2b, s, d2b_rsp[s][l]);
          if (b2d_rsp_valid[s][l]) zl_note(zl_b2d, s, b2d_rsp[s][l]);
        end
        for (int l = 0; l < DatLanes; l++) begin
          if (d2b_dat_valid[s][l]) zl_note(zl_d2b, s, d2b_dat[s][l].hdr);
          if (b2d_dat_valid[s][l]) zl_note(zl_b2d, s, b2d_dat[s][l].hdr);
        end
        for (int p = 0; p < NumPlanes; p++) begin
          for (int slot = 0; slot < NumHdrSlots; slot++) begin
            hdr_t header;
            if (is_sequenced(phy_tx[s][p]) && !is_training(phy_tx[s][p])) begin
              header = header_at(phy_tx[s][p], slot);
              if (header.mtype != MSG_NONE && header.mtype != MSG_CREDIT &&
                  header.body.txn.addr == zl_addr && zl_tx[s][header.mtype] < 0)
                zl_tx[s][header.mtype] = cycle;
            end
            if (is_sequenced(phy_rx[s][p]) && !is_training(phy_rx[s][p])) begin
              header = header_at(phy_rx[s][p], slot);
              if (header.mtype != MSG_NONE && header.mtype != MSG_CREDIT &&
                  header.body.txn.addr == zl_addr && zl_rx[s][header.mtype] < 0)
                zl_rx[s][header.mtype] = cycle;
            end
          end
        end
      end
    end
  end

  function automatic void zl_arm(line_addr_t addr);
    zl_addr = addr;
    for (int s = 0; s < NumSockets; s++) begin
      for (int k = 0; k < 16; k++) begin
        zl_d2b[s][k] = -1;
        zl_b2d[s][k] = -1;
      end
      for (int k = 0; k < 32; k++) begin
        zl_tx[s][k] = -1;
        zl_rx[s][k] = -1;
      end
    end
    zl_armed = 1'b1;
  endfunction

  // one message from socket src: its d2b port to the peer's b2d port, less
  // the cycles between the two PHY ports
  function automatic void zl_take(int unsigned kind, int unsigned src, fab_op_e d2b_op,
                                  fab_op_e b2d_op, msg_type_e mtype);
    int unsigned dst;
    longint figure;
    dst = 1 - src;
    if (zl_d2b[src][d2b_op] < 0 || zl_b2d[dst][b2d_op] < 0 || zl_tx[src][mtype] < 0 ||
        zl_rx[dst][mtype] < 0) begin
      zl_missing[kind]++;
      $display("latency of %s from socket %0d, line %h: not seen (d2b %0d tx %0d rx %0d b2d %0d)",
               zl_name[kind], src, zl_addr, zl_d2b[src][d2b_op], zl_tx[src][mtype],
               zl_rx[dst][mtype], zl_b2d[dst][b2d_op]);
      return;
    end
    figure = (zl_b2d[dst][b2d_op] - zl_d2b[src][d2b_op]) - (zl_rx[dst][mtype] - zl_tx[src][mtype]);
    $display("latency of %s from socket %0d, line %h stream %0d: d2b %0d, b2d %0d, backplane %0d, bridges %0d cycles",
             zl_name[kind], src, zl_addr, stream_of(zl_addr), zl_d2b[src][d2b_op],
             zl_b2d[dst][b2d_op], zl_rx[dst][mtype] - zl_tx[src][mtype], figure);
    zl_count[kind]++;
    if (figure > zl_worst[kind]) zl_worst[kind] = figure;
  endfunction

  // the line's cache request and home transaction have ended
  task automatic zl_settle(input int unsigned c, input int unsigned n, input string what);
    longint start;
    int unsigned h;
    h = homes[1-c].index_of[caches[c].lines[n]];
    start = cycle;
    do @(posedge clk);
    while ((caches[c].busy[n] || homes[1-c].busy[h] != HOME_IDLE ||
            homes[1-c].held_requests.size() != 0) && cycle - start < ZlWait);
    if (caches[c].busy[n] || homes[1-c].busy[h] != HOME_IDLE)
      problem($sformatf("%s of line %h did not end within %0d cycles", what, caches[c].lines[n],
                        ZlWait));
    repeat (200) @(posedge clk);
  endtask

  // Cache c reads a line shared, answers a snoop, upgrades it, writes it and
  // gives its data to an invalidating snoop; then reads a second line to
  // own and writes it back, and a third read is refused by the home.
  task automatic zl_round(input int unsigned c, input int unsigned st);
    int unsigned h;
    int n;
    int home_index;
    h = 1 - c;

    // read shared, snoop shared, upgrade
    n = cv_pick(c, st, $urandom_range(caches[c].lines.size() - 1));
    if (n < 0 || caches[c].state[n] != ST_I) begin
      problem($sformatf("no idle line of stream %0d in cache %0d", st, c));
      return;
    end
    home_index = homes[h].index_of[caches[c].lines[n]];
    zl_arm(caches[c].lines[n]);
    caches[c].issue(n, FOP_RD_SHARED);
    zl_settle(c, n, "RD_SHARED");
    zl_take(0, c, FOP_RD_SHARED, FOP_RD_SHARED, MSG_RD_SHARED);
    zl_take(4, h, FOP_COMP_DATA, FOP_COMP_DATA, MSG_COMP_DATA);
    zl_take(7, c, FOP_COMP_ACK, FOP_COMP_ACK, MSG_COMP_ACK);

    zl_arm(caches[c].lines[n]);
    homes[h].local_write[home_index] = 1'b0;
    homes[h].local_ops++;
    homes[h].send_snoop(home_index, 1'b0);
    zl_settle(c, n, "SNP_SHARED");
    zl_take(8, h, FOP_SNP_SHARED, FOP_SNP_SHARED, MSG_SNP_SHARED);
    zl_take(10, c, FOP_SNP_RSP, FOP_SNP_RSP, MSG_SNP_RSP);

    zl_arm(caches[c].lines[n]);
    caches[c].issue(n, FOP_UPGRADE);
    zl_settle(c, n, "UPGRADE");
    zl_take(2, c, FOP_UPGRADE, FOP_UPGRADE, MSG_UPGRADE);
    zl_take(5, h, FOP_COMP, FOP_COMP, MSG_COMP);
    zl_take(7, c, FOP_COMP_ACK, FOP_COMP_ACK, MSG_COMP_ACK);

    // dirty line given up to an invalidating snoop
    caches[c].store(n);
    zl_arm(caches[c].lines[n]);
    homes[h].local_write[home_index] = 1'b1;
    homes[h].local_ops++;
    homes[h].send_snoop(home_index, 1'b1);
    zl_settle(c, n, "SNP_INV");
    zl_take(9, h, FOP_SNP_INV, FOP_SNP_INV, MSG_SNP_INV);
    zl_take(11, c, FOP_SNP_DATA, FOP_SNP_DATA, MSG_SNP_DATA);

    // read to own, then a writeback timed from its data at the port
    n = cv_pick(c, st, $urandom_range(caches[c].lines.size() - 1));
    if (n < 0 || caches[c].state[n] != ST_I) begin
      problem($sformatf("no second idle line of stream %0d in cache %0d", st, c));
      return;
    end
    zl_arm(caches[c].lines[n]);
    caches[c].issue(n, FOP_RD_UNIQUE);
    zl_settle(c, n, "RD_UNIQUE");
    zl_take(1, c, FOP_RD_UNIQUE, FOP_RD_UNIQUE, MSG_RD_UNIQUE);
    zl_take(4, h, FOP_COMP_DATA, FOP_COMP_DATA, MSG_COMP_DATA);
    zl_take(7, c, FOP_COMP_ACK, FOP_COMP_ACK, MSG_COMP_ACK);

    caches[c].store(n);
    zl_arm(caches[c].lines[n]);
    caches[c].issue(n, FOP_WB);
    zl_settle(c, n, "WB");
    zl_take(3, c, FOP_WB_DATA, FOP_WB, MSG_WB_DATA);
    zl_take(6, h, FOP_COMP, FOP_COMP, MSG_COMP);

    // a read the home refuses
    n = cv_pick(c, st, $urandom_range(caches[c].lines.size() - 1));
    if (n < 0 || caches[c].state[n] != ST_I) begin
      problem($sformatf("no third idle line of stream %0d in cache %0d", st, c));
      return;
    end
    zl_arm(caches[c].lines[n]);
    homes[h].hold_line[caches[c].lines[n]] = 1'b1;
    caches[c].issue(n, FOP_RD_SHARED);
    begin
      longint start;
      start = cycle;
      while (homes[h].held_requests.size() == 0 && cycle - start < ZlWait) @(posedge clk);
      while (homes[h].held_requests.size() > 0) begin
        fab_dat_t item;
        item = homes[h].held_requests.pop_front();
        homes[h].reply(make_msg(FOP_ERR, item.hdr.addr, item.hdr.tag, '0, ST_I, '0), ST_I, '0,
                       1'b0);
      end
      homes[h].hold_line.delete();
    end
    zl_settle(c, n, "refused RD_SHARED");
    zl_take(12, h, FOP_ERR, FOP_ERR, MSG_ERR_RSP);
    zl_armed = 1'b0;
  endtask

  // Both bridges idle, one transaction at a time on lines of both streams
  // from both sockets. The figure of a message excludes the backplane, as
  // if the two PHY ports were joined, and is checked against the budget.
  task automatic test_latency_all();
    string reason;
    string over;
    profile_light();
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].issue_pct = 0;
      caches[s].keep_shared_pct = 100;
      homes[s].snoop_pct = 0;
      homes[s].grant_e_pct = 0;
    end
    foreach (zl_worst[k]) begin
      zl_worst[k] = 0;
      zl_count[k] = 0;
      zl_missing[k] = 0;
    end
    set_straight_all();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    repeat (1_000) @(posedge clk);
    for (int sample = 0; sample < ZlSamples; sample++)
      for (int c = 0; c < NumSockets; c++)
        for (int st = 0; st < NumStreams; st++) zl_round(c, st);

    // SNP_ACK has no die port, so it has no figure of its own here
    $display("zero-load latency, d2b port to the peer's b2d port, budget %0d cycles:", LatencyBudget);
    reason = "";
    over = "";
    for (int k = 0; k < ZlKinds; k++) begin
      $display("  %s %3d cycles worst of %0d, %s", zl_pad(zl_name[k]), zl_worst[k], zl_count[k],
               (zl_count[k] == 0 || zl_missing[k] != 0) ? "not measured" :
               zl_worst[k] > LatencyBudget ? "over" : "within");
      if (zl_count[k] == 0 || zl_missing[k] != 0) begin
        if (reason == "") reason = $sformatf("%s not measured in %0d of %0d samples", zl_name[k],
                                             zl_missing[k], zl_count[k] + zl_missing[k]);
      end else if (zl_worst[k] > LatencyBudget) begin
        over = {over, over == "" ? "" : ", ", $sformatf("%s %0d", zl_name[k], zl_worst[k])};
      end
    end
    if (reason == "" && over != "")
      reason = $sformatf("over the %0d-cycle budget: %s", LatencyBudget, over);
    if (reason != "") problem(reason);
    close_failover('0);
  endtask

  // ===========================================================================
  // Target 2 under a writeback-heavy, saturating load
  // ===========================================================================

  localparam longint      WbHeavyTraffic = 4_000;
  localparam longint      WbHeavyDelay   = 2_000;
  localparam longint      WbHeavyWindow  = 16_000;
  localparam int unsigned WbHeavyOpen    = 1_100;

  // Every die starts more cache operations than one plane carries: random
  // reads, upgrades and writebacks over spread lines, with home snoops.
  // Requests beyond the die's credits wait at the die.
  function automatic void profile_wb_heavy(int unsigned ops);
    int unsigned wb_pct;
    int unsigned upgrade_pct;
    int unsigned open;
    profile_full();
    if (!$value$plusargs("wb_pct=%d", wb_pct)) wb_pct = 100;
    if (!$value$plusargs("upgrade_pct=%d", upgrade_pct)) upgrade_pct = 30;
    if (!$value$plusargs("open=%d", open)) open = WbHeavyOpen;
    for (int s = 0; s < NumSockets; s++) begin
      int unsigned value;
      if ($value$plusargs("snoop_pct=%d", value)) homes[s].snoop_pct = value;
      if ($value$plusargs("keep_owned_pct=%d", value)) caches[s].keep_owned_pct = value;
      if ($value$plusargs("drop_pct=%d", value)) caches[s].drop_pct = value;
      if ($value$plusargs("wb_stream=%d", value)) caches[s].stream_no_wb[1-value] = 1'b1;
    end
    void'($value$plusargs("ops=%d", ops));
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].ops_per_cycle = ops;
      caches[s].max_open = open;
      caches[s].queue_cap = open;
      caches[s].wb_pct = wb_pct;
      caches[s].upgrade_pct = upgrade_pct;
    end
  endfunction

  // Both planes settle, traffic runs, plane dead receives random words in
  // both directions, and the survivor's data slots are counted in each
  // direction from 2,000 cycles after the handoff.
  task automatic test_t2_wb_heavy(input int unsigned dead);
    longint killed;
    longint detected;
    longint handoff;
    reset_full_traffic();
    profile_wb_heavy(6);
    wait_link(2'b11, LinkBound);
    repeat (Settle) @(posedge clk);
    watch = 1'b1;
    traffic(1'b1);
    repeat (WbHeavyTraffic) @(posedge clk);

    failover_arm(dead);
    killed = cycle;
    kill_plane(dead, 1'b0);
    $display("plane %0d killed at %0d, both directions", dead, killed);
    detect_down(dead, detected);
    judge_resume(killed, detected);
    handoff = cycle;
    if (failover_resume_at[0] >= 0 && failover_resume_at[1] >= 0)
      handoff = (failover_resume_at[0] > failover_resume_at[1]) ? failover_resume_at[0] :
                                                                   failover_resume_at[1];
    while (cycle < handoff + WbHeavyDelay) @(posedge clk);
    $display("handoff at %0d, window from %0d", handoff, cycle);
    measure_plane(1 - dead, WbHeavyWindow, FailoverPct, "survivor under writebacks");
    print_occupancy();
    close_failover(FailoverErrors);
  endtask

  // the same load on plane 0 alone, plane 1 disabled
  task automatic test_wb_heavy_one_plane();
    reset_full_traffic();
    profile_wb_heavy(10);
    set_planes(2'b01);
    wait_link(2'b01, LinkBound);
    repeat (Settle) @(posedge clk);
    watch = 1'b1;
    traffic(1'b1);
    repeat (WbHeavyTraffic + WbHeavyDelay) @(posedge clk);
    measure_plane(0, WbHeavyWindow, FailoverPct, "one plane under writebacks");
    print_occupancy();
    close_failover('0);
  endtask
