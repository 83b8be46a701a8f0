// =============================================================================
// tb_top_pkg.sv : reference model and fabric models of the top bench
// =============================================================================

package tb_top_pkg;

  import thc_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned NumSockets    = 2;
  localparam int unsigned CacheTags     = 2048;
  localparam int unsigned HomeHandles   = 4096;
  localparam int unsigned SnoopTagBase  = 12'h800;
  localparam int unsigned SnoopTags     = 2048;
  localparam int unsigned CreditMax     = 255;
  localparam int unsigned CreditBurst   = 4;
  localparam int unsigned NumChannels   = 4;

  localparam int unsigned ChReq = 0;
  localparam int unsigned ChSnp = 1;
  localparam int unsigned ChRsp = 2;
  localparam int unsigned ChDat = 3;

  typedef enum int unsigned {
    DIR_I,
    DIR_S,
    DIR_E,
    DIR_O,
    DIR_WB_PENDING
  } dir_e;

  typedef enum int unsigned {
    HOME_IDLE,
    HOME_WAIT_ACK,
    HOME_WAIT_WB_DATA,
    HOME_WAIT_SNOOP,
    HOME_WAIT_WB
  } home_busy_e;

  typedef enum int unsigned {
    WB_NONE,
    WB_WAIT_GRANT,
    WB_WAIT_COMP
  } wb_phase_e;

  // message in flight between two dies, as the receiver must see it
  typedef struct {
    int unsigned src;
    fab_op_e     op;
    moesi_e      state;
    bit          key_known;
    fab_tag_t    key;
    bit          has_data;
    line_data_t  data;
    longint      sent;
    bit          optional;
    longint      order;
  } crossing_t;

  // a message queued at a die port
  typedef struct {
    fab_dat_t    msg;
    longint      ready;
  } timed_msg_t;

  // a message driven beside the agents, on a chosen channel
  typedef struct {
    fab_dat_t    msg;
    bit          credited;
  } forced_msg_t;

  // spread line addresses: a home bit, then a bijective hash of the index
  function automatic line_addr_t line_address(int unsigned home, int unsigned index);
    logic [31:0] hashed;
    hashed = index * 32'h9E37_79B1 + 32'h7F4A_7C15;
    return {home[0], 7'h2A, hashed};
  endfunction

  function automatic int unsigned home_of(line_addr_t addr);
    return int'(addr[LineAddrW-1]);
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int w = 0; w < DataBits / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  function automatic bit is_dirty(moesi_e state);
    return state == ST_M || state == ST_O;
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

  // Tracks every line's value and holder, and every message between the dies.
  class top_ref_model;

    longint      cycle;
    int unsigned errors;
    string       first_error;
    int unsigned error_limit = 20;

    line_data_t  value   [line_addr_t];
    bit          unknown [line_addr_t];
    moesi_e      held    [NumSockets][line_addr_t];
    crossing_t   flight  [logic [LineAddrW:0]][$];
    int unsigned in_flight;

    // open home snoops, and lines whose snoop the bridge has sent again
    bit          snoop_open    [line_addr_t];
    bit          retry_pending [line_addr_t];
    longint unsigned retries_seen;

    // peer-lost cleanup may answer on the peer's behalf; in strict mode only
    // with the ERR and COMP_ACK that section 5.9 names
    bit          cleanup_allowed [NumSockets];
    bit          cleanup_strict;

    // Requests other than WB reach the home in the order the cache sent them,
    // per stream. Checked only where a test asks for it.
    bit              check_order;
    longint unsigned order_sent [NumSockets][2];
    longint unsigned order_seen [NumSockets][2];

    // Snoops of one stream reach the cache in the order the home sent them.
    // A retry may bring a lost snoop late, so a snoop that arrives more than
    // snoop_span cycles after it was sent is not checked.
    bit              check_snoop_order;
    longint          snoop_span;
    longint unsigned snoop_sent [NumSockets][2];
    longint unsigned snoop_seen [NumSockets][2];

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
      foreach (cleanup_allowed[s]) cleanup_allowed[s] = 1'b0;
      cleanup_strict = 1'b0;
      check_order = 1'b0;
      check_snoop_order = 1'b0;
      snoop_span = 16_384;
      foreach (order_sent[s, t]) begin
        order_sent[s][t] = 0;
        order_seen[s][t] = 0;
        snoop_sent[s][t] = 0;
        snoop_seen[s][t] = 0;
      end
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

    // The single-writer rule holds across the remote cache and the home's
    // own agents, so a cache in E or M leaves the home no copy to write.
    function void set_held(int unsigned socket, line_addr_t addr, moesi_e state);
      held[socket][addr] = state;
    endfunction

    function void cache_write(int unsigned socket, line_addr_t addr, line_data_t data);
      writes++;
      if (!(held[socket][addr] inside {ST_E, ST_M})) begin
        error($sformatf("cache %0d writes line %h in state %s", socket, addr,
                        held[socket][addr].name()));
      end
      if (home_of(addr) == socket) error($sformatf("cache %0d writes own line %h", socket, addr));
      value[addr] = data;
      unknown[addr] = 1'b0;
    endfunction

    function void home_write(line_addr_t addr, line_data_t data);
      int unsigned peer;
      writes++;
      peer = 1 - home_of(addr);
      if (held[peer][addr] != ST_I) begin
        error($sformatf("home %0d writes line %h while cache %0d holds %s", home_of(addr),
                        addr, peer, held[peer][addr].name()));
      end
      value[addr] = data;
      unknown[addr] = 1'b0;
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

    function void send(int unsigned src, fab_dat_t item, moesi_e state_at_dst, bit key_known,
                       fab_tag_t key);
      crossing_t entry;
      entry.src       = src;
      entry.op        = item.hdr.op;
      entry.state     = state_at_dst;
      entry.key_known = key_known;
      entry.key       = key;
      entry.has_data  = op_has_data(item.hdr.op);
      entry.data      = item.data;
      entry.sent      = cycle;
      entry.optional  = 1'b0;
      entry.order     = 0;
      if (item.hdr.op inside {FOP_RD_SHARED, FOP_RD_UNIQUE, FOP_UPGRADE}) begin
        order_sent[1-src][stream_of(item.hdr.addr)]++;
        entry.order = order_sent[1-src][stream_of(item.hdr.addr)];
      end
      if (item.hdr.op inside {FOP_SNP_SHARED, FOP_SNP_INV}) begin
        snoop_sent[1-src][stream_of(item.hdr.addr)]++;
        entry.order = snoop_sent[1-src][stream_of(item.hdr.addr)];
      end
      if (item.hdr.op inside {FOP_SNP_RSP, FOP_SNP_DATA} && retry_pending.exists(item.hdr.addr)) begin
        entry.optional = 1'b1;
        retry_pending.delete(item.hdr.addr);
      end
      flight[{1'(1 - src), item.hdr.addr}].push_back(entry);
      if (!entry.optional) in_flight++;
      sent_count++;
    endfunction

    // A message arrives at die dst. It must match one in flight exactly once.
    function bit receive(int unsigned dst, fab_dat_t item);
      logic [LineAddrW:0] key;
      key = {1'(dst), item.hdr.addr};
      // entries still owed first, then answers that may have been dropped
      for (int pass = 0; pass < 2 && flight.exists(key); pass++) begin
        for (int n = 0; n < flight[key].size(); n++) begin
          crossing_t entry;
          entry = flight[key][n];
          if (entry.optional != (pass == 1)) continue;
          if (entry.op != item.hdr.op) continue;
          if (entry.key_known && entry.key != item.hdr.tag) continue;
          if (entry.state != item.hdr.state) continue;
          if (entry.has_data && entry.data != item.data) continue;
          flight[key].delete(n);
          if (flight[key].size() == 0) flight.delete(key);
          if (!entry.optional) in_flight--;
          if (check_snoop_order && entry.order != 0 && entry.op inside {FOP_SNP_SHARED, FOP_SNP_INV}) begin
            if (cycle - entry.sent <= snoop_span) begin
              if (entry.order < snoop_seen[dst][stream_of(item.hdr.addr)]) begin
                error($sformatf("die %0d got %s line %h sent at %0d after a later snoop of stream %0d",
                                dst, item.hdr.op.name(), item.hdr.addr, entry.sent,
                                stream_of(item.hdr.addr)));
              end else begin
                snoop_seen[dst][stream_of(item.hdr.addr)] = entry.order;
              end
            end
          end else if (check_order && entry.order != 0 &&
                       !(entry.op inside {FOP_SNP_SHARED, FOP_SNP_INV})) begin
            if (entry.order < order_seen[dst][stream_of(item.hdr.addr)]) begin
              error($sformatf("die %0d got %s line %h sent at %0d after a later request of stream %0d",
                              dst, item.hdr.op.name(), item.hdr.addr, entry.sent,
                              stream_of(item.hdr.addr)));
            end else begin
              order_seen[dst][stream_of(item.hdr.addr)] = entry.order;
            end
          end
          matched_count++;
          progress();
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void expect_receive(int unsigned dst, fab_dat_t item);
      if (receive(dst, item)) return;
      // A snoop that timed out is sent again. Either answer may then be the
      // one the home gets, so neither is owed any longer.
      if (item.hdr.op inside {FOP_SNP_SHARED, FOP_SNP_INV} && snoop_open.exists(item.hdr.addr)) begin
        logic [LineAddrW:0] back;
        retries_seen++;
        retry_pending[item.hdr.addr] = 1'b1;
        back = {1'(1 - dst), item.hdr.addr};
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

      // After a peer reset the surviving bridge answers for the lost side and
      // still delivers what the peer sent before it went down.
      if (cleanup_allowed[dst] && (!cleanup_strict || item.hdr.op inside {FOP_ERR, FOP_COMP_ACK})) begin
        cleanup_accepted++;
        progress();
        return;
      end
      error($sformatf("die %0d got %s line %h tag %h ack %h state %s that no die sent",
                      dst, item.hdr.op.name(), item.hdr.addr, item.hdr.tag, item.hdr.ack_id,
                      item.hdr.state.name()));
    endfunction

    // A message the bridge holds and will not deliver, such as the data of a
    // writeback the home completes without it.
    function void cancel(int unsigned dst, line_addr_t addr, fab_op_e op);
      logic [LineAddrW:0] key;
      key = {1'(dst), addr};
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
      if (!cleanup_allowed[dst]) begin
        error($sformatf("die %0d: no %s of line %h in flight to cancel", dst, op.name(), addr));
      end
    endfunction

    // The home has its one answer, so the other copy of a retried snoop's
    // answer can no longer arrive.
    function void snoop_closed(int unsigned home, line_addr_t addr);
      logic [LineAddrW:0] key;
      key = {1'(home), addr};
      snoop_open.delete(addr);
      retry_pending.delete(addr);
      if (!flight.exists(key)) return;
      // Only snoop answers go: a peer's reset also leaves its requests
      // optional, and they may still arrive.
      for (int n = flight[key].size() - 1; n >= 0; n--) begin
        if (flight[key][n].optional && flight[key][n].op inside {FOP_SNP_RSP, FOP_SNP_DATA})
          flight[key].delete(n);
      end
      if (flight[key].size() == 0) flight.delete(key);
    endfunction

    // drop what was in flight to or from a socket that was reset
    function void drop_socket(int unsigned socket);
      logic [LineAddrW:0] keys[$];
      foreach (flight[key]) keys.push_back(key);
      foreach (keys[k]) begin
        for (int n = flight[keys[k]].size() - 1; n >= 0; n--) begin
          if (keys[k][LineAddrW] == socket || flight[keys[k]][n].src == socket) begin
            if (!flight[keys[k]][n].optional) in_flight--;
            flight[keys[k]].delete(n);
          end
        end
        if (flight[keys[k]].size() == 0) flight.delete(keys[k]);
      end
    endfunction

    // A socket is reset: nothing reaches it any more, and what it sent may
    // still be delivered by the peer's bridge or dropped by its cleanup.
    function void reset_socket(int unsigned socket);
      logic [LineAddrW:0] keys[$];
      foreach (flight[key]) keys.push_back(key);
      foreach (keys[k]) begin
        for (int n = flight[keys[k]].size() - 1; n >= 0; n--) begin
          if (keys[k][LineAddrW] == socket) begin
            if (!flight[keys[k]][n].optional) in_flight--;
            flight[keys[k]].delete(n);
          end else if (flight[keys[k]][n].src == socket && !flight[keys[k]][n].optional) begin
            flight[keys[k]][n].optional = 1'b1;
            in_flight--;
          end
        end
        if (flight[keys[k]].size() == 0) flight.delete(keys[k]);
      end
    endfunction

    // drop what one socket sent to a reset peer before the link came back
    function void drop_sent_by(int unsigned src, longint cutoff);
      logic [LineAddrW:0] keys[$];
      foreach (flight[key]) keys.push_back(key);
      foreach (keys[k]) begin
        for (int n = flight[keys[k]].size() - 1; n >= 0; n--) begin
          if (flight[keys[k]][n].src == src && flight[keys[k]][n].sent < cutoff) begin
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
            $display("  in flight to die %0d: %s line %h sent at %0d%s", key[LineAddrW],
                     flight[key][n].op.name(), key[LineAddrW-1:0], flight[key][n].sent,
                     flight[key][n].optional ? ", may be dropped" : "");
          end
          shown++;
        end
      end
    endfunction

  endclass

  // the one model both fabrics report to
  top_ref_model ref_model;

  // ===========================================================================
  // Port queues and credits of one die
  // ===========================================================================

  class top_port;

    int unsigned socket;
    longint      now;

    // d2b: credits the bridge has handed out, messages waiting to go
    int unsigned tx_credits [NumChannels];
    timed_msg_t  tx_queue   [NumChannels][$];

    // b2d: credits given to the bridge, owed back, and the initial grant
    int unsigned rx_given   [NumChannels];
    int unsigned rx_owed    [NumChannels];
    int unsigned rx_initial [NumChannels];
    int unsigned hold_pct   [NumChannels];
    bit          started;
    int unsigned start_delay = 4;
    int unsigned since_reset;

    // b2d credits owed 0 to credit_lag_max cycles after their message
    int unsigned credit_lag_max = 0;
    longint      lagged [NumChannels][$];

    // error injection: messages on any channel, credits above the limit
    forced_msg_t forced     [NumChannels][$];
    int unsigned surplus    [NumChannels];

    // driven on the die ports while the socket is in reset
    bit          reset_noise;
    fab_dat_t    noise [NumChannels];

    longint unsigned sent_per_channel [NumChannels];
    longint unsigned taken_per_channel [NumChannels];

    function new(int unsigned socket);
      this.socket = socket;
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
        forced[c].delete();
        surplus[c] = 0;
        rx_given[c] = 0;
        rx_owed[c] = 0;
        lagged[c].delete();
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

    function void force_msg(int unsigned channel, fab_dat_t item, bit credited);
      forced_msg_t entry;
      entry.msg = item;
      entry.credited = credited;
      forced[channel].push_back(entry);
    endfunction

    function int unsigned queued();
      int unsigned total = 0;
      foreach (tx_queue[c]) total += tx_queue[c].size();
      return total;
    endfunction

    // credits returned by the bridge in the cycle just ended
    function void take_credits(int unsigned channel, int unsigned count);
      tx_credits[channel] += count;
    endfunction

    // one b2d message arrived; the bridge needs a credit for it
    function void bridge_sent(int unsigned channel);
      taken_per_channel[channel]++;
      if (rx_given[channel] == 0) begin
        ref_model.error($sformatf("bridge %0d sent on b2d channel %0d without a credit", socket,
                                  channel));
      end else begin
        rx_given[channel]--;
      end
    endfunction

    // the die has freed the buffer of one b2d message
    function void release_credit(int unsigned channel);
      int unsigned lag;
      if (credit_lag_max == 0) begin
        rx_owed[channel]++;
        return;
      end
      lag = $urandom_range(credit_lag_max);
      if (lag == 0) rx_owed[channel]++;
      else lagged[channel].push_back(now + lag);
    endfunction

    // credits to return this cycle
    function int unsigned credit_out(int unsigned channel);
      int unsigned count;
      if (surplus[channel] != 0) begin
        count = surplus[channel];
        surplus[channel] = 0;
        return count;
      end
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
      foreach (lagged[c]) begin
        for (int k = lagged[c].size() - 1; k >= 0; k--) begin
          if (lagged[c][k] <= now) begin
            lagged[c].delete(k);
            rx_owed[c]++;
          end
        end
      end
      if (!started && since_reset >= start_delay) begin
        started = 1'b1;
        foreach (rx_owed[c]) rx_owed[c] += rx_initial[c];
      end
    endfunction

    function void report();
      $display("  die %0d: d2b credits %0d %0d %0d %0d, queued %0d %0d %0d %0d; b2d credits given %0d %0d %0d %0d, owed %0d %0d %0d %0d",
               socket, tx_credits[ChReq], tx_credits[ChSnp], tx_credits[ChRsp], tx_credits[ChDat],
               tx_queue[ChReq].size(), tx_queue[ChSnp].size(), tx_queue[ChRsp].size(),
               tx_queue[ChDat].size(), rx_given[ChReq], rx_given[ChSnp], rx_given[ChRsp],
               rx_given[ChDat], rx_owed[ChReq], rx_owed[ChSnp], rx_owed[ChRsp], rx_owed[ChDat]);
    endfunction

    // messages for one channel this cycle, lanes filled from lane 0
    function int unsigned pop_ready(int unsigned channel, int unsigned lanes, ref fab_dat_t out[4]);
      int unsigned count = 0;
      while (count < lanes && forced[channel].size() > 0 &&
             (!forced[channel][0].credited || tx_credits[channel] > 0)) begin
        if (forced[channel][0].credited) tx_credits[channel]--;
        out[count] = forced[channel].pop_front().msg;
        count++;
      end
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
  // Cache agent: caches of one socket for lines homed on the peer
  // ===========================================================================

  class top_cache;

    int unsigned socket;
    top_port     port;

    line_addr_t  lines    [];
    int unsigned index_of [line_addr_t];
    moesi_e      state    [];
    line_data_t  data     [];
    bit          busy     [];
    fab_op_e     pending  [];
    fab_tag_t    tag_of   [];
    wb_phase_e   wb_phase [];
    bit          wb_snooped [];
    moesi_e      wb_state [];

    int          tag_line [CacheTags];
    fab_op_e     tag_op   [CacheTags];
    longint      tag_time [CacheTags];
    longint unsigned wait_sum [4];
    fab_tag_t    free_tags[$];

    // traffic knobs, weights out of 100
    bit          enabled;
    int unsigned issue_pct   = 50;
    int unsigned max_open    = CacheTags;
    int unsigned ops_per_cycle = 0;
    int unsigned queue_cap   = 8;
    int unsigned read_unique_pct = 40;
    int unsigned upgrade_pct = 20;
    int unsigned wb_pct      = 60;
    int unsigned drop_pct    = 20;
    int unsigned keep_owned_pct = 30;
    int unsigned keep_shared_pct = 50;
    int          only_stream = -1;
    int unsigned open_count;

    // per stream: open requests allowed, no new writebacks
    int unsigned stream_cap    [2] = '{CacheTags, CacheTags};
    bit          stream_no_wb  [2] = '{1'b0, 1'b0};
    int unsigned open_stream   [2];
    int unsigned issued_stream [2];

    // counts
    longint unsigned issued [4];
    longint unsigned done   [4];
    longint unsigned errs;
    longint unsigned snoops;
    longint unsigned snoop_data;
    longint unsigned wb_crossings;
    longint unsigned wb_early_snoops;

    // one-shot hold of the next snoop answer for a line, in cycles
    int unsigned answer_delay [line_addr_t];
    timed_msg_t  delayed [$];

    // COMP_ACKs held for a random time in cycles, or kept until release_acks
    int unsigned ack_hold_min = 0;
    int unsigned ack_hold_max = 0;
    bit          ack_keep     = 1'b0;
    fab_dat_t    kept_acks [$];

    function new(int unsigned socket, top_port port, int unsigned line_count);
      this.socket = socket;
      this.port = port;
      lines = new[line_count];
      state = new[line_count];
      data = new[line_count];
      busy = new[line_count];
      pending = new[line_count];
      tag_of = new[line_count];
      wb_phase = new[line_count];
      wb_snooped = new[line_count];
      wb_state = new[line_count];
      foreach (lines[n]) begin
        lines[n] = line_address(1 - socket, n);
        index_of[lines[n]] = n;
      end
      foreach (issued[k]) issued[k] = 0;
      foreach (done[k]) done[k] = 0;
      foreach (wait_sum[k]) wait_sum[k] = 0;
      errs = 0;
      snoops = 0;
      snoop_data = 0;
      wb_crossings = 0;
      wb_early_snoops = 0;
      enabled = 1'b0;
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
      delayed.delete();
      answer_delay.delete();
      kept_acks.delete();
      for (int t = 0; t < CacheTags; t++) begin
        free_tags.push_back(t);
        tag_line[t] = -1;
      end
      open_count = 0;
      open_stream = '{0, 0};
    endfunction

    function void set_state(int unsigned n, moesi_e next);
      state[n] = next;
      ref_model.set_held(socket, lines[n], next);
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
      tag_time[t] = port.now;
      busy[n] = 1'b1;
      pending[n] = op;
      tag_of[n] = t;
      open_count++;
      open_stream[stream_of(lines[n])]++;
      issued_stream[stream_of(lines[n])]++;
      sent_state = (op == FOP_WB) ? state[n] : ST_I;
      item = make_msg(op, lines[n], t, '0, sent_state, '0);
      port.push(item);
      ref_model.send(socket, item, sent_state, 1'b0, '0);
      issued[int'(op)]++;
      if (op == FOP_WB) begin
        wb_phase[n] = WB_WAIT_GRANT;
        wb_snooped[n] = 1'b0;
        wb_state[n] = state[n];
      end
    endfunction

    // Pick a line and act on it. Loads and stores need no message, so the
    // return value tells whether a request went out.
    function bit touch(int unsigned n);
      int unsigned open_before;
      if (busy[n]) return 1'b0;
      if (only_stream >= 0 && stream_of(lines[n]) != only_stream[0]) return 1'b0;
      if (open_stream[stream_of(lines[n])] >= stream_cap[stream_of(lines[n])]) return 1'b0;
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
          if (!stream_no_wb[stream_of(lines[n])] && $urandom_range(99) < wb_pct) issue(n, FOP_WB);
        end
        ST_O: begin
          if (!stream_no_wb[stream_of(lines[n])] && $urandom_range(99) < wb_pct) issue(n, FOP_WB);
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
      while (delayed.size() > 0 && delayed[0].ready <= port.now) port.push(delayed.pop_front().msg);
      if (ops_per_cycle != 0) lanes = ops_per_cycle;
      for (int l = 0; l < lanes; l++) begin
        if (!enabled || free_tags.size() == 0 || open_count >= max_open) return;
        if (port.tx_queue[ChReq].size() > queue_cap) return;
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
      open_stream[stream_of(lines[n])]--;
      done[int'(tag_op[t])]++;
      wait_sum[int'(tag_op[t])] += port.now - tag_time[t];
      ref_model.completions++;
    endfunction

    function bit tag_open(fab_dat_t item, string what);
      fab_tag_t t = item.hdr.tag;
      if (t >= CacheTags || tag_line[t] < 0) begin
        ref_model.error($sformatf("cache %0d: %s tag %h names no open request", socket, what, t));
        return 1'b0;
      end
      if (lines[tag_line[t]] != item.hdr.addr) begin
        ref_model.error($sformatf("cache %0d: %s tag %h for line %h, request was for %h", socket,
                                  what, t, item.hdr.addr, lines[tag_line[t]]));
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void on_response(fab_dat_t item);
      fab_tag_t t;
      int unsigned n;
      fab_op_e op;
      t = item.hdr.tag;
      if (!tag_open(item, item.hdr.op.name())) return;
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
          ack(item);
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
            ack(item);
            finish(t);
          end else if (op == FOP_WB) begin
            if (wb_phase[n] == WB_WAIT_GRANT && !wb_snooped[n]) begin
              ref_model.error($sformatf("cache %0d: WB of line %h completed without its data",
                                        socket, lines[n]));
            end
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
          port.push(wb_data);
          ref_model.send(socket, wb_data, wb_state[n], 1'b0, '0);
          if (!wb_snooped[n]) ref_model.check_value($sformatf("cache %0d WB_DATA", socket),
                                                    lines[n], data[n]);
          wb_phase[n] = WB_WAIT_COMP;
          set_state(n, ST_I);
        end
        FOP_ERR: begin
          errs++;
          wb_phase[n] = WB_NONE;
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

    function void ack(fab_dat_t item);
      fab_dat_t answer;
      answer = make_msg(FOP_COMP_ACK, item.hdr.addr, item.hdr.ack_id, '0, ST_I, '0);
      if (ack_keep) kept_acks.push_back(answer);
      else if (ack_hold_max != 0) hold(answer, $urandom_range(ack_hold_max, ack_hold_min));
      else port.push(answer);
      ref_model.send(socket, answer, ST_I, 1'b0, '0);
    endfunction

    function void release_acks();
      while (kept_acks.size() > 0) port.push(kept_acks.pop_front());
    endfunction

    // a message for the port after a wait, in order of readiness
    function void hold(fab_dat_t item, int unsigned wait_cycles);
      timed_msg_t entry;
      int unsigned at;
      entry.msg = item;
      entry.ready = port.now + wait_cycles;
      at = delayed.size();
      while (at > 0 && delayed[at-1].ready > entry.ready) at--;
      delayed.insert(at, entry);
    endfunction

    // -------------------------------------------------------------------------
    // Snoops
    // -------------------------------------------------------------------------

    function void on_snoop(fab_dat_t item);
      int unsigned n;
      moesi_e final_state;
      bit with_data;
      fab_dat_t answer;
      snoops++;
      if (!index_of.exists(item.hdr.addr)) begin
        ref_model.error($sformatf("cache %0d: snoop for line %h it never requests", socket,
                                  item.hdr.addr));
        return;
      end
      n = index_of[item.hdr.addr];
      with_data = 1'b0;
      final_state = ST_I;

      if (wb_phase[n] != WB_NONE) begin
        // An open writeback keeps its line until COMP, so every snoop is
        // answered from it with data and final state I, before or after the
        // WB_DATA has gone.
        if (wb_phase[n] == WB_WAIT_COMP) wb_crossings++;
        else wb_early_snoops++;
        with_data = 1'b1;
        wb_snooped[n] = 1'b1;
        set_state(n, ST_I);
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
      if (wb_phase[n] == WB_NONE) set_state(n, final_state);
      if (answer_delay.exists(item.hdr.addr)) begin
        hold(answer, answer_delay[item.hdr.addr]);
        answer_delay.delete(item.hdr.addr);
      end else begin
        port.push(answer);
      end
      ref_model.send(socket, answer, final_state, 1'b0, '0);
    endfunction

    function longint unsigned mean_wait(int unsigned op);
      return (done[op] == 0) ? 0 : wait_sum[op] / done[op];
    endfunction

  endclass

  // ===========================================================================
  // Home agent: memory and directory of the lines homed on one socket
  // ===========================================================================

  class top_home;

    int unsigned socket;
    top_port     port;

    line_addr_t  lines     [];
    int unsigned index_of  [line_addr_t];
    line_data_t  memory    [];
    dir_e        dir       [];
    home_busy_e  busy      [];
    fab_tag_t    handle_of [];
    fab_tag_t    bridge_tag[];
    bit          local_write [];
    bit          local_waits [];
    fab_dat_t    deferred  [int unsigned][$];

    int          handle_line [HomeHandles];
    fab_tag_t    free_handles[$];
    int          snoop_line  [SnoopTags];
    fab_tag_t    free_snoops [$];
    fab_op_e     snoop_op    [SnoopTags];

    timed_msg_t  arrivals[$];

    // knobs
    int unsigned latency       = 64;
    bit          enabled;
    int unsigned snoop_pct     = 30;
    int unsigned write_pct     = 50;
    int unsigned grant_e_pct   = 30;
    bit          clean_snoops  = 1'b0;
    int unsigned clean_inv_pct = 100;
    bit          snoop_first   = 1'b0;
    bit          peer_down     = 1'b0;
    int          only_stream   = -1;

    // With head_wait set, a peer request waits in its line's queue and is
    // served latency cycles after it reaches the head, so a line serves one
    // request at a time and a busy line adds its whole hold to the wait.
    bit          head_wait     = 1'b0;
    int unsigned head_line  [$];
    longint      head_ready [$];

    fab_dat_t    blocked   [int unsigned][$];
    longint unsigned blocked_reads;
    int unsigned open_snoops;
    int unsigned max_snoops    = 1024;

    // requests for these lines wait until release_held
    bit          hold_line [line_addr_t];
    fab_dat_t    held_requests [$];

    // counts
    longint unsigned requests;
    longint unsigned stale_wbs;
    longint unsigned live_wbs;
    longint unsigned snoops_sent;
    longint unsigned snoop_errs;
    longint unsigned local_ops;

    function new(int unsigned socket, top_port port, int unsigned line_count);
      this.socket = socket;
      this.port = port;
      lines = new[line_count];
      memory = new[line_count];
      dir = new[line_count];
      busy = new[line_count];
      handle_of = new[line_count];
      bridge_tag = new[line_count];
      local_write = new[line_count];
      local_waits = new[line_count];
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
      snoop_errs = 0;
      local_ops = 0;
      blocked_reads = 0;
      enabled = 1'b0;
      reset();
    endfunction

    // Memory survives a reset of the die; open transactions and the directory
    // do not.
    function void reset();
      foreach (lines[n]) begin
        if (busy.size() != 0 && busy[n] == HOME_WAIT_SNOOP) ref_model.snoop_open.delete(lines[n]);
        dir[n] = DIR_I;
        busy[n] = HOME_IDLE;
        local_waits[n] = 1'b0;
      end
      deferred.delete();
      blocked.delete();
      held_requests.delete();
      arrivals.delete();
      head_line.delete();
      head_ready.delete();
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
      foreach (blocked[p]) count += blocked[p].size();
      if (head_wait) foreach (deferred[n]) if (busy[n] == HOME_IDLE) count += deferred[n].size();
      return count + arrivals.size() + held_requests.size();
    endfunction

    function fab_tag_t new_handle(int unsigned n);
      fab_tag_t h;
      h = free_handles.pop_front();
      handle_line[h] = n;
      handle_of[n] = h;
      return h;
    endfunction

    function void free_handle(fab_tag_t h);
      handle_line[h] = -1;
      free_handles.push_back(h);
    endfunction

    function void reply(fab_dat_t item, moesi_e state_at_dst, fab_tag_t cache_tag, bit key_known);
      port.push(item);
      ref_model.send(socket, item, state_at_dst, key_known, cache_tag);
    endfunction

    // -------------------------------------------------------------------------
    // Requests from the peer
    // -------------------------------------------------------------------------

    function void on_request(fab_dat_t item);
      timed_msg_t entry;
      requests++;
      if (!index_of.exists(item.hdr.addr)) begin
        ref_model.error($sformatf("home %0d: request for line %h homed elsewhere", socket,
                                  item.hdr.addr));
        return;
      end
      if (head_wait) begin
        queue_line(index_of[item.hdr.addr], item);
        return;
      end
      entry.msg = item;
      entry.ready = port.now + latency;
      arrivals.push_back(entry);
    endfunction

    // line queues of the head_wait mode
    function void head_start(int unsigned n);
      head_line.push_back(n);
      head_ready.push_back(port.now + latency);
    endfunction

    function void queue_line(int unsigned n, fab_dat_t item);
      deferred[n].push_back(item);
      if (deferred[n].size() != 1) return;
      if (busy[n] == HOME_IDLE || (busy[n] == HOME_WAIT_WB && item.hdr.op == FOP_WB))
        head_start(n);
    endfunction

    // A head whose line is busy again waits for the line's idle, which
    // starts its wait anew.
    function void serve_heads();
      while (head_ready.size() > 0 && head_ready[0] <= port.now) begin
        int unsigned n;
        void'(head_ready.pop_front());
        n = head_line.pop_front();
        if (!deferred.exists(n) || deferred[n].size() == 0) continue;
        if (busy[n] == HOME_IDLE ||
            (busy[n] == HOME_WAIT_WB && deferred[n][0].hdr.op == FOP_WB)) begin
          start(n, deferred[n].pop_front());
          if (deferred[n].size() == 0) deferred.delete(n);
        end
      end
    endfunction

    // A read may first need dirty data from the peer on another line, as
    // when a local cache holds it. The read waits for that snoop.
    function bit hold_for_snoop(fab_dat_t item);
      int unsigned p;
      if (!snoop_first || item.hdr.op == FOP_WB) return 1'b0;
      if (free_snoops.size() == 0) return 1'b0;
      for (int attempt = 0; attempt < 16; attempt++) begin
        p = $urandom_range(lines.size() - 1);
        if (lines[p] == item.hdr.addr) continue;
        if (only_stream >= 0 && stream_of(lines[p]) != only_stream[0]) continue;
        if (busy[p] != HOME_IDLE || (deferred.exists(p) && deferred[p].size() > 0)) continue;
        if (!(dir[p] inside {DIR_E, DIR_O})) continue;
        local_write[p] = 1'b0;
        blocked[p].push_back(item);
        blocked_reads++;
        send_snoop(p, 1'b0);
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function void release_blocked(int unsigned p);
      if (!blocked.exists(p)) return;
      while (blocked[p].size() > 0) serve_now(blocked[p].pop_front());
      blocked.delete(p);
    endfunction

    function void release_held();
      hold_line.delete();
      while (held_requests.size() > 0) serve(held_requests.pop_front());
    endfunction

    function void serve(fab_dat_t item);
      if (hold_line.exists(item.hdr.addr)) begin
        held_requests.push_back(item);
        return;
      end
      if (hold_for_snoop(item)) return;
      serve_now(item);
    endfunction

    function void serve_now(fab_dat_t item);
      int unsigned n;
      n = index_of[item.hdr.addr];
      if (busy[n] == HOME_IDLE && !(deferred.exists(n) && deferred[n].size() > 0)) begin
        start(n, item);
      end else if (busy[n] == HOME_WAIT_WB && item.hdr.op == FOP_WB) begin
        start(n, item);
      end else begin
        deferred[n].push_back(item);
      end
    endfunction

    function void start(int unsigned n, fab_dat_t item);
      fab_tag_t h;
      fab_dat_t answer;
      moesi_e granted;
      bit with_data;
      bridge_tag[n] = item.hdr.tag;
      case (item.hdr.op)
        FOP_RD_SHARED, FOP_RD_UNIQUE, FOP_UPGRADE: begin
          with_data = 1'b1;
          if (item.hdr.op == FOP_RD_SHARED) begin
            granted = ($urandom_range(99) < grant_e_pct) ? ST_E : ST_S;
          end else if (item.hdr.op == FOP_RD_UNIQUE) begin
            granted = ST_E;
          end else begin
            // an upgrade keeps the requester's copy if it still has one
            with_data = !(dir[n] inside {DIR_S, DIR_O});
            granted = (dir[n] == DIR_O) ? ST_M : ST_E;
          end
          h = new_handle(n);
          if (with_data) begin
            answer = make_msg(FOP_COMP_DATA, lines[n], item.hdr.tag, h, granted, memory[n]);
          end else begin
            answer = make_msg(FOP_COMP, lines[n], item.hdr.tag, h, granted, '0);
          end
          dir[n] = (granted == ST_S) ? DIR_S : DIR_E;
          busy[n] = HOME_WAIT_ACK;
          reply(answer, granted, '0, 1'b0);
        end
        FOP_WB: begin
          if (dir[n] inside {DIR_E, DIR_O, DIR_WB_PENDING}) begin
            live_wbs++;
            h = new_handle(n);
            local_waits[n] = (busy[n] == HOME_WAIT_WB);
            // the bridge holds the data already, so this grant stays on the die
            answer = make_msg(FOP_WB_GRANT, lines[n], item.hdr.tag, h, ST_I, '0);
            busy[n] = HOME_WAIT_WB_DATA;
            port.push(answer);
          end else begin
            stale_wbs++;
            answer = make_msg(FOP_COMP, lines[n], item.hdr.tag, '0, ST_I, '0);
            reply(answer, ST_I, '0, 1'b0);
            ref_model.cancel(socket, lines[n], FOP_WB_DATA);
            idle(n);
          end
        end
        default: ref_model.error($sformatf("home %0d: %s on the request channel", socket,
                                           item.hdr.op.name()));
      endcase
    endfunction

    function void idle(int unsigned n);
      busy[n] = HOME_IDLE;
      if (head_wait) begin
        if (deferred.exists(n) && deferred[n].size() > 0) head_start(n);
        return;
      end
      while (busy[n] == HOME_IDLE && deferred.exists(n) && deferred[n].size() > 0) begin
        start(n, deferred[n].pop_front());
      end
      if (deferred.exists(n) && deferred[n].size() == 0) deferred.delete(n);
    endfunction

    function int lookup(fab_tag_t h, fab_dat_t item, home_busy_e expected);
      int n;
      if (h >= HomeHandles || handle_line[h] < 0) begin
        ref_model.error($sformatf("home %0d: %s tag %h names no open handle", socket,
                                  item.hdr.op.name(), h));
        return -1;
      end
      n = handle_line[h];
      if (lines[n] != item.hdr.addr || busy[n] != expected) begin
        ref_model.error($sformatf("home %0d: %s tag %h for line %h, handle is for %h", socket,
                                  item.hdr.op.name(), h, item.hdr.addr, lines[n]));
        return -1;
      end
      return n;
    endfunction

    function void on_comp_ack(fab_dat_t item);
      int n;
      n = lookup(item.hdr.tag, item, HOME_WAIT_ACK);
      if (n < 0) return;
      free_handle(item.hdr.tag);
      idle(n);
    endfunction

    function void on_wb_data(fab_dat_t item);
      int n;
      fab_dat_t answer;
      n = lookup(item.hdr.tag, item, HOME_WAIT_WB_DATA);
      if (n < 0) return;
      free_handle(item.hdr.tag);
      ref_model.check_value($sformatf("home %0d WB_DATA", socket), lines[n], item.data);
      memory[n] = item.data;
      dir[n] = DIR_I;
      answer = make_msg(FOP_COMP, lines[n], bridge_tag[n], '0, ST_I, '0);
      reply(answer, ST_I, '0, 1'b0);
      if (local_waits[n]) begin
        local_waits[n] = 1'b0;
        finish_local(n);
      end
      idle(n);
    endfunction

    // -------------------------------------------------------------------------
    // Local agents and their snoops
    // -------------------------------------------------------------------------

    function void local_op(int unsigned n);
      bit write;
      local_ops++;
      write = $urandom_range(99) < write_pct;
      local_write[n] = write;
      if (dir[n] == DIR_I || (!write && dir[n] == DIR_S)) begin
        finish_local(n);
        return;
      end
      send_snoop(n, write);
    endfunction

    function void send_snoop(int unsigned n, bit write);
      fab_tag_t hs;
      fab_dat_t item;
      hs = free_snoops.pop_front();
      snoop_line[hs - SnoopTagBase] = n;
      snoop_op[hs - SnoopTagBase] = write ? FOP_SNP_INV : FOP_SNP_SHARED;
      open_snoops++;
      snoops_sent++;
      ref_model.snoop_open[lines[n]] = 1'b1;
      busy[n] = HOME_WAIT_SNOOP;
      item = make_msg(write ? FOP_SNP_INV : FOP_SNP_SHARED, lines[n], hs, '0, ST_I, '0);
      port.push(item);
      ref_model.send(socket, item, ST_I, 1'b0, '0);
    endfunction

    function void finish_local(int unsigned n);
      if (local_write[n]) begin
        memory[n] = random_line();
        ref_model.home_write(lines[n], memory[n]);
      end else begin
        ref_model.check_value($sformatf("home %0d local read", socket), lines[n], memory[n]);
      end
      release_blocked(n);
    endfunction

    function void on_snoop_answer(fab_dat_t item);
      fab_tag_t hs;
      int n;
      dir_e earlier;
      hs = item.hdr.tag;
      if (hs < SnoopTagBase || snoop_line[hs - SnoopTagBase] < 0) begin
        ref_model.error($sformatf("home %0d: %s tag %h names no open snoop", socket,
                                  item.hdr.op.name(), hs));
        return;
      end
      n = snoop_line[hs - SnoopTagBase];
      if (lines[n] != item.hdr.addr || busy[n] != HOME_WAIT_SNOOP) begin
        ref_model.error($sformatf("home %0d: snoop answer tag %h for line %h, snoop was for %h",
                                  socket, hs, item.hdr.addr, lines[n]));
        return;
      end
      snoop_line[hs - SnoopTagBase] = -1;
      free_snoops.push_back(hs);
      open_snoops--;
      ref_model.snoop_closed(socket, lines[n]);
      earlier = dir[n];

      if (item.hdr.op == FOP_ERR) begin
        // the peer was lost and holds no copy, dirty data with it
        snoop_errs++;
        dir[n] = DIR_I;
        if (earlier inside {DIR_E, DIR_O}) ref_model.forget(lines[n]);
        finish_local(n);
        idle(n);
        return;
      end

      if (item.hdr.op == FOP_SNP_DATA) begin
        memory[n] = item.data;
        ref_model.check_value($sformatf("home %0d snoop data", socket), lines[n], item.data);
      end
      case (item.hdr.state)
        ST_O: dir[n] = DIR_O;
        ST_S: dir[n] = DIR_S;
        ST_I: dir[n] = DIR_I;
        default: ref_model.error($sformatf("home %0d: snoop final state %0d", socket,
                                           item.hdr.state));
      endcase
      if (snoop_op[hs - SnoopTagBase] == FOP_SNP_INV && item.hdr.state != ST_I) begin
        ref_model.error($sformatf("home %0d: SNP_INV of %h left state %0d", socket, lines[n],
                                  item.hdr.state));
      end

      // Without data from an exclusive holder the dirty line is in a
      // writeback that has not reached the home yet.
      if (item.hdr.op == FOP_SNP_RSP && earlier inside {DIR_E, DIR_O} && peer_down) begin
        ref_model.forget(lines[n]);
        dir[n] = DIR_I;
      end else if (item.hdr.op == FOP_SNP_RSP && earlier inside {DIR_E, DIR_O}) begin
        dir[n] = DIR_WB_PENDING;
        busy[n] = HOME_WAIT_WB;
        if (head_wait) begin
          if (deferred.exists(n) && deferred[n].size() > 0 && deferred[n][0].hdr.op == FOP_WB)
            head_start(n);
          return;
        end
        if (deferred.exists(n)) begin
          for (int k = 0; k < deferred[n].size(); k++) begin
            if (deferred[n][k].hdr.op == FOP_WB) begin
              fab_dat_t wb;
              wb = deferred[n][k];
              deferred[n].delete(k);
              start(n, wb);
              break;
            end
          end
        end
        return;
      end
      finish_local(n);
      idle(n);
    endfunction

    function void step(int unsigned lanes);
      int unsigned served = 0;
      while (arrivals.size() > 0 && arrivals[0].ready <= port.now) begin
        serve(arrivals.pop_front().msg);
        served++;
      end
      if (head_wait) serve_heads();
      if (!enabled) return;
      for (int l = 0; l < lanes; l++) begin
        int unsigned n;
        if (open_snoops >= max_snoops || free_snoops.size() == 0) return;
        if (port.tx_queue[ChSnp].size() > 8) return;
        if ($urandom_range(99) >= snoop_pct) continue;
        // look for a line the peer holds, a few tries
        for (int attempt = 0; attempt < 8; attempt++) begin
          n = $urandom_range(lines.size() - 1);
          if (only_stream >= 0 && stream_of(lines[n]) != only_stream[0]) continue;
          if (busy[n] != HOME_IDLE || (deferred.exists(n) && deferred[n].size() > 0)) continue;
          if (clean_snoops && dir[n] != DIR_S) continue;
          if (!clean_snoops && dir[n] == DIR_I) continue;

          // shared copies are snooped even for a read, to load the snoop path
          // with answers that carry no data
          if (clean_snoops) begin
            local_ops++;
            local_write[n] = $urandom_range(99) < clean_inv_pct;
            send_snoop(n, local_write[n]);
          end else begin
            local_op(n);
          end
          break;
        end
      end
    endfunction

    // The peer was reset. Snoops and acknowledgements still owed are answered
    // by the bridge, but the directory must forget the peer copies.
    function void peer_reset();
      peer_down = 1'b1;
      foreach (dir[n]) begin
        if (busy[n] == HOME_IDLE && dir[n] != DIR_I) begin
          if (dir[n] inside {DIR_E, DIR_O}) ref_model.forget(lines[n]);
          dir[n] = DIR_I;
        end
        if (busy[n] == HOME_WAIT_WB) begin
          ref_model.forget(lines[n]);
          dir[n] = DIR_I;
          finish_local(n);
          idle(n);
        end
      end
    endfunction

  endclass

  // the models of each socket, registered by the fabric modules
  top_port  ports  [NumSockets];
  top_cache caches [NumSockets];
  top_home  homes  [NumSockets];

  // ===========================================================================
  // Flit decode at the PHY, straight lane map
  // ===========================================================================

  function automatic payload_t flit_payload(phy_word_t word);
    code_word_t code;
    for (int c = 0; c < NumCols; c++) code[c] = word[c];
    return code_to_payload(code);
  endfunction

  function automatic bit flit_has_data(payload_t payload);
    if (!payload.ctrl.seqd) return 1'b0;
    for (int h = 0; h < NumHdrSlots; h++) begin
      if (payload.slots.hdr[h].mtype != MSG_NONE && payload.slots.hdr[h].has_data) return 1'b1;
    end
    return 1'b0;
  endfunction

endpackage
