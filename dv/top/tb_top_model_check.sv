// =============================================================================
// tb_top_model_check.sv : fabric and reference models against each other
// =============================================================================

// Transaction-level stand-in for the bridge pair, used only to check the
// bench models. It swaps handles as the message flows describe and delays
// every message by a fixed time.
module tb_top_ideal_bridge
  import thc_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int unsigned Delay = 40
) (
    input logic clk_i,
    input logic rst_ni
);

  typedef struct {
    fab_dat_t    msg;
    longint      due;
  } hop_t;

  // per socket port state, indexed by the socket of the die
  int unsigned d2b_owed  [NumSockets][NumChannels];
  int unsigned b2d_held  [NumSockets][NumChannels];
  hop_t        transit   [NumSockets][$];
  fab_dat_t    to_die    [NumSockets][NumChannels][$];
  fab_dat_t    from_die  [NumSockets][NumChannels][$];

  // handle tables of the direction from cache socket c to home socket 1-c
  fab_tag_t    req_tag   [NumSockets][int unsigned];
  fab_op_e     req_op    [NumSockets][int unsigned];
  moesi_e      wb_state  [NumSockets][int unsigned];
  fab_tag_t    ack_home  [NumSockets][int unsigned];
  fab_tag_t    snp_home  [NumSockets][int unsigned];
  fab_dat_t    wb_req    [NumSockets][int unsigned];
  line_data_t  wb_line   [NumSockets][int unsigned];
  fab_dat_t    snp_sent  [NumSockets][int unsigned];
  int unsigned next_id   [NumSockets];
  longint      now;

  // deliberate faults of the stand-in, to show the models catch them
  int unsigned fault;
  int unsigned fault_count;

  function automatic int unsigned new_id(int unsigned socket);
    next_id[socket] = (next_id[socket] + 1) % 4000;
    return next_id[socket] + 1;
  endfunction

  // a message leaves die src; its handles are swapped for die 1-src
  function automatic void forward(int unsigned src, fab_dat_t item);
    fab_dat_t out;
    int unsigned id;
    int unsigned dst;
    hop_t hop;
    dst = 1 - src;
    out = item;
    case (item.hdr.op)
      FOP_RD_SHARED, FOP_RD_UNIQUE, FOP_UPGRADE: begin
        id = new_id(src);
        req_tag[src][id] = item.hdr.tag;
        req_op[src][id] = item.hdr.op;
        out.hdr.tag = id;
      end
      FOP_WB: begin
        // grant a buffer at once; the home sees the WB once the data is here
        fab_dat_t grant;
        id = new_id(src);
        req_tag[src][id] = item.hdr.tag;
        req_op[src][id] = item.hdr.op;
        wb_state[src][id] = moesi_e'(item.hdr.state);
        wb_req[src][id] = item;
        grant = make_msg(FOP_WB_GRANT, item.hdr.addr, item.hdr.tag, id, ST_I, '0);
        hop.msg = grant;
        hop.due = now + Delay;
        transit[src].push_back(hop);
        return;
      end
      FOP_WB_DATA: begin
        // buffer the line and hand the WB to the home
        id = item.hdr.tag;
        wb_line[src][id] = item.data;
        out = wb_req[src][id];
        out.hdr.tag = id;
        wb_req[src].delete(id);
      end
      FOP_COMP_DATA, FOP_COMP: begin
        // home side answers entry tag; the cache sees its own tag
        id = item.hdr.tag;
        out.hdr.tag = req_tag[dst][id];
        if (req_op[dst][id] != FOP_WB) begin
          int unsigned k;
          k = new_id(dst);
          ack_home[dst][k] = item.hdr.ack_id;
          out.hdr.ack_id = k;
        end
        req_tag[dst].delete(id);
        req_op[dst].delete(id);
        wb_line[dst].delete(id);
      end
      FOP_WB_GRANT: begin
        // the home takes the buffered line
        id = item.hdr.tag;
        out = make_msg(FOP_WB_DATA, item.hdr.addr, item.hdr.ack_id, '0, wb_state[dst][id],
                       wb_line[dst][id]);
        hop.msg = out;
        hop.due = now + 2;
        transit[src].push_back(hop);
        return;
      end
      FOP_COMP_ACK: begin
        out.hdr.tag = ack_home[src][item.hdr.tag];
        ack_home[src].delete(item.hdr.tag);
      end
      FOP_SNP_SHARED, FOP_SNP_INV: begin
        id = new_id(src);
        snp_home[dst][id] = item.hdr.tag;
        snp_sent[dst][id] = item;
        out.hdr.tag = id;
      end
      FOP_SNP_RSP, FOP_SNP_DATA: begin
        out.hdr.tag = snp_home[src][item.hdr.tag];

        // an answer without data is lost and the snoop is sent again
        if (fault == 6 && item.hdr.op == FOP_SNP_RSP && $urandom_range(9) == 0) begin
          fab_dat_t again;
          int unsigned second;
          again = snp_sent[src][item.hdr.tag];
          second = new_id(1 - src);
          snp_home[src][second] = out.hdr.tag;
          snp_sent[src][second] = again;
          again.hdr.tag = second;
          hop.msg = again;
          hop.due = now + 2 * Delay;
          transit[src].push_back(hop);
          fault_count++;
          snp_home[src].delete(item.hdr.tag);
          snp_sent[src].delete(item.hdr.tag);
          return;
        end
        snp_home[src].delete(item.hdr.tag);
        snp_sent[src].delete(item.hdr.tag);
      end
      default: ;
    endcase
    hop.msg = out;
    hop.due = now + Delay;
    if (fault != 0 && fault < 6 && now > 2000 && fault_count == 0) begin
      case (fault)
        1: if (out.hdr.op == FOP_COMP_DATA) begin hop.msg.data[7] ^= 1'b1; fault_count++; end
        2: if (out.hdr.op == FOP_COMP_ACK) begin fault_count++; return; end
        3: if (out.hdr.op == FOP_COMP) begin transit[dst].push_back(hop); fault_count++; end
        4: if (out.hdr.op == FOP_SNP_RSP && out.hdr.state == ST_I) begin
             hop.msg.hdr.state = ST_S;
             fault_count++;
           end
        5: if (out.hdr.op == FOP_COMP_DATA && out.hdr.state == ST_S) begin
             hop.msg.hdr.state = ST_E;
             fault_count++;
           end
        default: ;
      endcase
    end
    transit[dst].push_back(hop);
  endfunction

  initial begin
    now = 0;
    fault = 0;
    fault_count = 0;
    void'($value$plusargs("fault=%d", fault));
    foreach (next_id[s]) next_id[s] = 0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSockets; s++) begin
        for (int c = 0; c < NumChannels; c++) begin
          d2b_owed[s][c] = 16;
          b2d_held[s][c] = 0;
        end
      end
    end else begin
      now++;
      for (int s = 0; s < NumSockets; s++) begin
        while (transit[s].size() > 0 && transit[s][0].due <= now) begin
          hop_t hop;
          hop = transit[s].pop_front();
          to_die[s][channel_of(hop.msg.hdr.op)].push_back(hop.msg);
        end
        for (int c = 0; c < NumChannels; c++) begin
          while (from_die[s][c].size() > 0) begin
            forward(s, from_die[s][c].pop_front());
            d2b_owed[s][c]++;
          end
        end
      end
    end
  end

