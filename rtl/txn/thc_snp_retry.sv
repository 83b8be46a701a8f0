// =============================================================================
// thc_snp_retry.sv : outstanding local snoops to the peer, timers, retry
// =============================================================================

`include "thc_assert.svh"

// Snoop ID s is {row, bank}. Die lane 0 allocates in bank 0 when it can and
// lane 1 in the other bank. Issue times sit in a RAM per bank that a sweep reads one row a
// cycle, so each ID is checked every SnpIds/2 cycles.
module thc_snp_retry
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // route, configuration and peer lost
    input  epoch_t                                   epoch_i,
    input  logic       [NumStreams-1:0]              stream_plane_i,
    input  logic       [  TimeoutW-1:0]              cfg_timeout_i,
    input  logic                                     peer_lost_i,
    input  logic                                     reject_i,
    output logic                                     cleanup_o,
    output logic                                     old_open_o,
    output logic       [    IdCntW-1:0]              old_count_o,
    output logic                                     empty_o,
    // die snoops, from fab_port
    input  logic       [  SnpLanes-1:0]              snp_valid_i,
    input  fab_msg_t   [  SnpLanes-1:0]              snp_i,
    output logic       [  SnpLanes-1:0]              snp_ready_o,
    // die answers, to fab_port
    output logic       [  RspLanes-1:0]              b2d_rsp_valid_o,
    output fab_msg_t   [  RspLanes-1:0]              b2d_rsp_o,
    input  logic       [  RspLanes-1:0]              b2d_rsp_ready_i,
    output logic       [  DatLanes-1:0]              b2d_dat_valid_o,
    output fab_dat_t   [  DatLanes-1:0]              b2d_dat_o,
    input  logic       [  DatLanes-1:0]              b2d_dat_ready_i,
    // link, to pack
    output logic       [NumStreams-1:0][TxLanes-1:0] pack_snp_valid_o,
    output txn_msg_t   [NumStreams-1:0][TxLanes-1:0] pack_snp_o,
    input  logic       [NumStreams-1:0]              pack_snp_ready_i,
    output logic       [NumStreams-1:0][TxLanes-1:0] pack_rsp_valid_o,
    output txn_msg_t   [NumStreams-1:0][TxLanes-1:0] pack_rsp_o,
    input  logic       [NumStreams-1:0]              pack_rsp_ready_i,
    // link, from unpack
    input  logic       [NumStreams-1:0][RxLanes-1:0] unpack_rsp_valid_i,
    input  txn_msg_t   [NumStreams-1:0][RxLanes-1:0] unpack_rsp_i,
    output logic       [NumStreams-1:0][RxLanes-1:0] unpack_rsp_ready_o,
    input  logic       [NumStreams-1:0]              unpack_rdat_valid_i,
    input  txn_dat_t   [NumStreams-1:0]              unpack_rdat_i,
    output logic       [NumStreams-1:0]              unpack_rdat_ready_o,
    // retained lines, for in_trk
    output logic       [  NumBanks-1:0]              keep_avail_o,
    output logic       [  NumBanks-1:0][  KeepW-1:0] keep_line_o,
    input  logic       [  NumBanks-1:0]              keep_take_i,
    input  logic                                     keep_write_i,
    input  logic       [     KeepW-1:0]              keep_write_line_i,
    input  keep_line_t                               keep_write_data_i,
    input  logic                                     keep_read_i,
    input  logic       [     KeepW-1:0]              keep_read_line_i,
    output keep_line_t                               keep_read_data_o,
    input  logic                                     keep_release_i,
    input  logic       [     KeepW-1:0]              keep_release_line_i,
    input  logic                                     keep_flush_i,
    output logic                                     keep_empty_o,
    // counts for the registers, 0 to 2 a cycle per plane
    output logic       [ NumPlanes-1:0][        1:0] retry_count_o,
    output logic       [ NumPlanes-1:0][        1:0] stale_count_o,
    // errors
    output logic                                     err_stale_o,
    output err_info_t                                err_stale_info_o,
    output logic                                     err_timeout_o,
    output err_info_t                                err_timeout_info_o
);

  localparam int unsigned SnpPush = 4;
  localparam int unsigned DieRspPush = 5;
  localparam int unsigned SnpOutDepth = 8;
  localparam int unsigned AckOutDepth = 4;
  localparam int unsigned SnpOutCntW = $clog2(SnpOutDepth + 1);
  localparam int unsigned AckCntW = $clog2(AckOutDepth + 1);

  typedef struct packed {
    line_addr_t addr;
    fab_tag_t   tag;
  } home_rec_t;

  // per ID in flops
  logic       [                NumBanks-1:0][ SnpIdRows-1:0] active_q;
  logic       [                NumBanks-1:0][ SnpIdRows-1:0] gen_q;
  logic       [                NumBanks-1:0][ SnpIdRows-1:0] expired_q;
  epoch_t     [                NumBanks-1:0][ SnpIdRows-1:0] epoch_q;
  logic       [                NumBanks-1:0][ SnpIdRows-1:0] id_free;
  logic       [                NumBanks-1:0]                 id_avail;
  logic       [                NumBanks-1:0][   SnpRowW-1:0] id_row;
  logic       [                NumBanks-1:0]                 id_empty;
  logic       [                  StampW-1:0]                 now_q;
  logic       [                  StampW-1:0]                 due_now_q;
  logic       [                NumBanks-1:0][ SnpIdRows-1:0] old_q;
  epoch_t                                                    route_epoch_q;
  logic                                                      epoch_moved;

  // cleanup
  logic                                                      live_q;
  logic                                                      peer_lost_q;
  logic                                                      cleanup_q;
  logic                                                      walk_step;
  logic       [                 SnpRowW-1:0]                 walk_row_q;
  logic                                                      reject;

  // intake
  logic       [                NumBanks-1:0]                 in_head_valid;
  fab_msg_t   [                NumBanks-1:0]                 in_head;
  logic       [ $clog2(DieSnpInDepth+1)-1:0]                 in_count;
  logic       [                NumBanks-1:0]                 in_stream;
  logic       [                NumBanks-1:0]                 in_alloc;
  logic       [                NumBanks-1:0]                 in_reject;
  logic       [                NumBanks-1:0]                 lane_bank;
  logic       [                NumBanks-1:0]                 bank_alloc;
  logic       [                NumBanks-1:0]                 bank_lane;
  logic       [                NumBanks-1:0]                 alloc_bank_q;
  logic       [                NumBanks-1:0]                 hazard_q;
  logic       [                NumBanks-1:0][   SnpRowW-1:0] hazard_row_q;
  logic       [                NumBanks-1:0]                 in_pop;
  logic       [                NumBanks-1:0]                 alloc_q;
  logic       [                NumBanks-1:0]                 reject_q;
  logic       [                NumBanks-1:0][   SnpRowW-1:0] alloc_row_q;
  fab_msg_t   [                NumBanks-1:0]                 in_msg_q;
  logic       [                NumBanks-1:0]                 in_gen_q;
  epoch_t                                                    in_epoch_q;
  logic       [                NumBanks-1:0]                 in_stream_q;

  // answers from the peer
  logic                                                      dat_pick_q;
  logic                                                      dat_pick;
  logic                                                      rsp_pick_q;
  logic                                                      rsp_pick;
  logic       [                         1:0]                 ans_valid;
  txn_msg_t   [                         1:0]                 ans_msg;
  logic       [                         1:0]                 ans_stream;
  logic       [                         1:0]                 ans_take;
  logic       [                         1:0]                 ans_accept;
  logic       [                         1:0]                 ans_stale;
  logic       [                         1:0]                 ans_bank;
  logic       [                         1:0][   SnpRowW-1:0] ans_row;
  logic       [                         1:0]                 accept_q;
  logic                                                      ans_stream_q;
  logic       [                         1:0]                 held_q;
  txn_msg_t   [                         1:0]                 held_msg_q;
  logic       [                         1:0]                 held_stream_q;
  line_data_t                                                held_line_q;
  txn_msg_t   [                         1:0]                 ans_msg_q;
  line_data_t                                                ans_line_q;

  // home records
  logic       [                NumBanks-1:0]                 home_re;
  logic       [                NumBanks-1:0][   SnpRowW-1:0] home_raddr;
  home_rec_t  [                NumBanks-1:0]                 home_rdata;
  home_rec_t  [                NumBanks-1:0]                 home_wdata;
  logic       [                NumBanks-1:0]                 walk_q;

  // sweep
  logic       [                 SnpRowW-1:0]                 sweep_q;
  sweep_rec_t [                NumBanks-1:0]                 sweep_rdata;
  logic       [                 SnpRowW-1:0]                 timer_row_q;
  logic       [                NumBanks-1:0]                 write_q;
  logic       [                NumBanks-1:0][   SnpRowW-1:0] write_row_q;
  sweep_rec_t [                NumBanks-1:0]                 write_rec_q;
  sweep_rec_t [                NumBanks-1:0]                 timer_rec;
  logic       [                NumBanks-1:0][    StampW-1:0] elapsed;
  logic       [                NumBanks-1:0][    StampW-1:0] elapsed_q;
  sweep_rec_t [                NumBanks-1:0]                 check_rec_q;
  logic                                                      sweep_valid_q;
  logic       [                 SnpRowW-1:0]                 sweep_row_q;
  logic       [                NumBanks-1:0]                 due;
  logic       [                NumBanks-1:0]                 due_q;
  logic       [                 SnpRowW-1:0]                 due_row_q;
  sweep_rec_t [                NumBanks-1:0]                 due_rec_q;
  logic       [                NumBanks-1:0]                 due_gen_q;
  epoch_t     [                NumBanks-1:0]                 due_epoch_q;
  logic       [                NumBanks-1:0]                 answered;
  logic       [                NumBanks-1:0]                 fire;
  logic       [                NumBanks-1:0]                 late;
  logic       [                NumBanks-1:0]                 fire_q;
  txn_msg_t   [                NumBanks-1:0]                 fire_msg_q;
  logic       [                NumBanks-1:0]                 fire_stream_q;
  epoch_t     [                NumBanks-1:0]                 next_epoch;
  logic       [                NumBanks-1:0]                 spent;
  logic       [                NumBanks-1:0]                 sweep_we;
  sweep_rec_t [                NumBanks-1:0]                 sweep_wdata;
  logic       [                NumBanks-1:0][   SnpRowW-1:0] sweep_waddr;

  // output queues
  logic       [              NumStreams-1:0][SnpOutCntW-1:0] snp_count;
  logic       [              NumStreams-1:0][   AckCntW-1:0] ack_count;
  logic       [              NumStreams-1:0][   SnpPush-1:0] snp_push;
  txn_msg_t   [                 SnpPush-1:0]                 snp_msg;
  logic       [              NumStreams-1:0]                 snp_room;
  logic       [              NumStreams-1:0]                 ack_push;
  logic       [              NumStreams-1:0]                 ack_room;
  txn_msg_t                                                  ack_msg;
  logic       [              DieRspPush-1:0]                 die_rsp_push;
  fab_msg_t   [              DieRspPush-1:0]                 die_rsp_msg;
  logic       [$clog2(DieRspOutDepth+1)-1:0]                 die_rsp_count;
  logic       [$clog2(DieDatOutDepth+1)-1:0]                 die_dat_count;
  logic                                                      die_rsp_room;
  logic                                                      die_dat_room;
  fab_dat_t                                                  die_dat_msg;
  logic       [                  SnpIds-1:0]                 old_bits;
  logic       [               NumPlanes-1:0][           1:0] retry_count;
  logic       [               NumPlanes-1:0][           1:0] stale_count;
  logic                                                      stale_any;
  err_info_t                                                 stale_info;
  logic                                                      timeout_any;
  err_info_t                                                 timeout_info;

  // ===========================================================================
  // Time and cleanup
  // ===========================================================================

  // No port takes a message before the cycle after reset. The loss is
  // registered first, because it fans out to every ID.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= 1'b0;
      peer_lost_q <= 1'b0;
    end else begin
      live_q      <= 1'b1;
      peer_lost_q <= peer_lost_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q      <= '0;
      due_now_q  <= StampW'(1);
      cleanup_q  <= 1'b0;
      walk_row_q <= '0;
    end else begin
      now_q     <= now_q + 1'b1;
      due_now_q <= due_now_q + 1'b1;
      if (peer_lost_q && !cleanup_q) begin
        cleanup_q  <= 1'b1;
        walk_row_q <= '0;
      end else if (walk_step) begin
        walk_row_q <= walk_row_q + 1'b1;
        if (walk_row_q == SnpRowW'(SnpIdRows - 1)) begin
          cleanup_q <= 1'b0;
        end
      end
    end
  end

  assign walk_step = cleanup_q && die_rsp_room;
  assign cleanup_o = cleanup_q;
  assign reject    = reject_i || cleanup_q || peer_lost_q;

  // ===========================================================================
  // Die snoops
  // ===========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < SnpLanes; lane++) begin
      snp_ready_o[lane] = live_q && 32'(in_count) + lane < DieSnpInDepth;
    end
  end

  thc_in_trk_queue #(
      .Depth   (DieSnpInDepth),
      .Width   ($bits(fab_msg_t)),
      .InLanes (SnpLanes),
      .OutLanes(NumBanks)
  ) u_snp_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_i      (snp_valid_i & snp_ready_o),
      .push_data_i (snp_i),
      .head_valid_o(in_head_valid),
      .head_o      (in_head),
      .pop_i       (2'(in_pop[0]) + 2'(in_pop[1])),
      .count_o     (in_count)
  );

  // Lane 0 allocates in bank 0 unless that bank is full or its sweep record
  // is rewritten by a retry this cycle. Lane 1 takes the other bank.
  always_comb begin
    logic go;
    go           = 1'b1;
    in_alloc     = '0;
    in_reject    = '0;
    lane_bank[0] = !(id_avail[0] && !due_q[0]);
    lane_bank[1] = !lane_bank[0];
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      in_stream[lane] = ^in_head[lane].addr;
      if (in_head_valid[lane] && go) begin
        if (reject) begin
          in_reject[lane] = die_rsp_room;
        end else begin
          in_alloc[lane] = id_avail[lane_bank[lane]] && !due_q[lane_bank[lane]] &&
                           snp_room[in_stream[lane]];
        end
      end
      go = in_alloc[lane] || in_reject[lane];
    end
    in_pop = in_alloc | in_reject;
  end

  always_comb begin
    bank_alloc = '0;
    bank_lane  = '0;
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      if (in_alloc[lane]) begin
        bank_alloc[lane_bank[lane]] = 1'b1;
        bank_lane[lane_bank[lane]]  = 1'(lane);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q  <= '0;
      reject_q <= '0;
      hazard_q <= '0;
    end else begin
      alloc_q  <= in_alloc;
      reject_q <= in_reject;
      hazard_q <= bank_alloc;
    end
  end

  always_ff @(posedge clk_i) begin
    in_epoch_q <= epoch_i;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      hazard_row_q[bank] <= id_row[bank];
    end
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      alloc_row_q[lane]  <= id_row[lane_bank[lane]];
      alloc_bank_q[lane] <= lane_bank[lane];
      in_msg_q[lane]     <= in_head[lane];
      in_gen_q[lane]     <= !gen_q[lane_bank[lane]][id_row[lane_bank[lane]]];
      in_stream_q[lane]  <= in_stream[lane];
    end
  end

  // ===========================================================================
  // Answers from the peer
  // ===========================================================================

  // Lane 0 takes SNP_DATA and lane 1 SNP_RSP, each from one stream a cycle.
  // Lane 1 waits when both name the same bank of IDs. The answers are held
  // in a register and checked in the next cycle, which is the cycle that
  // counts as their arrival against the timer.
  assign dat_pick = unpack_rdat_valid_i[dat_pick_q] ? dat_pick_q : !dat_pick_q;
  assign rsp_pick = unpack_rsp_valid_i[rsp_pick_q][0] ? rsp_pick_q : !rsp_pick_q;

  always_comb begin
    logic room;
    room = live_q && !cleanup_q && die_rsp_room && die_dat_room && ack_room == '1;
    ans_valid[0] = unpack_rdat_valid_i[dat_pick];
    ans_msg[0] = unpack_rdat_i[dat_pick].msg;
    ans_stream[0] = dat_pick;
    ans_valid[1] = unpack_rsp_valid_i[rsp_pick][0];
    ans_msg[1] = unpack_rsp_i[rsp_pick][0];
    ans_stream[1] = rsp_pick;
    ans_take[0] = ans_valid[0] && room;
    ans_take[1]   = ans_valid[1] && room &&
                    !(ans_valid[0] && ans_msg[0].body.id_a[0] == ans_msg[1].body.id_a[0]);
  end

  always_comb begin
    unpack_rdat_ready_o             = '0;
    unpack_rdat_ready_o[dat_pick]   = ans_take[0];
    unpack_rsp_ready_o              = '0;
    unpack_rsp_ready_o[rsp_pick][0] = ans_take[1];
  end

  // Lane 0 holds data answers and lane 1 the others. An answer fits an ID
  // whose generation and epoch it carries.
  function automatic logic answer_fits(txn_msg_t msg, int unsigned lane, logic gen, epoch_t epoch);
    return msg.body.gen == gen && msg.body.epoch == epoch &&
        msg.mtype == ((lane == 0) ? MSG_SNP_DATA : MSG_SNP_RSP);
  endfunction

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      logic [SnpIdW-1:0] sid;
      logic              fits;
      logic              match;
      sid = held_msg_q[lane].body.id_a[SnpIdW-1:0];
      ans_bank[lane] = sid[0];
      ans_row[lane] = sid[SnpIdW-1:1];
      fits = answer_fits(
        held_msg_q[lane],
        lane,
        gen_q[ans_bank[lane]][ans_row[lane]],
        epoch_q[ans_bank[lane]][ans_row[lane]]
      );
      match = held_msg_q[lane].body.id_a[IdW-1:SnpIdW] == '0 &&
              active_q[ans_bank[lane]][ans_row[lane]] && fits;
      // an answer held when the walk starts is dropped, the walk closes its ID
      ans_accept[lane] = held_q[lane] && match && !cleanup_q;
      ans_stale[lane] = held_q[lane] && !match && !cleanup_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_pick_q <= 1'b0;
      rsp_pick_q <= 1'b0;
      held_q     <= '0;
      accept_q   <= '0;
      walk_q     <= '0;
    end else begin
      if (ans_valid[0]) begin
        dat_pick_q <= !dat_pick;
      end
      if (ans_valid[1]) begin
        rsp_pick_q <= !rsp_pick;
      end
      held_q   <= ans_take;
      accept_q <= ans_accept;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        walk_q[bank] <= walk_step && active_q[bank][walk_row_q];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    held_msg_q    <= ans_msg;
    held_stream_q <= ans_stream;
    held_line_q   <= unpack_rdat_i[dat_pick].data;
    ans_msg_q     <= held_msg_q;
    ans_stream_q  <= held_stream_q[0];
    ans_line_q    <= held_line_q;
  end

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      home_wdata[bank].addr = in_head[bank_lane[bank]].addr;
      home_wdata[bank].tag  = in_head[bank_lane[bank]].tag;
    end
  end

  // home record reads: answers, or the cleanup walk
  always_comb begin
    home_re    = '0;
    home_raddr = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (walk_step) begin
        home_re[bank]    = active_q[bank][walk_row_q];
        home_raddr[bank] = walk_row_q;
      end
    end
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (ans_accept[lane]) begin
        home_re[ans_bank[lane]]    = 1'b1;
        home_raddr[ans_bank[lane]] = ans_row[lane];
      end
    end
  end

  // ===========================================================================
  // Sweep
  // ===========================================================================

  // The first stage reads the issue time of one row in each bank, the second
  // compares it with the timeout, the third finds the ID due and the fourth
  // sends the retry. An answer checked in the cycle of the fourth stage wins.
  // The read starts one row ahead, so row 0 is at the due stage in the first
  // cycle after reset.

  // timer stage
  // A write in the cycle of the read is not seen by it, so its record is
  // forwarded. That stamp is exactly two cycles old at the due stage. The
  // time is counted here and compared with the timeout at the due stage.
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      logic forward;
      forward = write_q[bank] && write_row_q[bank] == timer_row_q;
      timer_rec[bank] = forward ? write_rec_q[bank] : sweep_rdata[bank];
      elapsed[bank] = forward ? StampW'(2) : due_now_q - sweep_rdata[bank].stamp;
    end
  end

  always_ff @(posedge clk_i) begin
    sweep_row_q <= timer_row_q;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      write_row_q[bank] <= sweep_waddr[bank];
      write_rec_q[bank] <= sweep_wdata[bank];
      elapsed_q[bank]   <= elapsed[bank];
      check_rec_q[bank] <= timer_rec[bank];
    end
  end

  // due stage
  // An ID allocated in the cycle of the timer stage has a stale record.
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      logic reused;
      reused = hazard_q[bank] && hazard_row_q[bank] == sweep_row_q;
      due[bank] = sweep_valid_q && active_q[bank][sweep_row_q] && !reused &&
                  check_rec_q[bank].retries != EpochW'(MaxRetries) &&
                  (expired_q[bank][sweep_row_q] || elapsed_q[bank] >= StampW'(cfg_timeout_i));
    end
  end

  // retry stage
  // A held answer is matched with the due row's registered generation and
  // epoch, not through ans_accept, to keep the lookup by the answer's row
  // off the path into the per-row epoch and expired bits.
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      answered[bank] = 1'b0;
      for (int unsigned lane = 0; lane < 2; lane++) begin
        logic fits;
        fits = answer_fits(held_msg_q[lane], lane, due_gen_q[bank], due_epoch_q[bank]);
        if (held_q[lane] && !cleanup_q && fits &&
            held_msg_q[lane].body.id_a == IdW'({due_row_q, 1'(bank)})) begin
          answered[bank] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      logic live;
      live       = due_q[bank] && active_q[bank][due_row_q] && !answered[bank] && !cleanup_q;
      fire[bank] = live && snp_room[due_rec_q[bank].stream];
      late[bank] = live && !snp_room[due_rec_q[bank].stream];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q       <= SnpRowW'(1);
      timer_row_q   <= '0;
      write_q       <= '0;
      sweep_valid_q <= 1'b0;
      due_q         <= '0;
      fire_q        <= '0;
    end else begin
      sweep_q       <= sweep_q + 1'b1;
      timer_row_q   <= sweep_q;
      write_q       <= sweep_we;
      sweep_valid_q <= !cleanup_q;
      due_q         <= due;
      fire_q        <= fire;
    end
  end

  // The generation and epoch of the row are read at the due stage, so the
  // retry stage compares a held answer with registers. Only an allocation
  // can write that row in the due cycle, and it clears due for the row.
  always_ff @(posedge clk_i) begin
    due_row_q <= sweep_row_q;
    due_rec_q <= check_rec_q;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      due_gen_q[bank]   <= gen_q[bank][sweep_row_q];
      due_epoch_q[bank] <= epoch_q[bank][sweep_row_q];
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      fire_msg_q[bank]            <= '0;
      fire_msg_q[bank].mtype      <= due_rec_q[bank].inv ? MSG_SNP_INV : MSG_SNP_SHARED;
      fire_msg_q[bank].body.id_a  <= IdW'({due_row_q, 1'(bank)});
      fire_msg_q[bank].body.gen   <= due_gen_q[bank];
      fire_msg_q[bank].body.epoch <= next_epoch[bank];
      fire_msg_q[bank].body.addr  <= due_rec_q[bank].addr;
      fire_stream_q[bank]         <= due_rec_q[bank].stream;
    end
  end

  // A retry never takes route's epoch. It takes the one after its snoop's
  // own, so an answer to an earlier send can no longer match.
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      next_epoch[bank] = due_epoch_q[bank] + 1'b1;
      spent[bank]      = due_rec_q[bank].retries == EpochW'(MaxRetries);
    end
  end

  // sweep record writes: allocation, or a retry
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      sweep_we[bank] = bank_alloc[bank] || fire[bank];
      sweep_waddr[bank] = fire[bank] ? due_row_q : id_row[bank];
      sweep_wdata[bank] = fire[bank] ?
      '{
          stamp: now_q,
          retries: due_rec_q[bank].retries + 1'b1,
          addr: due_rec_q[bank].addr,
          inv: due_rec_q[bank].inv,
          stream: due_rec_q[bank].stream
      }
      :
      '{
          stamp: now_q,
          retries: '0,
          addr: in_head[bank_lane[bank]].addr,
          inv: in_head[bank_lane[bank]].op == FOP_SNP_INV,
          stream: in_stream[bank_lane[bank]]
      };
    end
  end

  // ===========================================================================
  // ID state
  // ===========================================================================

  always_comb begin
    id_free = '0;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (ans_accept[lane]) begin
        id_free[ans_bank[lane]][ans_row[lane]] = 1'b1;
      end
    end
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (walk_step && active_q[bank][walk_row_q]) begin
        id_free[bank][walk_row_q] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= '0;
      gen_q     <= '1;
      expired_q <= '0;
      epoch_q   <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (bank_alloc[bank]) begin
          active_q[bank][id_row[bank]]  <= 1'b1;
          gen_q[bank][id_row[bank]]     <= !gen_q[bank][id_row[bank]];
          epoch_q[bank][id_row[bank]]   <= epoch_i;
          expired_q[bank][id_row[bank]] <= 1'b0;
        end
        if (fire[bank]) begin
          epoch_q[bank][due_row_q]   <= next_epoch[bank];
          expired_q[bank][due_row_q] <= 1'b0;
        end
        if (late[bank]) begin
          expired_q[bank][due_row_q] <= 1'b1;
        end
        for (int unsigned row = 0; row < SnpIdRows; row++) begin
          if (id_free[bank][row]) begin
            active_q[bank][row] <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // RAMs and free lists
  // ===========================================================================

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    thc_in_trk_free #(
        .Entries(SnpIdRows)
    ) u_free (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(1'b0),
        .avail_o(id_avail[bank]),
        .index_o(id_row[bank]),
        .take_i (bank_alloc[bank]),
        .free_i (id_free[bank]),
        .empty_o(id_empty[bank])
    );

    thc_ram_1r1w #(
        .Depth(SnpIdRows),
        .Width($bits(home_rec_t))
    ) u_home (
        .clk_i  (clk_i),
        .we_i   (bank_alloc[bank]),
        .waddr_i(id_row[bank]),
        .wdata_i(home_wdata[bank]),
        .re_i   (home_re[bank]),
        .raddr_i(home_raddr[bank]),
        .rdata_o(home_rdata[bank])
    );

    thc_ram_1r1w #(
        .Depth(SnpIdRows),
        .Width($bits(sweep_rec_t))
    ) u_sweep (
        .clk_i  (clk_i),
        .we_i   (sweep_we[bank]),
        .waddr_i(sweep_waddr[bank]),
        .wdata_i(sweep_wdata[bank]),
        .re_i   (1'b1),
        .raddr_i(sweep_q),
        .rdata_o(sweep_rdata[bank])
    );
  end

  thc_snp_retry_keep u_keep (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (keep_flush_i),
      .avail_o       (keep_avail_o),
      .line_o        (keep_line_o),
      .take_i        (keep_take_i),
      .write_i       (keep_write_i),
      .write_line_i  (keep_write_line_i),
      .write_data_i  (keep_write_data_i),
      .read_i        (keep_read_i),
      .read_line_i   (keep_read_line_i),
      .read_data_o   (keep_read_data_o),
      .release_i     (keep_release_i),
      .release_line_i(keep_release_line_i),
      .empty_o       (keep_empty_o)
  );

  // ===========================================================================
  // Output queues
  // ===========================================================================

  // snoops to the peer: new ones from stage 1 of the intake, retries from
  // the cycle after the fire
  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      snp_msg[lane]            = '0;
      snp_msg[lane].mtype      = in_msg_q[lane].op == FOP_SNP_INV ? MSG_SNP_INV : MSG_SNP_SHARED;
      snp_msg[lane].body.id_a  = IdW'({alloc_row_q[lane], alloc_bank_q[lane]});
      snp_msg[lane].body.gen   = in_gen_q[lane];
      snp_msg[lane].body.epoch = in_epoch_q;
      snp_msg[lane].body.addr  = in_msg_q[lane].addr;
      snp_msg[2+lane]          = fire_msg_q[lane];
    end
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      for (int unsigned lane = 0; lane < NumBanks; lane++) begin
        snp_push[stream][lane]   = alloc_q[lane] && in_stream_q[lane] == 1'(stream) && !cleanup_q;
        snp_push[stream][2+lane] = fire_q[lane] && fire_stream_q[lane] == 1'(stream) && !cleanup_q;
      end
      snp_room[stream] =
          room_for(32'(snp_count[stream]), $countones(snp_push[stream]), SnpOutDepth, SnpPush);
    end
  end

  // SNP_ACK for a data answer
  always_comb begin
    ack_msg           = '0;
    ack_msg.mtype     = MSG_SNP_ACK;
    ack_msg.body.id_a = ans_msg_q[0].body.id_a;
    ack_msg.body.gen  = ans_msg_q[0].body.gen;
    ack_msg.body.addr = ans_msg_q[0].body.addr;
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      ack_push[stream] = accept_q[0] && ans_stream_q == 1'(stream) && !cleanup_q;
      ack_room[stream] =
          room_for(32'(ack_count[stream]), 32'(ack_push[stream]) + 32'(held_q[0]), AckOutDepth, 1);
    end
  end

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_link
    logic [TxLanes-1:0] snp_valid;
    logic [TxLanes-1:0] ack_valid;

    thc_in_trk_queue #(
        .Depth   (SnpOutDepth),
        .Width   ($bits(txn_msg_t)),
        .InLanes (SnpPush),
        .OutLanes(TxLanes)
    ) u_snp_out (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (peer_lost_q),
        .push_i      (snp_push[stream]),
        .push_data_i (snp_msg),
        .head_valid_o(snp_valid),
        .head_o      (pack_snp_o[stream]),
        .pop_i       (pack_snp_ready_i[stream] ? 2'($countones(snp_valid)) : 2'd0),
        .count_o     (snp_count[stream])
    );

    thc_in_trk_queue #(
        .Depth   (AckOutDepth),
        .Width   ($bits(txn_msg_t)),
        .InLanes (1),
        .OutLanes(TxLanes)
    ) u_ack_out (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (peer_lost_q),
        .push_i      (ack_push[stream]),
        .push_data_i (ack_msg),
        .head_valid_o(ack_valid),
        .head_o      (pack_rsp_o[stream]),
        .pop_i       (pack_rsp_ready_i[stream] ? 2'($countones(ack_valid)) : 2'd0),
        .count_o     (ack_count[stream])
    );

    assign pack_snp_valid_o[stream] = snp_valid;
    assign pack_rsp_valid_o[stream] = ack_valid;
  end

  // answers to the homes
  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      // snoop refused at once
      die_rsp_push[lane]        = reject_q[lane];
      die_rsp_msg[lane]         = '0;
      die_rsp_msg[lane].op      = FOP_ERR;
      die_rsp_msg[lane].addr    = in_msg_q[lane].addr;
      die_rsp_msg[lane].tag     = in_msg_q[lane].tag;
      die_rsp_msg[lane].state   = ST_I;
      // open snoop closed by the walk
      die_rsp_push[2+lane]      = walk_q[lane];
      die_rsp_msg[2+lane]       = '0;
      die_rsp_msg[2+lane].op    = FOP_ERR;
      die_rsp_msg[2+lane].addr  = home_rdata[lane].addr;
      die_rsp_msg[2+lane].tag   = home_rdata[lane].tag;
      die_rsp_msg[2+lane].state = ST_I;
    end
    die_rsp_push[4]      = accept_q[1];
    die_rsp_msg[4]       = '0;
    die_rsp_msg[4].op    = FOP_SNP_RSP;
    die_rsp_msg[4].addr  = ans_msg_q[1].body.addr;
    die_rsp_msg[4].tag   = home_rdata[ans_msg_q[1].body.id_a[0]].tag;
    die_rsp_msg[4].state = ans_msg_q[1].body.state;
  end

  always_comb begin
    die_dat_msg           = '0;
    die_dat_msg.hdr.op    = FOP_SNP_DATA;
    die_dat_msg.hdr.addr  = ans_msg_q[0].body.addr;
    die_dat_msg.hdr.tag   = home_rdata[ans_msg_q[0].body.id_a[0]].tag;
    die_dat_msg.hdr.state = ans_msg_q[0].body.state;
    die_dat_msg.data      = ans_line_q;
  end

  assign die_rsp_room = room_for(
      32'(die_rsp_count), $countones(die_rsp_push) + 32'(held_q[1]), DieRspOutDepth, DieRspPush
  );
  assign die_dat_room = room_for(
      32'(die_dat_count), 32'(accept_q[0]) + 32'(held_q[0]), DieDatOutDepth, 1
  );

  thc_in_trk_b2d #(
      .Depth  (DieRspOutDepth),
      .Width  ($bits(fab_msg_t)),
      .InLanes(DieRspPush),
      .Lanes  (RspLanes)
  ) u_b2d_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (die_rsp_push),
      .push_data_i(die_rsp_msg),
      .valid_o    (b2d_rsp_valid_o),
      .data_o     (b2d_rsp_o),
      .ready_i    (b2d_rsp_ready_i),
      .count_o    (die_rsp_count)
  );

  thc_in_trk_b2d #(
      .Depth  (DieDatOutDepth),
      .Width  ($bits(fab_dat_t)),
      .InLanes(1),
      .Lanes  (DatLanes)
  ) u_b2d_dat (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (accept_q[0]),
      .push_data_i(die_dat_msg),
      .valid_o    (b2d_dat_valid_o),
      .data_o     (b2d_dat_o),
      .ready_i    (b2d_dat_ready_i),
      .count_o    (die_dat_count)
  );

  // ===========================================================================
  // Status, counts and errors
  // ===========================================================================

  // An ID is old from the first epoch change after its last send until it
  // is sent again or freed. Its own epoch no longer follows route's.
  assign epoch_moved = epoch_i != route_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_epoch_q <= '0;
      old_q         <= '0;
    end else begin
      route_epoch_q <= epoch_i;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        for (int unsigned row = 0; row < SnpIdRows; row++) begin
          if (epoch_moved) begin
            old_q[bank][row] <= 1'b1;
          end
          if ((bank_alloc[bank] && id_row[bank] == SnpRowW'(row)) ||
              (fire[bank] && due_row_q == SnpRowW'(row))) begin
            old_q[bank][row] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      for (int unsigned row = 0; row < SnpIdRows; row++) begin
        old_bits[row*NumBanks+bank] = active_q[bank][row] && old_q[bank][row];
      end
    end
  end

  thc_in_trk_count #(
      .Bits(SnpIds)
  ) u_old (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (old_bits),
      .count_o(old_count_o)
  );

  assign old_open_o = old_count_o != '0;
  assign empty_o    = &id_empty;

  always_comb begin
    retry_count = '0;
    stale_count = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (fire[bank]) begin
        retry_count[stream_plane_i[due_rec_q[bank].stream]] += 2'd1;
      end
    end
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (ans_stale[lane]) begin
        stale_count[stream_plane_i[held_stream_q[lane]]] += 2'd1;
      end
    end
  end

  always_comb begin
    stale_any  = |ans_stale;
    stale_info = '0;
    for (int lane = 1; lane >= 0; lane--) begin
      if (ans_stale[lane]) begin
        stale_info.plane      = stream_plane_i[held_stream_q[lane]];
        stale_info.stream     = held_stream_q[lane];
        stale_info.mtype      = held_msg_q[lane].mtype;
        stale_info.ctx[7:0]   = held_msg_q[lane].body.id_a[7:0];
        stale_info.ctx[8]     = held_msg_q[lane].body.gen;
        stale_info.ctx[19:16] = held_msg_q[lane].body.epoch;
      end
    end
    timeout_any  = |fire;
    timeout_info = '0;
    for (int bank = NumBanks - 1; bank >= 0; bank--) begin
      if (fire[bank]) begin
        timeout_info.stream          = due_rec_q[bank].stream;
        timeout_info.ctx[SnpIdW-1:0] = {due_row_q, 1'(bank)};
        timeout_info.ctx[8]          = gen_q[bank][due_row_q];
        timeout_info.ctx[19:16]      = next_epoch[bank];
      end
    end
  end

  // counts and errors leave through registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_count_o <= '0;
      stale_count_o <= '0;
      err_stale_o   <= 1'b0;
      err_timeout_o <= 1'b0;
    end else begin
      retry_count_o <= retry_count;
      stale_count_o <= stale_count;
      err_stale_o   <= stale_any;
      err_timeout_o <= timeout_any;
    end
  end

  always_ff @(posedge clk_i) begin
    err_stale_info_o   <= stale_info;
    err_timeout_info_o <= timeout_info;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `THC_ASSERT(snp_retry_alloc_free, bank_alloc[0] |-> !active_q[0][id_row[0]], clk_i, rst_ni)
  `THC_ASSERT(snp_retry_no_alloc_on_retry_write,
              !(bank_alloc[0] && fire[0]) && !(bank_alloc[1] && fire[1]), clk_i, rst_ni)
  `THC_ASSERT(snp_retry_retry_bound, (fire & spent) == '0, clk_i, rst_ni)
  `THC_ASSERT(snp_retry_answer_banks, &ans_accept |-> ans_bank[0] != ans_bank[1], clk_i, rst_ni)

  // due row registers and the retry stage answer match
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_check
    logic accepted;
    assign accepted = (ans_accept[0] && ans_bank[0] == 1'(bank) && ans_row[0] == due_row_q) ||
                      (ans_accept[1] && ans_bank[1] == 1'(bank) && ans_row[1] == due_row_q);

    `THC_ASSERT(snp_retry_due_regs,
                due_q[bank] |-> due_gen_q[bank] == gen_q[bank][due_row_q] &&
                due_epoch_q[bank] == epoch_q[bank][due_row_q],
                clk_i, rst_ni)
    `THC_ASSERT(snp_retry_due_answered,
                due_q[bank] && active_q[bank][due_row_q] |-> answered[bank] == accepted, clk_i,
                rst_ni)
  end
  `THC_ASSERT_KNOWN(snp_retry_valid_known, {snp_valid_i, unpack_rsp_valid_i, unpack_rdat_valid_i,
                                            peer_lost_i, reject_i}, clk_i, rst_ni)

endmodule
