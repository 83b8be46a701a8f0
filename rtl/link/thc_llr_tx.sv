// =============================================================================
// thc_llr_tx.sv : link retry transmitter with go-back-N replay
// =============================================================================

`include "thc_assert.svh"

module thc_llr_tx #(
    parameter  int unsigned SeqW           = 8,
    parameter  int unsigned SlotW          = 952,
    parameter  int unsigned ReplayDepth    = 256,
    parameter  int unsigned MaxOutstanding = 255,
    parameter  int unsigned TimerW         = 16,
    parameter  int unsigned LimitW         = 8,
    parameter  int unsigned LaneCodeW      = 6,
    parameter  int unsigned CrcChunks      = 14,
    parameter  int unsigned Plane          = 0,
    localparam int unsigned CtrlW          = 2 * SeqW + 2 + LaneCodeW,
    localparam int unsigned CrcW           = 32,
    localparam int unsigned PayloadW       = SlotW + CrcW + CtrlW,
    localparam int unsigned AddrW          = $clog2(ReplayDepth)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  logic                 resume_i,
    input  logic                 clear_i,
    input  logic [     SeqW-1:0] peer_last_good_i,
    input  logic                 run_i,
    input  logic                 up_i,
    input  logic                 tx_valid_i,
    input  logic [    SlotW-1:0] tx_slots_i,
    output logic                 tx_ready_o,
    output logic                 tx_valid_o,
    output logic [ PayloadW-1:0] tx_payload_o,
    input  logic                 tx_ready_i,
    input  logic [LaneCodeW-1:0] lc_tx_i,
    input  logic                 ack_valid_i,
    input  logic [     SeqW-1:0] ack_seq_i,
    input  logic                 nak_i,
    input  logic [     SeqW-1:0] last_good_i,
    input  logic                 nak_send_i,
    input  logic [   TimerW-1:0] cfg_ack_timeout_i,
    input  logic [   LimitW-1:0] cfg_replay_limit_i,
    output logic                 replay_limit_o,
    output logic                 cnt_tx_flit_o,
    output logic                 cnt_replay_o,
    output logic                 idle_o,
    input  logic                 park_i,
    input  logic                 tunnel_valid_i,
    input  logic [     SeqW-1:0] tunnel_from_i,
    output logic                 tunnel_out_valid_o,
    output logic [    SlotW-1:0] tunnel_out_slots_o,
    input  logic                 tunnel_out_ready_i,
    output logic                 tunnel_done_o,
    output logic [     SeqW-1:0] tunnel_high_o,
    input  logic                 tunnel_in_hold_i,
    input  logic                 tunnel_in_valid_i,
    input  logic [    SlotW-1:0] tunnel_in_slots_i,
    output logic                 tunnel_in_ready_o,
    output logic                 tunnel_in_open_o,
    input  logic                 tunnel_out_open_i,
    output logic [     SeqW-1:0] tunnel_cover_o,
    input  logic [     SeqW-1:0] tunnel_in_cover_i
);

  typedef logic [SeqW-1:0] seq_t;

  localparam seq_t SeqOne = seq_t'(1);
  localparam seq_t MaxOut = seq_t'(MaxOutstanding);
  localparam seq_t MaxNew = seq_t'(MaxOutstanding - 1);

  // ===========================================================================
  // Link start
  // ===========================================================================

  // A link that starts empty, or a clear while the link is stopped (peer
  // lost), empties the window and the replay buffer and drops held tunnel
  // items, as reset does.
  logic clear;
  logic resume;

  assign clear  = (start_i && !resume_i) || clear_i;
  assign resume = start_i && resume_i;

  // ===========================================================================
  // Lane pacing
  // ===========================================================================

  // The lane leaves tx_ready_i low in the second cycle of a half-width flit.
  // The output flit, every stage behind it and the replay pointer then hold.
  // The pipeline moves on while up_i is low whatever the lane says, so that
  // a flit held across a link-down is composed again and no stale ack goes
  // out on the new link.
  logic advance;

  assign advance = tx_ready_i || !up_i;

  // ===========================================================================
  // Window and acknowledgements
  // ===========================================================================

  seq_t next_seq_q, next_seq_d;
  seq_t acked_q, acked_d;
  seq_t outstanding;
  seq_t ack_dist;
  seq_t peer_dist;
  logic ack_take;
  logic peer_take;
  logic idle_now;
  logic accept;
  logic ready_q, ready_d;
  logic replay_q, replay_d;

  assign outstanding = next_seq_q - acked_q - SeqOne;
  assign ack_dist    = ack_seq_i - acked_q;
  assign ack_take    = run_i && ack_valid_i && (ack_dist != '0) && (ack_dist <= outstanding);
  assign idle_now    = (next_seq_q == acked_q + SeqOne);

  // A resumed link takes the peer's last good sequence number from training
  // as an ack, under the same window check.
  assign peer_dist   = peer_last_good_i - acked_q;
  assign peer_take   = resume && (peer_dist != '0) && (peer_dist <= outstanding);

  always_comb begin
    acked_d = acked_q;
    if (ack_take) begin
      acked_d = ack_seq_i;
    end else if (peer_take) begin
      acked_d = peer_last_good_i;
    end
    if (clear) begin
      acked_d = '1;
    end
  end

  // Tunneled flits of the other plane go ahead of pack for as long as the
  // tunnel is requested, also in the cycles before its first word is ready.
  logic             take_ready;
  logic [SlotW-1:0] new_slots;

  // A flit that pack built for this plane before it went down is parked in
  // the replay buffer as the next sequenced flit, so that the resume or the
  // tunnel carries it in order. New flits stop one short of MaxOutstanding,
  // so the park always has room and the tunnel count always holds it.
  logic             park;
  logic             park_due;
  logic             room_q;
  logic             room_d;
  logic             ran_q;

  // only a link that has run since reset or the last clear keeps its
  // buffer across the next start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ran_q <= 1'b0;
    end else if (clear) begin
      ran_q <= 1'b0;
    end else if (run_i) begin
      ran_q <= 1'b1;
    end
  end

  // The own tunnel holds the transmitter, set ahead of the uses below.
  logic tunnel_busy;
  logic tsrc_started_q;

  // Copies of this plane's flits that the other plane has taken and not yet
  // had acknowledged hold the transmitter as the own tunnel does. New or
  // replayed numbers could otherwise wrap onto a copy still to be delivered.
  logic own_hold;

  assign own_hold = tunnel_busy || tunnel_out_open_i;

  // Carried items of the other plane, declared ahead of the replay control
  // that waits on them.
  logic carry_held_q;
  logic carry_open_q;
  logic carry_dropped_q;
  logic header_next_q;
  logic header_wait;

  // The own tunnel source starts only once a due park is done, so the
  // parked flit is at or below its tunnel_last. A request raised in the
  // cycle the park enable rises therefore delays the start by the park.
  assign park_due = park_i && ran_q && !run_i && !start_i && tx_valid_i && room_q;
  assign park = park_due && !replay_q && !tsrc_started_q;
  assign take_ready = ready_q && run_i && up_i && advance && !own_hold;
  assign tx_ready_o = (take_ready || park) && !tunnel_in_hold_i;
  assign tunnel_in_ready_o = take_ready && tunnel_in_hold_i && !header_wait;
  assign accept = (tx_valid_i && tx_ready_o) || (tunnel_in_valid_i && tunnel_in_ready_o);
  assign new_slots = tunnel_in_hold_i ? tunnel_in_slots_i : tx_slots_i;
  assign next_seq_d = clear ? '0 : next_seq_q + seq_t'(accept);

  // ===========================================================================
  // Replay control
  // ===========================================================================

  // Replay decisions use the registered window only, to keep the ack compare
  // off the control path. A replay started beside an ack may resend flits that
  // ack just covered, which the receiver drops as duplicates.
  logic replaying;
  seq_t replay_ptr_q, replay_ptr_d;
  logic [TimerW-1:0] timer_q, timer_d;
  logic [LimitW-1:0] fail_q, fail_d;
  logic timer_hit;
  logic trigger;
  logic limit_hit;
  logic start;
  seq_t resume_ptr;
  logic resume_replay;

  // While the plane's own tunnel is sent, or its copies wait on the other
  // plane, the link runs with idle flits only, so a replay waits and the ack
  // timer stands still. A replay that holds carried items waits one cycle
  // more, until their open flag holds the other plane.
  assign replaying     = replay_q && run_i && !own_hold && (carry_open_q || !carry_held_q);
  assign timer_hit     = !idle_now && (timer_q >= cfg_ack_timeout_i);
  assign trigger       = run_i && (nak_i || timer_hit) && !idle_now && !own_hold;
  assign limit_hit     = trigger && (fail_q >= cfg_replay_limit_i);
  assign start         = trigger && !limit_hit;

  // a resumed link replays every flit after the peer's last good one
  assign resume_ptr    = (peer_take ? peer_last_good_i : acked_q) + SeqOne;
  assign resume_replay = resume && (resume_ptr != next_seq_q);

  always_comb begin
    replay_d     = replay_q;
    replay_ptr_d = replay_ptr_q;
    if (start) begin
      replay_d     = 1'b1;
      replay_ptr_d = acked_q + SeqOne;
    end else if (replaying && advance) begin
      replay_ptr_d = replay_ptr_q + SeqOne;
      replay_d     = (replay_ptr_q + SeqOne != next_seq_q);
    end
    if (!run_i) begin
      replay_d = 1'b0;
    end
    if (start_i) begin
      replay_d     = resume_replay;
      replay_ptr_d = resume_ptr;
    end
  end

  // a replay that ends in no acknowledgement counts toward the limit
  always_comb begin
    fail_d = (ack_take ? '0 : fail_q) + LimitW'(start);
    if (start_i) begin
      fail_d = '0;
    end
  end

  always_comb begin
    timer_d = timer_q;
    if (timer_q != '1) begin
      timer_d = timer_q + 1'b1;
    end
    if (ack_take || start || idle_now || !run_i || start_i || own_hold) begin
      timer_d = '0;
    end
  end

  // New flits stop at MaxOutstanding - 1 unacknowledged and a park may add
  // the last one. The sums against acked_d are formed before the ack and
  // accept selects. A resume can leave a parked flit outstanding, so both
  // counts close the window.
  localparam seq_t FullOffset = seq_t'(MaxOutstanding);
  localparam seq_t LastOffset = seq_t'(MaxOutstanding + 1);

  seq_t full_seq_d;
  seq_t last_seq_d;
  logic at_last_d;

  always_comb begin
    full_seq_d = acked_q + FullOffset;
    last_seq_d = acked_q + LastOffset;
    if (ack_take) begin
      full_seq_d = ack_seq_i + FullOffset;
      last_seq_d = ack_seq_i + LastOffset;
    end else if (peer_take) begin
      full_seq_d = peer_last_good_i + FullOffset;
      last_seq_d = peer_last_good_i + LastOffset;
    end
    if (clear) begin
      full_seq_d = '1 + FullOffset;
      last_seq_d = '1 + LastOffset;
    end
    at_last_d = (next_seq_d == last_seq_d);
    room_d    = !at_last_d;
    ready_d   = !replay_d && !at_last_d && (next_seq_d != full_seq_d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q   <= '0;
      acked_q      <= '1;
      ready_q      <= 1'b0;
      room_q       <= 1'b1;
      replay_q     <= 1'b0;
      replay_ptr_q <= '0;
      timer_q      <= '0;
      fail_q       <= '0;
    end else begin
      next_seq_q   <= next_seq_d;
      acked_q      <= acked_d;
      ready_q      <= ready_d;
      room_q       <= room_d;
      replay_q     <= replay_d;
      replay_ptr_q <= replay_ptr_d;
      timer_q      <= timer_d;
      fail_q       <= fail_d;
    end
  end

  // ===========================================================================
  // Carried tunnel items
  // ===========================================================================

  // The items taken since the last tunnel header are held until the ack
  // passes the last one, across link-downs, and open only while the link
  // runs. A stopped link clears the open flag, because the other plane must
  // then resume to carry this plane's own tunnel. A replay that holds items
  // sets it again before it sends them.
  seq_t carry_last_q;
  seq_t carry_hdr_q;
  seq_t carry_dist;
  logic carry_take;
  logic carry_header;
  logic carry_window;
  logic carry_held_d;
  logic carry_open_d;

  assign carry_take = tunnel_in_valid_i && tunnel_in_ready_o;
  assign carry_header = carry_take && header_next_q;
  assign carry_dist = carry_last_q - acked_q;
  assign carry_window = carry_held_q && (carry_dist != '0) && (carry_dist <= outstanding);
  assign carry_held_d = !clear && (carry_take || carry_window);
  assign carry_open_d = run_i && !start_i
                        && (carry_take || (carry_window && (carry_open_q || (replay_q && !own_hold))));

  // the header of a new tunnel waits until the items of the last one are acknowledged
  assign header_wait = header_next_q && carry_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_last_q  <= '0;
      carry_hdr_q   <= '0;
      carry_held_q  <= 1'b0;
      carry_open_q  <= 1'b0;
      header_next_q <= 1'b1;
    end else begin
      carry_held_q <= carry_held_d;
      carry_open_q <= carry_open_d;
      if (carry_take) begin
        carry_last_q <= next_seq_q;
      end
      if (carry_header) begin
        carry_hdr_q <= next_seq_q;
      end
      if (!tunnel_in_hold_i) begin
        header_next_q <= 1'b1;
      end else if (carry_take) begin
        header_next_q <= 1'b0;
      end
    end
  end

  assign tunnel_in_open_o = carry_open_q;

  // Void items. The other plane's cover count says how many items after the
  // header its own link has had acknowledged. The largest count seen since
  // the header is kept, and a replayed item within it goes as a void item.
  // The item position is formed only for a replay pointer at or before the
  // last item, both inside the window, so it cannot wrap.
  seq_t void_upto_q;
  seq_t void_bound;
  seq_t item_index;
  seq_t item_count;
  seq_t ptr_dist;
  logic replay_item;
  logic replay_void;

  assign void_bound = (tunnel_in_cover_i > void_upto_q) ? tunnel_in_cover_i : void_upto_q;
  assign item_index = replay_ptr_q - carry_hdr_q;
  assign item_count = carry_last_q - carry_hdr_q;
  assign ptr_dist = replay_ptr_q - acked_q;
  assign replay_item = carry_window && (ptr_dist <= carry_dist) && (item_index != '0)
                       && (item_index <= item_count);
  assign replay_void = replay_item && (item_index <= void_bound) && !carry_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      void_upto_q <= '0;
    end else if (carry_header) begin
      void_upto_q <= '0;
    end else begin
      void_upto_q <= void_bound;
    end
  end

  // ===========================================================================
  // Header of an abandoned tunnel
  // ===========================================================================

  // A tunnel abandoned part way leaves its header announcing more items than
  // were carried, and a flit parked after the last item would be counted as
  // one of them. Once a flit is parked behind held items, the header is read
  // back with tunnel_last cut to the items taken, so the count ends there. A
  // tunnel that goes on after an outage never sees a park, because the hold
  // keeps pack's flit out.
  localparam int unsigned GoodLo = 8;
  localparam int unsigned LastLo = GoodLo + SeqW + 1;
  localparam int unsigned OutageLo = LastLo + SeqW;
  localparam int unsigned OutageW = 8;
  localparam logic [OutageW-1:0] OutageEmpty = 8'hFE;
  localparam int unsigned HeaderW = OutageLo + OutageW;
  localparam int unsigned HeaderWideW = (SlotW > HeaderW) ? SlotW : HeaderW;

  seq_t carry_tlast_q;
  logic carry_parked_q;
  logic read_header_q;
  seq_t header_good;

  assign header_good = seq_t'(HeaderWideW'(tunnel_in_slots_i) >> GoodLo);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_tlast_q  <= '0;
      carry_parked_q <= 1'b0;
    end else begin
      if (carry_header) begin
        carry_tlast_q <= header_good;
      end else if (carry_take) begin
        carry_tlast_q <= carry_tlast_q + SeqOne;
      end
      if (carry_header) begin
        carry_parked_q <= 1'b0;
      end else if (park && tx_ready_o && carry_held_q) begin
        carry_parked_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Own tunnel cover
  // ===========================================================================

  // Items of this plane's latest tunnel that its own link has had
  // acknowledged. The ack is at or above the tunnel's last_good from the
  // first link start after the request, because it is then the peer's
  // receive count, and it stays below tunnel_last, inside the window, until
  // it passes it, which sets the sticky all.
  logic tsrc_start;
  seq_t tsrc_from;
  seq_t tsrc_last;
  seq_t cover_from_q;
  seq_t cover_last_q;
  logic cover_valid_q;
  logic cover_ran_q;
  logic cover_all_q;
  seq_t cover_q;
  seq_t cover_left;
  logic cover_pending;

  assign cover_left    = cover_last_q - acked_q;
  assign cover_pending = (cover_left != '0) && (cover_left <= outstanding);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_from_q  <= '0;
      cover_last_q  <= '0;
      cover_valid_q <= 1'b0;
      cover_ran_q   <= 1'b0;
      cover_all_q   <= 1'b0;
      cover_q       <= '0;
    end else begin
      if (clear) begin
        cover_valid_q <= 1'b0;
        cover_ran_q   <= 1'b0;
        cover_all_q   <= 1'b0;
      end else if (tsrc_start) begin
        cover_from_q  <= tsrc_from;
        cover_last_q  <= tsrc_last;
        cover_valid_q <= 1'b1;
        cover_ran_q   <= resume;
        cover_all_q   <= 1'b0;
      end else if (resume && cover_valid_q) begin
        cover_ran_q <= 1'b1;
      end else if (cover_ran_q && !cover_pending) begin
        cover_all_q <= 1'b1;
      end
      if (cover_all_q || (cover_ran_q && !cover_pending)) begin
        cover_q <= '1;
      end else if (cover_ran_q) begin
        cover_q <= acked_q - cover_from_q;
      end else begin
        cover_q <= '0;
      end
    end
  end

  assign tunnel_cover_o = cover_q;

  // ===========================================================================
  // Replay RAM
  // ===========================================================================

  logic             ram_req;
  logic [AddrW-1:0] ram_addr;
  logic [SlotW-1:0] ram_rdata;
  logic [SlotW-1:0] ram_word;
  logic             tunnel_read;
  logic [AddrW-1:0] tunnel_addr;
  seq_t             tunnel_seq;

  // A read is issued only when stage 1 moves, so the read data waits in the
  // RAM output across a hold. The tunnel source reads only while the
  // transmitter neither writes nor replays, and not while stage 1 holds a
  // replay word.
  logic             ram_free;
  assign ram_req = accept || (replaying && advance) || tunnel_read;
  assign ram_addr = tunnel_read ? tunnel_addr
                  : (accept ? next_seq_q[AddrW-1:0] : replay_ptr_q[AddrW-1:0]);

  thc_ram_1p #(
      .Depth(ReplayDepth),
      .Width(SlotW)
  ) u_replay_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (accept),
      .addr_i (ram_addr),
      .wdata_i(new_slots),
      .rdata_o(ram_rdata)
  );

  // The RAM output holds the word of the last read. Once the ack has passed
  // the header, its address can hold a newer flit, so the header counts as
  // read only while it is unacknowledged.
  seq_t header_dist;
  logic header_unacked;

  assign header_dist    = carry_hdr_q - acked_q;
  assign header_unacked = carry_window && (header_dist != '0) && (header_dist <= carry_dist);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_header_q <= 1'b0;
    end else if (ram_req && !accept) begin
      read_header_q <= header_unacked && (ram_addr == carry_hdr_q[AddrW-1:0]);
    end
  end

  // ===========================================================================
  // Items dropped by the own tunnel
  // ===========================================================================

  // The own tunnel header ends the peer's count of the held items, because
  // the other plane carries this plane's flits only once it has resumed its
  // own. A tunnel that starts at or after the held header, so that the peer
  // took it, sends every held item again as an empty tunnel header of the
  // other plane, also in a later replay. The peer counts it on this plane
  // and delivers nothing, and a first one that meets a count still open
  // ends it, so a flit parked behind the items is delivered as this plane's
  // own. A tunnel that starts before the header carries it and its items as
  // nested copies, unless this link has the header acknowledged: the peer
  // then took it all the same, and a last_good from before the header is
  // only older than the peer's count.
  seq_t from_index;
  logic from_held;
  logic header_taken;
  seq_t read_seq;
  seq_t read_dist;
  seq_t read_index;
  logic read_held;
  logic read_dropped_q;

  assign read_seq = tunnel_read ? tunnel_seq : replay_ptr_q;
  assign read_dist = read_seq - acked_q;
  assign read_index = read_seq - carry_hdr_q;

  assign from_index = tsrc_from - carry_hdr_q;
  assign from_held = carry_held_q && (from_index <= item_count);
  assign header_taken = carry_window && !header_unacked;

  assign read_held  = carry_window && (read_dist != '0) && (read_dist <= carry_dist)
                      && (read_index <= item_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_dropped_q <= 1'b0;
      read_dropped_q  <= 1'b0;
    end else begin
      if (clear || carry_header) begin
        carry_dropped_q <= 1'b0;
      end else if (tsrc_start && (from_held || header_taken)) begin
        carry_dropped_q <= 1'b1;
      end
      if (ram_req && !accept) begin
        read_dropped_q <= carry_dropped_q && read_held;
      end
    end
  end

  logic [HeaderWideW-1:0] read_wide;
  seq_t                   read_good;
  seq_t                   read_last;

  assign read_wide = HeaderWideW'(ram_rdata);
  assign read_good = read_wide[GoodLo+:SeqW];
  assign read_last = read_wide[LastLo+:SeqW];

  localparam int unsigned TypeW = 5;
  localparam logic [TypeW-1:0] TypePlaneDown = TypeW'(2);
  localparam int unsigned PlaneBit = 7;
  localparam int unsigned TunnelBit = GoodLo + SeqW;

  function automatic logic [SlotW-1:0] empty_header();
    logic [HeaderWideW-1:0] word;
    word                    = '0;
    word[TypeW-1:0]         = TypePlaneDown;
    word[PlaneBit]          = 1'(1 - Plane);
    word[TunnelBit]         = 1'b1;
    word[OutageLo+:OutageW] = OutageEmpty;
    return word[SlotW-1:0];
  endfunction

  localparam logic [SlotW-1:0] EmptySlots = empty_header();

  always_comb begin
    logic [HeaderWideW-1:0] word;
    word = read_wide;
    if (read_header_q && carry_parked_q && carry_held_q) begin
      word[LastLo+:SeqW] = carry_tlast_q;
    end
    ram_word = read_dropped_q ? EmptySlots : word[SlotW-1:0];
  end

  // ===========================================================================
  // Tunnel source
  // ===========================================================================

  thc_llr_tsrc #(
      .SeqW       (SeqW),
      .SlotW      (SlotW),
      .ReplayDepth(ReplayDepth),
      .Plane      (Plane)
  ) u_tsrc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tunnel_valid_i(tunnel_valid_i),
      .tunnel_from_i (tunnel_from_i),
      .next_seq_i    (next_seq_q),
      .ram_free_i    (ram_free),
      .busy_o        (tunnel_busy),
      .ram_read_o    (tunnel_read),
      .ram_addr_o    (tunnel_addr),
      .ram_seq_o     (tunnel_seq),
      .ram_rdata_i   (ram_word),
      .out_valid_o   (tunnel_out_valid_o),
      .out_slots_o   (tunnel_out_slots_o),
      .out_ready_i   (tunnel_out_ready_i),
      .done_o        (tunnel_done_o),
      .high_o        (tunnel_high_o),
      .start_o       (tsrc_start),
      .from_o        (tsrc_from),
      .last_o        (tsrc_last)
  );

  // ===========================================================================
  // Transmit stages
  // ===========================================================================

  logic s1_ram;
  logic s1_seqd;

  thc_llr_tx_pipe #(
      .SeqW     (SeqW),
      .SlotW    (SlotW),
      .LaneCodeW(LaneCodeW),
      .CrcChunks(CrcChunks),
      .Plane    (Plane)
  ) u_pipe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .clear_i     (clear),
      .resume_i    (resume_i),
      .run_i       (run_i),
      .up_i        (up_i),
      .advance_i   (advance),
      .accept_i    (accept),
      .replaying_i (replaying),
      .void_i      (replay_void),
      .replay_ptr_i(replay_ptr_q),
      .next_seq_i  (next_seq_q),
      .new_slots_i (new_slots),
      .ram_rdata_i (ram_word),
      .lc_tx_i     (lc_tx_i),
      .last_good_i (last_good_i),
      .nak_send_i  (nak_send_i),
      .s1_ram_o    (s1_ram),
      .s1_seqd_o   (s1_seqd),
      .tx_valid_o  (tx_valid_o),
      .tx_payload_o(tx_payload_o)
  );

  // A replay word in stage 1 keeps the RAM for one more cycle. Waiting on
  // the stage 1 flag alone keeps the lane pacing select off this path. A
  // due park writes the RAM first, which also holds the source's start.
  assign ram_free = (!run_i || tunnel_busy) && !s1_ram && !park_due;

  // tunnel source started on the current request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tsrc_started_q <= 1'b0;
    end else if (!tunnel_valid_i) begin
      tsrc_started_q <= 1'b0;
    end else if (tsrc_start) begin
      tsrc_started_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Counts
  // ===========================================================================

  logic replay_limit_q;
  logic cnt_tx_flit_q;
  logic cnt_replay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_limit_q <= 1'b0;
      cnt_tx_flit_q  <= 1'b0;
      cnt_replay_q   <= 1'b0;
    end else begin
      replay_limit_q <= limit_hit;
      cnt_tx_flit_q  <= accept;
      cnt_replay_q   <= start;
    end
  end

  assign replay_limit_o = replay_limit_q;
  assign cnt_tx_flit_o  = cnt_tx_flit_q;
  assign cnt_replay_o   = cnt_replay_q;
  assign idle_o         = (next_seq_q == acked_q + SeqOne);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT_INIT(llr_tx_depth_pow2, (ReplayDepth & (ReplayDepth - 1)) == 0)
  `THC_ASSERT_INIT(llr_tx_window_fits, MaxOutstanding <= ReplayDepth)
  `THC_ASSERT_INIT(llr_tx_window_seq, MaxOutstanding < (1 << SeqW))
  `THC_ASSERT(llr_tx_no_accept_in_replay, !(accept && replay_q), clk_i, rst_ni)
  `THC_ASSERT_INIT(llr_tx_window_new, MaxOutstanding >= 2)
  `THC_ASSERT(llr_tx_no_accept_when_full, accept && run_i |-> (outstanding < MaxNew), clk_i, rst_ni)
  if (MaxOutstanding < (1 << SeqW) - 1) begin : g_window_check
    `THC_ASSERT(llr_tx_window, outstanding <= MaxOut, clk_i, rst_ni)
  end
  `THC_ASSERT_KNOWN(llr_tx_ready_known, tx_ready_o, clk_i, rst_ni)
  `THC_ASSERT(llr_tx_park_fits, park |-> (outstanding < MaxOut), clk_i, rst_ni)
  // no flit waits for its park when the own tunnel fixes tunnel_last
  `THC_ASSERT(llr_tx_park_before_tunnel, tsrc_start |-> !park_due, clk_i, rst_ni)
  `THC_ASSERT(llr_tx_tunnel_in_held, tunnel_in_valid_i |-> tunnel_in_hold_i, clk_i, rst_ni)
  `THC_ASSERT(llr_tx_tunnel_ram_excl, tunnel_read |-> !accept && !replaying, clk_i, rst_ni)
  `THC_ASSERT(llr_tx_payload_known, tx_valid_o |-> !$isunknown(tx_payload_o), clk_i, rst_ni)
  `THC_ASSERT(llr_tx_no_seq_while_copies_open, tunnel_out_open_i && run_i && advance |=> !s1_seqd,
              clk_i, rst_ni)
  `THC_ASSERT(llr_tx_carry_open_unacked, carry_open_q && !$past(ack_take) |-> !idle_now, clk_i,
              rst_ni)
  `THC_ASSERT(llr_tx_no_mutual_hold, !(carry_open_q && tunnel_out_open_i), clk_i, rst_ni)
  // carried items: open only while held, sent again only under the copy wait
  `THC_ASSERT(llr_tx_open_is_held, carry_open_q |-> carry_held_q, clk_i, rst_ni)
  `THC_ASSERT(llr_tx_replay_held_open, replaying && carry_held_q |-> carry_open_q, clk_i, rst_ni)
  `THC_ASSERT(llr_tx_header_alone_held, carry_header |-> !carry_held_q, clk_i, rst_ni)
  // a cut header never announces more items than it did
  `THC_ASSERT(
      llr_tx_header_cut_short,
      read_header_q && carry_parked_q && carry_held_q |-> seq_t'(carry_tlast_q - read_good) <= seq_t'(read_last - read_good),
      clk_i, rst_ni)
  `THC_ASSERT(llr_tx_void_in_replay, replay_void && replaying |-> carry_open_q && item_index != '0,
              clk_i, rst_ni)
  // own cover: the ack stays inside the tunnel range until it passes it
  `THC_ASSERT(
      llr_tx_cover_in_range,
      cover_ran_q && !cover_all_q && cover_pending |-> (acked_q - cover_from_q) < (cover_last_q - cover_from_q),
      clk_i, rst_ni)
  `THC_ASSERT(llr_tx_cover_rises, !$past(clear, 2) && !$past(tsrc_start, 2) |-> cover_q >= $past
                                  (cover_q), clk_i, rst_ni)

endmodule
