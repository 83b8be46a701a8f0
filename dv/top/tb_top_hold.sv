// =============================================================================
// tb_top_hold.sv : tracker hold times and occupancy of one bridge
// =============================================================================

// Bound into the transaction layer of every thc_top of the two-socket bench.
// It watches the ports of the fab_port, out_trk, in_trk, snp_retry and pack
// instances (and the ports of out_trk's banks), follows each transaction by
// its line address, and prints at the end of the throughput runs. It prints
// only and checks nothing. The window is the bench's measuring window, or the
// whole run with +hold_report.
module tb_top_hold
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_out_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  // ===========================================================================
  // Budgets, from the architecture's budget table
  // ===========================================================================

  localparam int unsigned RoundTrip = 192;  // backplane both ways and remote service
  localparam int unsigned Traversal = 16;  // one bridge, one direction
  localparam int unsigned OutHold = 350;  // target-1 mix at 90% of both planes
  localparam int unsigned InReqHold = 90;  // local home latency and pipeline
  localparam int unsigned WrBufHold = 85;  // with the bench's 64-cycle home

  localparam int unsigned NumKinds = 3;
  localparam string KindName[NumKinds] = '{"read", "upgrade", "writeback"};

  // out_trk stages
  localparam int unsigned OsReqAlloc = 0;  // die request to allocation
  localparam int unsigned OsReqSend = 1;  // die request to pack
  localparam int unsigned OsSendAnswer = 2;  // pack to the peer's answer
  localparam int unsigned OsAnswerDeliver = 3;  // answer to die delivery
  localparam int unsigned OsDeliverFree = 4;  // die delivery to entry free
  localparam int unsigned OsGrantLine = 5;  // WB_GRANT at the die to its WB_DATA
  localparam int unsigned OsHold = 6;  // allocation to free
  localparam int unsigned OutStages = 7;
  localparam string OutStageName[OutStages] = '{
      "die request to allocation",
      "die request to link send",
      "link send to peer answer",
      "answer to die delivery",
      "die delivery to entry free",
      "die grant to line",
      "entry hold (allocation to free)"
  };
  localparam int OutStageBudget[OutStages] = '{
      -1, Traversal, RoundTrip + 4 * Traversal, Traversal, -1, -1, OutHold
  };

  // in_trk stages
  localparam int unsigned IsArriveHome = 0;  // link arrival to request at the home
  localparam int unsigned IsHomeAnswer = 1;  // request at the home to its answer
  localparam int unsigned IsAnswerSend = 2;  // home answer to link send
  localparam int unsigned IsHold = 3;  // link arrival to link send
  localparam int unsigned InStages = 4;
  localparam string InStageName[InStages] = '{
      "link arrival to home request",
      "home request to home answer (the bench's home takes 64)",
      "home answer to link send",
      "hold (link arrival to completion sent)"
  };
  localparam int InStageBudget[InStages] = '{Traversal, -1, Traversal, InReqHold};

  // resources sampled every cycle
  localparam int unsigned RsBank0 = 0;
  localparam int unsigned RsBank1 = 1;
  localparam int unsigned RsInReq = 2;
  localparam int unsigned RsWrBuf = 3;
  localparam int unsigned RsSnpId = 4;
  localparam int unsigned RsRetain = 5;
  localparam int unsigned RsWbCredit0 = 6;
  localparam int unsigned RsWbCredit1 = 7;
  localparam int unsigned RsDieRsp = 8;
  localparam int unsigned RsDieDat = 9;
  localparam int unsigned Resources = 10;
  localparam string ResourceName[Resources] = '{
      "out_trk bank 0 entries",
      "out_trk bank 1 entries",
      "in_trk requests (arrival to completion sent)",
      "write-data buffers (line arrival to WB_DATA at the home)",
      "snoops open in snp_retry (die snoop to answer at the home)",
      "retained lines (taken to released)",
      "stream 0 writeback credits (line waiting, none held)",
      "stream 1 writeback credits (line waiting, none held)",
      "die rsp channel credits (none held by the die)",
      "die dat channel credits (none held by the die)"
  };
  localparam int unsigned ResourceSize[Resources] = '{
      BankEntries, BankEntries, InReqEntries, WrBufLines, SnpIds, RetainLines, 1, 1, 1, 1
  };

  typedef struct {
    int unsigned kind;
    longint      req;
    longint      alloc;
    longint      grant;
    longint      line;
    longint      send;
    longint      answer;
    longint      free;
    longint      deliver;
  } out_rec_t;

  typedef struct {
    int unsigned kind;
    longint      arrive;
    longint      home;
    longint      answer;
  } in_rec_t;

  out_rec_t   out_open [line_addr_t];
  in_rec_t    in_open  [line_addr_t];
  longint     buf_open [line_addr_t];
  longint     wb_queued[line_addr_t];
  line_addr_t out_line [NumStreams][BankEntries];

  longint     cycle;
  bit         report;
  bit         forced;
  string      test;

  real        out_sum  [NumKinds][OutStages];
  longint     out_cnt  [NumKinds][OutStages];
  real        in_sum   [NumKinds][InStages];
  longint     in_cnt   [NumKinds][InStages];
  real        buf_sum;
  longint     buf_cnt;
  real        wb_queue_sum;
  longint     wb_queue_cnt;

  int         level    [Resources];
  real        level_sum[Resources];
  int         level_max[Resources];
  longint     full_cnt [Resources];
  longint     samples;

  initial begin
    cycle  = 0;
    forced = $test$plusargs("hold_report");
    if (!$value$plusargs("test=%s", test)) test = "";
    report = forced || test inside {"target1", "target1_both", "even_mix", "even_mix_both",
                                    "t2_wb_flood_p0", "t2_wb_flood_p1"};
    foreach (out_sum[k, s]) begin
      out_sum[k][s] = 0.0;
      out_cnt[k][s] = 0;
    end
    foreach (in_sum[k, s]) begin
      in_sum[k][s] = 0.0;
      in_cnt[k][s] = 0;
    end
    foreach (level[r]) begin
      level[r]     = 0;
      level_sum[r] = 0.0;
      level_max[r] = 0;
      full_cnt[r]  = 0;
    end
    buf_sum      = 0.0;
    wb_queue_sum = 0.0;
    buf_cnt      = 0;
    wb_queue_cnt = 0;
    samples      = 0;
  end

  function automatic bit in_window();
    return forced || tb_top.measuring;
  endfunction

  // ===========================================================================
  // Signals of out_trk's banks, one copy per stream
  // ===========================================================================

  logic     [NumStreams-1:0][1:0]           bank_alloc;
  entry_t   [NumStreams-1:0][1:0]           bank_entry;
  logic     [NumStreams-1:0][1:0][RowW-1:0] bank_row;
  logic     [NumStreams-1:0][1:0]           bank_free;
  fab_msg_t [NumStreams-1:0]                bank_free_rsp;
  logic     [NumStreams-1:0]                bank_link_wb;
  txn_dat_t [NumStreams-1:0]                bank_link_wb_msg;

  assign bank_alloc[0]       = u_out_trk.g_bank[0].u_bank.alloc_i;
  assign bank_alloc[1]       = u_out_trk.g_bank[1].u_bank.alloc_i;
  assign bank_entry[0]       = u_out_trk.g_bank[0].u_bank.alloc_entry_i;
  assign bank_entry[1]       = u_out_trk.g_bank[1].u_bank.alloc_entry_i;
  assign bank_row[0]         = u_out_trk.g_bank[0].u_bank.alloc_row_o;
  assign bank_row[1]         = u_out_trk.g_bank[1].u_bank.alloc_row_o;
  assign bank_free[0]        = u_out_trk.g_bank[0].u_bank.free_valid_o;
  assign bank_free[1]        = u_out_trk.g_bank[1].u_bank.free_valid_o;
  assign bank_free_rsp[0]    = u_out_trk.g_bank[0].u_bank.die_rsp_o[0];
  assign bank_free_rsp[1]    = u_out_trk.g_bank[1].u_bank.die_rsp_o[0];
  assign bank_link_wb[0]     = u_out_trk.g_bank[0].u_bank.link_wb_valid_o;
  assign bank_link_wb[1]     = u_out_trk.g_bank[1].u_bank.link_wb_valid_o;
  assign bank_link_wb_msg[0] = u_out_trk.g_bank[0].u_bank.link_wb_o;
  assign bank_link_wb_msg[1] = u_out_trk.g_bank[1].u_bank.link_wb_o;

  // ===========================================================================
  // Accounting
  // ===========================================================================

  function automatic int unsigned kind_of_op(fab_op_e op);
    return (op == FOP_UPGRADE) ? 1 : (op == FOP_WB) ? 2 : 0;
  endfunction

  function automatic int unsigned kind_of_mtype(msg_type_e mtype);
    return (mtype == MSG_UPGRADE) ? 1 : (mtype == MSG_WB_DATA) ? 2 : 0;
  endfunction

  function automatic void add_out(int unsigned kind, int unsigned stage, longint from, longint to);
    if (from < 0 || to < 0 || !in_window()) return;
    out_sum[kind][stage] += real'(to - from);
    out_cnt[kind][stage]++;
  endfunction

  function automatic void add_in(int unsigned kind, int unsigned stage, longint from, longint to);
    if (from < 0 || to < 0 || !in_window()) return;
    in_sum[kind][stage] += real'(to - from);
    in_cnt[kind][stage]++;
  endfunction

  // An out_trk entry is done once it is freed and its completion has reached
  // the die, in either order.
  function automatic void out_close(line_addr_t addr);
    out_rec_t rec;
    rec = out_open[addr];
    if (rec.free < 0 || rec.deliver < 0) return;
    add_out(rec.kind, OsReqAlloc, rec.req, rec.alloc);
    add_out(rec.kind, OsReqSend, rec.req, rec.send);
    add_out(rec.kind, OsSendAnswer, rec.send, rec.answer);
    add_out(rec.kind, OsAnswerDeliver, rec.answer, rec.deliver);
    add_out(rec.kind, OsDeliverFree, rec.deliver, rec.free);
    add_out(rec.kind, OsGrantLine, rec.grant, rec.line);
    add_out(rec.kind, OsHold, rec.alloc, rec.free);
    out_open.delete(addr);
  endfunction

  function automatic void out_event(line_addr_t addr, string what);
    if (!out_open.exists(addr)) return;
    case (what)
      "alloc":   if (out_open[addr].alloc < 0) out_open[addr].alloc = cycle;
      "grant":   if (out_open[addr].grant < 0) out_open[addr].grant = cycle;
      "line":    if (out_open[addr].line < 0) out_open[addr].line = cycle;
      "send":    if (out_open[addr].send < 0) out_open[addr].send = cycle;
      "answer":  if (out_open[addr].answer < 0) out_open[addr].answer = cycle;
      "free":    if (out_open[addr].free < 0) out_open[addr].free = cycle;
      "deliver": if (out_open[addr].deliver < 0) out_open[addr].deliver = cycle;
      default:   ;
    endcase
    if (what inside {"free", "deliver"}) out_close(addr);
  endfunction

  // An in_trk request is done once its completion goes to the link.
  function automatic void in_close(line_addr_t addr);
    in_rec_t rec;
    if (!in_open.exists(addr)) return;
    rec = in_open[addr];
    add_in(rec.kind, IsArriveHome, rec.arrive, rec.home);
    add_in(rec.kind, IsHomeAnswer, rec.home, rec.answer);
    add_in(rec.kind, IsAnswerSend, rec.answer, cycle);
    add_in(rec.kind, IsHold, rec.arrive, cycle);
    in_open.delete(addr);
    level[RsInReq]--;
    // a home that completes a writeback without its data frees the buffer
    if (buf_open.exists(addr)) begin
      buf_open.delete(addr);
      level[RsWrBuf]--;
    end
  endfunction

  // ===========================================================================
  // Events, sampled at each clock edge
  // ===========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open.delete();
      in_open.delete();
      buf_open.delete();
      wb_queued.delete();
      foreach (level[r]) level[r] = 0;
    end else begin
      cycle++;

      // requests and lines from the die, completions to it
      for (int l = 0; l < ReqLanes; l++) begin
        if (u_fab_port.d2b_req_valid_i[l]) begin
          out_rec_t rec;
          rec = '{kind: kind_of_op(u_fab_port.d2b_req_i[l].op), req: cycle, default: -1};
          out_open[u_fab_port.d2b_req_i[l].addr] = rec;
        end
      end
      for (int l = 0; l < DatLanes; l++) begin
        if (u_fab_port.d2b_dat_valid_i[l]) begin
          fab_msg_t hdr;
          hdr = u_fab_port.d2b_dat_i[l].hdr;
          if (hdr.op == FOP_WB_DATA) out_event(hdr.addr, "line");
          if (hdr.op == FOP_COMP_DATA && in_open.exists(hdr.addr) && in_open[hdr.addr].answer < 0)
            in_open[hdr.addr].answer = cycle;
        end
        if (u_fab_port.b2d_dat_valid_o[l] && u_fab_port.b2d_dat_o[l].hdr.op == FOP_COMP_DATA)
          out_event(u_fab_port.b2d_dat_o[l].hdr.addr, "deliver");
      end
      for (int l = 0; l < RspLanes; l++) begin
        if (u_fab_port.d2b_rsp_valid_i[l] && u_fab_port.d2b_rsp_i[l].op inside {FOP_COMP, FOP_WB_GRANT}) begin
          line_addr_t addr;
          addr = u_fab_port.d2b_rsp_i[l].addr;
          if (in_open.exists(addr) && in_open[addr].answer < 0) in_open[addr].answer = cycle;
        end
        if (u_fab_port.b2d_rsp_valid_o[l]) begin
          if (u_fab_port.b2d_rsp_o[l].op == FOP_WB_GRANT) out_event(u_fab_port.b2d_rsp_o[l].addr, "grant");
          if (u_fab_port.b2d_rsp_o[l].op == FOP_COMP) out_event(u_fab_port.b2d_rsp_o[l].addr, "deliver");
        end
      end

      // out_trk's banks and link ports
      for (int s = 0; s < NumStreams; s++) begin
        for (int p = 0; p < 2; p++) begin
          if (bank_alloc[s][p]) begin
            out_line[s][bank_index(bank_row[s][p], 1'(p))] = bank_entry[s][p].addr;
            out_event(bank_entry[s][p].addr, "alloc");
            level[s]++;
          end
          if (bank_free[s][p]) level[s]--;
        end
        if (bank_free[s][0]) out_event(bank_free_rsp[s].addr, "free");
        if (bank_link_wb[s]) wb_queued[bank_link_wb_msg[s].msg.body.addr] = cycle;
        for (int l = 0; l < TxLanes; l++) begin
          if (u_out_trk.pack_req_valid_o[s][l] && u_out_trk.pack_req_ready_i[s])
            out_event(u_out_trk.pack_req_o[s][l].body.addr, "send");
          if (u_out_trk.pack_wdat_valid_o[s][l] && u_out_trk.pack_wdat_ready_i[s]) begin
            line_addr_t addr;
            addr = u_out_trk.pack_wdat_o[s][l].msg.body.addr;
            out_event(addr, "send");
            if (wb_queued.exists(addr)) begin
              if (in_window()) begin
                wb_queue_sum += real'(cycle - wb_queued[addr]);
                wb_queue_cnt++;
              end
              wb_queued.delete(addr);
            end
          end
        end
        if (u_out_trk.unpack_rsp_valid_i[s][0] && u_out_trk.unpack_rsp_ready_o[s][0])
          out_event(out_line[s][u_out_trk.unpack_rsp_i[s][0].body.id_a[BankIdxW-1:0]], "answer");
        if (u_out_trk.unpack_rdat_valid_i[s] && u_out_trk.unpack_rdat_ready_o[s])
          out_event(out_line[s][u_out_trk.unpack_rdat_i[s].msg.body.id_a[BankIdxW-1:0]], "answer");
      end

      // in_trk: the peer's requests and writebacks
      for (int s = 0; s < NumStreams; s++) begin
        for (int l = 0; l < RxLanes; l++) begin
          if (u_in_trk.unpack_req_valid_i[s][l] && u_in_trk.unpack_req_ready_o[s][l]) begin
            in_rec_t rec;
            rec = '{kind: kind_of_mtype(u_in_trk.unpack_req_i[s][l].mtype), arrive: cycle,
                    default: -1};
            if (!in_open.exists(u_in_trk.unpack_req_i[s][l].body.addr)) level[RsInReq]++;
            in_open[u_in_trk.unpack_req_i[s][l].body.addr] = rec;
          end
        end
        if (u_in_trk.unpack_wdat_valid_i[s] && u_in_trk.unpack_wdat_ready_o[s]) begin
          in_rec_t rec;
          line_addr_t addr;
          addr = u_in_trk.unpack_wdat_i[s].msg.body.addr;
          rec = '{kind: 2, arrive: cycle, default: -1};
          if (!in_open.exists(addr)) level[RsInReq]++;
          if (!buf_open.exists(addr)) level[RsWrBuf]++;
          in_open[addr] = rec;
          buf_open[addr] = cycle;
        end
        for (int l = 0; l < TxLanes; l++) begin
          if (u_in_trk.pack_rdat_valid_o[s][l] && u_in_trk.pack_rdat_ready_i[s] &&
              u_in_trk.pack_rdat_o[s][l].msg.mtype == MSG_COMP_DATA)
            in_close(u_in_trk.pack_rdat_o[s][l].msg.body.addr);
          if (u_in_trk.pack_rsp_valid_o[s][l] && u_in_trk.pack_rsp_ready_i[s] &&
              u_in_trk.pack_rsp_o[s][l].mtype == MSG_COMP)
            in_close(u_in_trk.pack_rsp_o[s][l].body.addr);
        end
      end
      for (int l = 0; l < ReqLanes; l++) begin
        if (u_in_trk.b2d_req_valid_o[l] && u_in_trk.b2d_req_ready_i[l]) begin
          line_addr_t addr;
          addr = u_in_trk.b2d_req_o[l].addr;
          if (in_open.exists(addr) && in_open[addr].home < 0) in_open[addr].home = cycle;
        end
      end
      for (int l = 0; l < DatLanes; l++) begin
        if (u_in_trk.b2d_dat_valid_o[l] && u_in_trk.b2d_dat_ready_i[l] &&
            u_in_trk.b2d_dat_o[l].hdr.op == FOP_WB_DATA) begin
          line_addr_t addr;
          addr = u_in_trk.b2d_dat_o[l].hdr.addr;
          if (buf_open.exists(addr)) begin
            if (in_window()) begin
              buf_sum += real'(cycle - buf_open[addr]);
              buf_cnt++;
            end
            buf_open.delete(addr);
            level[RsWrBuf]--;
          end
        end
      end

      // snoops of local homes, and retained lines
      for (int l = 0; l < SnpLanes; l++) begin
        if (u_snp_retry.snp_valid_i[l] && u_snp_retry.snp_ready_o[l]) level[RsSnpId]++;
      end
      for (int l = 0; l < RspLanes; l++) begin
        if (u_snp_retry.b2d_rsp_valid_o[l] && u_snp_retry.b2d_rsp_ready_i[l]) level[RsSnpId]--;
      end
      for (int l = 0; l < DatLanes; l++) begin
        if (u_snp_retry.b2d_dat_valid_o[l] && u_snp_retry.b2d_dat_ready_i[l]) level[RsSnpId]--;
      end
      level[RsRetain] += $countones(u_in_trk.keep_take_o);
      if (u_in_trk.keep_release_o) level[RsRetain]--;
      if (u_in_trk.keep_flush_o) level[RsRetain] = 0;

      // waits that are states rather than counts
      for (int s = 0; s < NumStreams; s++) begin
        level[RsWbCredit0+s] = int'(u_out_trk.pack_wdat_valid_o[s][0] &&
                                    u_pack.credit_o[s][QcWdat] == '0);
      end
      level[RsDieRsp] = int'(u_fab_port.u_rx_rsp.held_q == '0);
      level[RsDieDat] = int'(u_fab_port.u_rx_dat.held_q == '0);

      if (in_window()) begin
        samples++;
        for (int r = 0; r < Resources; r++) begin
          level_sum[r] += real'(level[r]);
          if (level[r] > level_max[r]) level_max[r] = level[r];
          if (level[r] >= int'(ResourceSize[r])) full_cnt[r]++;
        end
      end
    end
  end

  // ===========================================================================
  // Report
  // ===========================================================================

  function automatic string budget_text(int budget);
    return (budget < 0) ? "" : $sformatf(" (budget %0d)", budget);
  endfunction

  final begin
    if ($test$plusargs("hold_debug")) begin
      int shown;
      shown = 0;
      foreach (in_open[addr]) begin
        if (cycle - in_open[addr].arrive > 5000 && shown < 8) begin
          $display("hold debug %m: in_trk %h kind %0d arrive %0d home %0d answer %0d", addr,
                   in_open[addr].kind, in_open[addr].arrive, in_open[addr].home,
                   in_open[addr].answer);
          shown++;
        end
      end
    end
    if (report && samples > 0) begin
      int    worst;
      real   worst_full;
      $display("hold, %m: %0d cycles in the window", samples);
      for (int k = 0; k < NumKinds; k++) begin
        for (int st = 0; st < OutStages; st++) begin
          if (out_cnt[k][st] == 0) continue;
          $display("hold, %m: out_trk %s, %s: mean %0.1f cycles over %0d%s", KindName[k],
                   OutStageName[st], out_sum[k][st] / real'(out_cnt[k][st]), out_cnt[k][st],
                   budget_text(OutStageBudget[st]));
        end
      end
      for (int k = 0; k < NumKinds; k++) begin
        for (int st = 0; st < InStages; st++) begin
          if (in_cnt[k][st] == 0) continue;
          $display("hold, %m: in_trk %s, %s: mean %0.1f cycles over %0d%s", KindName[k],
                   InStageName[st], in_sum[k][st] / real'(in_cnt[k][st]), in_cnt[k][st],
                   budget_text(InStageBudget[st]));
        end
      end
      if (buf_cnt != 0) begin
        $display("hold, %m: write-data buffer, line arrival to WB_DATA at the home: mean %0.1f cycles over %0d%s",
                 buf_sum / real'(buf_cnt), buf_cnt, budget_text(WrBufHold));
      end
      if (wb_queue_cnt != 0) begin
        $display("hold, %m: writeback line in out_trk's link queue until pack takes it: mean %0.1f cycles over %0d",
                 wb_queue_sum / real'(wb_queue_cnt), wb_queue_cnt);
      end
      worst = 0;
      worst_full = -1.0;
      for (int r = 0; r < Resources; r++) begin
        real full;
        full = 100.0 * real'(full_cnt[r]) / real'(samples);
        if (ResourceSize[r] > 1) begin
          $display("hold, %m: %s: mean %0.1f of %0d, max %0d, full in %0.1f%% of cycles",
                   ResourceName[r], level_sum[r] / real'(samples), ResourceSize[r], level_max[r],
                   full);
        end else begin
          $display("hold, %m: %s: in %0.1f%% of cycles", ResourceName[r], full);
        end
        if (full > worst_full) begin
          worst_full = full;
          worst = r;
        end
      end
      $display("hold, %m: limiting resource: %s (%0.1f%% of cycles)", ResourceName[worst],
               worst_full);
    end
  end

endmodule

bind thc_txn tb_top_hold u_hold (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
