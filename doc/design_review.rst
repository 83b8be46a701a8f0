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

No covering test has been written yet. The last column names the test or
run that is intended to cover each finding.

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
     - Not yet written. Intended: dv/top directed case dr1_wb_burst.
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
     - Not yet written. Intended: dv/top directed case dr2_snp_id_reuse.
   * - DR-3
     - A lane that flips each one it carries, or flips on transitions under
       repeated data, makes an even number of flips in its column, so only
       row checks fail and the detector never counts it. A 1% fault then
       takes the plane down through repeated failed replays.
     - Target missed
     - Replay-compare localization of rows 4 to 62 against the clean copy.
       Link-down counts only replays that deliver no flit (sections 5.2 and
       5.4).
     - Not yet written. Intended: lane bench cases dr3_ones_fault and
       dr3_transition_fault, the target-3 run, and dv/top directed case
       lane_transition_masked.
   * - DR-4
     - Single-write class queues cannot take four headers of one class from
       one flit. An even mix of reads, writebacks and snoops with clean
       snoop responses needs about 1.35 response headers per plane and
       cycle, which caps data slots near 83% and overflows a two-wide die
       response channel.
     - Target missed
     - Banked class queues that take a whole flit's headers in one cycle.
       Four-wide die response channel (section 3.1).
     - Not yet written. Intended: target-1 run with the even mix and clean
       snoop responses, and the target-1 run at the figure's mix.
   * - DR-5
     - After a peer reset or peer loss, local homes wait forever for
       completion acknowledgements, because in_trk frees a read entry when
       its data leaves.
     - Hang
     - Acknowledgement table of 512 home tags. On peer lost, in_trk sends
       the acknowledgements still owed (section 5.9).
     - Not yet written. Intended: dv/top directed case reset_mid_traffic.
   * - DR-6
     - The link comes back before peer-lost cleanup ends, so the peer's
       first request meets an old entry with the same requester ID and is
       dropped. The two sides can also disagree on whether the peer was
       lost, and one of them hangs.
     - Hang
     - A plane links only when both sides report the same kept or empty
       state and no cleanup is in progress (sections 5.3 and 5.9). This
       replaces the session number of the first fix (R2-1).
     - Not yet written. Intended: dv/top directed cases
       reset_first_access and restore_between_timeouts.
   * - DR-7
     - The reduced build holds fewer snoop entries than the peer's snoop
       IDs, so a snoop is dropped, retried and dropped again.
     - Hang in the placed build
     - One snoop-entries parameter sizes snp_retry, in_trk's snoop section,
       the retained lines and the snoop credits (section 1.3).
     - Not yet written. Intended: the dv/top tests run on the reduced
       build as well as the full one.
   * - DR-8
     - After a switch to half width, and after each replay in half width,
       the receiver does not know which cycle starts a flit. A pairing one
       cycle off fails all flits and the plane goes down.
     - Hang of the plane
     - Framing word in the free ninth position of the second half-width
       cycle (section 4.7).
     - Not yet written. Intended: dv/top directed case half_entry_replay,
       with the flit after the switch point corrupted.
   * - R2-1
     - A session number advanced by reset cannot survive the reset it
       should report. The reset side can come back with the number the
       peer last linked with, so the peer keeps stale trackers.
     - Hang
     - The training blocks carry a state-kept bit in place of the session
       number. Reset empties a side, and a kept side that sees the peer
       empty cleans up before linking (section 5.9).
     - Not yet written. Intended: dv/top directed cases reset_mid_traffic
       and both_sides_peer_lost.
   * - R2-2
     - Both planes drop for a short time without peer loss. The first plane
       back does not know which flits of the other plane, direct or
       tunneled, the peer received, so flits are lost or delivered twice.
     - Data corruption
     - The training blocks carry both planes' last in-order sequence
       numbers. The first plane back replays the plane that failed last,
       then the untunneled flits of the other plane (section 5.8).
     - Not yet written. Intended: dv/top directed case both_planes_outage.
   * - R2-3
     - A lane that flips ones in every flit fails all of them. No flit is
       delivered, the replay-compare has no clean copy, and the plane goes
       down and retrains onto the same lane.
     - Loss of the plane
     - Training fails lanes that do not lock or do not fit the lane order
       and steers one to the spare, or two to half width (section 5.3).
     - Not yet written. Intended: dv/top directed case train_lane_stuck.
   * - R2-4
     - One corrupted idle flit causes a NAK and a replay. The replayed flits
       arrive as duplicates, each duplicate causes another NAK, and the
       chain of replays halves the bandwidth.
     - Target missed
     - A NAK is sent only for a flit that fails its code or CRC check, and
       flits with an unexpected sequence number are dropped without one.
       The ack time-out covers silent loss (section 5.2).
     - Not yet written. Intended: llr bench case idle_flit_corrupt,
       checking one NAK and one replay.
   * - R2-5
     - With 64 snoop IDs tied to 64 snoop entries and retained lines, and
       64 writeback lines per stream, credits over a 200-cycle round trip
       limit the even mix to about 25% of data slots.
     - Target missed
     - 256 snoop IDs, separate from the 64 snoop entries and 64 retained
       lines, which are allocated from free lists. 128 writeback lines per
       stream (sections 1.3 and 4.9).
     - Not yet written. Intended: target-1 run with the even mix.
