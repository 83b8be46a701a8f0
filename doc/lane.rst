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
logical columns onto the physical lanes under the transmit lane map, either
on 17 of the 18 lanes in one cycle (full width) or on 9 lanes over two
cycles (half width). Its receiver selects the columns from the physical
lanes under the receive lane map, forms the 64 row checks and 17 column
checks, corrects a single flipped bit and flags every other non-zero
syndrome as uncorrectable. Lane health watches the check results, localizes
a faulty lane, moves its column onto the spare and, for a second faulty
lane, takes the plane to half width. Every map change runs the lane-code
handshake of the interface specification (section 5.5).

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
thc_lane_pkg      Check pattern, half-width lane shifts, counter widths
thc_lane_enc      Parity generation, spare and half-width steering, check
                  pattern, framing word
thc_lane_dec      Half-width framing, column select, syndrome,
                  classification, correction
thc_lane_health   Raw-copy compare, per-lane counters, window, suspect
thc_lane_ctl      Lane maps, lane-code handshake, isolation check
================  ==========================================================

2 Ports
=======

The ports are listed in the table below. Widths come from thc_pkg.

==================== ===== ============== =============================================
Port                 Dir   Type           Function
==================== ===== ============== =============================================
tx_valid_i           in    logic          A flit from link retry, every cycle while up
tx_payload_i         in    payload_t      Its payload, control field and CRC filled
tx_ready_o           out   logic          tx_payload_i is taken in this cycle (low in
                                          the second cycle of a half-width flit)
lane_tx_o            out   phy_word_t     Coded, steered physical lanes
lane_rx_i            in    phy_word_t     Physical lanes from training
lane_rx_valid_i      in    logic          lane_rx_i carries flits (plane up)
rx_valid_o           out   logic          A decoded flit, 3 cycles after its last cycle
                                          on lane_rx_i, unless held back during a
                                          change of width (section 8)
rx_payload_o         out   payload_t      Corrected payload
rx_corrected_o       out   logic          A single flip was corrected
rx_uncorrectable_o   out   logic          The code check failed
dlv_valid_i          in    logic          Link retry delivered the flit dlv_seq_i
dlv_seq_i            in    seq_t          Its sequence number
exp_seq_i            in    seq_t          Next sequence number link retry expects
lc_tx_o              out   [5:0]          Lane code for outgoing control fields
lc_rx_valid_i        in    logic          lc_rx_i is the code of a flit that passed its
                                          code and CRC checks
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
lane_fault_idx_o     out   [4:0]          That physical lane (0 to 17)
==================== ===== ============== =============================================

In half width the encoder takes a flit only every second cycle, and
``tx_ready_o`` is low in the cycle between. Link retry holds the offered flit
while it is low. ``tx_ready_o`` depends only on encoder registers, never on
``tx_valid_i``, and it is never low for two cycles in a row. In full width it
is always high.

3 Pipeline
==========

Both directions run at a fixed latency. The transmitter takes two cycles
from ``tx_valid_i`` to the first cycle of the flit on ``lane_tx_o``. The
receiver takes three cycles from the last cycle of a flit on
``lane_rx_i`` (the only cycle in full width, the second in half width) to
``rx_valid_o``, and ``col_err_o``, ``rx_corrected_o`` and
``rx_uncorrectable_o`` come with ``rx_valid_o``. The decoder registers the
receive map, so a new map applies to the lanes one cycle after ``rx_map_o``
changes. During the map hunt of section 8 it uses the other map. The stages are listed in the table below.

=========  ===========================================================================
Stage      Work
=========  ===========================================================================
Enc 1      Row parities of rows 0 to 62, column parities of columns 0 to 15, flit
           map and lane shifts
Enc 2      Overall parity u, spare mux (17:1) or half-width position mux (3:1),
           check pattern on free lanes, framing word
Dec 1      Half-width position mux (3:1) and first-cycle register, column select,
           64 row checks, 17 column checks, check-pattern compare on every lane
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
input. Once the plane is up, only the handshake of section 8 changes a map.

