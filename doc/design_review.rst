.. ============================================================================
.. design_review.rst : review findings, fixes and covering tests
.. ============================================================================

========================
Thurso-CCB design review
========================

The plan was reviewed twice before design work by reviewers who worked
concrete cases through it. The first review (DR-1 to DR-8) covered ordinary
operation, limits and mode changes, and budgets. The second review (R2-1 to
R2-5) covered the plan after the first fixes. Each finding was shown with a
failing case, and the plan was then fixed. Fixes name the section of the
Thurso-CCB interface specification that now states the rule.

The last column names the test or run that covers each finding, with its
result on the current design. Findings that came later, from the protocol
models and from the testbenches, are in section 2, the failover and release
findings in section 3, and the review of the split intake in section 4.

1 Findings
==========

The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A burst of writebacks fills the receive data store while in_trk's
       request section is full of reads whose homes wait for dirty snoop
       data that needs the same credits. On the die, writeback data on the
       always-sunk data channel can wait for a tracker entry and block
       snoop data behind it.
     - Deadlock
     - Separate response-data and writeback pools per stream. A writeback
       is a request first and its data moves only after a buffer grant, on
       both dies and on the link (sections 3.2, 3.5 and 4.9).
     - dv/top run dr1_wb_burst (``make test-top``): 2,042 writebacks on one
       stream while 1,036 reads wait for snoop data; all complete. Model
       thc_msg_wb (``make model-thc_msg_wb``) on the writeback that carries
       its line in one link message reaches this case and finds no
       deadlock. A copy with WB_DATA in the response-data queue deadlocks.
       The dv/top run has not been repeated on that flow.
   * - DR-2
     - The acknowledgement of a data-carrying snoop response is held up by
       a replay, and the home side reuses the snoop ID for a line in the
       other stream. A retry of the new snoop is answered with the old
       line's dirty data, or the late acknowledgement frees the new line.
     - Data corruption
     - Generation bit per snoop ID in snoop, response and acknowledgement.
       A snoop whose ID is retained under the other generation waits at its
       queue head. Unmatched acknowledgements are dropped (sections 3.5 and
       3.7).
     - dv/intrk phase of retained lines with the ID reused before its
       acknowledgement (``make test-intrk``) passes. dv/top run
       dr2_snp_id_reuse (``make test-top``) reaches the reuse case but fails
       on transactions left open after the drain, listed as a known issue.
   * - DR-3
     - A lane that flips each one it carries, or flips on transitions under
       repeated data, makes an even number of flips in its column, so only
       row checks fail and the detector never counts it. A 1% fault then
       takes the plane down through repeated failed replays.
     - Target missed
     - Replay-compare localization of rows 4 to 62 against the clean copy.
       Link-down counts only replays that deliver no flit (sections 5.2 and
       5.4).
     - dv/lane flip-ones and transition cases (``make test-lane``) and
       dv/link runs masked, ones1, trans1 and stuck (``make test-link``)
       pass. The masked_rows runs fail and are listed as known issues
       (finding V-3). The two-lane target-3 run (``make target3``) is below
       its 95% figure, listed as a known issue.
   * - DR-4
     - Single-write class queues cannot take four headers of one class from
       one flit. An even mix of reads, writebacks and snoops with clean
       snoop responses needs about 1.35 response headers per plane and
       cycle, which caps data slots near 83% and overflows a two-wide die
       response channel.
     - Target missed
     - Banked class queues that take a whole flit's headers in one cycle.
       Four-wide die response channel (section 3.1).
     - dv/top runs even_mix_both and target1_both (``make test-top``)
       measure the figure. Both are below 90% and listed as known issues.
   * - DR-5
     - After a peer reset or peer loss, local homes wait forever for
       completion acknowledgements, because in_trk frees a read entry when
       its data leaves.
     - Hang
     - Acknowledgement table of 512 home tags. On peer lost, in_trk sends
       the acknowledgements still owed (section 5.9).
     - dv/intrk peer-lost phase (``make test-intrk``) and dv/top run
       reset_mid_traffic (``make test-top``): every open home transaction
       of the other socket closes and later accesses complete.
   * - DR-6
     - The link comes back before peer-lost cleanup ends, so the peer's
       first request meets an old entry with the same requester ID and is
       dropped. The two sides can also disagree on whether the peer was
       lost, and one of them hangs.
     - Hang
     - A plane links only when both sides report the same kept or empty
       state and no cleanup is in progress (sections 5.3 and 5.9). This
       replaces the session number of the first fix (R2-1).
     - dv/train reset of one side with cleanup (``make test-train``),
       dv/link runs reset and first (``make test-link``) and dv/top run
       reset_mid_traffic with an access in the first cycle the credits
       allow. A restore between the two sides' peer-lost time-outs is not
       yet tested.
   * - DR-7
     - The reduced build holds fewer snoop entries than the peer's snoop
       IDs, so a snoop is dropped, retried and dropped again.
     - Hang in the placed build
     - One snoop-entries parameter sizes snp_retry, in_trk's snoop section,
       the retained lines and the snoop credits (section 1.3).
     - Reduced-build runs of ``make test-pack``, ``make test-outtrk``,
       ``make test-intrk`` and the dv/top runs smoke, random and
       dr2_snp_id_reuse on the reduced build.
   * - DR-8
     - After a switch to half width, and after each replay in half width,
       the receiver does not know which cycle starts a flit. A pairing one
       cycle off fails all flits and the plane goes down.
     - Hang of the plane
     - Framing word in the free ninth position of the second half-width
       cycle (section 4.7).
     - dv/lane DR-8 case (``make test-lane``): half-width entry with the
       flit after the switch point corrupted, so a replay follows at once;
       the plane keeps delivering. dv/link heavy runs enter half width and
       deliver exactly once.
   * - R2-1
     - A session number advanced by reset cannot survive the reset it
       should report. The reset side can come back with the number the
       peer last linked with, so the peer keeps stale trackers.
     - Hang
     - The training blocks carry a state-kept bit in place of the session
       number. Reset empties a side, and a kept side that sees the peer
       empty cleans up before linking (section 5.9).
     - dv/train reset of one side with cleanup (``make test-train``) and
       dv/link runs reset (``make test-link``).
   * - R2-2
     - Both planes drop for a short time without peer loss. The first plane
       back does not know which flits of the other plane, direct or
       tunneled, the peer received, so flits are lost or delivered twice.
     - Data corruption
     - The training blocks carry both planes' last in-order sequence
       numbers. The first plane back replays the plane that failed last,
       then the untunneled flits of the other plane (section 5.8).
     - dv/top runs both_down_01, both_down_10 and both_down_report
       (``make test-top-failover``): both planes drop briefly in either
       order, once with the survivor dying before its plane-down report is
       delivered, and the reference model sees every transaction complete
       once, in order. The prelink runs of the same target issue requests
       while both planes are down and bring both planes back in one cycle,
       and the requests complete once. ft6_early_retrain and ft1_held_report
       cover a plane that trains during its handoff and a stale plane-down
       report (outage count, Thurso-CCB protocol models, rules R8 and R10).
       dv/llr tb_handoff (``make test-llr``) runs the same outages at the
       link level.
   * - R2-3
     - A lane that flips ones in every flit fails all of them. No flit is
       delivered, the replay-compare has no clean copy, and the plane goes
       down and retrains onto the same lane.
     - Loss of the plane
     - Training fails lanes that do not lock or do not fit the lane order
       and steers one to the spare, or two to half width (section 5.3).
     - dv/link runs stuck on lanes 0, 7 and 16 (``make test-link``): the
       plane comes up with the lane on the spare and traffic is clean.
   * - R2-4
     - One corrupted idle flit causes a NAK and a replay. The replayed flits
       arrive as duplicates, each duplicate causes another NAK, and the
       chain of replays halves the bandwidth.
     - Target missed
     - A NAK is sent only for a flit that fails its code or CRC check, and
       flits with an unexpected sequence number are dropped without one.
       The ack time-out covers silent loss (section 5.2).
     - dv/link runs nak (``make test-link``): one corrupted idle flit under
       saturated traffic gives one NAK and one replay, and 4.2% of the
       following 4,096 flits are sent again.
   * - R2-5
     - With 64 snoop IDs tied to 64 snoop entries and retained lines, and
       64 writeback lines per stream, credits over a 200-cycle round trip
       limit the even mix to about 25% of data slots.
     - Target missed
     - 256 snoop IDs, separate from the 64 snoop entries and 64 retained
       lines, which are allocated from free lists. 128 writeback lines per
       stream (sections 1.3 and 4.9).
     - dv/top run even_mix_both (``make test-top``) measures the figure.
       It is below 90% and listed as a known issue.

