// =============================================================================
// tb_top_resend_cases.svh : snoop retry meeting the die's clean answer
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int ResendMargin = 40;
  localparam int ResendBelow  = 4;
  localparam int ResendAbove  = 20;
  localparam int ResendWidth  = 3;

  // ===========================================================================
  // Observation
  // ===========================================================================

  typedef struct {
    longint     at;
    int         plane;
    seq_t       seq;
    epoch_t     epoch;
    moesi_e     state;
    msg_type_e  mtype;
  } wire_rsp_t;

  bit         resend_armed;
  wire_rsp_t  resend_wire [$];
  fab_msg_t   resend_home [$];

  initial resend_armed = 1'b0;

  // Socket 1's first sends of a response for the line, and every answer
  // home 0 gets for it. A copy with the plane and sequence number of an
  // earlier one is a link replay and is not counted.
  always @(posedge clk) begin
    if (resend_armed) begin
      for (int p = 0; p < NumPlanes; p++) begin
        payload_t payload;
        bit       again;
        if (phy_tx[1][p] == '0 || is_training(phy_tx[1][p])) continue;
        payload = flit_payload(phy_tx[1][p]);
        if (!payload.ctrl.seqd) continue;
        for (int slot = 0; slot < NumHdrSlots; slot++) begin
          hdr_t      header;
          wire_rsp_t entry;
          header = payload.slots.hdr[slot];
          if (!(header.mtype inside {MSG_SNP_RSP, MSG_SNP_DATA}) ||
              header.body.txn.addr != meet_addr)
            continue;
          again = 1'b0;
          foreach (resend_wire[k])
            if (resend_wire[k].plane == p && resend_wire[k].seq == payload.ctrl.seq) again = 1'b1;
          if (again) continue;
          entry.at    = cycle;
          entry.plane = p;
          entry.seq   = payload.ctrl.seq;
          entry.epoch = header.body.txn.epoch;
          entry.state = moesi_e'(header.body.txn.state);
          entry.mtype = header.mtype;
          resend_wire.push_back(entry);
        end
      end
      for (int l = 0; l < RspLanes; l++)
        if (b2d_rsp_valid[0][l] && b2d_rsp[0][l].addr == meet_addr &&
            b2d_rsp[0][l].op inside {FOP_SNP_RSP, FOP_ERR})
          resend_home.push_back(b2d_rsp[0][l]);
      for (int l = 0; l < DatLanes; l++)
        if (b2d_dat_valid[0][l] && b2d_dat[0][l].hdr.addr == meet_addr &&
            b2d_dat[0][l].hdr.op == FOP_SNP_DATA)
          resend_home.push_back(b2d_dat[0][l].hdr);
    end
  end

  function automatic void resend_clear();
    meet_snoop_at.delete();
    meet_answer_at.delete();
    resend_wire.delete();
    resend_home.delete();
  endfunction

  // ===========================================================================
  // Retry meeting the die's clean answer
  // ===========================================================================

  // A stream-0 snoop of a clean line from home 0 is retried once, with a
  // time-out a little above the round trip, and the die's answer at socket
  // 1 is held one cycle more in each sample so that it meets the retry at
  // every offset around its arrival. Section 3.7 of the Thurso-CCB interface
  // specification gives three outcomes, in this order as the hold grows: the
  // retry after the answer is a new snoop (die 1 snooped twice), the retry
  // with the answer or in either of the two cycles after it is answered
  // again with SNP_RSP, the same final state and the retry's epoch (die 1
  // snooped once, two responses on the wire), and an earlier retry is
  // suppressed (one response, with the retry's epoch). The bench adds no
  // other table operation near the meeting, so the answer that is sent
  // again must appear in exactly three consecutive samples, and in every
  // sample home 0 must get exactly one answer.
  task automatic test_resend_meets_answer();
    int unsigned timeout;
    int unsigned n;
    int retries;
    int round_trip;
    int to_die;
    int centre;
    int phase;
    int resent;
    int first_resent;
    int last_resent;
    line_addr_t addr;
    string outcome;
    string outcomes;
    set_straight_all();
    profile_light();
    reset_all();
    wait_link(2'b11, LinkBound);
    watch = 1'b1;
    snooped_home = 0;
    snooped_armed = 1'b1;
    n = 0;
    while (stream_of(homes[0].lines[n]) != 1'b0) n++;
    addr = homes[0].lines[n];
    meet_addr = addr;
    meet_armed = 1'b1;
    resend_armed = 1'b1;

    // round trip without a retry, then the short time-out
    resend_clear();
    snoop_sample(n, 1'b0, 0, 16384, retries);
    round_trip = int'(snooped_rsp_at[addr][0] + Delay - snooped_send_at[addr][0]);
    to_die = (meet_snoop_at.size() > 0) ? int'(meet_snoop_at[0] - snooped_send_at[addr][0]) : -1;
    if (to_die < 0) begin
      problem("the snoop never reached die 1");
      close_failover('0);
    end
    timeout = round_trip + ResendMargin;
    reg_write(0, thc_top_off_snp_timeout(), 32'(timeout));

    // one held sample puts the die's answer where the retry reaches socket 1
    centre = int'(timeout) + int'(Delay) - to_die;
    resend_clear();
    snoop_sample(n, 1'b0, centre, timeout, retries);
    for (int k = 1; k < snooped_send_at[addr].size(); k++) begin
      if (snooped_send_ep[addr][k] != snooped_send_ep[addr][0] && meet_answer_at.size() > 0) begin
        centre -= int'(meet_answer_at[0] - (snooped_send_at[addr][k] + Delay));
        break;
      end
    end
    $display("snoop round trip %0d, time-out %0d, die holds %0d to %0d", round_trip, timeout,
             centre - ResendBelow, centre + ResendAbove);
    snoop_sample(n, 1'b0, 0, timeout, retries);

    phase = 0;
    resent = 0;
    first_resent = -1;
    last_resent = -1;
    outcomes = "";
    for (int delay = centre - ResendBelow; delay <= centre + ResendAbove; delay++) begin
      epoch_t first_epoch;
      epoch_t retry_epoch;
      longint retry_at;
      int     sends;
      resend_clear();
      snoop_sample(n, 1'b0, delay, timeout, retries);
      sends = snooped_send_at[addr].size();
      first_epoch = snooped_send_ep[addr][0];
      retry_epoch = snooped_send_ep[addr][sends-1];
      retry_at = snooped_send_at[addr][sends-1];

      outcome = "?";
      if (resend_home.size() != 1 || resend_home[0].op != FOP_SNP_RSP) begin
        problem($sformatf("hold %0d: home 0 got %0d answers for one snoop, expected one SNP_RSP",
                          delay, resend_home.size()));
      end
      if (retries == 0) begin
        outcome = "A";
      end else if (retries != 1 || retry_epoch != epoch_t'(first_epoch + 1)) begin
        problem($sformatf("hold %0d: %0d retries, epochs %0d then %0d, expected one retry with the epoch plus one",
                          delay, retries, first_epoch, retry_epoch));
      end else if (meet_snoop_at.size() == 2 && resend_wire.size() == 2) begin
        outcome = "N";
        if (resend_wire[0].epoch != first_epoch || resend_wire[1].epoch != retry_epoch)
          problem($sformatf("hold %0d: die 1 snooped again, responses with epochs %0d and %0d, expected %0d and %0d",
                            delay, resend_wire[0].epoch, resend_wire[1].epoch, first_epoch,
                            retry_epoch));
      end else if (meet_snoop_at.size() == 1 && resend_wire.size() == 2) begin
        outcome = "R";
        if (resend_wire[0].epoch != first_epoch || resend_wire[1].epoch != retry_epoch)
          problem($sformatf("hold %0d: answer sent again with epochs %0d then %0d, expected %0d then %0d",
                            delay, resend_wire[0].epoch, resend_wire[1].epoch, first_epoch,
                            retry_epoch));
        if (resend_wire[1].mtype != MSG_SNP_RSP || resend_wire[0].mtype != MSG_SNP_RSP ||
            resend_wire[1].state != resend_wire[0].state)
          problem($sformatf("hold %0d: answer sent again as %s state %s after %s state %s",
                            delay, resend_wire[1].mtype.name(), resend_wire[1].state.name(),
                            resend_wire[0].mtype.name(), resend_wire[0].state.name()));
        if (resend_wire[1].at < retry_at + Delay)
          problem($sformatf("hold %0d: second answer left socket 1 before the retry reached it", delay));
      end else if (meet_snoop_at.size() == 1 && resend_wire.size() == 1) begin
        outcome = "S";
        if (resend_wire[0].epoch != retry_epoch)
          problem($sformatf("hold %0d: suppressed retry answered with epoch %0d, expected the retry's %0d",
                            delay, resend_wire[0].epoch, retry_epoch));
      end else begin
        problem($sformatf("hold %0d: die 1 snooped %0d times and socket 1 sent %0d responses, an outcome section 3.7 does not give",
                          delay, meet_snoop_at.size(), resend_wire.size()));
      end
      $display("  hold %0d: outcome %s, die 1 snooped %0d, %0d responses on the wire, home 0 answered %0d",
               delay, outcome, meet_snoop_at.size(), resend_wire.size(), resend_home.size());
      foreach (resend_wire[k])
        $display("    %s epoch %0d state %s at +%0d", resend_wire[k].mtype.name(),
                 resend_wire[k].epoch, resend_wire[k].state.name(),
                 resend_wire[k].at - snooped_send_at[addr][0]);
      outcomes = {outcomes, outcome};

      // new snoop, then answered again, then suppressed, as the hold grows
      case (outcome)
        "N": if (phase > 0) problem($sformatf("hold %0d: new snoop after a later outcome", delay));
        "R": begin
          if (phase > 1) problem($sformatf("hold %0d: answer sent again after a suppressed retry", delay));
          phase = 1;
          resent++;
          if (first_resent < 0) first_resent = delay;
          last_resent = delay;
        end
        "S": phase = 2;
        default: ;
      endcase

      resend_clear();
      snoop_sample(n, 1'b0, 0, timeout, retries);
      if (retries != 0) problem($sformatf("after hold %0d: a later snoop of line %h was retried", delay, addr));
    end
    meet_armed = 1'b0;
    resend_armed = 1'b0;
    $display("outcomes by hold from %0d: %s; answer sent again at holds %0d to %0d", centre - ResendBelow,
             outcomes, first_resent, last_resent);
    if (resent == 0) problem("no sample reached the answer sent again with the retry's epoch");
    else if (resent != ResendWidth || last_resent - first_resent + 1 != resent)
      problem($sformatf("answer sent again in %0d samples (holds %0d to %0d), section 3.7 gives %0d consecutive cycles",
                        resent, first_resent, last_resent, ResendWidth));
    if (phase != 2) problem("the sweep did not reach a suppressed retry");
    snooped_armed = 1'b0;
    close_failover(32'h1 << ERR_SNP_TIMEOUT | 32'h1 << ERR_STALE_EPOCH);
  endtask
