.. ============================================================================
.. lane.rst : lane unit, product code and lane health
.. ============================================================================

=====================
Lane unit (thc_lane)
=====================

1 Design
========

One thc_lane runs on each plane between thc_llr and thc_train. Its
transmitter encodes every payload that link retry sends into the parity
product code of the interface specification (section 4.2) and steers the 17
logical columns onto the 18 physical lanes under the transmit lane map. Its
receiver selects the columns from the physical lanes under the receive lane
map, forms the 64 row checks and 17 column checks, corrects a single flipped
bit and flags every other non-zero syndrome as uncorrectable. Lane health
watches the check results, localizes a faulty lane and moves its column onto
the spare through the lane-code handshake.

The lane-health scheme follows the statistical detector and isolation-and-check
of "An on-communication multiple-TSV defects detection and localization for
real-time 3D-ICs" (Section II.C and the isolation-and-check steps of
Section II), applied to backplane lanes. The paper's short and open defects
become a lane that drops every one it carries and a lane that flips a bit
whenever it differs from the bit before it.

The unit runs on ``clk_i`` and is reset by ``rst_ni`` (asynchronous, active
low). Its modules are listed in the table below.

================  ==========================================================
Module            Contents
================  ==========================================================
thc_lane          Ports of section 2 around the modules below
thc_lane_pkg      Check pattern, compare rows, counter widths
thc_lane_enc      Parity generation, spare steering, check pattern insertion
thc_lane_dec      Column select, syndrome, classification, correction
thc_lane_health   Raw-copy compare, per-lane counters, window, suspect
thc_lane_ctl      Lane maps, lane-code handshake, isolation check
================  ==========================================================

Half width is not built. The map fields ``half`` and ``half_bad`` must be
zero, which assertions in the encoder and decoder check, and the codes
LC_HALF and LC_FULL are ignored (section 9).

2 Ports
=======

The ports are listed in the table below. Widths come from thc_pkg.

==================== ===== ============== =============================================
Port                 Dir   Type           Function
==================== ===== ============== =============================================
tx_valid_i           in    logic          A flit from link retry, every cycle while up
tx_payload_i         in    payload_t      Its payload, control field and CRC filled
lane_tx_o            out   phy_word_t     Coded, steered physical lanes
lane_rx_i            in    phy_word_t     Physical lanes from training
lane_rx_valid_i      in    logic          lane_rx_i carries flits (plane up)
rx_valid_o           out   logic          A decoded flit, 3 cycles after lane_rx_valid_i
rx_payload_o         out   payload_t      Corrected payload
rx_corrected_o       out   logic          A single flip was corrected
rx_uncorrectable_o   out   logic          The code check failed
dlv_valid_i          in    logic          Link retry delivered the flit dlv_seq_i
dlv_seq_i            in    seq_t          Its sequence number
exp_seq_i            in    seq_t          Next sequence number link retry expects
lc_tx_o              out   [5:0]          Lane code for outgoing control fields
lc_rx_valid_i        in    logic          lc_rx_i is the code of a delivered flit
lc_rx_i              in    [5:0]          That code
tx_map_init_i        in    lane_map_t     Transmit map from training
rx_map_init_i        in    lane_map_t     Receive map at link-up
rx_map_o             out   lane_map_t     Current receive map
tx_map_o             out   lane_map_t     Current transmit map
cfg_window_i         in    [15:0]         Detector window in flits (default 4096)
cfg_threshold_i      in    [7:0]          Suspect threshold (default 4)
cfg_check_len_i      in    [15:0]         Isolation check length in flits (default 2048)
col_err_o            out   col_vec_t      Column checks of the flit on rx_valid_o
lane_fault_o         out   logic          Pulse: a lane is confirmed faulty
lane_fault_idx_o     out   [4:0]          That physical lane
==================== ===== ============== =============================================

3 Pipeline
==========

Both directions run at a fixed latency, so no flit is held or reordered.
The transmitter takes two cycles from ``tx_valid_i`` to ``lane_tx_o``. The
receiver takes three cycles from ``lane_rx_valid_i`` to ``rx_valid_o``, and
``col_err_o``, ``rx_corrected_o`` and ``rx_uncorrectable_o`` come with
``rx_valid_o``. The stages are listed in the table below.

=========  ===========================================================================
Stage      Work
=========  ===========================================================================
Enc 1      Row parities of rows 0 to 62, column parities of columns 0 to 15
Enc 2      Overall parity u, spare mux (17:1), check pattern on free lanes
Dec 1      Column select (2:1 per column), 64 row checks, 17 column checks,
           check-pattern compare on every physical lane
