// =============================================================================
// thc_out_trk_bank.sv : out_trk entries of one stream
// =============================================================================

`include "thc_assert.svh"

module thc_out_trk_bank
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_out_trk_pkg::*;
#(
    parameter logic Bank = 1'b0
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flush_i,
    // allocation, one port per parity
    output logic         [         1:0]           alloc_avail_o,
    output logic         [         1:0][RowW-1:0] alloc_row_o,
    input  logic         [         1:0]           alloc_i,
    input  entry_state_e [         1:0]           alloc_state_i,
    input  entry_t       [         1:0]           alloc_entry_i,
    // link responses of this stream, lane 0 only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [ RxLanes-1:0]           rsp_valid_i,
    input  txn_msg_t     [ RxLanes-1:0]           rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [ RxLanes-1:0]           rsp_ready_o,
    input  logic                                  rdat_valid_i,
    input  txn_dat_t                              rdat_i,
    output logic                                  rdat_ready_o,
    // writeback data from the die, room already checked
    input  logic                                  wb_valid_i,
    input  fab_dat_t                              wb_i,
    output logic                                  wb_ready_o,
    input  logic                                  wb_room_i,
    input  logic                                  cleanup_i,
    // peer-lost walk
    input  logic                                  walk_valid_i,
    input  logic         [BankIdxW-1:0]           walk_index_i,
    // room in the output queues
    input  logic                                  die_room_i,
    // results, one cycle after the lookup
    input  ack_gen_t                              ack_gen_i,
    output logic         [         1:0]           die_rsp_valid_o,
    output fab_msg_t     [         1:0]           die_rsp_o,
    output logic                                  die_dat_valid_o,
    output fab_dat_t                              die_dat_o,
    output logic                                  die_ack_o,
    output logic                                  link_wb_valid_o,
    output txn_dat_t                              link_wb_o,
    output logic         [         1:0]           free_valid_o,
    output epoch_t       [         1:0]           free_epoch_o,
    output logic         [         1:0]           free_wb_o,
    output logic                                  lost_o,
    // errors
    output logic                                  err_unknown_id_o,
    output err_info_t                             err_unknown_info_o,
    output logic                                  err_bad_msg_o,
    output msg_type_e                             err_bad_mtype_o
);

  entry_state_e                state_q       [BankEntries];
  logic         [OpenCntW-1:0] lost_q;

  // allocation write, one cycle behind the take
  logic         [         1:0] alloc_q;
  logic         [    RowW-1:0] alloc_row_q   [          2];
  entry_state_e                alloc_state_q [          2];

  // link input register
  logic                        link_valid_q;
  logic                        link_dat_q;
  txn_msg_t                    link_msg_q;
  line_data_t                  link_data_q;
  logic                        pick_rdat_q;
  logic                        link_go;
  logic                        walk_go;
  logic                        load;
  logic                        select_rdat;

  // lookup stage
  logic         [BankIdxW-1:0] index;
  logic                        index_ok;
  entry_state_e                state;
  entry_state_e                state_next;
  lookup_act_e                 act;
  logic                        write_state;
  logic                        free;
  logic                        mark_lost;
  logic                        unknown;
  logic                        bad;

  // writeback stage
  logic                        wb_in_valid_q;
  fab_dat_t                    wb_in_q;
  logic                        wb_go;
  logic         [BankIdxW-1:0] wb_index;
  logic                        wb_index_ok;
  entry_state_e                wb_state;
  logic                        wb_forward;
  logic                        wb_discard;
  logic                        wb_unknown;

  // result stage
  logic                        look_valid_q;
  lookup_act_e                 look_act_q;
  logic                        look_free_q;
  logic                        look_parity_q;
  logic         [  AckIdW-1:0] look_k_q;
  moesi_e                      look_state_q;
  line_data_t                  look_data_q;
  logic                        wb_valid_q;
  logic                        wb_discard_q;
  logic         [BankIdxW-1:0] wb_index_q;
  line_data_t                  wb_data_q;

  entry_t       [         1:0] look_entry;
  entry_t       [         1:0] wb_entry;
  // The plane is kept for a re-issue and is not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                      look_hit;
  entry_t                      wb_hit;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Allocation write
  // ===========================================================================

  // The take comes late from the allocation in the parent, so the state of a
  // new entry is written a cycle later and is passed around the array until
  // then. The free list and the payload RAMs still take it at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= '0;
    end else begin
      alloc_q <= alloc_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned parity = 0; parity < 2; parity++) begin
      alloc_row_q[parity]   <= alloc_row_o[parity];
      alloc_state_q[parity] <= alloc_state_i[parity];
    end
  end

  // The allocation registers reach the function only as arguments. A
  // simulator that keeps a function out of line does not see its reads of
  // module variables and may evaluate the caller before they update.
  function automatic entry_state_e with_alloc(
      logic [BankIdxW-1:0] entry, entry_state_e stored, logic [1:0] valid, logic [RowW-1:0] row0,
      logic [RowW-1:0] row1, entry_state_e state0, entry_state_e state1);
    entry_state_e result;
    result = stored;
    if (valid[0] && entry == bank_index(row0, 1'b0)) begin
      result = state0;
    end
    if (valid[1] && entry == bank_index(row1, 1'b1)) begin
      result = state1;
    end
    return result;
  endfunction

  // ===========================================================================
  // Link input register
  // ===========================================================================

  // The walk goes first. Response and data messages take turns.
  assign walk_go      = walk_valid_i && die_room_i;
  assign link_go      = link_valid_q && die_room_i && !walk_valid_i;
  assign load         = !link_valid_q || link_go;
  assign select_rdat  = rdat_valid_i && (!rsp_valid_i[0] || pick_rdat_q);

  assign rdat_ready_o = load && select_rdat && !flush_i;
  always_comb begin
    rsp_ready_o    = '0;
    rsp_ready_o[0] = load && !select_rdat && !flush_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
      link_dat_q   <= 1'b0;
      pick_rdat_q  <= 1'b0;
    end else if (flush_i) begin
      link_valid_q <= 1'b0;
    end else if (load) begin
      link_valid_q <= rdat_valid_i || rsp_valid_i[0];
      link_dat_q   <= select_rdat;
      if (rdat_valid_i && rsp_valid_i[0]) begin
        pick_rdat_q <= !pick_rdat_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      link_msg_q  <= select_rdat ? rdat_i.msg : rsp_i[0];
      link_data_q <= rdat_i.data;
    end
  end

  // ===========================================================================
  // Lookup
  // ===========================================================================

  assign index = walk_valid_i ? walk_index_i : link_msg_q.body.id_a[BankIdxW-1:0];
  assign index_ok = (link_msg_q.body.id_a[IdW-1:OutIdW] == '0)
      && (link_msg_q.body.id_a[OutIdW-1] == Bank);
  // Both candidates are read and the walk picks after the array, which keeps
  // the walk flag off the select lines of the large mux.
  always_comb begin
    state = with_alloc(
      index,
      walk_valid_i ? state_q[walk_index_i] : state_q[link_msg_q.body.id_a[BankIdxW-1:0]],
      alloc_q,
      alloc_row_q[0],
      alloc_row_q[1],
      alloc_state_q[0],
      alloc_state_q[1]
    );
  end

  always_comb begin
    act         = ACT_NONE;
    state_next  = ENT_FREE;
    write_state = 1'b0;
    free        = 1'b0;
    mark_lost   = 1'b0;
    unknown     = 1'b0;
    bad         = 1'b0;
    if (walk_go) begin
      unique case (state)
        ENT_READ, ENT_UPGRADE, ENT_WB_COMP: begin
          act  = ACT_ERR;
          free = 1'b1;
        end
        // The writeback stage owns an entry that it takes in this cycle.
        ENT_WB_DATA: begin
          mark_lost = !(wb_go && wb_index == index);
        end
        default: ;
      endcase
    end else if (link_go) begin
      unique case (link_msg_q.mtype)
        MSG_COMP_DATA: begin
          if (state == ENT_READ || state == ENT_UPGRADE) begin
            act  = ACT_COMP_DATA;
            free = 1'b1;
          end
        end
        MSG_COMP: begin
          if (state == ENT_UPGRADE) begin
            act  = ACT_COMP;
            free = 1'b1;
          end else if (state == ENT_WB_COMP) begin
            act  = ACT_COMP_WB;
            free = 1'b1;
          end
        end
        MSG_ERR_RSP: begin
          if (state == ENT_READ || state == ENT_UPGRADE || state == ENT_WB_COMP) begin
            act  = ACT_ERR;
            free = 1'b1;
          end
        end
        default: bad = 1'b1;
      endcase

      // data must come with COMP_DATA and only with it
      if (link_dat_q != (link_msg_q.mtype == MSG_COMP_DATA)) begin
        bad = 1'b1;
      end
      if (bad || !index_ok) begin
        act = ACT_NONE;
        free = 1'b0;
        write_state = 1'b0;
      end
      unknown = !bad && (act == ACT_NONE);
    end

    if (mark_lost) begin
      state_next  = ENT_WB_LOST;
      write_state = 1'b1;
    end
    if (free) begin
      state_next  = ENT_FREE;
      write_state = 1'b1;
    end
  end

  // ===========================================================================
  // Writeback data
  // ===========================================================================

  // one line waits here, so the entry lookup starts from a register
  assign wb_go      = wb_in_valid_q && wb_room_i;
  assign wb_ready_o = !wb_in_valid_q || wb_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_in_valid_q <= 1'b0;
    end else if (wb_ready_o) begin
      wb_in_valid_q <= wb_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_valid_i && wb_ready_o) begin
      wb_in_q <= wb_i;
    end
  end

  // While the walk runs, and for entries it has passed, the data is
  // discarded and the entry completes with ERR.
  assign wb_index = wb_in_q.hdr.tag[BankIdxW-1:0];
  assign wb_index_ok = (wb_in_q.hdr.tag[FabTagW-1:OutIdW] == '0) && (wb_in_q.hdr.tag[OutIdW-1] == Bank);
  always_comb begin
    wb_state = with_alloc(
      wb_index,
      state_q[wb_index],
      alloc_q,
      alloc_row_q[0],
      alloc_row_q[1],
      alloc_state_q[0],
      alloc_state_q[1]
    );
  end

  assign wb_forward = wb_go && wb_index_ok && (wb_state == ENT_WB_DATA) && !cleanup_i;
  assign wb_discard  = wb_go && wb_index_ok
      && (wb_state == ENT_WB_LOST || (wb_state == ENT_WB_DATA && cleanup_i));
  assign wb_unknown = wb_go && !wb_forward && !wb_discard;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < BankEntries; entry++) begin
        state_q[entry] <= ENT_FREE;
      end
    end else begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        if (alloc_q[parity]) begin
          state_q[bank_index(alloc_row_q[parity], 1'(parity))] <= alloc_state_q[parity];
        end
      end
      if (write_state) begin
        state_q[index] <= state_next;
      end
      if (wb_forward) begin
        state_q[wb_index] <= ENT_WB_COMP;
      end else if (wb_discard) begin
        state_q[wb_index] <= ENT_FREE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else begin
      lost_q <= lost_q + OpenCntW'(mark_lost) - OpenCntW'(wb_discard && wb_state == ENT_WB_LOST);
    end
  end

  assign lost_o = (lost_q != '0);

  // ===========================================================================
  // Free lists and payload RAMs, one per parity
  // ===========================================================================

  // Each parity has two copies of the payload, one read by the lookup and
  // one by the writeback stage.
  for (genvar parity = 0; parity < 2; parity++) begin : g_parity
    logic [1:0]           free_push;
    logic [1:0][RowW-1:0] free_row;

    // Freed rows join the list a cycle later, which keeps the list write off
    // the lookup path. The row cannot be handed out any earlier anyway.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        free_push <= '0;
      end else begin
        free_push[0] <= free && (index[0] == 1'(parity));
        free_push[1] <= wb_discard && (wb_index[0] == 1'(parity));
      end
    end

    always_ff @(posedge clk_i) begin
      free_row[0] <= index_row(index);
      free_row[1] <= index_row(wb_index);
    end

    thc_out_trk_free u_free (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .avail_o   (alloc_avail_o[parity]),
        .row_o     (alloc_row_o[parity]),
        .take_i    (alloc_i[parity]),
        .free_i    (free_push),
        .free_row_i(free_row)
    );

    thc_ram_1r1w #(
        .Depth(Rows),
        .Width(EntryBits)
    ) u_ram_lookup (
        .clk_i  (clk_i),
        .we_i   (alloc_i[parity]),
        .waddr_i(alloc_row_o[parity]),
        .wdata_i(alloc_entry_i[parity]),
        .re_i   ((walk_go || link_go) && index[0] == 1'(parity)),
        .raddr_i(index_row(index)),
        .rdata_o(look_entry[parity])
    );

    thc_ram_1r1w #(
        .Depth(Rows),
        .Width(EntryBits)
    ) u_ram_wb (
        .clk_i  (clk_i),
        .we_i   (alloc_i[parity]),
        .waddr_i(alloc_row_o[parity]),
        .wdata_i(alloc_entry_i[parity]),
        .re_i   (wb_go && wb_index[0] == 1'(parity)),
        .raddr_i(index_row(wb_index)),
        .rdata_o(wb_entry[parity])
    );
  end

  // ===========================================================================
  // Result stage
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
      wb_valid_q   <= 1'b0;
    end else begin
      look_valid_q <= (act != ACT_NONE);
      wb_valid_q   <= wb_forward || wb_discard;
    end
  end

  always_ff @(posedge clk_i) begin
    look_act_q    <= act;
    look_free_q   <= free;
    look_parity_q <= index[0];
    look_k_q      <= link_msg_q.body.id_b[AckIdW-1:0];
    look_state_q  <= link_msg_q.body.state;
    look_data_q   <= link_data_q;
    wb_discard_q  <= wb_discard;
    wb_index_q    <= wb_index;
    wb_data_q     <= wb_in_q.data;
  end

  assign look_hit = look_entry[look_parity_q];
  assign wb_hit   = wb_entry[wb_index_q[0]];

  // completions and grants to the requester
  always_comb begin
    die_rsp_valid_o[0]   = 1'b0;
    die_rsp_o[0]         = '0;
    die_rsp_o[0].addr    = look_hit.addr;
    die_rsp_o[0].tag     = look_hit.tag;
    die_rsp_o[0].state   = ST_I;
    die_dat_valid_o      = 1'b0;
    die_dat_o.hdr        = '0;
    die_dat_o.hdr.op     = FOP_COMP_DATA;
    die_dat_o.hdr.addr   = look_hit.addr;
    die_dat_o.hdr.tag    = look_hit.tag;
    die_dat_o.hdr.ack_id = {ack_gen_i, look_k_q};
    die_dat_o.hdr.state  = look_state_q;
    die_dat_o.data       = look_data_q;
    unique case (look_act_q)
      ACT_COMP_DATA: die_dat_valid_o = look_valid_q;
      ACT_COMP: begin
        die_rsp_valid_o[0]  = look_valid_q;
        die_rsp_o[0].op     = FOP_COMP;
        die_rsp_o[0].ack_id = {ack_gen_i, look_k_q};
        die_rsp_o[0].state  = look_state_q;
      end
      ACT_COMP_WB: begin
        die_rsp_valid_o[0] = look_valid_q;
        die_rsp_o[0].op    = FOP_COMP;
      end
      ACT_ERR: begin
        die_rsp_valid_o[0] = look_valid_q;
        die_rsp_o[0].op    = FOP_ERR;
      end
      default:       ;
    endcase
  end

  // the whole writeback to the peer, or ERR after a peer loss
  always_comb begin
    link_wb_valid_o          = wb_valid_q && !wb_discard_q;
    link_wb_o                = '0;
    link_wb_o.data           = wb_data_q;
    link_wb_o.msg.mtype      = MSG_WB_DATA;
    link_wb_o.msg.body.addr  = wb_hit.addr;
    link_wb_o.msg.body.state = wb_hit.state;
    link_wb_o.msg.body.epoch = wb_hit.epoch;
    link_wb_o.msg.body.id_a  = IdW'({Bank, wb_index_q});

    die_rsp_valid_o[1]       = wb_valid_q && wb_discard_q;
    die_rsp_o[1]             = '0;
    die_rsp_o[1].op          = FOP_ERR;
    die_rsp_o[1].addr        = wb_hit.addr;
    die_rsp_o[1].tag         = wb_hit.tag;
    die_rsp_o[1].state       = ST_I;
  end

  // a completion that the die answers with COMP_ACK
  assign die_ack_o = look_valid_q && (look_act_q == ACT_COMP_DATA || look_act_q == ACT_COMP);

  assign free_valid_o[0]  = look_valid_q && look_free_q;
  assign free_valid_o[1]  = wb_valid_q && wb_discard_q;
  assign free_epoch_o[0]  = look_hit.epoch;
  assign free_epoch_o[1]  = wb_hit.epoch;
  assign free_wb_o[0]     = free_valid_o[0] && look_hit.op == FOP_WB[1:0];
  assign free_wb_o[1]     = free_valid_o[1];

  // ===========================================================================
  // Errors
  // ===========================================================================

  assign err_unknown_id_o = unknown || wb_unknown;
  assign err_bad_msg_o    = bad;
  assign err_bad_mtype_o  = link_msg_q.mtype;

  // link messages of this bank are of its stream
  always_comb begin
    err_unknown_info_o = '0;
    if (unknown) begin
      err_unknown_info_o.stream    = Bank;
      err_unknown_info_o.mtype     = link_msg_q.mtype;
      err_unknown_info_o.ctx[11:0] = FabTagW'(link_msg_q.body.id_a);
    end else begin
      err_unknown_info_o.stream    = stream_of(wb_in_q.hdr.addr);
      err_unknown_info_o.mtype     = 5'(wb_in_q.hdr.op);
      err_unknown_info_o.ctx[11:0] = wb_in_q.hdr.tag;
      err_unknown_info_o.ctx[31]   = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar parity = 0; parity < 2; parity++) begin : g_check
    `THC_ASSERT(
        bank_alloc_of_free,
        alloc_i[parity] |-> state_q[bank_index(alloc_row_o[parity], 1'(parity))] == ENT_FREE, clk_i,
        rst_ni)
  end
  `THC_ASSERT(bank_free_of_open, free |-> state != ENT_FREE, clk_i, rst_ni)
  `THC_ASSERT(bank_discard_of_open, wb_discard |-> wb_state != ENT_FREE, clk_i, rst_ni)
  `THC_ASSERT(bank_one_writer, !(write_state && (wb_forward || wb_discard) && index == wb_index),
              clk_i, rst_ni)
  `THC_ASSERT(bank_alloc_not_busy, !((alloc_i[0] && write_state && index == bank_index(
              alloc_row_o[0], 1'b0)) || (alloc_i[1] && write_state && index == bank_index(
              alloc_row_o[1], 1'b1))), clk_i, rst_ni)
  `THC_ASSERT(bank_lost_count, !(lost_q == '0 && wb_discard && wb_state == ENT_WB_LOST), clk_i,
              rst_ni)
  `THC_ASSERT_KNOWN(bank_control_known, {walk_valid_i, wb_valid_i, wb_room_i, alloc_i, die_room_i},
                    clk_i, rst_ni)

endmodule