2 Later findings
================

The findings below came from the protocol models and from the testbenches
after design work started, and from the review of the writeback that
carries its line in one link message (rows W-1 to W-4). That review worked
its cases through the changed specification text. Each finding was shown by
a failing case.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - M-1
     - A home-socket cache holds the line in O while a remote S holder's
       UPGRADE is granted without data. The O copy is dropped and the latest
       value survives only in the requester's S copy.
     - Data loss
     - The home writes an O copy at its own socket back to memory before it
       grants the upgrade (section 3.6).
     - Message models (``make model``) pass with the rule and catch its
       removal.
   * - M-2
     - A snoop retry carried the same epoch as the original, so a late
       answer to the original was accepted while the retry was in flight.
       The freed ID then met the retry as a new snoop, and a dirty answer
       to it was dropped without acknowledgement.
     - Data loss, hang
     - A retry takes its entry's epoch plus one and the entry accepts only
       that epoch. After 15 retries the entry waits (sections 3.5 and 3.7).
     - dv/intrk retry-loop phase (``make test-intrk``). The one-bit epoch of
       the retry model cannot show this case.
   * - V-1
     - The first two cycles after link-up carried no coded flit, because
       training switched to the lane unit before its encoder had output.
       Every link-up cost a NAK and a replay.
     - Degraded
     - Training raises up a fixed lead before it switches its transmit mux
       (section 5.3).
     - dv/link run clean (``make test-link``).
   * - V-2
     - After a plane was killed and revived with both sides kept, link
       retry restarted from sequence 0, so undelivered flits were lost and
       the plane stopped delivering.
     - Hang
     - Link retry resumes from the last good sequence numbers carried in
       training (section 5.3).
     - dv/link runs kill and killzero (``make test-link``).
   * - V-3
     - A transition-only fault on a lane of columns 8 to 15, under slot data
       that is the same in every row, changes only rows 0 to 3 and 63 and
       never fails its column check. The row compare cannot find it.
     - Target missed
     - None yet. The limit is stated in section 5.4.
     - dv/link run masked_rows (``make test-link``) fails, listed as a known
       issue.
   * - V-4
     - The response dispatch took the consumer from the header of an empty
       unpack slot, so its ready reached unpack as an unknown value.
     - Assertion, possible stall
     - Ready is held low while the lane is not valid.
     - dv/top runs (``make test-top``).
   * - M-3
     - Plane 0 fails and side A's plane-down report is held up on plane 1
       by a replay. Plane 0 retrains first and link retry delivers side B's
       pending plane-0 flits directly. The late report then takes the
       retrained plane down again, and side B starts a tunnel at a flit it
       has already freed from its replay buffer.
     - Plane bounce, replay of freed entries
     - Proposed: an outage count per plane, advanced by each training of
       the plane and carried in reports. A report whose count is not
       current is dropped, and a handoff whose tunnel has not started ends
       when its plane trains (Thurso-CCB protocol models, section 4, rules
       R8 and R10).
     - Model thc_msg_failover (``make model-thc_msg_failover``) with the
       fix times out at 300 s after 7.77 million states without an error,
       so it fails. Directed case FT-1 for dv/top is written down and not
       yet built.
   * - M-4
     - Both planes fail while plane-0 flits are tunneled on plane 1. Plane 0
       returns first and tunnels plane 1's buffer, which holds copies of
       plane-0 flits, back onto plane 0. Each nested copy is compared with
       plane 0's own count, which the carrying flits have advanced, so after
       256 numbers a copy is delivered a second time.
     - Data corruption
     - Proposed: a tunneled flit is never tunneled again, because link
       retry on its own plane replays the original (rule R9).
     - Found by model thc_msg_failover with two plane failures. The model
       as cut to one failure (``make model-thc_msg_failover``) cannot reach
       it. Directed case FT-2 for dv/top is written down and not yet built.
   * - M-5
     - A tunneled copy of a plane-1 flit stays undelivered on plane 0 while
       plane 1 retrains and delivers the original directly. After 256 more
       plane-1 numbers (credit returns use any plane) the old copy matches
       plane 1's count and is delivered in place of the real flit, which is
       then dropped as a repeat.
     - Data corruption
     - Fixed by the copy wait (rule R9, Thurso-CCB interface
       specification, section 5.6). A plane whose link runs while tunneled
       copies of its flits are unacknowledged on the other plane sends no
       sequenced flit of its own until that plane's ack covers them or its
       link goes down. Copies stay matched by number, because dropping a
       copy whose plane had trained delivered a snoop retry ahead of its
       original (case FT-5). Open: when the other plane goes down during
       the wait and later resumes on its own link, the match is safe only
       while the waiting plane numbers fewer than 256 - k new flits (k
       copies left).
     - Link bench (``make test-llr``): phase late_copy is FT-3 at the link
       level and fails without the wait (stale copies delivered), phases
       carrier_lost, carrier_lost_run and carrier_back take the carrier
       down during the wait. ``make formal-handoff`` lets plane 0 train
       after its tunnel ended, but its 25 cycles do not reach the wrap.
       Directed cases FT-3 and FT-5 for dv/top are not built here. Model thc_msg_failover has the wait and passes
       (``make model-thc_msg_failover``), without reaching a case of FT-3.
   * - M-6
     - Plane 0 fails and stream 0 moves to plane 1. Plane 0 retrains, and
       before stream 0's restore drain ends a snoop for a stream-0 line is
       sent on plane 1. Plane 1 then fails. Its handoff holds only stream
       1, so stream 0 moves to plane 0 at once, and the snoop's retry is
       delivered before the original, which still waits on plane 1.
     - Order lost within a stream
     - Proposed: every stream that a failed plane carries is held until
       that plane's tunnel has been sent. When a handoff ends, a held stream
       goes to the plane holding its unacknowledged flits, or else to its
       own plane (Thurso-CCB protocol models, section 4, rule R11).
     - Found by model thc_msg_failover with two plane failures, which the
       model as cut to one failure cannot reach. Directed case FT-4 for
       dv/top is written down and not yet built.
   * - W-1
     - Two caches on socket A and the home of line X on socket B. C1 holds
       X in M and writes it back, and its WB_DATA waits at bridge B for a
       write-data buffer. C2 on socket A then reads X with RD_UNIQUE. The
       read reaches the home first, the home snoops socket A, C1 answers
       with SNP_DATA and final state I, and C2 gets X and writes it. The
       writeback then reaches the home, whose directory shows socket A as
       owner again, so the stale line is written and socket A is cleared
       while C2 still holds X in M.
     - Data corruption
     - Fixed in the specification as a die rule: a socket sends no request
       for a line while a writeback of that line from the same socket is
       open, from its req WB until the COMP (section 3.7). The bridge does
       not check it, because that would need an address compare against
       every open writeback.
     - Not yet covered. The message models have one cache per line on each
       socket, so they cannot reach this case. A dv/top directed case of a
       read from a second cache behind an open writeback is needed.
   * - W-2
     - Peer lost while a WB_DATA waits in bridge B's writeback queue. Bridge
       A completes the writeback to its cache with ERR, and bridge B
       discards the line with the receive queues. The home keeps the old
       value and takes its next snoop's ERR as the peer holding no copy,
       so a line that reached the home side is lost. The cache's state
       after ERR for a writeback is not specified.
     - Data loss on peer lost
     - A cache that receives COMP or ERR for its writeback ends in I
       (section 3.6), and every WB_DATA that has reached bridge B's receive
       queues completes its writeback with the home in the cleanup
       (section 5.9, F-7).
     - dv/top and dv/mesh runs peer_lost_wb_queue
       (``make test-top-failover``, ``make test-mesh``) pass.
   * - W-3
     - Plane 0 fails and stream 0 is held until its replay has been sent.
       At about 0.45 writeback lines per cycle the 16 writeback places of
       stream 0 fill within about 36 cycles. The next stream-0 writeback
       waits at the head of the die request channel, and every stream-1
       request behind it waits too, so the survivor carries no new
       requests for the rest of the hold.
     - Performance, target 2 at risk
     - Partly fixed: a 32-entry request queue per stream ahead of
       out_trk's banks lets the other stream's requests pass a waiting
       writeback until 32 requests of its stream wait (section 3.8, LR-3).
     - dv/top runs hold_stream1 and hold_stream1_slow
       (``make test-top-failover``) check stream 1 during stream 0's hold
       and pass: in the 550-cycle hold of hold_stream1_slow each socket
       takes 95 to 97 stream-1 requests per 200 cycles.
   * - W-4
     - Even mix at 1.8 lines per cycle per direction, of which half is
       WB_DATA. A write-data buffer is held from allocation until the home
       takes the line, which is at least one home service (64 cycles in
       the testbench) plus the bridge's die-side pipeline, about 72 to 80
       cycles. 64 buffers cover 71 cycles at 0.9 lines per cycle, so they
       cap writebacks at about 0.8 lines per cycle.
     - Target 1 at risk
     - The write-data buffer is freed at the home's grant (or at COMP or
       ERR) instead of at the COMP. The target-1 runs print buffer use
       (26 to 54 of 64 on average) and buffers are not their limit.
     - dv/top runs target1_both and even_mix_both (``make test-top``)
       measure the figure.

