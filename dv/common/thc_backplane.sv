// =============================================================================
// thc_backplane.sv : behavioral backplane and PHY, one plane one way
// =============================================================================

`include "thc_assert.svh"

module thc_backplane
  import thc_pkg::*;
#(
    parameter int unsigned Delay    = 64,
    parameter int unsigned MaxDelay = Delay,
    parameter int unsigned MaxSkew  = 4,
    parameter int unsigned Salt     = 0
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  phy_word_t tx_i,
    output phy_word_t rx_o
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned LateMax = 16;
  localparam int unsigned Depth   = MaxDelay + MaxSkew + LateMax + 2;
  localparam int unsigned Million = 1_000_000;

  localparam int unsigned FaultNone       = 0;
  localparam int unsigned FaultOnes       = 1;
  localparam int unsigned FaultTransition = 2;

  localparam int unsigned KillZero  = 0;
  localparam int unsigned KillNoise = 1;

  // Knobs are written only through the functions below, never by the clocked
  // block, so that no variable has two kinds of driver.
  int unsigned flip_ppm    = 0;
  int unsigned flip_bits   = 1;
  int unsigned flip_lanes  = NumLanes;
  bit          flip_spread = 1'b0;
  int unsigned drop_ppm    = 0;
  int unsigned fault_kind  = FaultNone;
  int unsigned fault_lane  = 0;
  int unsigned fault_ppm   = 0;
  bit          fault_even  = 1'b0;
  int unsigned fault2_kind = FaultNone;
  int unsigned fault2_lane = 0;
  int unsigned fault2_ppm  = 0;
  int unsigned idle_req    = 0;
  int unsigned idle_row    = 0;
  int unsigned idle_col_a  = 0;
  int unsigned idle_col_b  = 1;
  bit          killed      = 1'b0;
  int unsigned kill_mode   = KillNoise;
  bit          reversed    = 1'b0;
  bit          shift_bits  = 1'b1;
  int unsigned skew_max    = MaxSkew;
  int unsigned reseat_req  = 0;
  bit          crc_spoil   = 1'b0;
  int unsigned inject_req  = 0;
  hdr_t        inject_hdr  = '0;
  int unsigned late_lane   = 0;
  int unsigned late_cycles = 0;
  int unsigned delay_now   = Delay;
  bit          pinned      = 1'b0;
  int unsigned pin_offset  [NumLanes];
  int unsigned pin_skew    [NumLanes];

  // injected events
  longint unsigned cnt_flip_events;
  longint unsigned cnt_flip_bits;
  longint unsigned cnt_flip_code;    // single flips on lanes 0 to 16
  longint unsigned cnt_drops;
  longint unsigned cnt_fault_flits;
  longint unsigned cnt_fault_bits;
  longint unsigned cnt_kill_cycles;
  longint unsigned cnt_reseats;
  longint unsigned cnt_fault2_flits;
  longint unsigned cnt_idle_hits;
  longint unsigned cnt_flits;        // clean code words sent, idle or sequenced
  longint unsigned cnt_crc_spoils;
  longint unsigned cnt_injected;

  // channel state
  phy_word_t            ring     [Depth];
  logic [UiPerFlit-1:0] last_in  [NumLanes];
  logic [UiPerFlit-1:0] last_out [NumLanes];
  int unsigned          offset   [NumLanes];
  int unsigned          skew     [NumLanes];
  int unsigned          wr_ptr;
  int unsigned          reseat_seen;
  int unsigned          idle_seen;
  int unsigned          inject_seen;
  int unsigned          next_flip_lane;
  logic [31:0]          random_state;
  bit                   trace = $test$plusargs("trace");
  bit                   was_killed;

  // Each instance keeps its own generator, so that two planes or directions
  // drawn from one seed do not see the same events.
  initial begin
    int unsigned value;
    random_state = $urandom ^ (Salt * 32'h9E37_79B9) ^ 32'h2545_F491;
    if (random_state == 0) random_state = 32'h1;
    if ($value$plusargs("bp_flip_ppm=%d", value)) flip_ppm = value;
    if ($value$plusargs("bp_drop_ppm=%d", value)) drop_ppm = value;
    if ($value$plusargs("bp_skew=%d", value)) skew_max = value;
    if ($test$plusargs("bp_no_offset")) shift_bits = 1'b0;
    if ($test$plusargs("bp_reverse")) reversed = 1'b1;
  end

  // ===========================================================================
  // Knob functions
  // ===========================================================================

  function automatic void set_flips(int unsigned ppm, int unsigned bits, int unsigned lanes);
    flip_ppm   = ppm;
    flip_bits  = (bits == 0) ? 1 : bits;
    flip_lanes = (lanes == 0 || lanes > NumLanes) ? NumLanes : lanes;
  endfunction

  // take lanes in turn rather than at random, to keep every lane's count low
  function automatic void set_flip_spread(bit on);
    flip_spread = on;
  endfunction

  function automatic void set_drops(int unsigned ppm);
    drop_ppm = ppm;
  endfunction

  // kind: 0 none, 1 ones read as zeros, 2 transitions not seen
  function automatic void set_fault(int unsigned kind, int unsigned lane, int unsigned ppm);
    fault_kind = kind;
    fault_lane = lane;
    fault_ppm  = ppm;
  endfunction

  // Fault only flits where it flips a nonzero, even number of bits in its
  // lane, so that the column check of that lane never fails.
  function automatic void set_fault_even(bit on);
    fault_even = on;
  endfunction

  // a second faulty lane, same kinds as set_fault
  function automatic void set_fault2(int unsigned kind, int unsigned lane, int unsigned ppm);
    fault2_kind = kind;
    fault2_lane = lane;
    fault2_ppm  = ppm;
  endfunction

  // flip two bits of one row in the next idle flit sent, which makes it uncorrectable
  function automatic void corrupt_idle(int unsigned row, int unsigned col_a, int unsigned col_b);
    idle_row   = row;
    idle_col_a = col_a;
    idle_col_b = col_b;
    idle_req   = idle_req + 1;
  endfunction

  function automatic void set_reversed(bit on);
    reversed = on;
  endfunction

  function automatic void set_skew_max(int unsigned cycles);
    skew_max = (cycles > MaxSkew) ? MaxSkew : cycles;
  endfunction

  function automatic void set_bit_shift(bit on);
    shift_bits = on;
  endfunction

  // new offsets and skews from the next cycle on
  function automatic void reseat();
    reseat_req = reseat_req + 1;
  endfunction

  // Flip four payload bits on the corners of a rectangle in every flit, which
  // leaves every row and column check clean and fails the CRC.
  // one header placed in the lowest empty slot of a later sequenced flit,
  // with the CRC and parities made good again; straight map only
  function automatic void inject_header(hdr_t header);
    inject_hdr = header;
    inject_req++;
  endfunction

  // one lane arrives this many cycles later than its drawn skew
  function automatic void set_late_lane(int unsigned lane, int unsigned cycles);
    late_lane   = lane;
    late_cycles = (cycles > LateMax) ? LateMax : cycles;
  endfunction

  // Fixed lanes in place of random ones from the next draw on (reset or
  // reseat). Each lane lags by its count of UIs, split into whole cycles of
  // skew and a bit offset. Skew is capped at MaxSkew + 2 cycles, which the
  // ring holds with the late lane at its limit.
  function automatic void pin_lanes(int unsigned lag_ui[NumLanes]);
    for (int lane = 0; lane < NumLanes; lane++) begin
      pin_offset[lane] = lag_ui[lane] % UiPerFlit;
      pin_skew[lane]   = lag_ui[lane] / UiPerFlit;
      if (pin_skew[lane] > MaxSkew + 2) pin_skew[lane] = MaxSkew + 2;
    end
    pinned = 1'b1;
  endfunction

  function automatic void set_crc_spoil(bit on);
    crc_spoil = on;
  endfunction

  // Another delay than the parameter, from 1 up to MaxDelay. Set before the
  // channel carries flits, because a change reorders the words in the ring.
  function automatic void set_delay(int unsigned cycles);
    delay_now = (cycles == 0) ? 1 : (cycles > MaxDelay) ? MaxDelay : cycles;
  endfunction

  // mode: 0 zeros, 1 noise
  function automatic void kill(int unsigned mode);
    kill_mode = mode;
    killed    = 1'b1;
  endfunction

  function automatic void revive();
    killed = 1'b0;
  endfunction

  // ===========================================================================
  // Channel
  // ===========================================================================

  // xorshift32
  function automatic int unsigned draw();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic bit chance(int unsigned ppm);
    return (draw() % Million) < ppm;
  endfunction

  function automatic logic [UiPerFlit-1:0] noise_word();
    return {draw(), draw()};
  endfunction

  function automatic int unsigned popcount(logic [UiPerFlit-1:0] word);
    int unsigned count = 0;
    for (int i = 0; i < UiPerFlit; i++) count += int'(word[i]);
    return count;
  endfunction

  // a transmitted word that is a clean code word on lanes 0 to 16, that is a flit
  function automatic bit is_flit(phy_word_t word);
    logic [UiPerFlit-1:0] rows;
    rows = '0;
    for (int c = 0; c < NumCols; c++) begin
      if (^word[c]) return 1'b0;
      rows ^= word[c];
    end
    return rows == '0;
  endfunction

  // reflected CRC-32 of the link, bit 0 of the message first
  function automatic crc_t crc_of(crc_msg_t msg);
    logic [31:0] value;
    value = 32'hFFFF_FFFF;
    for (int i = 0; i < CrcMsgBytes * 8; i++) begin
      value = (value[0] ^ msg[i]) ? ((value >> 1) ^ 32'hEDB8_8320) : (value >> 1);
    end
    return ~value;
  endfunction

  function automatic bit place_header(inout phy_word_t word);
    code_word_t code;
    payload_t   payload;
    int         slot;
    logic [UiPerFlit-1:0] rows;
    for (int c = 0; c < NumCols; c++) code[c] = word[c];
    payload = code_to_payload(code);
    slot = -1;
    for (int k = NumHdrSlots - 1; k >= 0; k--) if (payload.slots.hdr[k].mtype == MSG_NONE) slot = k;
    if (slot < 0) return 1'b0;
    if (inject_hdr.has_data) begin
      for (int k = 0; k < NumHdrSlots; k++)
        if (payload.slots.hdr[k].mtype != MSG_NONE && payload.slots.hdr[k].has_data) return 1'b0;
    end
    payload.slots.hdr[slot] = inject_hdr;
    payload.crc = crc_of(crc_msg_of(payload));

    // payload, then row parities in column 16 and column parities in row 63
    code = payload_to_code(payload);
    rows = '0;
    for (int c = 0; c < PayCols; c++) begin
      code[c][UiPerFlit-1] = ^code[c][UiPerFlit-2:0];
      rows ^= code[c];
    end
    code[PayCols] = rows;
    for (int c = 0; c < NumCols; c++) word[c] = code[c];
    return 1'b1;
  endfunction

  function automatic logic [UiPerFlit-1:0] fault_word(int unsigned kind,
                                                      logic [UiPerFlit-1:0] lane_word,
                                                      logic [UiPerFlit-1:0] previous);
    if (kind == FaultOnes) return '0;
    return {lane_word[UiPerFlit-2:0], previous[UiPerFlit-1]};
  endfunction

  task automatic draw_lanes();
    int unsigned low;
    int unsigned high;
    if (pinned) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        offset[lane] = pin_offset[lane];
        skew[lane]   = pin_skew[lane];
      end
      return;
    end

    for (int lane = 0; lane < NumLanes; lane++) begin
      offset[lane] = shift_bits ? (draw() % UiPerFlit) : 0;
      skew[lane]   = (skew_max == 0) ? 0 : (draw() % (skew_max + 1));
    end

    // full spread so that the deskew range is always exercised
    if (skew_max != 0) begin
      low  = draw() % NumLanes;
      high = (low + 1 + (draw() % (NumLanes - 1))) % NumLanes;
      skew[low]  = 0;
      skew[high] = skew_max;
    end
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    phy_word_t              word;
    logic [UiPerFlit-1:0]   faulty;
    logic [UiPerFlit-1:0]   current;
    logic [2*UiPerFlit-1:0] pair;
    logic [2*UiPerFlit-1:0] shifted;
    int unsigned            lane;
    int unsigned            ui;
    int unsigned            index;
    int unsigned            out_lane;

    if (!rst_ni) begin
      for (int i = 0; i < Depth; i++) ring[i] = '0;
      for (int i = 0; i < NumLanes; i++) begin
        last_in[i]  = '0;
        last_out[i] = '0;
      end
      wr_ptr          = 0;
      next_flip_lane  = 0;
      reseat_seen     = reseat_req;
      was_killed      = 1'b0;
      cnt_flip_events = 0;
      cnt_flip_bits   = 0;
      cnt_flip_code   = 0;
      cnt_drops       = 0;
      cnt_fault_flits = 0;
      cnt_fault_bits  = 0;
      cnt_kill_cycles = 0;
      cnt_reseats     = 0;
      cnt_idle_hits   = 0;
      cnt_flits       = 0;
      cnt_crc_spoils  = 0;
      cnt_injected    = 0;
      inject_seen     = inject_req;
      idle_seen       = idle_req;
      cnt_fault2_flits = 0;
      draw_lanes();
      rx_o <= '0;
    end else begin
      word = tx_i;

      if (is_flit(word)) cnt_flits++;

      // injected header, seqd is payload bit 16 in row 1 column 0
      if (inject_seen != inject_req && is_flit(word) && word[0][1] == 1'b1) begin
        if (place_header(word)) begin
          inject_seen = inject_req;
          cnt_injected++;
          if (trace) $display("%t %m: header type %0d injected", $time, inject_hdr.mtype);
        end
      end

      // one idle flit made uncorrectable, seqd is payload bit 16 in row 1 column 0
      if (idle_seen != idle_req && is_flit(word) && word[0][1] == 1'b0) begin
        idle_seen = idle_req;
        word[idle_col_a][idle_row] = ~word[idle_col_a][idle_row];
        word[idle_col_b][idle_row] = ~word[idle_col_b][idle_row];
        cnt_idle_hits++;
        if (trace) $display("%t %m: idle flit hit in row %0d", $time, idle_row);
      end

      // lane fault on one lane, a whole flit at a time
      if (fault_kind != FaultNone && fault_lane < NumLanes && chance(fault_ppm)) begin
        faulty = fault_word(fault_kind, word[fault_lane], last_in[fault_lane]);
        if (!fault_even || (faulty != word[fault_lane] && !(^(faulty ^ word[fault_lane])))) begin
          cnt_fault_flits++;
          cnt_fault_bits += popcount(faulty ^ word[fault_lane]);
          word[fault_lane] = faulty;
        end
      end
      if (fault2_kind != FaultNone && fault2_lane < NumLanes && chance(fault2_ppm)) begin
        faulty = fault_word(fault2_kind, word[fault2_lane], last_in[fault2_lane]);
        cnt_fault2_flits++;
        word[fault2_lane] = faulty;
      end
      for (int i = 0; i < NumLanes; i++) last_in[i] = tx_i[i];

      // random flips
      if (flip_ppm != 0 && chance(flip_ppm)) begin
        cnt_flip_events++;
        for (int n = 0; n < flip_bits; n++) begin
          lane = flip_spread ? next_flip_lane : draw() % flip_lanes;
          next_flip_lane = (next_flip_lane + 1) % flip_lanes;
          ui   = draw() % UiPerFlit;
          word[lane][ui] = ~word[lane][ui];
          if (trace) $display("%t %m: flip lane %0d ui %0d", $time, lane, ui);
          cnt_flip_bits++;
        end
        if (flip_bits == 1 && lane < NumCols) cnt_flip_code++;
      end

      // CRC failure that the product code cannot see
      if (crc_spoil && is_flit(word)) begin
        int unsigned col_a;
        int unsigned col_b;
        int unsigned row_a;
        int unsigned row_b;
        col_a = draw() % PayCols;
        col_b = (col_a + 1 + draw() % (PayCols - 1)) % PayCols;
        row_a = draw() % (UiPerFlit - 1);
        row_b = (row_a + 1 + draw() % (UiPerFlit - 2)) % (UiPerFlit - 1);
        word[col_a][row_a] = ~word[col_a][row_a];
        word[col_b][row_a] = ~word[col_b][row_a];
        word[col_a][row_b] = ~word[col_a][row_b];
        word[col_b][row_b] = ~word[col_b][row_b];
        cnt_crc_spoils++;
      end

      // flit drop
      if (drop_ppm != 0 && chance(drop_ppm)) begin
        cnt_drops++;
        for (int i = 0; i < NumLanes; i++) word[i] = noise_word();
      end

      ring[wr_ptr] = word;

      // new lane offsets after a kill or on request
      if (reseat_seen != reseat_req || (was_killed && !killed)) begin
        reseat_seen = reseat_req;
        cnt_reseats++;
        draw_lanes();
      end
      was_killed = killed;

      // delay, skew, bit offset and lane order
      for (int i = 0; i < NumLanes; i++) begin
        index    = (wr_ptr + Depth - (delay_now - 1) - skew[i] - ((i == late_lane) ? late_cycles : 0)) % Depth;
        current  = ring[index][i];
        pair     = {current, last_out[i]};
        out_lane = reversed ? (NumLanes - 1 - i) : i;
        shifted  = pair >> (UiPerFlit - offset[i]);
        rx_o[out_lane] <= shifted[UiPerFlit-1:0];
        last_out[i] = current;
      end

      if (killed) begin
        cnt_kill_cycles++;
        for (int i = 0; i < NumLanes; i++) begin
          rx_o[i] <= (kill_mode == KillZero) ? '0 : noise_word();
        end
      end

      wr_ptr = (wr_ptr + 1) % Depth;
    end
  end

  `THC_ASSERT_INIT(delay_at_least_one, Delay >= 1)
  `THC_ASSERT_INIT(delay_within_ring, MaxDelay >= Delay)

endmodule
