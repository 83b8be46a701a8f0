// =============================================================================
// thc_pkg.sv : shared widths, formats and messages
// =============================================================================

package thc_pkg;

  // ===========================================================================
  // Build sizes
  // ===========================================================================

`ifdef THC_REDUCED
  localparam int unsigned OutTrkEntries = 64;
  localparam int unsigned InTrkEntries = 32;
  localparam int unsigned SnpEntries = 8;
  localparam int unsigned SnpIds = 32;
`else
  localparam int unsigned OutTrkEntries = 512;
  localparam int unsigned InTrkEntries = 256;
  localparam int unsigned SnpEntries = 64;
  localparam int unsigned SnpIds = 256;
`endif

  // in_trk request section is what the snoop section leaves
  localparam int unsigned InReqEntries = InTrkEntries - SnpEntries;
  localparam int unsigned AckEntries = 512;
  localparam int unsigned WrBufLines = 64;
  localparam int unsigned RetainLines = SnpEntries;

  localparam int unsigned OutIdW = $clog2(OutTrkEntries);
  localparam int unsigned InIdW = $clog2(InTrkEntries);
  localparam int unsigned SnpIdW = $clog2(SnpIds);
  // The top snoop ID bit names the stream, so each stream owns half the IDs.
  localparam int unsigned SnpStreamIds = SnpIds / 2;
  localparam int unsigned AckIdW = $clog2(AckEntries);

  // ===========================================================================
  // Planes, lanes and the flit
  // ===========================================================================

  localparam int unsigned NumPlanes = 2;
  localparam int unsigned NumStreams = 2;
  localparam int unsigned NumLanes = 18;
  localparam int unsigned NumCols = 17;
  localparam int unsigned PayCols = 16;
  localparam int unsigned RowParCol = 16;
  localparam int unsigned SpareLane = 17;
  localparam int unsigned HalfLanes = 9;
  localparam int unsigned UiPerFlit = 64;
  localparam int unsigned PayRows = 63;
  localparam int unsigned ColParRow = 63;

  localparam int unsigned PayloadBits = 1008;
  localparam int unsigned CtrlBits = 24;
  localparam int unsigned CrcBits = 32;
  localparam int unsigned SlotBits = 952;
  localparam int unsigned DataBits = 512;
  localparam int unsigned HdrBits = 110;
  localparam int unsigned NumHdrSlots = 4;
  localparam int unsigned CrcMsgBytes = 122;

  localparam int unsigned SeqW = 8;
  localparam int unsigned ReplayDepth = 256;
  localparam int unsigned MaxOutstanding = 255;
  localparam int unsigned EpochW = 4;
  localparam int unsigned OutageW = 8;
  localparam int unsigned LaneCodeW = 6;
  localparam int unsigned LaneIdxW = 5;
  localparam int unsigned LineAddrW = 40;
  localparam int unsigned PhysAddrW = 46;

  // one plane at the PHY: a 64-bit word per physical lane, bit i is UI i
  typedef logic [NumLanes-1:0][UiPerFlit-1:0] phy_word_t;

  // coded flit: a 64-bit word per logical column, bit r is row r
  typedef logic [NumCols-1:0][UiPerFlit-1:0] code_word_t;

  // per-column and per-row check results
  typedef logic [NumCols-1:0] col_vec_t;
  typedef logic [UiPerFlit-1:0] row_vec_t;
  typedef logic [NumLanes-1:0] lane_vec_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [OutageW-1:0] outage_t;
  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [DataBits-1:0] line_data_t;
  typedef logic [CrcBits-1:0] crc_t;

  // ===========================================================================
  // Lane-management codes
  // ===========================================================================

  // The receiver of a direction asks, the transmitter answers GO on flit S-1.
  typedef enum logic [LaneCodeW-1:0] {
    LC_NOP        = 6'h00,
    LC_SPARE_BASE = 6'h01,  // 0x01..0x11: column (code - 0x01) onto the spare
    LC_UNSPARE    = 6'h12,  // spared column back to its own lane
    LC_HALF_BASE  = 6'h13,  // 0x13..0x24: half width without lane (code - 0x13)
    LC_FULL       = 6'h25,  // half width off
    LC_GO         = 6'h30,  // transmitter: new map from the next sequenced flit
    LC_ACK        = 6'h31   // receiver: new map taken
  } lane_code_e;

  localparam int unsigned LcSpareLast = 32'h11;
  localparam int unsigned LcHalfLast = 32'h24;

  // receive or transmit lane map
  typedef struct packed {
    logic                spare_used;
    logic [LaneIdxW-1:0] spare_col;   // logical column carried by the spare
    logic                half;
    logic [LaneIdxW-1:0] half_bad;    // physical lane left out in half width
  } lane_map_t;

  localparam lane_map_t LaneMapStraight = '{
      spare_used: 1'b0,
      spare_col: '0,
      half: 1'b0,
      half_bad: '0
  };

  // framing word on the free ninth position of a half-width second cycle
  localparam logic [UiPerFlit-1:0] HalfFrameWord = 64'hB4E1_9C2D_7A63_0F58;

  // ===========================================================================
  // Control field and payload
  // ===========================================================================

  // ctrl occupies payload bits 23:0, seq in 7:0
  typedef struct packed {
    logic [LaneCodeW-1:0] lane_code;
    logic                 nak;
    logic                 seqd;
    seq_t                 ack;
    seq_t                 seq;
  } ctrl_t;

  // ===========================================================================
  // Header slot messages
  // ===========================================================================

  typedef enum logic [4:0] {
    MSG_NONE       = 5'd0,
    MSG_CREDIT     = 5'd1,
    MSG_PLANE_DOWN = 5'd2,
    MSG_RD_SHARED  = 5'd4,
    MSG_RD_UNIQUE  = 5'd5,
    MSG_UPGRADE    = 5'd6,
    MSG_WB_REQ     = 5'd7,   // not sent, refused as a bad type
    MSG_SNP_SHARED = 5'd8,
    MSG_SNP_INV    = 5'd9,
    MSG_COMP       = 5'd12,
    MSG_COMP_ACK   = 5'd13,
    MSG_WB_GRANT   = 5'd14,  // not sent, refused as a bad type
    MSG_SNP_RSP    = 5'd15,
    MSG_SNP_ACK    = 5'd16,
    MSG_ERR_RSP    = 5'd17,
    MSG_COMP_DATA  = 5'd20,
    MSG_SNP_DATA   = 5'd21,
    MSG_WB_DATA    = 5'd22
  } msg_type_e;

  typedef enum logic [2:0] {
    CLS_NONE = 3'd0,
    CLS_LINK = 3'd1,
    CLS_REQ  = 3'd2,
    CLS_SNP  = 3'd3,
    CLS_RSP  = 3'd4,
    CLS_DAT  = 3'd5
  } msg_class_e;

  // data pools of a stream's data store
  typedef enum logic {
    POOL_RDAT = 1'b0,
    POOL_WDAT = 1'b1
  } data_pool_e;

  typedef enum logic [2:0] {
    ST_I = 3'd0,
    ST_S = 3'd1,
    ST_E = 3'd2,
    ST_O = 3'd3,
    ST_M = 3'd4
  } moesi_e;

  localparam int unsigned IdW = 10;
  localparam int unsigned BodyW = HdrBits - 7;

  typedef logic [IdW-1:0] msg_id_t;

  // transaction messages: id_a names the receiver's entry, id_b the answer
  typedef struct packed {
    logic [BodyW-68-1:0] rsvd;
    line_addr_t          addr;
    moesi_e              state;
    msg_id_t             id_b;
    msg_id_t             id_a;
    logic                gen;
    epoch_t              epoch;
  } txn_body_t;

  // credit return for the header's stream
  typedef struct packed {
    logic [BodyW-40-1:0] rsvd;
    logic [7:0]          wdat;
    logic [7:0]          rdat;
    logic [7:0]          rsp;
    logic [7:0]          snp;
    logic [7:0]          req;
  } credit_body_t;

  // plane-down report, or tunnel header when tunnel is set
  typedef struct packed {
    logic [BodyW-26-1:0] rsvd;
    outage_t             outage;       // outage count of the plane, zero in a header
    seq_t                tunnel_last;  // last tunneled sequence number
    logic                tunnel;       // tunneled flits of the plane follow
    seq_t                last_good;
    logic                plane;
  } pdown_body_t;

  typedef union packed {
    txn_body_t    txn;
    credit_body_t credit;
    pdown_body_t  pdown;
  } hdr_body_u;

  // header slot, mtype in bits 4:0
  typedef struct packed {
    hdr_body_u body;
    logic      has_data;
    logic      stream;
    msg_type_e mtype;
  } hdr_t;

  // slot area: headers in bits 439:0, header 0 lowest, data line above
  typedef struct packed {
    line_data_t             data;
    hdr_t [NumHdrSlots-1:0] hdr;
  } slots_t;

  // payload: bit k of the payload sits at row k/16, column k%16
  typedef struct packed {
    slots_t slots;
    crc_t   crc;
    ctrl_t  ctrl;
  } payload_t;

  // the CRC covers {slots, ctrl}; byte i of the message is bits 8i+7:8i
  typedef logic [CrcMsgBytes*8-1:0] crc_msg_t;

  // tunneled flit, from the survivor's receiver to its own plane's receiver,
  // and the cover count of the plane's own tunnel for the other plane's carrier
  typedef struct packed {
    seq_t   covered; // items of this plane's tunnel its own link has acknowledged
    logic   valid;   // a tunneled flit
    logic   last;    // end of the tunnel, alone for a tunnel of no flits
    logic   header;  // the flit is itself a tunnel header
    seq_t   count;   // its flit count when it is
    seq_t   seq;     // sequence number on its own plane
    slots_t slots;
  } tunnel_flit_t;

  // ===========================================================================
  // Training block, one per lane per cycle while training
  // ===========================================================================

  localparam logic [15:0] TrainMarker = 16'hC5A3;

  typedef struct packed {
    logic [7:0]          check;        // CRC-8 (x^8+x^2+x+1) over bits 55:0
    logic                frame;        // every sixteenth block, all lanes together
    logic                seq_valid;
    seq_t                last_good_1;  // last in-order sequence, plane 1
    seq_t                last_good_0;  // last in-order sequence, plane 0
    lane_map_t           rx_map;       // sender's receive lane map
    logic [1:0]          rsvd_map;
    logic                state_kept;   // sender holds transaction state
    logic                ready;        // sender's receiver locked and aligned
    logic                ack_seen;     // sender has seen the peer ready
    logic [LaneIdxW-1:0] lane;         // sender's physical lane number
    logic [15:0]         marker;
  } train_blk_t;

  // ===========================================================================
  // Die interface
  // ===========================================================================

  localparam int unsigned ReqLanes = 2;
  localparam int unsigned SnpLanes = 2;
  localparam int unsigned RspLanes = 4;
  localparam int unsigned DatLanes = 2;
  localparam int unsigned FabTagW = 12;
  localparam int unsigned CrdW = 3;

  typedef enum logic [3:0] {
    FOP_RD_SHARED  = 4'd0,
    FOP_RD_UNIQUE  = 4'd1,
    FOP_UPGRADE    = 4'd2,
    FOP_WB         = 4'd3,
    FOP_SNP_SHARED = 4'd4,
    FOP_SNP_INV    = 4'd5,
    FOP_COMP       = 4'd6,
    FOP_COMP_ACK   = 4'd7,
    FOP_WB_GRANT   = 4'd8,
    FOP_SNP_RSP    = 4'd9,
    FOP_ERR        = 4'd10,
    FOP_COMP_DATA  = 4'd11,
    FOP_SNP_DATA   = 4'd12,
    FOP_WB_DATA    = 4'd13
  } fab_op_e;

  typedef logic [FabTagW-1:0] fab_tag_t;

  // tag names the receiver's transaction, ack_id the handle for the answer
  typedef struct packed {
    fab_op_e    op;
    line_addr_t addr;
    fab_tag_t   tag;
    fab_tag_t   ack_id;
    moesi_e     state;
  } fab_msg_t;

  typedef struct packed {
    fab_msg_t   hdr;
    line_data_t data;
  } fab_dat_t;

  // ===========================================================================
  // Registers
  // ===========================================================================

  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  typedef enum logic [4:0] {
    ERR_NONE         = 5'd0,
    ERR_DUP_REQ      = 5'd1,
    ERR_UNKNOWN_ID   = 5'd2,
    ERR_CREDIT_OVF   = 5'd3,
    ERR_BAD_OPCODE   = 5'd4,
    ERR_STALE_EPOCH  = 5'd5,
    ERR_SNP_TIMEOUT  = 5'd6,
    ERR_LINK_DOWN    = 5'd7,
    ERR_TRAIN        = 5'd8,
    ERR_LANE_FAULT   = 5'd9,
    ERR_PEER_LOST    = 5'd10,
    ERR_RECOVERY_TMO = 5'd11,
    ERR_REPLAY_LIMIT = 5'd12,
    ERR_UNDECODABLE  = 5'd13
  } err_code_e;

  localparam int unsigned NumErrCodes = 14;

  // cause given with a link-down of the link retry unit
  typedef enum logic [1:0] {
    DOWN_TRAINING    = 2'd0,
    DOWN_REPLAY      = 2'd1,
    DOWN_UNDECODABLE = 2'd2
  } down_cause_e;

  // context captured with an error
  typedef struct packed {
    logic        plane;
    logic        stream;
    logic [4:0]  mtype;
    logic [31:0] ctx;
  } err_info_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic msg_class_e msg_class(msg_type_e mtype);
    unique case (mtype)
      MSG_CREDIT, MSG_PLANE_DOWN:                                    return CLS_LINK;
      MSG_RD_SHARED, MSG_RD_UNIQUE, MSG_UPGRADE:                     return CLS_REQ;
      MSG_SNP_SHARED, MSG_SNP_INV:                                   return CLS_SNP;
      MSG_COMP, MSG_COMP_ACK, MSG_SNP_RSP, MSG_SNP_ACK, MSG_ERR_RSP: return CLS_RSP;
      MSG_COMP_DATA, MSG_SNP_DATA, MSG_WB_DATA:                      return CLS_DAT;
      default:                                                       return CLS_NONE;
    endcase
  endfunction

  // stream hash: XOR fold of the line address to one bit
  function automatic logic stream_of(line_addr_t addr);
    return ^addr;
  endfunction

  // payload bit to code-word position
  function automatic code_word_t payload_to_code(payload_t payload);
    code_word_t code;
    code = '0;
    for (int unsigned k = 0; k < PayloadBits; k++) begin
      code[k%PayCols][k/PayCols] = payload[k];
    end
    return code;
  endfunction

  function automatic payload_t code_to_payload(code_word_t code);
    payload_t payload;
    for (int unsigned k = 0; k < PayloadBits; k++) begin
      payload[k] = code[k%PayCols][k/PayCols];
    end
    return payload;
  endfunction

  function automatic crc_msg_t crc_msg_of(payload_t payload);
    return {payload.slots, payload.ctrl};
  endfunction

endpackage