Dec 2      At least one and at least two failing rows and columns, clean and single
Dec 3      Correction of the bit at the failing row and column, output registers
=========  ===========================================================================

The longest XOR tree in one stage is a 64-input column check (six levels).
A flit whose syndrome is not clean or single is flagged uncorrectable, and
its payload is the received payload without correction.

4 Lane maps and steering
========================

While the plane is down (``tx_valid_i`` low for the transmit map,
``lane_rx_valid_i`` low for the receive map), each map follows its init
input. Once the plane is up, only the handshake of section 7 changes a map.

The transmitter places column c on lane c and, when the map has
``spare_used`` set, also on lane 17 through a 17:1 mux. The column stays on
its own lane as well until the change is acknowledged, after which that lane
is released and carries its check pattern. The receiver takes column c from
lane 17 when the receive map spares it and from lane c otherwise, so each
column needs one 2:1 mux.

A physical lane that carries no column carries its check pattern, which is
the base word 0x3C5A96F0E1A50F69 rotated left by the lane number (bit i is
UI i). The word has 32 ones, runs of one to four equal bits and transitions
in every flit. Neither training marker (0xC5A3, 0x3A5C) appears in it at any
bit offset, so a lane that carries it never forms a training block. Every
lane carries its pattern while ``tx_valid_i`` is low.

5 Raw-copy compare
==================

A lane that drops every one it carries makes an even number of flips in its
column, because every column of a coded flit has even weight. Its column
check therefore passes and only rows fail. The same holds for a transition
fault under repeated column data. The raw-copy compare finds such lanes.

When a flit fails decode, rows 4 to 62 of its received code word (after the
column select) are kept with the value of ``exp_seq_i`` in the cycle the flit
is presented on ``rx_valid_o``. The next flit that decodes clean or
corrected with that sequence number (``seqd`` set) has its rows 4 to 62
kept as the clean copy. When ``dlv_valid_i`` arrives with ``dlv_seq_i``
equal to the kept number, the two copies are compared column by column and
the raw copy is dropped. Rows 4 to 62 hold slot bits only, which are the
same on every transmission of a flit.

If one or two columns differ, their lanes are counted by the detector. A
comparison with more than two differing columns is discarded, because the
failed flit was then another flit (for example an idle flit sent while that
number was expected) and not the same flit with a lane fault.

6 Statistical detector
======================

Each physical lane has an 8-bit saturating counter. For every decoded flit
the lanes of the failing columns of ``col_err_o`` are counted (greedy
localization), and each lane found by the raw-copy compare is counted once
more. A window counter counts decoded flits. When it reaches
``cfg_window_i`` the counters are cleared, and every lane whose counter was
at or past ``cfg_threshold_i`` (and not zero) is a suspect. The suspect with
the highest count (the lower lane number on a tie) is chosen by a comparison
tree with one registered level per cycle, six cycles after the window end.
A window of zero turns the detector off. The counters and the window hold
while a lane change is in progress.

7 Lane changes and isolation check
==================================

Every change of lane map is agreed through the lane-management codes of the
interface specification (section 4.6). The receive side of the unit asks
and the transmit side of the peer's unit answers. The steps are listed in
the table below.

====  ==========================  =========================================================
Step  Side                        Action
====  ==========================  =========================================================
1     Receiver                    Sends LC_SPARE(c) for the suspect column c, or LC_UNSPARE
2     Transmitter                 Sends LC_GO. The first sequenced flit sent with GO is
                                  S-1, and every flit numbered after S-1 (sequenced or
                                  idle) uses the new map
3     Receiver                    Takes the new map when it delivers a flit with GO, and
                                  sends LC_ACK
4     Transmitter                 Takes the new map for every flit on LC_ACK, releases the
                                  spared lane to its check pattern and stops GO
5     Receiver                    Leaves LC_ACK on the first delivered flit without GO
====  ==========================  =========================================================

A replay can send a flit numbered before S-1 with GO, and the receiver then
switches on that flit. The transmitter therefore moves S-1 back to the
lowest number it has sent with GO. Flits that reach the receiver under the
other map fail decode and are replayed by link retry.

Only one code is sent at a time. LC_ACK goes first, then LC_GO, then the
receiver's request. A request is started only while the transmit side is
idle.

