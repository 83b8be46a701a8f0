// =============================================================================
// tb_intrk.sv : in_trk and snp_retry between a die model and a peer model
// =============================================================================

module tb_intrk;

  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;

  localparam int Watchdog = 400000;
  localparam int DrainLimit = 30000;
  localparam int SnpTimeout = 400;
  // two visits of the timer's sweep, and eight
  localparam int SweepSlack = SnpIds / 2 + 4;
  localparam int SweepSlackLong = 2 * SnpIds + 4;
  // a snoop's epoch must not repeat while it is open
  localparam int RetryLimit = 2 ** EpochW - 1;

  // ===========================================================================
  // Clock, reset and bench state
  // ===========================================================================

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic   rst_n;
  int     cycle;
  int     errors;
  bit     lost_mode;
  bit     lost_grace;
  int     first_cycle_checks;
  bit     hit_mode;
  epoch_t epoch;
  logic   peer_lost;
  logic   reject;
  string  phase;

  function automatic void fail(string text);
    errors++;
    $display("ERROR %0d [%s]: %s", cycle, phase, text);
    if (errors > 20) begin
      $display("FAIL intrk: too many errors");
      $finish;
    end
  endfunction

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic       [NumStreams-1:0][RxLanes-1:0] it_req_valid;
  txn_msg_t   [NumStreams-1:0][RxLanes-1:0] it_req;
  logic       [NumStreams-1:0][RxLanes-1:0] it_req_ready;
  logic       [NumStreams-1:0][RxLanes-1:0] it_snp_valid;
  txn_msg_t   [NumStreams-1:0][RxLanes-1:0] it_snp;
  logic       [NumStreams-1:0][RxLanes-1:0] it_snp_ready;
  logic       [NumStreams-1:0][RxLanes-1:0] it_rsp_valid;
  txn_msg_t   [NumStreams-1:0][RxLanes-1:0] it_rsp;
  logic       [NumStreams-1:0][RxLanes-1:0] it_rsp_ready;
  logic       [NumStreams-1:0]              it_wdat_valid;
  txn_dat_t   [NumStreams-1:0]              it_wdat;
  logic       [NumStreams-1:0]              it_wdat_ready;
  logic       [NumStreams-1:0][TxLanes-1:0] it_pack_rsp_valid;
  txn_msg_t   [NumStreams-1:0][TxLanes-1:0] it_pack_rsp;
  logic       [NumStreams-1:0]              it_pack_rsp_ready;
  logic       [NumStreams-1:0][TxLanes-1:0] it_pack_rdat_valid;
  txn_dat_t   [NumStreams-1:0][TxLanes-1:0] it_pack_rdat;
  logic       [NumStreams-1:0]              it_pack_rdat_ready;
  logic       [  RspLanes-1:0]              it_die_rsp_valid;
  fab_msg_t   [  RspLanes-1:0]              it_die_rsp;
  logic       [  RspLanes-1:0]              it_die_rsp_ready;
  logic       [  DatLanes-1:0]              it_die_dat_valid;
  fab_dat_t   [  DatLanes-1:0]              it_die_dat;
  logic       [  DatLanes-1:0]              it_die_dat_ready;
  logic       [  ReqLanes-1:0]              it_b2d_req_valid;
  fab_msg_t   [  ReqLanes-1:0]              it_b2d_req;
  logic       [  ReqLanes-1:0]              it_b2d_req_ready;
  logic       [  SnpLanes-1:0]              it_b2d_snp_valid;
  fab_msg_t   [  SnpLanes-1:0]              it_b2d_snp;
  logic       [  SnpLanes-1:0]              it_b2d_snp_ready;
  logic       [  RspLanes-1:0]              it_b2d_rsp_valid;
  fab_msg_t   [  RspLanes-1:0]              it_b2d_rsp;
  logic       [  RspLanes-1:0]              it_b2d_rsp_ready;
  logic       [  DatLanes-1:0]              it_b2d_dat_valid;
  fab_dat_t   [  DatLanes-1:0]              it_b2d_dat;
  logic       [  DatLanes-1:0]              it_b2d_dat_ready;
  logic                                     it_cleanup;
  logic                                     it_old_open;
  logic       [       InIdW:0]              it_old_count;
  logic                                     it_err_dup;
  err_info_t                                it_err_dup_info;
  logic                                     it_err_unknown;
  err_info_t                                it_err_unknown_info;

  logic       [  NumBanks-1:0]              keep_avail;
  logic       [  NumBanks-1:0][  KeepW-1:0] keep_line;
  logic       [  NumBanks-1:0]              keep_take;
  logic                                     keep_write;
  logic       [     KeepW-1:0]              keep_write_line;
  keep_line_t                               keep_write_data;
  logic                                     keep_read;
  logic       [     KeepW-1:0]              keep_read_line;
  keep_line_t                               keep_read_data;
  logic                                     keep_release;
  logic       [     KeepW-1:0]              keep_release_line;
  logic                                     keep_flush;
  logic                                     keep_empty;

  logic       [  SnpLanes-1:0]              sr_snp_valid;
  fab_msg_t   [  SnpLanes-1:0]              sr_snp;
  logic       [  SnpLanes-1:0]              sr_snp_ready;
  logic       [  RspLanes-1:0]              sr_b2d_rsp_valid;
  fab_msg_t   [  RspLanes-1:0]              sr_b2d_rsp;
  logic       [  RspLanes-1:0]              sr_b2d_rsp_ready;
  logic       [  DatLanes-1:0]              sr_b2d_dat_valid;
  fab_dat_t   [  DatLanes-1:0]              sr_b2d_dat;
  logic       [  DatLanes-1:0]              sr_b2d_dat_ready;
  logic       [NumStreams-1:0][TxLanes-1:0] sr_pack_snp_valid;
  txn_msg_t   [NumStreams-1:0][TxLanes-1:0] sr_pack_snp;
  logic       [NumStreams-1:0]              sr_pack_snp_ready;
  logic       [NumStreams-1:0][TxLanes-1:0] sr_pack_rsp_valid;
  txn_msg_t   [NumStreams-1:0][TxLanes-1:0] sr_pack_rsp;
  logic       [NumStreams-1:0]              sr_pack_rsp_ready;
  logic       [NumStreams-1:0][RxLanes-1:0] sr_rsp_valid;
  txn_msg_t   [NumStreams-1:0][RxLanes-1:0] sr_rsp;
  logic       [NumStreams-1:0][RxLanes-1:0] sr_rsp_ready;
  logic       [NumStreams-1:0]              sr_rdat_valid;
  txn_dat_t   [NumStreams-1:0]              sr_rdat;
  logic       [NumStreams-1:0]              sr_rdat_ready;
  logic                                     sr_cleanup;
  logic                                     sr_old_open;
  logic       [    IdCntW-1:0]              sr_old_count;
  logic                                     sr_empty;
  logic       [ NumPlanes-1:0][        1:0] sr_retry_count;
  logic       [ NumPlanes-1:0][        1:0] sr_stale_count;
  logic                                     sr_err_stale;
  err_info_t                                sr_err_stale_info;
  logic                                     sr_err_timeout;
  err_info_t                                sr_err_timeout_info;

  // ===========================================================================
  // Units under test
  // ===========================================================================

  thc_in_trk u_in_trk (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .epoch_i            (epoch),
      .peer_lost_i        (peer_lost),
      .cleanup_o          (it_cleanup),
      .old_open_o         (it_old_open),
      .old_count_o        (it_old_count),
      .unpack_req_valid_i (it_req_valid),
      .unpack_req_i       (it_req),
      .unpack_req_ready_o (it_req_ready),
      .unpack_snp_valid_i (it_snp_valid),
      .unpack_snp_i       (it_snp),
      .unpack_snp_ready_o (it_snp_ready),
      .unpack_rsp_valid_i (it_rsp_valid),
      .unpack_rsp_i       (it_rsp),
      .unpack_rsp_ready_o (it_rsp_ready),
      .unpack_wdat_valid_i(it_wdat_valid),
      .unpack_wdat_i      (it_wdat),
      .unpack_wdat_ready_o(it_wdat_ready),
      .pack_rsp_valid_o   (it_pack_rsp_valid),
      .pack_rsp_o         (it_pack_rsp),
      .pack_rsp_ready_i   (it_pack_rsp_ready),
      .pack_rdat_valid_o  (it_pack_rdat_valid),
      .pack_rdat_o        (it_pack_rdat),
      .pack_rdat_ready_i  (it_pack_rdat_ready),
      .rsp_valid_i        (it_die_rsp_valid),
      .rsp_i              (it_die_rsp),
      .rsp_ready_o        (it_die_rsp_ready),
      .dat_valid_i        (it_die_dat_valid),
      .dat_i              (it_die_dat),
      .dat_ready_o        (it_die_dat_ready),
      .b2d_req_valid_o    (it_b2d_req_valid),
      .b2d_req_o          (it_b2d_req),
      .b2d_req_ready_i    (it_b2d_req_ready),
      .b2d_snp_valid_o    (it_b2d_snp_valid),
      .b2d_snp_o          (it_b2d_snp),
      .b2d_snp_ready_i    (it_b2d_snp_ready),
      .b2d_rsp_valid_o    (it_b2d_rsp_valid),
      .b2d_rsp_o          (it_b2d_rsp),
      .b2d_rsp_ready_i    (it_b2d_rsp_ready),
      .b2d_dat_valid_o    (it_b2d_dat_valid),
      .b2d_dat_o          (it_b2d_dat),
      .b2d_dat_ready_i    (it_b2d_dat_ready),
      .keep_avail_i       (keep_avail),
      .keep_line_i        (keep_line),
      .keep_take_o        (keep_take),
      .keep_write_o       (keep_write),
      .keep_write_line_o  (keep_write_line),
      .keep_write_data_o  (keep_write_data),
      .keep_read_o        (keep_read),
      .keep_read_line_o   (keep_read_line),
      .keep_read_data_i   (keep_read_data),
      .keep_release_o     (keep_release),
      .keep_release_line_o(keep_release_line),
      .keep_flush_o       (keep_flush),
      .err_dup_req_o      (it_err_dup),
      .err_dup_info_o     (it_err_dup_info),
      .err_unknown_id_o   (it_err_unknown),
      .err_unknown_info_o (it_err_unknown_info)
  );

  int snp_timeout = SnpTimeout;  // SNP_TIMEOUT given to snp_retry

  thc_snp_retry u_snp_retry (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .epoch_i            (epoch),
      .stream_plane_i     (2'b10),
      .cfg_timeout_i      (TimeoutW'(snp_timeout)),
      .peer_lost_i        (peer_lost),
      .reject_i           (reject),
      .cleanup_o          (sr_cleanup),
      .old_open_o         (sr_old_open),
      .old_count_o        (sr_old_count),
      .empty_o            (sr_empty),
      .snp_valid_i        (sr_snp_valid),
      .snp_i              (sr_snp),
      .snp_ready_o        (sr_snp_ready),
      .b2d_rsp_valid_o    (sr_b2d_rsp_valid),
      .b2d_rsp_o          (sr_b2d_rsp),
      .b2d_rsp_ready_i    (sr_b2d_rsp_ready),
      .b2d_dat_valid_o    (sr_b2d_dat_valid),
      .b2d_dat_o          (sr_b2d_dat),
      .b2d_dat_ready_i    (sr_b2d_dat_ready),
      .pack_snp_valid_o   (sr_pack_snp_valid),
      .pack_snp_o         (sr_pack_snp),
      .pack_snp_ready_i   (sr_pack_snp_ready),
      .pack_rsp_valid_o   (sr_pack_rsp_valid),
      .pack_rsp_o         (sr_pack_rsp),
      .pack_rsp_ready_i   (sr_pack_rsp_ready),
      .unpack_rsp_valid_i (sr_rsp_valid),
      .unpack_rsp_i       (sr_rsp),
      .unpack_rsp_ready_o (sr_rsp_ready),
      .unpack_rdat_valid_i(sr_rdat_valid),
      .unpack_rdat_i      (sr_rdat),
      .unpack_rdat_ready_o(sr_rdat_ready),
      .keep_avail_o       (keep_avail),
      .keep_line_o        (keep_line),
      .keep_take_i        (keep_take),
      .keep_write_i       (keep_write),
      .keep_write_line_i  (keep_write_line),
      .keep_write_data_i  (keep_write_data),
      .keep_read_i        (keep_read),
      .keep_read_line_i   (keep_read_line),
      .keep_read_data_o   (keep_read_data),
      .keep_release_i     (keep_release),
      .keep_release_line_i(keep_release_line),
      .keep_flush_i       (keep_flush),
      .keep_empty_o       (keep_empty),
      .retry_count_o      (sr_retry_count),
      .stale_count_o      (sr_stale_count),
      .err_stale_o        (sr_err_stale),
      .err_stale_info_o   (sr_err_stale_info),
      .err_timeout_o      (sr_err_timeout),
      .err_timeout_info_o (sr_err_timeout_info)
  );

  // snoop retry loop through in_trk
  typedef struct {
    txn_msg_t   msg;
    line_data_t data;
  } loop_msg_t;

  bit loop_mode;
  txn_msg_t loop_snp[$];
  loop_msg_t loop_ans[$];
  txn_msg_t loop_ack[$];
  fab_msg_t loop_cache[$];
  int loop_cases;
  int lines_held_cases;
  int queued_cases;
  int caches_order[$];  // snoop IDs in the order they reach the caches

  // ===========================================================================
  // Queues toward the units
  // ===========================================================================

  txn_msg_t q_req[NumStreams][$];
  txn_msg_t q_snp[NumStreams][$];
  txn_msg_t q_ack[NumStreams][$];
  txn_dat_t q_wdat[NumStreams][$];
  fab_msg_t q_die_rsp[$];
  fab_dat_t q_die_dat[$];
  fab_msg_t q_home_snp[$];
  txn_msg_t q_ans_rsp[NumStreams][$];
  txn_dat_t q_ans_dat[NumStreams][$];

  // traffic controls
  int unsigned pct_ready;  // die and pack ready rate
  int unsigned pct_snp_ready;  // pack ready for local snoops
  int unsigned pct_req;  // new peer request rate
  int unsigned pct_snp;  // new peer snoop rate
  int unsigned pct_home;  // new local home snoop rate
  int unsigned pct_drop;  // peer ignores a local snoop, forcing a retry
  bit hold_home;  // homes keep their answers
  bit hold_acks;  // the peer keeps its COMP_ACK and SNP_ACK
  bit race_mode;  // directed expiry race
  bit snp_ready_all;  // pack takes every snoop at once
  bit force_data;  // caches answer with data
  bit retained_auto;  // the peer acknowledges and retries retained answers itself
  bit hold_for_retry;  // a cache answers only after the retry of its snoop is taken
  // pack ready rates toward the peer, pct_ready when negative
  int pack_rsp_pct = -1;
  int pack_rdat_pct = -1;
  bit ack_prompt;  // the peer acknowledges each retained answer at once
  int ack_min = 1;  // fewest cycles from a completion to its COMP_ACK

  // ===========================================================================
  // Records
  // ===========================================================================

  typedef enum int {
    R_SENT,
    R_DATA
  } req_phase_e;

  typedef struct {
    msg_type_e  mtype;
    line_addr_t addr;
    req_phase_e phase;
    moesi_e     wstate;
    line_data_t wdata;
    int         j;
    bit         answered;   // the home has answered, expect[] holds the result
    msg_type_e  exp_type;
    moesi_e     exp_state;
    line_data_t exp_data;
    fab_tag_t   exp_h;
    bit         exp_ack;
  } preq_t;

  preq_t      preq              [int];  // by requester ID
  int         addr_req          [line_addr_t];  // line to requester ID
  int         id_pool           [          $];
  int         home_req          [int];  // die tag j to requester ID
  int         home_due          [int];  // die tag j to answer cycle
  int         home_wb           [int];  // home tag h of a granted writeback to die tag j
  int         owed_h            [int];  // home tags awaiting COMP_ACK
  line_addr_t owed_addr         [int];
  bit         released_h        [int];  // the peer's COMP_ACK for the tag was taken
  int         ack_h             [int];  // peer k to home tag
  int         next_h;
  int         sched_ack         [          $];  // cycles of COMP_ACKs the peer sends
  txn_msg_t   sched_ack_msg     [          $];
  int         sched_wb          [          $];
  txn_dat_t   sched_wb_msg      [          $];
  int         completed;
  int         dup_expected;
  int         dup_seen;
  int         unknown_expected;
  int         unknown_seen;

  // two answers to one writeback entry in one cycle
  preq_t      pair_line         [int];  // keyed by the home tag of the grant
  int         pair_seen;
  int         pair_met;

  // die answers taken per half, and cycles with all three lanes
  bit         rate_mode;
  // longest home answer time, two thirds of it for the caches
  int         answer_delay = 60;
  int         rate_cycles;
  int         rate_lanes        [ NumStreams];
  int         rate_full         [ NumStreams];
  int         rate_both;

  // peer snoops into in_trk
  typedef enum int {
    S_FREE,
    S_WAIT,
    S_RETAINED
  } sid_phase_e;

  typedef struct {
    sid_phase_e phase;
    logic       gen;
    line_addr_t addr;
    logic       stream;
    msg_type_e  kind;
    epoch_t     epochs[$];
    bit         snooped;           // the cache got this snoop
    int         snoop_cycle;
    bit         cache_hold;        // the cache waits for a retry to be taken
    bit         answered;
    bit         with_data;
    moesi_e     final_state;
    line_data_t data;
    int         retained_retries;  // retries answered from the retained line
    bit         wait_ack;          // reused before the SNP_ACK of the other generation was taken
    bit         ack_sent;
  } psnp_t;

  psnp_t psnp        [int];
  logic  sid_gen     [int];
  int    sid_pool    [          $];
  int    addr_sid    [line_addr_t];
  int    cache_due   [int];  // snoop entry tag to answer cycle
  int    cache_sid   [int];
  int    snp_answers;
  int    dr2_cases;

  // local home snoops through snp_retry
  typedef struct {
    line_addr_t addr;
    bit         inv;
    bit         done;
    int         sid;
    bit         with_data;
    moesi_e     final_state;
    line_data_t data;
  } hsnp_t;

  typedef struct {
    logic       gen;
    int         hs;
    bit         with_data;
    moesi_e     final_state;
    line_data_t data;
    epoch_t     epoch;
    int         sent_cycle;
    int         answer_cycle;  // -1 when ignored
    int         answers_sent;
    int         sends;
  } rsnp_t;

  hsnp_t hsnp[int];  // by home tag
  int addr_hs[line_addr_t];
  rsnp_t rsnp[int];  // peer view by snoop ID
  int hs_next;
  int home_done;
  int answers_sent;
  int answers_taken;
  int data_accepted;
  int snp_acks;
  int stale_counted;
  int stale_errs;
  err_info_t stale_info;
  err_info_t unknown_info;
  fab_op_e unknown_ops[] = '{FOP_COMP, FOP_SNP_RSP};
  int retries_seen;
  int timeout_checks;
  int err_results;
  int retry_counted;
  int late_seen;  // retries held back by a full snoop queue
  int both_alloc;  // cycles in which both streams took a snoop ID
  int exact_checks;  // retries timed against the exact expiry
  int late_checks;  // retries that expired with another of their stream
  int clash_over;  // latest such retry, cycles past the time-out
  int sweep_over;  // latest retry below the wheel's reach, cycles past the time-out
  int stream_sends[longint];  // snoops leaving snp_retry, by 2 * cycle + stream
  int timeout_before = SnpTimeout;  // its value before its last change
  int timeout_changed = -100;  // cycle of that change
  int sweep_retries;  // retries later than the expiry, left to the sweep
  int data_episodes[logic [32:0]];

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic line_data_t random_line();
    line_data_t value;
    for (int word = 0; word < DataBits / 32; word++) begin
      value[word*32+:32] = $urandom();
    end
    return value;
  endfunction

  function automatic line_addr_t fresh_addr(int stream);
    line_addr_t addr;
    do begin
      addr = {$urandom(), $urandom()};
      if ((^addr) != stream[0]) addr[0] = ~addr[0];
    end while (addr_req.exists(
        addr
    ) || addr_sid.exists(
        addr
    ) || addr_hs.exists(
        addr
    ));
    return addr;
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // a peer snoop ID names its stream in its top bit
  function automatic int sid_stream(int sid);
    return (sid >> (SnpIdW - 1)) & 1;
  endfunction

  // the first free snoop ID of a stream, -1 when there is none
  function automatic int pop_sid(int stream);
    foreach (sid_pool[index]) begin
      if (sid_stream(sid_pool[index]) == stream) begin
        int sid;
        sid = sid_pool[index];
        sid_pool.delete(index);
        return sid;
      end
    end
    return -1;
  endfunction

  function automatic txn_msg_t link_msg(msg_type_e mtype, int id_a, int id_b, line_addr_t addr);
    txn_msg_t msg;
    msg            = '0;
    msg.mtype      = mtype;
    msg.body.id_a  = msg_id_t'(id_a);
    msg.body.id_b  = msg_id_t'(id_b);
    msg.body.addr  = addr;
    msg.body.epoch = epoch;
    return msg;
  endfunction

  function automatic fab_msg_t die_msg(fab_op_e op, int tag, int ack_id, moesi_e state,
                                       line_addr_t addr);
    fab_msg_t msg;
    msg.op     = op;
    msg.tag    = fab_tag_t'(tag);
    msg.ack_id = fab_tag_t'(ack_id);
    msg.state  = state;
    msg.addr   = addr;
    return msg;
  endfunction

  function automatic fab_tag_t new_home_tag();
    do begin
      next_h = (next_h + 1) % 4096;
    end while (owed_h.exists(
        next_h
    ) || home_wb.exists(
        next_h
    ));
    return fab_tag_t'(next_h);
  endfunction

  // ===========================================================================
  // Peer requests into in_trk
  // ===========================================================================

  task automatic issue_request(int forced_op = -1, int forced_stream = -1);
    int       id;
    preq_t    entry;
    int       stream;
    int       choice;
    txn_msg_t msg;
    if (id_pool.size() == 0) return;
    id         = id_pool.pop_front();
    stream     = (forced_stream >= 0) ? forced_stream : $urandom_range(1);
    choice     = (forced_op >= 0) ? forced_op : $urandom_range(99);
    entry      = '{default: 0};
    entry.addr = fresh_addr(stream);
    if (choice < 35) entry.mtype = MSG_RD_SHARED;
    else if (choice < 55) entry.mtype = MSG_RD_UNIQUE;
    else if (choice < 70) entry.mtype = MSG_UPGRADE;
    else entry.mtype = MSG_WB_DATA;
    entry.phase          = R_SENT;
    entry.wstate         = chance(50) ? ST_M : ST_O;
    entry.wdata          = random_line();
    entry.j              = -1;
    preq[id]             = entry;
    addr_req[entry.addr] = id;
    msg                  = link_msg(entry.mtype, id, 0, entry.addr);
    // a writeback is one data message that carries its line
    if (entry.mtype == MSG_WB_DATA) begin
      txn_dat_t wb;
      msg.body.state = entry.wstate;
      wb.msg         = msg;
      wb.data        = entry.wdata;
      sched_wb.push_back(cycle + $urandom_range(0, 10));
      sched_wb_msg.push_back(wb);
    end else begin
      q_req[stream].push_back(msg);
    end
  endtask

  // The bridge may hand out j again once it has taken the final answer.
  function automatic void home_close(int j);
    home_req.delete(j);
    home_due.delete(j);
  endfunction

  // home answer to request j, chosen when it is due
  task automatic home_answer(int j);
    int       id;
    preq_t    entry;
    int       choice;
    fab_tag_t h;
    fab_dat_t dat;
    id             = home_req[j];
    entry          = preq[id];
    choice         = $urandom_range(99);
    h              = new_home_tag();
    entry.answered = 1;
    entry.exp_h    = h;
    unique case (entry.mtype)
      MSG_RD_SHARED, MSG_RD_UNIQUE, MSG_UPGRADE: begin
        home_close(j);
        if (choice < 8) begin
          entry.exp_type = MSG_ERR_RSP;
          q_die_rsp.push_back(die_msg(FOP_ERR, j, 0, ST_I, entry.addr));
        end else if (entry.mtype == MSG_UPGRADE && choice < 60) begin
          entry.exp_type  = MSG_COMP;
          entry.exp_state = chance(50) ? ST_E : ST_M;
          entry.exp_ack   = 1;
          owed_h[h]       = id;
          owed_addr[h]    = entry.addr;
          q_die_rsp.push_back(die_msg(FOP_COMP, j, h, entry.exp_state, entry.addr));
        end else begin
          entry.exp_type  = MSG_COMP_DATA;
          entry.exp_state = (entry.mtype == MSG_RD_SHARED) ? ST_S : ST_E;
          entry.exp_data  = random_line();
          entry.exp_ack   = 1;
          owed_h[h]       = id;
          owed_addr[h]    = entry.addr;
          dat.hdr         = die_msg(FOP_COMP_DATA, j, h, entry.exp_state, entry.addr);
          dat.data        = entry.exp_data;
          q_die_dat.push_back(dat);
        end
      end
      default: begin
        // writeback at the home
        entry.exp_type = (choice < 10) ? MSG_ERR_RSP : MSG_COMP;
        if (choice < 10) begin
          home_close(j);
          q_die_rsp.push_back(die_msg(FOP_ERR, j, 0, ST_I, entry.addr));
        end else if (choice < 30) begin
          home_close(j);
          q_die_rsp.push_back(die_msg(FOP_COMP, j, 0, ST_I, entry.addr));
        end else begin
          home_wb[h] = j;
          q_die_rsp.push_back(die_msg(FOP_WB_GRANT, j, h, ST_I, entry.addr));
        end
      end
    endcase
    preq[id] = entry;
  endtask

  // a request or writeback reaching a home
  task automatic home_takes(fab_msg_t msg);
    int    id;
    preq_t entry;
    if (!addr_req.exists(msg.addr)) begin
      fail($sformatf("home got a request for an unknown line %h", msg.addr));
      return;
    end
    id    = addr_req[msg.addr];
    entry = preq[id];
    if (home_req.exists(msg.tag)) begin
      fail($sformatf("die tag %0d reused while open", msg.tag));
    end
    if (msg.op == FOP_WB) begin
      if (entry.mtype != MSG_WB_DATA || entry.phase != R_DATA || msg.state != entry.wstate) begin
        fail($sformatf("unexpected WB for requester %0d", id));
      end
    end else begin
      if (entry.phase != R_SENT || entry.j != -1 || fab_op_of(
              entry.mtype
          ) != msg.op || entry.mtype == MSG_WB_DATA) begin
        fail($sformatf("unexpected or repeated request for requester %0d", id));
      end
    end
    entry.j           = msg.tag;
    preq[id]          = entry;
    home_req[msg.tag] = id;
    home_due[msg.tag] = hold_home ? -1 : cycle + $urandom_range(2, answer_delay);
  endtask

  // link messages from in_trk to the peer
  task automatic peer_takes(txn_msg_t msg, line_data_t data, int stream);
    int    id;
    preq_t entry;
    if (msg.mtype inside {MSG_SNP_RSP, MSG_SNP_DATA}) begin
      if (hit_mode) hit_answer(msg, data);
      else if (loop_mode) loop_answer(msg, data);
      else peer_snoop_answer(msg, data, stream);
      return;
    end
    id = msg.body.id_a;
    if (!preq.exists(id)) begin
      fail($sformatf("%s for requester %0d with nothing open", msg.mtype.name(), id));
      return;
    end
    entry = preq[id];
    if (stream != (^entry.addr)) fail($sformatf("answer to %0d on the wrong stream", id));
    if (!entry.answered || msg.mtype != entry.exp_type) begin
      fail($sformatf(
           "%s for %0d, expected %s (answered %0d)",
           msg.mtype.name(),
           id,
           entry.exp_type.name(),
           entry.answered
           ));
      return;
    end
    if (msg.mtype == MSG_COMP_DATA && (data != entry.exp_data || msg.body.state != entry.exp_state))
      fail($sformatf("COMP_DATA for %0d with wrong data or state", id));
    if (msg.mtype == MSG_COMP && entry.exp_ack && msg.body.state != entry.exp_state)
      fail($sformatf("COMP for %0d with wrong state", id));
    if (entry.exp_ack) begin
      int k;
      k = msg.body.id_b;
      if (ack_h.exists(k)) fail($sformatf("acknowledgement entry %0d handed out twice", k));
      ack_h[k] = entry.exp_h;
      sched_ack.push_back(cycle + $urandom_range(ack_min, 80));
      sched_ack_msg.push_back(link_msg(MSG_COMP_ACK, k, 0, entry.addr));
    end
    addr_req.delete(entry.addr);
    preq.delete(id);

    id_pool.push_back(id);
    completed++;
  endtask

  // ===========================================================================
  // Peer snoops into in_trk, and the local caches
  // ===========================================================================

  task automatic issue_peer_snoop(int sid, int stream, bit keep_old = 0);
    psnp_t    entry;
    txn_msg_t msg;
    entry = '{epochs: '{}, default: 0};
    entry.phase  = S_WAIT;
    entry.gen    = sid_gen.exists(sid) ? !sid_gen[sid] : 1'b0;
    entry.addr   = fresh_addr(stream);
    entry.stream = stream[0];
    entry.kind   = chance(50) ? MSG_SNP_INV : MSG_SNP_SHARED;
    entry.cache_hold = hold_for_retry;
    entry.epochs.push_back(epoch);
    entry.wait_ack = keep_old;
    sid_gen[sid]   = entry.gen;
    if (psnp.exists(sid)) addr_sid.delete(psnp[sid].addr);
    psnp[sid]            = entry;
    addr_sid[entry.addr] = sid;
    msg                  = link_msg(entry.kind, sid, 0, entry.addr);
    msg.body.gen         = entry.gen;
    q_snp[stream].push_back(msg);
  endtask

  task automatic peer_snoop_retry(int sid);
    psnp_t    entry;
    txn_msg_t msg;
    entry          = psnp[sid];
    msg            = link_msg(entry.kind, sid, 0, entry.addr);
    msg.body.gen   = entry.gen;
    msg.body.epoch = epoch_t'($urandom());
    entry.epochs.push_back(msg.body.epoch);
    if (entry.phase == S_RETAINED) entry.retained_retries++;
    psnp[sid] = entry;
    q_snp[entry.stream].push_back(msg);
  endtask

  task automatic peer_snoop_answer(txn_msg_t msg, line_data_t data, int stream);
    int    sid;
    psnp_t entry;
    sid = msg.body.id_a;
    if (!psnp.exists(sid) || psnp[sid].phase == S_FREE) begin
      fail($sformatf("snoop answer for idle ID %0d", sid));
      return;
    end
    entry = psnp[sid];
    if (msg.body.gen != entry.gen || stream != entry.stream || !entry.answered) begin
      fail($sformatf("snoop answer for ID %0d with wrong generation, stream or timing", sid));
      return;
    end
    if ((msg.mtype == MSG_SNP_DATA) != entry.with_data || msg.body.state != entry.final_state ||
        (entry.with_data && data != entry.data)) begin
      fail($sformatf("snoop answer for ID %0d does not match the cache answer", sid));
    end
    if (entry.phase == S_WAIT) begin
      // the latest epoch taken before the cache answered
      if (msg.body.epoch != entry.epochs[entry.epochs.size()-1]) begin
        fail($sformatf(
             "snoop answer for ID %0d with epoch %0d, latest %0d",
             sid,
             msg.body.epoch,
             entry.epochs[entry.epochs.size()-1]
             ));
      end
      snp_answers++;
      if (entry.with_data) begin
        entry.phase = S_RETAINED;
      end else begin
        entry.phase = S_FREE;
        sid_pool.push_back(sid);
      end
    end else if (entry.phase == S_RETAINED) begin
      if (entry.retained_retries == 0 || msg.mtype != MSG_SNP_DATA) begin
        fail($sformatf("extra snoop answer for ID %0d", sid));
      end else begin
        entry.retained_retries--;
      end
    end
    psnp[sid] = entry;
  endtask

  task automatic cache_takes(fab_msg_t msg);
    int    sid;
    psnp_t entry;
    if (hit_mode) begin
      hit_snooped(msg);
      return;
    end
    if (loop_mode) begin
      loop_cache.push_back(msg);
      return;
    end
    if (!addr_sid.exists(msg.addr)) begin
      fail($sformatf("cache got a snoop for unknown line %h", msg.addr));
      return;
    end
    sid   = addr_sid[msg.addr];
    entry = psnp[sid];
    if (entry.snooped || entry.phase != S_WAIT) begin
      fail($sformatf("snoop ID %0d reached the caches twice", sid));
      return;
    end
    if (fab_op_of(entry.kind) != msg.op) fail($sformatf("snoop ID %0d with the wrong kind", sid));
    if (entry.wait_ack) begin
      fail($sformatf("reused snoop ID %0d reached the caches before the SNP_ACK", sid));
    end
    entry.snooped      = 1;
    entry.snoop_cycle  = cycle;
    entry.with_data    = force_data || chance(50);
    entry.final_state  = entry.with_data ? (chance(50) ? ST_O : ST_I) : ST_I;
    entry.data         = random_line();
    psnp[sid]          = entry;
    cache_sid[msg.tag] = sid;
    if (lost_mode) entry.cache_hold = 0;
    psnp[sid] = entry;
    cache_due[msg.tag] = entry.cache_hold ? -1 : cycle + $urandom_range(1, answer_delay * 2 / 3);
    if (entry.cache_hold) peer_snoop_retry(sid);
    caches_order.push_back(sid);
  endtask

  task automatic cache_answer(int tag);
    int       sid;
    psnp_t    entry;
    fab_dat_t dat;
    sid            = cache_sid[tag];
    entry          = psnp[sid];
    entry.answered = 1;
    psnp[sid]      = entry;
    if (entry.with_data) begin
      dat.hdr  = die_msg(FOP_SNP_DATA, tag, 0, entry.final_state, entry.addr);
      dat.data = entry.data;
      q_die_dat.push_back(dat);
    end else begin
      q_die_rsp.push_back(die_msg(FOP_SNP_RSP, tag, 0, entry.final_state, entry.addr));
    end
  endtask

  // SNP_ACK from the peer for a retained answer
  int       sched_sack    [$];
  txn_msg_t sched_sack_msg[$];

  task automatic peer_snoop_ack(int sid, bit wrong_gen = 0);
    psnp_t    entry;
    txn_msg_t msg;
    entry        = psnp[sid];
    msg          = link_msg(MSG_SNP_ACK, sid, 0, entry.addr);
    msg.body.gen = wrong_gen ? !entry.gen : entry.gen;
    if (!wrong_gen) begin
      entry.ack_sent = 1;
      psnp[sid]      = entry;
    end
    q_ack[entry.stream].push_back(msg);
  endtask

  // an acknowledgement taken by in_trk
  task automatic ack_taken(txn_msg_t msg);
    int sid;
    if (msg.mtype == MSG_COMP_ACK) begin
      if (ack_h.exists(msg.body.id_a)) begin
        released_h[ack_h[msg.body.id_a]] = 1;
        ack_h.delete(msg.body.id_a);
      end
      return;
    end
    if (msg.mtype != MSG_SNP_ACK) return;
    sid = msg.body.id_a;
    if (!psnp.exists(sid)) return;
    if (psnp[sid].gen == msg.body.gen && psnp[sid].phase == S_RETAINED && psnp[sid].ack_sent) begin
      psnp[sid].phase = S_FREE;
      sid_pool.push_back(sid);
    end else if (psnp[sid].gen != msg.body.gen && psnp[sid].wait_ack) begin
      psnp[sid].wait_ack = 0;
    end
  endtask

  // ===========================================================================
  // Local home snoops through snp_retry, and the peer that answers them
  // ===========================================================================

  typedef struct {
    int         due;
    int         stream;
    bit         with_data;
    txn_msg_t   msg;
    line_data_t data;
  } pending_t;

  pending_t pending     [$];
  bit       err_allowed;

  task automatic issue_home_snoop(int forced_inv = -1, int forced_stream = -1);
    hsnp_t    entry;
    fab_msg_t msg;
    do begin
      hs_next = (hs_next + 1) % 4096;
    end while (hsnp.exists(
        hs_next
    ));
    entry.addr = fresh_addr(forced_stream < 0 ? $urandom_range(1) : forced_stream);
    entry.inv = forced_inv < 0 ? chance(50) : forced_inv[0];
    entry.done = 0;
    entry.sid = -1;
    hsnp[hs_next] = entry;
    addr_hs[entry.addr] = hs_next;
    msg = die_msg(entry.inv ? FOP_SNP_INV : FOP_SNP_SHARED, hs_next, 0, ST_I, entry.addr);
    q_home_snp.push_back(msg);
  endtask

  task automatic schedule_answer(int sid, int delay);
    pending_t answer;
    rsnp_t    entry;
    entry = rsnp[sid];
    answer.due = cycle + delay;
    answer.stream = ^hsnp[entry.hs].addr;
    answer.with_data = entry.with_data;
    answer.msg =
        link_msg(entry.with_data ? MSG_SNP_DATA : MSG_SNP_RSP, sid, 0, hsnp[entry.hs].addr);
    answer.msg.body.gen = entry.gen;
    answer.msg.body.epoch = entry.epoch;
    answer.msg.body.state = entry.final_state;
    answer.data = entry.data;
    pending.push_back(answer);
  endtask

  // a snoop from snp_retry reaching the peer
  task automatic peer_takes_snoop(txn_msg_t msg, int stream);
    int    sid;
    int    hs;
    rsnp_t entry;
    sid = msg.body.id_a;
    if (!addr_hs.exists(msg.body.addr)) begin
      fail($sformatf("snoop ID %0d for an unknown line", sid));
      return;
    end
    hs = addr_hs[msg.body.addr];
    if (stream != (^msg.body.addr)) fail($sformatf("snoop ID %0d on the wrong stream", sid));
    if (sid[SnpIdW-1] != stream)
      fail($sformatf("snoop ID %0d outside the IDs of stream %0d", sid, stream));
    if ((msg.mtype == MSG_SNP_INV) != hsnp[hs].inv) fail($sformatf("snoop ID %0d kind", sid));
    if (rsnp.exists(sid) && rsnp[sid].hs == hs && rsnp[sid].gen == msg.body.gen) begin
      // retry
      entry = rsnp[sid];
      retries_seen++;
      if (hsnp[hs].done) fail($sformatf("retry of snoop ID %0d after its answer", sid));
      if (snp_ready_all && !race_mode) begin
        int delta;
        delta = cycle - entry.sent_cycle;
        timeout_checks++;
        // Exactly SNP_TIMEOUT + 1 cycles, unless another snoop of the stream
        // left in the same cycle and so expires with it. Below the wheel's
        // reach, or across a change of the time-out, the sweep retries the
        // snoop at one of its visits, which clashes with other retries of the
        // stream more often.
        if (entry.sent_cycle <= timeout_changed + 4 || snp_timeout < SnpIds / 4 + 3) begin
          int low;
          int high;
          low  = timeout_before < snp_timeout ? timeout_before : snp_timeout;
          high = timeout_before < snp_timeout ? snp_timeout : timeout_before;
          if (entry.sent_cycle > timeout_changed + 4) low = snp_timeout;
          if (entry.sent_cycle > timeout_changed + 4) high = snp_timeout;
          if (delta < low + 1 || delta > high + SweepSlackLong) begin
            fail($sformatf(
                 "retry of ID %0d after %0d cycles, time-out %0d, before %0d",
                 sid,
                 delta,
                 snp_timeout,
                 timeout_before
                 ));
          end
          if (delta > high + 1) sweep_retries++;
          if (entry.sent_cycle > timeout_changed + 4 && delta - snp_timeout > sweep_over)
            sweep_over = delta - snp_timeout;
          late_checks++;
        end else if (stream_sends[2*longint'(entry.sent_cycle)+stream] > 1) begin
          if (delta < snp_timeout + 1 || delta > snp_timeout + SweepSlack) begin
            fail($sformatf("retry of ID %0d after %0d cycles, time-out %0d", sid, delta, snp_timeout
                 ));
          end
          if (delta - snp_timeout > clash_over) clash_over = delta - snp_timeout;
          late_checks++;
        end else begin
          exact_checks++;
          if (delta != snp_timeout + 1) begin
            fail($sformatf(
                 "retry of ID %0d after %0d cycles, expected %0d", sid, delta, snp_timeout + 1));
          end
        end
      end
      if (race_mode) fail($sformatf("retry of ID %0d sent although its answer won", sid));
      if (msg.body.epoch != epoch_t'(entry.epoch + 1'b1)) begin
        fail($sformatf("retry of ID %0d, epoch %0d after %0d", sid, msg.body.epoch, entry.epoch));
      end
      entry.sends++;
      entry.sent_cycle = cycle;
      if (entry.sends > RetryLimit + 1) fail($sformatf("snoop ID %0d retried past the limit", sid));
      // a late answer to the previous send, which must be stale
      if (chance(40)) schedule_answer(sid, $urandom_range(1, 30));
      entry.epoch = msg.body.epoch;
      rsnp[sid]   = entry;
      // the last send the timer allows is always answered
      if (entry.sends == RetryLimit + 1 || !chance(pct_drop)) begin
        schedule_answer(sid, $urandom_range(1, SnpTimeout / 2));
      end
    end else begin
      // new snoop, earlier answers to this ID are withdrawn
      if (hsnp[hs].sid != -1) fail($sformatf("home snoop %0d issued twice", hs));
      for (int index = pending.size() - 1; index >= 0; index--) begin
        if (pending[index].msg.body.id_a == msg_id_t'(sid)) pending.delete(index);
      end
      hsnp[hs].sid         = sid;
      entry.gen            = msg.body.gen;
      entry.hs             = hs;
      entry.with_data      = chance(50);
      entry.final_state    = entry.with_data ? (chance(50) ? ST_O : ST_I) : ST_S;
      entry.data           = random_line();
      entry.epoch          = msg.body.epoch;
      entry.sent_cycle     = cycle;
      entry.sends          = 1;
      rsnp[sid]            = entry;
      hsnp[hs].with_data   = entry.with_data;
      hsnp[hs].final_state = entry.final_state;
      hsnp[hs].data        = entry.data;
      if (entry.with_data) data_episodes[{sid, entry.gen}]++;
      if (!race_mode && !chance(pct_drop)) schedule_answer(sid, $urandom_range(1, SnpTimeout / 2));
    end
  endtask

  // an answer or error reaching a local home
  task automatic home_snoop_done(fab_msg_t msg, line_data_t data, bit with_data);
    int hs;
    hs = msg.tag;
    if (!hsnp.exists(hs) || hsnp[hs].done) begin
      fail($sformatf("snoop answer for home tag %0d with nothing open", hs));
      return;
    end
    if (msg.addr != hsnp[hs].addr) fail($sformatf("snoop answer for home tag %0d, wrong line", hs));
    if (msg.op == FOP_ERR) begin
      if (!err_allowed || msg.state != ST_I) fail($sformatf("unexpected ERR for home tag %0d", hs));
      err_results++;
    end else begin
      if (hsnp[hs].sid < 0) begin
        fail($sformatf("answer for home tag %0d that never left", hs));
        return;
      end
      if (with_data != hsnp[hs].with_data || msg.state != hsnp[hs].final_state ||
          (with_data && data != hsnp[hs].data)) begin
        fail($sformatf("snoop answer for home tag %0d does not match the peer", hs));
      end
      if (with_data) data_accepted++;
      home_done++;
    end
    hsnp[hs].done = 1;
    addr_hs.delete(hsnp[hs].addr);
    hsnp.delete(hs);
  endtask

  // ===========================================================================
  // Observation at each edge
  // ===========================================================================

  int        sched_comp    [$];
  int        sched_comp_tag[$];
  err_info_t dup_info;
  int        race_sid;
  bit        race_hit;

  // ===========================================================================
  // Answer order toward pack
  // ===========================================================================

  localparam int ClassReq = 0;
  localparam int ClassSnp = 1;

  // An answer at the head of its class goes to pack within this many cycles
  // in which pack is ready on its path, counting the one it goes in.
  localparam int OrderBound[2] = '{2, SnpAnswerWait + 1};

  // head lanes of the answer classes, by half, path (response, data) and class
  logic [NumStreams-1:0][1:0][1:0][TxLanes-1:0] order_head;

  assign order_head[0][0] = {
    u_in_trk.g_half[0].u_half.u_link.snp_rsp_valid_i,
    u_in_trk.g_half[0].u_half.u_link.u_rsp_out.valid_o
  };
  assign order_head[0][1] = {
    u_in_trk.g_half[0].u_half.u_link.snp_rdat_valid_i,
    u_in_trk.g_half[0].u_half.u_link.u_rdat_out.head_valid_o
  };
  assign order_head[1][0] = {
    u_in_trk.g_half[1].u_half.u_link.snp_rsp_valid_i,
    u_in_trk.g_half[1].u_half.u_link.u_rsp_out.valid_o
  };
  assign order_head[1][1] = {
    u_in_trk.g_half[1].u_half.u_link.snp_rdat_valid_i,
    u_in_trk.g_half[1].u_half.u_link.u_rdat_out.head_valid_o
  };

  bit order_mode;
  int order_wait [NumStreams][2][2];  // ready cycles the current head has waited
  int order_max  [NumStreams][2][2];  // longest wait of a head, in ready cycles
  int order_ready[NumStreams][2][2];  // ready cycles with an answer at the head
  int order_full [NumStreams][2][2];  // of those, cycles the other class offered two
  int order_held [NumStreams][2][2];  // of those, cycles the head got no lane

  function automatic bit snoop_class(msg_type_e mtype);
    return mtype inside {MSG_SNP_RSP, MSG_SNP_DATA};
  endfunction

  task automatic order_observe();
    for (int half = 0; half < NumStreams; half++) begin
      for (int path = 0; path < 2; path++) begin
        logic               ready;
        logic [TxLanes-1:0] valid;
        int                 lanes [2];
        ready = path == 0 ? it_pack_rsp_ready[half] : it_pack_rdat_ready[half];
        valid = path == 0 ? it_pack_rsp_valid[half] : it_pack_rdat_valid[half];
        if (!ready) continue;
        lanes = '{0, 0};
        for (int lane = 0; lane < TxLanes; lane++) begin
          if (valid[lane]) begin
            msg_type_e mtype;
            mtype = path == 0 ? it_pack_rsp[half][lane].mtype : it_pack_rdat[half][lane].msg.mtype;
            lanes[snoop_class(mtype)]++;
          end
        end
        for (int class_index = 0; class_index < 2; class_index++) begin
          if (!order_head[half][path][class_index][0]) continue;
          order_ready[half][path][class_index]++;
          if (order_head[half][path][1-class_index] == '1) order_full[half][path][class_index]++;
          order_wait[half][path][class_index]++;
          if (order_wait[half][path][class_index] > order_max[half][path][class_index]) begin
            order_max[half][path][class_index] = order_wait[half][path][class_index];
          end
          if (lanes[class_index] > 0) begin
            order_wait[half][path][class_index] = 0;
          end else begin
            order_held[half][path][class_index]++;
          end
        end
      end
    end
  endtask

  // The busy class is offered at the peer's full rate and the other class at
  // a low one. Pack is ready in few cycles on the loaded paths and in every
  // cycle on the others.
  task automatic order_run(bit requests_busy, bit [1:0] loaded);
    string path_name [2] = '{"response", "data"};
    string class_name[2] = '{"request", "snoop"};
    int    waiting;
    waiting       = requests_busy ? ClassSnp : ClassReq;
    pct_ready     = 100;
    pack_rsp_pct  = loaded[0] ? (requests_busy ? 15 : 8) : 100;
    pack_rdat_pct = loaded[1] ? (requests_busy ? 15 : 8) : 100;
    answer_delay  = 6;
    ack_prompt    = 1;
    // A completion's record can wait in its own queue for up to its depth in
    // cycles at this load, well within a link round trip, so the peer's
    // COMP_ACK comes no sooner than that.
    ack_min       = OwnDepth + 8;
    order_wait    = '{default: 0};
    order_max     = '{default: 0};
    order_ready   = '{default: 0};
    order_full    = '{default: 0};
    order_held    = '{default: 0};
    order_mode    = 1;
    // The snoop data answers of the requests-busy run are few, so it runs
    // longer to meet the busy class often enough on the data path.
    for (int step = 0; step < (requests_busy ? 6000 : 4000); step++) begin
      #2;
      // Upgrades, answered with COMP or COMP_DATA. The streams take turns
      // going first, because they share the requester IDs.
      for (int index = 0; index < 2 * NumStreams; index++) begin
        int stream;
        stream = (index + step) % NumStreams;
        if ((requests_busy || step % 8 == 0 && index < NumStreams) && id_pool.size() > 0) begin
          issue_request(60, stream);
        end
      end
      for (int stream = 0; stream < NumStreams; stream++) begin
        if (!requests_busy || step % 4 == 0) begin
          repeat (requests_busy ? 1 : 2) begin
            int stream_sid;
            stream_sid = pop_sid(stream);
            if (stream_sid >= 0) issue_peer_snoop(stream_sid, stream);
          end
        end
      end
      @(posedge clk);
    end
    order_mode    = 0;
    pct_ready     = 80;
    pack_rsp_pct  = -1;
    pack_rdat_pct = -1;
    answer_delay  = 60;
    quiesce();
    ack_prompt = 0;
    ack_min    = 1;

    for (int half = 0; half < NumStreams; half++) begin
      for (int path = 0; path < 2; path++) begin
        $display("%s, half %0d, %s path: longest wait %0d (request) and %0d (snoop), %s", phase,
                 half, path_name[path], order_max[half][path][ClassReq],
                 order_max[half][path][ClassSnp],
                 $sformatf("%s heads in %0d ready cycles, %0d with two %s answers, %0d held",
                           class_name[waiting], order_ready[half][path][waiting],
                           order_full[half][path][waiting], class_name[1-waiting],
                           order_held[half][path][waiting]));
        for (int class_index = 0; class_index < 2; class_index++) begin
          if (order_max[half][path][class_index] > OrderBound[class_index]) begin
            fail($sformatf(
                 "%s answer of half %0d waited %0d ready cycles at the head of the %s path, bound %0d",
                 class_name[class_index],
                 half,
                 order_max[half][path][class_index],
                 path_name[path],
                 OrderBound[class_index]
                 ));
          end
        end
        // without a full path the case shows nothing
        if (loaded[path] && order_full[half][path][waiting] < 50) begin
          fail($sformatf(
               "half %0d, %s path: the %s answers met two others in %0d cycles only",
               half,
               path_name[path],
               class_name[waiting],
               order_full[half][path][waiting]
               ));
        end
      end
    end
  endtask

  function automatic int taken_lanes(logic [3:0] valid, logic [3:0] ready, int lanes);
    int count;
    count = 0;
    for (int lane = 0; lane < lanes; lane++) begin
      if (valid[lane] && ready[lane] && count == lane) count++;
      else if (valid[lane] && ready[lane]) fail("lane taken out of order");
    end
    return count;
  endfunction

  task automatic observe();
    int count;
    if (!rst_n) begin
      if (it_b2d_req_valid != '0 || it_b2d_snp_valid != '0 || it_b2d_rsp_valid != '0 ||
          it_b2d_dat_valid != '0 || it_pack_rsp_valid != '0 || it_pack_rdat_valid != '0 ||
          sr_b2d_rsp_valid != '0 || sr_b2d_dat_valid != '0 || sr_pack_snp_valid != '0 ||
          sr_pack_rsp_valid != '0) begin
        fail("message offered in reset");
      end
      if (it_req_ready != '0 || it_snp_ready != '0 || it_rsp_ready != '0 || it_wdat_ready != '0 ||
          it_die_rsp_ready != '0 || it_die_dat_ready != '0 || sr_snp_ready != '0 ||
          sr_rsp_ready != '0 || sr_rdat_ready != '0) begin
        fail("ready in reset");
      end
      return;
    end

    // link into in_trk
    for (int stream = 0; stream < NumStreams; stream++) begin
      count = taken_lanes(4'(it_req_valid[stream]), 4'(it_req_ready[stream]), RxLanes);
      repeat (count) void'(q_req[stream].pop_front());
      count = taken_lanes(4'(it_snp_valid[stream]), 4'(it_snp_ready[stream]), RxLanes);
      for (int lane = 0; lane < count; lane++) begin
        txn_msg_t msg;
        int       sid;
        msg = q_snp[stream].pop_front();
        sid = msg.body.id_a;
        if (psnp.exists(
                sid
            ) && psnp[sid].cache_hold && psnp[sid].snooped && psnp[sid].gen == msg.body.gen &&
                psnp[sid].epochs.size() > 1) begin
          psnp[sid].cache_hold = 0;
          foreach (cache_sid[tag]) begin
            if (cache_sid[tag] == sid) cache_due[tag] = cycle + $urandom_range(1, 20);
          end
        end
      end
      count = taken_lanes(4'(it_rsp_valid[stream]), 4'(it_rsp_ready[stream]), RxLanes);
      repeat (count) ack_taken(q_ack[stream].pop_front());
      if (it_wdat_valid[stream] && it_wdat_ready[stream]) void'(q_wdat[stream].pop_front());
    end

    if (order_mode) order_observe();

    // die into in_trk
    count = taken_lanes(4'(it_die_rsp_valid), 4'(it_die_rsp_ready), RspLanes);
    repeat (count) void'(q_die_rsp.pop_front());
    count = taken_lanes(4'(it_die_dat_valid), 4'(it_die_dat_ready), DatLanes);
    repeat (count) void'(q_die_dat.pop_front());

    // in_trk to the peer
    for (int stream = 0; stream < NumStreams; stream++) begin
      if (it_pack_rsp_ready[stream]) begin
        for (int lane = 0; lane < TxLanes; lane++) begin
          if (it_pack_rsp_valid[stream][lane]) begin
            if (lost_mode && !lost_grace) fail("link message from in_trk during cleanup");
            else if (lost_mode) begin
              // taken in the cycle of the loss, dropped with the link
            end else peer_takes(it_pack_rsp[stream][lane], '0, stream);
          end
        end
      end
      if (it_pack_rdat_ready[stream]) begin
        for (int lane = 0; lane < TxLanes; lane++) begin
          if (it_pack_rdat_valid[stream][lane]) begin
            if (lost_mode && !lost_grace) fail("link data from in_trk during cleanup");
            else if (lost_mode) begin
              // taken in the cycle of the loss, dropped with the link
            end else
              peer_takes(it_pack_rdat[stream][lane].msg, it_pack_rdat[stream][lane].data, stream);
          end
        end
      end
    end

    // in_trk to the die
    count = taken_lanes(4'(it_b2d_req_valid), 4'(it_b2d_req_ready), ReqLanes);
    for (int lane = 0; lane < count; lane++) home_takes(it_b2d_req[lane]);
    count = taken_lanes(4'(it_b2d_snp_valid), 4'(it_b2d_snp_ready), SnpLanes);
    for (int lane = 0; lane < count; lane++) begin
      cache_takes(it_b2d_snp[lane]);
    end
    count = taken_lanes(4'(it_b2d_rsp_valid), 4'(it_b2d_rsp_ready), RspLanes);
    for (int lane = 0; lane < count; lane++) begin
      fab_msg_t msg;
      msg = it_b2d_rsp[lane];
      if (msg.op != FOP_COMP_ACK || !owed_h.exists(msg.tag)) begin
        fail($sformatf("COMP_ACK for home tag %0d that is not owed", msg.tag));
      end else begin
        if (msg.addr != owed_addr[msg.tag]) fail("COMP_ACK with the wrong line");
        if (!released_h.exists(msg.tag) && !lost_mode) begin
          fail($sformatf("COMP_ACK for home tag %0d before the peer acknowledged it", msg.tag));
        end
        owed_h.delete(msg.tag);
        owed_addr.delete(msg.tag);
        released_h.delete(msg.tag);
      end
    end
    count = taken_lanes(4'(it_b2d_dat_valid), 4'(it_b2d_dat_ready), DatLanes);
    for (int lane = 0; lane < count; lane++) begin
      fab_dat_t dat;
      int       j;
      dat = it_b2d_dat[lane];
      if (dat.hdr.op == FOP_WB_DATA && pair_line.exists(dat.hdr.tag)) begin
        if (dat.data != pair_line[dat.hdr.tag].wdata ||
            dat.hdr.state != pair_line[dat.hdr.tag].wstate ||
            dat.hdr.addr != pair_line[dat.hdr.tag].addr) begin
          fail($sformatf("WB_DATA of a paired grant to home tag %0d does not match", dat.hdr.tag));
        end
        pair_line.delete(dat.hdr.tag);
        pair_seen++;
      end else if (dat.hdr.op != FOP_WB_DATA || !home_wb.exists(dat.hdr.tag)) begin
        fail($sformatf("WB_DATA to home tag %0d that granted nothing", dat.hdr.tag));
      end else begin
        j = home_wb[dat.hdr.tag];
        home_wb.delete(dat.hdr.tag);
        if (!home_req.exists(j)) begin
          fail("WB_DATA for a closed request");
        end else if (dat.data != preq[home_req[j]].wdata ||
                     dat.hdr.state != preq[home_req[j]].wstate ||
                     dat.hdr.addr != preq[home_req[j]].addr) begin
          fail($sformatf("WB_DATA for die tag %0d does not match the peer line", j));
        end
        sched_comp.push_back(cycle + $urandom_range(1, 30));
        sched_comp_tag.push_back(j);
      end
    end

    // snp_retry
    count = taken_lanes(4'(sr_snp_valid), 4'(sr_snp_ready), SnpLanes);
    repeat (count) void'(q_home_snp.pop_front());
    for (int stream = 0; stream < NumStreams; stream++) begin
      if (sr_pack_snp_ready[stream]) begin
        for (int lane = 0; lane < TxLanes; lane++) begin
          if (sr_pack_snp_valid[stream][lane]) begin
            stream_sends[2*longint'(cycle)+stream]++;
            if (lost_mode && !lost_grace) fail("snoop to the peer during cleanup");
            else if (lost_mode) begin
              // taken in the cycle of the loss, dropped with the link
            end else if (loop_mode) begin
              if (stream != (^sr_pack_snp[stream][lane].body.addr))
                fail("snoop on the wrong stream");
              loop_snp.push_back(sr_pack_snp[stream][lane]);
            end else peer_takes_snoop(sr_pack_snp[stream][lane], stream);
          end
        end
      end
      if (sr_pack_rsp_ready[stream]) begin
        for (int lane = 0; lane < TxLanes; lane++) begin
          if (sr_pack_rsp_valid[stream][lane]) begin
            txn_msg_t msg;
            msg = sr_pack_rsp[stream][lane];
            if (lost_mode && !lost_grace) fail("SNP_ACK to the peer during cleanup");
            else if (lost_mode) begin
              // taken in the cycle of the loss, dropped with the link
            end else snp_acks++;
            if (lost_mode) begin
            end else if (loop_mode) begin
              if (msg.mtype != MSG_SNP_ACK) fail("snp_retry sent a response other than SNP_ACK");
              loop_ack.push_back(msg);
            end else if (msg.mtype != MSG_SNP_ACK || !data_episodes.exists(
                    {int'(msg.body.id_a), msg.body.gen}
                ) || data_episodes[{int'(msg.body.id_a), msg.body.gen}] == 0) begin
              fail($sformatf("SNP_ACK for ID %0d without a data answer", msg.body.id_a));
            end else begin
              data_episodes[{int'(msg.body.id_a), msg.body.gen}]--;
            end
          end
        end
      end
      count = taken_lanes(4'(sr_rsp_valid[stream]), 4'(sr_rsp_ready[stream]), RxLanes);
      repeat (count) begin
        void'(q_ans_rsp[stream].pop_front());
        answers_taken++;
      end
      if (sr_rdat_valid[stream] && sr_rdat_ready[stream]) begin
        void'(q_ans_dat[stream].pop_front());
        answers_taken++;
      end
    end
    count = taken_lanes(4'(sr_b2d_rsp_valid), 4'(sr_b2d_rsp_ready), RspLanes);
    for (int lane = 0; lane < count; lane++) home_snoop_done(sr_b2d_rsp[lane], '0, 0);
    count = taken_lanes(4'(sr_b2d_dat_valid), 4'(sr_b2d_dat_ready), DatLanes);
    for (int lane = 0; lane < count; lane++) begin
      home_snoop_done(sr_b2d_dat[lane].hdr, sr_b2d_dat[lane].data, 1);
    end
    for (int plane = 0; plane < NumPlanes; plane++) begin
      stale_counted += sr_stale_count[plane];
      retry_counted += sr_retry_count[plane];
    end

    // A late retry whose stream had room yielded to the stream's other bank.
    for (int bank = 0; bank < thc_snp_retry_pkg::SnpBanks; bank++) begin
      if (u_snp_retry.late[bank] && !u_snp_retry.snp_room[bank/2]) late_seen++;
    end
    if (u_snp_retry.bank_alloc[1:0] != '0 && u_snp_retry.bank_alloc[3:2] != '0) both_alloc++;

    // errors
    if (it_err_dup) begin
      dup_seen++;
      dup_info = it_err_dup_info;
    end
    if (sr_err_stale) begin
      stale_errs++;
      stale_info = sr_err_stale_info;
    end
    // two answers to one request entry in one cycle, and the lanes per half
    if (u_in_trk.g_half[0].u_half.u_ans.die_valid_i[1:0] == 2'b11 &&
        u_in_trk.g_half[0].u_half.u_ans.die_i[0].hdr.tag ==
        u_in_trk.g_half[0].u_half.u_ans.die_i[1].hdr.tag)
      pair_met++;
    if (u_in_trk.g_half[1].u_half.u_ans.die_valid_i[1:0] == 2'b11 &&
        u_in_trk.g_half[1].u_half.u_ans.die_i[0].hdr.tag ==
        u_in_trk.g_half[1].u_half.u_ans.die_i[1].hdr.tag)
      pair_met++;
    if (rate_mode) begin
      rate_cycles++;
      rate_lanes[0] += $countones(u_in_trk.g_half[0].u_half.lane_valid_q);
      rate_lanes[1] += $countones(u_in_trk.g_half[1].u_half.lane_valid_q);
      if (u_in_trk.g_half[0].u_half.lane_valid_q == '1) rate_full[0]++;
      if (u_in_trk.g_half[1].u_half.lane_valid_q == '1) rate_full[1]++;
      if (u_in_trk.g_half[0].u_half.lane_valid_q == '1 &&
          u_in_trk.g_half[1].u_half.lane_valid_q == '1)
        rate_both++;
    end
    if (it_err_unknown) begin
      unknown_seen++;
      unknown_info = it_err_unknown_info;
      $display("note %0d: unknown ID flagged, type %0d, context %h", cycle,
               it_err_unknown_info.mtype, it_err_unknown_info.ctx);
    end

    // the expiry race
    if (race_mode && race_sid >= 0) begin
      for (int bank = 0; bank < thc_snp_retry_pkg::SnpBanks; bank++) begin
        if (u_snp_retry.due_q[bank] && thc_snp_retry_pkg::snp_id(
                2'(bank), u_snp_retry.due_row_q[bank]
            ) == SnpIdW'(race_sid) && u_snp_retry.ans_accept != '0 && !u_snp_retry.fire[bank]) begin
          race_hit = 1;
        end
      end
    end
  endtask

  // ===========================================================================
  // Stimulus after each edge
  // ===========================================================================

  function automatic logic [3:0] prefix_ready(int lanes, int unsigned pct);
    logic [3:0] ready;
    ready = '0;
    for (int lane = 0; lane < lanes; lane++) begin
      ready[lane] = chance(pct) && (lane == 0 || ready[lane-1]);
    end
    return ready;
  endfunction

  task automatic run_schedules();
    int index;
    index = 0;
    while (index < sched_ack.size()) begin
      if (sched_ack[index] <= cycle && !hold_acks) begin
        q_ack[^sched_ack_msg[index].body.addr].push_back(sched_ack_msg[index]);
        sched_ack.delete(index);
        sched_ack_msg.delete(index);
      end else index++;
    end
    index = 0;
    while (index < sched_wb.size()) begin
      if (sched_wb[index] <= cycle) begin
        int id;
        id = addr_req[sched_wb_msg[index].msg.body.addr];
        preq[id].phase = R_DATA;
        q_wdat[^sched_wb_msg[index].msg.body.addr].push_back(sched_wb_msg[index]);
        sched_wb.delete(index);
        sched_wb_msg.delete(index);
      end else index++;
    end
    index = 0;
    while (index < sched_comp.size()) begin
      if (sched_comp[index] <= cycle) begin
        int j;
        j = sched_comp_tag[index];
        q_die_rsp.push_back(die_msg(FOP_COMP, j, 0, ST_I, preq[home_req[j]].addr));
        home_close(j);
        sched_comp.delete(index);
        sched_comp_tag.delete(index);
      end else index++;
    end
    begin
      int due[$];
      foreach (home_due[j]) begin
        if (home_due[j] >= 0 && home_due[j] <= cycle) due.push_back(j);
      end
      foreach (due[index]) begin
        home_due[due[index]] = -2;
        home_answer(due[index]);
      end
    end
    begin
      int due[$];
      foreach (cache_due[tag]) begin
        if (cache_due[tag] >= 0 && cache_due[tag] <= cycle) due.push_back(tag);
      end
      foreach (due[index]) begin
        cache_answer(due[index]);
        cache_due.delete(due[index]);
        cache_sid.delete(due[index]);
      end
    end
    index = 0;
    while (index < pending.size()) begin
      if (pending[index].due <= cycle) begin
        if (pending[index].with_data) begin
          txn_dat_t dat;
          dat.msg  = pending[index].msg;
          dat.data = pending[index].data;
          q_ans_dat[pending[index].stream].push_back(dat);
        end else begin
          q_ans_rsp[pending[index].stream].push_back(pending[index].msg);
        end
        answers_sent++;
        pending.delete(index);
      end else index++;
    end
  endtask

  task automatic generate_traffic();
    if (chance(pct_req)) issue_request();
    if (chance(pct_snp) && sid_pool.size() > 0) begin
      int sid;
      sid = sid_pool.pop_front();
      issue_peer_snoop(sid, sid_stream(sid));
    end
    if (chance(pct_home) && hsnp.size() < 2 * SnpIds) issue_home_snoop();

    if (ack_prompt) begin
      foreach (psnp[sid]) begin
        if (psnp[sid].phase == S_RETAINED && !psnp[sid].ack_sent && psnp[sid].retained_retries == 0)
          peer_snoop_ack(sid);
      end
    end

    // retained answers: retries, acknowledgements and early reuse
    if (retained_auto && chance(20)) begin
      foreach (psnp[sid]) begin
        if (psnp[sid].phase == S_RETAINED && !psnp[sid].ack_sent && chance(5)) begin
          if (psnp[sid].retained_retries == 0 && !hold_acks) begin
            peer_snoop_ack(sid);
            if (chance(20)) begin
              issue_peer_snoop(sid, psnp[sid].stream, 1);
              dr2_cases++;
            end
          end else if (psnp[sid].retained_retries < 2 && chance(30)) begin
            peer_snoop_retry(sid);
          end
        end
      end
    end
  endtask

  task automatic drive();
    it_req_valid = '0;
    it_snp_valid = '0;
    it_rsp_valid = '0;
    it_wdat_valid = '0;
    sr_rsp_valid = '0;
    sr_rdat_valid = '0;
    it_die_rsp_valid = '0;
    it_die_dat_valid = '0;
    sr_snp_valid = '0;
    if (!rst_n) return;

    run_schedules();
    generate_traffic();

    // the expiry race: answer in the cycle the retry is due
    if (race_mode && race_sid >= 0) begin
      for (int bank = 0; bank < thc_snp_retry_pkg::SnpBanks; bank++) begin
        // answers are checked one cycle after they are taken
        if (u_snp_retry.u_sweep.due[bank] && thc_snp_retry_pkg::snp_id(
                2'(bank), u_snp_retry.u_sweep.due_row[bank]
            ) == SnpIdW'(race_sid)) begin
          $display("note %0d: retry of ID %0d due, answer offered", cycle, race_sid);
          for (int index = 0; index < pending.size(); index++) begin
            if (pending[index].msg.body.id_a == msg_id_t'(race_sid)) begin
              if (pending[index].with_data) begin
                txn_dat_t dat;
                dat.msg  = pending[index].msg;
                dat.data = pending[index].data;
                q_ans_dat[pending[index].stream].push_front(dat);
              end else begin
                q_ans_rsp[pending[index].stream].push_front(pending[index].msg);
              end
              answers_sent++;
              pending.delete(index);
              break;
            end
          end
        end
      end
    end

    for (int stream = 0; stream < NumStreams; stream++) begin
      for (int lane = 0; lane < RxLanes; lane++) begin
        it_req_valid[stream][lane] = lane < q_req[stream].size();
        it_req[stream][lane]       = it_req_valid[stream][lane] ? q_req[stream][lane] : '0;
        it_snp_valid[stream][lane] = lane < q_snp[stream].size();
        it_snp[stream][lane]       = it_snp_valid[stream][lane] ? q_snp[stream][lane] : '0;
        it_rsp_valid[stream][lane] = lane < q_ack[stream].size();
        it_rsp[stream][lane]       = it_rsp_valid[stream][lane] ? q_ack[stream][lane] : '0;
        sr_rsp_valid[stream][lane] = lane < q_ans_rsp[stream].size();
        sr_rsp[stream][lane]       = sr_rsp_valid[stream][lane] ? q_ans_rsp[stream][lane] : '0;
      end
      it_wdat_valid[stream]      = q_wdat[stream].size() > 0;
      it_wdat[stream]            = it_wdat_valid[stream] ? q_wdat[stream][0] : '0;
      sr_rdat_valid[stream]      = q_ans_dat[stream].size() > 0;
      sr_rdat[stream]            = sr_rdat_valid[stream] ? q_ans_dat[stream][0] : '0;
      it_pack_rsp_ready[stream]  = chance(pack_rsp_pct >= 0 ? pack_rsp_pct : pct_ready);
      it_pack_rdat_ready[stream] = chance(pack_rdat_pct >= 0 ? pack_rdat_pct : pct_ready);
      sr_pack_snp_ready[stream]  = snp_ready_all || chance(pct_snp_ready);
      sr_pack_rsp_ready[stream]  = chance(pct_ready);
    end

    // fab_port offers a lane only when every older one is taken
    for (int lane = 0; lane < RspLanes; lane++) begin
      it_die_rsp_valid[lane] = lane < q_die_rsp.size() &&
                               (lane == 0 || (it_die_rsp_valid[lane-1] && it_die_rsp_ready[lane-1]));
      it_die_rsp[lane] = it_die_rsp_valid[lane] ? q_die_rsp[lane] : '0;
    end
    for (int lane = 0; lane < DatLanes; lane++) begin
      it_die_dat_valid[lane] = lane < q_die_dat.size() &&
                               (lane == 0 || (it_die_dat_valid[lane-1] && it_die_dat_ready[lane-1]));
      it_die_dat[lane] = it_die_dat_valid[lane] ? q_die_dat[lane] : '0;
    end
    for (int lane = 0; lane < SnpLanes; lane++) begin
      sr_snp_valid[lane] = lane < q_home_snp.size() &&
                           (lane == 0 || (sr_snp_valid[lane-1] && sr_snp_ready[lane-1]));
      sr_snp[lane] = sr_snp_valid[lane] ? q_home_snp[lane] : '0;
    end
    it_b2d_req_ready = ReqLanes'(prefix_ready(ReqLanes, pct_ready));
    it_b2d_snp_ready = SnpLanes'(prefix_ready(SnpLanes, pct_ready));
    it_b2d_rsp_ready = RspLanes'(prefix_ready(RspLanes, pct_ready));
    it_b2d_dat_ready = DatLanes'(prefix_ready(DatLanes, pct_ready));
    sr_b2d_rsp_ready = RspLanes'(prefix_ready(RspLanes, pct_ready));
    sr_b2d_dat_ready = DatLanes'(prefix_ready(DatLanes, pct_ready));
  endtask

  always @(posedge clk) begin
    cycle++;
    observe();
    #1;
    drive();
    if (cycle > Watchdog) begin
      $display("FAIL intrk: cycle watchdog in phase %s", phase);
      $finish;
    end
  end

  // ===========================================================================
  // Same-ID collisions in the snoop table pipeline
  // ===========================================================================

  // A cache answer and a retry of its snoop are sent a few cycles apart, so
  // that they meet in the table pipeline. Whatever their order there, the
  // retry must be answered with its own epoch, and every answer must carry
  // the cache's line.
  line_addr_t hit_addr;
  int         hit_snoops;
  int         hit_tag;
  bit         hit_data;
  moesi_e     hit_state;
  line_data_t hit_line;
  epoch_t     hit_answers[$];
  int         hit_cases;
  int         hit_resent;

  task automatic hit_snooped(fab_msg_t msg);
    if (msg.addr != hit_addr) begin
      fail($sformatf("cache got a snoop for unknown line %h", msg.addr));
      return;
    end
    hit_snoops++;
    hit_tag = msg.tag;
    // a snoop taken again after its answer is answered at once
    if (hit_snoops > 1) hit_release();
  endtask

  task automatic hit_release();
    fab_dat_t dat;
    if (hit_data) begin
      dat.hdr  = die_msg(FOP_SNP_DATA, hit_tag, 0, hit_state, hit_addr);
      dat.data = hit_line;
      q_die_dat.push_back(dat);
    end else begin
      q_die_rsp.push_back(die_msg(FOP_SNP_RSP, hit_tag, 0, hit_state, hit_addr));
    end
  endtask

  task automatic hit_answer(txn_msg_t msg, line_data_t data);
    if ((msg.mtype == MSG_SNP_DATA) != hit_data || msg.body.state != hit_state ||
        (hit_data && data != hit_line)) begin
      fail("answer in a collision does not match the cache answer");
    end
    hit_answers.push_back(msg.body.epoch);
  endtask

  task automatic hit_round(int sid, logic gen, int offset, bit data);
    txn_msg_t msg;
    epoch_t   first;
    epoch_t   second;
    int       start;
    bit       seen;
    hit_addr   = fresh_addr(0);
    hit_snoops = 0;
    hit_data   = data;
    hit_state  = data ? ST_O : ST_S;
    hit_line   = random_line();
    hit_answers.delete();
    first          = epoch_t'($urandom());
    second         = first + 1'b1;
    msg            = link_msg(MSG_SNP_SHARED, sid, 0, hit_addr);
    msg.body.gen   = gen;
    msg.body.epoch = first;
    #2 q_snp[0].push_back(msg);
    while (hit_snoops == 0) @(posedge clk);
    // the answer in 10 cycles, the retry at 10 + offset
    msg.body.epoch = second;
    for (int step = -8; step <= 12; step++) begin
      if (step == 0) #2 hit_release();
      if (step == offset) #2 q_snp[0].push_back(msg);
      @(posedge clk);
    end
    start = cycle;
    while (cycle - start < 200) @(posedge clk);
    seen = 0;
    foreach (hit_answers[index]) begin
      if (hit_answers[index] == second) seen = 1;
      else if (hit_answers[index] != first) fail("answer in a collision with a foreign epoch");
    end
    if (!seen) fail($sformatf("retry %0d cycles after the cache answer was not answered", offset));
    if (hit_answers.size() > 2 || hit_snoops > 2) fail("collision answered more than twice");
    // a retry that met the clean answer is answered without a second snoop
    // (the old epoch's answer and the new one's)
    if (!data && seen && hit_snoops == 1 && hit_answers.size() == 2) hit_resent++;
    if (data) begin
      msg          = link_msg(MSG_SNP_ACK, sid, 0, hit_addr);
      msg.body.gen = gen;
      #2 q_ack[0].push_back(msg);
      repeat (40) @(posedge clk);
    end
    hit_cases++;
  endtask

  // ===========================================================================
  // Snoop retry looped through in_trk
  // ===========================================================================

  // snp_retry's snoops and SNP_ACK are handed to in_trk, and in_trk's answers
  // back to snp_retry, only when a case lets them through. That gives the
  // orders of the message model's retry counterexample.

  task automatic loop_answer(txn_msg_t msg, line_data_t data);
    loop_msg_t entry;
    entry.msg  = msg;
    entry.data = data;
    loop_ans.push_back(entry);
  endtask

  // next message of a loop queue, or a failure after a time-out
  task automatic loop_wait_snoop(output txn_msg_t msg);
    int start;
    start = cycle;
    while (loop_snp.size() == 0 && cycle - start < 2 * (SnpTimeout + SweepSlack)) @(posedge clk);
    #2;
    if (loop_snp.size() == 0) begin
      fail("no snoop from snp_retry");
      msg = '0;
    end else begin
      msg = loop_snp.pop_front();
    end
  endtask

  task automatic loop_wait_answer(output loop_msg_t entry);
    int start;
    start = cycle;
    while (loop_ans.size() == 0 && cycle - start < 200) @(posedge clk);
    #2;
    if (loop_ans.size() == 0) begin
      fail("no snoop answer from in_trk");
      entry = '{default: 0};
    end else begin
      entry = loop_ans.pop_front();
    end
  endtask

  task automatic loop_wait_cache(output fab_msg_t msg);
    int start;
    start = cycle;
    while (loop_cache.size() == 0 && cycle - start < 200) @(posedge clk);
    #2;
    if (loop_cache.size() == 0) begin
      fail("no snoop reached the caches");
      msg = '0;
    end else begin
      msg = loop_cache.pop_front();
    end
  endtask

  // the cache answers a die snoop, and home snoop hs expects that answer
  task automatic loop_cache_answer(int hs, fab_msg_t snoop, bit with_data, moesi_e state,
                                   line_data_t data);
    fab_dat_t dat;
    if (hs >= 0) begin
      hsnp[hs].with_data   = with_data;
      hsnp[hs].final_state = state;
      hsnp[hs].data        = data;
    end
    if (with_data) begin
      dat.hdr  = die_msg(FOP_SNP_DATA, snoop.tag, 0, state, snoop.addr);
      dat.data = data;
      q_die_dat.push_back(dat);
    end else begin
      q_die_rsp.push_back(die_msg(FOP_SNP_RSP, snoop.tag, 0, state, snoop.addr));
    end
  endtask

  task automatic loop_to_home(loop_msg_t entry);
    if (entry.msg.mtype == MSG_SNP_DATA) begin
      txn_dat_t dat;
      dat.msg  = entry.msg;
      dat.data = entry.data;
      q_ans_dat[^entry.msg.body.addr].push_back(dat);
    end else begin
      q_ans_rsp[^entry.msg.body.addr].push_back(entry.msg);
    end
  endtask

  // An answer must be dropped: the stale count moves, the home hears
  // nothing and no SNP_ACK leaves.
  task automatic loop_expect_stale(loop_msg_t entry, int hs, string what);
    int stale_before;
    int done_before;
    int errs_before;
    stale_before = stale_counted;
    done_before  = home_done;
    errs_before  = stale_errs;
    loop_to_home(entry);
    repeat (20) @(posedge clk);
    #2;
    if (stale_counted != stale_before + 1) fail($sformatf("%s not counted as stale", what));
    // ERR_STALE_EPOCH names the dropped answer
    if (stale_errs == errs_before) begin
      fail($sformatf("%s raised no ERR_STALE_EPOCH", what));
    end else if (stale_info.ctx[7:0] != entry.msg.body.id_a[7:0] || stale_info.mtype != entry.msg.mtype ||
                 stale_info.stream != ^entry.msg.body.addr) begin
      fail($sformatf(
           "%s logged as type %0d ID %0d stream %0d, sent as type %0d ID %0d stream %0d",
           what,
           stale_info.mtype,
           stale_info.ctx[7:0],
           stale_info.stream,
           entry.msg.mtype,
           entry.msg.body.id_a[7:0],
           ^entry.msg.body.addr
           ));
    end
    if (home_done != done_before || (hs >= 0 && !hsnp.exists(hs))) begin
      fail($sformatf("%s reached the home", what));
    end
    if (loop_ack.size() != 0) fail($sformatf("SNP_ACK sent for %s", what));
  endtask

  // An answer must be accepted: the home gets the cache's answer, and a
  // data answer's SNP_ACK goes back to in_trk.
  task automatic loop_expect_accept(loop_msg_t entry, int hs, string what);
    loop_to_home(entry);
    repeat (20) @(posedge clk);
    #2;
    if (hsnp.exists(hs)) fail($sformatf("%s did not reach the home", what));
    if (entry.msg.mtype == MSG_SNP_DATA) begin
      if (loop_ack.size() != 1) begin
        fail($sformatf("%0d SNP_ACK for %s", loop_ack.size(), what));
      end else begin
        if (loop_ack[0].body.id_a != entry.msg.body.id_a ||
            loop_ack[0].body.gen != entry.msg.body.gen) begin
          fail($sformatf("SNP_ACK for %s names the wrong ID", what));
        end
        q_ack[sid_stream(entry.msg.body.id_a)].push_back(loop_ack.pop_front());
      end
    end else if (loop_ack.size() != 0) begin
      fail($sformatf("SNP_ACK for the clean %s", what));
    end
  endtask

  task automatic loop_check_answer(loop_msg_t entry, txn_msg_t snoop, bit with_data,
                                   line_data_t data, string what);
    if (entry.msg.body.id_a != snoop.body.id_a || entry.msg.body.gen != snoop.body.gen ||
        entry.msg.body.epoch != snoop.body.epoch) begin
      fail($sformatf(
           "%s carries ID %0d gen %0d epoch %0d, snoop had %0d %0d %0d",
           what,
           entry.msg.body.id_a,
           entry.msg.body.gen,
           entry.msg.body.epoch,
           snoop.body.id_a,
           snoop.body.gen,
           snoop.body.epoch
           ));
    end
    if ((entry.msg.mtype == MSG_SNP_DATA) != with_data || (with_data && entry.data != data)) begin
      fail($sformatf("%s does not carry the cache's answer", what));
    end
  endtask

  // a home snoop and its first send
  task automatic loop_issue(bit inv, output int hs, output txn_msg_t first);
    #2 issue_home_snoop(int'(inv));
    hs = hs_next;
    loop_wait_snoop(first);
    if (first.body.epoch != epoch) fail("a new snoop did not take route's epoch");
    hsnp[hs].sid = first.body.id_a;
  endtask

  // a retry of snoop first, the given number of sends after it
  task automatic loop_retry(txn_msg_t first, int sends, output txn_msg_t retry);
    loop_wait_snoop(retry);
    retries_seen++;
    if (retry.body.id_a != first.body.id_a || retry.body.gen != first.body.gen) begin
      fail("retry with another ID or generation");
    end
    if (retry.body.epoch != epoch_t'(first.body.epoch + sends)) begin
      fail($sformatf(
           "retry %0d with epoch %0d after first epoch %0d",
           sends,
           retry.body.epoch,
           first.body.epoch
           ));
    end
  endtask

  // The original's clean answer arrives after the retry is sent, and the
  // caches answer the retry with dirty data.
  task automatic loop_late_original();
    int         hs;
    txn_msg_t   first;
    txn_msg_t   retry;
    fab_msg_t   snoop;
    loop_msg_t  answer0;
    loop_msg_t  answer1;
    line_data_t dirty;
    loop_issue(1'b1, hs, first);
    q_snp[sid_stream(first.body.id_a)].push_back(first);
    loop_wait_cache(snoop);
    #2 loop_cache_answer(hs, snoop, 0, ST_I, '0);
    loop_wait_answer(answer0);
    loop_check_answer(answer0, first, 0, '0, "first answer");

    // the first answer is held while the timer expires
    loop_retry(first, 1, retry);
    loop_expect_stale(answer0, hs, "first answer after the retry");

    // in_trk takes the retry as a new snoop, and the line is dirty by now
    q_snp[sid_stream(retry.body.id_a)].push_back(retry);
    loop_wait_cache(snoop);
    dirty = random_line();
    #2 loop_cache_answer(hs, snoop, 1, ST_I, dirty);
    loop_wait_answer(answer1);
    loop_check_answer(answer1, retry, 1, dirty, "retry answer");
    loop_expect_accept(answer1, hs, "retry answer");
    repeat (20) @(posedge clk);
    if (!keep_empty) fail("retained line left after the SNP_ACK");

    // the ID is reused, then copies of both old answers arrive
    loop_reuse(first);
    loop_expect_stale(answer0, -1, "late copy of the first answer");
    loop_expect_stale(answer1, -1, "late copy of the retry answer");
    loop_cases++;
  endtask

  // The caches answer the original with data, and the retry is answered
  // from the retained line with the retry's epoch.
  task automatic loop_retained_retry();
    int         hs;
    txn_msg_t   first;
    txn_msg_t   retry;
    fab_msg_t   snoop;
    loop_msg_t  answer0;
    loop_msg_t  answer1;
    line_data_t dirty;
    loop_issue(1'b1, hs, first);
    q_snp[sid_stream(first.body.id_a)].push_back(first);
    loop_wait_cache(snoop);
    dirty = random_line();
    #2 loop_cache_answer(hs, snoop, 1, ST_I, dirty);
    loop_wait_answer(answer0);
    loop_check_answer(answer0, first, 1, dirty, "first answer");

    loop_retry(first, 1, retry);
    q_snp[sid_stream(retry.body.id_a)].push_back(retry);
    loop_wait_answer(answer1);
    loop_check_answer(answer1, retry, 1, dirty, "retained answer");
    if (loop_cache.size() != 0) fail("retry of a retained answer reached the caches");

    loop_expect_stale(answer0, hs, "first answer after the retry");
    loop_expect_accept(answer1, hs, "retained answer");
    repeat (20) @(posedge clk);
    if (!keep_empty) fail("retained line left after the SNP_ACK");
    loop_reuse(first);
    loop_expect_stale(answer0, -1, "late copy of the first answer");
    loop_cases++;
  endtask

  // The original's answer is held while every retry is sent. The snoop
  // stops after RetryLimit retries and is then answered through the last one.
  task automatic loop_retry_limit();
    int        hs;
    txn_msg_t  first;
    txn_msg_t  retry;
    fab_msg_t  snoop;
    loop_msg_t answer0;
    loop_msg_t answer1;
    txn_msg_t  sends   [$];
    int        start;
    loop_issue(1'b0, hs, first);
    // route moves on, which a retry must not follow
    epoch = epoch + epoch_t'(3);
    sends.push_back(first);
    for (int count = 1; count <= RetryLimit; count++) begin
      loop_retry(first, count, retry);
      sends.push_back(retry);
    end
    start = cycle;
    while (loop_snp.size() == 0 && cycle - start < 3 * (SnpTimeout + SweepSlack)) @(posedge clk);
    if (loop_snp.size() != 0) fail("retry sent beyond the limit");

    // the first send reaches in_trk, its answer comes back stale
    q_snp[sid_stream(first.body.id_a)].push_back(first);
    loop_wait_cache(snoop);
    #2 loop_cache_answer(hs, snoop, 0, ST_S, '0);
    loop_wait_answer(answer0);
    loop_check_answer(answer0, first, 0, '0, "first answer");
    loop_expect_stale(answer0, hs, "first answer after the last retry");

    // the last retry is taken as a new snoop and its answer is accepted
    q_snp[sid_stream(retry.body.id_a)].push_back(retry);
    loop_wait_cache(snoop);
    #2 loop_cache_answer(hs, snoop, 0, ST_S, '0);
    loop_wait_answer(answer1);
    loop_check_answer(answer1, retry, 0, '0, "last retry answer");
    loop_expect_accept(answer1, hs, "last retry answer");
    loop_cases++;
  endtask

  // The peer's next generation of the ID reaches in_trk. It must go to the
  // caches at once, because nothing of the old generation may be left, and
  // its answer means nothing to snp_retry, where the ID is free.
  task automatic loop_reuse(txn_msg_t old);
    txn_msg_t  next;
    fab_msg_t  snoop;
    loop_msg_t answer;
    next            = old;
    next.body.gen   = !old.body.gen;
    next.body.epoch = epoch;
    next.body.addr  = fresh_addr(^old.body.addr);
    #2 q_snp[sid_stream(next.body.id_a)].push_back(next);
    loop_wait_cache(snoop);
    if (snoop.addr != next.body.addr) fail("reused snoop ID reached the caches with another line");
    #2 loop_cache_answer(-1, snoop, 0, ST_I, '0);
    loop_wait_answer(answer);
    loop_check_answer(answer, next, 0, '0, "answer of the reused ID");
    loop_expect_stale(answer, -1, "answer of the reused ID");
  endtask

  // ===========================================================================
  // First cycle out of reset
  // ===========================================================================

  // Requests, a writeback and snoops of the peer and home snoops of the die
  // are valid in the first cycle out of reset. No port may take them in that
  // cycle, and they are then taken and completed like any other message.
  task automatic first_cycle_access();
    issue_request(0, 0);
    issue_request(20, 1);
    issue_request(80, 0);
    issue_request(80, 1);
    for (int count = 0; count < 2 && sid_pool.size() > 0; count++) begin
      int sid;
      sid = sid_pool.pop_front();
      issue_peer_snoop(sid, sid_stream(sid));
    end
    issue_home_snoop(-1, 0);
    issue_home_snoop(-1, 1);
    // the writebacks leave at once rather than after their random delay
    foreach (sched_wb[index]) sched_wb[index] = cycle;
    drive();
    #1;
    if (it_req_valid == '0 || it_wdat_valid == '0 || it_snp_valid == '0 || sr_snp_valid == '0)
      fail($sformatf("stimulus: an input not offered in the first cycle out of reset (%b %b %b %b)",
                     it_req_valid, it_wdat_valid, it_snp_valid, sr_snp_valid));
    if (it_req_ready != '0 || it_snp_ready != '0 || it_rsp_ready != '0 || it_wdat_ready != '0 ||
        it_die_rsp_ready != '0 || it_die_dat_ready != '0 || sr_snp_ready != '0 ||
        sr_rsp_ready != '0 || sr_rdat_ready != '0)
      fail("an input ready in the first cycle out of reset");
    first_cycle_checks++;
  endtask

  // ===========================================================================
  // Peer lost
  // ===========================================================================

  // Events that the loss can meet in its pulse cycle, sampled after the bench
  // drives its inputs. The _NEXT events fall in the cycle after the pulse,
  // the cycle of the flush and of the first look at the loss.
  typedef enum int {
    LOST_ANY,
    LOST_LINK_ANSWER,
    LOST_SNOOP_ANSWER,
    LOST_CACHE_ANSWER_NEXT,
    LOST_DIRECT_ANSWER_NEXT,
    LOST_COMP_ACK_ROW0,
    LOST_SNP_ACK,
    LOST_SNP_ACK_NEXT,
    LOST_RETRY,
    LOST_RETRY_NEXT,
    LOST_NEW_SNOOP,
    LOST_CHECK,
    LOST_CHECK_NEXT
  } lost_cue_e;

  localparam int LostCueLimit = 30000;

  function automatic bit lost_cue(lost_cue_e cue);
    unique case (cue)
      LOST_ANY: return 1'b1;
      LOST_LINK_ANSWER:
      return u_in_trk.g_half[0].u_half.link_rsp_push != '0 ||
          u_in_trk.g_half[0].u_half.link_rdat_push != '0 ||
          u_in_trk.g_half[1].u_half.link_rsp_push != '0 ||
          u_in_trk.g_half[1].u_half.link_rdat_push != '0;
      LOST_SNOOP_ANSWER:
      return u_in_trk.g_half[0].u_half.u_snp.rsp_push || u_in_trk.g_half[0].u_half.u_snp.rdat_push ||
          u_in_trk.g_half[1].u_half.u_snp.rsp_push || u_in_trk.g_half[1].u_half.u_snp.rdat_push;
      // a cache answer of an active entry that reaches stage 3 in the flush cycle
      LOST_CACHE_ANSWER_NEXT:
      return (u_in_trk.g_half[0].u_half.u_snp.st2_q.valid &&
              u_in_trk.g_half[0].u_half.u_snp.st2_q.kind == 2 &&
              !u_in_trk.g_half[0].u_half.u_snp.stall && !u_in_trk.g_half[0].u_half.u_snp.hold) ||
          (u_in_trk.g_half[1].u_half.u_snp.st2_q.valid &&
           u_in_trk.g_half[1].u_half.u_snp.st2_q.kind == 2 &&
           !u_in_trk.g_half[1].u_half.u_snp.stall && !u_in_trk.g_half[1].u_half.u_snp.hold);
      // the same for a cache answer that skips stages 1 and 2
      LOST_DIRECT_ANSWER_NEXT:
      return u_in_trk.g_half[0].u_half.u_snp.direct || u_in_trk.g_half[1].u_half.u_snp.direct;
      LOST_COMP_ACK_ROW0: begin
        for (int bank = 0; bank < NumBanks; bank++) begin
          if ((u_in_trk.g_half[0].u_half.u_link.ack_go[bank] &&
               u_in_trk.g_half[0].u_half.u_link.ack_row[bank] == '0) ||
              (u_in_trk.g_half[1].u_half.u_link.ack_go[bank] &&
               u_in_trk.g_half[1].u_half.u_link.ack_row[bank] == '0))
            return 1'b1;
        end
        return 1'b0;
      end
      LOST_SNP_ACK: return u_snp_retry.u_out.ack_push != '0;
      LOST_SNP_ACK_NEXT: return u_snp_retry.ans_accept[0];
      LOST_RETRY: return u_snp_retry.retry_valid != '0;
      LOST_RETRY_NEXT: return u_snp_retry.fire != '0;
      LOST_NEW_SNOOP: return u_snp_retry.bank_alloc != '0;
      LOST_CHECK: return u_snp_retry.held_q != '0;
      LOST_CHECK_NEXT: return u_snp_retry.u_answer.ans_take != '0;
      default: return 1'b0;
    endcase
  endfunction

  // Waits for the event, pulses peer_lost in its cycle, and checks the
  // cleanup: no link message after the pulse cycle and the next, every owed
  // COMP_ACK once at its home, every open home snoop closed once, and every
  // entry, retained line and queue free when cleanup_o falls. Traffic then
  // runs again.
  task automatic lose_peer(lost_cue_e cue, int after);
    int start;
    start = cycle;
    @(posedge clk);
    #2;
    while (!lost_cue(cue)) begin
      if (cycle - start > LostCueLimit) begin
        fail($sformatf("stimulus: %s not seen in %0d cycles", cue.name(), LostCueLimit));
        break;
      end
      @(posedge clk);
      #2;
    end
    peer_lost     = 1'b1;
    reject        = 1'b1;
    lost_mode     = 1;
    err_allowed   = 1;
    retained_auto = 0;
    forget_peer();
    traffic(0, 0, 10);
    lost_grace = 1;
    @(posedge clk);
    #2 peer_lost = 1'b0;
    if (cue == LOST_CACHE_ANSWER_NEXT && !(
        (u_in_trk.g_half[0].u_half.u_snp.st3_q.valid &&
         u_in_trk.g_half[0].u_half.u_snp.st3_q.kind == 2) ||
        (u_in_trk.g_half[1].u_half.u_snp.st3_q.valid &&
         u_in_trk.g_half[1].u_half.u_snp.st3_q.kind == 2)))
      fail("stimulus: no cache answer in stage 3 in the flush cycle");
    if (cue == LOST_DIRECT_ANSWER_NEXT && !(
        (u_in_trk.g_half[0].u_half.u_snp.st3_q.valid &&
         u_in_trk.g_half[0].u_half.u_snp.st3_q.direct) ||
        (u_in_trk.g_half[1].u_half.u_snp.st3_q.valid &&
         u_in_trk.g_half[1].u_half.u_snp.st3_q.direct)))
      fail("stimulus: no direct cache answer in stage 3 in the flush cycle");
    @(posedge clk);
    #2 lost_grace = 0;
    foreach (home_due[j]) if (home_due[j] == -1) home_due[j] = cycle + 1;
    foreach (cache_due[tag]) if (cache_due[tag] == -1) cache_due[tag] = cycle + 1;
    while (it_cleanup || sr_cleanup) begin
      @(posedge clk);
      #2;
    end
    if (u_in_trk.empty != '1 || !keep_empty || !sr_empty || it_pack_rsp_valid != '0 ||
        it_pack_rdat_valid != '0 || sr_pack_snp_valid != '0 || sr_pack_rsp_valid != '0)
      fail("entries, retained lines or link queues left when the cleanup ended");
    traffic(0, 0, 0);
    repeat (400) @(posedge clk);
    if (owed_h.size() != 0)
      fail($sformatf("%0d COMP_ACK still owed after the cleanup", owed_h.size()));
    if (hsnp.size() != 0) fail($sformatf("%0d home snoops open after the cleanup", hsnp.size()));
    if (!units_empty()) fail("entries left after the cleanup");
    #2;
    reject      = 1'b0;
    lost_mode   = 0;
    err_allowed = 0;
    refill_pools();
    reset_counts();
    retained_auto = 1;
    phase = {phase, ", after"};
    traffic(30, 12, 12);
    run(after);
    quiesce();
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  // The SNP_ACK of a data answer is queued a cycle after the answer goes to
  // the home, so its register counts as well.
  function automatic bit units_empty();
    return u_in_trk.empty == '1 && keep_empty && !u_snp_retry.ack_q &&
           sr_empty && !it_cleanup && !sr_cleanup && it_b2d_req_valid == '0 &&
           it_b2d_snp_valid == '0 && it_b2d_rsp_valid == '0 && it_b2d_dat_valid == '0 &&
           it_pack_rsp_valid == '0 && it_pack_rdat_valid == '0 && sr_b2d_rsp_valid == '0 &&
           sr_b2d_dat_valid == '0 && sr_pack_snp_valid == '0 && sr_pack_rsp_valid == '0;
  endfunction

  function automatic bit bench_idle();
    bit idle;
    idle = preq.size() == 0 && owed_h.size() == 0 && hsnp.size() == 0 && pending.size() == 0 &&
           sched_ack.size() == 0 && sched_wb.size() == 0 && sched_comp.size() == 0 &&
           q_die_rsp.size() == 0 && q_die_dat.size() == 0 && q_home_snp.size() == 0;
    for (int stream = 0; stream < NumStreams; stream++) begin
      idle &= q_req[stream].size() == 0 && q_snp[stream].size() == 0 &&
              q_ack[stream].size() == 0 && q_wdat[stream].size() == 0 &&
              q_ans_rsp[stream].size() == 0 && q_ans_dat[stream].size() == 0;
    end
    foreach (psnp[sid]) idle &= psnp[sid].phase == S_FREE;
    return idle;
  endfunction

  task automatic traffic(int unsigned req, int unsigned snp, int unsigned home);
    pct_req  = req;
    pct_snp  = snp;
    pct_home = home;
  endtask

  task automatic quiesce();
    int start;
    traffic(0, 0, 0);
    hold_home = 0;
    hold_acks = 0;
    foreach (home_due[j]) if (home_due[j] == -1) home_due[j] = cycle + $urandom_range(1, 20);
    start = cycle;
    while (!(bench_idle() && units_empty())) begin
      @(posedge clk);
      // answers the peer ignored are retried by the timer, so a pending
      // retained answer is the only thing the bench must close itself
      #2;
      foreach (psnp[sid]) begin
        if (psnp[sid].phase == S_RETAINED && !psnp[sid].ack_sent &&
            psnp[sid].retained_retries == 0) begin
          peer_snoop_ack(sid);
        end
      end
      if (cycle - start > DrainLimit) begin
        $display("FAIL intrk: no quiescence in phase %s (requests %0d, owed %0d, home snoops %0d)",
                 phase, preq.size(), owed_h.size(), hsnp.size());
        $finish;
      end
    end
    repeat (4) @(posedge clk);
    if (stale_counted != answers_taken - home_done) begin
      fail($sformatf(
           "stale answers counted %0d, expected %0d", stale_counted, answers_taken - home_done));
    end
    if (snp_acks != data_accepted) begin
      fail($sformatf("%0d SNP_ACK sent for %0d data answers", snp_acks, data_accepted));
    end
    if (retry_counted != retries_seen) begin
      fail($sformatf("%0d retries counted, %0d seen", retry_counted, retries_seen));
    end
    if (dup_seen != dup_expected || unknown_seen != unknown_expected) begin
      fail($sformatf(
           "errors seen: duplicate %0d of %0d, unknown ID %0d of %0d",
           dup_seen,
           dup_expected,
           unknown_seen,
           unknown_expected
           ));
    end
    if (it_old_count != '0 || sr_old_count != '0) fail("old entries counted while empty");
    $display(
        "phase %s done at cycle %0d: requests %0d, peer snoop answers %0d, home snoops %0d, retries %0d, stale %0d",
        phase, cycle, completed, snp_answers, home_done, retries_seen, stale_counted);
  endtask

  task automatic forget_peer();
    it_req_valid  = '0;
    it_snp_valid  = '0;
    it_rsp_valid  = '0;
    it_wdat_valid = '0;
    sr_rsp_valid  = '0;
    sr_rdat_valid = '0;
    for (int stream = 0; stream < NumStreams; stream++) begin
      q_req[stream].delete();
      q_snp[stream].delete();
      q_ack[stream].delete();
      q_wdat[stream].delete();
      q_ans_rsp[stream].delete();
      q_ans_dat[stream].delete();
    end
    pending.delete();
    sched_ack.delete();
    sched_ack_msg.delete();
    sched_wb.delete();
    sched_wb_msg.delete();
    sched_sack.delete();
    sched_sack_msg.delete();
    ack_h.delete();
    released_h.delete();
  endtask

  task automatic reset_counts();
    answers_taken = 0;
    home_done     = 0;
    stale_counted = 0;
    snp_acks      = 0;
    data_accepted = 0;
    retry_counted = 0;
    retries_seen  = 0;
  endtask

  task automatic refill_pools();
    preq.delete();
    addr_req.delete();
    home_req.delete();
    home_due.delete();
    home_wb.delete();
    psnp.delete();
    sid_gen.delete();
    addr_sid.delete();
    cache_due.delete();
    cache_sid.delete();
    rsnp.delete();
    id_pool.delete();
    sid_pool.delete();
    for (int id = 0; id < OutTrkEntries; id++) id_pool.push_back(id);
    for (int sid = 0; sid < SnpIds; sid++) sid_pool.push_back(sid);
  endtask

  task automatic run(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      if ((cycle % 500) == 0) epoch = epoch + 1'b1;
    end
  endtask

  initial begin
    int sid;
    int hs;
    int id;
    line_addr_t old_addr;
    logic old_gen;
    int old_stream;

    phase = "reset";
    // reset is released high first, so its fall resets every flop at once
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    drive();
    it_pack_rsp_ready = '0;
    it_pack_rdat_ready = '0;
    sr_pack_snp_ready = '0;
    sr_pack_rsp_ready = '0;
    it_b2d_req_ready = '0;
    it_b2d_snp_ready = '0;
    it_b2d_rsp_ready = '0;
    it_b2d_dat_ready = '0;
    sr_b2d_rsp_ready = '0;
    sr_b2d_dat_ready = '0;
    it_req = '0;
    it_snp = '0;
    it_rsp = '0;
    it_wdat = '0;
    sr_rsp = '0;
    sr_rdat = '0;
    it_die_rsp = '0;
    it_die_dat = '0;
    sr_snp = '0;
    peer_lost = 1'b0;
    reject = 1'b0;
    epoch = '0;
    pct_ready = 80;
    pct_drop = 20;
    snp_ready_all = 1;
    retained_auto = 1;
    traffic(0, 0, 0);
    refill_pools();
    reset_counts();
    repeat (5) @(posedge clk);
    #3 rst_n = 1'b1;

    // -------------------------------------------------------------------------
    phase = "random";
    traffic(30, 12, 12);
    run(6000);
    quiesce();

    // -------------------------------------------------------------------------
    phase = "duplicate";
    hold_home = 1;
    id = id_pool[0];
    issue_request(0);
    while (!preq[id].j >= 0 && preq[id].j < 0) @(posedge clk);
    #2;
    begin
      txn_msg_t msg;
      msg = link_msg(preq[id].mtype, id, 0, preq[id].addr);
      msg.body.epoch = epoch + 1'b1;
      q_req[^preq[id].addr].push_back(msg);
      dup_expected++;
    end
    repeat (40) @(posedge clk);
    if (dup_seen != dup_expected) fail("duplicate request not flagged");
    if (dup_info.ctx[9:0] != 10'(id)) fail("duplicate context holds the wrong ID");
    if (dup_info.ctx[19:16] != epoch + 1'b1 || dup_info.mtype != preq[id].mtype ||
        dup_info.stream != ^preq[id].addr) begin
      fail($sformatf("duplicate logged with epoch %0d, type %0d, stream %0d",
                     dup_info.ctx[19:16], dup_info.mtype, dup_info.stream));
    end
    quiesce();

    // -------------------------------------------------------------------------
    // Die answers whose tags name no entry, for lines of the stream that the
    // tag does not select, are logged with the stream of their line.
    phase = "unknown answers";
    foreach (unknown_ops[index]) begin
      fab_op_e    op;
      fab_tag_t   tag;
      line_addr_t addr;
      op   = unknown_ops[index];
      tag  = (op == FOP_SNP_RSP) ? 12'h000 : 12'h005;
      addr = fresh_addr(1);
      #2 q_die_rsp.push_back(die_msg(op, tag, 0, ST_I, addr));
      unknown_expected++;
      repeat (30) @(posedge clk);
      if (unknown_seen != unknown_expected) begin
        fail($sformatf("die %s with tag %h not flagged", op.name(), tag));
      end else if (unknown_info.stream != 1'b1 || unknown_info.mtype != 5'(op) ||
                   unknown_info.ctx != {1'b1, 19'd0, tag}) begin
        fail($sformatf("die %s logged with stream %0d, type %0d, context %h", op.name(),
                       unknown_info.stream, unknown_info.mtype, unknown_info.ctx));
      end
    end
    quiesce();

    // -------------------------------------------------------------------------
    // A home answers a writeback with WB_GRANT and COMP on lanes 0 and 1 of one
    // cycle, and another with COMP and then WB_GRANT.
    phase = "two answers";
    hold_home = 1;
    for (int round = 0; round < 8; round++) begin
      id = id_pool[0];
      #2 issue_request(80, round % 2);
      while (preq[id].j < 0) @(posedge clk);
      #2;
      begin
        int       j;
        fab_tag_t h;
        preq_t    entry;
        j              = preq[id].j;
        entry          = preq[id];
        h              = new_home_tag();
        entry.answered = 1;
        entry.exp_type = MSG_COMP;
        preq[id]       = entry;
        home_close(j);
        if (round < 4) begin
          pair_line[h] = entry;
          q_die_rsp.push_back(die_msg(FOP_WB_GRANT, j, h, ST_I, entry.addr));
          q_die_rsp.push_back(die_msg(FOP_COMP, j, 0, ST_I, entry.addr));
        end else begin
          q_die_rsp.push_back(die_msg(FOP_COMP, j, 0, ST_I, entry.addr));
          q_die_rsp.push_back(die_msg(FOP_WB_GRANT, j, h, ST_I, entry.addr));
          unknown_expected++;
        end
      end
      repeat (40) @(posedge clk);
    end
    hold_home = 0;
    repeat (100) @(posedge clk);
    if (pair_seen != 4 || pair_line.size() != 0) begin
      fail($sformatf("%0d lines of 4 paired grants reached the homes", pair_seen));
    end
    if (pair_met != 8) fail($sformatf("%0d of 8 answer pairs met in one cycle", pair_met));
    quiesce();

    // -------------------------------------------------------------------------
    // Both streams' peers send at the intake rate with every ready high, and
    // the lanes that each half takes are counted.
    phase = "full rate";
    pct_ready = 100;
    rate_mode = 1;
    // short answer times, so that the entries of the reduced build keep
    // the lanes busy too
    answer_delay = 6;
    for (int step = 0; step < 3000; step++) begin
      #2;
      repeat (4) begin
        if (id_pool.size() > 0) issue_request(-1, step % 2);
      end
      repeat (2) begin
        if (sid_pool.size() > 0) begin
          int stream_sid;
          stream_sid = sid_pool.pop_front();
          issue_peer_snoop(stream_sid, sid_stream(stream_sid));
        end
      end
      @(posedge clk);
    end
    rate_mode = 0;
    pct_ready = 80;
    answer_delay = 60;
    $display(
        "full rate: %0d cycles, answers per cycle %0.2f and %0.2f, all three lanes in %0d and %0d cycles, in both halves at once %0d",
        rate_cycles, real'(rate_lanes[0]) / rate_cycles, real'(rate_lanes[1]) / rate_cycles,
        rate_full[0], rate_full[1], rate_both);
    if (rate_full[0] == 0 || rate_full[1] == 0) begin
      fail("a half never took two responses and a line in one cycle");
    end
`ifndef THC_REDUCED
    // the reduced build's 12 entries a half seldom keep both halves busy
    if (rate_both == 0) fail("the halves never took three answers each in one cycle");
`endif
    quiesce();

    // -------------------------------------------------------------------------
    // Request answers fill both pack paths of each stream while the snoop
    // answers wait for lanes, and then the reverse, one path at a time.
    phase = "answer order, requests busy";
    order_run(1, 2'b11);
    phase = "answer order, snoops busy on the response path";
    order_run(0, 2'b01);
    phase = "answer order, snoops busy on the data path";
    order_run(0, 2'b10);

    // -------------------------------------------------------------------------
    phase = "dr2";
    force_data = 1;
    retained_auto = 0;
    for (int round = 0; round < 8; round++) begin
      sid = pop_sid(round % 2);
      hold_for_retry = 1;
      #2 issue_peer_snoop(sid, round % 2);
      hold_for_retry = 0;
      while (psnp[sid].phase != S_RETAINED) @(posedge clk);
      // a stale acknowledgement leaves the line retained
      #2 peer_snoop_ack(sid, 1);
      unknown_expected++;
      repeat (20) @(posedge clk);
      #2 peer_snoop_retry(sid);
      while (psnp[sid].retained_retries != 0) @(posedge clk);
      // the ID is reused while its SNP_ACK is held up
      old_addr   = psnp[sid].addr;
      old_gen    = psnp[sid].gen;
      old_stream = psnp[sid].stream;
      #2 issue_peer_snoop(sid, old_stream, 1);
      repeat (60) @(posedge clk);
      if (psnp[sid].snooped) fail("reused snoop ID went to the caches before its SNP_ACK");
      begin
        txn_msg_t msg;
        msg          = link_msg(MSG_SNP_ACK, sid, 0, old_addr);
        msg.body.gen = old_gen;
        #2 q_ack[old_stream].push_back(msg);
      end
      while (psnp[sid].phase != S_RETAINED) @(posedge clk);
      #2 peer_snoop_ack(sid);
      dr2_cases++;
      repeat (20) @(posedge clk);
    end
    force_data = 0;
    retained_auto = 1;
    quiesce();

    // -------------------------------------------------------------------------
    // Every retained line is held by an unacknowledged data answer. A new
    // snoop must wait for a line before it reaches the caches.
    phase = "lines held";
    force_data = 1;
    retained_auto = 0;
    begin
      int held  [$];
      int extra;
      for (int count = 0; count < RetainLines; count++) begin
        held.push_back(pop_sid(count % 2));
        #2 issue_peer_snoop(held[count], count % 2);
        @(posedge clk);
      end
      foreach (held[index]) begin
        while (psnp[held[index]].phase != S_RETAINED) @(posedge clk);
      end
      if (keep_avail != '0) fail("a retained line is free with every line held");
      extra = pop_sid(0);
      #2 issue_peer_snoop(extra, 0);
      repeat (200) @(posedge clk);
      if (psnp[extra].snooped) fail("snoop reached the caches with no retained line free");
      #2 peer_snoop_ack(held[0]);
      repeat (100) @(posedge clk);
      if (!psnp[extra].snooped) fail("snoop still waits after a retained line was freed");
      lines_held_cases++;
    end
    force_data = 0;
    retained_auto = 1;
    quiesce();

    // -------------------------------------------------------------------------
    // Every retained line of stream 0 holds a data answer that the peer
    // dropped as stale, so its SNP_ACK waits for the retry to be answered
    // from the line. Two new snoops arrive ahead of those retries, then the
    // reuse of one held ID before its SNP_ACK, and a retry of each waiting
    // snoop. The retries must be answered while the new snoops wait, and
    // the new snoops must reach the caches in arrival order once the
    // SNP_ACKs free the lines, each answered with its latest epoch.
    phase = "retries behind a waiting snoop";
    force_data = 1;
    retained_auto = 0;
    begin
      int   held       [$];
      int   fresh      [$];
      int   expected   [$];
      int   reused;
      logic reused_gen;
      for (int count = 0; count < RetainLines / NumStreams; count++) begin
        held.push_back(pop_sid(0));
        #2 issue_peer_snoop(held[count], 0);
        @(posedge clk);
      end
      foreach (held[index]) begin
        while (psnp[held[index]].phase != S_RETAINED) @(posedge clk);
      end
      if (keep_avail[0]) fail("a retained line of stream 0 is free with every line held");
      caches_order.delete();
      for (int count = 0; count < 2; count++) begin
        fresh.push_back(pop_sid(0));
        #2 issue_peer_snoop(fresh[count], 0);
        @(posedge clk);
      end
      #2;
      foreach (held[index]) peer_snoop_retry(held[index]);
      // the reused ID waits behind its retained line and the new snoops
      reused     = held[0];
      old_addr   = psnp[reused].addr;
      reused_gen = psnp[reused].gen;
      repeat (2) @(posedge clk);
      #2;
      foreach (held[index]) begin
        while (psnp[held[index]].retained_retries != 0) @(posedge clk);
      end
      if (caches_order.size() != 0) fail("a snoop reached the caches with every line held");
      #2 issue_peer_snoop(reused, 0, 1);
      @(posedge clk);
      #2;
      foreach (fresh[index]) peer_snoop_retry(fresh[index]);
      peer_snoop_retry(reused);
      repeat (100) @(posedge clk);
      if (caches_order.size() != 0) fail("a waiting snoop reached the caches before a SNP_ACK");
      #2;
      begin
        txn_msg_t msg;
        msg          = link_msg(MSG_SNP_ACK, reused, 0, old_addr);
        msg.body.gen = reused_gen;
        q_ack[0].push_back(msg);
      end
      for (int index = 1; index < held.size(); index++) peer_snoop_ack(held[index]);
      expected = {fresh, reused};
      while (caches_order.size() < expected.size()) @(posedge clk);
      if (caches_order != expected) begin
        fail($sformatf("waiting snoops reached the caches as %p, sent as %p", caches_order, expected
             ));
      end
      foreach (expected[index]) begin
        while (psnp[expected[index]].phase != S_RETAINED) @(posedge clk);
      end
      foreach (held[index]) begin
        if (index > 0 && psnp[held[index]].phase != S_FREE) begin
          fail($sformatf("retained line of snoop ID %0d not freed by its SNP_ACK", held[index]));
        end
      end
      queued_cases++;
    end
    force_data = 0;
    retained_auto = 1;
    quiesce();

    // -------------------------------------------------------------------------
    phase = "race";
    race_mode = 1;
    race_sid = -1;
    race_hit = 0;
    #2 issue_home_snoop();
    hs = hs_next;
    while (hsnp[hs].sid < 0) @(posedge clk);
    race_sid = hsnp[hs].sid;
    #2 schedule_answer(race_sid, 1000000);
    while (hsnp.exists(
        hs
    )) begin
      @(posedge clk);
      if (cycle > Watchdog - 10) break;
    end
    repeat (3 * SnpTimeout) @(posedge clk);
    if (!race_hit) fail("the answer did not meet the expiry cycle");
    race_mode = 0;
    race_sid  = -1;
    quiesce();

    // -------------------------------------------------------------------------
    phase = "snoop rate";
    begin
      int burst;
      int taken;
      int start;
      // half the IDs of each stream, the streams alternating on the die lanes
      burst = SnpStreamIds / 2;
      #2;
      for (int index = 0; index < 2 * burst; index++) issue_home_snoop(-1, index % 2);
      taken = 0;
      start = cycle;
      while (taken < 2 * burst && cycle - start < 4 * burst) begin
        @(posedge clk);
        taken += $countones(u_snp_retry.bank_alloc);
      end
      $display("snoop rate: %0d snoops of both streams took IDs in %0d cycles", taken,
               cycle - start);
      if (taken != 2 * burst || cycle - start > burst + 6) begin
        fail($sformatf(
             "%0d snoops took %0d IDs in %0d cycles, one a stream a cycle expected",
             2 * burst,
             taken,
             cycle - start
             ));
      end
    end
    quiesce();

    // -------------------------------------------------------------------------
    phase = "collision";
    hit_mode = 1;
    begin
      int   sid;
      logic gen;
      sid = pop_sid(0);
      gen = 1'b0;
      for (int offset = -8; offset <= 10; offset++) begin
        for (int data = 0; data < 2; data++) begin
          hit_round(sid, gen, offset, data[0]);
          gen = !gen;
        end
      end
      sid_pool.push_back(sid);
      sid_gen.delete(sid);
    end
    hit_mode = 0;
    if (hit_resent == 0) fail("no retry met the clean answer of its snoop");
    $display("collision: %0d of %0d clean rounds answered again without a second snoop",
             hit_resent, hit_cases / 2);
    quiesce();

    // -------------------------------------------------------------------------
    phase = "retry loop";
    loop_mode = 1;
    retained_auto = 0;
    loop_late_original();
    loop_retained_retry();
    loop_retry_limit();
    loop_mode = 0;
    retained_auto = 1;
    quiesce();
    if (loop_cases != 3) fail("retry loop cases did not all run");
    if (lines_held_cases != 1) fail("held retained line case did not run");
    if (queued_cases != 1) fail("waiting snoop case did not run");

    phase = "backpressure";
    pct_ready = 35;
    snp_ready_all = 0;
    pct_snp_ready = 5;
    traffic(40, 15, 15);
    run(5000);
    quiesce();
    if (late_seen == 0) fail("no retry waited for a full snoop queue");
    pct_ready = 80;
    snp_ready_all = 1;

    // -------------------------------------------------------------------------
    phase = "short time-out";
    // Below the wheel's reach the sweep retries most snoops, and across each
    // change of the time-out the old and new values meet. Few home snoops,
    // so that their retries stay within one a stream a cycle.
    traffic(20, 10, 1);
    run(1000);
    timeout_before  = snp_timeout;
    snp_timeout     = SnpIds / 8;
    timeout_changed = cycle;
    run(3000);
    timeout_before  = snp_timeout;
    snp_timeout     = SnpTimeout;
    timeout_changed = cycle;
    quiesce();
    if (sweep_retries == 0) fail("no retry was left to the sweep");

    // -------------------------------------------------------------------------
    phase = "full";
    hold_home = 1;
    for (int count = 0; count < InReqEntries + 16; count++) begin
      #2 issue_request(0, count % 2);
      @(posedge clk);
    end
    repeat (300) @(posedge clk);
    if (home_req.size() != InReqEntries) begin
      fail($sformatf(
           "%0d requests at the homes with %0d request entries", home_req.size(), InReqEntries));
    end
    // beyond each half, only its input queue and lookup register may hold
    // requests
    if (16 - (q_req[0].size() + q_req[1].size()) >
        NumStreams * (u_in_trk.g_half[0].u_half.u_link.LinkInDepth + RxLanes)) begin
      fail("requests beyond the full section taken");
    end
    quiesce();

    // -------------------------------------------------------------------------
    phase = "peer lost";
    traffic(30, 12, 12);
    hold_acks = 1;
    run(1500);
    hold_acks = 0;
    run(300);
    lose_peer(LOST_ANY, 3000);

    // the loss in the cycle of each event that meets the flush or the walks
    for (int cue = LOST_LINK_ANSWER; cue <= LOST_CHECK_NEXT; cue++) begin
      lost_cue_e lost_cue;
      lost_cue = lost_cue_e'(cue);
      phase    = $sformatf("peer lost at %s", lost_cue.name());
      traffic(30, 12, 12);
      run(400);
      lose_peer(lost_cue, 1000);
    end

    // -------------------------------------------------------------------------
    phase = "reset";
    traffic(30, 12, 12);
    run(1500);
    #2 rst_n = 1'b0;
    forget_peer();
    refill_pools();
    reset_counts();
    owed_h.delete();
    owed_addr.delete();
    hsnp.delete();
    addr_hs.delete();
    q_die_rsp.delete();
    q_die_dat.delete();
    q_home_snp.delete();
    sched_comp.delete();
    sched_comp_tag.delete();
    traffic(0, 0, 0);
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    phase = "after reset";
    first_cycle_access();
    traffic(30, 12, 12);
    run(3000);
    quiesce();

    if (timeout_checks == 0) fail("no retry timing was checked");
    if (dr2_cases == 0) fail("no snoop ID was reused before its SNP_ACK");
    if (both_alloc == 0) fail("the two streams never took snoop IDs in the same cycle");
    if (exact_checks == 0) fail("no retry was timed against the exact expiry");
    if (first_cycle_checks == 0) fail("no access in the first cycle out of reset");
    $display("snoop IDs taken by both streams in one cycle: %0d cycles", both_alloc);
    $display("retries at the exact expiry %0d, otherwise %0d, of which %0d by the sweep",
             exact_checks, late_checks, sweep_retries);
    $display("latest retry past the time-out: %0d cycles with another of the stream, %0d below the wheel's reach",
             clash_over, sweep_over);
    $display("requests %0d, peer snoop answers %0d, reused IDs %0d, timer checks %0d, %s",
             completed, snp_answers, dr2_cases, timeout_checks,
             $sformatf("late retries %0d, retry loop cases %0d", late_seen, loop_cases));
    if (errors == 0) $display("PASS intrk");
    else $display("FAIL intrk: %0d errors", errors);
    $finish;
  end

endmodule
