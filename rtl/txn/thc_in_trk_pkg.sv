// =============================================================================
// thc_in_trk_pkg.sv : in_trk and snp_retry sizes and records
// =============================================================================

package thc_in_trk_pkg;

  import thc_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Tables that take two allocations a cycle are split into an even and an
  // odd bank. Allocation lane 0 takes the even bank and lane 1 the odd bank.
  localparam int unsigned NumBanks = 2;

  localparam int unsigned KeepRows = RetainLines / NumBanks;
  localparam int unsigned KeepW = $clog2(RetainLines);

  localparam int unsigned SnpIdRows = SnpIds / NumBanks;
  localparam int unsigned SnpRowW = $clog2(SnpIdRows);

  localparam int unsigned IdCntW = $clog2(SnpIds + 1);

  // One in_trk half per stream. A handle given out is {stream, index}, the
  // index {row, bank} where the table is banked.
  localparam int unsigned HalfReqEntries = InReqEntries / NumStreams;
  localparam int unsigned HalfReqRows = HalfReqEntries / NumBanks;
  localparam int unsigned HalfReqRowW = $clog2(HalfReqRows);
  localparam int unsigned HalfReqIdxW = HalfReqRowW + 1;
  localparam int unsigned HalfReqRamDepth = 2 ** HalfReqRowW;

  localparam int unsigned HalfAckEntries = AckEntries / NumStreams;
  localparam int unsigned HalfAckRows = HalfAckEntries / NumBanks;
  localparam int unsigned HalfAckRowW = $clog2(HalfAckRows);

  localparam int unsigned HalfWrBufLines = WrBufLines / NumStreams;
  localparam int unsigned HalfWrBufW = $clog2(HalfWrBufLines);

  localparam int unsigned HalfSnpEntries = SnpEntries / NumStreams;
  localparam int unsigned HalfSnpEntRows = HalfSnpEntries / NumBanks;
  localparam int unsigned HalfSnpEntW = $clog2(HalfSnpEntries);

  localparam int unsigned HalfSnpIds = SnpIds / NumStreams;
  localparam int unsigned HalfSnpIdW = $clog2(HalfSnpIds);

  // die answer lanes of a half: two responses, then a line
  localparam int unsigned AnsLanes = 3;

  // snoop timer, wide enough that an unchecked entry cannot wrap
  localparam int unsigned TimeoutW = 20;
  localparam int unsigned StampW = TimeoutW + 1;

  // A retry takes the next epoch of its snoop, so a snoop stops retrying
  // before its epoch could come round to one already sent.
  localparam int unsigned MaxRetries = 2 ** EpochW - 1;

  // ===========================================================================
  // Queues in flops
  // ===========================================================================

  localparam int unsigned DieRspInDepth = 8;
  localparam int unsigned DieDatInDepth = 4;
  localparam int unsigned DieSnpInDepth = 4;
  localparam int unsigned SnpInDepth = 4;  // cache answers and SNP_ACK at the snoop table
  localparam int unsigned SnpInCntW = $clog2(SnpInDepth + 1);
  localparam int unsigned SnpRespDepth = 8;  // cache answers of a half, three lanes in
  localparam int unsigned SnpRespCntW = $clog2(SnpRespDepth + 1);
  localparam int unsigned GrantDepth = 8;
  localparam int unsigned OwnDepth = 8;

  localparam int unsigned DieReqOutDepth = 8;
  localparam int unsigned DieSnpOutDepth = 8;
  localparam int unsigned DieRspOutDepth = 16;
  localparam int unsigned DieDatOutDepth = 4;
  localparam int unsigned LinkMsgOutDepth = 16;
  localparam int unsigned LinkDatOutDepth = 8;
  localparam int unsigned SnpAnswerWait = 16;  // pack-ready cycles a snoop answer yields

  // ===========================================================================
  // Request entries
  // ===========================================================================

  typedef enum logic [2:0] {
    REQ_FREE    = 3'd0,
    REQ_READ    = 3'd1,  // RD_SHARED or RD_UNIQUE at the home
    REQ_UPGRADE = 3'd2,  // UPGRADE at the home
    REQ_WB_HOME = 3'd4,  // line buffered, WB at the home, waits for WB_GRANT or COMP
    REQ_WB_SENT = 3'd5   // WB_DATA sent to the home and buffer freed, waits for COMP
  } req_state_e;

  // written at allocation, read by the die answer
  typedef struct packed {
    msg_id_t           requester;
    logic [AckIdW-1:0] ack;
  } req_info_t;

  // die answers of a half counted by the queues they can push
  typedef struct packed {
    logic [1:0] rsp;       // COMP or ERR_RSP to the peer
    logic [1:0] rdat;      // COMP_DATA to the peer
    logic [1:0] complete;  // home tag owed, or COMP_ACK in cleanup
    logic [1:0] grant;     // line read for the home
    logic [1:0] snoop;     // cache answer for the snoop table
  } ans_class_t;

  // an entry allocated in one bank of a half
  typedef struct packed {
    req_state_e             state;
    logic [HalfReqRowW-1:0] row;
    req_info_t              info;
  } req_alloc_t;

  // a granted writeback, waiting for its line read
  typedef struct packed {
    logic [HalfWrBufW-1:0] buffer;
    fab_tag_t              tag;
  } grant_t;

  // a completion whose home tag goes into the acknowledgement table
  typedef struct packed {
    logic [HalfAckRowW-1:0] row;
    line_addr_t             addr;
    fab_tag_t               tag;
  } ack_own_t;

  // a granted writeback line, held until the home takes it
  typedef struct packed {
    moesi_e     state;
    line_addr_t addr;
    line_data_t data;
  } wb_line_t;

  // ===========================================================================
  // Acknowledgement table
  // ===========================================================================

  // home tag and line of a completion awaiting COMP_ACK
  typedef struct packed {
    line_addr_t addr;
    fab_tag_t   tag;
  } ack_rec_t;

  typedef enum logic [1:0] {
    ACK_FREE     = 2'd0,
    ACK_RESERVED = 2'd1,  // held by an open read
    ACK_OWED     = 2'd2   // completion sent, waits for COMP_ACK
  } ack_state_e;

  // ===========================================================================
  // Snoop table and retained lines
  // ===========================================================================

  typedef enum logic [1:0] {
    SID_FREE     = 2'd0,
    SID_ACTIVE   = 2'd1,  // snoop entry n at the caches
    SID_RETAINED = 2'd2,  // data answer kept in line r until SNP_ACK
    SID_WAITING  = 2'd3   // new snoop in the wait queue, not yet at the caches
  } sid_state_e;

  typedef enum logic [1:0] {
    SNE_FREE   = 2'd0,
    SNE_ACTIVE = 2'd1,
    SNE_ORPHAN = 2'd2   // peer lost, the cache answer is dropped
  } sne_state_e;

  typedef struct packed {
    sne_state_e        state;
    logic [SnpIdW-1:0] sid;
    logic              stream;
    epoch_t            epoch;
    logic [KeepW-1:0]  line;
  } sne_t;

  typedef struct packed {
    moesi_e     state;
    line_addr_t addr;
    line_data_t data;
  } keep_line_t;

  // ===========================================================================
  // snp_retry entries
  // ===========================================================================

  // read by the retry sweep
  typedef struct packed {
    logic [StampW-1:0] stamp;
    epoch_t            retries;
    line_addr_t        addr;
    logic              inv;
    logic              stream;
  } sweep_rec_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // room in an output queue for this cycle's pushes and at most `most` more
  function automatic logic room_for(int unsigned count, int unsigned pushes, int unsigned depth,
                                    int unsigned most);
    return count + pushes + most <= depth;
  endfunction

  function automatic fab_op_e fab_op_of(msg_type_e mtype);
    unique case (mtype)
      MSG_RD_SHARED: return FOP_RD_SHARED;
      MSG_RD_UNIQUE: return FOP_RD_UNIQUE;
      MSG_UPGRADE:   return FOP_UPGRADE;
      MSG_SNP_INV:   return FOP_SNP_INV;
      default:       return FOP_SNP_SHARED;
    endcase
  endfunction

endpackage
