// =============================================================================
// thc_txn_pkg.sv : transaction-layer queue and message types
// =============================================================================

package thc_txn_pkg;

  import thc_pkg::*;

  // ===========================================================================
  // Widths of the tracker-side ports
  // ===========================================================================

  localparam int unsigned TxLanes = 2;  // messages per class per stream per cycle into pack
  localparam int unsigned RxLanes = 2;  // header messages per class per stream out of unpack
  localparam int unsigned HdrWindow = NumHdrSlots;

  // ===========================================================================
  // Receive queues of one stream (the peer's credits)
  // ===========================================================================

  localparam int unsigned ReqCredits = 256;
  localparam int unsigned SnpCredits = SnpEntries;
  localparam int unsigned RspCredits = 256;
  localparam int unsigned RdatCredits = 256;
  localparam int unsigned WdatCredits = 128;

  // transmit queues in flops
  localparam int unsigned TxHdrDepth = 8;
  localparam int unsigned TxDatDepth = 4;

  localparam int unsigned LinkCrdW = 9;  // counter, 0 to 256
  localparam int unsigned CrdFieldW = 8;  // credit message field
  localparam int unsigned CrdFieldMax = 255;
  localparam int unsigned CrdRxW = 11;  // credit sum of both planes' flits
  localparam int unsigned CrdAgeW = 3;

  typedef logic [LinkCrdW-1:0] crd_cnt_t;

  // ===========================================================================
  // Queue classes
  // ===========================================================================

  // data splits into its two pools, which never share a queue
  localparam int unsigned QcReq = 0;
  localparam int unsigned QcSnp = 1;
  localparam int unsigned QcRsp = 2;
  localparam int unsigned QcRdat = 3;
  localparam int unsigned QcWdat = 4;

  localparam int unsigned NumQc = 5;
  localparam int unsigned NumHdrQc = 3;

  typedef logic [NumQc-1:0][LinkCrdW-1:0] crd_vec_t;
  typedef logic [NumQc-1:0][CrdRxW-1:0] crd_rx_vec_t;
  typedef logic [NumQc-1:0][1:0] crd_free_t;  // entries freed this cycle, 0 to 2

  localparam crd_vec_t CrdMax = {
    LinkCrdW'(WdatCredits),
    LinkCrdW'(RdatCredits),
    LinkCrdW'(RspCredits),
    LinkCrdW'(SnpCredits),
    LinkCrdW'(ReqCredits)
  };

  // return a class as soon as a quarter of its queue is pending
  function automatic crd_vec_t crd_urgent_of(crd_vec_t size);
    crd_vec_t level;
    for (int unsigned qc = 0; qc < NumQc; qc++) begin
      level[qc] = size[qc] / 4;
    end
    return level;
  endfunction

  localparam crd_vec_t CrdUrgent = crd_urgent_of(CrdMax);

  // ===========================================================================
  // Tracker messages
  // ===========================================================================

  // stream and data flag come from the port the message uses
  typedef struct packed {
    txn_body_t body;
    msg_type_e mtype;
  } txn_msg_t;

  typedef struct packed {
    line_data_t data;
    txn_msg_t   msg;
  } txn_dat_t;

  localparam int unsigned TxnMsgBits = $bits(txn_msg_t);
  localparam int unsigned TxnDatBits = $bits(txn_dat_t);

  // ===========================================================================
  // Demuxed flit of one plane, for one stream
  // ===========================================================================

  typedef struct packed {
    logic [NumHdrQc-1:0][NumHdrSlots-1:0] mask;       // slots holding each header class
    logic [NumHdrQc-1:0][2:0]             count;      // marked slots of each class
    txn_msg_t [NumHdrSlots-1:0]           msg;
    logic                                 dat_valid;
    data_pool_e                           dat_pool;
    txn_dat_t                             dat;
  } rx_part_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // credit-overflow context of a class or pool: [2:0] msg_class_e, [3] pool
  function automatic logic [3:0] crd_err_ctx(int unsigned qc);
    unique case (qc)
      QcReq:   return {1'b0, CLS_REQ};
      QcSnp:   return {1'b0, CLS_SNP};
      QcRsp:   return {1'b0, CLS_RSP};
      QcRdat:  return {POOL_RDAT, CLS_DAT};
      default: return {POOL_WDAT, CLS_DAT};
    endcase
  endfunction

  function automatic hdr_t hdr_of(txn_msg_t msg, logic stream, logic has_data);
    hdr_t hdr;
    hdr.mtype    = msg.mtype;
    hdr.stream   = stream;
    hdr.has_data = has_data;
    hdr.body.txn = msg.body;
    return hdr;
  endfunction

endpackage
