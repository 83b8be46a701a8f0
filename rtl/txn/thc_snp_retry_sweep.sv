// =============================================================================
// thc_snp_retry_sweep.sv : issue times, expiry wheel and retries
// =============================================================================

`include "thc_assert.svh"

// The sweep reads the issue time of one row in each bank a cycle. The timer
// stage counts the time since issue, and the due stage either places the ID
// in its bank's wheel, when its expiry falls before the next visit, or finds
// it due, when the expiry has passed. The wheel hands each placed ID back at
// the due stage in the cycle before its expiry, and the retry stage sends the
// retry exactly SNP_TIMEOUT + 1 cycles after the issue. An answer checked in
// the cycle of the retry stage wins. The read starts one row ahead, so row 0
// is at the due stage in the first cycle after reset. A new ID's record is
// written in its commit cycle, one cycle after the allocation, with the
// allocation cycle as its issue time.
module thc_snp_retry_sweep
  import thc_pkg::*;
  import thc_txn_pkg::*;
  import thc_in_trk_pkg::*;
  import thc_snp_retry_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       cleanup_i,
    input  logic     [  TimeoutW-1:0]                  cfg_timeout_i,
    // commit of new IDs
    input  logic     [  SnpBanks-1:0]                  commit_i,
    input  logic     [  SnpBanks-1:0][SnpBankRowW-1:0] commit_row_i,
    input  fab_msg_t [NumStreams-1:0]                  commit_head_i,
    // ID state
    input  logic     [  SnpBanks-1:0][SnpBankRows-1:0] active_i,
    input  logic     [  SnpBanks-1:0][SnpBankRows-1:0] gen_i,
    input  epoch_t   [  SnpBanks-1:0][SnpBankRows-1:0] epoch_i,
    input  logic     [  SnpBanks-1:0][SnpBankRows-1:0] expired_i,
    // answers in their check cycle
    input  logic     [           1:0]                  held_i,
    input  txn_msg_t [           1:0]                  held_msg_i,
    input  logic     [NumStreams-1:0]                  snp_room_i,
    // retry stage, and its banks one cycle ahead
    output logic     [  SnpBanks-1:0]                  due_next_o,
    output logic     [  SnpBanks-1:0]                  due_o,
    output logic     [  SnpBanks-1:0]                  answered_o,
    output logic     [  SnpBanks-1:0]                  rewritten_o,
    output logic     [  SnpBanks-1:0]                  fire_o,
    output logic     [  SnpBanks-1:0]                  late_o,
    output logic     [  SnpBanks-1:0][SnpBankRowW-1:0] due_row_o,
    output epoch_t   [  SnpBanks-1:0]                  next_epoch_o,
    // one cycle later
    output logic     [NumStreams-1:0]                  retry_valid_o,
    output txn_msg_t [NumStreams-1:0]                  retry_msg_o
);

  localparam int unsigned SlotW = $clog2(SnpBankRows);

  // time
  logic       [     StampW-1:0]                  now_q;
  logic       [     StampW-1:0]                  prev_q;
  logic       [     StampW-1:0]                  due_step_q;
  logic       [      SlotW-1:0]                  slot_step_q;
  logic       [      SlotW-1:0]                  slot_fwd_q;
  logic       [SnpBankRows-1:0]                  ring_q;
  logic       [     StampW-1:0]                  due_base_q;
  logic                                          due_fwd_q;
  logic       [     StampW-1:0]                  expect_q;
  logic                                          window_fwd_q;
  logic       [      SlotW-1:0]                  slot_aged_q;
  logic                                          due_aged_q;
  logic                                          window_aged_q;

  // sweep
  logic       [SnpBankRowW-1:0]                  sweep_q;
  sweep_rec_t [   SnpBanks-1:0]                  sweep_rdata;
  logic       [SnpBankRowW-1:0]                  timer_row_q;
  logic       [   SnpBanks-1:0]                  write_q;
  logic       [   SnpBanks-1:0]                  write_new_q;
  logic       [   SnpBanks-1:0][SnpBankRowW-1:0] write_row_q;
  sweep_rec_t [   SnpBanks-1:0]                  write_rec_q;
  sweep_rec_t [   SnpBanks-1:0]                  commit_rec;
  sweep_rec_t [   SnpBanks-1:0]                  timer_rec;
  logic       [   SnpBanks-1:0]                  fresh;
  logic       [   SnpBanks-1:0]                  written;
  logic       [   SnpBanks-1:0]                  aged;
  logic       [   SnpBanks-1:0]                  overdue;
  logic       [   SnpBanks-1:0][     StampW-1:0] to_due;
  logic       [   SnpBanks-1:0]                  window;
  logic       [   SnpBanks-1:0]                  overdue_q;
  logic       [   SnpBanks-1:0]                  window_q;
  logic       [   SnpBanks-1:0][      SlotW-1:0] slot_q;
  logic       [   SnpBanks-1:0][      SlotW-1:0] slot;
  sweep_rec_t [   SnpBanks-1:0]                  check_rec_q;
  logic       [   SnpBanks-1:0]                  hazard_q;
  logic       [   SnpBanks-1:0][SnpBankRowW-1:0] hazard_row_q;
  logic                                          sweep_valid_q;
  logic       [SnpBankRowW-1:0]                  sweep_row_q;
  logic       [   SnpBanks-1:0]                  open;
  logic       [   SnpBanks-1:0]                  place;

  // wheel
  logic       [   SnpBanks-1:0]                  pick_valid;
  logic       [   SnpBanks-1:0][SnpBankRowW-1:0] pick_row;
  logic       [   SnpBanks-1:0]                  pick_valid_q;
  logic       [   SnpBanks-1:0][SnpBankRowW-1:0] pick_row_q;
  sweep_rec_t [   SnpBanks-1:0]                  pick_rdata;
  sweep_rec_t [   SnpBanks-1:0]                  pick_rec;
  logic       [   SnpBanks-1:0]                  expiring;

  // due and retry stages
  logic       [   SnpBanks-1:0]                  due;
  logic       [   SnpBanks-1:0][SnpBankRowW-1:0] due_row;
  logic       [   SnpBanks-1:0]                  due_q;
  logic       [   SnpBanks-1:0]                  wheel_q;
  logic       [   SnpBanks-1:0][SnpBankRowW-1:0] due_row_q;
  sweep_rec_t [   SnpBanks-1:0]                  due_rec_q;
  logic       [   SnpBanks-1:0]                  due_gen_q;
  epoch_t     [   SnpBanks-1:0]                  due_epoch_q;
  logic       [   SnpBanks-1:0]                  answered;
  logic       [   SnpBanks-1:0]                  rewritten;
  logic       [   SnpBanks-1:0]                  live;
  logic       [ NumStreams-1:0]                  clash;
  logic       [ NumStreams-1:0]                  turn_q;
  logic       [   SnpBanks-1:0]                  fire;
  logic       [   SnpBanks-1:0]                  late;
  logic       [   SnpBanks-1:0]                  fire_q;
  txn_msg_t   [   SnpBanks-1:0]                  fire_msg_q;
  epoch_t     [   SnpBanks-1:0]                  next_epoch;
  logic       [   SnpBanks-1:0]                  spent;
  logic       [   SnpBanks-1:0]                  sweep_we;
  sweep_rec_t [   SnpBanks-1:0]                  sweep_wdata;
  logic       [   SnpBanks-1:0][SnpBankRowW-1:0] sweep_waddr;

  // ===========================================================================
  // Time
  // ===========================================================================

  // At the timer stage now_q is the cycle before the due stage D, and
  // due_base_q is D - T. An ID issued in cycle A is T - (D - A) cycles from
  // being due, which is the stamp less due_base_q. It expires in cycle
  // A + T + 1 and is picked from the wheel in cycle A + T - 1, so from slot
  // A + T - 1 of the one-hot pointer ring_q, which follows now_q. expect_q is
  // the issue time of an ID whose expiry is the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q         <= '0;
      prev_q        <= '0;
      ring_q        <= SnpBankRows'(1);
      due_step_q    <= '0;
      due_base_q    <= '0;
      expect_q      <= '0;
      slot_step_q   <= '0;
      slot_fwd_q    <= '0;
      due_fwd_q     <= 1'b0;
      window_fwd_q  <= 1'b0;
      slot_aged_q   <= '0;
      due_aged_q    <= 1'b0;
      window_aged_q <= 1'b0;
    end else begin
      now_q <= now_q + 1'b1;
      prev_q <= now_q;
      ring_q <= {ring_q[SnpBankRows-2:0], ring_q[SnpBankRows-1]};
      due_step_q <= StampW'(2) - StampW'(cfg_timeout_i);
      due_base_q <= now_q + due_step_q;
      expect_q <= due_base_q;
      slot_step_q <= SlotW'(cfg_timeout_i) - 1'b1;
      slot_fwd_q <= SlotW'(now_q) + slot_step_q;
      due_fwd_q <= cfg_timeout_i <= TimeoutW'(2);
      window_fwd_q <= cfg_timeout_i >= TimeoutW'(4) && cfg_timeout_i <= TimeoutW'(SnpBankRows + 3);
      slot_aged_q <= SlotW'(prev_q) + slot_step_q;
      due_aged_q <= cfg_timeout_i <= TimeoutW'(3);
      window_aged_q <= cfg_timeout_i >= TimeoutW'(5) && cfg_timeout_i <= TimeoutW'(SnpBankRows + 4);
    end
  end

  // ===========================================================================
  // Issue times
  // ===========================================================================

  // Sweep record writes: a new ID in its commit cycle, or a retry. A new ID
  // was issued in the cycle before its commit.
  always_comb begin
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      commit_rec[bank] = '{
          stamp: prev_q,
          retries: '0,
          addr: commit_head_i[bank/2].addr,
          inv: commit_head_i[bank/2].op == FOP_SNP_INV,
          stream: 1'(bank / 2)
      };
      sweep_we[bank] = commit_i[bank] || fire[bank];
      sweep_waddr[bank] = fire[bank] ? due_row_q[bank] : commit_row_i[bank];
      sweep_wdata[bank] = fire[bank] ?
      '{
          stamp: now_q,
          retries: due_rec_q[bank].retries + 1'b1,
          addr: due_rec_q[bank].addr,
          inv: due_rec_q[bank].inv,
          stream: due_rec_q[bank].stream
      }
      : commit_rec[bank];
    end
  end

  // The second copy of the records gives the wheel its own read port.
  for (genvar bank = 0; bank < SnpBanks; bank++) begin : g_bank
    thc_ram_1r1w #(
        .Depth(SnpBankRows),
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

    thc_ram_1r1w #(
        .Depth(SnpBankRows),
        .Width($bits(sweep_rec_t))
    ) u_pick (
        .clk_i  (clk_i),
        .we_i   (sweep_we[bank]),
        .waddr_i(sweep_waddr[bank]),
        .wdata_i(sweep_wdata[bank]),
        .re_i   (1'b1),
        .raddr_i(pick_row[bank]),
        .rdata_o(pick_rdata[bank])
    );

    thc_snp_retry_wheel #(
        .Slots(SnpBankRows),
        .RowW (SnpBankRowW)
    ) u_wheel (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .now_i       (ring_q),
        .insert_i    (place[bank]),
        .slot_i      (slot_q[bank]),
        .row_i       (sweep_row_q),
        .pick_valid_o(pick_valid[bank]),
        .pick_row_o  (pick_row[bank])
    );
  end

  // ===========================================================================
  // Timer stage
  // ===========================================================================

  // A write in the cycle of the read is not seen by it, so its record is
  // forwarded, and so is a new ID committed in the timer cycle. A retry
  // written in the read cycle and a new ID committed in the timer cycle were
  // issued in the cycle before the timer stage, so their stamps are exactly
  // two cycles old at the due stage. A new ID committed in the read cycle is
  // one cycle older. An ID is overdue when it is no cycles from being due,
  // which holds while its time since issue stays below T + 2^20. It is placed
  // in the wheel when its pick is 1 to SnpIds/4 cycles after the due stage,
  // 2 to SnpIds/4 + 1 from being due. Both compare to_due with constants
  // only. The figures of a forwarded record are formed a cycle ahead from
  // its age alone, so no forwarding mux stands in front of the subtraction.
  always_comb begin
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      logic fast;
      fresh[bank] = commit_i[bank] && commit_row_i[bank] == timer_row_q;
      written[bank] = write_q[bank] && write_row_q[bank] == timer_row_q;
      aged[bank] = written[bank] && write_new_q[bank];
      fast = fresh[bank] || (written[bank] && !write_new_q[bank]);
      timer_rec[bank] = fresh[bank] ? commit_rec[bank] :
          written[bank] ? write_rec_q[bank] : sweep_rdata[bank];
      to_due[bank] = sweep_rdata[bank].stamp - due_base_q;
      if (fast) begin
        overdue[bank] = due_fwd_q;
        slot[bank]    = slot_fwd_q;
        window[bank]  = window_fwd_q;
      end else if (aged[bank]) begin
        overdue[bank] = due_aged_q;
        slot[bank]    = slot_aged_q;
        window[bank]  = window_aged_q;
      end else begin
        overdue[bank] = $signed(to_due[bank]) <= 0;
        slot[bank] = SlotW'(sweep_rdata[bank].stamp) + slot_step_q;
        window[bank] = to_due[bank] >= StampW'(2) && to_due[bank] <= StampW'(SnpBankRows + 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sweep_row_q <= timer_row_q;
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      write_row_q[bank]  <= sweep_waddr[bank];
      write_rec_q[bank]  <= sweep_wdata[bank];
      overdue_q[bank]    <= overdue[bank];
      window_q[bank]     <= window[bank];
      slot_q[bank]       <= slot[bank];
      check_rec_q[bank]  <= timer_rec[bank];
      hazard_row_q[bank] <= sweep_waddr[bank];
      pick_row_q[bank]   <= pick_row[bank];
    end
  end

  // ===========================================================================
  // Due stage
  // ===========================================================================

  // A retry's record written in the cycle of the timer stage is stale. A new
  // ID committed in that cycle was forwarded.
  always_comb begin
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      logic reused;
      reused = hazard_q[bank] && hazard_row_q[bank] == sweep_row_q;
      open[bank] = sweep_valid_q && active_i[bank][sweep_row_q] && !reused &&
                   check_rec_q[bank].retries != EpochW'(MaxRetries);
      place[bank] = open[bank] && !expired_i[bank][sweep_row_q] && window_q[bank];
    end
  end

  // The wheel's pick is read from the second copy in the cycle before, with
  // the same forwarding. It expires next cycle when it is still the latest
  // send of its ID.
  always_comb begin
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      logic forward;
      forward = write_q[bank] && write_row_q[bank] == pick_row_q[bank];
      pick_rec[bank] = forward ? write_rec_q[bank] : pick_rdata[bank];
      expiring[bank] = pick_valid_q[bank] && !cleanup_i && active_i[bank][pick_row_q[bank]] &&
                       !expired_i[bank][pick_row_q[bank]] && pick_rec[bank].stamp == expect_q &&
                       pick_rec[bank].retries != EpochW'(MaxRetries);
    end
  end

  // The wheel's ID takes the retry stage first. A due ID left behind is still
  // due at its next visit.
  always_comb begin
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      logic swept;
      swept = open[bank] && (expired_i[bank][sweep_row_q] || overdue_q[bank]);
      due[bank] = expiring[bank] || swept;
      due_row[bank] = expiring[bank] ? pick_row_q[bank] : sweep_row_q;
    end
  end

  // The generation and epoch of the row are read at the due stage, so the
  // retry stage compares a held answer with registers. Both rows are looked
  // up, to keep the wheel's compare off the lookup's select.
  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      due_row_q[bank] <= due_row[bank];
      due_rec_q[bank] <= expiring[bank] ? pick_rec[bank] : check_rec_q[bank];
      due_gen_q[bank] <= expiring[bank] ? gen_i[bank][pick_row_q[bank]] : gen_i[bank][sweep_row_q];
      due_epoch_q[bank] <= expiring[bank] ? epoch_i[bank][pick_row_q[bank]] :
          epoch_i[bank][sweep_row_q];
    end
  end

  // ===========================================================================
  // Retry stage
  // ===========================================================================

  // A held answer is matched with the due row's registered generation and
  // epoch, not through the answer lookup, to keep the lookup by the answer's
  // row off the path into the per-row epoch and expired bits.
  always_comb begin
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      msg_id_t own;
      own = IdW'(snp_id(SnpBankW'(bank), due_row_q[bank]));
      answered[bank] = 1'b0;
      for (int unsigned lane = 0; lane < 2; lane++) begin
        logic fits;
        fits = answer_fits(held_msg_i[lane], lane, due_gen_q[bank], due_epoch_q[bank]);
        if (held_i[lane] && !cleanup_i && fits && held_msg_i[lane].body.id_a == own) begin
          answered[bank] = 1'b1;
        end
      end
    end
  end

  // A row written in the due cycle was allocated or sent again there, so its
  // registered copy is out of date. One retry a stream a cycle: when both
  // banks of a stream are live, an ID from the wheel goes ahead of one found
  // by the sweep, which is late already, and two of a kind take turns. The
  // one that gives way is retried at its next visit, as is an ID whose
  // stream's snoop queue is full.
  always_comb begin
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      rewritten[bank] = write_q[bank] && write_row_q[bank] == due_row_q[bank];
      live[bank] = due_q[bank] && active_i[bank][due_row_q[bank]] && !rewritten[bank] &&
                   !answered[bank] && !cleanup_i;
    end
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      logic odd;
      clash[stream] = live[2*stream] && live[2*stream+1];
      if (!clash[stream]) begin
        odd = live[2*stream+1];
      end else if (wheel_q[2*stream] != wheel_q[2*stream+1]) begin
        odd = wheel_q[2*stream+1];
      end else begin
        odd = turn_q[stream];
      end
      fire[2*stream]   = live[2*stream] && !odd && snp_room_i[stream];
      fire[2*stream+1] = live[2*stream+1] && odd && snp_room_i[stream];
    end
    late = live & ~fire;
  end

  // A retry never takes route's epoch. It takes the one after its snoop's
  // own, so an answer to an earlier send can no longer match.
  always_comb begin
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      next_epoch[bank] = due_epoch_q[bank] + 1'b1;
      spent[bank]      = due_rec_q[bank].retries == EpochW'(MaxRetries);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q       <= SnpBankRowW'(1);
      timer_row_q   <= '0;
      write_q       <= '0;
      write_new_q   <= '0;
      hazard_q      <= '0;
      pick_valid_q  <= '0;
      sweep_valid_q <= 1'b0;
      due_q         <= '0;
      wheel_q       <= '0;
      fire_q        <= '0;
      turn_q        <= '0;
    end else begin
      sweep_q       <= sweep_q + 1'b1;
      timer_row_q   <= sweep_q;
      write_q       <= sweep_we;
      write_new_q   <= commit_i;
      hazard_q      <= fire;
      pick_valid_q  <= pick_valid;
      sweep_valid_q <= !cleanup_i;
      due_q         <= due;
      wheel_q       <= expiring;
      fire_q        <= fire;
      turn_q        <= turn_q ^ (clash & snp_room_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < SnpBanks; bank++) begin
      fire_msg_q[bank]            <= '0;
      fire_msg_q[bank].mtype      <= due_rec_q[bank].inv ? MSG_SNP_INV : MSG_SNP_SHARED;
      fire_msg_q[bank].body.id_a  <= IdW'(snp_id(SnpBankW'(bank), due_row_q[bank]));
      fire_msg_q[bank].body.gen   <= due_gen_q[bank];
      fire_msg_q[bank].body.epoch <= next_epoch[bank];
      fire_msg_q[bank].body.addr  <= due_rec_q[bank].addr;
    end
  end

  always_comb begin
    for (int unsigned stream = 0; stream < NumStreams; stream++) begin
      retry_valid_o[stream] = fire_q[2*stream] || fire_q[2*stream+1];
      retry_msg_o[stream]   = fire_q[2*stream] ? fire_msg_q[2*stream] : fire_msg_q[2*stream+1];
    end
  end

  assign due_next_o   = due;
  assign due_o        = due_q;
  assign answered_o   = answered;
  assign rewritten_o  = rewritten;
  assign fire_o       = fire;
  assign late_o       = late;
  assign due_row_o    = due_row_q;
  assign next_epoch_o = next_epoch;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `THC_ASSERT(snp_sweep_no_commit_on_retry_write, (commit_i & fire) == '0, clk_i, rst_ni)
  `THC_ASSERT(snp_sweep_one_forward, (fresh & written) == '0, clk_i, rst_ni)
  `THC_ASSERT(snp_sweep_retry_bound, (fire & spent) == '0, clk_i, rst_ni)

  for (genvar bank = 0; bank < SnpBanks; bank++) begin : g_check
    `THC_ASSERT(snp_sweep_due_regs,
                due_q[bank] && !rewritten[bank] |->
                due_gen_q[bank] == gen_i[bank][due_row_q[bank]] &&
                due_epoch_q[bank] == epoch_i[bank][due_row_q[bank]],
                clk_i, rst_ni)
    `THC_ASSERT(snp_sweep_record_stream, due_q[bank] |-> due_rec_q[bank].stream == 1'(bank / 2),
                clk_i, rst_ni)
  end

endmodule
