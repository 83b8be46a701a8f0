// =============================================================================
// thc_once_inv_tags.sv : where the watched tag sits in out_trk
// =============================================================================

// The watched tag sits in exactly one place while the checker has it open,
// and in none otherwise. A place is a slot of a stream's request queue or
// grant queue, an open entry, a result stage or a completion in a die queue. Each place agrees with the
// checker's record of the tag. Grants and lines in flight are tied to their
// entries for every index, because the die names a line by entry and the
// checker learns the tag from the grant. Formal only, because a bench keeps
// every tag and the sums below would then run per tag.
module thc_once_inv_tags
  import thc_pkg::*;
  import thc_out_trk_pkg::*;
#(
    // Invariants a proof task asserts, one bit each in the order of the list
    // below. The others are held from the cycle before, or with Given all of
    // them are taken as proved elsewhere.
    parameter logic [5:0] Prove = '1,
    parameter bit Given = 1'b0,
    localparam logic [5:0] Asserted = Given ? '0 : Prove,
    localparam int unsigned Entries = OutTrkEntries,
    localparam int unsigned ReqPtrW = $clog2(InReqDepth),
    localparam int unsigned ReqCntW = $clog2(InReqDepth + 1),
    localparam int unsigned WbPtrW = $clog2(InWbDepth),
    localparam int unsigned WbCntW = $clog2(InWbDepth + 1),
    localparam int unsigned WaitPtrW = (WbWaitDepth > 1) ? $clog2(WbWaitDepth) : 1,
    localparam logic [WaitPtrW-1:0] WaitPtrMask = WaitPtrW'(WbWaitDepth - 1),
    localparam int unsigned WaitCntW = $clog2(WbWaitDepth + 1),
    localparam int unsigned WaitBits = $bits(wb_wait_t),
    localparam int unsigned RspPtrW = $clog2(DieRspDepth),
    localparam int unsigned RspCntW = $clog2(DieRspDepth + 1),
    localparam int unsigned DatPtrW = $clog2(DieDatDepth),
    localparam int unsigned DatCntW = $clog2(DieDatDepth + 1),
    localparam int unsigned DatRows = DieDatDepth / DatLanes,
    localparam int unsigned DatBufDepth = 2 * DatLanes,
    localparam int unsigned DatBufPtrW = $clog2(DatLanes + 1),
    localparam int unsigned DatPopW = $clog2(DatLanes + 1),
    localparam int unsigned ReqBits = $bits(req_in_t),
    localparam int unsigned DatBits = $bits(fab_dat_t),
    localparam int unsigned MsgBits = $bits(fab_msg_t),
    localparam int unsigned RowPtrW = (Rows > 1) ? $clog2(Rows) : 1,
    localparam logic [RowPtrW-1:0] RowPtrMask = RowPtrW'(Rows - 1),
    localparam int unsigned RowCntW = $clog2(Rows + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    // checker record of the watched tag
    input fab_tag_t watch_i,
    input logic open_i,
    input logic [1:0] kind_i,
    input logic granted_i,
    input logic line_i,
    input logic [Entries-1:0] grant_i,
    input fab_tag_t [Entries-1:0] grant_tag_i,
    // request queues per stream
    input logic [ReqBits-1:0] req0_mem_i[InReqDepth],
    input logic [ReqBits-1:0] req1_mem_i[InReqDepth],
    input logic [NumStreams-1:0][ReqPtrW-1:0] req_rd_i,
    input logic [NumStreams-1:0][ReqPtrW-1:0] req_wr_i,
    input logic [NumStreams-1:0][ReqCntW-1:0] req_count_i,
    // writeback line queue
    input logic [DatBits-1:0] wb_mem_i[InWbDepth],
    input logic [WbPtrW-1:0] wb_rd_i,
    input logic [WbPtrW-1:0] wb_wr_i,
    input logic [WbCntW-1:0] wb_count_i,
    // grant queues per stream
    input logic [WaitBits-1:0] wait0_mem_i[WbWaitDepth],
    input logic [WaitBits-1:0] wait1_mem_i[WbWaitDepth],
    input logic [NumStreams-1:0][WaitPtrW-1:0] wait_rd_i,
    input logic [NumStreams-1:0][WaitCntW-1:0] wait_count_i,
    // free-row queues per bank and parity
    input logic [NumStreams-1:0][1:0][RowPtrW-1:0] rows_rd_i,
    input logic [NumStreams-1:0][1:0][RowPtrW-1:0] rows_wr_i,
    input logic [NumStreams-1:0][1:0][RowCntW-1:0] rows_count_i,
    // die response queue
    input logic [MsgBits-1:0] rsp_mem_i[DieRspDepth],
    input logic [RspPtrW-1:0] rsp_rd_i,
    input logic [RspPtrW-1:0] rsp_wr_i,
    input logic [RspCntW-1:0] rsp_count_i,
    // die data queue
    input logic [DatBits-1:0] dat_ram0_i[DatRows],
    input logic [DatBits-1:0] dat_ram1_i[DatRows],
    input logic [DatBits-1:0] dat_rdata0_i,
    input logic [DatBits-1:0] dat_rdata1_i,
    input logic [DatBits-1:0] dat_buf_i[DatBufDepth],
    input logic [DatPtrW-1:0] dat_wr_i,
    input logic [DatPtrW-1:0] dat_fetch_i,
    input logic [DatCntW-1:0] dat_count_i,
    input logic [DatCntW-1:0] dat_unfetched_i,
    input logic [DatPopW-1:0] dat_inflight_i,
    input logic dat_inflight_bank_i,
    input logic [DatBufPtrW-1:0] dat_buf_rd_i,
    input logic [DatBufPtrW-1:0] dat_buf_wr_i,
    input logic [DatBufPtrW:0] dat_buf_count_i,
    // banks
    input entry_state_e bank0_state_i[BankEntries],
    input entry_state_e bank1_state_i[BankEntries],
    input logic [NumStreams-1:0][1:0] alloc_q_i,
    input logic [NumStreams-1:0][1:0][RowW-1:0] alloc_row_i,
    input logic [NumStreams-1:0][1:0][2:0] alloc_state_i,
    input logic [NumStreams-1:0] look_valid_i,
    input logic [NumStreams-1:0][2:0] look_act_i,
    input logic [NumStreams-1:0] look_free_i,
    input logic [NumStreams-1:0] look_parity_i,
    input logic [NumStreams-1:0] wbs_valid_i,
    input logic [NumStreams-1:0] wbs_discard_i,
    input logic [NumStreams-1:0][BankIdxW-1:0] wbs_index_i,
    input logic [NumStreams-1:0] wb_in_valid_i,
    input fab_tag_t [NumStreams-1:0] wb_in_tag_i,
    // payload copies per bank and parity, lookup and writeback
    input logic [EntryBits-1:0] look_ram00_i[Rows],
    input logic [EntryBits-1:0] look_ram01_i[Rows],
    input logic [EntryBits-1:0] look_ram10_i[Rows],
    input logic [EntryBits-1:0] look_ram11_i[Rows],
    input logic [EntryBits-1:0] wb_ram00_i[Rows],
    input logic [EntryBits-1:0] wb_ram01_i[Rows],
    input logic [EntryBits-1:0] wb_ram10_i[Rows],
    input logic [EntryBits-1:0] wb_ram11_i[Rows],
    input entry_t [NumStreams-1:0][1:0] look_rdata_i,
    input entry_t [NumStreams-1:0][1:0] wb_rdata_i
);

  localparam logic [1:0] KindRead = 2'd0;
  localparam logic [1:0] KindUpgrade = 2'd1;
  localparam logic [1:0] KindWb = 2'd2;
  localparam int unsigned SumW = 8;

  typedef logic [OutIdW-1:0] index_t;

  // ===========================================================================
  // Entries as the banks see them
  // ===========================================================================

  // The state of an entry allocated in the last cycle is still in the
  // allocation register, so the bank's own bypass is repeated here.
  entry_state_e [Entries-1:0] state;
  entry_t       [Entries-1:0] payload;
  entry_t       [Entries-1:0] payload_wb;
  logic         [Entries-1:0] open;
  logic         [Entries-1:0] waits_line;

  function automatic entry_t row_of(input logic [EntryBits-1:0] word);
    return entry_t'(word);
  endfunction

  always_comb begin
    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      for (int unsigned entry = 0; entry < BankEntries; entry++) begin
        int unsigned  index;
        int unsigned  row;
        int unsigned  parity;
        entry_state_e stored;
        index  = bank * BankEntries + entry;
        row    = entry / 2;
        parity = entry % 2;
        stored = (bank == 0) ? bank0_state_i[entry] : bank1_state_i[entry];
        if (alloc_q_i[bank][parity] && alloc_row_i[bank][parity] == RowW'(row)) begin
          stored = entry_state_e'(alloc_state_i[bank][parity]);
        end
        state[index] = stored;
        unique case ({
          bank[0], parity[0]
        })
          2'b00: begin
            payload[index]    = row_of(look_ram00_i[row]);
            payload_wb[index] = row_of(wb_ram00_i[row]);
          end
          2'b01: begin
            payload[index]    = row_of(look_ram01_i[row]);
            payload_wb[index] = row_of(wb_ram01_i[row]);
          end
          2'b10: begin
            payload[index]    = row_of(look_ram10_i[row]);
            payload_wb[index] = row_of(wb_ram10_i[row]);
          end
          default: begin
            payload[index]    = row_of(look_ram11_i[row]);
            payload_wb[index] = row_of(wb_ram11_i[row]);
          end
        endcase
        open[index]       = stored != ENT_FREE;
        waits_line[index] = stored == ENT_WB_DATA || stored == ENT_WB_LOST;
      end
    end
  end

  // ===========================================================================
  // Queue slots
  // ===========================================================================

  req_in_t  [ NumStreams-1:0][InReqDepth-1:0] req_slot;
  logic     [ NumStreams-1:0][InReqDepth-1:0] req_valid;
  fab_dat_t [  InWbDepth-1:0]                 wb_slot;
  logic     [  InWbDepth-1:0]                 wb_valid;
  wb_wait_t [ NumStreams-1:0][WbWaitDepth-1:0] wait_slot;
  logic     [ NumStreams-1:0][WbWaitDepth-1:0] wait_valid;
  fab_msg_t [DieRspDepth-1:0]                 rsp_slot;
  logic     [DieRspDepth-1:0]                 rsp_valid;
  fab_dat_t [DatBufDepth-1:0]                 buf_slot;
  logic     [DatBufDepth-1:0]                 buf_valid;
  fab_dat_t [   DatLanes-1:0]                 flight_slot;
  logic     [   DatLanes-1:0]                 flight_valid;
  fab_dat_t [DieDatDepth-1:0]                 ram_slot;
  logic     [DieDatDepth-1:0]                 ram_valid;

  // Slots are taken where they sit and counted when they lie between the
  // read pointer and the count, which keeps the pointers off the data.
  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned slot = 0; slot < InReqDepth; slot++) begin
        logic [ReqPtrW-1:0] offset;
        offset = ReqPtrW'(slot) - req_rd_i[stream];
        req_slot[stream][slot] = req_in_t'((stream == 0) ? req0_mem_i[slot] : req1_mem_i[slot]);
        req_valid[stream][slot] = ReqCntW'(offset) < req_count_i[stream];
      end
    end
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned slot = 0; slot < WbWaitDepth; slot++) begin
        logic [WaitPtrW-1:0] offset;
        offset = WaitPtrMask & (WaitPtrW'(slot) - wait_rd_i[stream]);
        wait_slot[stream][slot] = wb_wait_t'((stream == 0) ? wait0_mem_i[slot] : wait1_mem_i[slot]);
        wait_valid[stream][slot] = WaitCntW'(offset) < wait_count_i[stream];
      end
    end
    for (int unsigned slot = 0; slot < InWbDepth; slot++) begin
      logic [WbPtrW-1:0] offset;
      offset         = WbPtrW'(slot) - wb_rd_i;
      wb_slot[slot]  = fab_dat_t'(wb_mem_i[slot]);
      wb_valid[slot] = WbCntW'(offset) < wb_count_i;
    end
    for (int unsigned slot = 0; slot < DieRspDepth; slot++) begin
      logic [RspPtrW-1:0] offset;
      offset          = RspPtrW'(slot) - rsp_rd_i;
      rsp_slot[slot]  = fab_msg_t'(rsp_mem_i[slot]);
      rsp_valid[slot] = RspCntW'(offset) < rsp_count_i;
    end
    for (int unsigned slot = 0; slot < DatBufDepth; slot++) begin
      logic [DatBufPtrW-1:0] offset;
      offset          = DatBufPtrW'(slot) - dat_buf_rd_i;
      buf_slot[slot]  = fab_dat_t'(dat_buf_i[slot]);
      buf_valid[slot] = (DatBufPtrW + 1)'(offset) < dat_buf_count_i;
    end
    // Slot s of the data queue sits in RAM bank s mod 2, and a fetch of n
    // slots reads n banks from the one of its first slot.
    for (int unsigned bank = 0; bank < DatLanes; bank++) begin
      logic offset;
      offset             = bank[0] ^ dat_inflight_bank_i;
      flight_slot[bank]  = bank[0] ? fab_dat_t'(dat_rdata1_i) : fab_dat_t'(dat_rdata0_i);
      flight_valid[bank] = DatPopW'(offset) < dat_inflight_i;
    end
    for (int unsigned slot = 0; slot < DieDatDepth; slot++) begin
      logic [DatPtrW-1:0] offset;
      offset          = DatPtrW'(slot) - dat_fetch_i;
      ram_slot[slot]  = slot[0] ? fab_dat_t'(dat_ram1_i[slot/2]) : fab_dat_t'(dat_ram0_i[slot/2]);
      ram_valid[slot] = DatCntW'(offset) < dat_unfetched_i;
    end
  end

  // ===========================================================================
  // Places of the watched tag
  // ===========================================================================

  function automatic logic [1:0] kind_of_op(logic [1:0] op);
    unique case (op)
      2'(FOP_UPGRADE): return KindUpgrade;
      2'(FOP_WB):      return KindWb;
      default:         return KindRead;
    endcase
  endfunction

  function automatic logic is_done(fab_op_e op);
    return op == FOP_COMP || op == FOP_ERR;
  endfunction

  // a completion the record allows
  function automatic logic done_fits(logic [1:0] kind, logic granted, logic line, fab_op_e op);
    unique case (kind)
      KindRead:    return op == FOP_ERR || op == FOP_COMP_DATA;
      KindUpgrade: return op == FOP_ERR || op == FOP_COMP || op == FOP_COMP_DATA;
      KindWb:      return (op == FOP_ERR && (line || !granted)) || (op == FOP_COMP && line);
      default:     return 1'b0;
    endcase
  endfunction

  // Each place sets its own bit, and no bit may follow a set one, instead
  // of a sum of the places. A sum over a queue with free pointers is hard
  // for the induction step, while two set bits point back to two slots of
  // the cycle before.
  localparam int unsigned AtReq = 0;
  localparam int unsigned AtWait = AtReq + NumStreams * InReqDepth;
  localparam int unsigned AtEntry = AtWait + NumStreams * WbWaitDepth;
  localparam int unsigned AtLook = AtEntry + Entries;
  localparam int unsigned AtDiscard = AtLook + NumStreams;
  localparam int unsigned AtRsp = AtDiscard + NumStreams;
  localparam int unsigned AtBuf = AtRsp + DieRspDepth;
  localparam int unsigned AtFlight = AtBuf + DatBufDepth;
  localparam int unsigned AtRam = AtFlight + DatLanes;
  localparam int unsigned TagPlaces = AtRam + DieDatDepth;
  localparam int unsigned LineAtWb = DieRspDepth;
  localparam int unsigned LineAtBank = LineAtWb + InWbDepth;
  localparam int unsigned LineAtGrant = LineAtBank + NumStreams;
  localparam int unsigned LinePlaces = LineAtGrant + 1;

  function automatic logic tag_one_at_most(logic [TagPlaces-1:0] has);
    logic result;
    logic later;
    result = 1'b1;
    later  = 1'b0;
    for (int place = TagPlaces - 1; place >= 0; place--) begin
      if (has[place] && later) begin
        result = 1'b0;
      end
      later = later || has[place];
    end
    return result;
  endfunction

  function automatic logic line_one_at_most(logic [LinePlaces-1:0] has);
    logic result;
    logic later;
    result = 1'b1;
    later  = 1'b0;
    for (int place = LinePlaces - 1; place >= 0; place--) begin
      if (has[place] && later) begin
        result = 1'b0;
      end
      later = later || has[place];
    end
    return result;
  endfunction

  logic [  TagPlaces-1:0] places;
  logic                   places_agree;
  logic [DieRspDepth-1:0] grants_watched;

  always_comb begin
    places         = '0;
    grants_watched = '0;
    places_agree   = kind_i != 2'd3 && (kind_i == KindWb || (!granted_i && !line_i));

    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned slot = 0; slot < InReqDepth; slot++) begin
        if (req_valid[stream][slot] && req_slot[stream][slot].msg.tag == watch_i) begin
          places[AtReq+stream*InReqDepth+slot] = 1'b1;
          if (kind_of_op(req_slot[stream][slot].msg.op[1:0]) != kind_i || granted_i || line_i) begin
            places_agree = 1'b0;
          end
        end
      end
    end

    // a writeback in the grant queue has no entry and no grant yet
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned slot = 0; slot < WbWaitDepth; slot++) begin
        if (wait_valid[stream][slot] && wait_slot[stream][slot].tag == watch_i) begin
          places[AtWait+stream*WbWaitDepth+slot] = 1'b1;
          places_agree &= kind_i == KindWb && !granted_i && !line_i;
        end
      end
    end

    for (int unsigned index = 0; index < Entries; index++) begin
      if (open[index] && payload[index].tag == watch_i) begin
        places[AtEntry+index] = 1'b1;
        unique case (state[index])
          ENT_READ: places_agree &= kind_i == KindRead && !granted_i && !line_i;
          ENT_UPGRADE: places_agree &= kind_i == KindUpgrade && !granted_i && !line_i;
          ENT_WB_COMP: places_agree &= kind_i == KindWb && granted_i && line_i;
          default: places_agree &= kind_i == KindWb;
        endcase
      end
    end

    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      entry_t looked;
      entry_t discarded;
      looked    = look_rdata_i[bank][look_parity_i[bank]];
      discarded = wb_rdata_i[bank][wbs_index_i[bank][0]];
      if (look_valid_i[bank] && looked.tag == watch_i) begin
        places[AtLook+bank] = 1'b1;
        unique case (lookup_act_e'(look_act_i[bank]))
          ACT_COMP_DATA: places_agree &= kind_i == KindRead || kind_i == KindUpgrade;
          ACT_COMP: places_agree &= kind_i == KindUpgrade;
          ACT_COMP_WB: places_agree &= kind_i == KindWb && line_i;
          default: places_agree &= kind_i != KindWb || line_i;
        endcase
      end
      if (wbs_valid_i[bank] && wbs_discard_i[bank] && discarded.tag == watch_i) begin
        places[AtDiscard+bank] = 1'b1;
        places_agree &= kind_i == KindWb && line_i;
      end
    end

    for (int unsigned slot = 0; slot < DieRspDepth; slot++) begin
      if (rsp_valid[slot] && rsp_slot[slot].tag == watch_i) begin
        if (is_done(rsp_slot[slot].op)) begin
          places[AtRsp+slot] = 1'b1;
          places_agree &= done_fits(kind_i, granted_i, line_i, rsp_slot[slot].op);
        end else begin
          grants_watched[slot] = 1'b1;
        end
      end
    end

    for (int unsigned slot = 0; slot < DatBufDepth; slot++) begin
      if (buf_valid[slot] && buf_slot[slot].hdr.tag == watch_i) begin
        places[AtBuf+slot] = 1'b1;
        places_agree &= kind_i == KindRead || kind_i == KindUpgrade;
      end
    end
    for (int unsigned lane = 0; lane < DatLanes; lane++) begin
      if (flight_valid[lane] && flight_slot[lane].hdr.tag == watch_i) begin
        places[AtFlight+lane] = 1'b1;
        places_agree &= kind_i == KindRead || kind_i == KindUpgrade;
      end
    end
    for (int unsigned slot = 0; slot < DieDatDepth; slot++) begin
      if (ram_valid[slot] && ram_slot[slot].hdr.tag == watch_i) begin
        places[AtRam+slot] = 1'b1;
        places_agree &= kind_i == KindRead || kind_i == KindUpgrade;
      end
    end
  end

  logic places_one;
  logic grant_one;

  always_comb begin
    logic later;
    places_one = (places != '0) == open_i && tag_one_at_most(places);
    grant_one  = 1'b1;
    later      = 1'b0;
    for (int slot = DieRspDepth - 1; slot >= 0; slot--) begin
      if (grants_watched[slot] && later) begin
        grant_one = 1'b0;
      end
      later = later || grants_watched[slot];
    end
  end

  // ===========================================================================
  // Grants and lines per entry
  // ===========================================================================

  // An entry that waits for its line has exactly one of: a WB_GRANT in the
  // die queue, a grant taken by the die, or its line on the way in.
  logic [Entries-1:0][LinePlaces-1:0] stages;
  logic                               grants_agree;

  always_comb begin
    stages       = '0;
    grants_agree = 1'b1;
    for (int unsigned slot = 0; slot < DieRspDepth; slot++) begin
      if (rsp_valid[slot]) begin
        unique case (rsp_slot[slot].op)
          FOP_WB_GRANT: begin
            index_t index;
            index = index_t'(rsp_slot[slot].ack_id);
            grants_agree &= (rsp_slot[slot].ack_id >> OutIdW) == '0;
            grants_agree &= rsp_slot[slot].tag == payload[index].tag;
            grants_agree &= waits_line[index];
            stages[index][slot] = 1'b1;
            // the die sees the grant before any WB_DATA
            if (rsp_slot[slot].tag == watch_i) begin
              grants_agree &= open_i && kind_i == KindWb && !granted_i && !line_i;
            end
          end
          FOP_COMP, FOP_ERR: ;
          default: grants_agree = 1'b0;
        endcase
      end
    end
    for (int unsigned slot = 0; slot < InWbDepth; slot++) begin
      if (wb_valid[slot]) begin
        grants_agree &= (wb_slot[slot].hdr.tag >> OutIdW) == '0;
        stages[index_t'(wb_slot[slot].hdr.tag)][LineAtWb+slot] = 1'b1;
      end
    end
    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      if (wb_in_valid_i[bank]) begin
        grants_agree &= (wb_in_tag_i[bank] >> OutIdW) == '0;
        grants_agree &= wb_in_tag_i[bank][OutIdW-1] == bank[0];
        stages[index_t'(wb_in_tag_i[bank])][LineAtBank+bank] = 1'b1;
      end
    end
    for (int unsigned index = 0; index < Entries; index++) begin
      stages[index][LineAtGrant] = grant_i[index];
      grants_agree &= (stages[index] != '0) == waits_line[index];
      grants_agree &= line_one_at_most(stages[index]);
      if (grant_i[index]) begin
        grants_agree &= grant_tag_i[index] == payload[index].tag;
      end
      if (waits_line[index] && payload[index].tag == watch_i) begin
        grants_agree &= granted_i == (stages[index][LineAtWb-1:0] == '0);
        grants_agree &= line_i == (stages[index][LineAtGrant-1:LineAtWb] != '0);
      end
    end
  end

  // ===========================================================================
  // Queues and stages
  // ===========================================================================

  logic queues_whole;
  logic banks_whole;

  always_comb begin
    logic [SumW-1:0] rsp_due;
    logic [SumW-1:0] dat_due;
    rsp_due = '0;
    dat_due = '0;
    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      if (look_valid_i[bank] && look_act_i[bank] != 3'(ACT_COMP_DATA)) begin
        rsp_due = rsp_due + 1'b1;
      end
      if (look_valid_i[bank] && look_act_i[bank] == 3'(ACT_COMP_DATA)) begin
        dat_due = dat_due + 1'b1;
      end
      if (wbs_valid_i[bank] && wbs_discard_i[bank]) begin
        rsp_due = rsp_due + 1'b1;
      end
    end
    queues_whole = wb_count_i <= WbCntW'(InWbDepth)
        && wb_wr_i == wb_rd_i + WbPtrW'(wb_count_i)
        && SumW'(rsp_count_i) + rsp_due <= SumW'(DieRspDepth)
        && rsp_wr_i == rsp_rd_i + RspPtrW'(rsp_count_i)
        && SumW'(dat_count_i) + dat_due <= SumW'(DieDatDepth)
        && SumW'(dat_count_i) == SumW'(dat_unfetched_i) + SumW'(dat_inflight_i)
           + SumW'(dat_buf_count_i)
        && dat_wr_i == dat_fetch_i + DatPtrW'(dat_unfetched_i)
        && dat_buf_wr_i == dat_buf_rd_i + DatBufPtrW'(dat_buf_count_i)
        && SumW'(dat_buf_count_i) + SumW'(dat_inflight_i) <= SumW'(DatBufDepth)
        && SumW'(dat_inflight_i) <= SumW'(DatLanes);

    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        if (rows_wr_i[bank][parity] != (RowPtrMask & (rows_rd_i[bank][parity]
            + RowPtrW'(rows_count_i[bank][parity])))) begin
          queues_whole = 1'b0;
        end
      end
    end
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      queues_whole &= req_count_i[stream] <= ReqCntW'(InReqDepth)
          && req_wr_i[stream] == req_rd_i[stream] + ReqPtrW'(req_count_i[stream]);
      for (int unsigned slot = 0; slot < InReqDepth; slot++) begin
        if (req_valid[stream][slot] && req_slot[stream][slot].msg.op > FOP_WB) begin
          queues_whole = 1'b0;
        end
      end
    end

    banks_whole = 1'b1;
    for (int unsigned index = 0; index < Entries; index++) begin
      unique case (state[index])
        ENT_FREE, ENT_READ, ENT_UPGRADE, ENT_WB_DATA, ENT_WB_COMP, ENT_WB_LOST: ;
        default: banks_whole = 1'b0;
      endcase
      banks_whole &= !open[index] || payload_wb[index].tag == payload[index].tag;
    end
    for (int unsigned bank = 0; bank < NumStreams; bank++) begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        if (alloc_q_i[bank][parity]) begin
          unique case (entry_state_e'(alloc_state_i[bank][parity]))
            ENT_READ, ENT_UPGRADE, ENT_WB_DATA: ;
            default: banks_whole = 1'b0;
          endcase
        end
      end
      if (look_valid_i[bank]) begin
        banks_whole &= look_free_i[bank];
        unique case (lookup_act_e'(look_act_i[bank]))
          ACT_COMP_DATA, ACT_COMP, ACT_COMP_WB, ACT_ERR: ;
          default: banks_whole = 1'b0;
        endcase
      end
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

`ifdef FORMAL
  logic [5:0] holds;
  logic [5:0] held_q;

  assign holds = {banks_whole, queues_whole, grants_agree, grant_one, places_agree, places_one};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '1;
    end else begin
      held_q <= holds;
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (Asserted[0]) tag_places_one : assert (holds[0]);
      if (Asserted[1]) tag_places_agree : assert (holds[1]);
      if (Asserted[2]) tag_grant_one : assert (holds[2]);
      if (Asserted[3]) tag_grants_agree : assert (holds[3]);
      if (Asserted[4]) tag_queues_whole : assert (holds[4]);
      if (Asserted[5]) tag_banks_whole : assert (holds[5]);
      if (Given) begin
        tag_places_given : assume ((holds | Asserted) == '1);
      end else begin
        tag_places_held : assume ((held_q | Asserted) == '1);
      end
    end
  end
`endif

endmodule
