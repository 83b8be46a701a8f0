// =============================================================================
// tb_mesh_pkg.sv : reference and fabric models of the mesh bench
// =============================================================================

package tb_mesh_pkg;

  import thc_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned NumSockets   = 3;
  localparam int unsigned NumPeers     = NumSockets - 1;
  localparam int unsigned NumBridges   = NumSockets * NumPeers;
  localparam int unsigned CacheTags    = 2048;
  localparam int unsigned HomeHandles  = 4096;
  localparam int unsigned SnoopTagBase = 12'h800;
  localparam int unsigned SnoopTags    = 2048;
  localparam int unsigned CreditMax    = 255;
  localparam int unsigned CreditBurst  = 4;
  localparam int unsigned NumChannels  = 4;

  localparam int unsigned ChReq = 0;
  localparam int unsigned ChSnp = 1;
  localparam int unsigned ChRsp = 2;
  localparam int unsigned ChDat = 3;

  typedef enum int unsigned {
    HOME_IDLE,
    HOME_WAIT_ACK,
    HOME_WAIT_WB_DATA,
    HOME_WAIT_SNOOP
  } home_busy_e;

  typedef enum int unsigned {
    WB_NONE,
    WB_WAIT_GRANT,
    WB_WAIT_COMP
  } wb_phase_e;

  // flight key: source socket, destination socket, line
  typedef logic [LineAddrW+3:0] flight_key_t;

  typedef struct {
    int unsigned src;
    int unsigned dst;
    fab_op_e     op;
    moesi_e      state;
    bit          has_data;
    line_data_t  data;
    longint      sent;
    bit          optional;
  } crossing_t;

  typedef struct {
    fab_dat_t    msg;
    longint      ready;
  } timed_msg_t;

  // ===========================================================================
  // Sockets, peers and lines
  // ===========================================================================

  // slot 0 and 1 of a socket face the next and the one after, in ring order
  function automatic int unsigned peer_of(int unsigned socket, int unsigned slot);
    return (socket + 1 + slot) % NumSockets;
  endfunction

  function automatic int unsigned slot_of(int unsigned socket, int unsigned peer);
    return (peer + NumSockets - socket - 1) % NumSockets;
  endfunction

  // home socket in the two top bits, then a bijective hash of the index
  function automatic line_addr_t line_address(int unsigned home, int unsigned index);
    logic [31:0] hashed;
    hashed = index * 32'h9E37_79B1 + 32'h7F4A_7C15;
    return {home[1:0], 6'h2A, hashed};
  endfunction

  function automatic int unsigned home_of(line_addr_t addr);
    return int'(addr[LineAddrW-1-:2]);
  endfunction

  function automatic flight_key_t flight_key(int unsigned src, int unsigned dst, line_addr_t addr);
    return {src[1:0], dst[1:0], addr};
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int w = 0; w < DataBits / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  function automatic fab_dat_t make_msg(fab_op_e op, line_addr_t addr, fab_tag_t tag,
                                        fab_tag_t ack_id, moesi_e state, line_data_t data);
    fab_dat_t item;
    item.hdr.op     = op;
    item.hdr.addr   = addr;
    item.hdr.tag    = tag;
    item.hdr.ack_id = ack_id;
    item.hdr.state  = state;
    item.data       = data;
    return item;
  endfunction

  function automatic int unsigned channel_of(fab_op_e op);
    case (op)
      FOP_RD_SHARED, FOP_RD_UNIQUE, FOP_UPGRADE, FOP_WB: return ChReq;
      FOP_SNP_SHARED, FOP_SNP_INV:                       return ChSnp;
      FOP_COMP_DATA, FOP_SNP_DATA, FOP_WB_DATA:          return ChDat;
      default:                                           return ChRsp;
    endcase
  endfunction

  function automatic bit op_has_data(fab_op_e op);
    return channel_of(op) == ChDat;
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Every line's value and holders across the three sockets, and every
  // message between two dies until the other die receives it.
  class mesh_ref_model;

    longint      cycle;
    int unsigned errors;
    string       first_error;
    int unsigned error_limit = 20;

    line_data_t  value   [line_addr_t];
    bit          unknown [line_addr_t];
    moesi_e      held    [NumSockets][line_addr_t];
    crossing_t   flight  [flight_key_t][$];
    int unsigned in_flight;

    // open home snoops, keyed by home, peer and line, and answers made optional by a retry
    bit          snoop_open    [flight_key_t];
    bit          retry_pending [flight_key_t];
    longint unsigned retries_seen;

    // peer-lost cleanup on the bridge of socket s toward peer p
    bit          cleanup_allowed [NumSockets][NumSockets];

    longint unsigned sent_count;
    longint unsigned matched_count;
    longint unsigned completions;
    longint unsigned value_checks;
    longint unsigned writes;
    longint unsigned last_progress;
    longint unsigned cleanup_accepted;

    function new();
      cycle = 0;
      errors = 0;
      first_error = "";
      in_flight = 0;
      foreach (cleanup_allowed[s, p]) cleanup_allowed[s][p] = 1'b0;
    endfunction

    function void error(string message);
      errors++;
      if (first_error == "") first_error = message;
      if (errors <= error_limit) $display("ERROR cycle %0d: %s", cycle, message);
    endfunction

    function void progress();
      last_progress = cycle;
    endfunction

    // -------------------------------------------------------------------------
    // Line values and holders
    // -------------------------------------------------------------------------

    function void line_init(line_addr_t addr, line_data_t data);
      value[addr] = data;
      unknown[addr] = 1'b0;
      for (int s = 0; s < NumSockets; s++) held[s][addr] = ST_I;
    endfunction

    function void check_value(string where, line_addr_t addr, line_data_t data);
      value_checks++;
      if (!value.exists(addr)) begin
        error($sformatf("%s: line %h is not a bench line", where, addr));
        return;
      end
      if (unknown[addr]) begin
        value[addr] = data;
        unknown[addr] = 1'b0;
        return;
      end
      if (data != value[addr]) begin
        error($sformatf("%s: line %h data %h.. expected %h.. (owner %s)", where, addr,
                        data[63:0], value[addr][63:0], owner(addr)));
      end
    endfunction

    function void set_held(int unsigned socket, line_addr_t addr, moesi_e state);
      held[socket][addr] = state;
    endfunction

    // single writer: the writer holds E or M, every other socket holds I
    function void cache_write(int unsigned socket, line_addr_t addr, line_data_t data);
      writes++;
      if (!(held[socket][addr] inside {ST_E, ST_M})) begin
        error($sformatf("cache %0d writes line %h in state %s", socket, addr,
                        held[socket][addr].name()));
      end
      if (home_of(addr) == socket) error($sformatf("cache %0d writes own line %h", socket, addr));
      for (int s = 0; s < NumSockets; s++) begin
        if (s != socket && held[s][addr] != ST_I) begin
          error($sformatf("cache %0d writes line %h while cache %0d holds %s", socket, addr, s,
                          held[s][addr].name()));
        end
      end
      value[addr] = data;
      unknown[addr] = 1'b0;
    endfunction

    function void home_write(line_addr_t addr, line_data_t data);
      writes++;
      for (int s = 0; s < NumSockets; s++) begin
        if (held[s][addr] != ST_I) begin
          error($sformatf("home %0d writes line %h while cache %0d holds %s", home_of(addr),
                          addr, s, held[s][addr].name()));
        end
      end
      value[addr] = data;
      unknown[addr] = 1'b0;
    endfunction

    // exclusive and owned copies: at most one E, M or O, and E or M alone
    function void check_holders(line_addr_t addr);
      int unsigned owners = 0;
      int unsigned sharers = 0;
      bit exclusive = 1'b0;
      for (int s = 0; s < NumSockets; s++) begin
        if (held[s][addr] inside {ST_E, ST_M, ST_O}) owners++;
        if (held[s][addr] != ST_I) sharers++;
        if (held[s][addr] inside {ST_E, ST_M}) exclusive = 1'b1;
      end
      if (owners > 1 || (exclusive && sharers > 1)) begin
        error($sformatf("line %h held %s %s %s", addr, held[0][addr].name(),
                        held[1][addr].name(), held[2][addr].name()));
      end
    endfunction

    function void forget(line_addr_t addr);
      unknown[addr] = 1'b1;
    endfunction

    function string owner(line_addr_t addr);
      for (int s = 0; s < NumSockets; s++) begin
        if (held[s][addr] inside {ST_E, ST_M, ST_O}) return $sformatf("cache %0d", s);
      end
      return $sformatf("home %0d", home_of(addr));
    endfunction

    // -------------------------------------------------------------------------
    // Messages between the dies
    // -------------------------------------------------------------------------

    function void send(int unsigned src, int unsigned dst, fab_dat_t item, moesi_e state_at_dst);
      crossing_t entry;
      flight_key_t snoop_key;
      entry.src      = src;
      entry.dst      = dst;
      entry.op       = item.hdr.op;
      entry.state    = state_at_dst;
      entry.has_data = op_has_data(item.hdr.op);
      entry.data     = item.data;
      entry.sent     = cycle;
      // nothing is owed to a peer whose bridge runs peer-lost cleanup
      entry.optional = cleanup_allowed[src][dst];
      snoop_key = flight_key(dst, src, item.hdr.addr);
      if (item.hdr.op inside {FOP_SNP_RSP, FOP_SNP_DATA} && retry_pending.exists(snoop_key)) begin
        entry.optional = 1'b1;
        retry_pending.delete(snoop_key);
      end
      flight[flight_key(src, dst, item.hdr.addr)].push_back(entry);
      if (!entry.optional) in_flight++;
      sent_count++;
    endfunction

    // a message from src reaches die dst, and must match one in flight once
    function bit receive(int unsigned src, int unsigned dst, fab_dat_t item);
      flight_key_t key;
      key = flight_key(src, dst, item.hdr.addr);
      // entries still owed first, then answers that may have been dropped
      for (int pass = 0; pass < 2 && flight.exists(key); pass++) begin
        for (int n = 0; n < flight[key].size(); n++) begin
          crossing_t entry;
          entry = flight[key][n];
          if (entry.optional != (pass == 1)) continue;
          if (entry.op != item.hdr.op) continue;
          if (entry.state != item.hdr.state) continue;
          if (entry.has_data && entry.data != item.data) continue;
          flight[key].delete(n);
          if (flight[key].size() == 0) flight.delete(key);
          if (!entry.optional) in_flight--;
          matched_count++;
          progress();
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void expect_receive(int unsigned src, int unsigned dst, fab_dat_t item);
      flight_key_t snoop_key;
      if (receive(src, dst, item)) return;

      // A snoop that timed out is sent again. Either answer may then be the
      // one the home gets, so neither is owed any longer.
      snoop_key = flight_key(src, dst, item.hdr.addr);
      if (item.hdr.op inside {FOP_SNP_SHARED, FOP_SNP_INV} && snoop_open.exists(snoop_key)) begin
        flight_key_t back;
        retries_seen++;
        retry_pending[snoop_key] = 1'b1;
        back = flight_key(dst, src, item.hdr.addr);
        if (flight.exists(back)) begin
          for (int n = 0; n < flight[back].size(); n++) begin
            if (flight[back][n].op inside {FOP_SNP_RSP, FOP_SNP_DATA} && !flight[back][n].optional) begin
              flight[back][n].optional = 1'b1;
              in_flight--;
            end
          end
        end
        progress();
        return;
      end

      // The bridge toward a lost peer answers for it, and still delivers
      // what the peer sent before it went down.
      if (cleanup_allowed[dst][src]) begin
        cleanup_accepted++;
        progress();
        return;
      end
      error($sformatf("die %0d got %s line %h tag %h ack %h state %s from the bridge toward %0d that no die sent",
                      dst, item.hdr.op.name(), item.hdr.addr, item.hdr.tag, item.hdr.ack_id,
                      item.hdr.state.name(), src));
    endfunction

    // a message the bridge holds and will not deliver, such as the data of
    // a writeback the home completes without it
    function void cancel(int unsigned src, int unsigned dst, line_addr_t addr, fab_op_e op);
      flight_key_t key;
      key = flight_key(src, dst, addr);
      if (flight.exists(key)) begin
        for (int n = 0; n < flight[key].size(); n++) begin
          if (flight[key][n].op == op && !flight[key][n].optional) begin
            flight[key].delete(n);
            if (flight[key].size() == 0) flight.delete(key);
            in_flight--;
            return;
          end
        end
      end
      if (!cleanup_allowed[dst][src]) begin
        error($sformatf("die %0d: no %s of line %h from %0d in flight to cancel", dst, op.name(),
                        addr, src));
      end
    endfunction

    // the home has its one answer, so the other copy of a retried snoop's
    // answer can no longer arrive
    function void snoop_closed(int unsigned home, int unsigned peer, line_addr_t addr);
      flight_key_t key;
      snoop_open.delete(flight_key(home, peer, addr));
      retry_pending.delete(flight_key(home, peer, addr));
      key = flight_key(peer, home, addr);
      if (!flight.exists(key)) return;
      for (int n = flight[key].size() - 1; n >= 0; n--) begin
        if (flight[key][n].optional && flight[key][n].op inside {FOP_SNP_RSP, FOP_SNP_DATA})
          flight[key].delete(n);
      end
      if (flight[key].size() == 0) flight.delete(key);
    endfunction

    // drop what was in flight to or from a socket that was reset
    function void drop_socket(int unsigned socket);
      flight_key_t keys[$];
      foreach (flight[key]) keys.push_back(key);
      foreach (keys[k]) begin
        for (int n = flight[keys[k]].size() - 1; n >= 0; n--) begin
          if (flight[keys[k]][n].dst == socket || flight[keys[k]][n].src == socket) begin
            if (!flight[keys[k]][n].optional) in_flight--;
            flight[keys[k]].delete(n);
          end
        end
        if (flight[keys[k]].size() == 0) flight.delete(keys[k]);
      end
      foreach (snoop_open[key]) begin
        if (key[LineAddrW+3:LineAddrW+2] == socket || key[LineAddrW+1:LineAddrW] == socket)
          snoop_open.delete(key);
      end
    endfunction

    // drop what one socket sent to a reset peer before the link came back
    function void drop_sent(int unsigned src, int unsigned dst, longint cutoff);
      flight_key_t keys[$];
      foreach (flight[key]) keys.push_back(key);
      foreach (keys[k]) begin
        for (int n = flight[keys[k]].size() - 1; n >= 0; n--) begin
          if (flight[keys[k]][n].src == src && flight[keys[k]][n].dst == dst &&
              flight[keys[k]][n].sent < cutoff) begin
            if (!flight[keys[k]][n].optional) in_flight--;
            flight[keys[k]].delete(n);
          end
        end
        if (flight[keys[k]].size() == 0) flight.delete(keys[k]);
      end
    endfunction

    function void report_flight(int unsigned limit);
      int unsigned shown = 0;
      foreach (flight[key]) begin
        for (int n = 0; n < flight[key].size(); n++) begin
          if (shown < limit) begin
            $display("  in flight %0d to %0d: %s line %h stream %0d sent at %0d%s",
                     flight[key][n].src, flight[key][n].dst, flight[key][n].op.name(),
                     key[LineAddrW-1:0], stream_of(key[LineAddrW-1:0]), flight[key][n].sent,
                     flight[key][n].optional ? ", may be dropped" : "");
          end
          shown++;
        end
      end
      if (shown > limit) $display("  .. and %0d more in flight", shown - limit);
    endfunction

    // owed messages between two sockets, either way, sent before a cycle
    function int unsigned owed_between(int unsigned a, int unsigned b, longint cutoff);
      int unsigned count = 0;
      foreach (flight[key]) begin
        for (int n = 0; n < flight[key].size(); n++) begin
          if (!flight[key][n].optional && flight[key][n].sent < cutoff &&
              ((flight[key][n].src == a && flight[key][n].dst == b) ||
               (flight[key][n].src == b && flight[key][n].dst == a)))
            count++;
        end
      end
      return count;
    endfunction

    // open messages per socket pair and stream, owed ones only
    function void count_flight(ref int unsigned counts[NumSockets][NumSockets][NumStreams]);
      foreach (counts[a, b, s]) counts[a][b][s] = 0;
      foreach (flight[key]) begin
        for (int n = 0; n < flight[key].size(); n++) begin
          if (!flight[key][n].optional)
            counts[flight[key][n].src][flight[key][n].dst][stream_of(key[LineAddrW-1:0])]++;
        end
      end
    endfunction

  endclass

  // the one model every fabric reports to
  mesh_ref_model ref_model;

  // Bench check of the checker: the data of the Nth COMP_DATA a die receives
  // is flipped in one bit, which the model must report.
  int unsigned corrupt_at   = 0;
  int unsigned corrupt_seen = 0;
  line_addr_t  corrupt_line = '0;

  // ===========================================================================
  // Die port of one bridge: queues and credits
  // ===========================================================================

  class mesh_port;

    int unsigned socket;
    int unsigned peer;
    longint      now;

    int unsigned tx_credits [NumChannels];
    timed_msg_t  tx_queue   [NumChannels][$];

    int unsigned rx_given   [NumChannels];
    int unsigned rx_owed    [NumChannels];
    int unsigned rx_initial [NumChannels];
    int unsigned hold_pct   [NumChannels];
    bit          started;
    int unsigned start_delay = 4;
    int unsigned since_reset;

    longint unsigned sent_per_channel  [NumChannels];
    longint unsigned taken_per_channel [NumChannels];

    function new(int unsigned socket, int unsigned peer);
      this.socket = socket;
      this.peer = peer;
      rx_initial[ChReq] = 64;
      rx_initial[ChSnp] = 64;
      rx_initial[ChRsp] = 128;
      rx_initial[ChDat] = 64;
      foreach (hold_pct[c]) hold_pct[c] = 0;
      reset();
    endfunction

    function void reset();
      for (int c = 0; c < NumChannels; c++) begin
        tx_credits[c] = 0;
        tx_queue[c].delete();
        rx_given[c] = 0;
        rx_owed[c] = 0;
        sent_per_channel[c] = 0;
        taken_per_channel[c] = 0;
      end
      started = 1'b0;
      since_reset = 0;
    endfunction

    function void push(fab_dat_t item, int unsigned delay = 0);
      timed_msg_t entry;
      entry.msg = item;
      entry.ready = now + delay;
      tx_queue[channel_of(item.hdr.op)].push_back(entry);
    endfunction

    function int unsigned queued();
      int unsigned total = 0;
      foreach (tx_queue[c]) total += tx_queue[c].size();
      return total;
    endfunction

    function void take_credits(int unsigned channel, int unsigned count);
      tx_credits[channel] += count;
    endfunction

    function void bridge_sent(int unsigned channel);
      taken_per_channel[channel]++;
      if (rx_given[channel] == 0) begin
        ref_model.error($sformatf("bridge %0d-%0d sent on b2d channel %0d without a credit",
                                  socket, peer, channel));
      end else begin
        rx_given[channel]--;
      end
    endfunction

    function void release_credit(int unsigned channel);
      rx_owed[channel]++;
    endfunction

    // Requests and snoops are held back at random, which backs up the
    // bridge's b2d queues. Responses and data are always sunk.
    function int unsigned credit_out(int unsigned channel);
      int unsigned count;
      if (!started) return 0;
      if (hold_pct[channel] != 0 && $urandom_range(99) < hold_pct[channel]) return 0;
      count = (rx_owed[channel] > CreditBurst) ? CreditBurst : rx_owed[channel];
      if (rx_given[channel] + count > CreditMax) count = CreditMax - rx_given[channel];
      rx_owed[channel] -= count;
      rx_given[channel] += count;
      return count;
    endfunction

    function void tick();
      since_reset++;
      if (!started && since_reset >= start_delay) begin
        started = 1'b1;
        foreach (rx_owed[c]) rx_owed[c] += rx_initial[c];
      end
    endfunction

    function void report();
      $display("  port %0d-%0d: d2b credits %0d %0d %0d %0d, queued %0d %0d %0d %0d; b2d credits given %0d %0d %0d %0d, owed %0d %0d %0d %0d",
               socket, peer, tx_credits[ChReq], tx_credits[ChSnp], tx_credits[ChRsp],
               tx_credits[ChDat], tx_queue[ChReq].size(), tx_queue[ChSnp].size(),
               tx_queue[ChRsp].size(), tx_queue[ChDat].size(), rx_given[ChReq],
               rx_given[ChSnp], rx_given[ChRsp], rx_given[ChDat], rx_owed[ChReq],
               rx_owed[ChSnp], rx_owed[ChRsp], rx_owed[ChDat]);
    endfunction

    function int unsigned pop_ready(int unsigned channel, int unsigned lanes, ref fab_dat_t out[4]);
      int unsigned count = 0;
      while (count < lanes && tx_credits[channel] > 0 && tx_queue[channel].size() > 0 &&
             tx_queue[channel][0].ready <= now) begin
        out[count] = tx_queue[channel].pop_front().msg;
        tx_credits[channel]--;
        sent_per_channel[channel]++;
        count++;
      end
      return count;
    endfunction

  endclass

  // ===========================================================================
  // Cache agent: caches of one socket for lines homed on both peers
  // ===========================================================================

  class mesh_cache;

    int unsigned socket;
    mesh_port    ports [NumPeers];
    int unsigned per_peer;

    line_addr_t  lines    [];
    int unsigned index_of [line_addr_t];
    moesi_e      state    [];
    line_data_t  data     [];
    bit          busy     [];
    wb_phase_e   wb_phase [];
    bit          wb_snooped [];
    moesi_e      wb_state [];

    int          tag_line [CacheTags];
    fab_op_e     tag_op   [CacheTags];
    longint      tag_time [CacheTags];
    fab_tag_t    free_tags[$];

    // traffic knobs, weights out of 100
    bit          enabled;
    bit          peer_down [NumPeers];
    int unsigned issue_pct       = 40;
    int unsigned max_open        = CacheTags;
    int unsigned read_unique_pct = 40;
    int unsigned upgrade_pct     = 20;
    int unsigned wb_pct          = 50;
    int unsigned drop_pct        = 20;
    int unsigned keep_owned_pct  = 30;
    int unsigned keep_shared_pct = 50;
    int unsigned open_count;

    // counts
    longint unsigned issued [4];
    longint unsigned done   [4];
    longint unsigned done_slot [NumPeers];
    longint unsigned errs;
    longint unsigned snoops;
    longint unsigned snoop_data;

    function new(int unsigned socket, mesh_port port0, mesh_port port1, int unsigned line_count);
      this.socket = socket;
      ports[0] = port0;
      ports[1] = port1;
      per_peer = line_count;
      lines = new[NumPeers * line_count];
      state = new[lines.size()];
      data = new[lines.size()];
      busy = new[lines.size()];
      wb_phase = new[lines.size()];
      wb_snooped = new[lines.size()];
      wb_state = new[lines.size()];
      foreach (lines[n]) begin
        lines[n] = line_address(peer_of(socket, n / line_count), n % line_count);
        index_of[lines[n]] = n;
      end
      foreach (issued[k]) issued[k] = 0;
      foreach (done[k]) done[k] = 0;
      foreach (done_slot[k]) done_slot[k] = 0;
      errs = 0;
      snoops = 0;
      snoop_data = 0;
      enabled = 1'b0;
      foreach (peer_down[p]) peer_down[p] = 1'b0;
      reset();
    endfunction

    function void reset();
      foreach (lines[n]) begin
        state[n] = ST_I;
        data[n] = '0;
        busy[n] = 1'b0;
        wb_phase[n] = WB_NONE;
        wb_snooped[n] = 1'b0;
        if (ref_model != null) ref_model.set_held(socket, lines[n], ST_I);
      end
      free_tags.delete();
      for (int t = 0; t < CacheTags; t++) begin
        free_tags.push_back(t);
        tag_line[t] = -1;
      end
      open_count = 0;
    endfunction

    function int unsigned slot_of_line(int unsigned n);
      return n / per_peer;
    endfunction

    function int unsigned home_socket(int unsigned n);
      return peer_of(socket, slot_of_line(n));
    endfunction

    function void set_state(int unsigned n, moesi_e next);
      state[n] = next;
      ref_model.set_held(socket, lines[n], next);
      ref_model.check_holders(lines[n]);
    endfunction

    function void send(int unsigned n, fab_dat_t item, moesi_e state_at_dst);
      ports[slot_of_line(n)].push(item);
      ref_model.send(socket, home_socket(n), item, state_at_dst);
    endfunction

    // Copies of a lost peer's lines are dropped. Its home kept memory, so
    // a dirty value held here is lost with them.
    function void drop_peer_lines(int unsigned slot);
      for (int n = slot * per_peer; n < (slot + 1) * per_peer; n++) begin
        if (state[n] inside {ST_M, ST_O}) ref_model.forget(lines[n]);
        set_state(n, ST_I);
        wb_phase[n] = WB_NONE;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Requests
    // -------------------------------------------------------------------------

    function void issue(int unsigned n, fab_op_e op);
      fab_tag_t t;
      fab_dat_t item;
      moesi_e   sent_state;
      t = free_tags.pop_front();
      tag_line[t] = n;
      tag_op[t] = op;
      tag_time[t] = ports[0].now;
      busy[n] = 1'b1;
      open_count++;
      sent_state = (op == FOP_WB) ? state[n] : ST_I;
      item = make_msg(op, lines[n], t, '0, sent_state, '0);
      send(n, item, sent_state);
      issued[int'(op)]++;
      if (op == FOP_WB) begin
        wb_phase[n] = WB_WAIT_GRANT;
        wb_snooped[n] = 1'b0;
        wb_state[n] = state[n];
      end
    endfunction

    function bit touch(int unsigned n);
      int unsigned open_before;
      if (busy[n] || peer_down[slot_of_line(n)]) return 1'b0;
      open_before = open_count;
      if (state[n] != ST_I) ref_model.check_value($sformatf("cache %0d load", socket), lines[n],
                                                    data[n]);
      case (state[n])
        ST_I: issue(n, ($urandom_range(99) < read_unique_pct) ? FOP_RD_UNIQUE : FOP_RD_SHARED);
        ST_S: begin
          if ($urandom_range(99) < upgrade_pct) issue(n, FOP_UPGRADE);
          else if ($urandom_range(99) < drop_pct) set_state(n, ST_I);
        end
        ST_E, ST_M: begin
          store(n);
          if ($urandom_range(99) < wb_pct) issue(n, FOP_WB);
        end
        ST_O: begin
          if ($urandom_range(99) < wb_pct) issue(n, FOP_WB);
          else if ($urandom_range(99) < upgrade_pct) issue(n, FOP_UPGRADE);
        end
        default: ;
      endcase
      return open_count != open_before;
    endfunction

    function void store(int unsigned n);
      data[n] = random_line();
      set_state(n, ST_M);
      ref_model.cache_write(socket, lines[n], data[n]);
    endfunction

    function void step(int unsigned lanes);
      for (int l = 0; l < lanes; l++) begin
        if (!enabled || free_tags.size() == 0 || open_count >= max_open) return;
        if (ports[0].tx_queue[ChReq].size() > 8 || ports[1].tx_queue[ChReq].size() > 8) return;
        if ($urandom_range(99) >= issue_pct) continue;
        for (int attempt = 0; attempt < 8; attempt++) begin
          if (touch($urandom_range(lines.size() - 1))) break;
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Completions
    // -------------------------------------------------------------------------

    function void finish(fab_tag_t t);
      int n;
      n = tag_line[t];
      busy[n] = 1'b0;
      tag_line[t] = -1;
      free_tags.push_back(t);
      open_count--;
      done[int'(tag_op[t])]++;
      done_slot[slot_of_line(n)]++;
      ref_model.completions++;
    endfunction

    function bit tag_open(int unsigned slot, fab_dat_t item);
      fab_tag_t t = item.hdr.tag;
      if (t >= CacheTags || tag_line[t] < 0) begin
        ref_model.error($sformatf("cache %0d: %s tag %h names no open request", socket,
                                  item.hdr.op.name(), t));
        return 1'b0;
      end
      if (lines[tag_line[t]] != item.hdr.addr || slot_of_line(tag_line[t]) != slot) begin
        ref_model.error($sformatf("cache %0d: %s tag %h for line %h from bridge %0d, request was for %h",
                                  socket, item.hdr.op.name(), t, item.hdr.addr, slot,
                                  lines[tag_line[t]]));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void on_response(int unsigned slot, fab_dat_t item);
      fab_tag_t t;
      int unsigned n;
      fab_op_e op;
      t = item.hdr.tag;
      if (!tag_open(slot, item)) return;
      n = tag_line[t];
      op = tag_op[t];
      case (item.hdr.op)
        FOP_COMP_DATA: begin
          if (!(op inside {FOP_RD_SHARED, FOP_RD_UNIQUE, FOP_UPGRADE})) begin
            ref_model.error($sformatf("cache %0d: COMP_DATA for %s", socket, op.name()));
            return;
          end
          check_grant(op, item.hdr.state, n);
          data[n] = item.data;
          ref_model.check_value($sformatf("cache %0d COMP_DATA", socket), lines[n], item.data);
          set_state(n, moesi_e'(item.hdr.state));
          ack(n, item);
          finish(t);
        end
        FOP_COMP: begin
          if (op == FOP_UPGRADE) begin
            check_grant(op, item.hdr.state, n);
            if (state[n] == ST_I) begin
              ref_model.error($sformatf("cache %0d: COMP for UPGRADE of line %h that was lost",
                                        socket, lines[n]));
            end
            set_state(n, moesi_e'(item.hdr.state));
            ack(n, item);
            finish(t);
          end else if (op == FOP_WB) begin
            wb_phase[n] = WB_NONE;
            set_state(n, ST_I);
            finish(t);
          end else begin
            ref_model.error($sformatf("cache %0d: COMP for %s", socket, op.name()));
          end
        end
        FOP_WB_GRANT: begin
          fab_dat_t wb_data;
          if (op != FOP_WB || wb_phase[n] != WB_WAIT_GRANT) begin
            ref_model.error($sformatf("cache %0d: WB_GRANT tag %h not awaited", socket, t));
            return;
          end
          wb_data = make_msg(FOP_WB_DATA, lines[n], item.hdr.ack_id, '0, ST_I, data[n]);
          send(n, wb_data, wb_state[n]);
          if (!wb_snooped[n]) ref_model.check_value($sformatf("cache %0d WB_DATA", socket),
                                                    lines[n], data[n]);
          wb_phase[n] = WB_WAIT_COMP;

          // The data now belongs to the home, which may write the line once
          // it has it. The copy stays only to answer a snoop.
          ref_model.set_held(socket, lines[n], ST_I);
        end
        FOP_ERR: begin
          // the home's peer was lost with the request; any copy goes with it
          errs++;
          if (state[n] inside {ST_M, ST_O}) ref_model.forget(lines[n]);
          wb_phase[n] = WB_NONE;
          set_state(n, ST_I);
          finish(t);
        end
        default: ref_model.error($sformatf("cache %0d: %s on a cache", socket, item.hdr.op.name()));
      endcase
    endfunction

    function void check_grant(fab_op_e op, logic [2:0] granted, int unsigned n);
      bit ok;
      case (op)
        FOP_RD_SHARED: ok = granted inside {ST_S, ST_E};
        default:       ok = granted inside {ST_E, ST_M};
      endcase
      if (!ok) begin
        ref_model.error($sformatf("cache %0d: %s of line %h granted state %0d", socket, op.name(),
                                  lines[n], granted));
      end
    endfunction

    function void ack(int unsigned n, fab_dat_t item);
      fab_dat_t answer;
      answer = make_msg(FOP_COMP_ACK, item.hdr.addr, item.hdr.ack_id, '0, ST_I, '0);
      send(n, answer, ST_I);
    endfunction

    // -------------------------------------------------------------------------
    // Snoops
    // -------------------------------------------------------------------------

    function void on_snoop(int unsigned slot, fab_dat_t item);
      int unsigned n;
      moesi_e final_state;
      bit with_data;
      fab_dat_t answer;
      snoops++;
      if (!index_of.exists(item.hdr.addr) || slot_of_line(index_of[item.hdr.addr]) != slot) begin
        ref_model.error($sformatf("cache %0d: snoop for line %h from bridge %0d, not homed there",
                                  socket, item.hdr.addr, slot));
        return;
      end
      n = index_of[item.hdr.addr];
      with_data = 1'b0;
      final_state = ST_I;

      // An open writeback keeps the line until its COMP. The first snoop
      // takes the dirty data from it; the home then holds this cache as I.
      if (wb_phase[n] != WB_NONE) begin
        if (!wb_snooped[n]) begin
          with_data = 1'b1;
          wb_snooped[n] = 1'b1;
        end
      end else begin
        case (state[n])
          ST_S: final_state = (item.hdr.op == FOP_SNP_SHARED &&
                               $urandom_range(99) < keep_shared_pct) ? ST_S : ST_I;
          ST_E: begin
            with_data = 1'b1;
            final_state = (item.hdr.op == FOP_SNP_SHARED && $urandom_range(1)) ? ST_S : ST_I;
          end
          ST_M, ST_O: begin
            with_data = 1'b1;
            if (item.hdr.op == FOP_SNP_SHARED) begin
              final_state = ($urandom_range(99) < keep_owned_pct) ? ST_O :
                            ($urandom_range(1) ? ST_S : ST_I);
            end
          end
          default: ;
        endcase
      end

      if (with_data) begin
        snoop_data++;
        ref_model.check_value($sformatf("cache %0d SNP_DATA", socket), lines[n], data[n]);
        answer = make_msg(FOP_SNP_DATA, item.hdr.addr, item.hdr.tag, '0, final_state, data[n]);
      end else begin
        answer = make_msg(FOP_SNP_RSP, item.hdr.addr, item.hdr.tag, '0, final_state, '0);
      end
      if (wb_phase[n] != WB_NONE) begin
        // the line stays readable for the writeback, but is no longer held
        ref_model.set_held(socket, lines[n], ST_I);
      end else begin
        set_state(n, final_state);
      end
      send(n, answer, final_state);
    endfunction

  endclass

  // ===========================================================================
  // Home agent: memory and directory of the lines homed on one socket
  // ===========================================================================

  class mesh_home;

    int unsigned socket;
    mesh_port    ports [NumPeers];

    line_addr_t  lines      [];
    int unsigned index_of   [line_addr_t];
    line_data_t  memory     [];
    moesi_e      dir        [NumPeers][];
    home_busy_e  busy       [];
    fab_tag_t    bridge_tag [];
    int unsigned busy_slot  [];
    int unsigned answers_owed [];
    bit          local_write  [];
    bit          has_waiter   [];
    fab_dat_t    waiter       [];
    int unsigned waiter_slot  [];
    fab_dat_t    deferred   [int unsigned][$];
    int unsigned deferred_slot [int unsigned][$];

    int          handle_line [HomeHandles];
    fab_tag_t    free_handles[$];
    int          snoop_line  [SnoopTags];
    int unsigned snoop_slot  [SnoopTags];
    fab_op_e     snoop_op    [SnoopTags];
    fab_tag_t    free_snoops [$];

    timed_msg_t  arrivals[$];
    int unsigned arrival_slot[$];

    // knobs
    int unsigned latency       = 64;
    bit          enabled;
    bit          peer_down [NumPeers];
    int unsigned snoop_pct     = 30;
    int unsigned write_pct     = 50;
    int unsigned grant_e_pct   = 30;
    int unsigned broadcast_pct = 50;
    int unsigned open_snoops;
    int unsigned max_snoops    = 512;

    // requests for these lines wait until release_held
    bit          hold_line [line_addr_t];
    fab_dat_t    held_requests [$];
    int unsigned held_slots    [$];

    // counts
    longint unsigned requests;
    longint unsigned stale_wbs;
    longint unsigned live_wbs;
    longint unsigned snoops_sent;
    longint unsigned fanouts;
    longint unsigned snoop_errs;
    longint unsigned local_ops;

    function new(int unsigned socket, mesh_port port0, mesh_port port1, int unsigned line_count);
      this.socket = socket;
      ports[0] = port0;
      ports[1] = port1;
      lines = new[line_count];
      memory = new[line_count];
      foreach (dir[p]) dir[p] = new[line_count];
      busy = new[line_count];
      bridge_tag = new[line_count];
      busy_slot = new[line_count];
      answers_owed = new[line_count];
      local_write = new[line_count];
      has_waiter = new[line_count];
      waiter = new[line_count];
      waiter_slot = new[line_count];
      foreach (lines[n]) begin
        lines[n] = line_address(socket, n);
        index_of[lines[n]] = n;
        memory[n] = random_line();
        ref_model.line_init(lines[n], memory[n]);
      end
      requests = 0;
      stale_wbs = 0;
      live_wbs = 0;
      snoops_sent = 0;
      fanouts = 0;
      snoop_errs = 0;
      local_ops = 0;
      enabled = 1'b0;
      foreach (peer_down[p]) peer_down[p] = 1'b0;
      reset();
    endfunction

    // memory survives a reset of the die, open transactions and the directory do not
    function void reset();
      foreach (lines[n]) begin
        foreach (dir[p]) dir[p][n] = ST_I;
        busy[n] = HOME_IDLE;
        answers_owed[n] = 0;
        has_waiter[n] = 1'b0;
      end
      deferred.delete();
      deferred_slot.delete();
      arrivals.delete();
      arrival_slot.delete();
      hold_line.delete();
      held_requests.delete();
      held_slots.delete();
      free_handles.delete();
      for (int h = 0; h < HomeHandles; h++) begin
        free_handles.push_back(h);
        handle_line[h] = -1;
      end
      free_snoops.delete();
      for (int s = 0; s < SnoopTags; s++) begin
        free_snoops.push_back(SnoopTagBase + s);
        snoop_line[s] = -1;
      end
      open_snoops = 0;
    endfunction

    function int unsigned open_count();
      int unsigned count = 0;
      foreach (busy[n]) if (busy[n] != HOME_IDLE) count++;
      foreach (deferred[n]) count += deferred[n].size();
      return count + arrivals.size() + held_requests.size();
    endfunction

    function int unsigned peer(int unsigned slot);
      return peer_of(socket, slot);
    endfunction

    function void reply(int unsigned slot, fab_dat_t item, moesi_e state_at_dst);
      ports[slot].push(item);
      ref_model.send(socket, peer(slot), item, state_at_dst);
    endfunction

    function fab_tag_t new_handle(int unsigned n);
      fab_tag_t h;
      h = free_handles.pop_front();
      handle_line[h] = n;
      return h;
    endfunction

    function void free_handle(fab_tag_t h);
      handle_line[h] = -1;
      free_handles.push_back(h);
    endfunction

    // A lost peer keeps no copy. Dirty data it held is gone, so the line's
    // value is what the next reader sees in memory.
    function void forget_peer(int unsigned slot);
      foreach (lines[n]) begin
        if (dir[slot][n] inside {ST_E, ST_M, ST_O}) ref_model.forget(lines[n]);
        dir[slot][n] = ST_I;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Requests from the peers
    // -------------------------------------------------------------------------

    function void on_request(int unsigned slot, fab_dat_t item);
      timed_msg_t entry;
      requests++;
      if (!index_of.exists(item.hdr.addr)) begin
        ref_model.error($sformatf("home %0d: request for line %h homed elsewhere", socket,
                                  item.hdr.addr));
        return;
      end
      entry.msg = item;
      entry.ready = ports[0].now + latency;
      arrivals.push_back(entry);
      arrival_slot.push_back(slot);
    endfunction

    function void release_held();
      hold_line.delete();
      while (held_requests.size() > 0) serve(held_slots.pop_front(), held_requests.pop_front());
    endfunction

    function void serve(int unsigned slot, fab_dat_t item);
      int unsigned n;
      if (hold_line.exists(item.hdr.addr)) begin
        held_requests.push_back(item);
        held_slots.push_back(slot);
        return;
      end
      n = index_of[item.hdr.addr];
      if (busy[n] == HOME_IDLE && !(deferred.exists(n) && deferred[n].size() > 0)) begin
        start(n, slot, item);
      end else begin
        deferred[n].push_back(item);
        deferred_slot[n].push_back(slot);
      end
    endfunction

    // A request first clears the other peer's copy where MOESI needs it,
    // and is granted once those snoops are answered.
    function void start(int unsigned n, int unsigned slot, fab_dat_t item);
      int unsigned other;
      fab_op_e clear_op;
      bit need_clear;
      other = 1 - slot;
      bridge_tag[n] = item.hdr.tag;
      busy_slot[n] = slot;
      need_clear = 1'b0;
      case (item.hdr.op)
        FOP_RD_SHARED: begin
          need_clear = dir[other][n] inside {ST_E, ST_M, ST_O};
          clear_op = FOP_SNP_SHARED;
        end
        FOP_RD_UNIQUE, FOP_UPGRADE: begin
          need_clear = dir[other][n] != ST_I;
          clear_op = FOP_SNP_INV;
        end
        default: ;
      endcase
      if (need_clear && !peer_down[other]) begin
        has_waiter[n] = 1'b1;
        waiter[n] = item;
        waiter_slot[n] = slot;
        answers_owed[n] = 1;
        busy[n] = HOME_WAIT_SNOOP;
        send_snoop(n, other, clear_op);
        return;
      end
      if (need_clear) dir[other][n] = ST_I;
      grant(n, slot, item);
    endfunction

    function void grant(int unsigned n, int unsigned slot, fab_dat_t item);
      int unsigned other;
      fab_tag_t h;
      fab_dat_t answer;
      moesi_e granted;
      bit with_data;
      other = 1 - slot;
      bridge_tag[n] = item.hdr.tag;
      busy_slot[n] = slot;
      case (item.hdr.op)
        FOP_RD_SHARED, FOP_RD_UNIQUE, FOP_UPGRADE: begin
          with_data = 1'b1;
          if (item.hdr.op == FOP_RD_SHARED) begin
            granted = (dir[other][n] == ST_I && $urandom_range(99) < grant_e_pct) ? ST_E : ST_S;
          end else if (item.hdr.op == FOP_RD_UNIQUE) begin
            granted = ST_E;
          end else begin
            // an upgrade keeps the requester's copy if it still has one
            with_data = !(dir[slot][n] inside {ST_S, ST_O});
            granted = (dir[slot][n] == ST_O) ? ST_M : ST_E;
          end
          h = new_handle(n);
          if (with_data) begin
            answer = make_msg(FOP_COMP_DATA, lines[n], item.hdr.tag, h, granted, memory[n]);
          end else begin
            answer = make_msg(FOP_COMP, lines[n], item.hdr.tag, h, granted, '0);
          end
          dir[slot][n] = granted;
          if (granted != ST_S) dir[other][n] = ST_I;
          busy[n] = HOME_WAIT_ACK;
          reply(slot, answer, granted);
        end
        FOP_WB: begin
          if (dir[slot][n] inside {ST_E, ST_M, ST_O}) begin
            live_wbs++;
            h = new_handle(n);
            // the bridge holds the data already, so this grant stays on the die
            answer = make_msg(FOP_WB_GRANT, lines[n], item.hdr.tag, h, ST_I, '0);
            busy[n] = HOME_WAIT_WB_DATA;
            ports[slot].push(answer);
          end else begin
            stale_wbs++;
            answer = make_msg(FOP_COMP, lines[n], item.hdr.tag, '0, ST_I, '0);
            reply(slot, answer, ST_I);
            ref_model.cancel(peer(slot), socket, lines[n], FOP_WB_DATA);
            idle(n);
          end
        end
        default: ref_model.error($sformatf("home %0d: %s on the request channel", socket,
                                           item.hdr.op.name()));
      endcase
    endfunction

    function void idle(int unsigned n);
      busy[n] = HOME_IDLE;
      has_waiter[n] = 1'b0;
      while (busy[n] == HOME_IDLE && deferred.exists(n) && deferred[n].size() > 0) begin
        int unsigned slot;
        fab_dat_t item;
        item = deferred[n].pop_front();
        slot = deferred_slot[n].pop_front();
        start(n, slot, item);
      end
      if (deferred.exists(n) && deferred[n].size() == 0) begin
        deferred.delete(n);
        deferred_slot.delete(n);
      end
    endfunction

    function int lookup(int unsigned slot, fab_tag_t h, fab_dat_t item, home_busy_e expected);
      int n;
      if (h >= HomeHandles || handle_line[h] < 0) begin
        ref_model.error($sformatf("home %0d: %s tag %h names no open handle", socket,
                                  item.hdr.op.name(), h));
        return -1;
      end
      n = handle_line[h];
      if (lines[n] != item.hdr.addr || busy[n] != expected || busy_slot[n] != slot) begin
        ref_model.error($sformatf("home %0d: %s tag %h for line %h from bridge %0d, handle is for %h",
                                  socket, item.hdr.op.name(), h, item.hdr.addr, slot, lines[n]));
        return -1;
      end
      return n;
    endfunction

    function void on_comp_ack(int unsigned slot, fab_dat_t item);
      int n;
      n = lookup(slot, item.hdr.tag, item, HOME_WAIT_ACK);
      if (n < 0) return;
      free_handle(item.hdr.tag);
      idle(n);
    endfunction

    function void on_wb_data(int unsigned slot, fab_dat_t item);
      int n;
      fab_dat_t answer;
      n = lookup(slot, item.hdr.tag, item, HOME_WAIT_WB_DATA);
      if (n < 0) return;
      free_handle(item.hdr.tag);
      ref_model.check_value($sformatf("home %0d WB_DATA", socket), lines[n], item.data);
      memory[n] = item.data;
      dir[slot][n] = ST_I;
      answer = make_msg(FOP_COMP, lines[n], bridge_tag[n], '0, ST_I, '0);
      reply(slot, answer, ST_I);
      idle(n);
    endfunction

    // -------------------------------------------------------------------------
    // Local agents and their snoops
    // -------------------------------------------------------------------------

    // A local write invalidates every peer copy and a local read fetches an
    // owned one. Some operations snoop both peers whatever the directory
    // shows, so that fan-out is frequent.
    function void local_op(int unsigned n);
      bit write;
      bit target [NumPeers];
      bit broadcast;
      int unsigned count;
      local_ops++;
      write = $urandom_range(99) < write_pct;
      broadcast = $urandom_range(99) < broadcast_pct;
      local_write[n] = write;
      count = 0;
      for (int p = 0; p < NumPeers; p++) begin
        if (write) target[p] = broadcast || dir[p][n] != ST_I;
        else target[p] = broadcast || dir[p][n] inside {ST_E, ST_M, ST_O};
        if (peer_down[p]) begin
          target[p] = 1'b0;
          dir[p][n] = ST_I;
        end
        if (target[p]) count++;
      end
      if (count == 0) begin
        finish_local(n);
        return;
      end
      if (count == NumPeers) fanouts++;
      has_waiter[n] = 1'b0;
      answers_owed[n] = count;
      busy[n] = HOME_WAIT_SNOOP;
      for (int p = 0; p < NumPeers; p++) begin
        if (target[p]) send_snoop(n, p, write ? FOP_SNP_INV : FOP_SNP_SHARED);
      end
    endfunction

    function void send_snoop(int unsigned n, int unsigned slot, fab_op_e op);
      fab_tag_t hs;
      fab_dat_t item;
      hs = free_snoops.pop_front();
      snoop_line[hs - SnoopTagBase] = n;
      snoop_slot[hs - SnoopTagBase] = slot;
      snoop_op[hs - SnoopTagBase] = op;
      open_snoops++;
      snoops_sent++;
      ref_model.snoop_open[flight_key(socket, peer(slot), lines[n])] = 1'b1;
      item = make_msg(op, lines[n], hs, '0, ST_I, '0);
      reply(slot, item, ST_I);
    endfunction

    function void finish_local(int unsigned n);
      if (local_write[n]) begin
        memory[n] = random_line();
        ref_model.home_write(lines[n], memory[n]);
      end else begin
        ref_model.check_value($sformatf("home %0d local read", socket), lines[n], memory[n]);
      end
    endfunction

    function void on_snoop_answer(int unsigned slot, fab_dat_t item);
      fab_tag_t hs;
      int n;
      moesi_e earlier;
      hs = item.hdr.tag;
      if (hs < SnoopTagBase || hs >= SnoopTagBase + SnoopTags || snoop_line[hs - SnoopTagBase] < 0) begin
        ref_model.error($sformatf("home %0d: %s tag %h names no open snoop", socket,
                                  item.hdr.op.name(), hs));
        return;
      end
      n = snoop_line[hs - SnoopTagBase];
      if (lines[n] != item.hdr.addr || busy[n] != HOME_WAIT_SNOOP ||
          snoop_slot[hs - SnoopTagBase] != slot) begin
        ref_model.error($sformatf("home %0d: snoop answer tag %h for line %h from bridge %0d, snoop was for %h",
                                  socket, hs, item.hdr.addr, slot, lines[n]));
        return;
      end
      snoop_line[hs - SnoopTagBase] = -1;
      free_snoops.push_back(hs);
      open_snoops--;
      ref_model.snoop_closed(socket, peer(slot), lines[n]);
      earlier = dir[slot][n];

      if (item.hdr.op == FOP_ERR) begin
        // the peer was lost and holds no copy, dirty data with it
        snoop_errs++;
        dir[slot][n] = ST_I;
        if (earlier inside {ST_E, ST_M, ST_O}) ref_model.forget(lines[n]);
      end else begin
        if (item.hdr.op == FOP_SNP_DATA) begin
          memory[n] = item.data;
          ref_model.check_value($sformatf("home %0d snoop data from %0d", socket, peer(slot)),
                                lines[n], item.data);
        end else if (earlier inside {ST_E, ST_M, ST_O} && item.hdr.state != ST_O) begin
          ref_model.error($sformatf("home %0d: owner %0d of line %h answered %s without data",
                                    socket, peer(slot), lines[n], item.hdr.op.name()));
        end
        case (item.hdr.state)
          ST_O: dir[slot][n] = ST_O;
          ST_S: dir[slot][n] = ST_S;
          ST_I: dir[slot][n] = ST_I;
          default: ref_model.error($sformatf("home %0d: snoop final state %0d", socket,
                                             item.hdr.state));
        endcase
        if (snoop_op[hs - SnoopTagBase] == FOP_SNP_INV && item.hdr.state != ST_I) begin
          ref_model.error($sformatf("home %0d: SNP_INV of %h left state %0d", socket, lines[n],
                                    item.hdr.state));
        end
      end

      answers_owed[n]--;
      if (answers_owed[n] != 0) return;
      if (has_waiter[n]) begin
        has_waiter[n] = 1'b0;
        grant(n, waiter_slot[n], waiter[n]);
      end else begin
        finish_local(n);
        idle(n);
      end
    endfunction

    function void step(int unsigned lanes);
      while (arrivals.size() > 0 && arrivals[0].ready <= ports[0].now) begin
        serve(arrival_slot.pop_front(), arrivals.pop_front().msg);
      end
      if (!enabled) return;
      for (int l = 0; l < lanes; l++) begin
        int unsigned n;
        if (open_snoops + NumPeers > max_snoops || free_snoops.size() < NumPeers) return;
        if (ports[0].tx_queue[ChSnp].size() > 8 || ports[1].tx_queue[ChSnp].size() > 8) return;
        if ($urandom_range(99) >= snoop_pct) continue;
        for (int attempt = 0; attempt < 8; attempt++) begin
          n = $urandom_range(lines.size() - 1);
          if (busy[n] != HOME_IDLE || (deferred.exists(n) && deferred[n].size() > 0)) continue;
          local_op(n);
          break;
        end
      end
    endfunction

  endclass

  // models of each socket, registered by the fabric modules
  mesh_port  ports  [NumSockets][NumPeers];
  mesh_cache caches [NumSockets];
  mesh_home  homes  [NumSockets];

  // ===========================================================================
  // Flit view at the PHY, straight lane map
  // ===========================================================================

  localparam int unsigned HdrBase = CtrlBits + CrcBits;

  // payload bit k sits in row k/16 of column k%16, and column c on lane c
  function automatic bit payload_bit(phy_word_t word, int unsigned k);
    return word[k%PayCols][k/PayCols];
  endfunction

  function automatic hdr_t header_at(phy_word_t word, int unsigned slot);
    logic [HdrBits-1:0] bits;
    for (int i = 0; i < HdrBits; i++) bits[i] = payload_bit(word, HdrBase + slot * HdrBits + i);
    return hdr_t'(bits);
  endfunction

  function automatic bit is_sequenced(phy_word_t word);
    return payload_bit(word, 16);
  endfunction

  function automatic bit is_training(phy_word_t word);
    return word[0][15:0] == TrainMarker || word[0][15:0] == ~TrainMarker;
  endfunction

  function automatic bit is_txn(hdr_t header);
    return header.mtype >= MSG_RD_SHARED;
  endfunction

  // ===========================================================================
  // Flit view at the PHY, full width with the spare in use or not
  // ===========================================================================

  // The sender's words are clean code words, so of the straight reading and
  // the readings with one column taken from the spare lane, the one whose
  // rows all check is the flit. A released lane carries the check pattern.
  function automatic bit unmap_word(phy_word_t word, output code_word_t flit);
    row_vec_t rows;
    rows = '0;
    for (int c = 0; c < NumCols; c++) begin
      flit[c] = word[c];
      rows ^= word[c];
    end
    if (rows == '0) return 1'b1;
    for (int c = 0; c < NumCols; c++) begin
      if ((rows ^ word[c] ^ word[SpareLane]) == '0) begin
        flit[c] = word[SpareLane];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic payload_t payload_of(code_word_t flit);
    logic [PayloadBits-1:0] bits;
    for (int k = 0; k < PayloadBits; k++) bits[k] = flit[k%PayCols][k/PayCols];
    return payload_t'(bits);
  endfunction

endpackage
