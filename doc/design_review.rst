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
models and from the testbenches, are in section 2.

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
     - Partly fixed: a cache that receives COMP or ERR for its writeback
       ends in I (section 3.6), and section 5.9 states that a line still in
       the receive queues at peer loss is lost like any dirty line of a lost
       peer. Draining those queues into the home is not built and is listed
       as a known issue.
     - Not yet covered. The message models leave out peer lost. A dv/top
       case of both planes lost with writebacks queued at the home side is
       needed.
   * - W-3
     - Plane 0 fails and stream 0 is held until its replay has been sent.
       At about 0.45 writeback lines per cycle the 16 writeback places of
       stream 0 fill within about 36 cycles. The next stream-0 writeback
       waits at the head of the die request channel, and every stream-1
       request behind it waits too, so the survivor carries no new
       requests for the rest of the hold.
     - Performance, target 2 at risk
     - Not fixed. The coupling is stated in section 3.5 and listed as a
       known issue. The proposed fix is a per-stream list in out_trk of
       writebacks waiting for a place, so the request channel never waits
       for writeback room.
     - Not yet covered. dv/top failover runs under writeback traffic
       measure target 2.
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