After a change to the spare, the receiver checks the released lane against
its check pattern on every decoded flit. The first 16 flits are skipped,
because they can have left the transmitter before it released the lane. An
error confirms the lane, which pulses ``lane_fault_o`` with its number and
leaves the column on the spare. A clean run of ``cfg_check_len_i`` flits
returns the column to its lane with LC_UNSPARE.

8 Verification
==============

The unit testbench (dv/lane, ``make test-lane``, seeds 1 to 3) loops the
transmitter back into the receiver and checks against a reference model of
the code written in the testbench. It runs the following cases:

* random payloads under the straight map and with columns 0, 7 and 16 on the
  spare, with zero, one, two, three and three to eight random flips per flit,
  checking the encoder output, flags, payload and ``col_err_o`` against the
  model,
* four flips on the corners of a rectangle, which the code cannot see,
* a reset in mid-traffic, with a flit in the first cycle after reset,
* a lane that drops every one it carries, active on 1% of flits, which must
  be moved to the spare and confirmed without its column check ever failing,
* a transition fault on 1% of flits under repeated slot data,
* a fault that stops once its column is on the spare, which must return to
  its lane after a clean check.

A stand-in for link retry in the testbench replays with go-back-N and
accepts a flit only if it equals the flit sent. Every flit that passes the
code check under a one-lane fault must be intact.

The outcomes of the random flips on seed 1 of ``make test-lane`` are listed
in the table below. Three flips can be miscorrected, as the product code
allows, and the CRC then rejects the flit. Four flips on a rectangle give a
clean syndrome.

======  =======  ===============  ===============  ===========
Flips   Flits    Uncorrectable    Miscorrected     Clean
======  =======  ===============  ===============  ===========
1       2,981    0                0                0
2       1,748    1,748            0                0
3       1,181    1,175            6                0
4       306      305              0                1 (rectangle)
5 to 8  1,217    1,217            0                0
======  =======  ===============  ===============  ===========

The code proofs (``make formal-pc``) run at full flit size with the ABC
bounded model checker. The encoder task proves that each code word carries
the payload, the row parities, the column parities and u (the XOR of all
1008 payload bits) as section 4.2 of the interface specification defines
them. The decoder task proves, for any 64 by 17 word whose rows and columns
are all even and any one or two distinct flipped bits, that a single flip is
corrected to the original word, that a double is flagged uncorrectable and
that an unflipped word passes clean. The depths are listed in the table
below. The harnesses hold no state besides the pipelines and take free
inputs in every cycle, so the first checked cycle stands for every later
one. A cover task for each shows that the check is reached.

=========  =======  ====================  =====================================
Task       Depth    First checked cycle   Properties
=========  =======  ====================  =====================================
enc        4        3                     pc_enc_code_word
dec        5        4                     pc_dec_clean, pc_dec_single,
                                          pc_dec_double
=========  =======  ====================  =====================================

The same properties run as concurrent assertions in the unit testbench, on
code words from the reference model, together with an end-to-end check from
encoder through flips to decoder (pc_single_corrected, pc_double_flagged,
pc_clean_passed).

9 Known issues
==============

The open items are listed in the table below.

======================================  =====================================================
Item                                    Reason or state
======================================  =====================================================
Half width, LC_HALF, LC_FULL, framing   Not built. A second suspect while the spare is taken
word                                    is not acted on.
End-to-end code proof                   One proof from encoder through flips to decoder was
                                        not decided (ABC and SMT engines stopped after 10 to
                                        15 minutes). It needs the identity that the XOR of the
                                        column parities equals the XOR of the row parities,
                                        which the SAT engines did not prove in five minutes
                                        even for 8 columns. The proof is therefore split into
                                        the encoder and decoder tasks, and that identity, which
                                        is algebra, is checked in simulation only.
Changes in both directions at once      LC_ACK goes ahead of LC_GO, so a replay of S-1 can
                                        go out without GO. The receiver then never switches
                                        and the plane fails until retraining. Not tested.
Suspect on the spare lane               A fault on lane 17 while it carries a column is not
                                        acted on.
Expected sequence number                The raw copy takes ``exp_seq_i`` in the cycle of
                                        ``rx_valid_o``. If link retry updates it later, the
                                        copy is compared with the wrong flit and discarded by
                                        the two-column rule.
Clean copy                              The last good decode with the kept number is used.
                                        A later copy that decodes but fails its CRC replaces
                                        it until the next delivery.
Bench link partner                      The lane-change tests use a loopback of one unit and a
                                        link retry stand-in, not thc_llr and a second unit.
======================================  =====================================================
