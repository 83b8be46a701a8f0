// =============================================================================
// thc_snp_retry.sv : outstanding local snoops to the peer, timers, retry
// =============================================================================

`include "thc_assert.svh"

// Snoop ID s is {stream, row, half}. Each stream allocates from its own two
// banks, and a sweep reads one row of every bank a cycle, so each ID is
// checked every SnpIds/4 cycles.
module thc_snp_retry
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
  import thc_snp_retry_pkg::*;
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

  // per ID in flops
  logic       [   SnpBanks-1:0][SnpBankRows-1:0] active_q;
  logic       [   SnpBanks-1:0][SnpBankRows-1:0] gen_q;
  logic       [   SnpBanks-1:0][SnpBankRows-1:0] expired_q;
  epoch_t     [   SnpBanks-1:0][SnpBankRows-1:0] epoch_q;
  logic       [   SnpBanks-1:0][SnpBankRows-1:0] old_q;
  logic       [   SnpBanks-1:0][SnpBankRows-1:0] id_free;
  logic       [   SnpBanks-1:0]                  id_avail;
  logic       [   SnpBanks-1:0][SnpBankRowW-1:0] id_row;
  logic       [   SnpBanks-1:0]                  id_empty;
  epoch_t                                        route_epoch_q;
  logic                                          epoch_moved;

  // cleanup
  logic                                          live_q;
  logic                                          peer_lost_q;
  logic                                          cleanup_q;
  logic                                          walking_q;
  logic                                          quiet;
  logic                                          link_empty;
  logic                                          walk_step;
  logic       [SnpBankRowW-1:0]                  walk_row_q;
  logic       [   SnpBanks-1:0]                  walk_q;
  logic                                          reject;

  // intake
  logic       [   SnpBanks-1:0]                  bank_alloc;
  logic       [   SnpBanks-1:0]                  commit;
  logic       [   SnpBanks-1:0][SnpBankRowW-1:0] commit_row;
  fab_msg_t   [ NumStreams-1:0]                  commit_head;
  epoch_t                                        commit_epoch;
  logic       [ NumStreams-1:0]                  new_valid;
  txn_msg_t   [ NumStreams-1:0]                  new_msg;
  logic       [ NumStreams-1:0]                  refuse_valid;
  fab_msg_t   [ NumStreams-1:0]                  refuse_msg;

  // answers from the peer
  logic                                          ans_room;
  logic       [            1:0]                  held_q;
  txn_msg_t   [            1:0]                  held_msg_q;
  logic       [            1:0]                  held_stream_q;
  logic       [            1:0]                  ans_accept;
  logic       [            1:0]                  ans_stale;
  logic       [            1:0][   SnpBankW-1:0] ans_bank;
  logic       [            1:0][SnpBankRowW-1:0] ans_row;
  logic       [            1:0]                  ans_take;
  logic       [            1:0][   SnpBankW-1:0] take_bank;
  logic       [            1:0][SnpBankRowW-1:0] take_row;
  line_data_t                                    held_line_q;
  logic                                          ack_q;
  txn_msg_t                                      ack_msg_q;
  logic                                          ack_stream_q;

  // home records
  logic       [   SnpBanks-1:0]                  home_re;
  logic       [   SnpBanks-1:0][SnpBankRowW-1:0] home_raddr;
  home_rec_t  [   SnpBanks-1:0]                  home_rdata;
  home_rec_t  [   SnpBanks-1:0]                  home_wdata;

  // sweep
  logic       [   SnpBanks-1:0]                  due_next;
  logic       [   SnpBanks-1:0]                  due_q;
  logic       [   SnpBanks-1:0]                  answered;
  logic       [   SnpBanks-1:0]                  rewritten;
  logic       [   SnpBanks-1:0]                  fire;
  logic       [   SnpBanks-1:0]                  late;
  logic       [   SnpBanks-1:0][SnpBankRowW-1:0] due_row_q;
  epoch_t     [   SnpBanks-1:0]                  next_epoch;
  logic       [ NumStreams-1:0]                  retry_valid;
  txn_msg_t   [ NumStreams-1:0]                  retry_msg;

  // output queues
  logic       [ NumStreams-1:0]                  snp_room;
  logic                                          die_rsp_room;
  logic                                          die_dat_room;

  // status
  logic       [     SnpIds-1:0]                  old_bits;
  logic       [  NumPlanes-1:0][            1:0] retry_count;
  logic       [  NumPlanes-1:0][            1:0] stale_count;
  logic                                          stale_any;
  err_info_t                                     stale_info;
  logic                                          timeout_any;
  err_info_t                                     timeout_info;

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

  // The cleanup ends after the walk once no answer, SNP_ACK, retry or walk
  // closure is left in the pipeline and the link queues are empty.
  assign quiet = !walking_q && held_q == '0 && !ack_q && walk_q == '0 &&
      retry_valid == '0 && new_valid == '0 && link_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cleanup_q  <= 1'b0;
      walking_q  <= 1'b0;
      walk_row_q <= '0;
      walk_q     <= '0;
    end else begin
      if (peer_lost_q && !cleanup_q) begin
        cleanup_q  <= 1'b1;
        walking_q  <= 1'b1;
        walk_row_q <= '0;
      end else if (walk_step) begin
        walk_row_q <= walk_row_q + 1'b1;
        if (walk_row_q == SnpBankRowW'(SnpBankRows - 1)) begin
          walking_q <= 1'b0;
        end
      end else if (cleanup_q && quiet) begin
        cleanup_q <= 1'b0;
      end
      for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
        walk_q[bank] <= walk_step && active_q[bank][walk_row_q];
      end
    end
  end

  assign walk_step = walking_q && die_rsp_room;
  assign cleanup_o = cleanup_q;
  assign reject    = reject_i || cleanup_q || peer_lost_q;

  // ===========================================================================
  // Die snoops, answers, sweep and queues
  // ===========================================================================

  thc_snp_retry_intake u_intake (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .live_i        (live_q),
      .reject_i      (reject),
      .epoch_i       (epoch_i),
      .snp_valid_i   (snp_valid_i),
      .snp_i         (snp_i),
      .snp_ready_o   (snp_ready_o),
      .id_avail_i    (id_avail),
      .id_row_i      (id_row),
      .gen_i         (gen_q),
      .retry_next_i  (due_next),
      .snp_room_i    (snp_room),
      .die_rsp_room_i(die_rsp_room),
      .bank_alloc_o  (bank_alloc),
      .commit_o      (commit),
      .commit_row_o  (commit_row),
      .commit_head_o (commit_head),
      .commit_epoch_o(commit_epoch),
      .new_valid_o   (new_valid),
      .new_msg_o     (new_msg),
      .refuse_valid_o(refuse_valid),
      .refuse_msg_o  (refuse_msg)
  );

  assign ans_room = live_q && !cleanup_q && die_rsp_room && die_dat_room;

  thc_snp_retry_answer u_answer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .room_i             (ans_room),
      .cleanup_i          (cleanup_q),
      .unpack_rsp_valid_i (unpack_rsp_valid_i),
      .unpack_rsp_i       (unpack_rsp_i),
      .unpack_rsp_ready_o (unpack_rsp_ready_o),
      .unpack_rdat_valid_i(unpack_rdat_valid_i),
      .unpack_rdat_i      (unpack_rdat_i),
      .unpack_rdat_ready_o(unpack_rdat_ready_o),
      .take_o             (ans_take),
      .take_bank_o        (take_bank),
      .take_row_o         (take_row),
      .commit_i           (commit),
      .commit_row_i       (commit_row),
      .active_i           (active_q),
      .gen_i              (gen_q),
      .epoch_i            (epoch_q),
      .held_o             (held_q),
      .held_msg_o         (held_msg_q),
      .held_stream_o      (held_stream_q),
      .accept_o           (ans_accept),
      .stale_o            (ans_stale),
      .bank_o             (ans_bank),
      .row_o              (ans_row),
      .held_line_o        (held_line_q),
      .ack_o              (ack_q),
      .ack_msg_o          (ack_msg_q),
      .ack_stream_o       (ack_stream_q)
  );

  thc_snp_retry_sweep u_sweep (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cleanup_i    (cleanup_q),
      .cfg_timeout_i(cfg_timeout_i),
      .commit_i     (commit),
      .commit_row_i (commit_row),
      .commit_head_i(commit_head),
      .active_i     (active_q),
      .gen_i        (gen_q),
      .epoch_i      (epoch_q),
      .expired_i    (expired_q),
      .held_i       (held_q),
      .held_msg_i   (held_msg_q),
      .snp_room_i   (snp_room),
      .due_next_o   (due_next),
      .due_o        (due_q),
      .answered_o   (answered),
      .rewritten_o  (rewritten),
      .fire_o       (fire),
      .late_o       (late),
      .due_row_o    (due_row_q),
      .next_epoch_o (next_epoch),
      .retry_valid_o(retry_valid),
      .retry_msg_o  (retry_msg)
  );

  thc_snp_retry_out u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (peer_lost_q),
      .cleanup_i       (cleanup_q),
      .link_empty_o    (link_empty),
      .new_valid_i     (new_valid),
      .new_msg_i       (new_msg),
      .retry_valid_i   (retry_valid),
      .retry_msg_i     (retry_msg),
      .held_i          (held_q),
      .held_msg_i      (held_msg_q),
      .held_line_i     (held_line_q),
      .accept_i        (ans_accept),
      .ack_i           (ack_q),
      .ack_msg_i       (ack_msg_q),
      .ack_stream_i    (ack_stream_q),
      .refuse_valid_i  (refuse_valid),
      .refuse_msg_i    (refuse_msg),
      .walk_i          (walk_q),
      .home_i          (home_rdata),
      .snp_room_o      (snp_room),
      .die_rsp_room_o  (die_rsp_room),
      .die_dat_room_o  (die_dat_room),
      .pack_snp_valid_o(pack_snp_valid_o),
      .pack_snp_o      (pack_snp_o),
      .pack_snp_ready_i(pack_snp_ready_i),
      .pack_rsp_valid_o(pack_rsp_valid_o),
      .pack_rsp_o      (pack_rsp_o),
      .pack_rsp_ready_i(pack_rsp_ready_i),
      .b2d_rsp_valid_o (b2d_rsp_valid_o),
      .b2d_rsp_o       (b2d_rsp_o),
      .b2d_rsp_ready_i (b2d_rsp_ready_i),
      .b2d_dat_valid_o (b2d_dat_valid_o),
      .b2d_dat_o       (b2d_dat_o),
      .b2d_dat_ready_i (b2d_dat_ready_i)
  );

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
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      if (walk_step && active_q[bank][walk_row_q]) begin
        id_free[bank][walk_row_q] = 1'b1;
      end
    end
  end

  // A new ID takes its state in the commit cycle, one cycle after it leaves
  // the free list, to keep the die snoop path off the per-row enables. Its
  // snoop leaves in that cycle, so no answer to it can be checked before.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= '0;
      gen_q     <= '1;
      expired_q <= '0;
      epoch_q   <= '0;
    end else begin
      for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
        if (commit[bank]) begin
          active_q[bank][commit_row[bank]]  <= 1'b1;
          gen_q[bank][commit_row[bank]]     <= !gen_q[bank][commit_row[bank]];
          epoch_q[bank][commit_row[bank]]   <= commit_epoch;
          expired_q[bank][commit_row[bank]] <= 1'b0;
        end
        if (fire[bank]) begin
          epoch_q[bank][due_row_q[bank]]   <= next_epoch[bank];
          expired_q[bank][due_row_q[bank]] <= 1'b0;
        end
        if (late[bank]) begin
          expired_q[bank][due_row_q[bank]] <= 1'b1;
        end
        for (int unsigned row = 0; row < SnpBankRows; row++) begin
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

  always_comb begin
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      home_wdata[bank].addr = commit_head[bank/2].addr;
      home_wdata[bank].tag  = commit_head[bank/2].tag;
    end
  end

  // Home record reads: answers, or the cleanup walk. Every answer reads its
  // ID's record in its take cycle, so the read waits for none of the checks
  // of the accept, and only an accepted answer uses it in its check cycle.
  // The two answers taken in a cycle name different banks, and no answer is
  // taken in the cleanup.
  always_comb begin
    home_re    = '0;
    home_raddr = '0;
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      if (walk_step) begin
        home_re[bank]    = active_q[bank][walk_row_q];
        home_raddr[bank] = walk_row_q;
      end
    end
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (ans_take[lane]) begin
        home_re[take_bank[lane]]    = 1'b1;
        home_raddr[take_bank[lane]] = take_row[lane];
      end
    end
  end

  for (genvar bank = 0; bank < SnpBanks; bank++) begin : g_bank
    thc_in_trk_free #(
        .Entries(SnpBankRows)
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
        .Depth(SnpBankRows),
        .Width($bits(home_rec_t))
    ) u_home (
        .clk_i  (clk_i),
        .we_i   (commit[bank]),
        .waddr_i(commit_row[bank]),
        .wdata_i(home_wdata[bank]),
        .re_i   (home_re[bank]),
        .raddr_i(home_raddr[bank]),
        .rdata_o(home_rdata[bank])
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
  // Status, counts and errors
  // ===========================================================================

  // An ID is old from the first epoch change after its last send until it
  // is sent again or freed. Its own epoch no longer follows route's. A new
  // ID carries the epoch of its allocation cycle, so it is old at once when
  // the epoch moves in its commit cycle.
  assign epoch_moved = epoch_i != route_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_epoch_q <= '0;
      old_q         <= '0;
    end else begin
      route_epoch_q <= epoch_i;
      for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
        for (int unsigned row = 0; row < SnpBankRows; row++) begin
          if (epoch_moved) begin
            old_q[bank][row] <= 1'b1;
          end
          if (fire[bank] && due_row_q[bank] == SnpBankRowW'(row)) begin
            old_q[bank][row] <= 1'b0;
          end
          if (commit[bank] && commit_row[bank] == SnpBankRowW'(row)) begin
            old_q[bank][row] <= epoch_moved;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      for (int unsigned row = 0; row < SnpBankRows; row++) begin
        old_bits[snp_id(SnpBankW'(bank), SnpBankRowW'(row))] = active_q[bank][row] &&
            old_q[bank][row];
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
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      if (fire[bank]) begin
        retry_count[stream_plane_i[bank/2]] += 2'd1;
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
    for (int bank = SnpBanks - 1; bank >= 0; bank--) begin
      if (fire[bank]) begin
        timeout_info.stream          = 1'(bank / 2);
        timeout_info.ctx[SnpIdW-1:0] = snp_id(SnpBankW'(bank), due_row_q[bank]);
        timeout_info.ctx[8]          = gen_q[bank][due_row_q[bank]];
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

  // the due row's answer check in the sweep agrees with the answer lookup
  for (genvar bank = 0; bank < SnpBanks; bank++) begin : g_check
    logic [1:0] hit;
    logic [1:0] used;
    logic       accepted;
    logic       old_read_q;
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      assign hit[lane] = ans_accept[lane] && ans_bank[lane] == SnpBankW'(bank) &&
                         ans_row[lane] == due_row_q[bank];
      assign used[lane] = ans_accept[lane] && ans_bank[lane] == SnpBankW'(bank);
    end
    assign accepted = |hit;

    // a home record read in the commit cycle of its row is never used
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        old_read_q <= 1'b0;
      end else begin
        old_read_q <= home_re[bank] && commit[bank] && home_raddr[bank] == commit_row[bank];
      end
    end

    `THC_ASSERT(snp_retry_old_record_unused, old_read_q |-> used == '0 && !walk_q[bank], clk_i,
                rst_ni)

    `THC_ASSERT(snp_retry_alloc_free, bank_alloc[bank] |-> !active_q[bank][id_row[bank]], clk_i,
                rst_ni)
    `THC_ASSERT(snp_retry_commit_free, commit[bank] |-> !active_q[bank][commit_row[bank]], clk_i,
                rst_ni)
    `THC_ASSERT(snp_retry_commit_not_retired, commit[bank] |-> !id_free[bank][commit_row[bank]],
                clk_i, rst_ni)
    `THC_ASSERT(snp_retry_due_answered,
                due_q[bank] && !rewritten[bank] && active_q[bank][due_row_q[bank]] |->
                answered[bank] == accepted,
                clk_i, rst_ni)
  end
  `THC_ASSERT(snp_retry_one_retry_per_stream, !(fire[0] && fire[1]) && !(fire[2] && fire[3]),
              clk_i, rst_ni)
  `THC_ASSERT(snp_retry_held_banks, &held_q |-> ans_bank[0] != ans_bank[1], clk_i, rst_ni)
  `THC_ASSERT(snp_retry_cleanup_ends_quiet,
              $fell(cleanup_q) |-> link_empty && held_q == '0 && !ack_q && active_q == '0, clk_i,
              rst_ni)
  `THC_ASSERT(snp_retry_no_accept_in_cleanup, cleanup_q |-> ans_accept == '0, clk_i, rst_ni)
  `THC_ASSERT(snp_retry_take_not_walk, ans_take != '0 |-> !walk_step, clk_i, rst_ni)
  `THC_ASSERT(snp_retry_commit_not_walk, commit != '0 |-> !walk_step && !cleanup_q, clk_i, rst_ni)
  `THC_ASSERT_KNOWN(snp_retry_valid_known, {peer_lost_i, reject_i}, clk_i, rst_ni)

endmodule
