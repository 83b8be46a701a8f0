// =============================================================================
// thc_once_inv_rows.sv : out_trk row, queue and owed-entry invariants
// =============================================================================

`include "thc_assert.svh"

// Every row of a bank half is in exactly one place: never handed out, in the
// free-row queue, on its way into that queue, allocated and waiting for its
// state write, or open. Every entry has at most one link message in flight
// or is owed at most one answer, and the bank state says which message that
// is. Every granted writeback has exactly one grant or line on its way.
module thc_once_inv_rows
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_out_trk_pkg::*;
#(
    // Invariants a proof task asserts, one bit each in the order of the list
    // below. The others are held from the cycle before, or with Given all of
    // them are taken as proved elsewhere.
    parameter logic [15:0] Prove = '1,
    parameter bit Given = 1'b0,
    localparam logic [15:0] Asserted = Given ? '0 : Prove,
    localparam int unsigned Entries = OutTrkEntries,
    // the free-row queue keeps a one-bit pointer at one row, held at zero
    localparam int unsigned RowPtrW = (Rows > 1) ? $clog2(Rows) : 1,
    localparam logic [RowPtrW-1:0] RowPtrMask = RowPtrW'(Rows - 1),
    localparam int unsigned RowCntW = $clog2(Rows + 1),
    localparam int unsigned ReqPtrW = $clog2(LinkReqDepth),
    localparam int unsigned ReqCntW = $clog2(LinkReqDepth + 1),
    localparam int unsigned LinePtrW = $clog2(LinkWbDepth),
    localparam int unsigned LineCntW = $clog2(LinkWbDepth + 1),
    localparam int unsigned DiePtrW = $clog2(DieRspDepth),
    localparam int unsigned DieCntW = $clog2(DieRspDepth + 1),
    localparam int unsigned WbPtrW = $clog2(InWbDepth),
    localparam int unsigned WbCntW = $clog2(InWbDepth + 1),
    // grant queues, one per stream
    localparam int unsigned WaitPtrW = (WbWaitDepth > 1) ? $clog2(WbWaitDepth) : 1,
    localparam logic [WaitPtrW-1:0] WaitPtrMask = WaitPtrW'(WbWaitDepth - 1),
    localparam int unsigned WaitCntW = $clog2(WbWaitDepth + 1),
    // die data queue, in banks of DatLanes
    localparam int unsigned DatPtrW = $clog2(DieDatDepth),
    localparam int unsigned DatCntW = $clog2(DieDatDepth + 1),
    localparam int unsigned DatBankW = $clog2(DatLanes),
    localparam int unsigned DatRows = DieDatDepth / DatLanes,
    localparam int unsigned DatBufDepth = 2 * DatLanes,
    localparam int unsigned DatPopW = $clog2(DatLanes + 1),
    localparam int unsigned DatBufCntW = DatPopW + 1,
    // place counts never wrap
    localparam int unsigned RowSumW = $clog2(Rows + 4),
    // places an entry's message or grant can take
    localparam int unsigned MsgPlaces = LinkReqDepth + LinkWbDepth + 3,
    localparam int unsigned GrantPlaces = DieRspDepth + InWbDepth + 2,
    // writeback places of one stream
    localparam int unsigned HeldW = $clog2(LinkWbDepth + BankEntries + 2),
    localparam int unsigned MaxPlaces = (MsgPlaces > GrantPlaces) ? MsgPlaces : GrantPlaces
) (
    input logic clk_i,
    input logic rst_ni,
    // free rows, per bank and parity
    input logic [NumStreams-1:0][1:0][RowW:0] fresh_i,
    input logic [NumStreams-1:0][1:0][RowPtrW-1:0] rows_read_i,
    input logic [NumStreams-1:0][1:0][RowPtrW-1:0] rows_write_i,
    input logic [NumStreams-1:0][1:0][RowCntW-1:0] rows_count_i,
    input logic [RowW-1:0] bank0_rows0_i[Rows],
    input logic [RowW-1:0] bank0_rows1_i[Rows],
    input logic [RowW-1:0] bank1_rows0_i[Rows],
    input logic [RowW-1:0] bank1_rows1_i[Rows],
    input logic [NumStreams-1:0][1:0][1:0] free_push_i,
    input logic [NumStreams-1:0][1:0][1:0][RowW-1:0] free_row_i,
    // bank state and the allocation write
    input entry_state_e bank0_state_i[BankEntries],
    input entry_state_e bank1_state_i[BankEntries],
    input logic [NumStreams-1:0][1:0] alloc_i,
    input logic [NumStreams-1:0][1:0][RowW-1:0] alloc_row_i,
    input entry_state_e [NumStreams-1:0][1:0] alloc_state_i,
    // link request queues
    input logic [NumStreams-1:0][ReqPtrW-1:0] req_read_i,
    input logic [NumStreams-1:0][ReqPtrW-1:0] req_write_i,
    input logic [NumStreams-1:0][ReqCntW-1:0] req_count_i,
    input txn_msg_t link0_req_i[LinkReqDepth],
    input txn_msg_t link1_req_i[LinkReqDepth],
    // writeback line queues, first slice
    input logic [NumStreams-1:0][LinePtrW-1:0] line_read_i,
    input logic [NumStreams-1:0][LinePtrW-1:0] line_write_i,
    input logic [NumStreams-1:0][LineCntW-1:0] line_count_i,
    input logic [TxnDatBits-1:0] link0_line_i[LinkWbDepth],
    input logic [TxnDatBits-1:0] link1_line_i[LinkWbDepth],
    input logic [NumStreams-1:0][LineCntW-1:0] line_pending_i,
    // bank link input and result stages
    input logic [NumStreams-1:0] link_valid_i,
    input logic [NumStreams-1:0] link_data_i,
    input txn_msg_t [NumStreams-1:0] link_msg_i,
    input logic [NumStreams-1:0] look_valid_i,
    input lookup_act_e [NumStreams-1:0] look_act_i,
    input logic [NumStreams-1:0] result_valid_i,
    input logic [NumStreams-1:0] result_discard_i,
    input logic [NumStreams-1:0][BankIdxW-1:0] result_index_i,
    // writeback lines from the die
    input logic [WbPtrW-1:0] wb_read_i,
    input logic [WbPtrW-1:0] wb_write_i,
    input logic [WbCntW-1:0] wb_count_i,
    input fab_dat_t wb_line_i[InWbDepth],
    input logic [NumStreams-1:0] bank_wb_valid_i,
    input fab_tag_t [NumStreams-1:0] bank_wb_tag_i,
    // grant queue pointers
    input logic [NumStreams-1:0][WaitPtrW-1:0] wait_read_i,
    input logic [NumStreams-1:0][WaitPtrW-1:0] wait_write_i,
    input logic [NumStreams-1:0][WaitCntW-1:0] wait_count_i,
    // die response queue
    input logic [DiePtrW-1:0] die_read_i,
    input logic [DiePtrW-1:0] die_write_i,
    input logic [DieCntW-1:0] die_count_i,
    input fab_msg_t die_rsp_i[DieRspDepth],
    // die data queue
    input logic [DatCntW-1:0] dat_count_i,
    input logic [DatCntW-1:0] dat_unfetched_i,
    input logic [DatPopW-1:0] dat_inflight_i,
    input logic [DatBankW-1:0] dat_inflight_bank_i,
    input logic [DatPtrW-1:0] dat_fetch_i,
    input logic [DatPtrW-1:0] dat_write_i,
    input logic [DatPopW-1:0] dat_buf_read_i,
    input logic [DatPopW-1:0] dat_buf_write_i,
    input logic [DatBufCntW-1:0] dat_buf_count_i,
    input fab_dat_t dat_buf_i[DatBufDepth],
    input fab_dat_t dat_ram0_i[DatRows],
    input fab_dat_t dat_ram1_i[DatRows],
    input fab_dat_t [DatLanes-1:0] dat_ram_out_i,
    // peer loss
    input logic lost_i,
    input logic reject_i,
    input logic walk_i,
    // the same two inputs as registered by the proof harness
    input logic harness_lost_i,
    input logic harness_reject_i,
    // error flags, a cycle behind the banks
    input logic err_unknown_id_i,
    input logic err_bad_msg_i,
    // checker
    input logic [Entries-1:0] owed_i,
    input logic [Entries-1:0][1:0] owed_kind_i,
    input logic [Entries-1:0] grant_i
);

  typedef logic [OutIdW-1:0] index_t;

  // owed kinds of the checker
  localparam logic [1:0] KindRead = 2'd0;
  localparam logic [1:0] KindUpgrade = 2'd1;
  localparam logic [1:0] KindWb = 2'd2;

  entry_state_e [   Entries-1:0]      state;
  entry_state_e [   Entries-1:0]      view;
  logic         [NumStreams-1:0][1:0] rows_ok;
  logic         [NumStreams-1:0][1:0] rows_bounded;
  logic         [NumStreams-1:0][1:0] alloc_ok;
  logic         [   Entries-1:0]      state_known;
  logic         [   Entries-1:0]      message_once;
  logic         [   Entries-1:0]      message_fits;
  logic         [   Entries-1:0]      grant_once;
  logic         [NumStreams-1:0]      queues_bounded;
  logic         [NumStreams-1:0]      queue_banks;
  logic         [NumStreams-1:0]      pending_ok;
  logic         [NumStreams-1:0]      link_ok;
  logic                               die_ok;
  logic                               dat_ok;
  logic                               wb_ok;
  logic                               lost_ok;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [RowW-1:0] queued_row(logic bank, logic parity, int unsigned slot);
    unique case ({
      bank, parity
    })
      2'b00:   return bank0_rows0_i[slot];
      2'b01:   return bank0_rows1_i[slot];
      2'b10:   return bank1_rows0_i[slot];
      default: return bank1_rows1_i[slot];
    endcase
  endfunction

  // Each place sets its own bit, and no bit may follow a set one, instead
  // of a sum of the places. A sum over a queue with free pointers is hard
  // for the induction step, while two set bits point back to two slots of
  // the cycle before.
  function automatic logic one_at_most(logic [MaxPlaces-1:0] has);
    logic result;
    logic later;
    result = 1'b1;
    later  = 1'b0;
    for (int place = MaxPlaces - 1; place >= 0; place--) begin
      if (has[place] && later) begin
        result = 1'b0;
      end
      later = later || has[place];
    end
    return result;
  endfunction

  function automatic txn_msg_t req_slot(logic bank, int unsigned slot);
    return bank ? link1_req_i[slot] : link0_req_i[slot];
  endfunction

  function automatic txn_msg_t line_slot(logic bank, int unsigned slot);
    return txn_msg_t'(bank ? link1_line_i[slot][TxnMsgBits-1:0] : link0_line_i[slot][TxnMsgBits-1:0]);
  endfunction

  function automatic logic waits(entry_state_e entry_state);
    return entry_state == ENT_READ || entry_state == ENT_UPGRADE || entry_state == ENT_WB_COMP;
  endfunction

  function automatic logic granted(entry_state_e entry_state);
    return entry_state == ENT_WB_DATA || entry_state == ENT_WB_LOST;
  endfunction

  function automatic logic known(entry_state_e entry_state);
    return entry_state == ENT_FREE || entry_state == ENT_READ || entry_state == ENT_UPGRADE
        || entry_state == ENT_WB_DATA || entry_state == ENT_WB_COMP || entry_state == ENT_WB_LOST;
  endfunction

  // answers the state of an entry takes
  function automatic logic answer_fits(entry_state_e entry_state, msg_type_e mtype);
    unique case (mtype)
      MSG_COMP_DATA: return entry_state == ENT_READ || entry_state == ENT_UPGRADE;
      MSG_COMP:      return entry_state == ENT_UPGRADE || entry_state == ENT_WB_COMP;
      MSG_ERR_RSP:   return waits(entry_state);
      default:       return 1'b0;
    endcase
  endfunction

  function automatic logic kind_fits(entry_state_e entry_state, logic [1:0] kind);
    unique case (kind)
      KindRead:    return entry_state == ENT_READ;
      KindUpgrade: return entry_state == ENT_UPGRADE;
      KindWb:      return entry_state == ENT_WB_COMP;
      default:     return 1'b0;
    endcase
  endfunction

  function automatic logic request_fits(entry_state_e entry_state, msg_type_e mtype);
    unique case (mtype)
      MSG_RD_SHARED, MSG_RD_UNIQUE: return entry_state == ENT_READ;
      MSG_UPGRADE:                  return entry_state == ENT_UPGRADE;
      default:                      return 1'b0;
    endcase
  endfunction

  // ===========================================================================
  // Entry states as the lookup sees them
  // ===========================================================================

  // A new entry's state is written a cycle after its row is taken, and the
  // bank passes it around the array until then.
  always_comb begin
    for (int unsigned entry = 0; entry < BankEntries; entry++) begin
      state[entry]             = bank0_state_i[entry];
      state[BankEntries+entry] = bank1_state_i[entry];
    end
    view = state;
    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        if (alloc_i[bank][parity]) begin
          view[index_t'({
            1'(bank), bank_index(alloc_row_i[bank][parity], 1'(parity))
          })] = alloc_state_i[bank][parity];
        end
      end
    end
  end

  // ===========================================================================
  // Free rows
  // ===========================================================================

  always_comb begin
    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        rows_bounded[bank][parity] = fresh_i[bank][parity] <= (RowW + 1)'(Rows)
            && rows_write_i[bank][parity]
               == (RowPtrMask & (rows_read_i[bank][parity] + RowPtrW'(rows_count_i[bank][parity])))
            && rows_count_i[bank][parity] <= RowCntW'(Rows)
            && (RowW + 1)'(rows_count_i[bank][parity]) <= fresh_i[bank][parity];
        alloc_ok[bank][parity] = !alloc_i[bank][parity]
            || (32'(alloc_row_i[bank][parity]) < Rows
                && state[index_t'({1'(bank), bank_index(alloc_row_i[bank][parity], 1'(parity))})] ==
            ENT_FREE && (alloc_state_i[bank][parity] == ENT_READ || alloc_state_i[bank][parity] ==
                         ENT_UPGRADE || alloc_state_i[bank][parity] == ENT_WB_DATA));
        rows_ok[bank][parity] = 1'b1;
        // With one row per bank half the row register is wider than the row.
        for (int unsigned slot = 0; slot < Rows; slot++) begin
          if (RowCntW'(RowPtrMask & (RowPtrW'(slot) - rows_read_i[bank][parity]))
              < rows_count_i[bank][parity]
              && 32'(queued_row(
                  1'(bank), 1'(parity), slot
              )) >= Rows) begin
            rows_ok[bank][parity] = 1'b0;
          end
        end
        for (int unsigned port = 0; port < 2; port++) begin
          if (free_push_i[bank][parity][port] && 32'(free_row_i[bank][parity][port]) >= Rows) begin
            rows_ok[bank][parity] = 1'b0;
          end
        end
        for (int unsigned row = 0; row < Rows; row++) begin
          logic [RowSumW-1:0] places;
          logic               busy;
          places = RowSumW'((RowW + 1)'(row) >= fresh_i[bank][parity]);
          for (int unsigned slot = 0; slot < Rows; slot++) begin
            logic [RowPtrW-1:0] offset;
            offset = RowPtrMask & (RowPtrW'(slot) - rows_read_i[bank][parity]);
            if (RowCntW'(offset) < rows_count_i[bank][parity] && queued_row(
                    1'(bank), 1'(parity), slot
                ) == RowW'(row)) begin
              places = places + 1'b1;
            end
          end
          for (int unsigned port = 0; port < 2; port++) begin
            if (free_push_i[bank][parity][port] && free_row_i[bank][parity][port] == RowW'(row)) begin
              places = places + 1'b1;
            end
          end
          busy = state[index_t'({1'(bank), bank_index(RowW'(row), 1'(parity))})] != ENT_FREE ||
              (alloc_i[bank][parity] && alloc_row_i[bank][parity] == RowW'(row));
          if (places + RowSumW'(busy) != RowSumW'(1)) begin
            rows_ok[bank][parity] = 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Link messages and owed answers
  // ===========================================================================

  // An entry has at most one of: its request in a link request queue, its
  // line in the result stage or a line queue, its answer in the bank's link
  // input register, or an answer owed by the peer. The state of the entry
  // fits whichever it has. Messages taken by pack while requests are
  // refused, or dropped by a peer loss, leave the entry waiting with none.
  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      logic                 bank;
      logic [ BankIdxW-1:0] row;
      logic [MaxPlaces-1:0] has;
      logic                 fits;
      bank   = index_t'(entry) >= index_t'(BankEntries);
      row    = BankIdxW'(entry);
      has    = '0;
      has[0] = owed_i[entry];
      fits   = !owed_i[entry] || kind_fits(view[entry], owed_kind_i[entry]);
      for (int unsigned slot = 0; slot < LinkReqDepth; slot++) begin
        logic [ReqPtrW-1:0] offset;
        offset = ReqPtrW'(slot) - req_read_i[bank];
        if (ReqCntW'(offset) < req_count_i[bank] && req_slot(
                bank, slot
            ).body.id_a == msg_id_t'(entry)) begin
          has[1+slot] = 1'b1;
          fits        = fits && request_fits(view[entry], req_slot(bank, slot).mtype);
        end
      end
      if (result_valid_i[bank] && !result_discard_i[bank] && result_index_i[bank] == row) begin
        has[1+LinkReqDepth] = 1'b1;
        fits                = fits && view[entry] == ENT_WB_COMP;
      end
      for (int unsigned slot = 0; slot < LinkWbDepth; slot++) begin
        logic [LinePtrW-1:0] offset;
        offset = LinePtrW'(slot) - line_read_i[bank];
        if (LineCntW'(offset) < line_count_i[bank] && line_slot(
                bank, slot
            ).body.id_a == msg_id_t'(entry)) begin
          has[2+LinkReqDepth+slot] = 1'b1;
          fits                     = fits && view[entry] == ENT_WB_COMP;
        end
      end
      if (link_valid_i[bank] && link_msg_i[bank].body.id_a == msg_id_t'(entry)) begin
        has[2+LinkReqDepth+LinkWbDepth] = 1'b1;
        fits = fits && answer_fits(view[entry], link_msg_i[bank].mtype);
      end
      message_once[entry] = one_at_most(has);
      message_fits[entry] = fits;
      state_known[entry]  = known(state[entry]);
    end
  end

  // every queued message names an entry of its own bank
  always_comb begin
    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      queues_bounded[bank] = req_count_i[bank] <= ReqCntW'(LinkReqDepth)
          && req_write_i[bank] == req_read_i[bank] + ReqPtrW'(req_count_i[bank])
          && line_write_i[bank] == line_read_i[bank] + LinePtrW'(line_count_i[bank])
          && (LineCntW + 1)'(line_count_i[bank]) + (LineCntW + 1)'(line_pending_i[bank])
             <= (LineCntW + 1)'(LinkWbDepth)
          && wait_count_i[bank] <= WaitCntW'(WbWaitDepth)
          && wait_write_i[bank] == (WaitPtrMask & (wait_read_i[bank] + WaitPtrW'(wait_count_i[bank])));
      queue_banks[bank] = 1'b1;
      for (int unsigned slot = 0; slot < LinkReqDepth; slot++) begin
        logic [ReqPtrW-1:0] offset;
        offset = ReqPtrW'(slot) - req_read_i[bank];
        if (ReqCntW'(offset) < req_count_i[bank] && (req_slot(
                1'(bank), slot
            ).body.id_a >> (OutIdW - 1)) != msg_id_t'(bank)) begin
          queue_banks[bank] = 1'b0;
        end
      end
      for (int unsigned slot = 0; slot < LinkWbDepth; slot++) begin
        logic [LinePtrW-1:0] offset;
        offset = LinePtrW'(slot) - line_read_i[bank];
        if (LineCntW'(offset) < line_count_i[bank] && (line_slot(
                1'(bank), slot
            ).body.id_a >> (OutIdW - 1)) != msg_id_t'(bank)) begin
          queue_banks[bank] = 1'b0;
        end
      end
      link_ok[bank] = !link_valid_i[bank]
          || ((link_msg_i[bank].body.id_a >> (OutIdW - 1)) == msg_id_t'(bank)
              && link_data_i[bank] == (link_msg_i[bank].mtype == MSG_COMP_DATA)
              && (link_msg_i[bank].mtype == MSG_COMP_DATA || link_msg_i[bank].mtype == MSG_COMP
                  || link_msg_i[bank].mtype == MSG_ERR_RSP));
    end
  end

  // ===========================================================================
  // Granted writebacks
  // ===========================================================================

  // A writeback entry has its grant in the die response queue, a grant
  // taken by the die, or its line in the input queue or the bank's line
  // register. A writeback in the grant queue has no entry yet. Writeback
  // places are held from the grant until the result stage.
  always_comb begin
    logic [NumStreams-1:0][HeldW-1:0] held;
    held = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      logic                 bank;
      logic [MaxPlaces-1:0] has;
      bank   = index_t'(entry) >= index_t'(BankEntries);
      has    = '0;
      has[0] = grant_i[entry];
      if (granted(view[entry])) begin
        held[bank] = held[bank] + 1'b1;
      end
      for (int unsigned slot = 0; slot < DieRspDepth; slot++) begin
        logic [DiePtrW-1:0] offset;
        offset = DiePtrW'(slot) - die_read_i;
        if (DieCntW'(offset) < die_count_i && die_rsp_i[slot].op == FOP_WB_GRANT
            && die_rsp_i[slot].ack_id == fab_tag_t'(entry)) begin
          has[1+slot] = 1'b1;
        end
      end
      for (int unsigned slot = 0; slot < InWbDepth; slot++) begin
        logic [WbPtrW-1:0] offset;
        offset = WbPtrW'(slot) - wb_read_i;
        if (WbCntW'(offset) < wb_count_i && wb_line_i[slot].hdr.tag == fab_tag_t'(entry)) begin
          has[1+DieRspDepth+slot] = 1'b1;
        end
      end
      if (bank_wb_valid_i[bank] && bank_wb_tag_i[bank] == fab_tag_t'(entry)) begin
        has[1+DieRspDepth+InWbDepth] = 1'b1;
      end
      grant_once[entry] = (has != '0) == granted(view[entry]) && one_at_most(has);
    end
    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      pending_ok[bank] = HeldW'(line_pending_i[bank]) == held[bank] + HeldW'(result_valid_i[bank]);
    end
  end

  // Lines in the input queue and the line registers name an entry, and the
  // line register one of its own bank.
  always_comb begin
    wb_ok = 1'b1;
    for (int unsigned slot = 0; slot < InWbDepth; slot++) begin
      logic [WbPtrW-1:0] offset;
      offset = WbPtrW'(slot) - wb_read_i;
      if (WbCntW'(offset) < wb_count_i && (wb_line_i[slot].hdr.tag >> OutIdW) != '0) begin
        wb_ok = 1'b0;
      end
    end
    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      if (bank_wb_valid_i[bank] && (bank_wb_tag_i[bank] >> (OutIdW - 1)) != fab_tag_t'(bank)) begin
        wb_ok = 1'b0;
      end
    end
    wb_ok = wb_ok && wb_count_i <= WbCntW'(InWbDepth)
        && wb_write_i == wb_read_i + WbPtrW'(wb_count_i);
  end

  // ===========================================================================
  // Die responses
  // ===========================================================================

  // The die response queue holds only completions and grants, and has room
  // for every result already looked up.
  always_comb begin
    logic [DieCntW:0] coming;
    coming = (DieCntW + 1)'(die_count_i);
    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      if (look_valid_i[bank] && look_act_i[bank] != ACT_COMP_DATA) begin
        coming = coming + 1'b1;
      end
      if (result_valid_i[bank] && result_discard_i[bank]) begin
        coming = coming + 1'b1;
      end
    end
    die_ok = coming <= (DieCntW + 1)'(DieRspDepth)
        && die_write_i == die_read_i + DiePtrW'(die_count_i);
    for (int unsigned slot = 0; slot < DieRspDepth; slot++) begin
      logic [DiePtrW-1:0] offset;
      offset = DiePtrW'(slot) - die_read_i;
      if (DieCntW'(offset) < die_count_i && die_rsp_i[slot].op != FOP_COMP
          && die_rsp_i[slot].op != FOP_ERR && die_rsp_i[slot].op != FOP_WB_GRANT) begin
        die_ok = 1'b0;
      end
      if (DieCntW'(offset) < die_count_i && die_rsp_i[slot].op == FOP_WB_GRANT
          && (die_rsp_i[slot].ack_id >> OutIdW) != '0) begin
        die_ok = 1'b0;
      end
    end
  end

  // Every line in the die data queue, in its RAM banks, read out of them or
  // in its output buffer, is a COMP_DATA. The counts of those parts add up
  // and leave room for every COMP_DATA already looked up.
  always_comb begin
    logic [DatCntW:0] coming;
    coming = (DatCntW + 1)'(dat_count_i);
    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      if (look_valid_i[bank] && look_act_i[bank] == ACT_COMP_DATA) begin
        coming = coming + 1'b1;
      end
    end
    dat_ok = coming <= (DatCntW + 1)'(DieDatDepth)
        && (DatCntW + 1)'(dat_count_i) == (DatCntW + 1)'(dat_unfetched_i)
           + (DatCntW + 1)'(dat_inflight_i) + (DatCntW + 1)'(dat_buf_count_i)
        && (DatBufCntW + 1)'(dat_buf_count_i) + (DatBufCntW + 1)'(dat_inflight_i)
           <= (DatBufCntW + 1)'(DatBufDepth)
        && dat_inflight_i <= DatPopW'(DatLanes)
        && dat_write_i == dat_fetch_i + DatPtrW'(dat_unfetched_i)
        && dat_buf_write_i == dat_buf_read_i + DatPopW'(dat_buf_count_i);
    for (int unsigned slot = 0; slot < DatBufDepth; slot++) begin
      logic [DatPopW-1:0] offset;
      offset = DatPopW'(slot) - dat_buf_read_i;
      if (DatBufCntW'(offset) < dat_buf_count_i && dat_buf_i[slot].hdr.op != FOP_COMP_DATA) begin
        dat_ok = 1'b0;
      end
    end
    for (int unsigned slot = 0; slot < DieDatDepth; slot++) begin
      logic     [DatPtrW-1:0] offset;
      fab_dat_t               line;
      offset = DatPtrW'(slot) - dat_fetch_i;
      line   = (slot % DatLanes == 0) ? dat_ram0_i[slot/DatLanes] : dat_ram1_i[slot/DatLanes];
      if (DatCntW'(offset) < dat_unfetched_i && line.hdr.op != FOP_COMP_DATA) begin
        dat_ok = 1'b0;
      end
    end
    for (int unsigned lane = 0; lane < DatLanes; lane++) begin
      for (int unsigned bank = 0; bank < DatLanes; bank++) begin
        if (DatPopW'(lane) < dat_inflight_i
            && DatBankW'(bank) == dat_inflight_bank_i + DatBankW'(lane)
            && dat_ram_out_i[bank].hdr.op != FOP_COMP_DATA) begin
          dat_ok = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Peer loss
  // ===========================================================================

  // From the loss to the end of the walk requests are refused, nothing is
  // owed and the walk finds the link queues empty.
  always_comb begin
    lost_ok = !(lost_i && walk_i) && (harness_lost_i || !lost_i) && (harness_reject_i || !reject_i);
    if (lost_i || walk_i) begin
      lost_ok = lost_ok && reject_i && owed_i == '0;
    end
    if (walk_i) begin
      for (int unsigned bank = 0; bank < NumStreams; bank++) begin
        lost_ok = lost_ok && req_count_i[bank] == '0 && line_count_i[bank] == '0
            && !link_valid_i[bank] && !(result_valid_i[bank] && !result_discard_i[bank]);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifdef FORMAL
  logic [15:0] holds;
  logic [15:0] held_q;

  assign holds = {
    !err_unknown_id_i && !err_bad_msg_i,
    lost_ok,
    dat_ok,
    die_ok,
    wb_ok,
    &pending_ok,
    &grant_once,
    &link_ok,
    &queue_banks,
    &queues_bounded,
    &message_fits,
    &message_once,
    &state_known,
    &alloc_ok,
    &rows_bounded,
    &rows_ok
  };

  // A task that proves some of the invariants takes the others from the
  // cycle before, where another task proves them. No invariant can then
  // fail first, so the tasks together prove all of them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '1;
    end else begin
      held_q <= holds;
    end
  end

  // Unclocked, so that the induction assumes each invariant in the state it
  // starts from.
  always_comb begin
    if (rst_ni) begin
      if (Asserted[0]) inv_rows_once : assert (holds[0]);
      if (Asserted[1]) inv_rows_bounded : assert (holds[1]);
      if (Asserted[2]) inv_alloc_free : assert (holds[2]);
      if (Asserted[3]) inv_state_known : assert (holds[3]);
      if (Asserted[4]) inv_message_once : assert (holds[4]);
      if (Asserted[5]) inv_message_fits : assert (holds[5]);
      if (Asserted[6]) inv_queue_bounded : assert (holds[6]);
      if (Asserted[7]) inv_queue_bank : assert (holds[7]);
      if (Asserted[8]) inv_link_input : assert (holds[8]);
      if (Asserted[9]) inv_grant_once : assert (holds[9]);
      if (Asserted[10]) inv_line_places : assert (holds[10]);
      if (Asserted[11]) inv_line_tags : assert (holds[11]);
      if (Asserted[12]) inv_die_rsp : assert (holds[12]);
      if (Asserted[13]) inv_die_dat : assert (holds[13]);
      if (Asserted[14]) inv_peer_lost : assert (holds[14]);
      if (Asserted[15]) inv_no_error : assert (holds[15]);
      if (Given) begin
        rows_given : assume ((holds | Asserted) == '1);
      end else begin
        rows_held : assume ((held_q | Asserted) == '1);
      end
    end
  end
`else
  // the bind names two banks, and the line message sits in the first slice
  `THC_ASSERT_INIT(inv_shape, NumStreams == 2 && TxnDatBits >= TxnMsgBits)
  `THC_ASSERT(inv_rows_once, &rows_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_rows_bounded, &rows_bounded, clk_i, rst_ni)
  `THC_ASSERT(inv_alloc_free, &alloc_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_state_known, &state_known, clk_i, rst_ni)
  `THC_ASSERT(inv_message_once, &message_once, clk_i, rst_ni)
  `THC_ASSERT(inv_message_fits, &message_fits, clk_i, rst_ni)
  `THC_ASSERT(inv_queue_bounded, &queues_bounded, clk_i, rst_ni)
  `THC_ASSERT(inv_queue_bank, &queue_banks, clk_i, rst_ni)
  `THC_ASSERT(inv_link_input, &link_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_grant_once, &grant_once, clk_i, rst_ni)
  `THC_ASSERT(inv_line_places, &pending_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_line_tags, wb_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_die_rsp, die_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_die_dat, dat_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_peer_lost, lost_ok, clk_i, rst_ni)
  `THC_ASSERT(inv_no_error, !err_unknown_id_i && !err_bad_msg_i, clk_i, rst_ni)
`endif

endmodule
