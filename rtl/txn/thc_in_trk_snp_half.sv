// =============================================================================
// thc_in_trk_snp_half.sv : one half of the in_trk snoop table
// =============================================================================

`include "thc_assert.svh"

// The half holds the snoop IDs whose low bit is Half, the snoop entries of
// bank Half and the retained lines of bank Half, so every operation on one
// ID stays in one pipeline. One operation enters a cycle: a cache answer,
// else a SNP_ACK, else a snoop. Stage 1 drives the table RAM read, stage 2
// takes the read data and merges the write of the last cycle, stage 3
// decides and writes. An operation in stage 2 whose ID is in stage 3 stalls
// stages 1 and 2 for a cycle and reads the RAM again.
module thc_in_trk_snp_half
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
#(
    parameter logic Half = 1'b0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  epoch_t                           epoch_i,
    input  logic                             cleanup_start_i,
    input  logic                             cleanup_i,
    // heads of the input queues
    input  logic                             resp_valid_i,
    input  fab_dat_t                         resp_i,
    output logic                             resp_pop_o,
    input  logic                             ack_valid_i,
    input  txn_msg_t                         ack_i,
    output logic                             ack_pop_o,
    // stream heads whose ID is in this half
    input  logic       [NumStreams-1:0]      snp_valid_i,
    input  txn_msg_t   [NumStreams-1:0]      snp_i,
    input  logic       [NumStreams-1:0]      snp_busy_i,
    output logic       [NumStreams-1:0]      snp_pop_o,
    output logic       [NumStreams-1:0]      snp_flight_o,
    // answer queue room, from the operations of both halves
    output logic       [NumStreams-1:0][2:0] owed_o,
    input  logic       [NumStreams-1:0]      ans_room_i,
    input  logic                             die_snp_room_i,
    // retained lines of this bank
    input  logic                             keep_avail_i,
    input  logic       [     KeepW-1:0]      keep_line_i,
    output logic                             keep_take_o,
    output logic                             keep_write_o,
    output logic       [     KeepW-1:0]      keep_write_line_o,
    output keep_line_t                       keep_write_data_o,
    output logic                             keep_read_o,
    output logic       [     KeepW-1:0]      keep_read_line_o,
    input  keep_line_t                       keep_read_data_i,
    output logic                             keep_release_o,
    output logic       [     KeepW-1:0]      keep_release_line_o,
    // die snoop and answer, one cycle after the decision
    output logic                             die_snp_push_o,
    output fab_msg_t                         die_snp_o,
    output logic                             ans_push_o,
    output logic                             ans_stream_o,
    output txn_dat_t                         ans_o,
    // status
    output logic       [SnpEntRows-1:0]      old_o,
    output logic                             empty_o,
    output logic                             unknown_o,
    output err_info_t                        unknown_info_o
);

  localparam int unsigned RowW = SnpEntW - 1;
  localparam int unsigned SidRows = SnpIds / NumBanks;

  typedef enum logic [1:0] {
    OP_SNOOP = 2'd0,
    OP_ACK   = 2'd1,
    OP_RESP  = 2'd2
  } op_kind_e;

  // table word, in RAM
  typedef struct packed {
    sid_state_e         state;
    logic               gen;
    logic [SnpEntW-1:0] entry;
    logic [KeepW-1:0]   line;
  } word_t;

  typedef struct packed {
    logic               valid;
    op_kind_e           kind;
    logic [SnpIdW-1:0]  sid;
    logic               gen;
    logic               stream;
    logic [SnpEntW-1:0] entry;
    word_t              word;
    txn_msg_t           msg;     // snoop or SNP_ACK
    fab_dat_t           answer;  // cache answer
  } op_t;

  typedef struct packed {
    logic              valid;
    logic [SnpIdW-1:0] sid;
    word_t             word;
  } write_t;

  typedef enum logic [2:0] {
    V_NONE     = 3'd0,
    V_ALLOC    = 3'd1,
    V_SUPPRESS = 3'd2,
    V_ANSWER   = 3'd3,
    V_WAIT     = 3'd4,
    V_DROP     = 3'd5,
    V_RELEASE  = 3'd6,
    V_REPLY    = 3'd7   // cache answer: retain or free
  } verdict_e;

  // tables, by local row
  logic      [   SidRows-1:0] used_q;
  sne_t      [SnpEntRows-1:0] sne_q;
  logic      [SnpEntRows-1:0] sne_gen_q;
  epoch_t    [SnpEntRows-1:0] sne_peer_epoch_q;
  word_t                      rdata;
  logic                       re;
  logic      [    SnpIdW-2:0] raddr;
  write_t                     write;
  write_t                     last_write_q;

  // pipeline
  op_t                        st1_q;
  op_t                        st2_q;
  op_t                        st3_q;
  op_t                        st1_d;
  op_t                        st2_d;
  op_t                        st3_d;
  op_t                        pick;
  word_t                      merged;
  logic                       stall;
  verdict_e                   verdict;
  epoch_t                     answer_epoch;
  logic      [NumStreams-1:0] snoop_pop;
  logic      [      RowW-1:0] st3_row;

  // entries
  logic                       entry_avail;
  logic      [      RowW-1:0] entry_row;
  logic                       entry_take;
  logic      [SnpEntRows-1:0] entry_free;
  logic                       entry_empty;
  logic      [   SnpEntW-1:0] new_entry;

  // outputs of the decision
  logic                       snp_q;
  txn_msg_t                   snp_msg_q;
  logic      [   SnpEntW-1:0] snp_entry_q;
  logic                       ans_q;
  logic                       ans_keep_q;
  logic                       ans_stream_q;
  txn_dat_t                   ans_msg_q;
  logic                       unknown;
  err_info_t                  unknown_info;

  // ===========================================================================
  // Stage 1: pick
  // ===========================================================================

  // Answers first, then acknowledgements, then snoops, stream 0 first. A
  // stream whose snoop is in stage 1 or 2 of either half is skipped, because
  // that snoop is still the head of its queue.
  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      snp_flight_o[stream] = (st1_q.valid && st1_q.kind == OP_SNOOP && st1_q.stream == 1'(stream)) ||
                             (st2_q.valid && st2_q.kind == OP_SNOOP && st2_q.stream == 1'(stream));
    end
  end

  always_comb begin
    logic [RowW-1:0] row;
    pick       = '0;
    resp_pop_o = 1'b0;
    ack_pop_o  = 1'b0;
    row        = resp_i.hdr.tag[SnpEntW-1:1];
    if (resp_valid_i) begin
      pick.valid  = ans_room_i[sne_q[row].stream];
      pick.kind   = OP_RESP;
      pick.entry  = {row, Half};
      pick.sid    = sne_q[row].sid;
      pick.gen    = sne_gen_q[row];
      pick.stream = sne_q[row].stream;
      pick.answer = resp_i;
      resp_pop_o  = pick.valid;
    end else if (ack_valid_i) begin
      pick.valid = 1'b1;
      pick.kind  = OP_ACK;
      pick.sid   = ack_i.body.id_a[SnpIdW-1:0];
      pick.gen   = ack_i.body.gen;
      pick.msg   = ack_i;
      ack_pop_o  = 1'b1;
    end else begin
      for (int unsigned stream = 0; stream < NumStreams; stream++) begin
        if (!pick.valid && snp_valid_i[stream] && !snp_busy_i[stream] && ans_room_i[stream]) begin
          pick.valid  = 1'b1;
          pick.kind   = OP_SNOOP;
          pick.stream = 1'(stream);
          pick.sid    = snp_i[stream].body.id_a[SnpIdW-1:0];
          pick.gen    = snp_i[stream].body.gen;
          pick.msg    = snp_i[stream];
        end
      end
    end
    if (cleanup_i) begin
      // only cache answers are left to drain
      pick.valid = resp_pop_o;
      ack_pop_o  = 1'b0;
    end
    if (stall) begin
      pick.valid = 1'b0;
      resp_pop_o = 1'b0;
      ack_pop_o  = 1'b0;
    end
  end

  // ===========================================================================
  // Table RAM
  // ===========================================================================

  // A stalled stage 2 reads its word again. A read in the cycle of a write to
  // the same word returns the old word, which stage 2 replaces by the write.
  assign re    = stall ? st2_q.valid : st1_q.valid;
  assign raddr = stall ? st2_q.sid[SnpIdW-1:1] : st1_q.sid[SnpIdW-1:1];

  thc_ram_1r1w #(
      .Depth(SidRows),
      .Width($bits(word_t))
  ) u_table (
      .clk_i  (clk_i),
      .we_i   (write.valid),
      .waddr_i(write.sid[SnpIdW-1:1]),
      .wdata_i(write.word),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // ===========================================================================
  // Stage 2: merge and stall
  // ===========================================================================

  // A word counts only while its ID is marked used, so the peer-lost cleanup
  // can empty the table in one cycle.
  always_comb begin
    merged = rdata;
    if (!used_q[st2_q.sid[SnpIdW-1:1]]) begin
      merged       = '0;
      merged.state = SID_FREE;
    end
    if (last_write_q.valid && last_write_q.sid == st2_q.sid) begin
      merged = last_write_q.word;
    end
  end

  assign stall = st2_q.valid && st3_q.valid && st3_q.sid == st2_q.sid;

  // ===========================================================================
  // Stage 3: decide and write
  // ===========================================================================

  assign new_entry = {entry_row, Half};
  assign st3_row = st3_q.entry[SnpEntW-1:1];

  always_comb begin
    verdict      = V_NONE;
    answer_epoch = '0;
    write        = '0;
    write.sid    = st3_q.sid;
    // during the cleanup only cache answers are decided
    if (st3_q.valid && (!cleanup_i || st3_q.kind == OP_RESP)) begin
      unique case (st3_q.kind)
        OP_SNOOP: begin
          if (st3_q.msg.body.id_a[IdW-1:SnpIdW] != '0) begin
            verdict = V_DROP;
          end else begin
            unique case (st3_q.word.state)
              SID_FREE: begin
                if (entry_avail && keep_avail_i && die_snp_room_i) begin
                  verdict          = V_ALLOC;
                  write.valid      = 1'b1;
                  write.word.state = SID_ACTIVE;
                  write.word.gen   = st3_q.gen;
                  write.word.entry = new_entry;
                  write.word.line  = keep_line_i;
                end else begin
                  verdict = V_WAIT;
                end
              end
              // An active ID of the other generation also waits. A home side
              // that reuses an ID only after an answer never sends it.
              SID_ACTIVE: verdict = (st3_q.word.gen == st3_q.gen) ? V_SUPPRESS : V_WAIT;
              SID_RETAINED: begin
                verdict      = (st3_q.word.gen == st3_q.gen) ? V_ANSWER : V_WAIT;
                answer_epoch = st3_q.msg.body.epoch;
              end
              default:    verdict = V_WAIT;
            endcase
          end
        end
        OP_ACK: begin
          if (st3_q.msg.body.id_a[IdW-1:SnpIdW] == '0 && st3_q.word.state == SID_RETAINED &&
              st3_q.word.gen == st3_q.gen) begin
            verdict          = V_RELEASE;
            write.valid      = 1'b1;
            write.word.state = SID_FREE;
          end else begin
            verdict = V_DROP;
          end
        end
        default: begin
          if (sne_q[st3_row].state == SNE_ACTIVE) begin
            verdict          = V_REPLY;
            answer_epoch     = sne_peer_epoch_q[st3_row];
            write.valid      = 1'b1;
            write.word.gen   = st3_q.gen;
            write.word.line  = sne_q[st3_row].line;
            write.word.state = (st3_q.answer.hdr.op == FOP_SNP_DATA) ? SID_RETAINED : SID_FREE;
          end else begin
            verdict = V_DROP;
          end
        end
      endcase
    end
  end

  always_comb begin
    snoop_pop = '0;
    if (st3_q.valid && st3_q.kind == OP_SNOOP &&
        verdict inside {V_ALLOC, V_SUPPRESS, V_ANSWER, V_DROP}) begin
      snoop_pop[st3_q.stream] = 1'b1;
    end
  end

  assign snp_pop_o = snoop_pop;

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================

  // Peer lost: snoops and acknowledgements in flight are dropped, cache
  // answers go on and free their entries.
  always_comb begin
    st1_d = st1_q;
    st2_d = st2_q;
    st3_d = st3_q;
    if (stall) begin
      st3_d.valid = 1'b0;
    end else begin
      st3_d      = st2_q;
      st3_d.word = merged;
      st2_d      = st1_q;
      st1_d      = pick;
    end
    if (cleanup_start_i) begin
      st1_d.valid = st1_d.valid && st1_d.kind == OP_RESP;
      st2_d.valid = st2_d.valid && st2_d.kind == OP_RESP;
      st3_d.valid = st3_d.valid && st3_d.kind == OP_RESP;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st1_q        <= '0;
      st2_q        <= '0;
      st3_q        <= '0;
      last_write_q <= '0;
    end else begin
      st1_q        <= st1_d;
      st2_q        <= st2_d;
      st3_q        <= st3_d;
      last_write_q <= cleanup_start_i ? '0 : write;
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  always_comb begin
    entry_free = '0;
    if (st3_q.valid && st3_q.kind == OP_RESP && sne_q[st3_row].state != SNE_FREE) begin
      entry_free[st3_row] = 1'b1;
    end
  end

  assign entry_take  = verdict == V_ALLOC;
  assign keep_take_o = verdict == V_ALLOC;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned row = 0; row < SnpEntRows; row++) begin
        sne_q[row].state <= SNE_FREE;
      end
      used_q <= '0;
    end else begin
      if (verdict == V_ALLOC) begin
        sne_q[entry_row] <= '{
            state: SNE_ACTIVE,
            sid: st3_q.sid,
            stream: st3_q.stream,
            epoch: epoch_i,
            line: keep_line_i
        };
      end
      for (int unsigned row = 0; row < SnpEntRows; row++) begin
        if (entry_free[row]) begin
          sne_q[row].state <= SNE_FREE;
        end
      end
      if (write.valid) begin
        used_q[write.sid[SnpIdW-1:1]] <= write.word.state != SID_FREE;
      end

      // Peer lost: the table empties and open entries drop their answers.
      if (cleanup_start_i) begin
        used_q <= '0;
        for (int unsigned row = 0; row < SnpEntRows; row++) begin
          if (sne_q[row].state == SNE_ACTIVE && !entry_free[row]) begin
            sne_q[row].state <= SNE_ORPHAN;
          end
        end
      end
    end
  end

  // generation and latest peer epoch of each entry
  always_ff @(posedge clk_i) begin
    if (verdict == V_ALLOC) begin
      sne_gen_q[entry_row]        <= st3_q.gen;
      sne_peer_epoch_q[entry_row] <= st3_q.msg.body.epoch;
    end
    if (verdict == V_SUPPRESS) begin
      sne_peer_epoch_q[st3_q.word.entry[SnpEntW-1:1]] <= st3_q.msg.body.epoch;
    end
  end

  thc_in_trk_free #(
      .Entries(SnpEntRows)
  ) u_free (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .avail_o(entry_avail),
      .index_o(entry_row),
      .take_i (entry_take),
      .free_i (entry_free),
      .empty_o(entry_empty)
  );

  // ===========================================================================
  // Retained lines
  // ===========================================================================

  always_comb begin
    keep_write_o = verdict == V_REPLY && st3_q.answer.hdr.op == FOP_SNP_DATA;
    keep_write_line_o = sne_q[st3_row].line;
    keep_write_data_o = '{
        state: st3_q.answer.hdr.state,
        addr: st3_q.answer.hdr.addr,
        data: st3_q.answer.data
    };
    keep_read_o = verdict == V_ANSWER;
    keep_read_line_o = st3_q.word.line;
    keep_release_o      = (verdict == V_REPLY && st3_q.answer.hdr.op != FOP_SNP_DATA) ||
                          verdict == V_RELEASE;
    keep_release_line_o = (verdict == V_RELEASE) ? st3_q.word.line : sne_q[st3_row].line;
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
      ans_q      <= verdict inside {V_ANSWER, V_REPLY};
      ans_keep_q <= verdict == V_ANSWER;
    end
  end

  always_ff @(posedge clk_i) begin
    snp_msg_q <= st3_q.msg;
    snp_entry_q <= new_entry;
    ans_stream_q <= st3_q.stream;
    ans_msg_q <= '0;
    ans_msg_q.msg.mtype      <= (verdict == V_ANSWER || st3_q.answer.hdr.op == FOP_SNP_DATA) ?
                                MSG_SNP_DATA : MSG_SNP_RSP;
    ans_msg_q.msg.body.id_a <= IdW'(st3_q.sid);
    ans_msg_q.msg.body.gen <= st3_q.gen;
    ans_msg_q.msg.body.epoch <= answer_epoch;
    ans_msg_q.msg.body.state <= st3_q.answer.hdr.state;
    ans_msg_q.msg.body.addr <= st3_q.answer.hdr.addr;
    ans_msg_q.data <= st3_q.answer.data;
  end

  always_comb begin
    die_snp_push_o = snp_q;
    die_snp_o      = '0;
    die_snp_o.op   = fab_op_of(snp_msg_q.mtype);
    die_snp_o.addr = snp_msg_q.body.addr;
    die_snp_o.tag  = FabTagW'(snp_entry_q);
  end

  // answer from the retained line, with the epoch of the retry
  always_comb begin
    ans_o = ans_msg_q;
    if (ans_keep_q) begin
      ans_o.msg.body.state = keep_read_data_i.state;
      ans_o.msg.body.addr  = keep_read_data_i.addr;
      ans_o.data           = keep_read_data_i.data;
    end
  end

  assign ans_push_o   = ans_q && !cleanup_i;
  assign ans_stream_o = ans_stream_q;

  // answers this half still owes each stream
  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      owed_o[stream] = 3'(ans_q && ans_stream_q == 1'(stream)) +
          3'(st1_q.valid && st1_q.stream == 1'(stream)) +
          3'(st2_q.valid && st2_q.stream == 1'(stream)) +
          3'(st3_q.valid && st3_q.stream == 1'(stream));
    end
  end

  // ===========================================================================
  // Status and errors
  // ===========================================================================

  always_comb begin
    for (int unsigned row = 0; row < SnpEntRows; row++) begin
      old_o[row] = sne_q[row].state != SNE_FREE && sne_q[row].epoch != epoch_i;
    end
  end

  assign empty_o = entry_empty && !st1_q.valid && !st2_q.valid && !st3_q.valid;

  always_comb begin
    unknown      = st3_q.valid && verdict == V_DROP &&
                   !(st3_q.kind == OP_RESP && sne_q[st3_row].state == SNE_ORPHAN);
    unknown_info = '0;
    if (st3_q.kind == OP_RESP) begin
      unknown_info.mtype     = 5'(st3_q.answer.hdr.op);
      unknown_info.ctx[11:0] = st3_q.answer.hdr.tag;
      unknown_info.ctx[31]   = 1'b1;
    end else begin
      unknown_info.mtype     = st3_q.msg.mtype;
      unknown_info.stream    = ^st3_q.msg.body.addr;
      unknown_info.ctx[11:0] = 12'(st3_q.msg.body.id_a);
    end
  end

  assign unknown_o      = unknown && !(st3_q.kind == OP_SNOOP);
  assign unknown_info_o = unknown_info;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `THC_ASSERT(snp_one_op_in_stage3, !(stall && !st3_q.valid), clk_i, rst_ni)
  `THC_ASSERT(snp_resp_known,
              st3_q.valid && st3_q.kind == OP_RESP |-> sne_q[st3_row].state != SNE_FREE, clk_i,
              rst_ni)
  `THC_ASSERT(
      snp_reply_active,
      verdict == V_REPLY |-> st3_q.word.state == SID_ACTIVE && st3_q.word.entry == st3_q.entry,
      clk_i, rst_ni)
  `THC_ASSERT(snp_half_ids, pick.valid && pick.kind != OP_RESP |-> pick.sid[0] == Half, clk_i,
              rst_ni)
  `THC_ASSERT(snp_half_line, keep_take_o |-> keep_line_i[0] == Half, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(snp_half_valid_known, {snp_valid_i, resp_valid_i, ack_valid_i}, clk_i, rst_ni)

endmodule