In full width the transmitter places column c on lane c and, when the map
has ``spare_used`` set, also on lane 17 through a 17:1 mux. The column stays
on its own lane as well until the change is acknowledged, after which that
lane is released and carries its check pattern. The receiver takes column c
from lane 17 when the receive map spares it and from lane c otherwise.

In half width position i (0 to 8) is placed on the i-th lane that the map
does not exclude, which is lane i, i+1 or i+2. The lane shift of each
position is worked out from the map in the cycle before it is used, so the
datapath has one 3:1 mux per position in each direction. Positions never
reach past lane 10.

A physical lane that carries no column carries its check pattern, which is
the base word 0x3C5A96F0E1A50F69 rotated left by the lane number (bit i is
UI i). The word has 32 ones, runs of one to four equal bits and transitions
in every flit. Neither training marker (0xC5A3, 0x3A5C) appears in it at any
bit offset, so a lane that carries it never forms a training block. Every
lane carries its pattern while ``tx_valid_i`` is low.

5 Half width
============

A half-width flit takes two cycles on positions 0 to 8 as the interface
specification places them (section 4.7). The first cycle carries columns 0
to 8 and the second columns 9 to 16 with the framing word (``HalfFrameWord``)
at position 8.

The encoder holds its first stage for the second cycle, so the flit map,
the parities and the shifts stay the same for both cycles. ``tx_ready_o`` is
low in that cycle, and link retry keeps the same flit on ``tx_payload_i``
until it is taken. The transmitter keeps its two-cycle rhythm across
replays, because link retry only changes which flit it offers.

The receiver keeps the positions of every cycle for one cycle. In the cycle
it expects to be a second cycle, it joins the kept positions (columns 0 to
8) with the current ones (columns 9 to 16) and decodes the flit. In the
cycle it expects to be a first cycle, a framing word at position 8 makes it
take that cycle as a second cycle instead, which moves its phase. The phase
starts over whenever the receive map is not half width or
``lane_rx_valid_i`` is low. After a switch to half width, and after a slip
of one cycle, the first flit decoded out of phase fails and is replayed,
and the next framing word restores the phase. The framing word itself is
not checked when it arrives in phase. The check pattern of a lane counts as
failed if either cycle of the flit differs from it.

In half width the detector still counts, but no further lane is isolated.

6 Raw-copy compare
==================

A lane that drops every one it carries makes an even number of flips in its
column, because every column of a coded flit has even weight. Its column
check therefore passes and only rows fail. The same holds for a transition
fault under repeated column data. The raw-copy compare finds such lanes.

When a flit fails decode and no raw copy is held, rows 3 to 62 of its
received code word (after the column select) are kept as the raw copy. Its
sequence number is taken from ``exp_seq_i`` DeliverWait (4) cycles after
the flit leaves the decoder. By then link retry has handled every flit
ahead of it, and a replay of the failed flit cannot have been delivered
yet, because it needs a round trip. The bound holds for any link retry that
updates ``exp_seq_i`` and raises ``dlv_valid_i`` within four cycles of
``rx_valid_o`` (thc_llr takes three).

The raw copy is held until the next delivery. Later failing flits do not
replace it, because within a round trip they are mostly flits that link
retry drops anyway, and a replaced copy would never find its pair. At a
fault rate of 2% of flits and a round trip of about 150 flits, a copy that
could be replaced was almost never compared.

The next flit that decodes clean or corrected with the held number
(``seqd`` set) is kept as the clean copy. A clean copy that is not
delivered within four cycles failed its CRC and may be replaced by a later
copy, while a fresh one is kept for its delivery. The first delivery after
the number is known ends the raw copy. If it is the held number and the
clean copy is fresh, the two copies are compared column by column. Another
number means the copy is stale (after a link-down), and it is dropped.

The compare reads the slot bits only, which are the same on every
transmission of a flit: rows 4 to 62 of every column and row 3 of columns 8
to 15. Rows 0 to 2 and the other columns of row 3 hold the control field
and the CRC. If one or two columns differ, their lanes are counted by the
detector. A comparison with more than two differing columns is discarded,
because the failed flit was then another flit (for example an idle flit
sent while that number was expected) and not the same flit with a lane
fault.

