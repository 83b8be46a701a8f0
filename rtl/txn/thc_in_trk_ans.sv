// =============================================================================
// thc_in_trk_ans.sv : request entries of a half and the homes' answers
// =============================================================================

`include "thc_assert.svh"

// Request entry j is {stream, row, bank}. Each answer lane reads its own copy
// of the entry information, and the entry states are flops that take the
// lanes in order, so up to three answers a cycle never meet in one port, two
// of them to one entry included.
module thc_in_trk_ans
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
#(
    parameter int unsigned Stream = 0
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  epoch_t                                                 epoch_i,
    input  logic                                                   cleanup_i,
    // free entries and buffers, and the allocations from the intake
    output logic       [            NumBanks-1:0]                  entry_avail_o,
    output logic       [            NumBanks-1:0][HalfReqRowW-1:0] entry_row_o,
    output logic                                                   buf_avail_o,
    input  logic       [            NumBanks-1:0]                  alloc_i,
    input  req_alloc_t [            NumBanks-1:0]                  alloc_rec_i,
    input  logic                                                   wb_alloc_i,
    input  logic                                                   wb_bank_i,
    input  wb_line_t                                               wb_line_i,
    // die answers, in lane order
    input  logic       [            AnsLanes-1:0]                  die_valid_i,
    input  fab_dat_t   [            AnsLanes-1:0]                  die_i,
    // grant queue and the die data queue behind it
    output logic       [$clog2(GrantDepth+1)-1:0]                  grant_count_o,
    input  logic                                                   die_dat_room_i,
    output logic                                                   die_dat_push_o,
    output fab_dat_t                                               die_dat_o,
    // one cycle after the lookup
    output logic       [            AnsLanes-1:0]                  done_o,
    output logic       [            AnsLanes-1:0][     OutIdW-1:0] done_requester_o,
    output logic       [            AnsLanes-1:0]                  link_rsp_push_o,
    output txn_msg_t   [            AnsLanes-1:0]                  link_rsp_o,
    output logic       [            AnsLanes-1:0]                  link_rdat_push_o,
    output txn_dat_t   [            AnsLanes-1:0]                  link_rdat_o,
    output logic       [            AnsLanes-1:0]                  die_ack_push_o,
    output fab_msg_t   [            AnsLanes-1:0]                  die_ack_o,
    output logic       [            AnsLanes-1:0]                  own_o,
    output logic       [            AnsLanes-1:0]                  own_bank_o,
    output ack_own_t   [            AnsLanes-1:0]                  own_rec_o,
    output logic       [            AnsLanes-1:0]                  release_o,
    output logic       [            AnsLanes-1:0]                  release_bank_o,
    output logic       [            AnsLanes-1:0][HalfAckRowW-1:0] release_row_o,
    // status
    output logic       [      HalfReqEntries-1:0]                  old_o,
    output logic                                                   empty_o,
    output logic                                                   err_unknown_o,
    output err_info_t                                              err_unknown_info_o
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

  // action of one answer on an entry state
  function automatic act_e act_of(fab_op_e op, req_state_e state);
    act_e result;
    result = ACT_NONE;
    unique case (op)
      FOP_COMP_DATA: if (state inside {REQ_READ, REQ_UPGRADE}) result = ACT_COMP_DATA;
      FOP_COMP: begin
        if (state == REQ_UPGRADE) result = ACT_COMP_UPG;
        else if (state inside {REQ_WB_HOME, REQ_WB_SENT}) result = ACT_COMP_WB;
      end
      FOP_WB_GRANT: if (state == REQ_WB_HOME) result = ACT_GRANT;
      FOP_ERR: begin
        if (state inside {REQ_READ, REQ_UPGRADE}) result = ACT_ERR_READ;
        else if (state inside {REQ_WB_HOME, REQ_WB_SENT}) result = ACT_ERR_WB;
      end
      default: result = ACT_NONE;
    endcase
    return result;
  endfunction

  function automatic req_state_e state_after(act_e done, req_state_e state);
    unique case (done)
      ACT_NONE:  return state;
      ACT_GRANT: return REQ_WB_SENT;
      default:   return REQ_FREE;
    endcase
  endfunction

  // entry state in flops
  req_state_e [      NumBanks-1:0][HalfReqRows-1:0]                 state_q;
  epoch_t     [      NumBanks-1:0][HalfReqRows-1:0]                 epoch_q;
  logic       [      NumBanks-1:0][HalfReqRows-1:0][HalfWrBufW-1:0] buf_q;
  req_state_e [      NumBanks-1:0][HalfReqRows-1:0]                 state_d;

  // free lists
  logic       [      NumBanks-1:0][HalfReqRows-1:0]                 entry_free;
  logic       [      NumBanks-1:0]                                  entry_empty;
  logic       [HalfWrBufLines-1:0]                                  buf_free;
  logic                                                             buf_empty;
  logic       [    HalfWrBufW-1:0]                                  buf_index;

  // die answers
  logic       [      AnsLanes-1:0]                                  die_known;
  logic       [      AnsLanes-1:0]                                  die_bank;
  logic       [      AnsLanes-1:0][HalfReqRowW-1:0]                 die_row;
  req_state_e [      AnsLanes-1:0]                                  lane_state;
  act_e       [      AnsLanes-1:0]                                  act;
  logic       [      AnsLanes-1:0]                                  die_unknown;
  logic       [      AnsLanes-1:0]                                  die_buf_done;
  act_e       [      AnsLanes-1:0]                                  act_q;
  fab_dat_t   [      AnsLanes-1:0]                                  answer_q;
  logic       [      AnsLanes-1:0]                                  bank_q;
  req_info_t  [      AnsLanes-1:0][   NumBanks-1:0]                 info_rdata;
  req_info_t  [      AnsLanes-1:0]                                  lane_info;

  // grants
  logic       [      AnsLanes-1:0]                                  grant_push;
  grant_t     [      AnsLanes-1:0]                                  grant_rec;
  logic                                                             grant_valid;
  grant_t                                                           grant_head;
  logic                                                             grant_pop;
  logic                                                             grant_q;
  fab_tag_t                                                         grant_tag_q;
  wb_line_t                                                         line_rdata;

  // ===========================================================================
  // Die answers
  // ===========================================================================

  // A lane sees the entry state left by the lanes below it with the same
  // tag, which all start from the same looked-up state.
  always_comb begin
    for (int unsigned lane = 0; lane < AnsLanes; lane++) begin
      fab_tag_t   tag;
      req_state_e entry_state;
      tag = die_i[lane].hdr.tag;
      die_bank[lane] = tag[0];
      die_row[lane] = tag[HalfReqRowW:1];
      die_known[lane] = tag[FabTagW-1:HalfReqIdxW+1] == '0 && tag[HalfReqIdxW] == 1'(Stream) &&
                        32'(die_row[lane]) < HalfReqRows;
      lane_state[lane] = state_q[die_bank[lane]][die_row[lane]];
      for (int unsigned below = 0; below < lane; below++) begin
        if (die_valid_i[below] && die_i[below].hdr.tag == tag) begin
          lane_state[lane] =
              state_after(act_of(die_i[below].hdr.op, lane_state[lane]), lane_state[lane]);
        end
      end
      entry_state = lane_state[lane];
      act[lane]   = ACT_NONE;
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

      // The buffer of a writeback that the home declined is freed here, and
      // that of a granted one when the grant queue reads its line.
      die_buf_done[lane] = act[lane] inside {ACT_COMP_WB, ACT_ERR_WB} &&
                           lane_state[lane] == REQ_WB_HOME;
      grant_push[lane] = act[lane] == ACT_GRANT;
      grant_rec[lane] = '{
          buffer: buf_q[die_bank[lane]][die_row[lane]],
          tag: die_i[lane].hdr.ack_id
      };
    end
  end

  // Each entry takes the answers of its own tag in lane order, one tag
  // compare and a small state step per lane, rather than through the
  // looked-up state and act. The checks below hold the two in step.
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned row = 0; row < HalfReqRows; row++) begin
        req_state_e state;
        state = state_q[bank][row];
        for (int unsigned lane = 0; lane < AnsLanes; lane++) begin
          if (die_valid_i[lane] &&
              die_i[lane].hdr.tag == FabTagW'({1'(Stream), HalfReqRowW'(row), 1'(bank)})) begin
            state = state_after(act_of(die_i[lane].hdr.op, state), state);
          end
        end
        state_d[bank][row]    = state;
        entry_free[bank][row] = state == REQ_FREE && state_q[bank][row] != REQ_FREE;
      end
    end
  end

  always_comb begin
    buf_free = '0;
    for (int unsigned lane = 0; lane < AnsLanes; lane++) begin
      if (die_buf_done[lane]) begin
        buf_free[buf_q[die_bank[lane]][die_row[lane]]] = 1'b1;
      end
    end
    if (grant_pop) begin
      buf_free[grant_head.buffer] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: '{default: REQ_FREE}};
    end else begin
      state_q <= state_d;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (alloc_i[bank]) begin
          state_q[bank][alloc_rec_i[bank].row] <= alloc_rec_i[bank].state;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (alloc_i[bank]) begin
        epoch_q[bank][alloc_rec_i[bank].row] <= epoch_i;
      end
      if (wb_alloc_i && wb_bank_i == 1'(bank)) begin
        buf_q[bank][alloc_rec_i[bank].row] <= buf_index;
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
    answer_q <= die_i;
    bank_q   <= die_bank;
  end

  // ===========================================================================
  // RAMs and free lists
  // ===========================================================================

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    thc_in_trk_free #(
        .Entries(HalfReqRows)
    ) u_free (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(1'b0),
        .avail_o(entry_avail_o[bank]),
        .index_o(entry_row_o[bank]),
        .take_i (alloc_i[bank]),
        .free_i (entry_free[bank]),
        .empty_o(entry_empty[bank])
    );

    // one copy per answer lane
    for (genvar lane = 0; lane < AnsLanes; lane++) begin : g_lane
      thc_ram_1r1w #(
          .Depth(HalfReqRamDepth),
          .Width($bits(req_info_t))
      ) u_info (
          .clk_i  (clk_i),
          .we_i   (alloc_i[bank]),
          .waddr_i(alloc_rec_i[bank].row),
          .wdata_i(alloc_rec_i[bank].info),
          .re_i   (die_valid_i[lane] && die_bank[lane] == 1'(bank)),
          .raddr_i(die_row[lane]),
          .rdata_o(info_rdata[lane][bank])
      );
    end
  end

  thc_in_trk_free #(
      .Entries(HalfWrBufLines)
  ) u_buf_free (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .avail_o(buf_avail_o),
      .index_o(buf_index),
      .take_i (wb_alloc_i),
      .free_i (buf_free),
      .empty_o(buf_empty)
  );

  thc_ram_1r1w #(
      .Depth(HalfWrBufLines),
      .Width($bits(wb_line_t))
  ) u_lines (
      .clk_i  (clk_i),
      .we_i   (wb_alloc_i),
      .waddr_i(buf_index),
      .wdata_i(wb_line_i),
      .re_i   (grant_pop),
      .raddr_i(grant_head.buffer),
      .rdata_o(line_rdata)
  );

  // ===========================================================================
  // Grant queue
  // ===========================================================================

  // One line a cycle is read for the home, so two grants in one cycle wait
  // here instead of meeting in the buffer's read port.
  thc_in_trk_queue #(
      .Depth   (GrantDepth),
      .Width   ($bits(grant_t)),
      .InLanes (AnsLanes),
      .OutLanes(1)
  ) u_grant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (grant_push),
      .push_data_i (grant_rec),
      .head_valid_o(grant_valid),
      .head_o      (grant_head),
      .pop_i       (grant_pop),
      .count_o     (grant_count_o)
  );

  assign grant_pop = grant_valid && die_dat_room_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= 1'b0;
    end else begin
      grant_q <= grant_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    grant_tag_q <= grant_head.tag;
  end

  always_comb begin
    die_dat_push_o      = grant_q;
    die_dat_o           = '0;
    die_dat_o.hdr.op    = FOP_WB_DATA;
    die_dat_o.hdr.tag   = grant_tag_q;
    die_dat_o.hdr.addr  = line_rdata.addr;
    die_dat_o.hdr.state = line_rdata.state;
    die_dat_o.data      = line_rdata.data;
  end

  // ===========================================================================
  // Pushes, one cycle after the lookup
  // ===========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < AnsLanes; lane++) begin
      lane_info[lane] = info_rdata[lane][bank_q[lane]];
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < AnsLanes; lane++) begin
      fab_dat_t answer;
      logic     complete;
      logic     ack_bank;
      answer                     = answer_q[lane];
      complete                   = act_q[lane] inside {ACT_COMP_DATA, ACT_COMP_UPG};
      ack_bank                   = lane_info[lane].ack[0];
      done_o[lane]               = !(act_q[lane] inside {ACT_NONE, ACT_GRANT});
      done_requester_o[lane]     = lane_info[lane].requester[OutIdW-1:0];

      // completions, grants and errors to the peer
      link_rsp_o[lane]           = '0;
      link_rsp_o[lane].body.id_a = lane_info[lane].requester;
      link_rsp_o[lane].body.addr = answer.hdr.addr;
      link_rsp_push_o[lane]      = 1'b0;
      unique case (act_q[lane])
        ACT_COMP_UPG: begin
          link_rsp_push_o[lane]       = !cleanup_i;
          link_rsp_o[lane].mtype      = MSG_COMP;
          link_rsp_o[lane].body.id_b  = IdW'(lane_info[lane].ack);
          link_rsp_o[lane].body.state = answer.hdr.state;
        end
        ACT_COMP_WB: begin
          link_rsp_push_o[lane]  = !cleanup_i;
          link_rsp_o[lane].mtype = MSG_COMP;
        end
        ACT_ERR_READ, ACT_ERR_WB: begin
          link_rsp_push_o[lane]  = !cleanup_i;
          link_rsp_o[lane].mtype = MSG_ERR_RSP;
        end
        default: ;
      endcase

      link_rdat_o[lane] = '0;
      link_rdat_o[lane].msg.mtype = MSG_COMP_DATA;
      link_rdat_o[lane].msg.body.id_a = lane_info[lane].requester;
      link_rdat_o[lane].msg.body.id_b = IdW'(lane_info[lane].ack);
      link_rdat_o[lane].msg.body.state = answer.hdr.state;
      link_rdat_o[lane].msg.body.addr = answer.hdr.addr;
      link_rdat_o[lane].data = answer.data;
      link_rdat_push_o[lane] = act_q[lane] == ACT_COMP_DATA && !cleanup_i;

      // In cleanup a completion goes back to the home as its COMP_ACK.
      die_ack_o[lane] = '0;
      die_ack_o[lane].op = FOP_COMP_ACK;
      die_ack_o[lane].addr = answer.hdr.addr;
      die_ack_o[lane].tag = answer.hdr.ack_id;
      die_ack_o[lane].state = ST_I;
      die_ack_push_o[lane] = complete && cleanup_i;

      own_o[lane] = complete && !cleanup_i;
      own_bank_o[lane] = ack_bank;
      own_rec_o[lane] = '{
          row: lane_info[lane].ack[HalfAckRowW:1],
          addr: answer.hdr.addr,
          tag: answer.hdr.ack_id
      };
      release_o[lane] = (complete && cleanup_i) || act_q[lane] == ACT_ERR_READ;
      release_bank_o[lane] = ack_bank;
      release_row_o[lane] = lane_info[lane].ack[HalfAckRowW:1];
    end
  end

  // ===========================================================================
  // Status and errors
  // ===========================================================================

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned row = 0; row < HalfReqRows; row++) begin
        old_o[row*NumBanks+bank] = state_q[bank][row] != REQ_FREE && epoch_q[bank][row] != epoch_i;
      end
    end
  end

  assign empty_o = &entry_empty && buf_empty && !grant_valid && !grant_q;

  always_comb begin
    err_unknown_o      = 1'b0;
    err_unknown_info_o = '0;
    for (int lane = AnsLanes - 1; lane >= 0; lane--) begin
      if (die_unknown[lane]) begin
        err_unknown_o                = 1'b1;
        err_unknown_info_o.stream    = stream_of(die_i[lane].hdr.addr);
        err_unknown_info_o.mtype     = 5'(die_i[lane].hdr.op);
        err_unknown_info_o.ctx[11:0] = die_i[lane].hdr.tag;
        err_unknown_info_o.ctx[31]   = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  for (genvar lane = 0; lane < AnsLanes; lane++) begin : g_check
    `THC_ASSERT(ans_frees_looked_up,
                act[lane] inside {ACT_COMP_DATA, ACT_COMP_UPG, ACT_COMP_WB, ACT_ERR_READ, ACT_ERR_WB}
                |-> state_d[die_bank[lane]][die_row[lane]] == REQ_FREE,
                clk_i, rst_ni)
    `THC_ASSERT(ans_grant_looked_up,
                act[lane] == ACT_GRANT |-> state_d[die_bank[lane]][die_row[lane]] != REQ_WB_HOME,
                clk_i, rst_ni)
  end
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_check_bank
    `THC_ASSERT(ans_alloc_free,
                alloc_i[bank] |-> state_q[bank][alloc_rec_i[bank].row] == REQ_FREE &&
                state_d[bank][alloc_rec_i[bank].row] == REQ_FREE,
                clk_i, rst_ni)
  end
  `THC_ASSERT(ans_grant_fits, 32'(grant_count_o) + $countones(grant_push) <= GrantDepth, clk_i,
              rst_ni)
  `THC_ASSERT(ans_wb_alloc_bank,
              wb_alloc_i |-> alloc_i[wb_bank_i] && alloc_rec_i[wb_bank_i].state == REQ_WB_HOME,
              clk_i, rst_ni)
  `THC_ASSERT_KNOWN(ans_valid_known, {die_valid_i, alloc_i, wb_alloc_i}, clk_i, rst_ni)

endmodule
