// =============================================================================
// thc_cover_txn.svh : test plan covergroups of the transaction layer
// =============================================================================

// =============================================================================
// Sample values
// =============================================================================

typedef enum int {
  RESET_COLD,
  RESET_AFTER_LINK,
  RESET_PEER_EMPTY,
  RESET_PEER_KEPT
} reset_event_e;

// Every covergroup takes its values as sample arguments. A covergroup that
// reads module variables samples the first instance's variables in every
// instance under the coverage simulator.

// =============================================================================
// Flit kinds
// =============================================================================

covergroup cg_flit_kinds with function sample (logic plane, msg_class_e mclass, msg_type_e mtype);
  plane_cp: coverpoint plane {bins p0 = {1'b0}; bins p1 = {1'b1};}
  class_cp: coverpoint mclass {
    bins link = {CLS_LINK};
    bins request = {CLS_REQ};
    bins snoop = {CLS_SNP};
    bins response = {CLS_RSP};
    bins data = {CLS_DAT};
  }
  type_cp: coverpoint mtype {
    bins credit = {MSG_CREDIT};
    bins plane_down = {MSG_PLANE_DOWN};
    bins rd_shared = {MSG_RD_SHARED};
    bins rd_unique = {MSG_RD_UNIQUE};
    bins upgrade = {MSG_UPGRADE};
    bins snp_shared = {MSG_SNP_SHARED};
    bins snp_inv = {MSG_SNP_INV};
    bins comp = {MSG_COMP};
    bins comp_ack = {MSG_COMP_ACK};
    bins snp_rsp = {MSG_SNP_RSP};
    bins snp_ack = {MSG_SNP_ACK};
    bins err_rsp = {MSG_ERR_RSP};
    bins comp_data = {MSG_COMP_DATA};
    bins snp_data = {MSG_SNP_DATA};
    bins wb_data = {MSG_WB_DATA};
  }
  plane_x_class: cross plane_cp, class_cp;
endgroup

// =============================================================================
// Failover states
// =============================================================================

covergroup cg_failover_states with function sample (
    logic stream0_plane,
    logic stream1_plane,
    logic plane0_up,
    logic plane1_up,
    logic is_held,
    logic is_recovering,
    logic is_done,
    logic is_timeout
);
  stream0_cp: coverpoint stream0_plane {bins p0 = {1'b0}; bins p1 = {1'b1};}
  stream1_cp: coverpoint stream1_plane {bins p0 = {1'b0}; bins p1 = {1'b1};}
  streams: cross stream0_cp, stream1_cp;
  up0_cp: coverpoint plane0_up {bins down = {1'b0}; bins up = {1'b1};}
  up1_cp: coverpoint plane1_up {bins down = {1'b0}; bins up = {1'b1};}
  planes: cross up0_cp, up1_cp;
  hold_cp: coverpoint is_held {bins held = {1'b1};}
  recovering_cp: coverpoint is_recovering {bins on = {1'b1};}
  recovery_done_cp: coverpoint is_done {bins done = {1'b1};}
  recovery_timeout_cp: coverpoint is_timeout {bins timeout = {1'b1};}
endgroup

// =============================================================================
// Snoop retry and time-out
// =============================================================================

covergroup cg_snoop_retry with function sample (logic plane, logic [1:0] retries);
  plane_cp: coverpoint plane {bins p0 = {1'b0}; bins p1 = {1'b1};}
  retries_cp: coverpoint retries {bins one = {2'd1}; bins two = {2'd2};}
  plane_x_retries: cross plane_cp, retries_cp;
endgroup

covergroup cg_snoop_end with function sample (logic is_timeout, logic is_stale);
  timeout_cp: coverpoint is_timeout {bins timeout = {1'b1};}
  stale_cp: coverpoint is_stale {bins stale = {1'b1};}
endgroup

// =============================================================================
// Credit exhaustion per class
// =============================================================================

covergroup cg_credit_exhausted with function sample (logic stream, int unsigned credit_class);
  stream_cp: coverpoint stream {bins s0 = {1'b0}; bins s1 = {1'b1};}
  class_cp: coverpoint credit_class {
    bins request = {QcReq};
    bins snoop = {QcSnp};
    bins response = {QcRsp};
    bins read_data = {QcRdat};
    bins write_data = {QcWdat};
  }
  stream_x_class: cross stream_cp, class_cp;
endgroup

// =============================================================================
// Peer lost and resets
// =============================================================================

covergroup cg_peer with function sample (
    logic [1:0] state,
    logic       is_lost,
    logic       is_by_report,
    logic       is_cleanup,
    logic       is_flush,
    logic       is_reject
);
  state_cp: coverpoint state {
    bins none = {2'd0};
    bins empty = {2'd1};
    bins kept = {2'd2};
    bins lost = {2'd3};
  }
  lost_cp: coverpoint is_lost {bins lost = {1'b1};}
  lost_by_report_cp: coverpoint (is_lost && is_by_report) {bins by_report = {1'b1};}
  lost_by_timeout_cp: coverpoint (is_lost && !is_by_report) {bins by_timeout = {1'b1};}
  cleanup_cp: coverpoint is_cleanup {bins cleanup = {1'b1};}
  flush_cp: coverpoint is_flush {bins flush = {1'b1};}
  reject_cp: coverpoint is_reject {bins reject = {1'b1};}
endgroup

covergroup cg_resets with function sample (reset_event_e reset_event);
  event_cp: coverpoint reset_event {
    bins cold = {RESET_COLD};
    bins after_link = {RESET_AFTER_LINK};
    bins peer_empty = {RESET_PEER_EMPTY};
    bins peer_kept = {RESET_PEER_KEPT};
  }
endgroup
