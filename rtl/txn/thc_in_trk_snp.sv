// =============================================================================
// thc_in_trk_snp.sv : snoop table pipeline and entries of a half
// =============================================================================

`include "thc_assert.svh"

// One table operation enters a cycle: a cache answer, else a SNP_ACK, else
// a snoop from the link or the head of the wait queue when no snoop is in
// flight. A new snoop that cannot go to the caches at once, or finds older
// snoops waiting, moves to the wait queue, so the snoops behind it in the
// link queue are never held up by it. Stage 1 drives the table RAM read,
// stage 2 takes the read data and merges the write of the last cycle, stage 3
// decides and writes. A cache answer needs no table word, so it enters stage 3
// at once when stages 1 and 2 are empty. An operation in stage 2 whose ID is
// in stage 3 stalls stages 1 and 2 for a cycle and reads the RAM again. When
// the other half holds a retained-line port that stage 3 needs, every stage
// waits a cycle.
module thc_in_trk_snp
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
#(
    parameter int unsigned Stream = 0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  epoch_t                          epoch_i,
    input  logic                            cleanup_start_i,
    input  logic                            cleanup_i,
    // link snoops of the stream, taken from lane 0 when decided
    input  logic       [       RxLanes-1:0] link_snp_valid_i,
    input  txn_msg_t   [       RxLanes-1:0] link_snp_i,
    output logic       [       RxLanes-1:0] link_snp_ready_o,
    // cache answers and SNP_ACK, into their input queues
    input  logic       [      AnsLanes-1:0] die_valid_i,
    input  fab_dat_t   [      AnsLanes-1:0] die_i,
    output logic       [   SnpRespCntW-1:0] die_count_o,
    input  logic                            ack_valid_i,
    input  txn_msg_t                        ack_i,
    output logic       [     SnpInCntW-1:0] ack_count_o,
    // room for a die snoop
    input  logic                            die_snp_room_i,
    // retained lines of the half's bank
    input  logic                            keep_avail_i,
    input  logic       [         KeepW-1:0] keep_line_i,
    output logic                            keep_take_o,
    output logic       [               2:0] keep_need_o,
    input  logic                            keep_hold_i,
    output logic                            keep_write_o,
    output logic       [         KeepW-1:0] keep_write_line_o,
    output keep_line_t                      keep_write_data_o,
    output logic                            keep_read_o,
    output logic       [         KeepW-1:0] keep_read_line_o,
    input  keep_line_t                      keep_read_data_i,
    output logic                            keep_release_o,
    output logic       [         KeepW-1:0] keep_release_line_o,
    // die snoop, one cycle after the decision
    output logic                            die_snp_push_o,
    output fab_msg_t                        die_snp_o,
    // answers to the peer
    output logic       [       TxLanes-1:0] rsp_valid_o,
    output txn_msg_t   [       TxLanes-1:0] rsp_o,
    input  logic       [               1:0] rsp_pop_i,
    output logic       [       TxLanes-1:0] rdat_valid_o,
    output txn_dat_t   [       TxLanes-1:0] rdat_o,
    input  logic       [               1:0] rdat_pop_i,
    // status
    output logic       [HalfSnpEntries-1:0] old_o,
    output logic                            empty_o,
    output logic                            err_unknown_o,
    output err_info_t                       err_unknown_info_o
);

  localparam int unsigned AnsDepth = 4;
  localparam int unsigned AnsCntW = $clog2(AnsDepth + 1);
  localparam int unsigned WaitCntW = $clog2(HalfSnpIds + 1);

  typedef enum logic [1:0] {
    OP_SNOOP  = 2'd0,
    OP_ACK    = 2'd1,
    OP_RESP   = 2'd2,
    OP_QUEUED = 2'd3   // head of the wait queue
  } op_kind_e;

  // table word, in RAM. A waiting snoop keeps its kind, line address and
  // latest epoch in the word: a word in SID_WAITING for its own generation,
  // a retained word with queued set for the other generation.
  typedef struct packed {
    sid_state_e             state;
    logic                   gen;
    logic [HalfSnpEntW-1:0] entry;
    logic [KeepW-1:0]       line;
    logic                   queued;
    epoch_t                 epoch;
    logic                   inv;
    line_addr_t             addr;
  } word_t;

  // clean: the word was freed by a clean answer with final state fstate, a
  // mark that reaches the next operations through the bypass only. direct:
  // a cache answer that entered stage 3 straight from its queue.
  typedef struct packed {
    logic                   valid;
    logic                   direct;
    op_kind_e               kind;
    logic                   known;
    logic [SnpIdW-1:0]      sid;
    logic                   gen;
    logic [HalfSnpEntW-1:0] entry;
    word_t                  word;
    logic                   clean;
    moesi_e                 fstate;
    txn_msg_t               msg;     // snoop or SNP_ACK
    fab_dat_t               answer;  // cache answer
  } op_t;

  typedef struct packed {
    logic                  valid;
    logic [HalfSnpIdW-1:0] index;
    word_t                 word;
    logic                  clean;
    logic                  direct;
    moesi_e                fstate;
  } write_t;

  typedef enum logic [3:0] {
    V_NONE     = 4'd0,
    V_ALLOC    = 4'd1,
    V_SUPPRESS = 4'd2,
    V_ANSWER   = 4'd3,
    V_WAIT     = 4'd4,
    V_DROP     = 4'd5,
    V_RELEASE  = 4'd6,
    V_REPLY    = 4'd7,  // cache answer: retain or free
    V_RESEND   = 4'd8,  // retry met its clean answer in the bypass
    V_QUEUE    = 4'd9,  // new snoop into the wait queue
    V_RECORD   = 4'd10  // retry of a waiting snoop, epoch into the word
  } verdict_e;

  // tables
  logic      [    HalfSnpIds-1:0]                     used_q;
  sne_t      [HalfSnpEntries-1:0]                     sne_q;
  logic      [HalfSnpEntries-1:0]                     sne_gen_q;
  epoch_t    [HalfSnpEntries-1:0]                     sne_peer_epoch_q;
  word_t                                              rdata;
  logic                                               re;
  logic      [    HalfSnpIdW-1:0]                     raddr;
  write_t                                             write;
  write_t                                             last_write_q;
  write_t    [               1:0]                     early_write_q;
  logic                                               hold;
  verdict_e                                           decide;

  // pipeline
  op_t                                                st1_q;
  op_t                                                st2_q;
  op_t                                                st3_q;
  op_t                                                st1_d;
  op_t                                                st2_d;
  op_t                                                st3_d;
  op_t                                                pick;
  op_t                                                merged;
  logic                                               stall;
  logic                                               direct;
  verdict_e                                           verdict;
  epoch_t                                             answer_epoch;
  logic                                               snoop_pop;
  logic                                               in_flight;
  logic                                               head_valid;
  txn_msg_t                                           head_msg;

  // wait queue
  logic                                               wait_push;
  logic      [               1:0]                     wait_pop;
  logic      [               1:0]                     wait_head_valid;
  logic      [               1:0][    HalfSnpIdW-1:0] wait_head;
  logic      [      WaitCntW-1:0]                     wait_count;
  logic                                               wake_valid;
  logic      [    HalfSnpIdW-1:0]                     wake_index;
  logic                                               wake_ready;
  logic                                               wake_turn_q;
  logic                                               wake_in_flight;
  logic                                               wake_blocked_q;
  logic                                               alloc_ready;
  logic                                               alloc_gen;
  epoch_t                                             alloc_epoch;
  txn_msg_t                                           alloc_msg;

  // input queues
  logic                                               resp_head_valid;
  fab_dat_t                                           resp_head;
  logic                                               resp_pop;
  logic                                               ack_head_valid;
  txn_msg_t                                           ack_head;
  logic                                               ack_pop;

  // entries and lines
  logic      [      NumBanks-1:0]                     entry_avail;
  logic      [      NumBanks-1:0][   HalfSnpEntW-2:0] entry_row;
  logic      [      NumBanks-1:0]                     entry_take;
  logic      [      NumBanks-1:0][HalfSnpEntRows-1:0] entry_free;
  logic      [      NumBanks-1:0]                     entry_empty;
  logic                                               entry_bank;
  logic      [   HalfSnpEntW-1:0]                     new_entry;

  // outputs of the decision
  logic                                               snp_q;
  txn_msg_t                                           snp_msg_q;
  logic      [   HalfSnpEntW-1:0]                     snp_entry_q;
  logic                                               ans_q;
  logic                                               ans_keep_q;
  txn_dat_t                                           ans_msg_q;
  logic                                               rsp_push;
  logic                                               rdat_push;
  txn_dat_t                                           ans_out;
  logic      [       AnsCntW-1:0]                     rsp_count;
  logic      [       AnsCntW-1:0]                     rdat_count;
  logic                                               ans_room;
  logic                                               unknown;
  err_info_t                                          unknown_info;

  // ===========================================================================
  // Input queues
  // ===========================================================================

  thc_in_trk_queue #(
      .Depth   (SnpRespDepth),
      .Width   ($bits(fab_dat_t)),
      .InLanes (AnsLanes),
      .OutLanes(1)
  ) u_resp_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (die_valid_i),
      .push_data_i (die_i),
      .head_valid_o(resp_head_valid),
      .head_o      (resp_head),
      .pop_i       (resp_pop),
      .count_o     (die_count_o)
  );

  thc_in_trk_queue #(
      .Depth   (SnpInDepth),
      .Width   ($bits(txn_msg_t)),
      .InLanes (1),
      .OutLanes(1)
  ) u_ack_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cleanup_start_i),
      .push_i      (ack_valid_i),
      .push_data_i (ack_i),
      .head_valid_o(ack_head_valid),
      .head_o      (ack_head),
      .pop_i       (ack_pop),
      .count_o     (ack_count_o)
  );

  // ===========================================================================
  // Stage 1: pick
  // ===========================================================================

  // Answers first, then acknowledgements, then snoops, so the die's answer
  // enters ahead of a retry of its snoop that waits in the same cycle. A
  // snoop in stage 1 or 2 is still the head of its queue, so no snoop of
  // that queue is picked then, but the other queue's head may be. A snoop
  // taken in stage 3 this cycle makes room for the next one at once.
  //
  // A SNP_ACK passes a cache answer that waits for answer queue room. That
  // room waits for the peer's response credits, and the peer may return them
  // only once this SNP_ACK leaves the head of its response queue.
  assign in_flight = (st1_q.valid && st1_q.kind == OP_SNOOP) ||
                     (st2_q.valid && st2_q.kind == OP_SNOOP);
  assign wake_in_flight = (st1_q.valid && st1_q.kind == OP_QUEUED) ||
                          (st2_q.valid && st2_q.kind == OP_QUEUED);

  // The head of the wait queue is tried only while an entry, a line and die
  // snoop room are free, and after it found its ID retained only once a
  // SNP_ACK has freed a line. It takes turns with the link snoops.
  assign wake_valid = wait_pop != '0 ? wait_head_valid[1] : wait_head_valid[0];
  assign wake_index = wait_pop != '0 ? wait_head[1] : wait_head[0];
  assign wake_ready = wake_valid && !wake_in_flight && !wake_blocked_q && entry_avail != '0 &&
                      keep_avail_i && die_snp_room_i;

  // A snoop ID or entry of the other half, or beyond the table, is unknown.
  function automatic logic sid_known(msg_id_t id);
    return id[IdW-1:SnpIdW] == '0 && id[SnpIdW-1] == 1'(Stream);
  endfunction

  always_comb begin
    logic [HalfSnpEntW-1:0] entry;
    head_valid = snoop_pop ? link_snp_valid_i[1] : link_snp_valid_i[0];
    head_msg   = snoop_pop ? link_snp_i[1] : link_snp_i[0];
    pick       = '0;
    resp_pop   = 1'b0;
    ack_pop    = 1'b0;
    entry      = resp_head.hdr.tag[HalfSnpEntW-1:0];
    if (resp_head_valid && (ans_room || !ack_head_valid)) begin
      pick.valid  = ans_room;
      pick.kind   = OP_RESP;
      pick.known  = resp_head.hdr.tag[FabTagW-1:HalfSnpEntW] == (FabTagW - HalfSnpEntW)'(Stream);
      pick.entry  = entry;
      pick.sid    = sne_q[entry].sid;
      pick.gen    = sne_gen_q[entry];
      pick.answer = resp_head;
      resp_pop    = pick.valid;
    end else if (ack_head_valid) begin
      pick.valid = 1'b1;
      pick.kind  = OP_ACK;
      pick.known = sid_known(ack_head.body.id_a);
      pick.sid   = ack_head.body.id_a[SnpIdW-1:0];
      pick.gen   = ack_head.body.gen;
      pick.msg   = ack_head;
      ack_pop    = 1'b1;
    end else if (wake_ready && ans_room && (wake_turn_q || !head_valid || in_flight)) begin
      pick.valid = 1'b1;
      pick.kind  = OP_QUEUED;
      pick.known = 1'b1;
      pick.sid   = SnpIdW'({1'(Stream), wake_index});
    end else if (head_valid && !in_flight && ans_room) begin
      pick.valid = 1'b1;
      pick.kind  = OP_SNOOP;
      pick.known = sid_known(head_msg.body.id_a);
      pick.sid   = head_msg.body.id_a[SnpIdW-1:0];
      pick.gen   = head_msg.body.gen;
      pick.msg   = head_msg;
    end
    if (cleanup_i) begin
      // only cache answers are left to drain
      pick.valid = resp_pop;
      ack_pop    = 1'b0;
    end
    if (stall || hold) begin
      pick.valid = 1'b0;
      resp_pop   = 1'b0;
      ack_pop    = 1'b0;
    end
  end

  // cache answer straight to stage 3
  assign direct = pick.valid && pick.kind == OP_RESP && !st1_q.valid && !st2_q.valid;

  // ===========================================================================
  // Table RAM
  // ===========================================================================

  // A stalled or held stage 2 reads its word again. A read in the cycle of a
  // write to the same word returns the old word, which stage 2 replaces by
  // the write.
  assign re    = (stall || hold) ? st2_q.valid : st1_q.valid;
  assign raddr = (stall || hold) ? st2_q.sid[HalfSnpIdW-1:0] : st1_q.sid[HalfSnpIdW-1:0];

  thc_ram_1r1w #(
      .Depth(HalfSnpIds),
      .Width($bits(word_t))
  ) u_table (
      .clk_i  (clk_i),
      .we_i   (write.valid),
      .waddr_i(write.index),
      .wdata_i(write.word),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // ===========================================================================
  // Stage 2: merge and stall
  // ===========================================================================

  // A word counts only while its ID is marked used, so the peer-lost cleanup
  // can empty the table in one cycle. The clean mark comes from the bypass
  // only. The writes of two and three cycles ago are in the RAM already, but
  // they are kept so that the clean mark of a direct answer reaches the
  // operations picked in the two cycles after it, as that of an answer
  // through stages 1 and 2 does from the write of the last cycle.
  always_comb begin
    merged        = st2_q;
    merged.word   = rdata;
    merged.clean  = 1'b0;
    merged.fstate = ST_I;
    if (!used_q[st2_q.sid[HalfSnpIdW-1:0]]) begin
      merged.word       = '0;
      merged.word.state = SID_FREE;
    end
    for (int age = 1; age >= 0; age--) begin
      if (early_write_q[age].valid && early_write_q[age].index == st2_q.sid[HalfSnpIdW-1:0]) begin
        merged.word   = early_write_q[age].word;
        merged.clean  = early_write_q[age].clean && early_write_q[age].direct;
        merged.fstate = early_write_q[age].fstate;
      end
    end
    if (last_write_q.valid && last_write_q.index == st2_q.sid[HalfSnpIdW-1:0]) begin
      merged.word   = last_write_q.word;
      merged.clean  = last_write_q.clean;
      merged.fstate = last_write_q.fstate;
    end
  end

  assign stall = st2_q.valid && st3_q.valid &&
                 st3_q.sid[HalfSnpIdW-1:0] == st2_q.sid[HalfSnpIdW-1:0];

  // ===========================================================================
  // Stage 3: decide and write
  // ===========================================================================

  assign entry_bank = !entry_avail[0];
  assign new_entry = {entry_row[entry_bank], entry_bank};
  assign alloc_ready = entry_avail[entry_bank] && keep_avail_i && die_snp_room_i;

  // a queued snoop goes to the caches as the word holds it
  always_comb begin
    alloc_gen   = st3_q.gen;
    alloc_epoch = st3_q.msg.body.epoch;
    alloc_msg   = st3_q.msg;
    if (st3_q.kind == OP_QUEUED) begin
      alloc_gen           = st3_q.word.gen;
      alloc_epoch         = st3_q.word.epoch;
      alloc_msg.mtype     = st3_q.word.inv ? MSG_SNP_INV : MSG_SNP_SHARED;
      alloc_msg.body.addr = st3_q.word.addr;
    end
  end

  always_comb begin
    decide       = V_NONE;
    answer_epoch = '0;
    // during the cleanup only cache answers are decided
    if (st3_q.valid && (!cleanup_i || st3_q.kind == OP_RESP)) begin
      unique case (st3_q.kind)
        OP_SNOOP: begin
          if (!st3_q.known) begin
            decide = V_DROP;
          end else begin
            unique case (st3_q.word.state)
              SID_FREE: begin
                // A retry that met the clean answer of its snoop, which went
                // to the peer with the older epoch, sends it again.
                if (st3_q.clean && st3_q.word.gen == st3_q.gen) begin
                  decide       = V_RESEND;
                  answer_epoch = st3_q.msg.body.epoch;
                end else if (wait_count == '0 && alloc_ready && !snp_q) begin
                  decide = V_ALLOC;
                end else if (wait_count == '0 && alloc_ready) begin
                  // the last waiting snoop went to the caches a cycle ago,
                  // and the die gets one snoop every two cycles at most
                  decide = V_WAIT;
                end else begin
                  decide = V_QUEUE;
                end
              end
              // An ID open under the other generation waits at the head of
              // the link queue. A home side that reuses an ID only after an
              // answer never sends it.
              SID_ACTIVE: decide = (st3_q.word.gen == st3_q.gen) ? V_SUPPRESS : V_WAIT;
              SID_WAITING: begin
                decide = (st3_q.word.gen == st3_q.gen) ? V_RECORD : V_WAIT;
              end
              SID_RETAINED: begin
                if (st3_q.word.gen == st3_q.gen) begin
                  decide       = V_ANSWER;
                  answer_epoch = st3_q.msg.body.epoch;
                end else begin
                  decide = st3_q.word.queued ? V_RECORD : V_QUEUE;
                end
              end
              default:    decide = V_WAIT;
            endcase
          end
        end
        // A queued snoop whose ID is still retained under the other
        // generation stays at the head until the SNP_ACK.
        OP_QUEUED: decide = (st3_q.word.state == SID_WAITING && alloc_ready) ? V_ALLOC : V_WAIT;
        OP_ACK: begin
          if (st3_q.known && st3_q.word.state == SID_RETAINED && st3_q.word.gen == st3_q.gen) begin
            decide = V_RELEASE;
          end else begin
            decide = V_DROP;
          end
        end
        default: begin
          // In the cleanup, also in its first cycle while the entry still
          // reads active, a cache answer only frees its entry. The flush has
          // freed the retained lines, so it must neither write nor release one.
          if (st3_q.known && sne_q[st3_q.entry].state == SNE_ACTIVE && !cleanup_i) begin
            decide       = V_REPLY;
            answer_epoch = sne_peer_epoch_q[st3_q.entry];
          end else begin
            decide = V_DROP;
          end
        end
      endcase
    end
  end

  // retained-line ports this decision needs: write, read, release
  always_comb begin
    keep_need_o[0] = decide == V_REPLY && st3_q.answer.hdr.op == FOP_SNP_DATA;
    keep_need_o[1] = decide == V_ANSWER;
    keep_need_o[2] = (decide == V_REPLY && st3_q.answer.hdr.op != FOP_SNP_DATA) ||
                     decide == V_RELEASE;
  end

  assign hold    = keep_hold_i && keep_need_o != '0;
  assign verdict = hold ? V_NONE : decide;

  always_comb begin
    write        = '0;
    write.index  = st3_q.sid[HalfSnpIdW-1:0];
    write.fstate = st3_q.answer.hdr.state;
    write.direct = st3_q.direct;
    unique case (verdict)
      V_ALLOC: begin
        write.valid      = 1'b1;
        write.word.state = SID_ACTIVE;
        write.word.gen   = alloc_gen;
        write.word.entry = new_entry;
        write.word.line  = keep_line_i;
      end
      V_QUEUE: begin
        write.valid      = 1'b1;
        write.word       = st3_q.word;
        write.word.epoch = st3_q.msg.body.epoch;
        write.word.inv   = st3_q.msg.mtype == MSG_SNP_INV;
        write.word.addr  = st3_q.msg.body.addr;
        if (st3_q.word.state == SID_RETAINED) begin
          write.word.queued = 1'b1;
        end else begin
          write.word.state = SID_WAITING;
          write.word.gen   = st3_q.gen;
        end
      end
      V_RECORD: begin
        write.valid      = 1'b1;
        write.word       = st3_q.word;
        write.word.epoch = st3_q.msg.body.epoch;
      end
      // a snoop of the other generation queued behind the line now waits
      // for the caches
      V_RELEASE: begin
        write.valid = 1'b1;
        if (st3_q.word.queued) begin
          write.word        = st3_q.word;
          write.word.state  = SID_WAITING;
          write.word.gen    = !st3_q.word.gen;
          write.word.queued = 1'b0;
        end else begin
          write.word.state = SID_FREE;
        end
      end
      V_REPLY: begin
        write.valid      = 1'b1;
        write.word.gen   = st3_q.gen;
        write.word.line  = sne_q[st3_q.entry].line;
        write.word.state = (st3_q.answer.hdr.op == FOP_SNP_DATA) ? SID_RETAINED : SID_FREE;
        write.clean      = st3_q.answer.hdr.op != FOP_SNP_DATA;
      end
      default: ;
    endcase
  end

  always_comb begin
    snoop_pop = st3_q.valid && st3_q.kind == OP_SNOOP &&
                verdict inside {V_ALLOC, V_SUPPRESS, V_ANSWER, V_DROP, V_RESEND, V_QUEUE, V_RECORD};
    link_snp_ready_o = '0;
    link_snp_ready_o[0] = snoop_pop;
    wait_push = st3_q.valid && st3_q.kind == OP_SNOOP && verdict == V_QUEUE;
    wait_pop = 2'(st3_q.valid && st3_q.kind == OP_QUEUED && verdict == V_ALLOC);
  end

  // Every ID in the queue has its word in SID_WAITING or retained with
  // queued set, and a snoop of that ID is not queued again, so the queue
  // holds at most one entry per ID of the half and never overflows.
  thc_in_trk_queue #(
      .Depth   (HalfSnpIds),
      .Width   (HalfSnpIdW),
      .InLanes (1),
      .OutLanes(2)
  ) u_wait (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (cleanup_start_i),
      .push_i      (wait_push),
      .push_data_i (st3_q.sid[HalfSnpIdW-1:0]),
      .head_valid_o(wait_head_valid),
      .head_o      (wait_head),
      .pop_i       (wait_pop),
      .count_o     (wait_count)
  );

  // the link snoops and the wait queue take turns
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_turn_q <= 1'b1;
    end else if (pick.valid && pick.kind == OP_QUEUED) begin
      wake_turn_q <= 1'b0;
    end else if (pick.valid && pick.kind == OP_SNOOP) begin
      wake_turn_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_blocked_q <= 1'b0;
    end else if (cleanup_start_i || verdict == V_RELEASE) begin
      wake_blocked_q <= 1'b0;
    end else if (st3_q.valid && st3_q.kind == OP_QUEUED && verdict == V_WAIT &&
                 st3_q.word.state == SID_RETAINED) begin
      wake_blocked_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================

  // Peer lost: snoops and acknowledgements in flight are dropped, cache
  // answers go on and free their entries.
  always_comb begin
    st1_d = st1_q;
    st2_d = st2_q;
    st3_d = st3_q;
    if (hold) begin
      // every stage keeps its operation
    end else if (stall) begin
      st3_d.valid = 1'b0;
    end else begin
      // stage 3 takes the pick's fields while stage 2 is empty, so only the
      // valid bits wait for the pick
      st3_d        = st2_q.valid ? merged : pick;
      st3_d.valid  = st2_q.valid || direct;
      st3_d.direct = !st2_q.valid;
      st2_d        = st1_q;
      st1_d        = pick;
      st1_d.valid  = pick.valid && !direct;
    end
    if (cleanup_start_i) begin
      st1_d.valid = st1_d.valid && st1_d.kind == OP_RESP;
      st2_d.valid = st2_d.valid && st2_d.kind == OP_RESP;
      st3_d.valid = st3_d.valid && st3_d.kind == OP_RESP;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st1_q         <= '0;
      st2_q         <= '0;
      st3_q         <= '0;
      last_write_q  <= '0;
      early_write_q <= '0;
    end else begin
      st1_q <= st1_d;
      st2_q <= st2_d;
      st3_q <= st3_d;
      // A held cycle writes nothing, so its last writes stay the ones to merge.
      if (cleanup_start_i) begin
        last_write_q  <= '0;
        early_write_q <= '0;
      end else if (!hold) begin
        last_write_q  <= write;
        early_write_q <= {early_write_q[0], last_write_q};
      end
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  always_comb begin
    entry_free = '0;
    if (st3_q.valid && st3_q.kind == OP_RESP && sne_q[st3_q.entry].state != SNE_FREE) begin
      entry_free[st3_q.entry[0]][st3_q.entry[HalfSnpEntW-1:1]] = st3_q.known && !hold;
    end
  end

  always_comb begin
    entry_take             = '0;
    entry_take[entry_bank] = verdict == V_ALLOC;
    keep_take_o            = verdict == V_ALLOC;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < HalfSnpEntries; entry++) begin
        sne_q[entry].state <= SNE_FREE;
      end
      used_q <= '0;
    end else begin
      if (verdict == V_ALLOC) begin
        sne_q[new_entry] <= '{
            state: SNE_ACTIVE,
            sid: st3_q.sid,
            stream: 1'(Stream),
            epoch: epoch_i,
            line: keep_line_i
        };
      end
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        for (int unsigned row = 0; row < HalfSnpEntRows; row++) begin
          if (entry_free[bank][row]) begin
            sne_q[row*NumBanks+bank].state <= SNE_FREE;
          end
        end
      end
      if (write.valid) begin
        used_q[write.index] <= write.word.state != SID_FREE;
      end

      // Peer lost: the table empties and open entries drop their answers.
      if (cleanup_start_i) begin
        used_q <= '0;
        for (int unsigned entry = 0; entry < HalfSnpEntries; entry++) begin
          if (sne_q[entry].state == SNE_ACTIVE && !entry_free[entry%NumBanks][entry/NumBanks]) begin
            sne_q[entry].state <= SNE_ORPHAN;
          end
        end
      end
    end
  end

  // generation and latest peer epoch of each entry
  always_ff @(posedge clk_i) begin
    if (verdict == V_ALLOC) begin
      sne_gen_q[new_entry]        <= alloc_gen;
      sne_peer_epoch_q[new_entry] <= alloc_epoch;
    end
    if (verdict == V_SUPPRESS) begin
      sne_peer_epoch_q[st3_q.word.entry] <= st3_q.msg.body.epoch;
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    thc_in_trk_free #(
        .Entries(HalfSnpEntRows)
    ) u_free (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(1'b0),
        .avail_o(entry_avail[bank]),
        .index_o(entry_row[bank]),
        .take_i (entry_take[bank]),
        .free_i (entry_free[bank]),
        .empty_o(entry_empty[bank])
    );
  end

  // ===========================================================================
  // Retained lines
  // ===========================================================================

  always_comb begin
    keep_write_o = verdict == V_REPLY && st3_q.answer.hdr.op == FOP_SNP_DATA;
    keep_write_line_o = sne_q[st3_q.entry].line;
    keep_write_data_o = '{
        state: st3_q.answer.hdr.state,
        addr: st3_q.answer.hdr.addr,
        data: st3_q.answer.data
    };
    keep_read_o = verdict == V_ANSWER;
    keep_read_line_o = st3_q.word.line;
    keep_release_o      = (verdict == V_REPLY && st3_q.answer.hdr.op != FOP_SNP_DATA) ||
                          verdict == V_RELEASE;
    keep_release_line_o = (verdict == V_RELEASE) ? st3_q.word.line : sne_q[st3_q.entry].line;
  end

  // ===========================================================================
  // Outputs, one cycle after the decision
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_q      <= 1'b0;
      ans_q      <= 1'b0;
      ans_keep_q <= 1'b0;
    end else begin
      snp_q      <= verdict == V_ALLOC;
      ans_q      <= verdict inside {V_ANSWER, V_REPLY, V_RESEND};
      ans_keep_q <= verdict == V_ANSWER;
    end
  end

  always_ff @(posedge clk_i) begin
    snp_msg_q <= alloc_msg;
    snp_entry_q <= new_entry;
    ans_msg_q <= '0;
    ans_msg_q.msg.mtype <= (verdict == V_ANSWER ||
                            (verdict == V_REPLY && st3_q.answer.hdr.op == FOP_SNP_DATA)) ?
                           MSG_SNP_DATA : MSG_SNP_RSP;
    ans_msg_q.msg.body.id_a <= IdW'(st3_q.sid);
    ans_msg_q.msg.body.gen <= st3_q.gen;
    ans_msg_q.msg.body.epoch <= answer_epoch;
    ans_msg_q.msg.body.state <= (verdict == V_RESEND) ? st3_q.fstate : st3_q.answer.hdr.state;
    ans_msg_q.msg.body.addr <= (verdict == V_RESEND) ? st3_q.msg.body.addr : st3_q.answer.hdr.addr;
    ans_msg_q.data <= st3_q.answer.data;
  end

  always_comb begin
    die_snp_push_o = snp_q;
    die_snp_o      = '0;
    die_snp_o.op   = fab_op_of(snp_msg_q.mtype);
    die_snp_o.addr = snp_msg_q.body.addr;
    die_snp_o.tag  = FabTagW'({1'(Stream), snp_entry_q});
  end

  // answer from the retained line, with the epoch of the retry
  always_comb begin
    ans_out = ans_msg_q;
    if (ans_keep_q) begin
      ans_out.msg.body.state = keep_read_data_i.state;
      ans_out.msg.body.addr  = keep_read_data_i.addr;
      ans_out.data           = keep_read_data_i.data;
    end
    rsp_push  = ans_q && !cleanup_i && ans_msg_q.msg.mtype == MSG_SNP_RSP;
    rdat_push = ans_q && !cleanup_i && ans_msg_q.msg.mtype == MSG_SNP_DATA;
  end

  // An operation is picked only while the answer queues have room for every
  // operation already in flight, so stage 3 never waits for them.
  always_comb begin
    int unsigned owed;
    owed = 32'(ans_q) + 32'(st1_q.valid) + 32'(st2_q.valid) + 32'(st3_q.valid);
    ans_room = 32'(rsp_count) + owed < AnsDepth && 32'(rdat_count) + owed < AnsDepth;
  end

  // The answer queues take pops as counts. An answer into an empty queue
  // goes toward pack in its push cycle.
  logic [TxLanes-1:0] rsp_take;
  logic [TxLanes-1:0] rdat_take;

  always_comb begin
    for (int unsigned lane = 0; lane < TxLanes; lane++) begin
      rsp_take[lane]  = 32'(rsp_pop_i) > lane;
      rdat_take[lane] = 32'(rdat_pop_i) > lane;
    end
  end

  thc_in_trk_b2d #(
      .Depth  (AnsDepth),
      .Width  ($bits(txn_msg_t)),
      .InLanes(1),
      .Lanes  (TxLanes),
      .Through(1'b1)
  ) u_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (cleanup_start_i),
      .push_i     (rsp_push),
      .push_data_i(ans_out.msg),
      .valid_o    (rsp_valid_o),
      .data_o     (rsp_o),
      .ready_i    (rsp_take),
      .count_o    (rsp_count)
  );

  thc_in_trk_b2d #(
      .Depth  (AnsDepth),
      .Width  ($bits(txn_dat_t)),
      .InLanes(1),
      .Lanes  (TxLanes),
      .Through(1'b1)
  ) u_rdat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (cleanup_start_i),
      .push_i     (rdat_push),
      .push_data_i(ans_out),
      .valid_o    (rdat_valid_o),
      .data_o     (rdat_o),
      .ready_i    (rdat_take),
      .count_o    (rdat_count)
  );

  // ===========================================================================
  // Status and errors
  // ===========================================================================

  always_comb begin
    for (int unsigned entry = 0; entry < HalfSnpEntries; entry++) begin
      old_o[entry] = sne_q[entry].state != SNE_FREE && sne_q[entry].epoch != epoch_i;
    end
  end

  assign empty_o = &entry_empty && !st1_q.valid && !st2_q.valid && !st3_q.valid &&
      !resp_head_valid && ack_count_o == '0 && !ans_q && !snp_q && rsp_count == '0 &&
      rdat_count == '0 && wait_count == '0;

  always_comb begin
    unknown      = st3_q.valid && verdict == V_DROP &&
                   !(st3_q.kind == OP_RESP && st3_q.known &&
                     (sne_q[st3_q.entry].state == SNE_ORPHAN ||
                      (cleanup_i && sne_q[st3_q.entry].state == SNE_ACTIVE)));
    unknown_info = '0;
    if (st3_q.kind == OP_RESP) begin
      unknown_info.stream    = stream_of(st3_q.answer.hdr.addr);
      unknown_info.mtype     = 5'(st3_q.answer.hdr.op);
      unknown_info.ctx[11:0] = st3_q.answer.hdr.tag;
      unknown_info.ctx[31]   = 1'b1;
    end else begin
      unknown_info.mtype     = st3_q.msg.mtype;
      unknown_info.stream    = 1'(Stream);
      unknown_info.ctx[11:0] = 12'(st3_q.msg.body.id_a);
    end
  end

  assign err_unknown_o      = unknown && st3_q.kind inside {OP_ACK, OP_RESP};
  assign err_unknown_info_o = unknown_info;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `THC_ASSERT(snp_one_op_in_stage3, !(stall && !st3_q.valid), clk_i, rst_ni)
  `THC_ASSERT(
      snp_resp_free_flagged,
      st3_q.valid && st3_q.kind == OP_RESP && st3_q.known && sne_q[st3_q.entry].state == SNE_FREE |-> err_unknown_o || hold,
      clk_i, rst_ni)
  `THC_ASSERT(snp_hold_keeps_table, hold |-> !write.valid, clk_i, rst_ni)
  `THC_ASSERT(
      snp_queued_word,
      st3_q.valid && st3_q.kind == OP_QUEUED && !cleanup_i |-> st3_q.word.state == SID_WAITING || (st3_q.word.state == SID_RETAINED && st3_q.word.queued),
      clk_i, rst_ni)
  `THC_ASSERT(snp_die_one_in_two, snp_q |-> verdict != V_ALLOC, clk_i, rst_ni)
  `THC_ASSERT(snp_queue_once,
              wait_push |-> !(st3_q.word.state == SID_RETAINED && st3_q.word.queued), clk_i, rst_ni)
  `THC_ASSERT(snp_resend_clean,
              verdict == V_RESEND |-> st3_q.word.state == SID_FREE && st3_q.clean, clk_i, rst_ni)
  // a direct answer carries no table word, only its used bit to check
  logic reply_word_ok;
  assign reply_word_ok = st3_q.direct ||
                         (st3_q.word.state == SID_ACTIVE && st3_q.word.entry == st3_q.entry);
  `THC_ASSERT(snp_reply_active,
              verdict == V_REPLY |-> used_q[st3_q.sid[HalfSnpIdW-1:0]] && reply_word_ok, clk_i,
              rst_ni)
  `THC_ASSERT(snp_cleanup_no_keep,
              cleanup_i |-> !keep_write_o && !keep_read_o && !keep_release_o && !keep_take_o,
              clk_i, rst_ni)
  `THC_ASSERT(snp_cleanup_no_link_push, cleanup_i |-> !rsp_push && !rdat_push, clk_i, rst_ni)
  `THC_ASSERT(snp_cleanup_no_table_write, cleanup_i |-> !write.valid, clk_i, rst_ni)
  `THC_ASSERT(snp_flush_empties_answers, cleanup_start_i |=> rsp_count == '0 && rdat_count == '0,
              clk_i, rst_ni)
  `THC_ASSERT_KNOWN(snp_valid_known, {link_snp_valid_i, die_valid_i, ack_valid_i}, clk_i, rst_ni)

endmodule