7 Statistical detector
======================

Each physical lane has an 8-bit saturating counter. For every decoded flit
the lanes of the failing columns are counted (greedy localization), unless
they are more than two lanes (DetectMaxLanes), and each lane found by the
raw-copy compare is counted once more. One or two faulty lanes cannot fail
columns on three lanes, so bursts and random multi-lane errors are left
out. In half width a lane carries two columns, and a failure in either
counts for it. A window counter counts decoded flits. When it reaches
``cfg_window_i`` the counters are cleared, and every lane whose counter was
at or past ``cfg_threshold_i`` (and not zero) is a suspect. The suspect with
the highest count (the lower lane number on a tie) is chosen by a comparison
tree with one registered level per cycle, six cycles after the window end.
A window of zero turns the detector off. The counters and the window hold
while a lane change is in progress.

8 Lane changes and isolation check
==================================

Every change of lane map is agreed through the lane-management codes of the
interface specification (section 4.6). The receive side of the unit asks
and the transmit side of the peer's unit answers. A suspect is isolated as
listed in the table below, and only while the transmit side is idle.

================================  ==========================================
Receive map                       Request for suspect lane l
================================  ==========================================
Full width, spare free            LC_SPARE(l) for l below 17
Full width, spare taken           LC_HALF(l), for any lane l that carries a
                                  column, lane 17 included
Half width                        None
================================  ==========================================

The steps of a change are listed in the table below.

====  ==========================  =========================================================
Step  Side                        Action
====  ==========================  =========================================================
1     Receiver                    Sends the request in every flit
2     Transmitter                 Sends LC_GO. The first new sequenced flit sent with GO
                                  is S-1, and every flit after S-1 (sequenced or idle)
                                  uses the new map
3     Receiver                    Takes the new map when it delivers a flit with GO, and
                                  sends LC_ACK until it receives a code other than GO
4     Transmitter                 Takes the new map for every flit on LC_ACK, releases the
                                  spared lane to its check pattern and stops GO
5     Receiver                    Starts the isolation check on the first code that is
                                  neither GO nor ACK
====  ==========================  =========================================================

During a spare change the transmitter sends the spared column on both its
lanes in every flit from the request to the LC_ACK, replays included, so
the receiver decodes every flit with either map and the switch point only
matters for a change of width. A flit is after S-1 when its number lies
between S-1 and the next number never sent, because up to 255 flits can be
outstanding. The next number never sent is taken from the first flit of a
link, which restarts the count after a cleared start, and then from new
sequenced flits only. An idle flit carries the next number to be assigned
and can leave ahead of sequenced flits numbered below it, so the seq field
of later idle flits is not used.

One code is sent at a time, LC_ACK first, then LC_GO, then the request. A
flit that would have carried GO then carries LC_ACK, which gives two hazards
that the unit handles as follows.

* A new flit is one whose number has not been sent before. Only a new flit
  can be S-1, because the peer may have delivered an older flit from a copy
  sent without GO. A replay that sends an older flit with GO therefore does
  not move S-1. If the peer delivers that flit and switches early, the
  flits up to S-1 fail under its new map until its LC_ACK arrives, and they
  are then sent again under the new map.
* A transmission of S-1 without GO drops the switch point, and the next new
  flit with GO becomes S-1. An LC_ACK ends the change in either state,
  because the peer has switched.

A receiver that sees GO outside its own request sends LC_ACK again until it
receives a code other than GO, because the transmitter has not seen its
acknowledgement. A request is not started while an LC_ACK is due.