3 Failover closure and release findings
=======================================

The findings below came from the link and route testbenches, from the
top-level tests written from the specification, and from synthesis. Each
was shown by a failing case or a failing path.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - F-1
     - Both planes train in the same cycle while a tunnel of the dead
       plane is started on the carrier. Route dropped the tunnel and began
       a new one on the carrier, and the peer counted the new flits
       against the rest of the old header, so 70 plane-1 flits per side
       were never delivered.
     - Data loss
     - Route keeps a started tunnel when its plane and the carrier train
       in one cycle (section 5.6).
     - dv/llr handoff phases 14 to 17 (``make test-llr``), dv/top runs
       both_back_cut0 and both_back_cut1 (``make test-top-failover``),
       pass.
   * - F-2
     - A plane-down report held on its carrier across 256 link-ups of its
       plane matches the 8-bit outage count again and takes a running
       plane down.
     - Spurious plane-down
     - Training of a plane is held at its 255th link-up while a report of
       it may still be on its carrier (section 5.6).
     - tb_report_hold (``make test-route``), passes.
   * - F-3
     - A plane waits for the carrier to acknowledge tunneled copies of its
       flits (rule R9). The carrier goes down, the plane numbers more than
       256 - k new flits, and the carrier then resumes on its own link and
       replays the copies, which the receiver matches by number and
       delivers a second time.
     - Data corruption
     - A replayed copy that the copied plane's own link has had
       acknowledged goes as a void item, which the receiver counts and
       drops. The copy wait is armed again before a replay of held copies,
       so every copy sent in full is within 255 numbers of the copied
       plane's next number, and a new tunnel header waits until the last
       tunnel's copies are acknowledged (section 5.6).
     - dv/llr phases carrier_wrap, carrier_part, carrier_both and
       carrier_again (``make test-llr``), pass. The carrier-loss protocol
       model, cut to snoop traffic, finds the case without the void items
       and passes with them (``make model``).
   * - F-4
     - During a change of lane width only one failing flit in 32 reaches
       link retry, so a plane that dies in the change reaches its
       undecodable limit 32 times late.
     - Slow failover
     - Not changed. Section 5.5 gives the reason (runs under the other map
       can last a replay round trip) and the bound, 32 times UNDEC_LIMIT
       failing flits.
     - dv/link run width_kill (``make test-link``): plane down 2,030
       cycles after the kill, against 320 on a running link.
   * - F-5
     - The snoop time-out fired anywhere up to SnpIds/2 cycles after its
       deadline, depending on the sweep's position, and answers up to
       about 100 cycles late were still accepted. The window was not
       specified.
     - Specification gap
     - Expiry wheel per ID bank, so a retry leaves exactly SNP_TIMEOUT + 1
       cycles after its send under the conditions of section 3.5, which
       also gives the last accepted answer (SNP_TIMEOUT - 25 cycles after
       the send, at the PHY).
     - dv/top runs snoop_race and snoop_race_dirty
       (``make test-top-failover``) check both ends of the window, and
       ``make test-intrk`` times every retry; pass.
   * - F-6
     - An APB access waiting while ``rst_ni`` is low completed at the fifth
       rising edge after the release, later than the first cycle after the
       block leaves reset.
     - Minor
     - thc_csr samples an access in its first cycle out of reset, without
       a further ready register (section 5.10 gives the edge).
     - dv/top run reset_first_access (``make test-top-failover``) and
       ``make test-csr``, pass.
   * - F-7
     - The peer is lost while WB_DATA of accepted writebacks waits in the
       home side's receive queues. The queues are discarded at cleanup and
       32 of 96 lines keep their old value at the home.
     - Data loss
     - unpack keeps its writeback pool and the WB_DATA parts of its flit
       register through the peer-lost flush, in_trk keeps allocating
       writebacks in the cleanup and drops only their COMP or ERR, and the
       cleanup waits for the pool to drain (section 5.9).
     - dv/top and dv/mesh runs peer_lost_wb_queue
       (``make test-top-failover``, ``make test-mesh``) pass: 96 of 96
       lines hold the written value at the home.
   * - F-8
     - Route's recovery timer is loaded and enabled from the same-cycle
       handoff and hold logic, fed from link retry's acknowledged count at
       full size and from the peer's down count in the reduced build.
     - Timing
     - The peer-lost compare ends in a register a cycle ahead, and the
       recovery timer loads in the cycle after the handoff, one count
       lower, so that the time-out still falls exactly RECOVERY_TIMEOUT
       cycles after the handoff.
     - ``make test-route`` (time-out 201 cycles after the handoff);
       ``make synth``: u_route.timer_q no longer among the negative
       endpoints; the design still misses 480 MHz on out_trk and in_trk
       paths (full size -101.9 ps, reduced -139.7 ps), listed.
   * - F-9
     - Plane 0 is killed with 254 flits unacknowledged and UNDEC_LIMIT at
       255. The park in the link-down cycle let pack build a second flit
       for the dead plane, which found no room in the replay window and
       stayed in pack's flit register, so 18 transactions never completed.
     - Data loss, hang
     - The park waits until pack's builder of the plane has no released
       stream, so at most one flit is built for a down plane (section 5.6),
       with the assertion llr_park_last.
     - dv/top run kill_slow_detect (``make test-top-failover``) passes.
   * - F-10
     - Plane 1 dies part-way through carrying plane 0's tunnel and plane 0
       trains first, so that tunnel is abandoned. The flit pack had built
       for plane 1 is parked as its next number, behind the items plane 1
       had carried. When plane 0 then tunnels plane 1's flits, the receiver
       counts the abandoned header's full tunnel_last (174 items, 27 sent)
       and drops the parked flit as one more nested copy, and with it an
       RD_SHARED (ft2_nested_copy seeds 51, 57 and 58 hung once an intake
       timing change moved messages into that flit; that change is not in
       the design).
     - Data loss, hang
     - Once a flit is parked behind carried items, the carrier sends the
       abandoned header again, in a replay or in the other plane's tunnel,
       with tunnel_last cut to the items it took, while that header is
       unacknowledged (section 5.8). A receiver that took the header on the
       carrier's own link before it died is never sent it again. For that
       case the header of the carrier's own tunnel ends the receiver's
       count of the items, and a carrier whose tunnel starts at or after
       the held header sends the items it still holds as empty items,
       which also end a count they meet (section 5.8).
     - With the timing change, dv/top runs ft2_nested_copy on seeds 51 to
       54, 57 and 58 passed with the cut header. dv/llr phase
       carrier_cut_header (``make test-llr``) sweeps the carrier's loss
       over the tunnel: 11 of 17 runs of seed 1 and 12 of 17 of seed 2
       have the header taken, and every run delivers the parked flit once
       and in order. Before the empty items each of those runs lost the
       parked flit on both sides. With them, dv/top runs ft2_nested_copy
       (seeds 51, 57, 58), ft3_stale_copy, ft3b_carrier_down,
       relink_tunnel, t2_kill_p0, t2_kill_p1, tunnel_p1 and both_back_cut0
       pass on the full build, and relink_tunnel, lost_relink_01 and
       t2_kill_p1 on the reduced build. A copy of the design that sends
       the held items in full fails the phase (308 errors, seed 1). A copy
       in which the carrier's tunnel header does not end the count still
       passes, because in no hit run had the receiver taken every item the
       carrier held, so an empty item always ends the count first. That
       case is reasoned, not tested.
   * - F-11
     - Plane 0 is taken down by an undecodable run and tunneled on plane 1
       under heavy traffic, and trains again while the last tunneled items
       still arrive. The item that reached plane 0's receiver in the cycle
       its link started was neither counted nor delivered, the rest of the
       tunnel then failed the number check, and later plane-1 flits of
       stream 0 reached the die ahead of them (snoops of one stream out of
       order).
     - Order broken
     - A resumed link start applies the normal receive update, so a
       tunneled item taken in that cycle is counted and delivered, also for
       a nested run and the end of its enclosing tunnel (section 5.6), with
       the assertions llr_rx_start_stopped and llr_rx_tunnel_counted.
     - dv/llr phase relink_in_tunnel (``make test-llr``); dv/top runs
       relink_tunnel on both builds (``make test-top-failover``), with the
       stream order of requests and snoops checked at the dies.
   * - F-12
     - The peer is lost by time-out and comes back empty. Plane p links
       first and plane q trains 100 to 150 cycles later with both sides
       kept. The cleanup had not cleared link retry, so LAST_GOOD kept its
       old value, plane q resumed the old numbers and requests from before
       the loss reached the dies after newer ones.
     - Order broken, hang
     - The peer-lost flush clears link retry of both planes (next and
       expected number 0, empty replay buffer and tunnel state, LAST_GOOD
       0xFF, idle fill from the seed) until a plane links (section 5.9).
     - dv/llr phase peer_lost_clear (``make test-llr``); dv/top runs
       lost_relink_01 on both builds, lost_relink_10 and lost_relink_both
       (``make test-top-failover``).
   * - F-13
     - One bridge is reset while the other cleans up, with backplane delays
       d and d + 1 on the two planes, so both planes link from empty one
       cycle apart. Plane 1's start mode was taken from the side's live
       kept state, which plane 0's link-up set in the cycle of plane 1's up
       edge (assertion llr_resume_stable).
     - Assertion error, start mode by timing
     - Each plane holds the start mode that its own handshake matched from
       the link-up edge on (section 5.3), with the assertion
       plane_start_matched.
     - dv/top runs reset_skew with d = 12, 30 and 45 and on the reduced
       build (``make test-top-failover``).
   * - F-14
     - The peer is lost while die COMP_ACKs wait in out_trk. The COMP_ACK
       queues were flushed only in the cycle of the loss, refilled, and
       kept the die's rsp credits, which in_trk shares, so the home answers
       that in_trk's cleanup waits for were never sent and the cleanup hung
       with training held. A COMP_ACK kept across the cleanup also reached
       the new peer after the relink.
     - Hang
     - From the start of the cleanup until a plane links again, out_trk
       takes every die COMP_ACK, drops it without an error and returns its
       credit (section 5.9).
     - dv/outtrk cases "Peer lost" and "COMP_ACK across a loss"
       (``make test-outtrk``); dv/top runs ack_hang on both builds,
       ack_hang_both and ack_cross on both builds
       (``make test-top-failover``).
   * - F-15
     - Each die writes back dirty lines as fast as it can while it reads
       other lines, and plane p is killed. A WB with no free writeback line
       place waited at the head of its stream's request queue, the stream's
       reads waited behind it, and 32 waiting requests held the die's whole
       request channel. One socket completed 137 to 299 reads in 16,000
       cycles against about 10,900 for the other, and the direction that
       carries their data was 51.8% to 55.4% busy against 85% (target 2).
     - Target missed
     - A WB is allocated like any other request and waits for its line
       place in a grant queue of its stream (64 WBs, reduced build 32),
       granted in allocation order, so reads and upgrades pass it until
       that queue is full (sections 3.5 and 3.8).
     - dv/outtrk case "Held lines" (``make test-outtrk``); dv/top runs
       t2_wb_flood_p0 and t2_wb_flood_p1 (``make test-top-failover``): 99.9%
       in each direction and about 9,700 to 10,000 reads per socket.
   * - F-16
     - Error log fields, one error at a time: a b2d credit return without
       bit 30, die and link bad opcodes without the opcode or type, unknown
       IDs and duplicates without the line's STREAM, the MTYPE or the
       PLANE, pack and unpack credit overflows without any context, and
       ERR_TRAIN without bit 31 for frames that do not line up (39 of 40
       cases wrong).
     - Minor
     - Every field of the error table is filled for every source of each
       code (section 6). PLANE of a link message is the plane that carries
       its stream when the error is logged.
     - dv/top run err_log (``make test-top``), all 40 cases; field checks in
       ``make test-intrk``, ``make test-outtrk`` and ``make test-pack``.
   * - F-17
     - In a change of lane width under traffic, an idle flit that left
       ahead of sequenced flits numbered before it raised lane control's
       next never-sent number, so the first new flits did not count as new,
       S-1 was taken late and flits after it left under the old map (15 in
       8 changes).
     - Flits undecodable until a replay
     - The next never-sent number is taken from the first flit of a link
       and then from first transmissions only (section 5.5).
     - dv/link run width_turns, every flit's map over eight changes
       (``make test-link``).
   * - F-18
     - Zero-load latency, die port to die port: SNP_INV 35 cycles, SNP_RSP
       37, SNP_DATA 36, the COMP of an UPGRADE or a writeback and ERR 33,
       against 32 (section 8).
     - Budget missed
     - Queues on the snoop path pass a message through when empty, in_trk's
       snoop table takes a snoop in its arrival cycle, and in_trk's link
       response queue passes a COMP through. The snoop retry window figures
       of section 3.5 follow (D_tx 10). SNP_RSP (35) and SNP_DATA (34) still
       miss after two attempts, and are listed as known failures.
     - dv/top runs latency_all and latency_snoop (``make test-top``,
       listed), latency, snoop_race and snoop_race_dirty.
   * - F-19
     - Checks that passed more than they should: the layout report judged
       only the first path group of each corner and check (a small case
       with a port path at -580.7 ps passed); a coverage exclusion kept its
       line number after the line moved, so it excluded the training lock
       decision; a listed known failure passed whatever way it failed; and
       a throughput run that missed its figure skipped its drain and
       exactly-once checks.
     - Weak checks
     - The report judges every path group of every corner and check. An
       exclusion is found by the text of its lines and fails when that text
       changes. A known failure names the FAIL line or proof ending it
       expects, and an RTL assertion always fails. Every throughput run runs
       its end checks and fails on its shortfall after them.
     - ``syn/report_case`` (``make pnr-report`` on its reports),
       ``make coverage``, ``make test`` and ``make formal`` judging.
   * - F-20
     - Writebacks whose answers the peer holds, as when its write-data
       buffers are all taken, held out_trk entries from allocation, in the
       grant queue, and once granted until the peer's COMP. With 160 such
       writebacks of stream 0 the stream's reads took 96 of its 256 entries
       (with 32 in the reduced build, none of 32). Under target-1 traffic
       with dirty-line writebacks the reads then wait, the stream's request
       queue fills and holds the die request channel, and a surviving plane
       can fall below target 2.
     - Target missed
     - A writeback waits in its stream's grant queue with its whole request
       and no entry, and takes its entry at the grant. The granted
       writebacks of a stream hold at most 180 of its 256 entries, enough
       to use every writeback credit (16 of 32 in the reduced build)
       (sections 1.3, 3.5 and 3.8).
     - dv/outtrk case "Held writebacks" (``make test-outtrk``): 180
       granted and 76 reads sent (16 and 16 reduced); with a bound of 128
       the same case failed on the design before the fix (160 granted, 96
       reads, and 32 granted and 0 reads reduced). dv/top runs
       t2_wb_dirty_p0 (seeds 113 to 116), t2_wb_dirty_p1 and
       wb_dirty_one_plane (``make test-top-failover``): 91.1% to 100.0% in
       each direction.
       These runs also pass on the design before the fix (91.0% to 99.8% on
       seeds 113, 114, 117 and 118), so they cover target 2 under this load
       but do not isolate the fault. credit_wdat (``make test-top``) uses
       every writeback credit under the bound.
   * - F-21
     - The die keeps the COMP_ACKs of completions given before a peer loss
       and sends them after a plane links again. They reached the new peer
       with id_a = k, where k names no acknowledgement entry or one that the
       new peer has given to a new transaction. In ``make test-outtrk``
       (seed 1) 288 such COMP_ACKs reached the link in the reduced build and
       329 in the full build.
     - Protocol broken
     - The die gets the handle {g, k}, with g a loss generation in bits
       11:9 of ack_id that each peer loss advances. A COMP_ACK of another
       generation is dropped without a log and its credit is returned. The
       handles held by the die are counted per generation, and after eight
       losses no answer is taken while the die holds handles from eight
       losses earlier (sections 3.4 and 5.9).
     - dv/outtrk cases "Handles across a loss" and "Eight losses"
       (``make test-outtrk``).
   * - F-22
     - Zero-load latency, die port to die port: SNP_RSP 35 cycles and
       SNP_DATA 34, against 32 (section 8). Every other message kind took
       32 or less.
     - Budget missed
     - A cache answer picked while snoop table stages 1 and 2 are empty
       enters stage 3 at once, and the writes of the two cycles before the
       last one pass its clean mark on, so the three-cycle resend window of
       section 3.7 stays. snp_retry reads the home record when it takes an
       answer and queues the accepted answer for the home in its check
       cycle. SNP_RSP takes 32 cycles and SNP_DATA 31.
     - dv/top runs latency_snoop and latency_all (``make test-top``),
       resend_meets_answer (``make test-top-failover``), pass; unit bench
       round at a direct answer in the flush cycle (``make test-intrk``);
       pipeline model (``make model``).
   * - F-23
     - Target-1 traffic with dirty-line writebacks and home snoops of the
       peer, on one plane: the direction toward socket 1 was 50.7% busy
       against 85% (target 2), and after a plane kill one of five seeds
       gave 83.3%. in_trk gave pack its request answers first and its snoop
       answers only the lanes they left, on the response and the
       response-data paths. Socket 1's stream-1 request answers never
       emptied, its SNP_DATA answer queue stayed full, its snoop intake
       stopped, and one SNP_SHARED reached the die 13,300 cycles after it
       left the peer. The lines that the peer home held for those snoops
       then held socket 1's writebacks, its granted writebacks reached the
       bound of 180, and its request queue held the die request channel.
     - Target missed
     - Request answers still go first on each pack path of a half, but a
       snoop answer left without a lane in 16 cycles with pack ready goes
       first in the next one, so the wait of either class at the head is
       bounded (Inbound tracker and snoop retry, section 2.5). A first
       version that passed the turn after every cycle a class waited cut
       even_mix_both from 53.4% to 42.2%, since waiting request answers
       hold in_trk entries. With the wait of 16 it gives 53.2%.
     - dv/intrk case "Answer order" (``make test-intrk``): every request
       answer at most 2 and every snoop answer at most 17 ready cycles at
       the head of its class in all six runs, and the assertions
       link_req_answer_bound and link_snp_answer_bound. On
       the design before the fix the case failed in all six runs, with
       snoop answers waiting up to 580 ready cycles on the response path
       and 40 on the response-data path. dv/top runs t2_wb_dirty_p0:113,
       t2_wb_dirty_p1:117 and wb_dirty_one_plane:118
       (``make test-top-failover``) pass before and after the fix, 92.3%
       to 100.0% in each direction, so they do not show this fault, and so
       do t2_answer_p0 and answer_one_plane, which add the homes' snoops of
       the peer. dv/top run answer_snoop_wait (``make test-top-failover``),
       in which socket 0 reads home 1's lines faster than one plane carries
       the data while home 0 snoops lines socket 1 holds dirty, failed on
       the design before the fix (SNP_DATA waited up to 6,587 cycles
       against a 2,048-cycle SNP_TIMEOUT, 107 retries, then a hang with 64
       answers held) and passes after it (longest wait 508 cycles).
   * - F-24
     - Two bridges reset together with no traffic, with a different wire
       delay on each plane and direction (plane 0 13 cycles toward socket 1
       and 3 toward socket 0, plane 1 10 cycles each way). Socket 0 sent
       ack_seen on plane 1, became kept when its plane 0 linked, and
       withdrew the ack because the state_kept it sent changed. Socket 1
       had already gone up on that ack. Socket 0 saw socket 1's go block
       before its own decision and trained again, and socket 1's plane 1
       stayed up with no flits for good. In 40 such wirings, 6 left plane 1
       half up, on both builds.
     - Protocol broken
     - Each plane holds the state_kept value it handshakes with from its
       first ack_seen block until it is up or trains again, and links in
       that state. A held ack falls only on the peer's ready blocks with
       another value, a peer-lost hold or a restart. A side that has sent
       its go block and sees none from the peer within 1,024 cycles trains
       again and logs ERR_TRAIN with context bit 30 (sections 5.3, 5.9 and
       6).
     - dv/train phases "kept during ack", "no go from peer" and "peer
       shows other state" (``make test-train``). The first two fail on the
       design before the fix. dv/top runs train_sweep (40 wirings on each
       build), train_traffic and train_relink (``make test-top``), which
       failed 16 and 10 of 40 wirings, 3 of 4 and 11 of 12 relinks on the
       design before the fix. dv/top runs lost_relink_01, lost_relink_10,
       lost_relink_both, reset_skew, relink_tunnel and peer_lost
       (``make test-top-failover``) and smoke (``make test-top``).
   * - F-25
     - A die that gives a b2d channel one credit and returns it in the cycle
       of its message frees that credit every other cycle. in_trk's turn
       between its stream halves changes every cycle, so the same half led
       in every cycle with credit, and the other half's messages waited as
       long as the first half had one. In the b2d bench (seed 1) half 0
       was passed over in 1,008 sends in a row and delivered 8 messages to
       1,008 of half 1. Two credits returned at once, and one credit
       returned two cycles late, starved half 0 in the same way.
     - Unbounded wait
     - Each b2d channel of in_trk marks a half whose message is passed
       over in a cycle in which the channel takes a message, and that half
       leads in the next such cycle, whatever the turn. An assertion of
       thc_in_trk_merge checks it.
     - dv/b2d cases (``make test-b2d``), every half passed over at most
       once between its sends. ``make test-intrk`` and the dv/top runs
       latency_all, latency_snoop, smoke, random, wb_dirty_one_plane and
       t2_wb_dirty_p0 (seed 113) pass with the assertion, and the
       latencies are unchanged.
   * - F-26
     - Plane 0 carried a tunnel of plane 1 and died holding its items after
       the receiver had taken the header. Plane 1 came back first and
       carried plane 0's tunnel, in which those items went as empty items
       naming plane 1, and kept them in its replay RAM. Both planes went
       down, plane 0 came back first and tunneled plane 1's flits, and
       these stored items followed the nested header of plane 0's tunnel.
       The plane-0 receiver took the first of them for an empty item of
       plane 0's own, ended the tunnel count there and delivered plane 1's
       later flits as plane-0 flits. Plane 1 resumed from the short count,
       sent void items that met no count (llr_rx_void_in_tunnel) and then
       the same flits again.
     - Order broken, duplicate delivery
     - A tunnel source sends a replay RAM word that is a tunnel header of
       its own plane, which is always a copy of an item carried for the
       other plane, as an empty item of the other plane, so no item of a
       tunnel is a non-void header of the tunneled plane at any depth. The
       tunneled plane's receiver counts every flit of a nested run without
       decoding it (section 5.8). Assertions tsrc_no_own_copy and
       llr_rx_nested_counted check both sides.
     - dv/llr phase nested_empty (``make test-llr``) passes on seeds 1 and
       2 and fails on both without the fix (102 and 83 plane-0 deliveries
       of flits never sent). With the source fix alone the receiver ends
       the nested run at the copy and the phase still fails. The dv/top
       runs t2_kill_p0, t2_kill_p1, t2_kill_one_way,
       both_down_01, both_down_10, ft2_nested_copy, ft3_stale_copy,
       ft3b_carrier_down, both_back_cut0, both_back_cut1, tunnel_p1,
       relink_tunnel, lost_relink_01, lost_relink_10 and lost_relink_both
       pass on the full build, and lost_relink_01 and relink_tunnel on the
       reduced build. The rest of ``make test-top-failover`` passes, with
       the three retry_snoop_hold runs failing as listed in the known
       failures.
   * - F-27
     - Plane 1 carried a tunnel of plane 0, and the items it held went as
       empty items once plane 1's own tunnel started after their header.
       Plane 0 then carried plane 1's tunnel and was lost part way through
       it, so the receiver still counted plane 1's items on plane 0. Plane
       1 linked and replayed its own flits, the held items among them as
       empty items. The plane-1 receiver took each as a tunnel header of no
       flits, which ended the plane-0 count. When plane 0 linked again, the
       rest of plane 1's tunnel met no count: void items fired
       llr_rx_void_in_tunnel and items sent in full reached the die a
       second time.
     - Duplicate delivery
     - An empty item has its own outage value (0xFE), so a receiver tells
       it from a tunnel header of no flits. Outside a count it is counted
       and dropped and ends no count on the other plane (sections 5.6 and
       5.8). Assertion llr_rx_empty_alone checks it.
     - dv/llr phase empty_replay (``make test-llr``) passes on seeds 1 and
       2 and fails on both without the fix, with the peer's count empty
       when plane 0 links and 292 and 294 llr_rx_void_in_tunnel failures.
       dv/top run full plane_storm seed 201 passes (it fired the same
       assertion at cycle 31,526 before).
   * - F-28
     - A tunnel of plane 1 on plane 0 was abandoned when plane 0 was lost
       and plane 1 linked, with most of its items never carried, while the
       receiver still counted them. Plane 0 came back, and its next tunnel
       of plane 1 put a new header right behind the carried items. The
       receiver took that header, which named the tunneled plane, for an
       empty item and ended the count, so the new tunnel's void items met
       no count (llr_rx_void_in_tunnel).
     - Duplicate delivery
     - A header of the tunneled plane that is neither void nor empty, met
       inside a count, ends that count and starts the new tunnel's count
       (section 5.8). The carrier takes a new header only once every item
       it carried of the last tunnel is acknowledged, so the rest of the
       old count were never carried. Assertion llr_rx_renew_counts checks
       it.
     - dv/llr phase abandoned_renew (``make test-llr``) passes on seeds 1
       and 2 and fails on both with the receiver ending the count at the
       header (17 plane-0 deliveries of flits never sent, order broken).
       dv/top run full plane_storm seed 213 no longer fires the assertion
       at cycle 10,543.
   * - F-29
     - A tunnel took a last_good older than the receiver's count of the
       tunneled plane (seed 213: plane-0 last_good 219 against a count of
       104, seed 301 reduced: plane-1 last_good 132 against 50). The
       carrier held items of the other plane's tunnel whose header the
       receiver had taken on the carrier's own link, and because the
       tunnel started before that header it carried the header and items
       as nested copies. The tunnel header ended the receiver's count of
       those items, the nested header fell below the receiver's next
       number and was dropped, and the copies after it were delivered by
       number as flits of the tunneled plane.
     - Duplicate delivery
     - The carrier also marks its held items as dropped, so they go as
       empty items, when its own ack covers their header at the start of
       its tunnel (section 5.8). Where the stale last_good comes from is
       not mended here.
     - No link-level phase builds this sequence yet. dv/top run reduced
       plane_storm seed 301 passes (die 0 got requests a second time from
       cycle 45,822 before), and full seed 213 no longer delivers stale
       COMP_DATA at cycle 33,470. Seed 213 still hangs with one writeback
       lost (sent at cycle 16,604), which is not analysed.
   * - F-30
     - Plane 0 went down in the cycle before plane 1 came back first after
       an outage, with a flit that pack had built for plane 0. Route
       requested plane 0's tunnel in the cycle in which plane 0's park
       enable rose, the park was refused while the tunnel was requested,
       and the tunnel source fixed tunnel_last without the flit. The flit
       was parked after the tunnel and reached the peer only at plane 0's
       resume, behind later requests and snoops of its stream. A carrier
       lost after the tunneled plane had trained again met the same
       refusal.
     - Order broken
     - A down plane parks its built flit until its own tunnel source has
       started, and a due park counts as a use of the replay RAM, which
       holds the start (section 5.6). Assertions llr_tx_park_before_tunnel
       and plane_tunnel_park_enabled check the order and the park enable
       at the request.
     - dv/llr phase park_at_once (``make test-llr``) passes on seeds 1 and
       2 and fails on both with the previous transmitter (tunnel_last one
       short, the flit delivered at its plane's resume). dv/top runs
       park_meets_link on both builds (``make test-top-park``) pass and
       fail at the gaps -1 and 0 with the previous design.
   * - F-31
     - A SNP_DATA answer that crossed its retry was dropped as stale by the
       home side, so the answering side kept its retained line until the
       retry was answered again. Once every retained line of a stream was
       held that way, a new snoop waited at the head of the stream's snoop
       queue for a line, the retries that would free the lines waited
       behind it, and the stream's snoops stopped for good
       (retry_snoop_hold at SNP_TIMEOUT 67 and 256).
     - Hang
     - A new snoop that finds no snoop entry, retained line or die room, or
       finds snoops of its stream already waiting, moves to a wait queue of
       its stream and reaches the caches in arrival order, while retries of
       active, waiting and retained IDs are decided at once (sections 3.5
       and 3.7). The table word of a waiting snoop records a retry's epoch.
     - dv/intrk case "retries behind a waiting snoop" (``make
       test-intrk``) passes and stops at the cycle watchdog on the previous
       design. dv/top runs retry_snoop_hold (full 125, reduced 125 and 126)
       and the snoop_long runs (``make test-top-snoop``) pass, and hung on
       the previous design in all but full snoop_long_wire at SNP_TIMEOUT
       768.

4 Review of the split intake
============================

The intake of LR-2 to LR-7 was reviewed before its RTL was merged by a
reviewer who had only the requirements, the architecture and the changed
documents, and who worked concrete cases through them (two answers for one
entry in one cycle, a writeback line with its grant, a retry meeting the
die's answer, a failover hold, cleanup with answers in flight, reset). The
LR rows come from the architecture's own review of the change, and the IR
rows from this one. Rows marked "from the documents" were shown by reasoning
on the documents and have no failing run.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - LR-2
     - in_trk took at most two die answers a cycle for both streams and
       refused the second when two met in one RAM, and its snoop table took
       one operation a cycle, while a socket's die offers about 2.5 answers
       a cycle at 90% of both planes. Target 1 on both planes measured
       46.2% to 47.1%.
     - Target missed
     - in_trk split by stream: each half has its own request entries,
       write-data buffers, acknowledgement slice and snoop table, and takes
       two die responses and one line a cycle, with a lookup copy per
       answer lane and grant and acknowledgement queues in place of refused
       lanes (Inbound tracker and snoop retry, section 2).
     - ``make test-intrk`` (two answers to one entry in one cycle, both
       halves at full rate), mesh run reset_socket:4 (``make test-mesh``),
       dv/top runs target1_both and even_mix_both (``make test-top``):
       82.8% to 83.0% on both planes (from 46.2% to 47.1%), still below
       90% and listed.
   * - LR-3
     - out_trk's two banks were fed in order from the die request channel,
       so a full bank or a held stream held the other stream's requests.
     - Target missed
     - A 32-entry queue per stream ahead of out_trk's banks, and one die
       receive buffer per tracker on the rsp and dat channels (section
       3.8).
     - ``make test-outtrk`` held-stream case (stream 1 takes 1,993 of 2,000
       requests while stream 0 is held); dv/top run hold_stream1
       (``make test-top-failover``) passes; target1_both prints each bank's
       occupancy.
   * - LR-4
     - 64 snoop IDs carry at most 0.25 snoops a cycle, against the even
       mix's 0.9.
     - Target missed
     - 256 snoop IDs (32 reduced), apart from the 64 snoop entries.
     - even_mix_both (``make test-top``) prints snoop-ID occupancy.
   * - LR-5
     - 64 writeback lines per stream carry 0.32 writebacks a cycle, below
       the even mix's 0.45.
     - Target missed
     - 128 writeback lines per stream with their credits (already in the
       design).
     - ``make test-pack`` writeback-pool case; the even-mix runs print the
       credit wait.
   * - LR-6
     - The snoop table could not be split by stream while a peer snoop ID
       could arrive on either stream.
     - Design error
     - snp_retry allocates snoop IDs per stream, the top ID bit naming the
       stream, and in_trk drops a snoop whose ID bit is not its stream
       (section 3.5).
     - ``make test-intrk``; dv/top run dr2_snp_id_reuse
       (``make test-top``) counts IDs reused within their stream and checks
       every snoop's ID bit at the PHY, full and reduced builds, pass.
   * - LR-7
     - The die's clean answer to a snoop and the peer's retry of it read
       the snoop entry in one cycle. The answer freed the entry with the old
       epoch while the retry wrote it active, so the peer dropped the answer
       as stale and every later retry was suppressed.
     - Hang
     - The die's answer enters the snoop table first, and a retry that meets
       a clean answer in the bypass sends it again with the retry's epoch
       (section 3.7).
     - in_trk pipeline model (``make model``) and the collision rounds of
       ``make test-intrk``. dv/top run retry_meets_answer
       (``make test-top-failover``) sweeps the retry across the answer one
       cycle at a time and passes. dv/top run resend_meets_answer
       (``make test-top-failover``) reaches the resend in three consecutive
       samples, the window of section 3.7 (SR-1), and passes.
   * - IR-1
     - The design note allocated a snoop ID by bank, not by stream, so
       about half the snoops would carry an ID bit of the other stream and
       be dropped at the peer, retry after retry.
     - Hang
     - Allocation by stream (LR-6).
     - As LR-6.
   * - IR-2
     - SNP_ACK waited in in_trk behind a cache answer that waited for the
       peer's response credits, and snp_retry took answers only with room
       in its SNP_ACK queues. Under target-1 traffic on one plane each
       socket's link response sink waited for the other's and both hung at
       about cycle 75,000.
     - Deadlock
     - A SNP_ACK passes a cache answer that waits for answer queue room,
       and snp_retry's SNP_ACK queue holds one entry per retained line of
       the peer, so answers are taken without looking at it (assertion
       snp_out_ack_fits).
     - dv/top run target1 (``make test-top``) passes.
   * - IR-3
     - A peer-lost pulse in the cycle an answer, a SNP_ACK or a retry is
       queued toward the link can let that message reach the next session,
       and an orphan cache answer can release a retained line that the
       flush already freed.
     - Data corruption (from the documents)
     - Every link queue of in_trk and snp_retry drops the pushes of its
       flush cycle, and from that cycle on no answer, snoop, retry or
       SNP_ACK is pushed toward the link. A cache answer in the cleanup,
       also in the flush cycle while its entry still reads active, only
       frees its snoop entry and uses no retained-line port (snp_retry's
       free list already ignored a release in the flush cycle). in_trk's
       cleanup ends only once the snoop table pipeline, the acknowledgement
       lanes, the writeback register and every link and answer queue are
       empty as well as the entries, and snp_retry's once its walk is done
       and no answer, SNP_ACK, retry or walk closure is in flight and its
       link queues are empty (Inbound tracker and snoop retry, sections 2.6 and
       3.5). Assertions snp_cleanup_no_keep, snp_cleanup_no_link_push,
       link_no_push_in_cleanup, snp_out_no_push_in_cleanup,
       in_trk_cleanup_ends_empty and snp_retry_cleanup_ends_quiet.
     - ``make test-intrk`` rounds that pulse the loss in the cycle of an
       answer, a snoop answer, a SNP_ACK or a retry pushed toward the link,
       of a SNP_ACK or retry due in the flush cycle, of a new home snoop and
       of a cache answer reaching the table's decision stage in the flush
       cycle, pass. With the cache-answer part of the fix taken out, seed1
       fails on snp_cleanup_no_keep.
   * - IR-4
     - A COMP_ACK for row 0 taken in the peer-lost pulse cycle and the
       cleanup walk's first read of row 0 both see the entry owed, so the
       home gets COMP_ACK twice. snp_retry has the same hazard with an
       answer in its check cycle.
     - Protocol error (from the documents)
     - The design already kept them apart, and this is now asserted. in_trk
       takes no acknowledgement from the link in the flush cycle, and one
       taken in the pulse cycle is looked up in the flush cycle, which frees
       its entry before the walk reads row 0 one cycle later (assertions
       link_no_ack_after_flush and ack_no_lookup_in_walk). snp_retry accepts
       an answer checked in the flush cycle and frees its ID at that edge,
       the walk starts a cycle later, and no answer is accepted during the
       walk (snp_retry_no_accept_in_cleanup).
     - ``make test-intrk`` rounds that pulse the loss in the cycle a
       COMP_ACK for acknowledgement row 0 is taken, and in the cycle of a
       peer answer's check or the cycle before it, pass: every owed
       COMP_ACK reaches its home once and every home snoop ends with one
       answer or ERR.
   * - IR-5
     - 32 retained lines per stream half, each held from a snoop's
       allocation to its SNP_ACK, need about 55 lines for the target-1 mix
       by the review's estimate.
     - Target missed (estimate)
     - Not changed. The retained-line occupancy is printed.
     - target1_both (``make test-top``) prints retained-line occupancy.
   * - IR-6
     - One snoop-table operation a cycle per half and one shared release
       port carry about 0.36 to 0.38 snoops a cycle per half by the
       review's estimate, against the even mix's 0.45.
     - Target missed (estimate)
     - Not changed.
     - even_mix_both (``make test-top``), listed.
   * - IR-7
     - A held stream blocks the other at the die inputs: in_trk's die ready
       needs room in both halves, and a stream's request queue of 32 fills
       in about 45 cycles of a hold and then holds the request channel.
     - Degraded during a hold
     - Partly: requests of the other stream pass until 32 wait (LR-3). The
       in_trk coupling is not changed and is listed.
     - dv/top runs hold_stream1 and hold_stream1_slow
       (``make test-top-failover``).
   * - IR-8
     - The in_trk and fab_port changes each edited the specification, which
       disagreed on the snoop rate and on which requests a waiting
       writeback holds.
     - Specification gap
     - One merged specification: a writeback without a line place holds its
       own stream's queue only (sections 3.5 and 3.8).
     - Reading of the merged sections.
   * - IR-9 to IR-11
     - The acknowledgement-table budget row no longer holds now that k is
       reserved at allocation; the snoop pipeline leaves the outcome of a
       retry two cycles after the answer, the stage at which the epoch is
       read and write-to-read forwarding of the retained lines unstated; a
       second die answer after its handle is reused cannot be dropped.
     - Minor, specification gaps
     - Not changed.
     - None yet.
   * - IR-12
     - The in_trk unit bench has no access in the first cycle after reset
       and no random start state.
     - Minor, verification gap
     - After the reset in traffic, requests of both streams (reads and
       writebacks), peer snoops and home snoops are valid in the first
       cycle out of reset, the bench fails if any input port is ready in
       that cycle, and the messages are then checked like any other. A run
       starts both units from random two-state values.
     - ``make test-intrk`` (runs seed1 to seed3, reduced4, reduced5 and
       random6).

5 Review of the interface specification
=======================================

The interface specification was read against every port of thc_top and
every register and field of the register header, and against the cases in
which two requests, answers or events meet on one line, entry, counter or
cycle. Gaps that the other design documents settle were closed in the
specification. The rows marked open need the designer's answer and were not
changed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - SR-1
     - A peer retry meeting the die's clean answer. With the die's answer
       held one cycle more in each sample and the retry fixed, the answer is
       sent again with the retry's epoch in three consecutive samples, while
       section 3.7 gives two (a retry with the answer or in the next cycle).
       Every sample still ends with one answer at the home, the right epochs
       and the same final state. The run retry_meets_answer shows the same
       three samples, so the path of LR-7 is reached at the top level.
     - Specification error
     - The design is right. The table takes the answer ahead of a retry
       waiting in the same cycle, and passes the answer's write to the
       operations taken in the two cycles after it, so a retry that reaches
       the table with the answer or in either of the next two cycles is
       answered again. Section 3.7 now gives that window of three cycles
       and its reason, and the run checks three consecutive samples.
     - dv/top runs resend_meets_answer (answer sent again at holds 196 to
       198) and retry_meets_answer (``make test-top-failover``) pass.
   * - SR-2
     - Pp_LOCK_FAIL had no field table, so the generated header gave all 32
       bits as fields and the register bench did not check that bits 31:18
       read as zero.
     - Specification gap
     - Field table in section 7.6, header generated again.
     - ``make test-csr``.
   * - SR-3
     - Credit returns of one stream that arrive in one cycle on both planes,
       or in several header slots, and a flit whose messages of one class
       fit only in part, had no stated outcome.
     - Specification gap
     - Section 4.9: the returns are added before the overflow check, and
       all messages of the class in that flit are dropped.
     - None at the top level.
   * - SR-4
     - The specification did not say that die messages, die credit returns
       and PHY flits during a reset are ignored without a log, or that
       credits the die returns during a reset are not counted.
     - Specification gap
     - Section 5.10.
     - dv/top runs reset_ports_alone, reset_ports_mid, reset_ports_cut and
       reduced reset_ports_mid (``make test-top``) pass.
   * - SR-5
     - An APB access whose access phase is open when ``rst_ni`` falls, and
       an address with ``paddr_i[1:0]`` not zero, had no stated outcome.
     - Specification gap
     - Sections 5.10 and 7.1.
     - dv/top runs reset_ports_cut for the cut access, and
       reset_ports_alone, reset_ports_mid and reset_ports_cut for reads and
       writes off the word grid (``make test-top``), pass.
   * - SR-6
     - Two events of one counter in one cycle, such as snoop retries of
       both streams on one plane after a failover, had no stated count.
     - Specification gap
     - Section 7.8: each event adds one.
     - None.
   * - SR-7
     - A d2b message offered in the two cycles after ``rst_ni`` rises: the
       specification says no transfer is accepted but not whether a credit
       overflow is logged. A b2d credit return in the cycle of a send with
       the count at 255: whether the send is taken off before the overflow
       check.
     - Specification gap, open
     - Not changed. The reset runs show the message ignored and nothing
       logged in the first of those cycles.
     - dv/top runs reset_ports_alone and reset_ports_mid (message in the
       first cycle only).
   * - SR-8
     - Not stated: the cycle in which ``irq_o`` follows a change of
       INT_STATUS or INT_ENABLE; whether a counter read in the cycle of an
       event returns the old or the new value; ``prdata_o`` and
       ``pslverr_o`` outside the access phase of a read; a CTRL write that
       sets RETRAIN and clears PLANE_EN of one plane, and RETRAIN of a plane
       that is training; Pp_STATUS.TRAINING while training is held for a
       cleanup or a report on its way, and IDLE while the plane is down;
       DET_THRESHOLD of zero; the shortest ``rst_ni`` pulse.
     - Specification gap, partly open
     - The outcomes seen at the ports are now given: section 7.7 for
       ``irq_o`` after a write of INT_STATUS or INT_ENABLE and after a bad
       die opcode, section 7.8 for the flits a TX_FLITS or RX_FLITS read
       includes, section 7.1 for ``prdata_o``, ``pslverr_o`` and
       ``pready_o`` outside an access phase, section 7.4 for RETRAIN with
       PLANE_EN clear and RETRAIN of a training plane, and section 5.4 for
       DET_THRESHOLD of zero. The shortest pulse is given in section 5.10
       (SR-9). Pp_STATUS.TRAINING while training is held and IDLE while the
       plane is down stay open.
     - dv/top runs sr8_apb and sr8_det_zero (``make test-top``).
   * - SR-9
     - A reset of socket 1 for one clock edge under random traffic fires the
       assertion lane_rx_full_latency in the lane units of both planes of
       that socket, about two cycles after ``rst_ni`` falls. The relink,
       the peer's cleanup, the credits and the APB write made in the reset
       all pass their checks. The specification gives no shortest reset.
     - Assertion error
     - The logic is right and the assertion was wrong. The edge that
       releases the lane unit's reset is not disabled, and the property's
       $past of three and four edges reached back across the short reset
       to flits that the reset had flushed. The property is now disabled
       until four edges after the release. lane_rx_latency, which fires on
       a flit kept across a reset, is unchanged. Section 5.10 gives the
       shortest pulse, one rising edge of ``clk_i``.
     - dv/top runs reset_ports_short, reset_mid_traffic and smoke
       (``make test-top``) and ``make test-lane`` pass.
