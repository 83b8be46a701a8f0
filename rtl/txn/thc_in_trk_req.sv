// =============================================================================
// thc_in_trk_req.sv : in_trk request section and write buffers
// =============================================================================

`include "thc_assert.svh"

// Request entry j is {row, bank}. A writeback from the link takes one bank
// first, bank 1 when it can. Intake lane 0 allocates in bank 0 when it can
// and lane 1 in the other bank, each read with its acknowledgement
// reservation in the same bank of the acknowledgement table. The die answers
// reach this section on two lanes whose tags never share a bank, so the info
// RAMs see one read per bank.
module thc_in_trk_req
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  epoch_t                                    epoch_i,
    input  logic                                      cleanup_start_i,
    input  logic                                      cleanup_i,
    // link requests and writebacks
    input  logic      [  NumStreams-1:0][RxLanes-1:0] link_req_valid_i,
    input  txn_msg_t  [  NumStreams-1:0][RxLanes-1:0] link_req_i,
    output logic      [  NumStreams-1:0][RxLanes-1:0] link_req_ready_o,
    input  logic      [  NumStreams-1:0]              link_wdat_valid_i,
    input  txn_dat_t  [  NumStreams-1:0]              link_wdat_i,
    output logic      [  NumStreams-1:0]              link_wdat_ready_o,
    // die answers, tags in different banks
    input  logic      [    NumBanks-1:0]              die_valid_i,
    input  fab_dat_t  [    NumBanks-1:0]              die_i,
    // room in the output queues for one more cycle of pushes
    input  logic                                      die_req_room_i,
    // allocations of this cycle, the die request pushes of the next
    output logic      [             2:0]              die_req_alloc_o,
    // acknowledgement table
    input  logic      [    NumBanks-1:0]              ack_avail_i,
    input  logic      [    NumBanks-1:0][AckRowW-1:0] ack_row_i,
    output logic      [    NumBanks-1:0]              ack_reserve_o,
    output logic      [    NumBanks-1:0]              ack_own_o,
    output logic      [    NumBanks-1:0][AckRowW-1:0] ack_own_row_o,
    output ack_rec_t  [    NumBanks-1:0]              ack_own_rec_o,
    output logic      [    NumBanks-1:0]              ack_release_o,
    output logic      [    NumBanks-1:0][AckRowW-1:0] ack_release_row_o,
    // pushes, one cycle after the decision
    output logic      [             2:0]              die_req_push_o,
    output fab_msg_t  [             2:0]              die_req_o,
    output logic                                      die_dat_push_o,
    output fab_dat_t                                  die_dat_o,
    output logic      [    NumBanks-1:0]              die_ack_push_o,
    output fab_msg_t  [    NumBanks-1:0]              die_ack_o,
    output logic      [             3:0]              link_rsp_push_o,
    output logic      [             3:0]              link_rsp_stream_o,
    output txn_msg_t  [             3:0]              link_rsp_o,
    output logic      [    NumBanks-1:0]              link_rdat_push_o,
    output logic      [    NumBanks-1:0]              link_rdat_stream_o,
    output txn_dat_t  [    NumBanks-1:0]              link_rdat_o,
    // status
    output logic      [InReqEntries-1:0]              old_o,
    output logic                                      empty_o,
    // errors
    output logic                                      err_dup_o,
    output err_info_t                                 err_dup_info_o,
    output logic                                      err_unknown_o,
    output err_info_t                                 err_unknown_info_o
);

  typedef enum logic [2:0] {
    ACT_NONE      = 3'd0,
    ACT_COMP_DATA = 3'd1,
    ACT_COMP_UPG  = 3'd2,
    ACT_COMP_WB   = 3'd3,
    ACT_GRANT     = 3'd4,
    ACT_ERR_READ  = 3'd5,
    ACT_ERR_WB    = 3'd6
  } act_e;

  typedef struct packed {
    logic     stream;
    fab_dat_t msg;
  } answer_t;

  // entries that the die answer actions free
  function automatic logic [NumBanks-1:0][ReqRows-1:0] act_frees(
      act_e [NumBanks-1:0] lane_act, logic [NumBanks-1:0] bank,
      logic [NumBanks-1:0][ReqRowW-1:0] row);
    logic [NumBanks-1:0][ReqRows-1:0] frees;
    frees = '0;
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      if (lane_act[lane] inside {ACT_COMP_DATA, ACT_COMP_UPG, ACT_COMP_WB, ACT_ERR_READ, ACT_ERR_WB})
      begin
        frees[bank[lane]][row[lane]] = 1'b1;
      end
    end
    return frees;
  endfunction

  // entry state in flops
  req_state_e [     NumBanks-1:0][ReqRows-1:0]             state_q;
  logic       [     NumBanks-1:0][ReqRows-1:0]             stream_q;
  epoch_t     [     NumBanks-1:0][ReqRows-1:0]             epoch_q;
  logic       [     NumBanks-1:0][ReqRows-1:0][WrBufW-1:0] buf_q;
  logic       [OutTrkEntries-1:0]                          active_q;

  // free lists
  logic       [     NumBanks-1:0]                          entry_avail;
  logic       [     NumBanks-1:0][ReqRowW-1:0]             entry_row;
  logic       [     NumBanks-1:0]                          entry_take;
  logic       [     NumBanks-1:0][ReqRows-1:0]             entry_free;
  logic       [     NumBanks-1:0][ReqRows-1:0]             entry_done;
  logic       [     NumBanks-1:0][ReqRows-1:0]             entry_grant;
  logic       [     NumBanks-1:0]                          req_avail;
  logic       [     NumBanks-1:0]                          entry_empty;
  logic                                                    buf_avail;
  logic       [       WrBufW-1:0]                          buf_index;
  logic                                                    buf_take;
  logic       [   WrBufLines-1:0]                          buf_free;
  logic                                                    buf_empty;

  // intake
  logic                                                    pick_q;
  logic                                                    pick;
  txn_msg_t   [      RxLanes-1:0]                          in_msg;
  logic       [      RxLanes-1:0]                          in_valid;
  logic       [      RxLanes-1:0]                          in_take;
  logic       [      RxLanes-1:0]                          in_alloc;
  logic       [      RxLanes-1:0]                          in_dup;
  logic       [      RxLanes-1:0][ OutIdW-1:0]             in_requester;
  logic       [      RxLanes-1:0]                          in_q;
  logic                                                    load;
  logic       [      RxLanes-1:0]                          load_dup;
  logic       [      RxLanes-1:0]                          cand_valid_q;
  txn_msg_t   [      RxLanes-1:0]                          cand_msg_q;
  logic       [      RxLanes-1:0]                          cand_dup_q;
  logic                                                    cand_stream_q;
  logic       [      RxLanes-1:0]                          in_bank;
  logic       [     NumBanks-1:0]                          bank_alloc;
  logic       [     NumBanks-1:0]                          bank_req;
  logic       [     NumBanks-1:0]                          bank_lane;
  txn_msg_t   [      RxLanes-1:0]                          in_msg_q;
  logic       [      RxLanes-1:0][ReqIdxW-1:0]             in_entry_q;

  // writebacks
  logic                                                    wdat_pick_q;
  logic                                                    wdat_pick;
  logic                                                    wdat_load;
  logic                                                    wdat_held_q;
  logic                                                    wdat_dup_q;
  logic                                                    wdat_load_dup;
  txn_dat_t                                                wdat_line_q;
  logic                                                    wdat_stream_q;
  txn_dat_t                                                wdat;
  logic                                                    wdat_bank;
  logic                                                    wdat_alloc;
  logic                                                    wdat_take;
  logic                                                    wdat_dup;
  logic                                                    wdat_q;
  fab_msg_t                                                wdat_req_q;

  // die answers
  act_e       [     NumBanks-1:0]                          act;
  logic       [     NumBanks-1:0]                          die_bank;
  logic       [     NumBanks-1:0][ReqRowW-1:0]             die_row;
  logic       [     NumBanks-1:0]                          die_known;
  logic       [     NumBanks-1:0]                          die_unknown;
  logic       [     NumBanks-1:0]                          die_buf_done;
  act_e       [     NumBanks-1:0]                          act_q;
  answer_t    [     NumBanks-1:0]                          answer_q;
  req_info_t  [     NumBanks-1:0]                          info_rdata;
  req_info_t  [     NumBanks-1:0]                          info_wdata;
  req_info_t  [     NumBanks-1:0]                          lane_info;
  logic       [     NumBanks-1:0]                          info_re;
  logic       [     NumBanks-1:0][ReqRowW-1:0]             info_raddr;
  logic                                                    line_re;
  logic       [       WrBufW-1:0]                          line_raddr;
  wb_line_t                                                line_rdata;

  // ===========================================================================
  // Request intake
  // ===========================================================================

  // The two oldest requests of one stream are loaded into a lookup register
  // with their requester ID bits, the streams taking turns when both wait.
  // A new pair is loaded once every request in the register is taken. The
  // ID bits of requests allocated in the load cycle are forwarded, because
  // the vector only shows them a cycle later.
  assign pick = (link_req_valid_i[pick_q][0]) ? pick_q : !pick_q;

  always_comb begin
    logic taken_all;
    taken_all = (cand_valid_q & ~in_take) == '0;
    load      = taken_all && !cleanup_i;
    for (int unsigned lane = 0; lane < RxLanes; lane++) begin
      logic [OutIdW-1:0] requester;
      requester = link_req_i[pick][lane].body.id_a[OutIdW-1:0];
      load_dup[lane] = active_q[requester] ||
          (wdat_alloc && wdat.msg.body.id_a[OutIdW-1:0] == requester);
      for (int unsigned other = 0; other < RxLanes; other++) begin
        if (in_alloc[other] && in_requester[other] == requester) begin
          load_dup[lane] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    link_req_ready_o       = '0;
    link_req_ready_o[pick] = load ? link_req_valid_i[pick] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= '0;
    end else if (cleanup_i) begin
      cand_valid_q <= '0;
    end else if (load) begin
      cand_valid_q <= link_req_valid_i[pick];
    end else if (in_take[0]) begin
      cand_valid_q <= {1'b0, cand_valid_q[1]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      cand_msg_q    <= link_req_i[pick];
      cand_dup_q    <= load_dup;
      cand_stream_q <= pick;
    end else if (in_take[0]) begin
      cand_msg_q[0] <= cand_msg_q[1];
      cand_dup_q[0] <= cand_dup_q[1];
    end
  end

  // Lane 0 allocates in bank 0 when it can, else in bank 1, and lane 1 takes
  // the other bank. A bank that a writeback takes in this cycle is not free.
  assign req_avail = entry_avail & ~({NumBanks{wdat_alloc}} & (NumBanks'(1) << wdat_bank));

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
    bank_alloc = '0;
    bank_req   = '0;
    bank_lane  = '0;
    for (int unsigned lane = 0; lane < RxLanes; lane++) begin
      if (in_alloc[lane]) begin
        bank_req[in_bank[lane]]  = 1'b1;
        bank_lane[in_bank[lane]] = 1'(lane);
      end
    end
    bank_alloc = bank_req;
    if (wdat_alloc) begin
      bank_alloc[wdat_bank] = 1'b1;
    end
  end

  assign die_req_alloc_o = {wdat_alloc, in_alloc};
  assign entry_take      = bank_alloc;
  assign buf_take        = wdat_alloc;
  assign ack_reserve_o   = bank_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= 1'b0;
      in_q   <= '0;
    end else begin
      if (load && link_req_valid_i[pick][0]) begin
        pick_q <= !pick;
      end
      in_q <= in_alloc;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < RxLanes; lane++) begin
      in_msg_q[lane]   <= in_msg[lane];
      in_entry_q[lane] <= {entry_row[in_bank[lane]], in_bank[lane]};
    end
  end

  // ===========================================================================
  // Writebacks from the link
  // ===========================================================================

  // A writeback carries its line, so it is allocated from a register of its
  // own, one a cycle, the streams taking turns. It waits there for a request
  // entry, a write-data buffer and die request room. Its ID bit is read as it
  // is loaded, with this cycle's allocations forwarded, like the requests.
  assign wdat_pick = link_wdat_valid_i[wdat_pick_q] ? wdat_pick_q : !wdat_pick_q;
  assign wdat = wdat_line_q;
  assign wdat_bank = !entry_avail[1];
  assign wdat_dup = wdat_held_q && wdat_dup_q && !cleanup_i;
  assign wdat_alloc = wdat_held_q && !wdat_dup_q && !cleanup_i && entry_avail[wdat_bank] &&
      buf_avail && die_req_room_i;
  assign wdat_take = wdat_dup || wdat_alloc || (wdat_held_q && cleanup_i);
  assign wdat_load = !wdat_held_q || wdat_take;

  always_comb begin
    logic [OutIdW-1:0] requester;
    requester = link_wdat_i[wdat_pick].msg.body.id_a[OutIdW-1:0];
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
      wdat_held_q <= link_wdat_valid_i[wdat_pick];
    end
  end

  always_ff @(posedge clk_i) begin
    if (wdat_load) begin
      wdat_line_q   <= link_wdat_i[wdat_pick];
      wdat_stream_q <= wdat_pick;
      wdat_dup_q    <= wdat_load_dup;
    end
  end

  always_comb begin
    link_wdat_ready_o            = '0;
    link_wdat_ready_o[wdat_pick] = wdat_load && link_wdat_valid_i[wdat_pick];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdat_pick_q <= 1'b0;
      wdat_q      <= 1'b0;
    end else begin
      if (wdat_load && link_wdat_valid_i[wdat_pick]) begin
        wdat_pick_q <= !wdat_pick;
      end
      wdat_q <= wdat_alloc;
    end
  end

  always_ff @(posedge clk_i) begin
    wdat_req_q.op     <= FOP_WB;
    wdat_req_q.addr   <= wdat.msg.body.addr;
    wdat_req_q.tag    <= FabTagW'({entry_row[wdat_bank], wdat_bank});
    wdat_req_q.ack_id <= '0;
    wdat_req_q.state  <= wdat.msg.body.state;
  end

  // ===========================================================================
  // Die answers
  // ===========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      fab_tag_t   tag;
      req_state_e entry_state;
      tag             = die_i[lane].hdr.tag;
      die_bank[lane]  = tag[0];
      die_row[lane]   = tag[ReqRowW:1];
      die_known[lane] = tag[FabTagW-1:ReqIdxW] == '0 && 32'(die_row[lane]) < ReqRows;
      entry_state     = state_q[die_bank[lane]][die_row[lane]];
      act[lane]       = ACT_NONE;
      if (die_valid_i[lane] && die_known[lane]) begin
        unique case (die_i[lane].hdr.op)
          FOP_COMP_DATA: begin
            if (entry_state inside {REQ_READ, REQ_UPGRADE}) act[lane] = ACT_COMP_DATA;
          end
          FOP_COMP: begin
            if (entry_state == REQ_UPGRADE) act[lane] = ACT_COMP_UPG;
            else if (entry_state inside {REQ_WB_HOME, REQ_WB_SENT}) act[lane] = ACT_COMP_WB;
          end
          FOP_WB_GRANT: begin
            if (entry_state == REQ_WB_HOME) act[lane] = ACT_GRANT;
          end
          FOP_ERR: begin
            if (entry_state inside {REQ_READ, REQ_UPGRADE}) act[lane] = ACT_ERR_READ;
            else if (entry_state inside {REQ_WB_HOME, REQ_WB_SENT}) act[lane] = ACT_ERR_WB;
          end
          default: act[lane] = ACT_NONE;
        endcase
      end
      die_unknown[lane] = die_valid_i[lane] && act[lane] == ACT_NONE;

      // The buffer is freed once the home has taken the line or declined it.
      die_buf_done[lane] = act[lane] inside {ACT_COMP_WB, ACT_ERR_WB, ACT_GRANT} &&
          entry_state == REQ_WB_HOME;
    end
  end

  // entry RAM reads, routed by bank, issued for every valid lane so the
  // state check stays off the read address path
  always_comb begin
    info_re    = '0;
    info_raddr = '0;
    line_re    = 1'b0;
    line_raddr = '0;
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      if (die_valid_i[lane]) begin
        info_re[die_bank[lane]]    = 1'b1;
        info_raddr[die_bank[lane]] = die_row[lane];
      end
      if (die_valid_i[lane] && die_i[lane].hdr.op == FOP_WB_GRANT) begin
        line_re    = 1'b1;
        line_raddr = buf_q[die_bank[lane]][die_row[lane]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q <= '{default: ACT_NONE};
    end else begin
      act_q <= act;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      answer_q[lane].stream <= stream_q[die_bank[lane]][die_row[lane]];
      answer_q[lane].msg    <= die_i[lane];
    end
  end

  // ===========================================================================
  // Entry state
  // ===========================================================================

  // The answers are matched against every entry's own state rather than
  // through the looked-up state and act, which keeps the state update one
  // tag compare and a few gates deep. act_frees checks that the two agree.
  always_comb begin
    entry_done  = '0;
    entry_grant = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned row = 0; row < ReqRows; row++) begin
        req_state_e entry_state;
        entry_state = state_q[bank][row];
        for (int unsigned lane = 0; lane < NumBanks; lane++) begin
          if (die_valid_i[lane] && die_i[lane].hdr.tag == FabTagW'(row * NumBanks + bank)) begin
            case (die_i[lane].hdr.op)
              FOP_COMP_DATA: begin
                if (entry_state inside {REQ_READ, REQ_UPGRADE}) entry_done[bank][row] = 1'b1;
              end
              FOP_COMP: begin
                if (entry_state inside {REQ_UPGRADE, REQ_WB_HOME, REQ_WB_SENT}) begin
                  entry_done[bank][row] = 1'b1;
                end
              end
              FOP_WB_GRANT: begin
                if (entry_state == REQ_WB_HOME) entry_grant[bank][row] = 1'b1;
              end
              FOP_ERR: begin
                if (entry_state inside {REQ_READ, REQ_UPGRADE, REQ_WB_HOME, REQ_WB_SENT}) begin
                  entry_done[bank][row] = 1'b1;
                end
              end
              default: ;
            endcase
          end
        end
      end
    end
  end

  always_comb begin
    entry_free = entry_done;
    buf_free   = '0;
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      if (die_buf_done[lane]) begin
        buf_free[buf_q[die_bank[lane]][die_row[lane]]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: '{default: REQ_FREE}};
    end else begin
      for (int unsigned lane = 0; lane < RxLanes; lane++) begin
        if (in_alloc[lane]) begin
          if (in_msg[lane].mtype == MSG_UPGRADE) begin
            state_q[in_bank[lane]][entry_row[in_bank[lane]]] <= REQ_UPGRADE;
          end else begin
            state_q[in_bank[lane]][entry_row[in_bank[lane]]] <= REQ_READ;
          end
        end
      end
      if (wdat_alloc) begin
        state_q[wdat_bank][entry_row[wdat_bank]] <= REQ_WB_HOME;
      end
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        for (int unsigned row = 0; row < ReqRows; row++) begin
          if (entry_grant[bank][row]) begin
            state_q[bank][row] <= REQ_WB_SENT;
          end
          if (entry_free[bank][row]) begin
            state_q[bank][row] <= REQ_FREE;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < RxLanes; lane++) begin
      if (in_alloc[lane]) begin
        stream_q[in_bank[lane]][entry_row[in_bank[lane]]] <= cand_stream_q;
        epoch_q[in_bank[lane]][entry_row[in_bank[lane]]]  <= epoch_i;
      end
    end
    if (wdat_alloc) begin
      stream_q[wdat_bank][entry_row[wdat_bank]] <= wdat_stream_q;
      epoch_q[wdat_bank][entry_row[wdat_bank]]  <= epoch_i;
      buf_q[wdat_bank][entry_row[wdat_bank]]    <= buf_index;
    end
  end

  // requester IDs of open entries, for the duplicate check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else if (cleanup_start_i) begin
      active_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NumBanks; lane++) begin
        if (act_q[lane] inside {ACT_COMP_DATA, ACT_COMP_UPG, ACT_COMP_WB, ACT_ERR_READ,
                                       ACT_ERR_WB}) begin
          active_q[lane_info[lane].requester[OutIdW-1:0]] <= 1'b0;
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
  // RAMs and free lists
  // ===========================================================================

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      info_wdata[bank].requester = bank_req[bank] ? in_msg[bank_lane[bank]].body.id_a :
          wdat.msg.body.id_a;
      info_wdata[bank].ack = {ack_row_i[bank], 1'(bank)};
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    thc_in_trk_free #(
        .Entries(ReqRows)
    ) u_free (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(1'b0),
        .avail_o(entry_avail[bank]),
        .index_o(entry_row[bank]),
        .take_i (entry_take[bank]),
        .free_i (entry_free[bank]),
        .empty_o(entry_empty[bank])
    );

    thc_ram_1r1w #(
        .Depth(ReqRamDepth),
        .Width($bits(req_info_t))
    ) u_info (
        .clk_i  (clk_i),
        .we_i   (bank_alloc[bank]),
        .waddr_i(entry_row[bank]),
        .wdata_i(info_wdata[bank]),
        .re_i   (info_re[bank]),
        .raddr_i(info_raddr[bank]),
        .rdata_o(info_rdata[bank])
    );
  end

  thc_in_trk_free #(
      .Entries(WrBufLines)
  ) u_buf_free (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .avail_o(buf_avail),
      .index_o(buf_index),
      .take_i (buf_take),
      .free_i (buf_free),
      .empty_o(buf_empty)
  );

  thc_ram_1r1w #(
      .Depth(WrBufLines),
      .Width($bits(wb_line_t))
  ) u_lines (
      .clk_i  (clk_i),
      .we_i   (wdat_alloc),
      .waddr_i(buf_index),
      .wdata_i(wb_line_t'{state: wdat.msg.body.state, addr: wdat.msg.body.addr, data: wdat.data}),
      .re_i   (line_re),
      .raddr_i(line_raddr),
      .rdata_o(line_rdata)
  );

  // ===========================================================================
  // Pushes
  // ===========================================================================

  // the info RAM of lane l is the bank of its tag
  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      lane_info[lane] = info_rdata[answer_q[lane].msg.hdr.tag[0]];
    end
  end

  always_comb begin
    die_req_push_o    = '0;
    die_req_o         = '0;
    link_rsp_push_o   = '0;
    link_rsp_stream_o = '0;
    link_rsp_o        = '0;

    // requests and writebacks to the home
    for (int unsigned lane = 0; lane < RxLanes; lane++) begin
      die_req_o[lane].op   = fab_op_of(in_msg_q[lane].mtype);
      die_req_o[lane].addr = in_msg_q[lane].body.addr;
      die_req_o[lane].tag  = FabTagW'(in_entry_q[lane]);
      die_req_push_o[lane] = in_q[lane];
    end
    die_req_push_o[2] = wdat_q;
    die_req_o[2]      = wdat_req_q;

    // completions, grants and errors to the peer
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      answer_t answer;
      answer = answer_q[lane];
      link_rsp_stream_o[2+lane]    = answer.stream;
      link_rsp_o[2+lane].body.id_a = lane_info[lane].requester;
      link_rsp_o[2+lane].body.addr = answer.msg.hdr.addr;
      unique case (act_q[lane])
        ACT_COMP_UPG: begin
          link_rsp_push_o[2+lane]       = !cleanup_i;
          link_rsp_o[2+lane].mtype      = MSG_COMP;
          link_rsp_o[2+lane].body.id_b  = IdW'(lane_info[lane].ack);
          link_rsp_o[2+lane].body.state = answer.msg.hdr.state;
        end
        ACT_COMP_WB: begin
          link_rsp_push_o[2+lane]  = !cleanup_i;
          link_rsp_o[2+lane].mtype = MSG_COMP;
        end
        ACT_ERR_READ, ACT_ERR_WB: begin
          link_rsp_push_o[2+lane]  = !cleanup_i;
          link_rsp_o[2+lane].mtype = MSG_ERR_RSP;
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    link_rdat_push_o   = '0;
    link_rdat_stream_o = '0;
    link_rdat_o        = '0;
    die_ack_push_o     = '0;
    die_ack_o          = '0;
    ack_own_o          = '0;
    ack_own_row_o      = '0;
    ack_own_rec_o      = '0;
    ack_release_o      = '0;
    ack_release_row_o  = '0;
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      answer_t answer;
      logic    complete;
      logic    bank;
      answer                           = answer_q[lane];
      complete                         = act_q[lane] inside {ACT_COMP_DATA, ACT_COMP_UPG};
      bank                             = answer.msg.hdr.tag[0];
      link_rdat_stream_o[lane]         = answer.stream;
      link_rdat_o[lane].msg.mtype      = MSG_COMP_DATA;
      link_rdat_o[lane].msg.body.id_a  = lane_info[lane].requester;
      link_rdat_o[lane].msg.body.id_b  = IdW'(lane_info[lane].ack);
      link_rdat_o[lane].msg.body.state = answer.msg.hdr.state;
      link_rdat_o[lane].msg.body.addr  = answer.msg.hdr.addr;
      link_rdat_o[lane].data           = answer.msg.data;
      link_rdat_push_o[lane]           = act_q[lane] == ACT_COMP_DATA && !cleanup_i;

      // In cleanup a completion goes back to the home as its COMP_ACK.
      die_ack_o[lane].op               = FOP_COMP_ACK;
      die_ack_o[lane].addr             = answer.msg.hdr.addr;
      die_ack_o[lane].tag              = answer.msg.hdr.ack_id;
      die_ack_push_o[lane]             = complete && cleanup_i;

      if (complete && !cleanup_i) begin
        ack_own_o[bank]     = 1'b1;
        ack_own_row_o[bank] = lane_info[lane].ack[AckIdW-1:1];
        ack_own_rec_o[bank] = '{addr: answer.msg.hdr.addr, tag: answer.msg.hdr.ack_id};
      end
      if ((complete && cleanup_i) || act_q[lane] == ACT_ERR_READ) begin
        ack_release_o[bank]     = 1'b1;
        ack_release_row_o[bank] = lane_info[lane].ack[AckIdW-1:1];
      end
    end
  end

  // writeback line to the home
  always_comb begin
    die_dat_push_o = act_q[0] == ACT_GRANT || act_q[1] == ACT_GRANT;
    die_dat_o      = '0;
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      if (act_q[lane] == ACT_GRANT) begin
        die_dat_o.hdr.op    = FOP_WB_DATA;
        die_dat_o.hdr.tag   = answer_q[lane].msg.hdr.ack_id;
        die_dat_o.hdr.addr  = line_rdata.addr;
        die_dat_o.hdr.state = line_rdata.state;
        die_dat_o.data      = line_rdata.data;
      end
    end
  end

  // ===========================================================================
  // Status and errors
  // ===========================================================================

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned row = 0; row < ReqRows; row++) begin
        old_o[row*NumBanks+bank] = state_q[bank][row] != REQ_FREE && epoch_q[bank][row] != epoch_i;
      end
    end
  end

  assign empty_o = &entry_empty && buf_empty;

  always_comb begin
    err_dup_o      = |in_dup || wdat_dup;
    err_dup_info_o = '0;
    if (wdat_dup) begin
      err_dup_info_o.stream     = wdat_stream_q;
      err_dup_info_o.mtype      = wdat.msg.mtype;
      err_dup_info_o.ctx[9:0]   = wdat.msg.body.id_a;
      err_dup_info_o.ctx[19:16] = wdat.msg.body.epoch;
    end
    for (int lane = RxLanes - 1; lane >= 0; lane--) begin
      if (in_dup[lane]) begin
        err_dup_info_o.stream     = cand_stream_q;
        err_dup_info_o.mtype      = in_msg[lane].mtype;
        err_dup_info_o.ctx[9:0]   = in_msg[lane].body.id_a;
        err_dup_info_o.ctx[19:16] = in_msg[lane].body.epoch;
      end
    end
  end

  always_comb begin
    err_unknown_o      = 1'b0;
    err_unknown_info_o = '0;
    for (int lane = NumBanks - 1; lane >= 0; lane--) begin
      if (die_unknown[lane]) begin
        err_unknown_o                = 1'b1;
        err_unknown_info_o.mtype     = 5'(die_i[lane].hdr.op);
        err_unknown_info_o.ctx[11:0] = die_i[lane].hdr.tag;
        err_unknown_info_o.ctx[31]   = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `THC_ASSERT(
      req_die_banks_differ,
      &die_valid_i |-> die_i[0].hdr.tag[0] != die_i[1].hdr.tag[0] || die_i[0].hdr.op inside {FOP_SNP_RSP, FOP_SNP_DATA} || die_i[1].hdr.op inside {FOP_SNP_RSP, FOP_SNP_DATA},
      clk_i, rst_ni)
  `THC_ASSERT(req_answer_frees, entry_done == act_frees(act, die_bank, die_row), clk_i, rst_ni)
  `THC_ASSERT(req_answer_grants, |entry_grant == (act[0] == ACT_GRANT || act[1] == ACT_GRANT),
              clk_i, rst_ni)
  `THC_ASSERT(req_one_grant, !(act[0] == ACT_GRANT && act[1] == ACT_GRANT), clk_i, rst_ni)
  `THC_ASSERT(req_wb_bank_own, wdat_alloc |-> !bank_req[wdat_bank], clk_i, rst_ni)
  `THC_ASSERT(req_wb_type, wdat_held_q |-> wdat.msg.mtype == MSG_WB_DATA, clk_i, rst_ni)
  `THC_ASSERT(
      req_ready_prefix,
      (link_req_ready_o[0] & (link_req_ready_o[0] + 1'b1)) == '0 && (link_req_ready_o[1] & (link_req_ready_o[1] + 1'b1)) == '0,
      clk_i, rst_ni)
  `THC_ASSERT_KNOWN(req_valid_known, {link_req_valid_i, link_wdat_valid_i, die_valid_i}, clk_i,
                    rst_ni)

endmodule