A side sends neither GO nor ACK only when its transmit side is idle, and
its transmit side leaves the change only after it has released the lane for
every flit from then on. The first code that is neither GO nor ACK therefore
proves that every later flit carries the check pattern on the isolated lane,
whatever the round trip. The receiver then skips 16 flits more and checks
the isolated lane (the spared column's lane, or ``half_bad``) against its
check pattern on every decoded flit. Pattern errors on at least
``cfg_check_len_i``/256 flits (CheckHitShift, at least one) confirm the
lane, which pulses ``lane_fault_o`` with its number and keeps it isolated. A
run of ``cfg_check_len_i`` flits with fewer errors returns the lane with
LC_UNSPARE from the spare or LC_FULL from half width. With the default
length of 2048 the threshold is 8 flits, against 20.5 on average for a
fault on 1% of flits, and random single-bit flips on one flit in 1,000 on
the lane give 2 on average.

During a change of width two more rules apply, given in the interface
specification (section 5.5) and listed in the table below. Failing flits
are held back from the request until the code that ends RX_SETTLE, and the
map hunt runs from the switch until that code.

=========================  =====================================================
Rule                       Implementation
=========================  =====================================================
Failing flits held back    ``rx_valid_o`` stays low for a flit that fails decode,
                           except the 1st, 33rd, 65th and so on of a run of
                           failing flits (DropRun 32)
Other map after a switch   ``hunt_q`` turns the decoder to the map before the
                           switch, and back, after every HuntRun (16) failing
                           flits in a row, until RX_SETTLE ends
=========================  =====================================================

The decoder also tries the other map while RX_REQ waits for GO of a spare
change, here the requested map, which decodes once the peer drives the
column on both lanes. A lane that corrupts every flit is spared in this way
when the link stays up.

The held-back flits keep a run of flits under the other map from reaching
UNDEC_LIMIT in link retry, and the first one still gives the NAK. The map
hunt ends the deadlock in which both directions switch on a replayed GO
flit older than S-1 at once. Each receiver then decodes nothing from its
peer, whose transmitter waits for an ACK that is sent under the map the
receiver has left.

9 Verification
==============

The unit testbench (dv/lane, ``make test-lane``, seeds 1 to 3) loops the
transmitter back into the receiver and checks against a reference model of
the code written in the testbench, with its own placement of half-width
positions from the interface specification. Its cases are listed in the
table below.

=========================================  ==================================================
Case                                       Checks
=========================================  ==================================================
Random flits, straight map, columns 0, 7   Every lane of every cycle against the model,
and 16 on the spare, four half-width maps  flags, payload and ``col_err_o``, with 0 to 8
(half_bad 3, 17, 8, 0)                     random flips per flit
Rectangle of four flips                    Passes clean, as the code allows
Reset in mid-traffic                       Outputs quiet in reset, flit in the first cycle
Flip-ones lane 5, 1%                       Spared and confirmed, column check never fails
Transition lane 12, 1%, repeated data      Spared and confirmed
Transient flip-ones lane 9, 5%             Spared, clean check, returned to its lane
Two lanes, flip-ones 3 and transition 11   Both confirmed, half width, both lanes isolated
Lane 17 while it carries column 4          LC_HALF(17), lane 17 confirmed
Transient lane 7 with column 2 spared      Half width, clean check, LC_FULL, full width
Lane 7 with column 2 spared, flit after    Replay within 40 cycles, 1000 flits delivered
S-1 corrupted (DR-8)                       after the switch, lane 7 confirmed. Run again,
                                           up to four times, while an early switch keeps
                                           the corruption from landing
Half width with 1% corrupted flits and a   Every slip realigned by the framing word,
one-cycle slip every 397 cycles            delivery goes on
=========================================  ==================================================

A stand-in for link retry in the testbench replays with go-back-N from the
oldest unacknowledged flit, with acks 24 cycles late, and accepts a flit only
if it equals a flit that was sent. Lane codes of delivered flits come through
the loopback, and in other cycles the codes of a clean reverse direction
arrive with the loopback delay (8 cycles). Every flit that passes the code
check under a one-lane fault in full width must be intact. Under two faulty
lanes and in half width a lane fault can be miscorrected, which the CRC
rejects, so those flits are counted and not failed. After each fault case the
plane must deliver at least 800 flits in 2000 cycles (400 in half width).

In the loopback the receive and transmit sides of the unit always run the
same change. A second testbench in dv/lane (tb_lane_pair, run by the same
target) therefore connects two units back to back, each direction with its
own stand-in and faults, so that changes in the two directions overlap. Its
cases are listed in the table below.

=========================================  ==================================================
Case                                       Checks
=========================================  ==================================================
Flip-ones lane 4 one way, transition       Both spared and confirmed, maps of each
lane 9 the other                           direction equal at both ends
Two lanes each way (2 and 13, 6 and 16)    All four confirmed, half width both ways. On
                                           seed 2 both receivers switch early at once
The same two lanes each way (5 and 10)     As above, with the changes nearly in step
Column 2 spared, both detectors forced to  S-1 of unit A lost until A owes an ACK, then
name lane 4 in one cycle                   sent with LC_ACK. Both directions go to half
                                           width and come back to full width
Transient lane 7 each way, channels of 96  Spared, clean check, returned, no lane
cycles each way                            confirmed, with a lane-code round trip of
                                           about 200 cycles
=========================================  ==================================================

With the map hunt of section 8 removed, seed 2 of the two-lane case stops
delivering in both directions and ends at the watchdog, each transmitter
waiting for an ACK that the other cannot decode.

The same testbench runs the single-lane sweep (``make test-lane-sweep``,
not part of ``make test``). It puts one faulty lane in one direction, for
each of the 17 code lanes, with the detector at the interface defaults
(window 4096, threshold 4, check length 2048). The lane must be on the
spare within 65,536 flits on the wire and be confirmed, no flit that passes
the code check may differ from one that was sent, and the plane must then
deliver 800 flits in 2000 cycles. The results are listed in the table
below. A flip-ones lane on every flit leaves no clean copy to compare, and
the link drops to training, which moves the lane to the spare (the ones100
runs of the link testbench).

==============================  =======  =====================================
Fault                           Lanes    Flits until on the spare
==============================  =======  =====================================
Flip-ones, 1% of flits          17       4,124 to 4,153
Transition, 1% of flits         17       4,124 to 4,153
Transition, every flit          17       4,172
==============================  =======  =====================================

Both testbenches end a run at the first watchdog, because every later case
would only wait for its own watchdog as well. Each direction has a progress
watchdog, which fires when no flit has been delivered for twice
``cfg_window_i`` plus 2,048 cycles while flits are offered. The longest
legitimate pause is a lane that fails every flit. Nothing is delivered until
the detector names the lane at the end of a window and the spare change
decodes, which takes one window of decoded flits (two cycles each in half
width) and a lane-code round trip. Isolation checks, replays, the map hunt
and changes of width pause delivery for a few hundred cycles at most, and
these benches run no training. The limits and the longest pauses measured
on seeds 1 to 3 of ``make test-lane`` and on ``make test-lane-sweep`` are
listed in the table below, in cycles (seeds 4 to 11 gave no longer pause).

===================================  ========  ============  =======================
Cases                                Window    Limit         Longest pause
===================================  ========  ============  =======================
tb_lane fault cases                  1,024     4,096         200 (transient lane 9)
tb_lane half-width framing           off       2,048         266
tb_lane_pair cases                   1,024     4,096         422 (forced case)
Sweep, 1% of flits                   4,096     10,240        70
Sweep, transition on every flit      4,096     10,240        4,171
===================================  ========  ============  =======================

Every case also keeps its total budget (400,000 cycles in tb_lane, 200,000
in tb_lane_pair). In the single-lane cases of tb_lane that start with the
spare free (flip-ones lane 5, transition lane 12), the lane must be on the
spare within 65,536 flits on the wire, as target 3 requires. While it is on
the spare and not yet confirmed, the isolation check must end within
``cfg_check_len_i`` + 16 + 2,048 cycles, which leaves the same margin for
the lane-code round trip.

The one-line mutants of the unit (deliberate test bugs, each applied to a
copy of the tree) run in ``make mutants`` against ``make test-lane``. The
whole target takes about 30 s, so no shorter test is used. m25 is proved
equivalent by ``make formal-equiv-lane``, and the check that kills each of
the others on seed 1 is listed in the table below.

======  ===============  ==============================  ========================================
Row     Module           Effect of the change            Failing check
======  ===============  ==============================  ========================================
m04     thc_lane_ctl     The isolation check counts      Flip-ones lane 5, isolation check
                         only cycles without a decoded   undecided past its bound
                         flit
m08     thc_lane_enc     Half-width positions reach      Encoder lanes against the model in the
                         wrong lanes                     half-width code cases
m14     thc_lane_health  The compare result register     Flip-ones lane 5 not on the spare
                         never loads                     within 65,536 flits
m15     thc_lane_health  The wait for the raw copy's     As m14
                         number never counts down, so
                         no copy is compared
m21     thc_lane_health  Every column counts for every   As m14
                         lane, so every flit has too
                         many lanes for the syndrome
                         count and a compare counts
                         all lanes
======  ===============  ==============================  ========================================

The six lane rows alone (``make mutants`` with thc_lane the only unit in
its list) took 163 s and 189 s in two runs, of which the proof of m25 took
37 s to 45 s.

The link testbench (dv/link, ``make test-link``) runs thc_train, thc_lane
and thc_llr on both sides of one plane. It compares ``lane_tx_o`` with a
product code computed in the testbench from each flit that ``tx_ready_o``
shows taken. In full width the straight map and a spare map held from
power-up are read, and in half width both cycles are read with position i
on the i-th lane that the map leaves in use and the framing word at
position 8 of the second cycle. A flit is skipped while a change of map may
apply to it, which is when it carries LC_GO or LC_ACK in half width or with
the spare in use, or when the transmit map differs between the cycle it is
taken and the cycle it leaves. A run that takes more than 100 flits in half width in one direction
and checks none of them fails. With the half-width lane shift moved by one lane (on a copy of
thc_lane_pkg, a deliberate test bug), the heavy run of seed 4 reports the
first half-width flit as wrong.

The lane-health runs of the link testbench are listed in the table below.
Every run also checks each delivered flit against the flit accepted, with
the CRC from zlib.

==========================  ========================================================
Run                         Checks
==========================  ========================================================
ones1, trans1 (lanes 0, 7,  Fault on 1% of flits on the spare within 65,536 flits
16), trans                  and confirmed
ones100                     Flip-ones on every flit, plane down, lane moved to the
                            spare by training
masked, masked_rows (lanes  Transition fault that leaves its column check even,
9, 3, 12, 8, 15, 16)        under repeated slot data, on the spare within 65,536
                            flits
noise (seeds 44, 45)        Single flips on 18,000 ppm of flits over 18 lanes both
                            ways (one in 1,000 per lane) for 150,000 flits: lanes
                            isolated and returned, none confirmed, full width
width_s1                    Change to half width with S-1 and three flits after it
                            corrupted: no link-down, no flit lost
width_ack                   Return to full width with the acks of b stopped past
                            the ack time-out, so a replays flits up to S-1 in half
                            width: no link-down, no flit lost
width_turns                 Eight changes under 70% traffic, half width without
                            lanes 9, 5, 14 and 1 in turn and back to full width:
                            every flit a sends is checked against the map of a
                            model of the handshake (flits up to S-1 under the old
                            map, later and idle flits under the new map, the
                            width of each flit on the wire), no link-down
width_resume                Change to half width requested 0 to 84 cycles into a
                            resumed link that replays 254 undelivered flits:
                            every flit's map against S-1 from a count of
                            never-sent numbers kept across the resume, replays
                            with LC_GO under the old map, the lane outputs
                            against the code under that map, no link-down,
                            every flit once
width_kill                  The a to b direction dies (noise) once b has started
                            a change to half width: b's link-down within
                            2 x 32 x UNDEC_LIMIT + 256 cycles, at least 32 flits
                            held back, every flit once after the retrain
twolane (seeds 1001 to      Two faulty lanes of random kinds on 1% of flits each:
1010)                       both localized and half width, then every flit
                            delivered
==========================  ========================================================

On the design before the held-back flits were added, width_s1 and width_ack
both took the plane down (71 undecodable flits in a row in width_s1).
``make target3`` runs the two-lane case on 1,000 seeds (1001 to 2000) and
prints each miss with its seed, lanes and fault kinds. All 1,000 cases ended
with both lanes localized and the plane in half width.

The forced case drives the detector outputs of both units with ``force`` for
one cycle, and it reproduces the hazard of two changes at once. With the rule
that drops the switch point removed (on a copy of thc_lane_ctl, a deliberate
test bug), the direction from A stops delivering and the case ends at the
watchdog.

The outcomes of the random flips on seed 1 of ``make test-lane`` are listed
in the table below. Three flips can be miscorrected, as the product code
allows, and the CRC then rejects the flit. Four flips on a rectangle give a
clean syndrome.

======  =======  ===============  ===============  ===========
Flips   Flits    Uncorrectable    Miscorrected     Clean
======  =======  ===============  ===============  ===========
1       3,768    0                0                0
2       2,459    2,459            0                0
3       1,610    1,599            11               0
4       398      397              0                1 (rectangle)
5 to 8  1,628    1,628            0                0
======  =======  ===============  ===============  ===========

The code proofs (``make formal-pc``) run at full flit size with the ABC
bounded model checker. The encoder task proves that each code word carries
the payload, the row parities, the column parities and u (the XOR of all
1008 payload bits) as section 4.2 of the interface specification defines
them. The decoder task proves, for any 64 by 17 word whose rows and columns
are all even and any one or two distinct flipped bits, that a single flip is
corrected to the original word, that a double is flagged uncorrectable and
that an unflipped word passes clean. Both run on the straight map. The
depths are listed in the table below. The harnesses hold no state besides
the pipelines and take free inputs in every cycle, so the first checked
cycle stands for every later one. A cover task for each shows that the
check is reached.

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

Synthesis of thc_lane alone (``make synth SYN_TOP=thc_lane``) meets the
480 MHz clock at the slow corner. Its worst setup slack is 158 ps with an
ideal clock and 9.8 ps by the layout estimate, on the decoder's column
select and column check, with 34,206 cells.

10 Known issues
===============

The open items are listed in the table below.

======================================  =====================================================
Item                                    Reason or state
======================================  =====================================================
Random errors above one flit in 1,000   The heavy case of the link testbench (3% of flits
per lane                                with three flips, 1% of flits dropped) confirms
                                        lanes that have no fault, and seeds 4 and 5 end
                                        in half width in one or both directions. Every
                                        flit is still delivered exactly once.
Fault on every flit                     A flip-ones lane on every flit leaves no clean
                                        copy, so the unit alone does not localize it.
                                        The link goes down and training moves the lane
                                        to the spare. A transition fault on every flit is
                                        a lane one UI late, which block lock takes as a
                                        bit offset after the retrain, so the lane stays
                                        in use and runs clean (trans100 of the link
                                        testbench). Without training (lane testbench) it
                                        is moved to the spare.
Dead link during a change of width      Failing flits reach link retry only one in
                                        DropRun, so UNDEC_LIMIT takes 32 times as many
                                        flits from the request of a change of width to
                                        its end. In width_kill (seed 48) b went down
                                        2,030 cycles after the kill, against 320 on a
                                        running link.
End-to-end code proof                   One proof from encoder through flips to decoder was
                                        not decided (ABC and SMT engines stopped after 10 to
                                        15 minutes). It needs the identity that the XOR of the
                                        column parities equals the XOR of the row parities,
                                        which the SAT engines did not prove in five minutes
                                        even for 8 columns. The proof is therefore split into
                                        the encoder and decoder tasks, and that identity, which
                                        is algebra, is checked in simulation only. The proofs
                                        do not cover half-width steering.
Column 8 equal to the framing word      A flit whose column 8 equals the framing word moves
                                        the receive phase, and the flits around it are
                                        replayed. The framing word is not checked when it
                                        arrives in phase.
Isolation check start                   With the check started on any code other than GO (a
                                        copy of thc_lane_ctl, a deliberate test bug), only
                                        seed 2 of the 96-cycle case fails (lane 7 confirmed
                                        falsely). Seeds 1 and 3 pass.
Bench link partner                      The lane-change tests use link retry stand-ins, not
                                        thc_llr. The early-switch path (an ACK while waiting
                                        for GO) was reached in the loopback on some seeds
                                        only and has no directed case.
======================================  =====================================================
