// =============================================================================
// thc_in_trk_req.sv : request and writeback intake of an in_trk half
// =============================================================================

`include "thc_assert.svh"

// Intake lane 0 allocates in bank 0 when it can and lane 1 in the other bank,
// each read with its acknowledgement reservation in the same bank of the
// half's acknowledgement slice. A writeback from the link takes one bank
// first, bank 1 when it can.
module thc_in_trk_req
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
#(
    parameter int unsigned Stream = 0
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       cleanup_start_i,
    input  logic                                       cleanup_i,
    // link requests and writebacks of the stream
    input  logic       [ RxLanes-1:0]                  link_req_valid_i,
    input  txn_msg_t   [ RxLanes-1:0]                  link_req_i,
    output logic       [ RxLanes-1:0]                  link_req_ready_o,
    input  logic                                       link_wdat_valid_i,
    input  txn_dat_t                                   link_wdat_i,
    output logic                                       link_wdat_ready_o,
    // free entries and buffers
    input  logic       [NumBanks-1:0]                  entry_avail_i,
    input  logic       [NumBanks-1:0][HalfReqRowW-1:0] entry_row_i,
    input  logic                                       buf_avail_i,
    input  logic       [NumBanks-1:0][HalfAckRowW-1:0] ack_row_i,
    input  logic       [NumBanks-1:0]                  ack_avail_i,
    output logic       [NumBanks-1:0]                  ack_reserve_o,
    // allocations
    output logic       [NumBanks-1:0]                  alloc_o,
    output req_alloc_t [NumBanks-1:0]                  alloc_rec_o,
    output logic                                       wb_alloc_o,
    output logic                                       wb_bank_o,
    output wb_line_t                                   wb_line_o,
    output logic                                       wb_idle_o,
    // entries freed, one cycle after their answer
    input  logic       [AnsLanes-1:0]                  done_i,
    input  logic       [AnsLanes-1:0][     OutIdW-1:0] done_requester_i,
    // room in the die request queue for one more cycle of pushes
    input  logic                                       die_req_room_i,
    output logic       [         2:0]                  die_req_alloc_o,
    output logic       [         2:0]                  die_req_push_o,
    output fab_msg_t   [         2:0]                  die_req_o,
    // errors
    output logic                                       err_dup_o,
    output err_info_t                                  err_dup_info_o
);

  logic     [OutTrkEntries-1:0]                  active_q;

  // intake
  txn_msg_t [      RxLanes-1:0]                  in_msg;
  logic     [      RxLanes-1:0]                  in_valid;
  logic     [      RxLanes-1:0]                  in_take;
  logic     [      RxLanes-1:0]                  in_alloc;
  logic     [      RxLanes-1:0]                  in_dup;
  logic     [      RxLanes-1:0][     OutIdW-1:0] in_requester;
  logic     [      RxLanes-1:0]                  in_q;
  logic                                          load;
  logic     [      RxLanes-1:0]                  load_dup;
  logic     [      RxLanes-1:0]                  cand_valid_q;
  txn_msg_t [      RxLanes-1:0]                  cand_msg_q;
  logic     [      RxLanes-1:0]                  cand_dup_q;
  logic     [      RxLanes-1:0]                  in_bank;
  logic     [     NumBanks-1:0]                  req_avail;
  logic     [     NumBanks-1:0]                  bank_req;
  logic     [     NumBanks-1:0]                  bank_lane;
  txn_msg_t [      RxLanes-1:0]                  in_msg_q;
  logic     [      RxLanes-1:0][HalfReqIdxW-1:0] in_entry_q;

  // writebacks
  logic                                          wdat_load;
  logic                                          wdat_held_q;
  logic                                          wdat_dup_q;
  logic                                          wdat_load_dup;
  txn_dat_t                                      wdat;
  logic                                          wdat_bank;
  logic                                          wdat_alloc;
  logic                                          wdat_take;
  logic                                          wdat_dup;
  logic                                          wdat_q;
  fab_msg_t                                      wdat_req_q;

  function automatic fab_tag_t entry_tag(logic [HalfReqRowW-1:0] row, logic bank);
    return FabTagW'({1'(Stream), row, bank});
  endfunction

  // ===========================================================================
  // Request intake
  // ===========================================================================

  // The two oldest requests are loaded into a lookup register with their
  // requester ID bits. A new pair is loaded once every request in the
  // register is taken. The ID bits of requests allocated in the load cycle
  // are forwarded, because the vector only shows them a cycle later.
  always_comb begin
    logic taken_all;
    taken_all = (cand_valid_q & ~in_take) == '0;
    load      = taken_all && !cleanup_i;
    for (int unsigned lane = 0; lane < RxLanes; lane++) begin
      logic [OutIdW-1:0] requester;
      requester = link_req_i[lane].body.id_a[OutIdW-1:0];
      load_dup[lane] = active_q[requester] ||
          (wdat_alloc && wdat.msg.body.id_a[OutIdW-1:0] == requester);
      for (int unsigned other = 0; other < RxLanes; other++) begin
        if (in_alloc[other] && in_requester[other] == requester) begin
          load_dup[lane] = 1'b1;
        end
      end
    end
  end

  assign link_req_ready_o = load ? link_req_valid_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= '0;
    end else if (cleanup_i) begin
      cand_valid_q <= '0;
    end else if (load) begin
      cand_valid_q <= link_req_valid_i;
    end else if (in_take[0]) begin
      cand_valid_q <= {1'b0, cand_valid_q[1]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      cand_msg_q <= link_req_i;
      cand_dup_q <= load_dup;
    end else if (in_take[0]) begin
      cand_msg_q[0] <= cand_msg_q[1];
      cand_dup_q[0] <= cand_dup_q[1];
    end
  end

  // Lane 0 allocates in bank 0 when it can, else in bank 1, and lane 1 takes
  // the other bank. A bank that a writeback takes in this cycle is not free.
  assign req_avail = entry_avail_i & ~({NumBanks{wdat_alloc}} & (NumBanks'(1) << wdat_bank));

  always_comb begin
    logic lane0_go;
    logic lane0_bank;
    in_take    = '0;
    in_alloc   = '0;
    in_dup     = '0;
    lane0_go   = 1'b1;
    lane0_bank = 1'b0;
    for (int unsigned lane = 0; lane < RxLanes; lane++) begin
      logic is_req;
      logic room;
      logic dup;
      logic bank;
      in_msg[lane]       = cand_msg_q[lane];
      in_valid[lane]     = cand_valid_q[lane] && !cleanup_i;
      in_requester[lane] = in_msg[lane].body.id_a[OutIdW-1:0];
      is_req             = in_msg[lane].mtype inside {MSG_RD_SHARED, MSG_RD_UNIQUE, MSG_UPGRADE};
      if (lane == 0) begin
        bank       = !(req_avail[0] && ack_avail_i[0]);
        lane0_bank = bank;
      end else begin
        bank = !lane0_bank;
      end
      in_bank[lane] = bank;
      dup = cand_dup_q[lane];
      if (lane == 1) begin
        dup = dup || (in_valid[0] && in_requester[0] == in_requester[1]);
      end
      room           = req_avail[bank] && ack_avail_i[bank] && die_req_room_i;
      in_dup[lane]   = in_valid[lane] && dup;
      in_alloc[lane] = in_valid[lane] && !dup && is_req && room && lane0_go;
      in_take[lane]  = lane0_go && in_valid[lane] && (dup || !is_req || room);
      lane0_go       = in_take[lane];
    end
  end

  // per bank: the lane that allocates there, or the writeback
  always_comb begin
    bank_req    = '0;
    bank_lane   = '0;
    alloc_o     = '0;
    alloc_rec_o = '0;
    for (int unsigned lane = 0; lane < RxLanes; lane++) begin
      if (in_alloc[lane]) begin
        bank_req[in_bank[lane]]  = 1'b1;
        bank_lane[in_bank[lane]] = 1'(lane);
      end
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      txn_msg_t msg;
      msg                        = in_msg[bank_lane[bank]];
      alloc_rec_o[bank].row      = entry_row_i[bank];
      alloc_rec_o[bank].info.ack = {1'(Stream), ack_row_i[bank], 1'(bank)};
      alloc_o[bank]              = bank_req[bank];
      if (bank_req[bank]) begin
        alloc_rec_o[bank].state          = (msg.mtype == MSG_UPGRADE) ? REQ_UPGRADE : REQ_READ;
        alloc_rec_o[bank].info.requester = msg.body.id_a;
      end else begin
        alloc_rec_o[bank].state          = REQ_WB_HOME;
        alloc_rec_o[bank].info.requester = wdat.msg.body.id_a;
      end
    end
    if (wdat_alloc) begin
      alloc_o[wdat_bank] = 1'b1;
    end
  end

  assign die_req_alloc_o = {wdat_alloc, in_alloc};
  assign ack_reserve_o   = bank_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= '0;
    end else begin
      in_q <= in_alloc;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < RxLanes; lane++) begin
      in_msg_q[lane]   <= in_msg[lane];
      in_entry_q[lane] <= {entry_row_i[in_bank[lane]], in_bank[lane]};
    end
  end

  // ===========================================================================
  // Writebacks from the link
  // ===========================================================================

  // A writeback carries its line, so it is allocated from a register of its
  // own, one a cycle. It waits there for a request entry, a write-data buffer
  // and die request room. Its ID bit is read as it is loaded, with this
  // cycle's allocations forwarded, like the requests.
  // The peer-lost cleanup keeps allocating writebacks, because a line that has
  // reached this side is the only copy of its dirty data. It goes to the home
  // as usual and its COMP is dropped.
  assign wdat_bank = !entry_avail_i[1];
  assign wdat_dup = wdat_held_q && wdat_dup_q;
  assign wdat_alloc = wdat_held_q && !wdat_dup_q && entry_avail_i[wdat_bank] && buf_avail_i &&
      die_req_room_i;
  assign wdat_take = wdat_dup || wdat_alloc;
  assign wdat_load = !wdat_held_q || wdat_take;

  always_comb begin
    logic [OutIdW-1:0] requester;
    requester = link_wdat_i.msg.body.id_a[OutIdW-1:0];
    wdat_load_dup = active_q[requester] || (wdat_alloc && wdat.msg.body.id_a[OutIdW-1:0] == requester);
    for (int unsigned lane = 0; lane < RxLanes; lane++) begin
      if (in_alloc[lane] && in_requester[lane] == requester) begin
        wdat_load_dup = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdat_held_q <= 1'b0;
    end else if (wdat_load) begin
      wdat_held_q <= link_wdat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wdat_load) begin
      wdat       <= link_wdat_i;
      wdat_dup_q <= wdat_load_dup;
    end
  end

  assign link_wdat_ready_o = wdat_load && link_wdat_valid_i;
  assign wb_alloc_o = wdat_alloc;
  assign wb_bank_o = wdat_bank;
  assign wb_line_o = '{state: wdat.msg.body.state, addr: wdat.msg.body.addr, data: wdat.data};
  assign wb_idle_o = !wdat_held_q && !wdat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdat_q <= 1'b0;
    end else begin
      wdat_q <= wdat_alloc;
    end
  end

  always_ff @(posedge clk_i) begin
    wdat_req_q.op     <= FOP_WB;
    wdat_req_q.addr   <= wdat.msg.body.addr;
    wdat_req_q.tag    <= entry_tag(entry_row_i[wdat_bank], wdat_bank);
    wdat_req_q.ack_id <= '0;
    wdat_req_q.state  <= wdat.msg.body.state;
  end

  // ===========================================================================
  // Requester IDs of open entries, for the duplicate check
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else if (cleanup_start_i) begin
      active_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < AnsLanes; lane++) begin
        if (done_i[lane]) begin
          active_q[done_requester_i[lane]] <= 1'b0;
        end
      end
      for (int unsigned lane = 0; lane < RxLanes; lane++) begin
        if (in_alloc[lane]) begin
          active_q[in_requester[lane]] <= 1'b1;
        end
      end
      if (wdat_alloc) begin
        active_q[wdat.msg.body.id_a[OutIdW-1:0]] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Die requests
  // ===========================================================================

  always_comb begin
    die_req_push_o = '0;
    die_req_o      = '0;
    for (int unsigned lane = 0; lane < RxLanes; lane++) begin
      die_req_o[lane].op   = fab_op_of(in_msg_q[lane].mtype);
      die_req_o[lane].addr = in_msg_q[lane].body.addr;
      die_req_o[lane].tag  = entry_tag(in_entry_q[lane][HalfReqIdxW-1:1], in_entry_q[lane][0]);
      die_req_push_o[lane] = in_q[lane];
    end
    die_req_push_o[2] = wdat_q;
    die_req_o[2]      = wdat_req_q;
  end

  // ===========================================================================
  // Errors
  // ===========================================================================

  always_comb begin
    err_dup_o      = |in_dup || wdat_dup;
    err_dup_info_o = '0;
    if (wdat_dup) begin
      err_dup_info_o.stream     = 1'(Stream);
      err_dup_info_o.mtype      = wdat.msg.mtype;
      err_dup_info_o.ctx[9:0]   = wdat.msg.body.id_a;
      err_dup_info_o.ctx[19:16] = wdat.msg.body.epoch;
    end
    for (int lane = RxLanes - 1; lane >= 0; lane--) begin
      if (in_dup[lane]) begin
        err_dup_info_o.stream     = 1'(Stream);
        err_dup_info_o.mtype      = in_msg[lane].mtype;
        err_dup_info_o.ctx[9:0]   = in_msg[lane].body.id_a;
        err_dup_info_o.ctx[19:16] = in_msg[lane].body.epoch;
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `THC_ASSERT(req_wb_bank_own, wdat_alloc |-> !bank_req[wdat_bank], clk_i, rst_ni)
  `THC_ASSERT(req_wb_type, wdat_held_q |-> wdat.msg.mtype == MSG_WB_DATA, clk_i, rst_ni)
  `THC_ASSERT(req_ready_prefix, (link_req_ready_o & (link_req_ready_o + 1'b1)) == '0, clk_i, rst_ni)
  `THC_ASSERT(req_alloc_avail, (alloc_o & ~entry_avail_i) == '0, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(req_valid_known, {link_req_valid_i, link_wdat_valid_i}, clk_i, rst_ni)

endmodule
