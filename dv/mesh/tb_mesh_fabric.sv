// =============================================================================
// tb_mesh_fabric.sv : die-side fabric of one socket, two bridges
// =============================================================================

module tb_mesh_fabric
  import thc_pkg::*;
  import tb_mesh_pkg::*;
#(
    parameter int unsigned Socket    = 0,
    parameter int unsigned LineCount = 4096
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,

    output logic     [ReqLanes-1:0]   d2b_req_valid_o [NumPeers],
    output fab_msg_t [ReqLanes-1:0]   d2b_req_o       [NumPeers],
    input  logic     [CrdW-1:0]       d2b_req_crd_i   [NumPeers],
    output logic     [SnpLanes-1:0]   d2b_snp_valid_o [NumPeers],
    output fab_msg_t [SnpLanes-1:0]   d2b_snp_o       [NumPeers],
    input  logic     [CrdW-1:0]       d2b_snp_crd_i   [NumPeers],
    output logic     [RspLanes-1:0]   d2b_rsp_valid_o [NumPeers],
    output fab_msg_t [RspLanes-1:0]   d2b_rsp_o       [NumPeers],
    input  logic     [CrdW-1:0]       d2b_rsp_crd_i   [NumPeers],
    output logic     [DatLanes-1:0]   d2b_dat_valid_o [NumPeers],
    output fab_dat_t [DatLanes-1:0]   d2b_dat_o       [NumPeers],
    input  logic     [CrdW-1:0]       d2b_dat_crd_i   [NumPeers],

    input  logic     [ReqLanes-1:0]   b2d_req_valid_i [NumPeers],
    input  fab_msg_t [ReqLanes-1:0]   b2d_req_i       [NumPeers],
    output logic     [CrdW-1:0]       b2d_req_crd_o   [NumPeers],
    input  logic     [SnpLanes-1:0]   b2d_snp_valid_i [NumPeers],
    input  fab_msg_t [SnpLanes-1:0]   b2d_snp_i       [NumPeers],
    output logic     [CrdW-1:0]       b2d_snp_crd_o   [NumPeers],
    input  logic     [RspLanes-1:0]   b2d_rsp_valid_i [NumPeers],
    input  fab_msg_t [RspLanes-1:0]   b2d_rsp_i       [NumPeers],
    output logic     [CrdW-1:0]       b2d_rsp_crd_o   [NumPeers],
    input  logic     [DatLanes-1:0]   b2d_dat_valid_i [NumPeers],
    input  fab_dat_t [DatLanes-1:0]   b2d_dat_i       [NumPeers],
    output logic     [CrdW-1:0]       b2d_dat_crd_o   [NumPeers]
);

  mesh_port  port [NumPeers];
  mesh_cache cache;
  mesh_home  home;
  longint    cycle;
  bit        seeded;

  // the reference model must exist before the homes load their lines
  initial begin
    if (ref_model == null) ref_model = new();
    for (int p = 0; p < NumPeers; p++) begin
      port[p] = new(Socket, peer_of(Socket, p));
      ports[Socket][p] = port[p];
    end
    cache = new(Socket, port[0], port[1], LineCount);
    home  = new(Socket, port[0], port[1], LineCount);
    caches[Socket] = cache;
    homes[Socket]  = home;
    cycle = 0;
    seeded = 1'b0;
  end

  // ===========================================================================
  // Arrivals from a bridge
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

  function automatic void arrive(int unsigned slot, int unsigned channel, fab_dat_t item);
    int unsigned peer;
    peer = peer_of(Socket, slot);
    port[slot].bridge_sent(channel);
    if (corrupt_at != 0 && item.hdr.op == FOP_COMP_DATA && ++corrupt_seen == corrupt_at) begin
      item.data[0] = ~item.data[0];
      corrupt_line = item.hdr.addr;
    end

    // the bridge grants a writeback buffer itself, so no die sent that grant
    if (item.hdr.op != FOP_WB_GRANT) ref_model.expect_receive(peer, Socket, item);
    if (channel_of(item.hdr.op) != channel) begin
      ref_model.error($sformatf("bridge %0d-%0d: %s on b2d channel %0d", Socket, peer,
                                item.hdr.op.name(), channel));
    end
    if (!(item.hdr.op inside {FOP_COMP, FOP_COMP_DATA, FOP_WB_GRANT}) && item.hdr.ack_id != 0) begin
      ref_model.error($sformatf("bridge %0d-%0d: %s with ack_id %h", Socket, peer,
                                item.hdr.op.name(), item.hdr.ack_id));
    end

    // a line's home is fixed by its address, so every message must come
    // through the bridge toward the other side of its transaction
    case (item.hdr.op)
      FOP_RD_SHARED, FOP_RD_UNIQUE, FOP_UPGRADE, FOP_WB, FOP_COMP_ACK, FOP_SNP_RSP, FOP_SNP_DATA,
      FOP_WB_DATA: begin
        if (home_of(item.hdr.addr) != Socket) begin
          ref_model.error($sformatf("bridge %0d-%0d: %s for line %h homed on %0d", Socket, peer,
                                    item.hdr.op.name(), item.hdr.addr, home_of(item.hdr.addr)));
          port[slot].release_credit(channel);
          return;
        end
      end
      FOP_SNP_SHARED, FOP_SNP_INV, FOP_COMP, FOP_COMP_DATA, FOP_WB_GRANT: begin
        if (home_of(item.hdr.addr) != peer) begin
          ref_model.error($sformatf("bridge %0d-%0d: %s for line %h homed on %0d", Socket, peer,
                                    item.hdr.op.name(), item.hdr.addr, home_of(item.hdr.addr)));
          port[slot].release_credit(channel);
          return;
        end
      end
      default: ;
    endcase

    case (item.hdr.op)
      FOP_RD_SHARED, FOP_RD_UNIQUE, FOP_UPGRADE, FOP_WB: home.on_request(slot, item);
      FOP_SNP_SHARED, FOP_SNP_INV: cache.on_snoop(slot, item);
      FOP_COMP, FOP_WB_GRANT, FOP_COMP_DATA: cache.on_response(slot, item);
      FOP_COMP_ACK: home.on_comp_ack(slot, item);
      FOP_SNP_RSP, FOP_SNP_DATA: home.on_snoop_answer(slot, item);
      FOP_WB_DATA: home.on_wb_data(slot, item);
      FOP_ERR: begin
        if (item.hdr.tag >= SnoopTagBase) home.on_snoop_answer(slot, item);
        else cache.on_response(slot, item);
      end
      default: ref_model.error($sformatf("bridge %0d-%0d: opcode %0d", Socket, peer,
                                         item.hdr.op));
    endcase
    port[slot].release_credit(channel);
  endfunction

  // ===========================================================================
  // Cycle
  // ===========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    fab_dat_t out [4];
    int unsigned count;

    // all sockets draw from one seed, so split their streams once
    if (!seeded) begin
      seeded = 1'b1;
      void'($urandom($urandom + Socket * 32'h9E37_79B9));
    end

    if (!rst_ni) begin
      if (cache != null) begin
        for (int p = 0; p < NumPeers; p++) port[p].reset();
        cache.reset();
        home.reset();
      end
      for (int p = 0; p < NumPeers; p++) begin
        d2b_req_valid_o[p] <= '0;
        d2b_snp_valid_o[p] <= '0;
        d2b_rsp_valid_o[p] <= '0;
        d2b_dat_valid_o[p] <= '0;
        d2b_req_o[p]       <= '0;
        d2b_snp_o[p]       <= '0;
        d2b_rsp_o[p]       <= '0;
        d2b_dat_o[p]       <= '0;
        b2d_req_crd_o[p]   <= '0;
        b2d_snp_crd_o[p]   <= '0;
        b2d_rsp_crd_o[p]   <= '0;
        b2d_dat_crd_o[p]   <= '0;
      end
    end else begin
      cycle++;
      for (int p = 0; p < NumPeers; p++) begin
        port[p].now = cycle;
        port[p].tick();

        if (d2b_req_crd_i[p] > CreditBurst || d2b_snp_crd_i[p] > CreditBurst ||
            d2b_rsp_crd_i[p] > CreditBurst || d2b_dat_crd_i[p] > CreditBurst) begin
          ref_model.error($sformatf("bridge %0d-%0d returned more than %0d credits in a cycle",
                                    Socket, peer_of(Socket, p), CreditBurst));
        end
        port[p].take_credits(ChReq, d2b_req_crd_i[p]);
        port[p].take_credits(ChSnp, d2b_snp_crd_i[p]);
        port[p].take_credits(ChRsp, d2b_rsp_crd_i[p]);
        port[p].take_credits(ChDat, d2b_dat_crd_i[p]);

        if (!lanes_packed(4'(b2d_req_valid_i[p])) || !lanes_packed(4'(b2d_snp_valid_i[p])) ||
            !lanes_packed(4'(b2d_rsp_valid_i[p])) || !lanes_packed(4'(b2d_dat_valid_i[p]))) begin
          ref_model.error($sformatf("bridge %0d-%0d: b2d valid lanes not packed from lane 0",
                                    Socket, peer_of(Socket, p)));
        end
        for (int l = 0; l < ReqLanes; l++)
          if (b2d_req_valid_i[p][l]) arrive(p, ChReq, as_dat(b2d_req_i[p][l]));
        for (int l = 0; l < SnpLanes; l++)
          if (b2d_snp_valid_i[p][l]) arrive(p, ChSnp, as_dat(b2d_snp_i[p][l]));
        for (int l = 0; l < RspLanes; l++)
          if (b2d_rsp_valid_i[p][l]) arrive(p, ChRsp, as_dat(b2d_rsp_i[p][l]));
        for (int l = 0; l < DatLanes; l++)
          if (b2d_dat_valid_i[p][l]) arrive(p, ChDat, b2d_dat_i[p][l]);
      end

      // new traffic
      home.step(SnpLanes);
      cache.step(ReqLanes);

      // d2b messages within the credits held, then credits back
      for (int p = 0; p < NumPeers; p++) begin
        count = port[p].pop_ready(ChReq, ReqLanes, out);
        for (int l = 0; l < ReqLanes; l++) begin
          d2b_req_valid_o[p][l] <= (l < count);
          d2b_req_o[p][l]       <= (l < count) ? out[l].hdr : '0;
        end
        count = port[p].pop_ready(ChSnp, SnpLanes, out);
        for (int l = 0; l < SnpLanes; l++) begin
          d2b_snp_valid_o[p][l] <= (l < count);
          d2b_snp_o[p][l]       <= (l < count) ? out[l].hdr : '0;
        end
        count = port[p].pop_ready(ChRsp, RspLanes, out);
        for (int l = 0; l < RspLanes; l++) begin
          d2b_rsp_valid_o[p][l] <= (l < count);
          d2b_rsp_o[p][l]       <= (l < count) ? out[l].hdr : '0;
        end
        count = port[p].pop_ready(ChDat, DatLanes, out);
        for (int l = 0; l < DatLanes; l++) begin
          d2b_dat_valid_o[p][l] <= (l < count);
          d2b_dat_o[p][l]       <= (l < count) ? out[l] : '0;
        end

        b2d_req_crd_o[p] <= CrdW'(port[p].credit_out(ChReq));
        b2d_snp_crd_o[p] <= CrdW'(port[p].credit_out(ChSnp));
        b2d_rsp_crd_o[p] <= CrdW'(port[p].credit_out(ChRsp));
        b2d_dat_crd_o[p] <= CrdW'(port[p].credit_out(ChDat));
      end
    end
  end

endmodule
