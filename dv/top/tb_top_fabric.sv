// =============================================================================
// tb_top_fabric.sv : die-side fabric model of one socket
// =============================================================================

module tb_top_fabric
  import thc_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int unsigned Socket    = 0,
    parameter int unsigned LineCount = 4096
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,

    output logic     [ReqLanes-1:0]   d2b_req_valid_o,
    output fab_msg_t [ReqLanes-1:0]   d2b_req_o,
    input  logic     [CrdW-1:0]       d2b_req_crd_i,
    output logic     [SnpLanes-1:0]   d2b_snp_valid_o,
    output fab_msg_t [SnpLanes-1:0]   d2b_snp_o,
    input  logic     [CrdW-1:0]       d2b_snp_crd_i,
    output logic     [RspLanes-1:0]   d2b_rsp_valid_o,
    output fab_msg_t [RspLanes-1:0]   d2b_rsp_o,
    input  logic     [CrdW-1:0]       d2b_rsp_crd_i,
    output logic     [DatLanes-1:0]   d2b_dat_valid_o,
    output fab_dat_t [DatLanes-1:0]   d2b_dat_o,
    input  logic     [CrdW-1:0]       d2b_dat_crd_i,

    input  logic     [ReqLanes-1:0]   b2d_req_valid_i,
    input  fab_msg_t [ReqLanes-1:0]   b2d_req_i,
    output logic     [CrdW-1:0]       b2d_req_crd_o,
    input  logic     [SnpLanes-1:0]   b2d_snp_valid_i,
    input  fab_msg_t [SnpLanes-1:0]   b2d_snp_i,
    output logic     [CrdW-1:0]       b2d_snp_crd_o,
    input  logic     [RspLanes-1:0]   b2d_rsp_valid_i,
    input  fab_msg_t [RspLanes-1:0]   b2d_rsp_i,
    output logic     [CrdW-1:0]       b2d_rsp_crd_o,
    input  logic     [DatLanes-1:0]   b2d_dat_valid_i,
    input  fab_dat_t [DatLanes-1:0]   b2d_dat_i,
    output logic     [CrdW-1:0]       b2d_dat_crd_o
);

  top_port  port;
  top_cache cache;
  top_home  home;
  longint   cycle;
  bit       seeded;

  // Snoop answer latency in cycles, drawn per snoop when the maximum is set.
  // They take no initializer, because with one the simulator drew other
  // random streams in every run.
  int unsigned snoop_answer_min;
  int unsigned snoop_answer_max;

  // The same for a WB_GRANT, which reaches the cache after its delay, so
  // its WB_DATA leaves that much later.
  int unsigned grant_answer_min;
  int unsigned grant_answer_max;
  timed_msg_t  held_grants [$];

  // requests taken by the bridge, per stream
  longint unsigned requests_taken [2];

  // the reference model must exist before the homes load their lines
  initial begin
    if (ref_model == null) ref_model = new();
    port  = new(Socket);
    cache = new(Socket, port, LineCount);
    home  = new(Socket, port, LineCount);
    ports[Socket]  = port;
    caches[Socket] = cache;
    homes[Socket]  = home;
    cycle = 0;
    seeded = 1'b0;
  end

  // ===========================================================================
  // Arrivals from the bridge
  // ===========================================================================

  function automatic bit lanes_packed(logic [3:0] valid);
    return (valid & (valid + 4'd1)) == 4'd0;
  endfunction

  function automatic fab_dat_t as_dat(fab_msg_t msg);
    fab_dat_t item;
    item.hdr  = msg;
    item.data = '0;
    return item;
  endfunction

  function automatic void arrive(int unsigned channel, fab_dat_t item);
    // the bridge grants a writeback buffer itself, so no die sent that grant
    port.bridge_sent(channel);
    if (item.hdr.op != FOP_WB_GRANT) ref_model.expect_receive(Socket, item);
    if (channel_of(item.hdr.op) != channel) begin
      ref_model.error($sformatf("bridge %0d: %s on b2d channel %0d", Socket, item.hdr.op.name(),
                                channel));
    end
    if (!(item.hdr.op inside {FOP_COMP, FOP_COMP_DATA, FOP_WB_GRANT}) && item.hdr.ack_id != 0) begin
      ref_model.error($sformatf("bridge %0d: %s with ack_id %h", Socket, item.hdr.op.name(),
                                item.hdr.ack_id));
    end

    case (item.hdr.op)
      FOP_RD_SHARED, FOP_RD_UNIQUE, FOP_UPGRADE, FOP_WB: home.on_request(item);
      FOP_SNP_SHARED, FOP_SNP_INV: begin
        if (snoop_answer_max != 0)
          cache.answer_delay[item.hdr.addr] = $urandom_range(snoop_answer_max, snoop_answer_min);
        cache.on_snoop(item);
      end
      FOP_WB_GRANT: begin
        if (grant_answer_max != 0) hold_grant(item, $urandom_range(grant_answer_max, grant_answer_min));
        else cache.on_response(item);
      end
      FOP_COMP, FOP_COMP_DATA: cache.on_response(item);
      FOP_COMP_ACK: home.on_comp_ack(item);
      FOP_SNP_RSP, FOP_SNP_DATA: home.on_snoop_answer(item);
      FOP_WB_DATA: home.on_wb_data(item);
      FOP_ERR: begin
        if (item.hdr.tag >= SnoopTagBase) home.on_snoop_answer(item);
        else cache.on_response(item);
      end
      default: ref_model.error($sformatf("bridge %0d: opcode %0d", Socket, item.hdr.op));
    endcase

    // response and data are sunk at once; requests and snoops on the hold knob
    port.release_credit(channel);
  endfunction

  // held grants in order of readiness
  function automatic void hold_grant(fab_dat_t item, int unsigned wait_cycles);
    timed_msg_t entry;
    int unsigned at;
    entry.msg = item;
    entry.ready = cycle + wait_cycles;
    at = held_grants.size();
    while (at > 0 && held_grants[at-1].ready > entry.ready) at--;
    held_grants.insert(at, entry);
  endfunction

  // ===========================================================================
  // Cycle
  // ===========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    fab_dat_t out [4];
    int unsigned count;

    // both sockets draw from one seed, so split their streams once
    if (!seeded) begin
      seeded = 1'b1;
      void'($urandom($urandom + Socket * 32'h9E37_79B9));
    end

    if (!rst_ni) begin
      if (port != null) begin
        port.reset();
        cache.reset();
        held_grants.delete();
        home.reset();
      end
      d2b_req_valid_o <= '0;
      d2b_snp_valid_o <= '0;
      d2b_rsp_valid_o <= '0;
      d2b_dat_valid_o <= '0;
      d2b_req_o       <= '0;
      d2b_snp_o       <= '0;
      d2b_rsp_o       <= '0;
      d2b_dat_o       <= '0;
      b2d_req_crd_o   <= '0;
      b2d_snp_crd_o   <= '0;
      b2d_rsp_crd_o   <= '0;
      b2d_dat_crd_o   <= '0;
      if (port != null && port.reset_noise) begin
        d2b_req_valid_o <= '1;
        d2b_snp_valid_o <= '1;
        d2b_rsp_valid_o <= '1;
        d2b_dat_valid_o <= '1;
        d2b_req_o       <= {ReqLanes{port.noise[ChReq].hdr}};
        d2b_snp_o       <= {SnpLanes{port.noise[ChSnp].hdr}};
        d2b_rsp_o       <= {RspLanes{port.noise[ChRsp].hdr}};
        d2b_dat_o       <= {DatLanes{port.noise[ChDat]}};
        b2d_req_crd_o   <= CrdW'(CreditBurst);
        b2d_snp_crd_o   <= CrdW'(CreditBurst);
        b2d_rsp_crd_o   <= CrdW'(CreditBurst);
        b2d_dat_crd_o   <= CrdW'(CreditBurst);
      end
    end else begin
      cycle++;
      port.now = cycle;
      port.tick();

      // credits from the bridge, at most four a cycle
      if (d2b_req_crd_i > CreditBurst || d2b_snp_crd_i > CreditBurst ||
          d2b_rsp_crd_i > CreditBurst || d2b_dat_crd_i > CreditBurst) begin
        ref_model.error($sformatf("bridge %0d returned more than %0d credits in a cycle", Socket,
                                  CreditBurst));
      end
      port.take_credits(ChReq, d2b_req_crd_i);
      port.take_credits(ChSnp, d2b_snp_crd_i);
      port.take_credits(ChRsp, d2b_rsp_crd_i);
      port.take_credits(ChDat, d2b_dat_crd_i);

      // messages from the bridge, lane 0 first
      if (!lanes_packed(4'(b2d_req_valid_i)) || !lanes_packed(4'(b2d_snp_valid_i)) ||
          !lanes_packed(4'(b2d_rsp_valid_i)) || !lanes_packed(4'(b2d_dat_valid_i))) begin
        ref_model.error($sformatf("bridge %0d: b2d valid lanes not packed from lane 0", Socket));
      end
      for (int l = 0; l < ReqLanes; l++) if (b2d_req_valid_i[l]) arrive(ChReq, as_dat(b2d_req_i[l]));
      for (int l = 0; l < SnpLanes; l++) if (b2d_snp_valid_i[l]) arrive(ChSnp, as_dat(b2d_snp_i[l]));
      for (int l = 0; l < RspLanes; l++) if (b2d_rsp_valid_i[l]) arrive(ChRsp, as_dat(b2d_rsp_i[l]));
      for (int l = 0; l < DatLanes; l++) if (b2d_dat_valid_i[l]) arrive(ChDat, b2d_dat_i[l]);

      while (held_grants.size() > 0 && held_grants[0].ready <= cycle)
        cache.on_response(held_grants.pop_front().msg);

      // new traffic
      home.step(SnpLanes);
      cache.step(ReqLanes);

      // d2b messages within the credits held
      count = port.pop_ready(ChReq, ReqLanes, out);
      for (int l = 0; l < count; l++) requests_taken[stream_of(out[l].hdr.addr)]++;
      for (int l = 0; l < ReqLanes; l++) begin
        d2b_req_valid_o[l] <= (l < count);
        d2b_req_o[l]       <= (l < count) ? out[l].hdr : '0;
      end
      count = port.pop_ready(ChSnp, SnpLanes, out);
      for (int l = 0; l < SnpLanes; l++) begin
        d2b_snp_valid_o[l] <= (l < count);
        d2b_snp_o[l]       <= (l < count) ? out[l].hdr : '0;
      end
      count = port.pop_ready(ChRsp, RspLanes, out);
      for (int l = 0; l < RspLanes; l++) begin
        d2b_rsp_valid_o[l] <= (l < count);
        d2b_rsp_o[l]       <= (l < count) ? out[l].hdr : '0;
      end
      count = port.pop_ready(ChDat, DatLanes, out);
      for (int l = 0; l < DatLanes; l++) begin
        d2b_dat_valid_o[l] <= (l < count);
        d2b_dat_o[l]       <= (l < count) ? out[l] : '0;
      end

      // credits back to the bridge
      b2d_req_crd_o <= CrdW'(port.credit_out(ChReq));
      b2d_snp_crd_o <= CrdW'(port.credit_out(ChSnp));
      b2d_rsp_crd_o <= CrdW'(port.credit_out(ChRsp));
      b2d_dat_crd_o <= CrdW'(port.credit_out(ChDat));
    end
  end

endmodule
