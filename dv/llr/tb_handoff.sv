// =============================================================================
// tb_handoff.sv : plane failover over a tunnel, two sides of two planes
// =============================================================================

`include "thc_assert.svh"

// a failed check: its error line, and its entry in the problem list by site
`define HANDOFF_FAIL(text) \
  begin \
    $error("%s", text); \
    errors++; \
    list_problem(`__FILE__, `__LINE__, text); \
  end

module tb_handoff;
  import thc_pkg::*;

  import "DPI-C" function int unsigned llr_crc32_ref(input bit [CrcMsgBytes*8-1:0] msg);

  localparam int unsigned TagW = 16;
  localparam longint unsigned PhaseLimit = 60_000;

  // ===========================================================================
  // Clock, reset and test knobs
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  // the order checkers start over with the sources, after a peer lost
  logic restart = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned phase_start = 0;
  int unsigned errors = 0;
  string phase_name = "reset";

  always #1.04 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && cycle - phase_start > PhaseLimit) begin
      `HANDOFF_FAIL($sformatf("watchdog: phase %s ran %0d cycles", phase_name, cycle - phase_start))
      finish_run();
    end
  end

  logic         [15:0] ack_timeout = 16'd512;
  logic         [ 7:0] replay_limit = 8'd8;
  logic         [ 7:0] undec_limit = 8'd64;

  // traffic per side and plane, in percent of cycles
  int unsigned         load_pct              [2][2];
  bit                  offering_on           [2][2];
  int unsigned         hold_pct = 0;
  bit                  lane_stop             [2][2];
  logic                lane_ready            [2][2];

  // ===========================================================================
  // Units: side s (0 = A, 1 = B), plane p
  // ===========================================================================

  logic                up                    [2][2];
  logic                resume                [2][2];
  logic                freeze                [2][2];
  logic                clear                 [2][2];
  logic                park                  [2][2] = '{default: 1'b0};
  logic                tunnel_valid          [2][2];
  seq_t                tunnel_from           [2][2];

  logic                tx_valid              [2][2];
  slots_t              tx_slots              [2][2];
  logic                tx_ready              [2][2];
  logic                out_valid             [2][2];
  payload_t            out_payload           [2][2];
  logic                rx_valid              [2][2];
  payload_t            rx_payload            [2][2];
  logic                rx_uncorr             [2][2];
  logic                dlv_valid             [2][2];
  slots_t              dlv_slots             [2][2];
  seq_t                last_good             [2][2];
  logic                cnt_replay            [2][2];
  logic                tunnel_done           [2][2];
  logic                llr_idle              [2][2];
  logic                done_seen             [2][2];
  logic                tsrc_valid            [2][2];
  slots_t              tsrc_slots            [2][2];
  logic                tin_ready             [2][2];
  logic                tunnel_open           [2][2];
  logic                dlv_wire              [2][2];
  seq_t                exp_seq               [2][2];
  tunnel_flit_t        sink                  [2][2];

  for (genvar s = 0; s < 2; s++) begin : g_side
    for (genvar p = 0; p < 2; p++) begin : g_plane
      thc_llr #(
          .Plane(p)
      ) u_llr (
          .clk_i             (clk),
          .rst_ni            (rst_n),
          .tx_valid_i        (tx_valid[s][p]),
          .tx_slots_i        (tx_slots[s][p]),
          .tx_ready_o        (tx_ready[s][p]),
          .tx_valid_o        (out_valid[s][p]),
          .tx_payload_o      (out_payload[s][p]),
          .tx_ready_i        (lane_ready[s][p]),
          .lc_tx_i           ('0),
          .rx_valid_i        (rx_valid[s][p]),
          .rx_payload_i      (rx_payload[s][p]),
          .rx_corrected_i    (1'b0),
          .rx_uncorrectable_i(rx_uncorr[s][p]),
          .dlv_valid_o       (dlv_valid[s][p]),
          .dlv_wire_o        (dlv_wire[s][p]),
          .dlv_slots_o       (dlv_slots[s][p]),
          .dlv_seq_o         (),
          .exp_seq_o         (exp_seq[s][p]),
          .lc_rx_valid_o     (),
          .lc_rx_o           (),
          .up_i              (up[s][p]),
          .resume_i          (resume[s][p]),
          .peer_last_good_i  (last_good[1-s][p]),
          .link_down_o       (),
          .down_cause_o      (),
          .retrain_o         (),
          .last_good_o       (last_good[s][p]),
          .cfg_ack_timeout_i (ack_timeout),
          .cfg_replay_limit_i(replay_limit),
          .cfg_undec_limit_i (undec_limit),
          .cnt_tx_flit_o     (),
          .cnt_rx_flit_o     (),
          .cnt_replay_o      (cnt_replay[s][p]),
          .cnt_nak_o         (),
          .cnt_corrected_o   (),
          .idle_o            (llr_idle[s][p]),
          .freeze_i          (freeze[s][p]),
          .park_i            (park[s][p]),
          .clear_i           (clear[s][p]),
          .tunnel_valid_i    (tunnel_valid[s][p]),
          .tunnel_from_i     (tunnel_from[s][p]),
          .tunnel_done_o     (tunnel_done[s][p]),
          .tunnel_high_o     (),
          .tunnel_out_valid_o(tsrc_valid[s][p]),
          .tunnel_out_slots_o(tsrc_slots[s][p]),
          .tunnel_out_ready_i(tin_ready[s][1-p]),
          .tunnel_in_hold_i  (tunnel_valid[s][1-p]),
          .tunnel_in_valid_i (tsrc_valid[s][1-p]),
          .tunnel_in_slots_i (tsrc_slots[s][1-p]),
          .tunnel_in_ready_o (tin_ready[s][p]),
          .tunnel_in_open_o  (tunnel_open[s][p]),
          .tunnel_out_open_i (tunnel_open[s][1-p]),
          .sink_o            (sink[s][p]),
          .tunnel_rx_i       (sink[s][1-p])
      );

      tb_llr_channel u_channel (
          .clk_i              (clk),
          .flush_i            (flush),
          .in_valid_i         (out_valid[s][p] && lane_ready[s][p]),
          .in_payload_i       (out_payload[s][p]),
          .out_valid_o        (rx_valid[1-s][p]),
          .out_payload_o      (rx_payload[1-s][p]),
          .out_uncorrectable_o(rx_uncorr[1-s][p])
      );
    end

    // the order properties of the proof, one checker per receiving side
    logic [1:0][TagW-1:0] tag;

    thc_handoff_check #(
        .SeqW      (SeqW),
        .SlotW     (SlotBits),
        .TagW      (TagW),
        .MaxPending(MaxOutstanding)
    ) u_check (
        .clk_i(clk),
        .rst_ni(rst_n),
        .restart_i(restart),
        .accept_i({tx_valid[1-s][1] && tx_ready[1-s][1], tx_valid[1-s][0] && tx_ready[1-s][0]}),
        .deliver_i({dlv_valid[s][1], dlv_valid[s][0]}),
        .deliver_slots_i({dlv_slots[s][1], dlv_slots[s][0]}),
        .tag_o(tag)
    );
  end

  // the lane takes a flit in every cycle unless a hold is drawn
  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < 2; p++) begin
        lane_ready[s][p] <= !lane_stop[s][p] && ($urandom_range(99) >= hold_pct);
      end
    end
  end

  // ===========================================================================
  // Sources and scoreboards
  // ===========================================================================

  slots_t sent[2][2][$];
  int unsigned accepted[2][2];
  int unsigned numbered[2][2];
  int unsigned delivered[2][2];
  int unsigned tunnel_items[2][2];
  int unsigned tunnel_expect[2][2];
  int unsigned tunnels_done[2][2];
  int unsigned replays_in_tunnel[2][2];
  int unsigned bubbles[2][2];
  int unsigned wire_count[2][2];
  int unsigned forwarded[2][2];
  int unsigned voided[2][2];
  int unsigned tunneled[2][2];
  // Every flit of plane tunnel_plane that side t had numbered when its
  // tunnel was requested (owed[t]) reaches side 1 - t before any flit that
  // side t gave the other plane after the request, from later_from[t] on
  // (interface specification, section 5.6). overtaken[t] counts the
  // deliveries that break this.
  bit tunnel_order_on;
  int unsigned tunnel_plane;
  int unsigned owed[2];
  int unsigned later_from[2];
  int unsigned overtaken[2];
  // side s's plane 0 sends no sequenced flit while plane 1 still runs and
  // the peer has not taken carry_target[s] plane-1 flits in order
  bit watch_copies[2];
  int unsigned carry_target[2];
  int unsigned early_flits[2];
  int unsigned done_numbered[2][2];

  function automatic slots_t make_slots(int unsigned side, int unsigned plane);
    slots_t slots;
    logic [TagW-1:0] tag;
    for (int unsigned w = 0; w < SlotBits / 32 + 1; w++) begin
      slots[w*32+:32] = $urandom();
    end
    // a pack flit is never a tunnel header
    if (slots.hdr[0].mtype == MSG_PLANE_DOWN) begin
      slots.hdr[0].body.pdown.tunnel = 1'b0;
    end
    tag = TagW'(accepted[side][plane]);
    slots[SlotBits-1-:TagW] = tag;
    return slots;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 2; s++) begin
        for (int p = 0; p < 2; p++) begin
          tx_valid[s][p] <= 1'b0;
        end
      end
    end else begin
      for (int s = 0; s < 2; s++) begin
        // checked on the counts of the cycle before, ahead of this cycle's deliveries
        if (tunnel_order_on && dlv_valid[s][1-tunnel_plane]
            && delivered[s][1-tunnel_plane] >= later_from[1-s]
            && delivered[s][tunnel_plane] < owed[1-s]) begin
          if (overtaken[1-s] == 0) begin
            `HANDOFF_FAIL(
                $sformatf(
                    "%s: side %0d delivered plane-%0d flit %0d before plane-%0d flit %0d of the tunnel",
                    phase_name, s, 1 - tunnel_plane, delivered[s][1-tunnel_plane], tunnel_plane,
                    delivered[s][tunnel_plane]))
          end
          overtaken[1-s]++;
        end
        for (int p = 0; p < 2; p++) begin
          // pack holds an offer until it is taken
          if (tx_valid[s][p] && tx_ready[s][p]) begin
            sent[s][p].push_back(tx_slots[s][p]);
            accepted[s][p]++;
            numbered[s][p]++;
            tx_valid[s][p] <= 1'b0;
          end
          if ((!tx_valid[s][p] || tx_ready[s][p]) && offering_on[s][p] && $urandom_range(
                  99
              ) < load_pct[s][p]) begin
            tx_valid[s][p] <= 1'b1;
            tx_slots[s][p] <= make_slots(s, p);
          end else if (tx_valid[s][p] && tx_ready[s][p] || !offering_on[s][p]) begin
            tx_valid[s][p] <= 1'b0;
          end

          // deliveries on side s come from side 1 - s, plane by plane
          if (dlv_valid[s][p]) begin
            if (sent[1-s][p].size() == 0) begin
              `HANDOFF_FAIL($sformatf("%s: side %0d plane %0d delivered a flit never sent",
                                      phase_name, s, p))
            end else begin
              slots_t expected;
              expected = sent[1-s][p].pop_front();
              if (dlv_slots[s][p] !== expected) begin
                `HANDOFF_FAIL($sformatf(
                                  "%s: side %0d plane %0d delivery %0d differs from the sent flit",
                                  phase_name, s, p, delivered[s][p]))
              end
            end
            delivered[s][p]++;
          end

          // void items on the wire, which only a carrier's replay sends
          if (out_valid[s][p] && lane_ready[s][p] && out_payload[s][p].ctrl.seqd
              && out_payload[s][p].slots.hdr[0].mtype == MSG_PLANE_DOWN
              && out_payload[s][p].slots.hdr[0].body.pdown.tunnel
              && out_payload[s][p].slots.hdr[0].body.pdown.outage == 8'hFF) begin
            voided[s][p]++;
          end

          // every flit on the wire against zlib
          if (out_valid[s][p] && lane_ready[s][p]) begin
            crc_msg_t msg;
            msg = {out_payload[s][p].slots, out_payload[s][p].ctrl};
            if (out_payload[s][p].crc !== crc_t'(llr_crc32_ref(msg))) begin
              `HANDOFF_FAIL($sformatf("%s: side %0d plane %0d sent a flit with a bad CRC",
                                      phase_name, s, p))
            end
          end

          // tunnel items taken by the survivor, and the count at the end
          // a tunneled item is a sequenced flit of the survivor
          if (tsrc_valid[s][p] && tin_ready[s][1-p]) begin
            tunnel_items[s][p]++;
            numbered[s][1-p]++;
          end
          // once the header is taken, the source keeps up with the survivor
          if (tunnel_valid[s][p] && tunnels_done[s][p] == 0 && tunnel_items[s][p] != 0
              && tunnel_items[s][p] <= tunnel_expect[s][p] && tin_ready[s][1-p]
              && !tsrc_valid[s][p]) begin
            bubbles[s][p]++;
          end
          if (tunnel_valid[s][p] && cnt_replay[s][1-p]) begin
            replays_in_tunnel[s][p]++;
          end
          if (dlv_wire[s][p]) begin
            wire_count[s][p]++;
          end
          if (dlv_valid[s][p] && !dlv_wire[s][p]) begin
            tunneled[s][p]++;
          end
          if (sink[s][p].valid) begin
            forwarded[s][p]++;
          end
          if (tunnel_done[s][p]) begin
            done_numbered[s][p] = numbered[s][1-p];
            tunnels_done[s][p]++;
            if (tunnel_items[s][p] != tunnel_expect[s][p] + 1) begin
              `HANDOFF_FAIL(
                  $sformatf(
                      "%s: side %0d tunnel of plane %0d took %0d items, expected header and %0d",
                      phase_name, s, p, tunnel_items[s][p], tunnel_expect[s][p]))
            end
          end
        end
      end
    end
  end

  // copies of plane-0 flits still open on plane 1 hold plane 0's own flits
  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (rst_n && watch_copies[s] && up[s][0] && up[s][1] && out_valid[s][0] && lane_ready[s][0]
          && out_payload[s][0].ctrl.seqd && wire_count[1-s][1] < carry_target[s]) begin
        if (early_flits[s] == 0) begin
          `HANDOFF_FAIL(
              $sformatf(
                  "%s: side %0d plane 0 sent seq %0d with its copies open on plane 1 (%0d of %0d)",
                  phase_name, s, out_payload[s][0].ctrl.seq, wire_count[1-s][1], carry_target[s]))
        end
        early_flits[s]++;
      end
    end
  end

  // cycles in which side A's plane 1 holds back the header of a new tunnel
  // of plane 0 behind copies of the last one
  int unsigned header_waits;

  always @(posedge clk) begin
    if (rst_n && tunnel_valid[0][0] && g_side[0].g_plane[1].u_llr.u_core.u_tx.header_wait) begin
      header_waits++;
    end
  end

  // link starts of plane 0 that meet a tunneled plane-0 flit due at that receiver
  int unsigned start_takes[2];

  always @(posedge clk) begin
    if (rst_n && g_side[0].g_plane[0].u_llr.u_core.u_rx.start_i
        && g_side[0].g_plane[0].u_llr.u_core.u_rx.tunnel_take) begin
      start_takes[0]++;
    end
    if (rst_n && g_side[1].g_plane[0].u_llr.u_core.u_rx.start_i
        && g_side[1].g_plane[0].u_llr.u_core.u_rx.tunnel_take) begin
      start_takes[1]++;
    end
  end

  // The number of the first sequenced flit each side sends on plane 0 once
  // first_watch is set
  bit   first_watch[2];
  seq_t first_seq  [2];

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (rst_n && first_watch[s] && out_valid[s][0] && lane_ready[s][0]
          && out_payload[s][0].ctrl.seqd) begin
        first_seq[s]   = out_payload[s][0].ctrl.seq;
        first_watch[s] = 1'b0;
      end
    end
  end

  // A copy of plane p and a flit of plane q that followed it on q's wire
  // belong to one stream, so top-level unpack must never see both in one
  // cycle. Adjacent pairs are counted to show that a phase reached the case.
  int unsigned copy_then_wire[2];
  logic        copy_prev     [2] [2];

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < 2; p++) begin
        if (!rst_n) begin
          copy_prev[s][p] <= 1'b0;
        end else begin
          copy_prev[s][p] <= dlv_valid[s][p] && !dlv_wire[s][p];
          if (dlv_valid[s][p] && !dlv_wire[s][p] && dlv_valid[s][1-p]) begin
            `HANDOFF_FAIL(
                $sformatf(
                    "%s: side %0d delivered a copy of plane %0d in the cycle of a plane-%0d flit",
                    phase_name, s, p, 1 - p))
          end
          if (copy_prev[s][p] && dlv_valid[s][1-p]) begin
            copy_then_wire[s]++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Route stand-in
  // ===========================================================================

  // Plane p goes down on both sides. Each side freezes its receiver and
  // reports its last good number; the peer tunnels from it after the report
  // has crossed the survivor, until done.
  task automatic kill_plane(int unsigned plane, int unsigned report_delay);
    seq_t reported[2];
    for (int s = 0; s < 2; s++) begin
      offering_on[s][plane] <= 1'b0;
      up[s][plane]          <= 1'b0;
      freeze[s][plane]      <= 1'b1;
    end
    repeat (3) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      reported[s] = last_good[s][plane];
    end
    repeat (report_delay) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      tunnel_from[s][plane] <= reported[1-s];
      tunnel_expect[s][plane] = (numbered[s][plane] - 1 - reported[1-s]) % 256;
      tunnel_items[s][plane]  = 0;
      tunnel_valid[s][plane] <= 1'b1;
    end
  endtask

  // Route drops the request in the cycle after done, or for a plane that
  // has trained again once the survivor has every tunneled flit
  // acknowledged.
  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < 2; p++) begin
        if (!tunnel_valid[s][p]) begin
          done_seen[s][p] <= 1'b0;
        end else if (tunnel_done[s][p] && up[s][p]) begin
          done_seen[s][p] <= 1'b1;
        end
        if ((tunnel_done[s][p] && !up[s][p]) || (done_seen[s][p] && llr_idle[s][1-p])) begin
          tunnel_valid[s][p] <= 1'b0;
          done_seen[s][p]    <= 1'b0;
        end
      end
    end
  end

  task automatic set_errors(int unsigned plane, int unsigned pct);
    for (int s = 0; s < 2; s++) begin
      set_channel_errors(s, plane, pct);
    end
  endtask

  function automatic void set_channel_errors(int s, int p, int unsigned pct);
    case ({
      s[0], p[0]
    })
      2'b00: begin
        g_side[0].g_plane[0].u_channel.drop_pct   = pct;
        g_side[0].g_plane[0].u_channel.uncorr_pct = pct;
        g_side[0].g_plane[0].u_channel.flip_pct   = pct;
      end
      2'b01: begin
        g_side[0].g_plane[1].u_channel.drop_pct   = pct;
        g_side[0].g_plane[1].u_channel.uncorr_pct = pct;
        g_side[0].g_plane[1].u_channel.flip_pct   = pct;
      end
      2'b10: begin
        g_side[1].g_plane[0].u_channel.drop_pct   = pct;
        g_side[1].g_plane[0].u_channel.uncorr_pct = pct;
        g_side[1].g_plane[0].u_channel.flip_pct   = pct;
      end
      default: begin
        g_side[1].g_plane[1].u_channel.drop_pct   = pct;
        g_side[1].g_plane[1].u_channel.uncorr_pct = pct;
        g_side[1].g_plane[1].u_channel.flip_pct   = pct;
      end
    endcase
  endfunction

  function automatic void set_drop(int s, int p, int unsigned pct);
    case ({
      s[0], p[0]
    })
      2'b00:   g_side[0].g_plane[0].u_channel.drop_pct = pct;
      2'b01:   g_side[0].g_plane[1].u_channel.drop_pct = pct;
      2'b10:   g_side[1].g_plane[0].u_channel.drop_pct = pct;
      default: g_side[1].g_plane[1].u_channel.drop_pct = pct;
    endcase
  endfunction

  function automatic void set_flip(int s, int p, int unsigned pct);
    case ({
      s[0], p[0]
    })
      2'b00:   g_side[0].g_plane[0].u_channel.flip_pct = pct;
      2'b01:   g_side[0].g_plane[1].u_channel.flip_pct = pct;
      2'b10:   g_side[1].g_plane[0].u_channel.flip_pct = pct;
      default: g_side[1].g_plane[1].u_channel.flip_pct = pct;
    endcase
  endfunction

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic start_phase(string name);
    phase_name  = name;
    phase_start = cycle;
    rst_n       = 1'b0;
    flush       = 1'b1;
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < 2; p++) begin
        up[s][p]                = 1'b0;
        resume[s][p]            = 1'b0;
        freeze[s][p]            = 1'b0;
        clear[s][p]             = 1'b0;
        park[s][p]              = 1'b0;
        tunnel_valid[s][p]      = 1'b0;
        done_seen[s][p]         = 1'b0;
        tunnel_from[s][p]       = '0;
        offering_on[s][p]       = 1'b1;
        load_pct[s][p]          = 70;
        accepted[s][p]          = 0;
        numbered[s][p]          = 0;
        delivered[s][p]         = 0;
        tunnel_items[s][p]      = 0;
        tunnel_expect[s][p]     = 0;
        tunnels_done[s][p]      = 0;
        replays_in_tunnel[s][p] = 0;
        bubbles[s][p]           = 0;
        wire_count[s][p]        = 0;
        forwarded[s][p]         = 0;
        voided[s][p]            = 0;
        tunneled[s][p]          = 0;
        lane_stop[s][p]         = 1'b0;
        sent[s][p].delete();
        set_channel_errors(s, p, 0);
      end
    end
    for (int s = 0; s < 2; s++) begin
      watch_copies[s]   = 1'b0;
      carry_target[s]   = 0;
      early_flits[s]    = 0;
      copy_then_wire[s] = 0;
      overtaken[s]      = 0;
      start_takes[s]    = 0;
      first_watch[s]    = 1'b0;
    end
    tunnel_order_on = 1'b0;
    header_waits = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    flush <= 1'b0;
    repeat (4) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < 2; p++) begin
        up[s][p] <= 1'b1;
      end
    end
    $display("phase %s at cycle %0d", name, cycle);
  endtask

  // stop the sources and wait until every sent flit is delivered
  task automatic drain(int unsigned limit);
    int unsigned waited = 0;
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < 2; p++) begin
        offering_on[s][p] <= 1'b0;
      end
    end
    while (waited < limit) begin
      @(posedge clk);
      waited++;
      if (sent[0][0].size() == 0 && sent[0][1].size() == 0 && sent[1][0].size() == 0
          && sent[1][1].size() == 0 && !tx_valid[0][0] && !tx_valid[0][1] && !tx_valid[1][0]
          && !tx_valid[1][1]) begin
        break;
      end
    end
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < 2; p++) begin
        if (sent[s][p].size() != 0) begin
          `HANDOFF_FAIL($sformatf("%s: %0d flits of side %0d plane %0d never delivered",
                                  phase_name, sent[s][p].size(), s, p))
        end
      end
    end
  endtask

  task automatic expect_done(int unsigned plane, int unsigned min_a, int unsigned min_b);
    int unsigned min_items;
    for (int s = 0; s < 2; s++) begin
      min_items = (s == 0) ? min_a : min_b;
      if (bubbles[s][plane] != 0) begin
        `HANDOFF_FAIL(
            $sformatf("%s: side %0d tunnel of plane %0d idled %0d cycles the survivor could take",
                      phase_name, s, plane, bubbles[s][plane]))
      end
      $display("%s: side %0d tunneled %0d flits of plane %0d, delivered %0d and %0d", phase_name,
               s, tunnel_expect[s][plane], plane, delivered[s][0], delivered[s][1]);
      if (tunnels_done[s][plane] != 1) begin
        `HANDOFF_FAIL($sformatf("%s: side %0d finished %0d tunnels of plane %0d, expected one",
                                phase_name, s, tunnels_done[s][plane], plane))
      end
      if (tunnel_expect[s][plane] < min_items) begin
        `HANDOFF_FAIL(
            $sformatf("%s: side %0d tunnel of plane %0d carried %0d flits, wanted at least %0d",
                      phase_name, s, plane, tunnel_expect[s][plane], min_items))
      end
    end
  endtask

  task automatic wait_done(int unsigned plane);
    int unsigned waited = 0;
    while ((tunnels_done[0][plane] == 0 || tunnels_done[1][plane] == 0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
  endtask


  // Plane 0 dies with about 150 of side A's flits unacknowledged, and side
  // A's plane-1 flits are dropped from then on, so the copies that side A
  // tunnels stay open on plane 1 under go-back-N. With pass_items set, the
  // drop starts only once that many tunnel items are taken, so side B has
  // the header and a run of copies is cut. Plane 0 then trains and resumes
  // after its tunnel has ended. The replay limit is raised so that plane 1
  // stays up through the replays.
  task automatic copies_held_setup(int unsigned pass_items);
    int unsigned waited = 0;
    replay_limit   = 8'd255;
    load_pct[0][0] = 100;
    load_pct[1][0] = 100;
    repeat (800) @(posedge clk);
    set_drop(0, 0, 100);
    repeat (150) @(posedge clk);
    if (pass_items == 0) begin
      set_drop(0, 1, 100);
    end
    kill_plane(0, 8);
    if (pass_items != 0) begin
      while (tunnel_items[0][0] < pass_items && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      set_drop(0, 1, 100);
    end
    wait_done(0);
    for (int s = 0; s < 2; s++) begin
      carry_target[s] = done_numbered[s][0];
      watch_copies[s] = 1'b1;
      set_drop(s, 0, 0);
      resume[s][0] <= 1'b1;
    end
    repeat (40) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      up[s][0]          <= 1'b1;
      freeze[s][0]      <= 1'b0;
      offering_on[s][0] <= 1'b1;
    end
  endtask

  // plane 1 dies during the copy wait and is tunneled over plane 0
  task automatic carrier_lost_tail(int unsigned pass_items);
    int unsigned base;
    repeat (300) @(posedge clk);
    if (pass_items != 0 && (forwarded[1][1] == 0 || forwarded[1][1] >= tunnel_expect[0][0])) begin
      `HANDOFF_FAIL($sformatf("%s: side B forwarded %0d of %0d copies, wanted a cut run",
                              phase_name, forwarded[1][1], tunnel_expect[0][0]))
    end
    base = numbered[0][0];
    // the wait ends with plane 1's link
    for (int s = 0; s < 2; s++) begin
      watch_copies[s] = 1'b0;
    end
    kill_plane(1, 20);
    repeat (200) @(posedge clk);
    if (numbered[0][0] == base && tx_valid[0][0]) begin
      `HANDOFF_FAIL($sformatf("%s: side A plane 0 still holds its flits after plane 1 went down",
                              phase_name))
    end
    wait_done(1);
    set_drop(0, 1, 0);
    for (int s = 0; s < 2; s++) begin
      resume[s][1] <= 1'b1;
    end
    repeat (20) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      freeze[s][1]      <= 1'b0;
      up[s][1]          <= 1'b1;
      offering_on[s][1] <= 1'b1;
    end
    repeat (1000) @(posedge clk);
    drain(20000);
    expect_done(1, 1, 0);
    replay_limit = 8'd8;
  endtask

  task automatic wait_numbered(int unsigned side, int unsigned plane, int unsigned count,
                               int unsigned limit);
    int unsigned waited = 0;
    while (numbered[side][plane] < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // Plane 1 dies while plane 0 waits for its copies, as in carrier_back. It
  // returns first_left, the plane-0 number of the first copy side B has not
  // received on plane 1, and the count of those copies.
  task automatic carrier_down(output int unsigned first_left, output int unsigned left);
    copies_held_setup(20);
    repeat (300) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      watch_copies[s] = 1'b0;
      up[s][1]          <= 1'b0;
      freeze[s][1]      <= 1'b1;
      resume[s][1]      <= 1'b1;
      offering_on[s][1] <= 1'b0;
    end
    first_left = tunnel_from[0][0] + forwarded[1][1] + 1;
    left       = tunnel_expect[0][0] - forwarded[1][1];
  endtask

  // Plane 0 resumes its own flits once plane 1 is down. Side A's plane-0
  // flits are dropped from the cycle side B has taken part of the copies
  // from plane 0 itself, so that side A's own ack covers only some of them.
  task automatic cut_own_replay(int unsigned first_left, int unsigned left);
    int unsigned waited = 0;
    while (((last_good[1][0] + 1 - first_left) % 256) < left / 2 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    set_drop(0, 0, 100);
    repeat (200) @(posedge clk);
    if (((last_good[1][0] + 1 - first_left) % 256) >= left) begin
      `HANDOFF_FAIL($sformatf("%s: side B took every copy on plane 0 itself, wanted part of them",
                              phase_name))
    end
  endtask

  // plane 1 trains again on both sides and carries traffic, then all drains
  task automatic carrier_return(bit both);
    set_drop(0, 1, 0);
    if (both) begin
      set_drop(0, 0, 0);
    end
    for (int s = 0; s < 2; s++) begin
      up[s][1]     <= 1'b1;
      freeze[s][1] <= 1'b0;
      if (both) begin
        up[s][0]     <= 1'b1;
        freeze[s][0] <= 1'b0;
      end
    end
    repeat (1500) @(posedge clk);
    set_drop(0, 0, 0);
    for (int s = 0; s < 2; s++) begin
      offering_on[s][0] <= 1'b1;
      offering_on[s][1] <= 1'b1;
    end
    repeat (1000) @(posedge clk);
    drain(20000);
    $display("%s: side A plane 1 sent %0d void items, side B forwarded %0d copies", phase_name,
             voided[0][1], forwarded[1][1]);
    replay_limit = 8'd8;
  endtask

  // The carrier stays down while side A numbers new plane-0 flits until side
  // B's next expected plane-0 number is that of a copy side B has not yet
  // received on plane 1, more than 256 - k numbers after the copies. Plane
  // 1 then resumes and replays the copies on its own link, as void items.
  task automatic test_carrier_wrap();
    int unsigned base;
    int unsigned first_left;
    int unsigned left;
    int unsigned mid;
    int unsigned waited;
    start_phase("carrier_wrap");
    carrier_down(first_left, left);
    mid  = (first_left + left / 2) % 256;
    base = numbered[0][0];
    $display("%s: %0d of %0d copies forwarded, side A stops plane 0 at number %0d", phase_name,
             forwarded[1][1], tunnel_expect[0][0], mid);
    waited = 0;
    while (waited < 20000) begin
      @(posedge clk);
      waited++;
      if (numbered[0][0] >= base + 256 - left && numbered[0][0] % 256 == mid) begin
        break;
      end
    end
    offering_on[0][0] = 1'b0;
    offering_on[1][0] = 1'b0;
    repeat (1000) @(posedge clk);
    $display("%s: side A numbered %0d plane-0 flits with plane 1 down, side B expects %0d",
             phase_name, numbered[0][0] - base, (last_good[1][0] + 1) % 256);
    if (((last_good[1][0] + 1 - first_left) % 256) >= left) begin
      `HANDOFF_FAIL($sformatf(
                        "%s: side B expects plane-0 number %0d, outside the copies left from %0d",
                        phase_name, (last_good[1][0] + 1) % 256, first_left % 256))
    end
    carrier_return(1'b0);
    if (voided[0][1] == 0) begin
      `HANDOFF_FAIL($sformatf("%s: side A plane 1 replayed no copy as a void item", phase_name))
    end
  endtask

  // As carrier_wrap, with side A's own ack of plane 0 stopped inside the
  // copies, so that plane 1's replay sends the covered copies as void items
  // and the rest in full, which side B must deliver by number.
  task automatic test_carrier_part();
    int unsigned first_left;
    int unsigned left;
    int unsigned earlier;
    start_phase("carrier_part");
    carrier_down(first_left, left);
    earlier = forwarded[1][1];
    cut_own_replay(first_left, left);
    carrier_return(1'b0);
    if (voided[0][1] == 0 || forwarded[1][1] == earlier) begin
      `HANDOFF_FAIL($sformatf("%s: plane 1 sent %0d void items and %0d copies in full, wanted both",
                              phase_name, voided[0][1], forwarded[1][1] - earlier))
    end
  endtask

  // As carrier_part, and plane 0 goes down as well, so both planes are down
  // with copies held on plane 1. Both then train in the same cycle.
  task automatic test_carrier_both();
    int unsigned first_left;
    int unsigned left;
    int unsigned earlier;
    start_phase("carrier_both");
    carrier_down(first_left, left);
    earlier = forwarded[1][1];
    cut_own_replay(first_left, left);
    for (int s = 0; s < 2; s++) begin
      offering_on[s][0] <= 1'b0;
      up[s][0]          <= 1'b0;
      freeze[s][0]      <= 1'b1;
      resume[s][0]      <= 1'b1;
    end
    repeat (60) @(posedge clk);
    carrier_return(1'b1);
    if (voided[0][1] == 0 || forwarded[1][1] == earlier) begin
      `HANDOFF_FAIL($sformatf("%s: plane 1 sent %0d void items and %0d copies in full, wanted both",
                              phase_name, voided[0][1], forwarded[1][1] - earlier))
    end
  endtask

  // As carrier_part, and plane 0 goes down again while plane 1 is down and
  // still holds the copies. Plane 1 comes back first and carries a second
  // tunnel of plane 0, whose header must wait behind the replayed copies,
  // and plane 0 then resumes.
  task automatic test_carrier_again();
    int unsigned first_left;
    int unsigned left;
    start_phase("carrier_again");
    carrier_down(first_left, left);
    cut_own_replay(first_left, left);
    for (int s = 0; s < 2; s++) begin
      offering_on[s][0] <= 1'b0;
      up[s][0]          <= 1'b0;
      freeze[s][0]      <= 1'b1;
      resume[s][0]      <= 1'b1;
    end
    repeat (60) @(posedge clk);
    set_drop(0, 1, 0);
    for (int s = 0; s < 2; s++) begin
      up[s][1]     <= 1'b1;
      freeze[s][1] <= 1'b0;
    end
    repeat (10) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      tunnels_done[s][0] = 0;
    end
    kill_plane(0, 8);
    wait_done(0);
    set_drop(0, 0, 0);
    repeat (20) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      up[s][0]          <= 1'b1;
      freeze[s][0]      <= 1'b0;
      offering_on[s][0] <= 1'b1;
      offering_on[s][1] <= 1'b1;
    end
    repeat (1500) @(posedge clk);
    drain(20000);
    $display("%s: side A plane 1 sent %0d void items, side B forwarded %0d copies", phase_name,
             voided[0][1], forwarded[1][1]);
    if (tunnels_done[0][0] != 1 || tunnels_done[1][0] != 1) begin
      `HANDOFF_FAIL($sformatf(
                        "%s: second tunnel of plane 0 finished %0d and %0d times, expected once",
                        phase_name, tunnels_done[0][0], tunnels_done[1][0]))
    end
    $display("%s: side A plane 1 held the second header back for %0d cycles", phase_name,
             header_waits);
    if (header_waits == 0) begin
      `HANDOFF_FAIL($sformatf("%s: the second header never waited behind the held copies",
                              phase_name))
    end
    replay_limit = 8'd8;
  endtask

  // Both planes down with a started tunnel, and both train in the same
  // cycle. Plane first dies with its flits unacknowledged, its tunnel
  // starts over the other plane, whose flits are all dropped from then on
  // or after pass_items tunnel items, and the other plane dies in
  // mid-tunnel. Route keeps the tunnel: the carrier resumes and replays the
  // items it took, the source goes on with the rest, and plane first's
  // link runs meanwhile with its transmitter yielding to its own tunnel
  // until the carrier has every item acknowledged.
  task automatic test_both_back_cut(int unsigned first, int unsigned pass_items);
    int unsigned other;
    int unsigned waited;
    other = 1 - first;
    start_phase($sformatf("both_back_cut%0d%s", first, pass_items != 0 ? "_run" : ""));
    load_pct[0][first] = 100;
    load_pct[1][first] = 100;
    repeat (800) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, first, 100);
    end
    repeat (120) @(posedge clk);
    if (pass_items == 0) begin
      for (int s = 0; s < 2; s++) begin
        set_drop(s, other, 100);
      end
    end
    kill_plane(first, 8);
    waited = 0;
    while ((tunnel_items[0][first] <= pass_items || tunnel_items[1][first] <= pass_items)
           && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (pass_items != 0) begin
      for (int s = 0; s < 2; s++) begin
        set_drop(s, other, 100);
      end
    end
    repeat (20 + $urandom_range(30)) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      if (tunnel_items[s][first] == 0 || tunnel_items[s][first] > tunnel_expect[s][first]) begin
        `HANDOFF_FAIL(
            $sformatf(
                "%s: side %0d took %0d of %0d tunnel items when plane %0d died, wanted a cut run",
                phase_name, s, tunnel_items[s][first], tunnel_expect[s][first] + 1, other))
      end
      if (pass_items != 0 && forwarded[s][other] == 0) begin
        `HANDOFF_FAIL($sformatf("%s: side %0d had taken no tunneled flit when plane %0d died",
                                phase_name, s, other))
      end
    end
    for (int s = 0; s < 2; s++) begin
      offering_on[s][other] <= 1'b0;
      up[s][other]          <= 1'b0;
      freeze[s][other]      <= 1'b1;
      resume[s][0]          <= 1'b1;
      resume[s][1]          <= 1'b1;
    end
    repeat (50) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 0);
      set_drop(s, 1, 0);
      up[s][0] <= 1'b1;
      up[s][1] <= 1'b1;
    end
    repeat (2) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      freeze[s][0]          <= 1'b0;
      freeze[s][1]          <= 1'b0;
      offering_on[s][other] <= 1'b1;
    end
    wait_done(first);
    while (tunnel_valid[0][first] || tunnel_valid[1][first]) begin
      @(posedge clk);
    end
    for (int s = 0; s < 2; s++) begin
      offering_on[s][first] <= 1'b1;
    end
    repeat (600) @(posedge clk);
    drain(20000);
    expect_done(first, 1, 1);
  endtask

  // Plane 0 dies with about 120 flits of each side unacknowledged and
  // trains again, resumed, while its tunnels are still arriving: the
  // link-up falls on both sides offset cycles after side B's plane-0
  // receiver took its first tunneled flit. A tunnel runs one item a cycle,
  // so a link-up inside it meets a tunneled flit in its first cycle. Every
  // plane-0 flit must arrive once and in order, and before any flit that its
  // sender gave plane 1 after the tunnel request. hits counts the runs in
  // which side B's plane-0 receiver had a tunneled flit due in the cycle of
  // its link start.
  task automatic test_relink_in_tunnel(int unsigned offset, ref int unsigned hits);
    int unsigned waited;
    int unsigned taken[2];
    start_phase($sformatf("relink_in_tunnel+%0d", offset));
    load_pct[0][0] = 100;
    load_pct[1][0] = 100;
    repeat (800) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 100);
    end
    repeat (120) @(posedge clk);
    kill_plane(0, 8);
    for (int s = 0; s < 2; s++) begin
      resume[s][0] <= 1'b1;
    end
    // pack is held off plane 1 from the request until the tunnel ends
    repeat (2) @(posedge clk);
    for (int t = 0; t < 2; t++) begin
      owed[t]       = accepted[t][0];
      later_from[t] = accepted[t][1];
    end
    tunnel_plane    = 0;
    tunnel_order_on = 1'b1;
    waited = 0;
    while (tunneled[1][0] == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    repeat (offset) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 0);
      up[s][0] <= 1'b1;
    end
    @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      taken[s] = tunneled[s][0];
    end
    repeat (20) @(posedge clk);
    // route opens the receiver of a trained plane whose tunnel goes on
    for (int s = 0; s < 2; s++) begin
      freeze[s][0]      <= 1'b0;
      offering_on[s][0] <= 1'b1;
    end
    wait_done(0);
    repeat (600) @(posedge clk);
    drain(20000);
    expect_done(0, 50, 50);
    $display("%s: link-up with %0d of %0d and %0d of %0d tunneled flits taken by sides A and B%s",
             phase_name, taken[0], tunnel_expect[1][0], taken[1], tunnel_expect[0][0],
             start_takes[1] != 0 ? ", side B took one in the start cycle" : "");
    if (start_takes[1] != 0) begin
      hits++;
    end
    tunnel_order_on = 1'b0;
  endtask

  // The link-up swept over side B's tunnel in steps of 9 cycles from a
  // random first offset, from its first item to past its last. The sweep
  // fails unless most link starts meet a tunneled flit.
  task automatic test_relink_sweep();
    int unsigned hits = 0;
    int unsigned runs = 0;
    for (int unsigned offset = $urandom_range(8); offset <= 144; offset += 9) begin
      test_relink_in_tunnel(offset, hits);
      runs++;
    end
    $display("relink_in_tunnel: %0d of %0d link starts met a tunneled flit at side B", hits, runs);
    if (hits < 10) begin
      `HANDOFF_FAIL($sformatf("relink_in_tunnel: only %0d of %0d link starts met a tunneled flit",
                              hits, runs))
    end
  endtask

  // Peer lost with both planes down, a tunnel of plane 0 cut on plane 1 and
  // flits of both planes unacknowledged on both sides. Both sides clear link
  // retry on both planes, as the cleanup of the interface specification,
  // section 5.9, does, and the flits owed to the lost peer are discarded.
  // Plane 1 then links empty and plane 0 links 150 cycles later with both
  // sides kept. Both sides must start plane 0 from nothing: last good 0xFF,
  // expected number 0 and nothing unacknowledged after the clear, no flit
  // from before the loss delivered, and the first sequenced flit of each
  // side numbered 0.
  task automatic test_peer_lost_clear();
    int unsigned waited;
    start_phase("peer_lost_clear");
    load_pct[0][0] = 100;
    load_pct[1][0] = 100;
    repeat (800) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 100);
    end
    repeat (120) @(posedge clk);
    kill_plane(0, 8);
    waited = 0;
    while ((tunnel_items[0][0] <= 20 || tunnel_items[1][0] <= 20) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 1, 100);
    end
    repeat (30) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      offering_on[s][1] <= 1'b0;
      up[s][1]          <= 1'b0;
      freeze[s][1]      <= 1'b1;
    end
    repeat (50) @(posedge clk);
    // peer lost: route drops the tunnel requests, link retry is cleared
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < 2; p++) begin
        tunnel_valid[s][p] <= 1'b0;
        clear[s][p]        <= 1'b1;
        set_drop(s, p, 0);
      end
    end
    @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < 2; p++) begin
        sent[s][p].delete();
        accepted[s][p]  = 0;
        numbered[s][p]  = 0;
        delivered[s][p] = 0;
      end
    end
    restart <= 1'b1;
    @(posedge clk);
    restart <= 1'b0;
    repeat (20) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < 2; p++) begin
        if (last_good[s][p] !== 8'hFF || exp_seq[s][p] !== 8'h00 || llr_idle[s][p] !== 1'b1
            || tunnel_open[s][p] !== 1'b0) begin
          `HANDOFF_FAIL(
              $sformatf(
                  "%s: side %0d plane %0d after the clear: last good %0h, expected %0h, idle %0b, items open %0b",
                  phase_name, s, p, last_good[s][p], exp_seq[s][p], llr_idle[s][p],
                  tunnel_open[s][p]))
        end
      end
    end
    // plane 1 links empty and both sides become kept; the clear ends with
    // the first link-up
    for (int s = 0; s < 2; s++) begin
      resume[s][1]      <= 1'b0;
      resume[s][0]      <= 1'b1;
      up[s][1]          <= 1'b1;
      freeze[s][1]      <= 1'b0;
      clear[s][0]       <= 1'b0;
      clear[s][1]       <= 1'b0;
      offering_on[s][1] <= 1'b1;
    end
    repeat (150) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      first_watch[s] = 1'b1;
      up[s][0]          <= 1'b1;
    end
    repeat (20) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      freeze[s][0]      <= 1'b0;
      offering_on[s][0] <= 1'b1;
    end
    repeat (1000) @(posedge clk);
    drain(20000);
    for (int s = 0; s < 2; s++) begin
      $display("%s: side %0d delivered %0d and %0d flits after the clear, first plane-0 number sent %0d",
               phase_name, s, delivered[s][0], delivered[s][1], first_watch[s] ? -1 : int'(first_seq[s]));
      if (first_watch[s] || first_seq[s] != 0) begin
        `HANDOFF_FAIL($sformatf("%s: side %0d resumed plane 0 from number %0d, not from 0",
                                phase_name, s, first_seq[s]))
      end
    end
  endtask

  `include "tb_handoff_carrier_cut.svh"

  task automatic finish_run();
    close_run();
    $finish;
  endtask

  initial begin
    int unsigned seed_skip;
    string only;
    seed_skip = $urandom_range(15);
    repeat (seed_skip) @(posedge clk);

    // a phase named on the command line runs alone
    if ($value$plusargs("phase=%s", only)) begin
      case (only)
        "carrier_wrap": test_carrier_wrap();
        "carrier_part": test_carrier_part();
        "carrier_both": test_carrier_both();
        "carrier_again": test_carrier_again();
        "both_back_cut0": test_both_back_cut(0, 0);
        "both_back_cut1": test_both_back_cut(1, 0);
        "both_back_cut0_run": test_both_back_cut(0, 20);
        "both_back_cut1_run": test_both_back_cut(1, 20);
        "relink_in_tunnel": test_relink_sweep();
        "peer_lost_clear": test_peer_lost_clear();
        "carrier_cut_header": test_carrier_cut_sweep();
        "park_at_once": test_park_at_once_sweep();
        "nested_empty": test_nested_empty();
        "empty_replay": test_empty_replay();
        "abandoned_renew": test_abandoned_renew();
        default: begin
          `HANDOFF_FAIL($sformatf("unknown phase %s", only))
        end
      endcase
      finish_run();
    end

    // 1. plane 0 dies in mid-traffic with 2% of each error on both planes,
    // while the lanes hold the transmitters in 30% of the cycles
    start_phase("kill");
    hold_pct = 30;
    set_errors(0, 2);
    set_errors(1, 2);
    repeat (3000 + $urandom_range(500)) @(posedge clk);
    kill_plane(0, 10 + $urandom_range(30));
    wait_done(0);
    repeat (2000) @(posedge clk);
    set_errors(1, 0);
    drain(20000);
    expect_done(0, 0, 0);
    hold_pct = 0;

    // 2. a full window: plane 1 dies with 254 flits unacknowledged, the most
    // new flits the window takes
    start_phase("full_window");
    load_pct[0][1] = 100;
    load_pct[1][1] = 100;
    repeat (200) @(posedge clk);
    // Only A's flits are dropped, so B acknowledges exactly what it has
    // delivered and A's window fills with flits B never saw.
    set_drop(0, 1, 100);
    repeat (600) @(posedge clk);
    kill_plane(1, 20);
    wait_done(1);
    drain(20000);
    expect_done(1, 254, 0);
    if (tunnel_expect[0][1] != 254) begin
      `HANDOFF_FAIL($sformatf("%s: expected a tunnel of 254 flits, got %0d", phase_name,
                              tunnel_expect[0][1]))
    end

    // 3. no flit to tunnel: plane 0 dies after its flits are all delivered
    start_phase("empty");
    repeat (1000) @(posedge clk);
    offering_on[0][0] = 1'b0;
    offering_on[1][0] = 1'b0;
    repeat (300) @(posedge clk);
    kill_plane(0, 12);
    wait_done(0);
    drain(20000);
    for (int s = 0; s < 2; s++) begin
      if (tunnel_expect[s][0] != 0) begin
        `HANDOFF_FAIL($sformatf("%s: side %0d expected an empty tunnel, got %0d flits", phase_name,
                                s, tunnel_expect[s][0]))
      end
    end
    expect_done(0, 0, 0);

    // 4. the survivor replays after a NAK as the tunnel starts
    start_phase("nak");
    load_pct[0][0] = 100;
    load_pct[1][0] = 100;
    repeat (1500) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 100);
    end
    repeat (100) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 0);
    end
    for (int s = 0; s < 2; s++) begin
      offering_on[s][0] <= 1'b0;
      up[s][0]          <= 1'b0;
      freeze[s][0]      <= 1'b1;
    end
    repeat (3) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_flip(s, 1, 100);
    end
    repeat (3) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_flip(s, 1, 0);
    end
    repeat (6) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      tunnel_from[s][0] <= last_good[1-s][0];
      tunnel_expect[s][0] = (numbered[s][0] - 1 - last_good[1-s][0]) % 256;
      tunnel_items[s][0]  = 0;
      tunnel_valid[s][0] <= 1'b1;
    end
    wait_done(0);
    drain(20000);
    expect_done(0, 50, 50);
    for (int s = 0; s < 2; s++) begin
      if (replays_in_tunnel[s][0] == 0) begin
        `HANDOFF_FAIL($sformatf("%s: side %0d survivor did not replay during the tunnel",
                                phase_name, s))
      end
    end

    // 5. 3% of each error on the survivor during a long tunnel
    start_phase("errors");
    load_pct[0][1] = 100;
    load_pct[1][1] = 100;
    repeat (500) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 1, 100);
    end
    repeat (150) @(posedge clk);
    set_errors(0, 3);
    kill_plane(1, 5 + $urandom_range(20));
    wait_done(1);
    repeat (500) @(posedge clk);
    set_errors(0, 0);
    drain(20000);
    expect_done(1, 100, 100);

    // 6. both planes down: the survivor dies during the tunnel and comes back
    // first. Route holds the request, and the tunnel goes on after the
    // survivor's own resume replay.
    start_phase("survivor_back");
    load_pct[0][0] = 100;
    load_pct[1][0] = 100;
    repeat (800) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 100);
    end
    repeat (120) @(posedge clk);
    set_errors(1, 2);
    kill_plane(0, 8);
    repeat (30 + $urandom_range(30)) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      up[s][1]     <= 1'b0;
      resume[s][1] <= 1'b1;
    end
    repeat (100) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      up[s][1] <= 1'b1;
    end
    wait_done(0);
    set_errors(1, 0);
    drain(20000);
    expect_done(0, 60, 60);

    // 7. both planes down: the plane that failed first comes back first.
    // Route drops the first tunnel, the plane resumes its own flits, and the
    // survivor's flits, tunneled ones among them, go over it as a tunnel.
    start_phase("first_back");
    load_pct[0][0] = 100;
    load_pct[1][0] = 100;
    repeat (800) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 100);
    end
    repeat (120) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 1, 100);
    end
    kill_plane(0, 8);
    repeat (40 + $urandom_range(30)) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      offering_on[s][1] <= 1'b0;
      up[s][1]          <= 1'b0;
      resume[s][0]      <= 1'b1;
      resume[s][1]      <= 1'b1;
    end
    repeat (50) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 0);
      set_drop(s, 1, 0);
      tunnel_valid[s][0] <= 1'b0;
      freeze[s][0]       <= 1'b0;
      freeze[s][1]       <= 1'b1;
      up[s][0]           <= 1'b1;
    end
    repeat (30) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      tunnel_from[s][1] <= last_good[1-s][1];
      tunnel_expect[s][1] = (numbered[s][1] - 1 - last_good[1-s][1]) % 256;
      tunnel_items[s][1]  = 0;
      tunnel_valid[s][1] <= 1'b1;
    end
    wait_done(1);
    repeat (20) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      freeze[s][1]      <= 1'b0;
      up[s][1]          <= 1'b1;
      offering_on[s][1] <= 1'b1;
    end
    repeat (600) @(posedge clk);
    drain(20000);
    expect_done(1, 1, 1);

    // 8. plane 0 trains again before its tunnel header is sent (test FT-6 of
    // the protocol models). The survivor's lanes are stopped from the
    // request until plane 0 runs, so no item goes out before the training.
    // The tunnel must still be sent in full while plane 0 runs, with plane
    // 0's transmitter taking no flit and replaying none until it is done,
    // and pack's new plane-0 flits then follow the resume replay.
    start_phase("train_in_tunnel");
    load_pct[0][0] = 100;
    load_pct[1][0] = 100;
    repeat (800) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 100);
    end
    repeat (120) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      lane_stop[s][1] = 1'b1;
    end
    kill_plane(0, 8);
    for (int s = 0; s < 2; s++) begin
      resume[s][0] <= 1'b1;
    end
    repeat (40) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      set_drop(s, 0, 0);
      up[s][0] <= 1'b1;
    end
    repeat (20) @(posedge clk);
    // route opens the receiver of a trained plane whose tunnel goes on
    for (int s = 0; s < 2; s++) begin
      freeze[s][0]      <= 1'b0;
      offering_on[s][0] <= 1'b1;
    end
    repeat (200) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      if (tunnel_items[s][0] != 0) begin
        `HANDOFF_FAIL($sformatf("%s: side %0d tunnel items went out with the survivor stopped",
                                phase_name, s))
      end
      lane_stop[s][1] = 1'b0;
    end
    // Errors on the survivor delay the last tunneled flits behind plane 0's
    // resume replay, so tunneled and wire flits of plane 0 meet at the
    // receiver.
    set_errors(1, 3);
    wait_done(0);
    repeat (600) @(posedge clk);
    set_errors(1, 0);
    drain(20000);
    expect_done(0, 50, 50);

    // 9. test FT-3 of the protocol models: plane 0 trains after its tunnel
    // has ended while its copies are still open on plane 1. Side A's plane
    // 0 must send nothing sequenced until plane 1 has them acknowledged.
    // Pack offers plane-0 flits all along, and side A stops offering at a
    // count that puts side B's next expected plane-0 number inside the
    // tunneled range once 256 or more flits have passed, so a late copy
    // would meet that number. Then the copies go through and at least 300
    // more plane-0 flits follow.
    start_phase("late_copy");
    copies_held_setup(0);
    begin
      int unsigned base;
      int unsigned mid;
      int unsigned waited;
      base = numbered[0][0];
      mid = (tunnel_from[0][0] + tunnel_expect[0][0] / 2) % 256;
      waited = 0;
      while (waited < 2500) begin
        @(posedge clk);
        waited++;
        if (offering_on[0][0] && numbered[0][0] >= base + 256 && numbered[0][0] % 256 == mid) begin
          offering_on[0][0] = 1'b0;
        end
      end
      offering_on[0][0] = 1'b0;
      repeat (600) @(posedge clk);
      if (tunnel_open[0][1] !== 1'b1) begin
        `HANDOFF_FAIL($sformatf("%s: side A plane 1 shows no open copies while they are dropped",
                                phase_name))
      end
      set_drop(0, 1, 0);
      repeat (1500) @(posedge clk);
      offering_on[0][0] = 1'b1;
      wait_numbered(0, 0, base + 300, 20000);
      $display("%s: side A numbered %0d plane-0 flits after the resume, %0d of them early",
               phase_name, numbered[0][0] - base, early_flits[0]);
      if (numbered[0][0] < base + 300) begin
        `HANDOFF_FAIL($sformatf("%s: side A numbered only %0d plane-0 flits after the resume",
                                phase_name, numbered[0][0] - base))
      end
    end
    drain(20000);
    expect_done(0, 100, 0);
    replay_limit = 8'd8;

    // 10. plane 1 dies while plane 0 waits for its copies: the wait ends
    // at plane 1's link-down, plane 0 resumes, and plane 1's flits, the
    // copies among them, are tunneled over plane 0. The copies are dropped
    // as nested ones and every flit is delivered once.
    start_phase("carrier_lost");
    copies_held_setup(0);
    carrier_lost_tail(0);

    // 11. as 10, with side B holding the tunnel header and part of the
    // copies, so the rest of the run arrives in plane 1's tunnel
    start_phase("carrier_lost_run");
    copies_held_setup(20);
    carrier_lost_tail(20);

    // 12. plane 1 dies while plane 0 waits and trains again before its own
    // tunnel is requested, so it replays the copies itself while plane 0
    // resumes in parallel. Every flit is delivered once.
    start_phase("carrier_back");
    copies_held_setup(20);
    repeat (300) @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      watch_copies[s] = 1'b0;
      up[s][1]     <= 1'b0;
      freeze[s][1] <= 1'b1;
      resume[s][1] <= 1'b1;
    end
    repeat (60) @(posedge clk);
    set_drop(0, 1, 0);
    for (int s = 0; s < 2; s++) begin
      up[s][1]     <= 1'b1;
      freeze[s][1] <= 1'b0;
    end
    repeat (1500) @(posedge clk);
    drain(20000);
    replay_limit = 8'd8;

    // 13. test FT-5 of the protocol models: side A's plane-1 flits fail
    // their CRC from the tunnel header until new plane-1 flits follow the
    // copies, so the replay sends the last copy and the next plane-1 flit
    // back to back. Side B must deliver the copy a cycle ahead of that flit.
    start_phase("copy_then_flit");
    load_pct[0][0] = 100;
    load_pct[1][0] = 100;
    load_pct[0][1] = 100;
    load_pct[1][1] = 100;
    repeat (800) @(posedge clk);
    kill_plane(0, 10);
    begin
      int unsigned waited;
      int unsigned base;
      waited = 0;
      while (tunnel_items[0][0] == 0 && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      set_flip(0, 1, 100);
      wait_done(0);
      base = numbered[0][1];
      wait_numbered(0, 1, base + 20, 2000);
      set_flip(0, 1, 0);
    end
    repeat (2000) @(posedge clk);
    drain(20000);
    expect_done(0, 1, 0);
    if (copy_then_wire[1] == 0) begin
      `HANDOFF_FAIL($sformatf("%s: side B delivered no plane-1 flit right behind a copy",
                              phase_name))
    end

    // 14. to 17. both planes down with a started tunnel, and both train in
    // the same cycle, with side B holding none or part of the tunnel
    test_both_back_cut(0, 0);
    test_both_back_cut(1, 0);
    test_both_back_cut(0, 20);
    test_both_back_cut(1, 20);

    finish_run();
  end

  // after the run block, so that the processes above keep their random seeds
  `include "tb_handoff_park_tunnel.svh"

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // the zlib reference against the two values of the interface specification
  initial begin
    crc_msg_t msg;
    msg = '0;
    if (llr_crc32_ref(msg) != 32'h2BCC01E5) begin
      `HANDOFF_FAIL("crc reference: all-zero message")
    end
    msg[23:0] = 24'h01052A;
    if (llr_crc32_ref(msg) != 32'hCEEA131C) begin
      `HANDOFF_FAIL("crc reference: second value")
    end
  end

  // ===========================================================================
  // Problem list
  // ===========================================================================

  // Declared last, so that no process ahead of them takes a new seed.
  // Every failed check is a problem of its site, which keeps the text of its
  // first failure and counts the rest. The run check reads the count line
  // and the numbered lines, and takes the first problem for the FAIL line.
  string       problem_site  [$];
  string       problem_text  [$];
  int unsigned problem_more  [$];
  int unsigned listed_errors;
  bit          run_closed;

  function automatic void list_problem(string file, int line, string text);
    string site;
    site = $sformatf("%s:%0d", file, line);
    listed_errors++;
    foreach (problem_site[k]) begin
      if (problem_site[k] == site) begin
        problem_more[k]++;
        return;
      end
    end
    problem_site.push_back(site);
    problem_text.push_back(text);
    problem_more.push_back(0);
  endfunction

  function automatic string problem_line(int k);
    if (problem_more[k] == 0) return problem_text[k];
    return $sformatf("%s (%0d more)", problem_text[k], problem_more[k]);
  endfunction

  // An error counted without its entry would leave a listed run passing the
  // run check, so any gap between the two counts is a problem of its own.
  function automatic void close_run();
    if (run_closed) return;
    run_closed = 1'b1;
    if (errors != listed_errors) begin
      problem_site.push_back("");
      problem_text.push_back($sformatf("unlisted errors: %0d", int'(errors) - int'(listed_errors)));
      problem_more.push_back(0);
    end
    $display("errors: %0d", errors);
    $display("problems: %0d", problem_text.size());
    foreach (problem_text[k]) $display("problem %0d: %s", k + 1, problem_line(k));
    if (problem_text.size() == 0) begin
      $display("PASS test-handoff");
    end else begin
      $display("FAIL test-handoff: %s", problem_line(0));
    end
  endfunction

  // The order checkers raise their own errors, which the bench cannot count.
  // Their properties are repeated here on the checkers' own signals, with the
  // same clock, reset and sampling, to list each failure.
  for (genvar s = 0; s < 2; s++) begin : g_listed
    for (genvar p = 0; p < 2; p++) begin : g_plane
      logic            deliver;
      logic            restarting;
      logic            header;
      logic [TagW-1:0] deliver_tag;
      logic [TagW-1:0] accepted_tag;
      logic [TagW-1:0] delivered_tag;
      logic [TagW-1:0] pending;

      assign deliver       = g_side[s].u_check.g_plane[p].u_order.deliver_i;
      assign restarting    = g_side[s].u_check.g_plane[p].u_order.restart_i;
      assign header        = g_side[s].u_check.g_plane[p].header_delivered;
      assign deliver_tag   = g_side[s].u_check.g_plane[p].u_order.deliver_tag_i;
      assign accepted_tag  = g_side[s].u_check.g_plane[p].u_order.accepted_q;
      assign delivered_tag = g_side[s].u_check.g_plane[p].u_order.delivered_q;
      assign pending       = g_side[s].u_check.g_plane[p].u_order.pending;

      order_next :
      assert property (@(posedge clk) disable iff (!rst_n)
          deliver && !restarting |-> deliver_tag == delivered_tag)
      else
        checker_failed(`__FILE__, `__LINE__, $sformatf(
                       "%s: side %0d plane %0d order check order_next: tag %0d delivered, %0d due",
                       phase_name, s, p, $sampled(deliver_tag), $sampled(delivered_tag)));

      order_ahead :
      assert property (@(posedge clk) disable iff (!rst_n)
          deliver && !restarting |-> accepted_tag != delivered_tag)
      else
        checker_failed(`__FILE__, `__LINE__, $sformatf(
                       "%s: side %0d plane %0d order check order_ahead: delivery with none pending",
                       phase_name, s, p));

      order_window :
      assert property (@(posedge clk) disable iff (!rst_n) pending <= TagW'(MaxOutstanding))
      else
        checker_failed(`__FILE__, `__LINE__, $sformatf(
                       "%s: side %0d plane %0d order check order_window: %0d pending", phase_name,
                       s, p, $sampled(pending)));

      no_header :
      assert property (@(posedge clk) disable iff (!rst_n) !header)
      else
        checker_failed(`__FILE__, `__LINE__, $sformatf(
                       "%s: side %0d plane %0d delivered a tunnel header (no_header)", phase_name,
                       s, p));
    end
  end

  // the checkers' parameter check, order_tag_space
  initial begin
    if (!(MaxOutstanding < (1 << TagW))) begin
      checker_failed(`__FILE__, `__LINE__,
                     "order check order_tag_space: window not below the tags");
    end
  end

  function automatic void checker_failed(string file, int line, string text);
    errors++;
    list_problem(file, line, text);
  endfunction

  // a run that ends early, on a fatal error or a finish elsewhere
  final begin
    if (!run_closed) begin
      `HANDOFF_FAIL($sformatf("run ended in phase %s at cycle %0d before its end checks",
                              phase_name, cycle))
      close_run();
    end
  end

  // after every process above, so their random streams stay as they were
  `include "tb_handoff_nested_empty.svh"
  `include "tb_handoff_empty_replay.svh"
  `include "tb_handoff_renew.svh"

endmodule

`undef HANDOFF_FAIL
