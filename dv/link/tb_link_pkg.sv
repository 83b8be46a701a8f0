// =============================================================================
// tb_link_pkg.sv : link bench scoreboard and reference checks
// =============================================================================

package tb_link_pkg;

  import thc_pkg::*;

  import "DPI-C" function int unsigned thc_crc32(input byte unsigned msg[]);

  // ===========================================================================
  // Reference CRC and idle fill
  // ===========================================================================

  function automatic crc_t reference_crc(payload_t payload);
    crc_msg_t     message;
    byte unsigned bytes[CrcMsgBytes];
    message = crc_msg_of(payload);
    for (int i = 0; i < CrcMsgBytes; i++) bytes[i] = message[i*8+:8];
    return thc_crc32(bytes);
  endfunction

  // x^32+x^22+x^2+x+1, shifted either way
  function automatic logic [31:0] lfsr_left(logic [31:0] state);
    return {state[30:0], 1'b0} ^ (state[31] ? 32'h0040_0007 : 32'h0);
  endfunction

  function automatic logic [31:0] lfsr_right(logic [31:0] state);
    return {1'b0, state[31:1]} ^ (state[0] ? 32'hE000_0200 : 32'h0);
  endfunction

  // ===========================================================================
  // Reference product code
  // ===========================================================================

  function automatic code_word_t reference_code(payload_t payload);
    code_word_t code;
    code = payload_to_code(payload);
    for (int r = 0; r < PayRows; r++) begin
      code[RowParCol][r] = 1'b0;
      for (int c = 0; c < PayCols; c++) code[RowParCol][r] ^= code[c][r];
    end
    for (int c = 0; c < NumCols; c++) code[c][ColParRow] = ^code[c][PayRows-1:0];
    return code;
  endfunction

  // ===========================================================================
  // Reference half-width layout
  // ===========================================================================

  localparam logic [UiPerFlit-1:0] FramingWord = 64'hB4E1_9C2D_7A63_0F58;
  localparam int unsigned HalfPositions = 9;

  // position i is the i-th lane that the map leaves in use
  function automatic int unsigned half_lane(lane_map_t map, int unsigned position);
    int unsigned found = 0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (lane == int'(map.half_bad)) continue;
      if (map.spare_used && lane == int'(map.spare_col)) continue;
      if (found == position) return lane;
      found++;
    end
    return NumLanes;
  endfunction

  // lane words of the first or second cycle of a half-width flit
  function automatic bit half_match(phy_word_t lanes, lane_map_t map, code_word_t code,
                                    bit second);
    for (int unsigned p = 0; p < HalfPositions; p++) begin
      logic [UiPerFlit-1:0] word;
      if (!second) word = code[p];
      else if (p < HalfPositions - 1) word = code[HalfPositions+p];
      else word = FramingWord;
      if (lanes[half_lane(map, p)] !== word) return 1'b0;
    end
    return 1'b1;
  endfunction

  // every row and every column of a code word has even weight
  function automatic bit code_clean(code_word_t code);
    logic [UiPerFlit-1:0] rows;
    rows = '0;
    for (int c = 0; c < NumCols; c++) begin
      if (^code[c]) return 1'b0;
      rows ^= code[c];
    end
    return rows == '0;
  endfunction

  // ===========================================================================
  // One direction: accepted at one llr, delivered by the other
  // ===========================================================================

  class link_dir_sb;

    string           name;
    slots_t          expect_q[$];
    slots_t          stale_q[$];
    bit              need_rx_reset;
    bit              need_tx_reset;
    slots_t          history[ReplayDepth];
    bit              history_valid[ReplayDepth];
    seq_t            next_tx_seq;
    seq_t            next_dlv_seq;

    longint unsigned accepted;
    longint unsigned delivered;
    longint unsigned flushed;
    longint unsigned sent_seqd;
    longint unsigned sent_idle;
    longint unsigned sent_again;
    seq_t            next_new_seq;
    longint unsigned last_delivery;
    int unsigned     errors;
    string           first_error;
    longint unsigned first_error_cycle;
    longint unsigned now;

    payload_t        sent[8];
    bit              sent_valid[8];
    lane_map_t       sent_map[8];
    int              code_latency;
    longint unsigned code_checked;
    longint unsigned half_checked;
    longint unsigned half_taken;

    bit              fill_seen;
    logic [31:0]     fill_last;
    bit [1:0]        fill_rules;

    function new(string name);
      this.name     = name;
      errors        = 0;
      first_error   = "";
      now           = 0;
      accepted      = 0;
      delivered     = 0;
      flushed       = 0;
      sent_seqd     = 0;
      sent_idle     = 0;
      sent_again    = 0;
      last_delivery = 0;
      code_latency  = -1;
      code_checked  = 0;
      half_checked  = 0;
      half_taken    = 0;
      for (int i = 0; i < 8; i++) sent_valid[i] = 1'b0;
      restart();
    endfunction

    function void error(string message);
      errors++;
      if (errors == 1) begin
        first_error       = {name, ": ", message};
        first_error_cycle = now;
      end
      if (errors <= 10) $display("ERROR %0d %s: %s", now, name, message);
    endfunction

    // --------------------------------------------------------------------------
    // Events
    // --------------------------------------------------------------------------

    // Every flit not yet delivered is still unacknowledged, so a full queue
    // means the transmitter took a 256th unacknowledged flit.
    function void accept(slots_t slots);
      if (expect_q.size() >= MaxOutstanding) begin
        error($sformatf("flit accepted with %0d undelivered", expect_q.size()));
      end
      history[next_tx_seq]       = slots;
      history_valid[next_tx_seq] = 1'b1;
      next_tx_seq++;
      expect_q.push_back(slots);
      accepted++;
    endfunction

    // Flits from before a transmitter reset can still arrive until the receiver
    // drops its own state, and nothing newer may be delivered before that.
    function void deliver(slots_t slots, seq_t seq, longint unsigned cycle);
      slots_t wanted;
      last_delivery = cycle;
      delivered++;
      if (stale_q.size() != 0) begin
        wanted = stale_q.pop_front();
      end else if (need_rx_reset || need_tx_reset) begin
        error($sformatf("seq %0d delivered while only one side had dropped its link state", seq));
        return;
      end else if (expect_q.size() == 0) begin
        error($sformatf("seq %0d delivered with nothing outstanding", seq));
        return;
      end else begin
        wanted = expect_q.pop_front();
      end
      if (seq != next_dlv_seq) begin
        error($sformatf("seq %0d delivered, %0d expected", seq, next_dlv_seq));
      end
      if (slots != wanted) begin
        error($sformatf("seq %0d delivered with slots that differ from the flit accepted", seq));
      end
      next_dlv_seq++;
    endfunction

    function void transmit(payload_t payload);
      seq_t        seq;
      seq_t        distance;
      logic [31:0] fill;
      bit [1:0]    rules;

      if (payload.crc !== reference_crc(payload)) begin
        error($sformatf("CRC %08h sent, zlib gives %08h (seqd %0b seq %0d)", payload.crc,
                        reference_crc(payload), payload.ctrl.seqd, payload.ctrl.seq));
      end

      if (payload.ctrl.seqd) begin
        sent_seqd++;
        seq      = payload.ctrl.seq;
        if (seq == next_new_seq) next_new_seq++;
        else sent_again++;
        distance = next_tx_seq - seq;
        // a flit delivered but not yet acknowledged can still be replayed
        if (!history_valid[seq] || distance == 0) begin
          error($sformatf("seq %0d sent but never accepted", seq));
        end else if (payload.slots != history[seq]) begin
          error($sformatf("seq %0d sent with slots other than those accepted (next %0d, ack %0d)",
                          seq, next_tx_seq, payload.ctrl.ack));
        end
        return;
      end

      sent_idle++;
      fill = payload.slots[31:0];
      for (int i = 32; i < SlotBits; i++) begin
        if (payload.slots[i] !== fill[i%32]) begin
          error($sformatf("idle fill not a repeated 32-bit word (slot bit %0d)", i));
          break;
        end
      end

      if (!fill_seen) begin
        rules[0] = (fill == 32'h1) || (fill == lfsr_left(32'h1));
        rules[1] = (fill == 32'h1) || (fill == lfsr_right(32'h1));
      end else begin
        rules[0] = fill_rules[0] && (fill == lfsr_left(fill_last));
        rules[1] = fill_rules[1] && (fill == lfsr_right(fill_last));
      end
      if (rules == 2'b00) begin
        error($sformatf("idle fill %08h does not follow %08h in the LFSR", fill,
                        fill_seen ? fill_last : 32'h1));
        rules = 2'b11;
      end
      fill_seen  = 1'b1;
      fill_last  = fill;
      fill_rules = rules;
    endfunction

    // The lane unit's output is compared with the product code of the payload
    // the lane unit took a fixed number of cycles earlier, found on the first
    // match. payload_valid is set only in cycles where the flit is taken.
    function void encode(bit active, bit payload_valid, payload_t payload, lane_map_t map,
                         phy_word_t lanes, code_word_t code, bit straight);
      if (!active) begin
        for (int i = 0; i < 8; i++) sent_valid[i] = 1'b0;
        return;
      end
      for (int i = 7; i > 0; i--) begin
        sent[i]       = sent[i-1];
        sent_valid[i] = sent_valid[i-1];
        sent_map[i]   = sent_map[i-1];
      end
      sent[0]       = payload;
      sent_valid[0] = payload_valid;
      sent_map[0]   = map;
      if (payload_valid && map.half) half_taken++;
      encode_half(lanes);
      if (!straight) return;

      // a link-down returns the map to its initial value while the last
      // flits taken under the old one are still in the encoder
      if (code_latency >= 0 && sent_map[code_latency] != map) return;

      if (code_latency < 0) begin
        if (!code_clean(code)) return;
        for (int k = 0; k < 8; k++) begin
          if (sent_valid[k] && code == reference_code(sent[k])) begin
            code_latency = k;
            $display("%s: lane_tx_o carries the code of the payload sent %0d cycles earlier", name, k);
            return;
          end
        end
        return;
      end

      // with the spare in use, a flit with GO or ACK may be one of a change
      // of width and leave under the half-width map
      if (sent_valid[code_latency] && sent_map[code_latency].spare_used &&
          sent[code_latency].ctrl.lane_code inside {LC_GO, LC_ACK}) begin
        return;
      end

      if (sent_valid[code_latency]) begin
        code_checked++;
        if (code != reference_code(sent[code_latency])) begin
          error($sformatf("lane_tx_o differs from the product code of seq %0d (seqd %0b)",
                          sent[code_latency].ctrl.seq, sent[code_latency].ctrl.seqd));
        end
      end
    endfunction

    // A flit is checked in half width only if the map was half width when the
    // lane unit took it and the flit carries neither LC_GO nor LC_ACK. Any
    // width change in progress puts LC_GO in the flits that may take the other
    // map, or LC_ACK where that code goes first.
    function bit half_readable(int k);
      lane_code_e code;
      if (k < 0 || k > 7 || !sent_valid[k] || !sent_map[k].half) return 1'b0;
      code = lane_code_e'(sent[k].ctrl.lane_code);
      return code != LC_GO && code != LC_ACK;
    endfunction

    function void encode_half(phy_word_t lanes);
      if (code_latency < 0) begin
        for (int k = 0; k < 7; k++) begin
          if (!half_readable(k)) continue;
          if (half_match(lanes, sent_map[k], reference_code(sent[k]), 1'b0)) begin
            code_latency = k;
            $display("%s: lane_tx_o carries the half-width code of the flit taken %0d cycles earlier",
                     name, k);
            return;
          end
        end
        return;
      end

      if (half_readable(code_latency)) begin
        half_checked++;
        if (!half_match(lanes, sent_map[code_latency], reference_code(sent[code_latency]),
                        1'b0)) begin
          error($sformatf("first half-width cycle differs from the code of seq %0d (seqd %0b)",
                          sent[code_latency].ctrl.seq, sent[code_latency].ctrl.seqd));
        end
      end
      if (half_readable(code_latency + 1)) begin
        half_checked++;
        if (!half_match(lanes, sent_map[code_latency+1], reference_code(sent[code_latency+1]),
                        1'b1)) begin
          error($sformatf("second half-width cycle differs from the code of seq %0d (seqd %0b)",
                          sent[code_latency+1].ctrl.seq, sent[code_latency+1].ctrl.seqd));
        end
      end
    endfunction

    // --------------------------------------------------------------------------
    // Resets
    // --------------------------------------------------------------------------

    // both llrs reset together
    function void restart();
      flushed += expect_q.size() + stale_q.size();
      expect_q.delete();
      stale_q.delete();
      for (int i = 0; i < ReplayDepth; i++) history_valid[i] = 1'b0;
      need_rx_reset = 1'b0;
      need_tx_reset = 1'b0;
      next_tx_seq   = '0;
      next_dlv_seq  = '0;
      next_new_seq  = '0;
      restart_fill();
    endfunction

    // transmitting llr reset
    function void tx_reset();
      if (need_tx_reset) begin
        flushed += expect_q.size();
        need_tx_reset = 1'b0;
      end else begin
        foreach (expect_q[i]) stale_q.push_back(expect_q[i]);
        need_rx_reset = 1'b1;
      end
      expect_q.delete();
      for (int i = 0; i < ReplayDepth; i++) history_valid[i] = 1'b0;
      next_tx_seq  = '0;
      next_new_seq = '0;
      restart_fill();
    endfunction

    // receiving llr reset
    function void rx_reset();
      flushed += stale_q.size();
      stale_q.delete();
      next_dlv_seq = '0;
      if (need_rx_reset) begin
        need_rx_reset = 1'b0;
      end else begin
        flushed += expect_q.size();
        expect_q.delete();
        need_tx_reset = 1'b1;
      end
    endfunction

    function void restart_fill();
      fill_seen  = 1'b0;
      fill_last  = 32'h1;
      fill_rules = 2'b11;
    endfunction

    function int unsigned outstanding();
      return expect_q.size() + stale_q.size();
    endfunction

  endclass

endpackage
