// =============================================================================
// thc_out_trk_pkg.sv : out_trk entry formats and sizes
// =============================================================================

package thc_out_trk_pkg;

  import thc_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // An index is {bank, row, parity}. The bank is the stream of the line, and
  // even and odd entries of a bank sit in separate RAMs, so a bank can take
  // two allocations in one cycle.
  localparam int unsigned BankEntries = OutTrkEntries / NumStreams;
  localparam int unsigned BankIdxW = $clog2(BankEntries);
  localparam int unsigned Rows = BankEntries / 2;
  // A bank half of one row (4 entries in all) still gets a one-bit row
  // number, which is always zero.
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned OpenCntW = OutIdW + 1;
  localparam int unsigned NumEpochs = 2 ** EpochW;

  // queue depths
  localparam int unsigned InReqDepth = 32;  // per stream
  localparam int unsigned InAckDepth = 8;
  localparam int unsigned InWbDepth = 4;
  localparam int unsigned LinkReqDepth = 8;
  localparam int unsigned LinkAckDepth = 8;
  localparam int unsigned LinkWbDepth = 16;  // writeback line queue, one place per grant
  localparam int unsigned DieRspDepth = 32;
  localparam int unsigned DieDatDepth = 8;

  // writebacks waiting for a grant, per stream, without an entry
  localparam int unsigned WbWaitDepth = (BankEntries < 64) ? BankEntries : 64;

  // A COMP_ACK handle given to the die is {generation, k}. The generation
  // takes the ack_id bits above k, and each of its values counts the handles
  // the die holds. Answers wait while the current count is 1,024 or more,
  // which a peer with AckEntries entries never causes.
  localparam int unsigned AckGenW = FabTagW - AckIdW;
  localparam int unsigned AckGens = 2 ** AckGenW;
  localparam int unsigned AckCntW = AckIdW + 2;

  // Granted writebacks of a stream hold at most half of its bank, so the
  // other requests of the stream keep the rest while the peer holds lines.
  // A bank with room to spare lets them fill the line places, the builder's
  // 4 lines, the link's writeback pool and the peer's write-data buffers of
  // the stream, so that every writeback credit can be in use.
  localparam int unsigned WbPoolFill = LinkWbDepth + 4 + thc_txn_pkg::WdatCredits + WrBufLines / 2;
  localparam int unsigned WbOpenMax =
      (BankEntries / 2 < WbPoolFill && BankEntries > WbPoolFill) ? WbPoolFill : BankEntries / 2;
  localparam int unsigned WbOpenW = $clog2(WbOpenMax + 1);

  // issue limits that leave room for every message already in flight
  localparam int unsigned DieRspIssueMax = DieRspDepth - 12;
  localparam int unsigned DieDatIssueMax = DieDatDepth - 4;
  localparam int unsigned LinkReqIssueMax = LinkReqDepth - 2;

  // ===========================================================================
  // Entry state, in flops
  // ===========================================================================

  typedef enum logic [2:0] {
    ENT_FREE    = 3'd0,
    ENT_READ    = 3'd1,  // RD_SHARED or RD_UNIQUE, waits for COMP_DATA
    ENT_UPGRADE = 3'd2,  // waits for COMP or COMP_DATA
    ENT_WB_DATA = 3'd4,  // waits for its grant, then for WB_DATA
    ENT_WB_COMP = 3'd5,  // WB_DATA sent, waits for COMP
    ENT_WB_LOST = 3'd6   // peer lost, waits for WB_DATA to discard
  } entry_state_e;

  // ===========================================================================
  // Entry payload, in RAM
  // ===========================================================================

  typedef struct packed {
    logic       plane;
    epoch_t     epoch;
    moesi_e     state;  // as held, for a writeback
    logic [1:0] op;     // fab_op_e of the request, bits 1:0
    fab_tag_t   tag;
    line_addr_t addr;
  } entry_t;

  localparam int unsigned EntryBits = $bits(entry_t);

  // request waiting for an entry, with its route lookup
  typedef struct packed {
    logic     stream;
    logic     plane;
    fab_msg_t msg;
  } req_in_t;

  // writeback waiting for a line place, an entry and its grant
  typedef struct packed {
    logic       plane;
    moesi_e     state;
    fab_tag_t   tag;
    line_addr_t addr;
  } wb_wait_t;

  typedef logic [AckGenW-1:0] ack_gen_t;

  // COMP_ACK on its way to the link, stream taken from the address on entry
  typedef struct packed {
    logic       stream;
    line_addr_t addr;
    msg_id_t    id;
  } ack_t;

  // ===========================================================================
  // Lookup actions
  // ===========================================================================

  typedef enum logic [2:0] {
    ACT_NONE      = 3'd0,
    ACT_COMP_DATA = 3'd1,
    ACT_COMP      = 3'd2,  // completion of an upgrade, with k and state
    ACT_COMP_WB   = 3'd3,  // completion of a writeback
    ACT_ERR       = 3'd5
  } lookup_act_e;

  // ===========================================================================
  // Index and row
  // ===========================================================================

  // With one row per bank half the row number is wider than the index above
  // the parity bit. Its extra bit is always zero and is dropped here.
  function automatic logic [BankIdxW-1:0] bank_index(logic [RowW-1:0] row, logic parity);
    return BankIdxW'({row, parity});
  endfunction

  // The index is widened first so that a one-bit index shifts to zero.
  function automatic logic [RowW-1:0] index_row(logic [BankIdxW-1:0] index);
    return RowW'({1'b0, index} >> 1);
  endfunction

endpackage
