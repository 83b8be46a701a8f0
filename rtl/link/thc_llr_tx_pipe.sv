// =============================================================================
// thc_llr_tx_pipe.sv : link retry transmit stages, idle fill and CRC
// =============================================================================

`include "thc_assert.svh"

module thc_llr_tx_pipe #(
    parameter  int unsigned SeqW      = 8,
    parameter  int unsigned SlotW     = 952,
    parameter  int unsigned LaneCodeW = 6,
    parameter  int unsigned CrcChunks = 14,
    parameter  int unsigned Plane     = 0,
    localparam int unsigned CtrlW     = 2 * SeqW + 2 + LaneCodeW,
    localparam int unsigned CrcW      = 32,
    localparam int unsigned PayloadW  = SlotW + CrcW + CtrlW
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  logic                 clear_i,
    input  logic                 resume_i,
    input  logic                 run_i,
    input  logic                 up_i,
    input  logic                 advance_i,
    input  logic                 accept_i,
    input  logic                 replaying_i,
    input  logic                 void_i,
    input  logic [     SeqW-1:0] replay_ptr_i,
    input  logic [     SeqW-1:0] next_seq_i,
    input  logic [    SlotW-1:0] new_slots_i,
    input  logic [    SlotW-1:0] ram_rdata_i,
    input  logic [LaneCodeW-1:0] lc_tx_i,
    input  logic [     SeqW-1:0] last_good_i,
    input  logic                 nak_send_i,
    output logic                 s1_ram_o,
    output logic                 s1_seqd_o,
    output logic                 tx_valid_o,
    output logic [ PayloadW-1:0] tx_payload_o
);

  typedef logic [SeqW-1:0] seq_t;

  // idle fill, x^32+x^22+x^2+x+1 as a left-shifting Galois LFSR
  localparam logic [31:0] LfsrSeed = 32'h0000_0001;
  localparam logic [31:0] LfsrTaps = 32'h0040_0007;

  // void item: a tunnel header of the other plane with the outage field set
  localparam int unsigned TypeW = 5;
  localparam logic [TypeW-1:0] TypePlaneDown = TypeW'(2);
  localparam int unsigned PlaneBit = 7;
  localparam int unsigned TunnelBit = 8 + SeqW;
  localparam int unsigned VoidLo = TunnelBit + 1 + SeqW;
  localparam int unsigned OutageW = 8;
  localparam int unsigned VoidW = VoidLo + OutageW;
  localparam int unsigned WideW = (SlotW > VoidW) ? SlotW : VoidW;

  function automatic logic [SlotW-1:0] void_item();
    logic [WideW-1:0] word;
    word                  = '0;
    word[TypeW-1:0]       = TypePlaneDown;
    word[PlaneBit]        = 1'(1 - Plane);
    word[TunnelBit]       = 1'b1;
    word[VoidLo+:OutageW] = '1;
    return word[SlotW-1:0];
  endfunction

  localparam logic [SlotW-1:0] VoidSlots = void_item();

  function automatic logic [SlotW-1:0] idle_fill(logic [31:0] lfsr);
    logic [SlotW-1:0] fill;
    for (int unsigned i = 0; i < SlotW; i++) begin
      fill[i] = lfsr[i%32];
    end
    return fill;
  endfunction

  // ===========================================================================
  // Stage 1: flit source
  // ===========================================================================

  // The pipeline runs from reset, idle unless the link runs, so that a flit
  // is ready in the first cycle of up.
  logic             s1_valid_q;
  logic             s1_seqd_q;
  logic             s1_ram_q;
  logic             s1_void_q;
  seq_t             s1_seq_q;
  logic [SlotW-1:0] s1_slots_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_seqd_q  <= 1'b0;
      s1_ram_q   <= 1'b0;
      s1_void_q  <= 1'b0;
      s1_seq_q   <= '0;
    end else if (advance_i) begin
      s1_valid_q <= 1'b1;
      s1_seqd_q  <= accept_i || replaying_i;
      s1_ram_q   <= replaying_i;
      s1_void_q  <= replaying_i && void_i;
      s1_seq_q   <= replaying_i ? replay_ptr_i : next_seq_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_i) begin
      s1_slots_q <= new_slots_i;
    end
  end

  // ===========================================================================
  // Stage 2: slot select
  // ===========================================================================

  // RAM data and stage data meet in a register of their own, because both
  // selects fan out to every slot bit and would not fit beside the CRC tree.
  logic             s2_valid_q;
  logic             s2_seqd_q;
  seq_t             s2_seq_q;
  logic [SlotW-1:0] s2_slots_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_seqd_q  <= 1'b0;
      s2_seq_q   <= '0;
    end else if (advance_i) begin
      s2_valid_q <= s1_valid_q;
      s2_seqd_q  <= s1_seqd_q;
      s2_seq_q   <= s1_seq_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      if (s1_void_q) begin
        s2_slots_q <= VoidSlots;
      end else begin
        s2_slots_q <= s1_ram_q ? ram_rdata_i : s1_slots_q;
      end
    end
  end

  // ===========================================================================
  // Stage 3: slot CRC partials
  // ===========================================================================

  logic             s3_valid_q;
  logic             s3_valid_d;
  logic             s3_seqd_q;
  seq_t             s3_seq_q;
  logic [SlotW-1:0] s3_slots_q;
  logic [SlotW-1:0] s3_slots_d;

  // The CRC partials run free, so they are fed the next stage 3 slots, which
  // are the held ones during a hold.
  assign s3_valid_d = advance_i ? s2_valid_q : s3_valid_q;
  assign s3_slots_d = advance_i ? s2_slots_q : s3_slots_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_seqd_q  <= 1'b0;
      s3_seq_q   <= '0;
    end else begin
      s3_valid_q <= s3_valid_d;
      if (advance_i) begin
        s3_seqd_q <= s2_seqd_q;
        s3_seq_q  <= s2_seq_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s3_slots_q <= s3_slots_d;
  end

  // ===========================================================================
  // Stage 4: control field, idle fill and CRC
  // ===========================================================================

  logic [CtrlW-1:0] ctrl;
  logic [ CrcW-1:0] crc;
  logic             crc_valid;
  logic             compose_idle;
  logic             sent;
  logic             fresh;
  seq_t             ctrl_seq;
  seq_t             ctrl_ack;
  logic             out_valid_q;
  logic [     31:0] lfsr_q;
  logic [     31:0] fill_last;
  logic [     31:0] fill_step;
  logic [     31:0] fill_lfsr;
  logic             fill_fresh;
  logic             out_idle_q;
  logic [     31:0] out_fill_q;
  logic nak_pending_q, nak_pending_d;

  assign compose_idle = !s3_seqd_q;
  assign sent         = s3_valid_q && up_i && advance_i;

  // The LFSR holds the fill of the last idle flit sent, and the output
  // register's flit counts once it leaves. The flit composed while up is low
  // is the first of the next link, so it starts the fill at the seed unless
  // the link resumes, which continues the old sequence. A clear while the
  // link is stopped (peer lost) leaves no sequence to continue, so the fill
  // of the next link starts at the seed whatever its start.
  logic seed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_q <= 1'b0;
    end else if (start_i) begin
      seed_q <= 1'b0;
    end else if (clear_i) begin
      seed_q <= 1'b1;
    end
  end

  assign fill_last    = (up_i && out_valid_q && out_idle_q) ? out_fill_q : lfsr_q;
  assign fill_step    = {fill_last[30:0], 1'b0} ^ (fill_last[31] ? LfsrTaps : '0);
  assign fill_fresh   = !up_i && (!resume_i || seed_q);
  assign fill_lfsr    = fill_fresh ? LfsrSeed : fill_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= LfsrSeed;
    end else begin
      lfsr_q <= fill_last;
    end
  end

  // Flits composed before a cleared link starts carry the values of a link
  // just started. A link that went down, or one that resumes, sends its kept
  // ack, while a cleared ack would acknowledge flits that were never
  // delivered.
  assign fresh    = clear_i || fill_fresh;
  assign ctrl_seq = s3_seqd_q ? s3_seq_q : (fresh ? '0 : next_seq_i);
  assign ctrl_ack = fresh ? '1 : last_good_i;
  assign ctrl     = {lc_tx_i, nak_pending_q && run_i, s3_seqd_q, ctrl_ack, ctrl_seq};

  // ctrl changes on every transmission, so it joins the CRC at the fold
  thc_crc32 #(
      .EarlyBits(SlotW),
      .LateBits (CtrlW),
      .Chunks   (CrcChunks)
  ) u_crc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (s3_valid_d),
      .early_i  (s3_slots_d),
      .late_i   (ctrl),
      .fill_en_i(compose_idle),
      .fill_i   (fill_lfsr),
      .valid_o  (crc_valid),
      .crc_o    (crc)
  );

  assign nak_pending_d = !start_i && (nak_send_i || (nak_pending_q && !(sent && run_i)));

  logic [PayloadW-1:0] out_payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nak_pending_q <= 1'b0;
      out_valid_q   <= 1'b0;
      out_idle_q    <= 1'b0;
      out_fill_q    <= LfsrSeed;
    end else begin
      nak_pending_q <= nak_pending_d;
      if (advance_i) begin
        out_valid_q <= s3_valid_q;
        out_idle_q  <= compose_idle;
        out_fill_q  <= fill_lfsr;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q && advance_i) begin
      out_payload_q <= {compose_idle ? idle_fill(fill_lfsr) : s3_slots_q, crc, ctrl};
    end
  end

  assign tx_valid_o   = out_valid_q && up_i;
  assign tx_payload_o = out_payload_q;

  assign s1_ram_o     = s1_ram_q;
  assign s1_seqd_o    = s1_seqd_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `THC_ASSERT(llr_tx_crc_aligned, s3_valid_q |-> crc_valid, clk_i, rst_ni)
  `THC_ASSERT(llr_tx_void_replayed, s1_void_q |-> s1_ram_q && s1_seqd_q, clk_i, rst_ni)

endmodule