endmodule

module tb_top_model_check;

  import thc_pkg::*;
  import tb_top_pkg::*;

  localparam longint CycleLimit = 60_000;
  localparam longint Traffic    = 20_000;
  localparam longint StallLimit = 5_000;

  logic clk   = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ===========================================================================
  // Die ports
  // ===========================================================================

  logic     [ReqLanes-1:0] d2b_req_valid [NumSockets];
  fab_msg_t [ReqLanes-1:0] d2b_req       [NumSockets];
  logic     [CrdW-1:0]     d2b_req_crd   [NumSockets];
  logic     [SnpLanes-1:0] d2b_snp_valid [NumSockets];
  fab_msg_t [SnpLanes-1:0] d2b_snp       [NumSockets];
  logic     [CrdW-1:0]     d2b_snp_crd   [NumSockets];
  logic     [RspLanes-1:0] d2b_rsp_valid [NumSockets];
  fab_msg_t [RspLanes-1:0] d2b_rsp       [NumSockets];
  logic     [CrdW-1:0]     d2b_rsp_crd   [NumSockets];
  logic     [DatLanes-1:0] d2b_dat_valid [NumSockets];
  fab_dat_t [DatLanes-1:0] d2b_dat       [NumSockets];
  logic     [CrdW-1:0]     d2b_dat_crd   [NumSockets];
  logic     [ReqLanes-1:0] b2d_req_valid [NumSockets];
  fab_msg_t [ReqLanes-1:0] b2d_req       [NumSockets];
  logic     [CrdW-1:0]     b2d_req_crd   [NumSockets];
  logic     [SnpLanes-1:0] b2d_snp_valid [NumSockets];
  fab_msg_t [SnpLanes-1:0] b2d_snp       [NumSockets];
  logic     [CrdW-1:0]     b2d_snp_crd   [NumSockets];
  logic     [RspLanes-1:0] b2d_rsp_valid [NumSockets];
  fab_msg_t [RspLanes-1:0] b2d_rsp       [NumSockets];
  logic     [CrdW-1:0]     b2d_rsp_crd   [NumSockets];
  logic     [DatLanes-1:0] b2d_dat_valid [NumSockets];
  fab_dat_t [DatLanes-1:0] b2d_dat       [NumSockets];
  logic     [CrdW-1:0]     b2d_dat_crd   [NumSockets];

  for (genvar s = 0; s < NumSockets; s++) begin : g_socket
    tb_top_fabric #(
        .Socket   (s),
        .LineCount(512)
    ) u_fabric (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .d2b_req_valid_o(d2b_req_valid[s]),
        .d2b_req_o      (d2b_req[s]),
        .d2b_req_crd_i  (d2b_req_crd[s]),
        .d2b_snp_valid_o(d2b_snp_valid[s]),
        .d2b_snp_o      (d2b_snp[s]),
        .d2b_snp_crd_i  (d2b_snp_crd[s]),
        .d2b_rsp_valid_o(d2b_rsp_valid[s]),
        .d2b_rsp_o      (d2b_rsp[s]),
        .d2b_rsp_crd_i  (d2b_rsp_crd[s]),
        .d2b_dat_valid_o(d2b_dat_valid[s]),
        .d2b_dat_o      (d2b_dat[s]),
        .d2b_dat_crd_i  (d2b_dat_crd[s]),
        .b2d_req_valid_i(b2d_req_valid[s]),
        .b2d_req_i      (b2d_req[s]),
        .b2d_req_crd_o  (b2d_req_crd[s]),
        .b2d_snp_valid_i(b2d_snp_valid[s]),
        .b2d_snp_i      (b2d_snp[s]),
        .b2d_snp_crd_o  (b2d_snp_crd[s]),
        .b2d_rsp_valid_i(b2d_rsp_valid[s]),
        .b2d_rsp_i      (b2d_rsp[s]),
        .b2d_rsp_crd_o  (b2d_rsp_crd[s]),
        .b2d_dat_valid_i(b2d_dat_valid[s]),
        .b2d_dat_i      (b2d_dat[s]),
        .b2d_dat_crd_o  (b2d_dat_crd[s])
    );
  end

  tb_top_ideal_bridge u_bridge (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  // ===========================================================================
  // Port glue between the fabrics and the stand-in
  // ===========================================================================

  function automatic int unsigned take(inout int unsigned owed);
    int unsigned count;
    count = (owed > CreditBurst) ? CreditBurst : owed;
    owed -= count;
    return count;
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < NumSockets; s++) begin
      int unsigned count;

      // die to stand-in
      if (rst_n) begin
        for (int l = 0; l < ReqLanes; l++) if (d2b_req_valid[s][l]) u_bridge.from_die[s][ChReq].push_back('{hdr: d2b_req[s][l], data: '0});
        for (int l = 0; l < SnpLanes; l++) if (d2b_snp_valid[s][l]) u_bridge.from_die[s][ChSnp].push_back('{hdr: d2b_snp[s][l], data: '0});
        for (int l = 0; l < RspLanes; l++) if (d2b_rsp_valid[s][l]) u_bridge.from_die[s][ChRsp].push_back('{hdr: d2b_rsp[s][l], data: '0});
        for (int l = 0; l < DatLanes; l++) if (d2b_dat_valid[s][l]) u_bridge.from_die[s][ChDat].push_back(d2b_dat[s][l]);
        u_bridge.b2d_held[s][ChReq] += b2d_req_crd[s];
        u_bridge.b2d_held[s][ChSnp] += b2d_snp_crd[s];
        u_bridge.b2d_held[s][ChRsp] += b2d_rsp_crd[s];
        u_bridge.b2d_held[s][ChDat] += b2d_dat_crd[s];
      end

      d2b_req_crd[s] <= rst_n ? CrdW'(take(u_bridge.d2b_owed[s][ChReq])) : '0;
      d2b_snp_crd[s] <= rst_n ? CrdW'(take(u_bridge.d2b_owed[s][ChSnp])) : '0;
      d2b_rsp_crd[s] <= rst_n ? CrdW'(take(u_bridge.d2b_owed[s][ChRsp])) : '0;
      d2b_dat_crd[s] <= rst_n ? CrdW'(take(u_bridge.d2b_owed[s][ChDat])) : '0;

      // stand-in to die within the die's credits
      for (int l = 0; l < ReqLanes; l++) begin
        count = rst_n && u_bridge.b2d_held[s][ChReq] > 0 && u_bridge.to_die[s][ChReq].size() > 0;
        b2d_req_valid[s][l] <= count;
        b2d_req[s][l] <= count ? u_bridge.to_die[s][ChReq].pop_front().hdr : '0;
        if (count) u_bridge.b2d_held[s][ChReq]--;
      end
      for (int l = 0; l < SnpLanes; l++) begin
        count = rst_n && u_bridge.b2d_held[s][ChSnp] > 0 && u_bridge.to_die[s][ChSnp].size() > 0;
        b2d_snp_valid[s][l] <= count;
        b2d_snp[s][l] <= count ? u_bridge.to_die[s][ChSnp].pop_front().hdr : '0;
        if (count) u_bridge.b2d_held[s][ChSnp]--;
      end
      for (int l = 0; l < RspLanes; l++) begin
        count = rst_n && u_bridge.b2d_held[s][ChRsp] > 0 && u_bridge.to_die[s][ChRsp].size() > 0;
        b2d_rsp_valid[s][l] <= count;
        b2d_rsp[s][l] <= count ? u_bridge.to_die[s][ChRsp].pop_front().hdr : '0;
        if (count) u_bridge.b2d_held[s][ChRsp]--;
      end
      for (int l = 0; l < DatLanes; l++) begin
        count = rst_n && u_bridge.b2d_held[s][ChDat] > 0 && u_bridge.to_die[s][ChDat].size() > 0;
        b2d_dat_valid[s][l] <= count;
        b2d_dat[s][l] <= count ? u_bridge.to_die[s][ChDat].pop_front() : '0;
        if (count) u_bridge.b2d_held[s][ChDat]--;
      end
    end
    if (ref_model != null) ref_model.cycle++;
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  function automatic int unsigned open_total();
    return caches[0].open_count + caches[1].open_count + homes[0].open_count() +
           homes[1].open_count() + ref_model.in_flight;
  endfunction

  initial begin
    string reason;
    longint waited;
    reason = "";

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    ports[0].hold_pct[ChReq] = 30;
    ports[1].hold_pct[ChSnp] = 30;
    homes[1].snoop_first = $test$plusargs("snoop_first");
    if ($test$plusargs("even")) begin
      for (int s = 0; s < NumSockets; s++) begin
        caches[s].read_unique_pct = 0;
        caches[s].upgrade_pct = 50;
        caches[s].drop_pct = 0;
        caches[s].wb_pct = 100;
        caches[s].keep_shared_pct = 100;
        homes[s].clean_snoops = 1'b1;
        homes[s].clean_inv_pct = 0;
        homes[s].grant_e_pct = 0;
        homes[s].snoop_pct = 30;
      end
    end
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].enabled = 1'b1;
      homes[s].enabled  = 1'b1;
    end

    repeat (Traffic) @(posedge clk);
    for (int s = 0; s < NumSockets; s++) begin
      caches[s].enabled = 1'b0;
      homes[s].enabled  = 1'b0;
    end

    waited = 0;
    while (open_total() != 0 && waited < CycleLimit) begin
      @(posedge clk);
      waited++;
      if (ref_model.cycle - ref_model.last_progress > StallLimit) break;
    end
    if (open_total() != 0) begin
      reason = $sformatf("%0d transactions still open after the drain (caches %0d %0d, homes %0d %0d, in flight %0d)",
                         open_total(), caches[0].open_count, caches[1].open_count,
                         homes[0].open_count(), homes[1].open_count(), ref_model.in_flight);
      ref_model.report_flight(10);
    end

    for (int s = 0; s < NumSockets; s++) begin
      $display("socket %0d: reads %0d/%0d upgrades %0d wbs %0d snoops %0d (data %0d) stale wbs %0d",
               s, caches[s].done[0] + caches[s].done[1], caches[s].issued[0] + caches[s].issued[1],
               caches[s].done[2], caches[s].done[3], homes[s].snoops_sent,
               caches[1-s].snoop_data, homes[s].stale_wbs);
    end
    $display("reads held for a snoop %0d, snoops sent twice %0d, seen again %0d",
             homes[1].blocked_reads, u_bridge.fault_count, ref_model.retries_seen);
    $display("messages matched %0d, value checks %0d, writes %0d", ref_model.matched_count,
             ref_model.value_checks, ref_model.writes);
    if (ref_model.completions < 1000) reason = "fewer than 1000 completions";
    if (ref_model.errors != 0) reason = ref_model.first_error;
    if (reason == "") begin
      $display("PASS model_check");
    end else begin
      $display("FAIL model_check: %s", reason);
      $error("model check failed");
    end
    $finish;
  end

endmodule
