.. ============================================================================
.. llr.rst : link-level retry unit
.. ============================================================================

==========================
Link-level retry (thc_llr)
==========================

1 Design
========

One thc_llr runs on each plane between pack and unpack on one side and
thc_lane on the other. Its transmitter numbers every sequenced flit that pack
offers, keeps the slots in a 256-flit replay RAM and sends a flit to thc_lane
in every cycle while the plane is up, idle when there is nothing to send. A
flit that thc_lane does not take in a cycle is held until it is. Its
receiver checks the CRC of each flit that thc_lane decoded, delivers the
sequenced flits in order and returns the cumulative ack, the NAK flag and the
lane code in the control field of every flit of the reverse direction. Lost
or damaged flits are recovered by go-back-N replay. When a plane fails over,
the units of the two planes pass the failed plane's unacknowledged flits to
each other as a tunnel (section 10).

The unit runs on ``clk_i`` and is reset by ``rst_ni`` (asynchronous, active
low). Its modules are listed in the table below.

=============== ===========================================================
Module          Contents
=============== ===========================================================
thc_llr         Port types of thc_pkg around the core
thc_llr_core    Link state, link-down and retrain, sized by parameters
thc_llr_tx      Window, replay control, replay RAM, carried tunnel items
thc_llr_tx_pipe Transmit stages 1 to 4: slot select, idle fill, CRC insertion
thc_llr_tsrc    Tunnel source: replay RAM reads, tunnel header, prefetch
thc_llr_rx      CRC check, delivery, NAK, undecodable run, tunnel sink
thc_crc32       Pipelined CRC-32 over a wide message (rtl/common)
=============== ===========================================================

The sizes are parameters of thc_llr_core so that the proof of section 9 can
run at small sizes. thc_llr sets them to the values in the table below.

=============== ======= ====================================================
Parameter       Value   Meaning
=============== ======= ====================================================
SeqW            8       Sequence number width
SlotW           952     Slot bits of a flit
ReplayDepth     256     Replay RAM depth, a power of two
MaxOutstanding  255     Flits sent and not acknowledged, at most
TimerW          16      Ack timer width
LimitW          8       Replay and undecodable count width
LaneCodeW       6       Lane code width
CrcChunks       14      Chunks of the slot bits in the first CRC stage
=============== ======= ====================================================

2 Ports
=======

The ports are listed in the table below.

==================== ====== ============= ====================================================
Port                 Dir    Type          Function
==================== ====== ============= ====================================================
tx_valid_i           in     logic         Pack offers a sequenced flit
tx_slots_i           in     slots_t       Its slots
tx_ready_o           out    logic         The flit is taken in this cycle
tx_valid_o           out    logic         A flit to thc_lane, every cycle while up
tx_payload_o         out    payload_t     Flit with control field and CRC
tx_ready_i           in     logic         thc_lane takes ``tx_payload_o`` in this cycle
lc_tx_i              in     [5:0]         Lane code for the next transmitted flit
rx_valid_i           in     logic         A decoded flit from thc_lane
rx_payload_i         in     payload_t     Its payload after correction
rx_corrected_i       in     logic         A single flipped bit of it was corrected
rx_uncorrectable_i   in     logic         Its code check failed
dlv_valid_o          out    logic         A flit is delivered, exactly once and in order
dlv_slots_o          out    slots_t       Its slots
dlv_seq_o            out    seq_t         Its sequence number
exp_seq_o            out    seq_t         Next expected sequence number
lc_rx_valid_o        out    logic         ``lc_rx_o`` holds the code of a flit that passed
lc_rx_o              out    [5:0]         Lane code of that flit
up_i                 in     logic         Plane up from thc_train
resume_i             in     logic         Both sides kept, taken when ``up_i`` rises
clear_i              in     logic         Clear link retry while the link is stopped (peer
                                          lost, section 7), default low
peer_last_good_i     in     seq_t         Peer's last good sequence number of this plane
link_down_o          out    logic         Pulse: the link went down
down_cause_o         out    down_cause_e  Cause of the link-down, with ``link_down_o``
retrain_o            out    logic         Pulse: retrain the plane
last_good_o          out    seq_t         Last sequence number delivered in order
cfg_ack_timeout_i    in     [15:0]        Ack timeout in cycles (default 512)
cfg_replay_limit_i   in     [7:0]         Replay limit (default 8)
cfg_undec_limit_i    in     [7:0]         Undecodable run limit (default 64)
cnt_tx_flit_o        out    logic         Pulse: a new sequenced flit was taken
cnt_rx_flit_o        out    logic         Pulse: a flit was delivered
cnt_replay_o         out    logic         Pulse: a replay started
cnt_nak_o            out    logic         Pulse: a NAK was sent
cnt_corrected_o      out    logic         Pulse: a corrected flit passed its CRC
idle_o               out    logic         No flit is unacknowledged
==================== ====== ============= ====================================================

The ports of the plane handoff (section 10) are listed in the table below.
Their inputs default to inactive, so a unit without a second plane, as in the
link bench, can leave them open.

==================== ====== ============= ====================================================
Port                 Dir    Type          Function
==================== ====== ============= ====================================================
dlv_wire_o           out    logic         An in-order flit from the wire, tunnel header and
                                          flits for the other plane included (lane unit)
freeze_i             in     logic         The receiver delivers nothing more from the wire
park_i               in     logic         A plane that is down takes pack's pending flit
                                          into its replay RAM (section 10.2), default low
tunnel_valid_i       in     logic         Tunnel this plane's flits over the other plane,
                                          held until ``tunnel_done_o``
tunnel_from_i        in     seq_t         The peer's last good number of this plane
tunnel_done_o        out    logic         Pulse: the last tunnel item was taken by the survivor
tunnel_high_o        out    seq_t         Plane sequence number of the last tunneled flit
                                          taken, ``tunnel_from_i`` after the header alone
tunnel_out_valid_o   out    logic         Tunnel item to the survivor's transmitter
tunnel_out_slots_o   out    slots_t       Its slots
tunnel_out_ready_i   in     logic         The survivor takes the item in this cycle
tunnel_in_hold_i     in     logic         The other plane tunnels over this one, pack is held
tunnel_in_valid_i    in     logic         Tunnel item from the other plane
tunnel_in_slots_i    in     slots_t       Its slots
tunnel_in_ready_o    out    logic         The item is taken in this cycle
sink_o               out    tunnel_flit_t Flit of the other plane found in this plane's stream
tunnel_rx_i          in     tunnel_flit_t Tunneled flit of this plane, from the other plane
==================== ====== ============= ====================================================

3 Transmitter
=============

The transmitter is a four-stage pipeline that takes one flit source per
cycle: a new flit from pack, a flit read back from the replay RAM, or an idle
flit. It runs from reset, so ``tx_valid_o`` is high in every cycle in which
``up_i`` is high, the first one included.

============ ===============================================================
Stage        Work
============ ===============================================================
0            Select the source. A new flit is written to the RAM at its
             sequence number, a replayed flit is read from it.
1            Slots from the RAM or from the stage register, into a register.
2            First CRC stage over the slots.
3            Control field from the current ack, NAK and lane code, idle fill.
             CRC fold and output register.
============ ===============================================================

A flit taken in cycle t leaves on ``tx_payload_o`` in cycle t+4, later by
one cycle for every cycle that ``tx_ready_i`` holds the pipeline. Stage 1
has a register of its own because the RAM wrapper's hold select and the
source select both fan out to all 952 slot bits, which does not fit in front
of the CRC tree in one cycle. The lane code on ``lc_tx_i`` and the
receiver's last good sequence number in cycle c go into the flit that leaves
in cycle c+1, so the ack is never older than one cycle in full width.

``tx_ready_o`` is high when the plane is up and running, no replay is in
progress or about to start, fewer than MaxOutstanding - 1 flits are
unacknowledged and ``tx_ready_i`` is high. Apart from ``tx_ready_i``, which
thc_lane drives from its own registers, it comes from a register and does
not depend on ``tx_valid_i``. Since a new flit is written and a replayed flit is read in
different cycles, the replay RAM is single-port (thc_ram_1p, 256 x 952, read
data one cycle after the address).

An idle flit has seqd clear, the next sequence number to be assigned in its
seq field, and the LFSR fill of the interface specification in its slots.
The fill is formed in stage 3, because a flit composed there may be the first
one sent after ``up_i`` rises. The LFSR register holds the fill of the last
idle flit sent, and the flit in the output register counts as soon as it
leaves, so the LFSR steps once per idle flit sent and never for a flit
composed while ``up_i`` is low.

In half width thc_lane takes a flit every second cycle and holds
``tx_ready_i`` low in the cycle between. While ``tx_ready_i`` is low and
``up_i`` is high, the whole pipeline holds: the output flit with its control
field and CRC, the three stages behind it, the replay pointer and the RAM
read, and nothing is taken from pack. A held flit counts as sent only in the
cycle it is taken, for the NAK flag and the idle fill alike. Its ack and lane
code are those of the cycle it was composed in, so they can be one cycle
older than in full width. The CRC's first stage runs without an enable, so
it is fed the stage 2 slots that will be in the stage register next cycle,
which are the held ones during a hold. While ``up_i`` is low the pipeline
moves on whatever ``tx_ready_i`` says, so a flit held across a link-down is
composed again with the ack of the new link. Without this, the proof of
section 9 found a resumed peer accepting a stale ack that had wrapped into
its window.

The flit composed while ``up_i`` is low is the first one of the next link,
so it is composed for the start that ``resume_i`` announces. For a link that
starts empty, it and the flit composed in the cycle of the rising edge carry
seq 0 and ack 0xFF, and the first idle fill is the seed. For a resumed link
they carry the kept ack and next sequence number, and the fill continues from
the last idle flit sent, or starts at the seed if ``clear_i`` has cleared the
link since its last start (section 7). No NAK is sent before the link runs. After a
link-down the unit keeps sending its last ack, because a cleared ack would
acknowledge flits that were never delivered.

4 CRC
=====

The CRC of a fixed-length message is affine in the message bits, so each bit
of zlib's result is a constant XOR a parity of a fixed subset of the message
bits. thc_crc32 computes, at elaboration, the contribution of each of the 976
message bits by clocking a single one through the zero bits that follow it,
and the constant from the all-ones preset. No table is generated outside
the RTL.

The message is split in two. The early part (the 952 slot bits) is cut into
14 chunks of 68 bits, and the 32 partial parities of each chunk are
registered, a tree of seven XOR levels. In the next cycle each result bit is
one balanced parity of the 14 registered partials and the masked bits of the
late part (the 24-bit control field).

For an idle flit the early part is the 32-bit LFSR word repeated, so its
contribution is a fixed 32 x 32 matrix applied to the LFSR value. thc_crc32
takes that word on a fill input in the fold stage and then ignores the
registered partials. With the fill the fold has 70 inputs, seven XOR levels.

The transmitter therefore needs the control field only in its last stage.
The ack, NAK flag and lane code change from one transmission of a flit to the
next, and the CRC is regenerated on every transmission, replays included, without
a second pass over the slots. The receiver uses the same module with the
received slots as the early part and the registered control field as the late
part, and compares the result with the crc field.

5 Receiver
==========

The receiver is a three-stage pipeline. Stage 1 registers the flit and the
slot partials, stage 2 compares the CRC, and stage 3 decides and registers
the outputs. A flit on ``rx_valid_i`` in cycle t is delivered on
``dlv_valid_o`` in cycle t+3. ``lc_rx_valid_o`` and ``dlv_valid_o`` are
aligned.

A flit is good when ``rx_uncorrectable_i`` is low and its CRC matches. The
receiver acts on each flit as listed in the table below. A good flit that
arrived with ``rx_corrected_i`` set also pulses ``cnt_corrected_o``, aligned
with ``lc_rx_valid_o``. A flit that thc_lane corrected but that fails its CRC
was miscorrected, so it is not counted.

================================= ==========================================
Flit                              Action
================================= ==========================================
Code or CRC check fails           Not delivered. NAK if one is armed.
Good, sequenced, expected seq     Delivered. Ack, NAK and lane code used.
Good, sequenced, other seq        Dropped silently. Ack, NAK and lane code used.
Good, idle                        Ack, NAK and lane code used.
================================= ==========================================

The NAK is armed after reset, at link start and by each in-order delivery,
and is disarmed when a NAK is sent, so one error episode gives one NAK. A NAK
is the nak bit in one transmitted flit, which is on ``tx_payload_o`` five
cycles after the failed flit was on ``rx_valid_i``. If it is lost, or the
replay it caused fails again, the ack timeout of the peer's transmitter starts
the next replay. ``lc_rx_valid_o`` is high
for every good flit, delivered or not, so a lane code that must act only on a
delivered flit (LC_GO) has to be qualified with ``dlv_valid_o``.

6 Replay
========

An ack is taken when it lies in the window of unacknowledged flits, and an
ack outside it is ignored. A replay starts on a received NAK, or when
cfg_ack_timeout_i cycles pass without ack progress while flits are
outstanding. It is not started when nothing is outstanding. The replay reads
the RAM from the oldest unacknowledged flit up to the last flit sent, one per
cycle, and new flits wait until it ends. A NAK or timeout during a replay
restarts it from the oldest unacknowledged flit.

The replay decision uses the registered window, which keeps the ack compare
off the control path. A replay that starts in the cycle of an ack can resend
flits that the ack has just covered, and the receiver drops them as
duplicates. The ack timer is cleared by ack progress, by a replay start and
while nothing is outstanding. It keeps counting during a replay.

The timing of a replay after a NAK is listed in the table below, counted from
the cycle in which the flit with the NAK is on ``rx_valid_i``.

========================================== ======
Event                                      Cycle
========================================== ======
NAK decoded by the receiver                2
Replay state set, first RAM read           4
First replayed flit on ``tx_payload_o``    8
========================================== ======

A silent loss (a flit that thc_lane never presents) is followed by flits
that the receiver drops as unexpected, so only the ack timeout recovers it.

7 Link state and link-down
==========================

The core starts a link on the rising edge of ``up_i`` and samples
``resume_i`` in that cycle. The two kinds of start are listed below.

============ =================================================================
resume_i     Link start
============ =================================================================
0            Both directions are cleared: sequence numbers from 0, an empty
             window, ack 0xFF and the idle fill from the seed.
1            Sequence numbers, the replay RAM, the receiver's expected and
             last good sequence numbers and the LFSR are kept.
             ``peer_last_good_i`` is taken as an ack if it lies in the
             window, and a replay of the flits after it starts at once.
============ =================================================================

Both kinds arm the NAK, clear the NAK flag to send and clear the ack timer,
the replay count and the undecodable run. The resume replay is not counted
on ``cnt_replay_o``. ``resume_i`` must be stable from the cycle before the
edge to the edge, because the flit composed before the edge depends on it.
The peer resumes from this side's ``last_good_o`` as its training blocks
carried it. While the plane is down the receiver changes ``last_good_o``
only with tunneled flits (section 10.3), and the peer's transmitter sends no
sequenced flit of the plane until its tunnel has ended and every item is
acknowledged on the carrier (section 10.2). Its resume replay, which starts
after that value, then repeats the flits that the receiver took through the
tunnel, which the receiver drops as duplicates, before the flits it
expects.

thc_plane drives ``resume_i`` with the state that the plane's own handshake
matched. Training goes up only from a cycle in which the side's
``state_kept_i`` equals the state in the peer's blocks, and raises ``up_i``
in the next cycle. ``resume_i`` follows ``state_kept_i`` while the plane is
down and holds, from the edge on, the value of the cycle before it. The
other plane's link-up makes the side kept one cycle after its own edge,
which with the side's live state would change ``resume_i`` in the edge
cycle of a plane that goes up one cycle later. An assertion of thc_plane checks that the start at each edge matches the
peer's state of the cycle before.

``clear_i`` clears link retry while the link is stopped, for the peer-lost
cleanup of the Thurso-CCB interface specification, section 5.9. It sets
what a link that starts empty sets: next sequence number 0, an empty window
and replay buffer, no held tunnel items and no cover count, expected number
0, ``last_good_o`` 0xFF and the tunnel count of the receiver zero. The next
link's idle fill starts at the seed, a link that has not run since the clear
parks no flit, and a later start with ``resume_i`` set resumes from the
cleared state. thc_top drives it on both planes, through ``llr_clear_i`` of
thc_plane, from the peer-lost flush of thc_peer, which is high from the
cycle after the peer is lost until a plane links, so a plane that
links after the other one resumes from nothing on both sides. An assertion
checks that ``clear_i`` comes only while ``up_i`` is low and the link is
stopped.

From the cycle after the edge the core takes flits from pack and delivers
from the wire. Flits from the wire that arrive before the edge or in its
cycle are not delivered. Training raises ``up_i`` before the peer's first
flit can arrive, so these are only flits of a peer that disagrees. A
tunneled flit of the plane is taken in every cycle, the cycle of the edge
included (section 10.3). The conditions that end a link are listed below.

================================================= =========== ========= ==================
Condition                                         link_down_o retrain_o down_cause_o
================================================= =========== ========= ==================
A replay is due after cfg_replay_limit_i          pulse       pulse     DOWN_REPLAY
consecutive replays without ack progress
cfg_undec_limit_i consecutive received flits      pulse       pulse     DOWN_UNDECODABLE
with ``rx_uncorrectable_i``
``up_i`` falls                                    pulse       none      DOWN_TRAINING
================================================= =========== ========= ==================

Ack progress between two replays clears the replay count. After a link-down
the unit neither takes nor delivers flits, and it keeps sending idle flits
while ``up_i`` stays high. It starts again only after ``up_i`` has fallen and
risen, with the start that ``resume_i`` selects. When a fall of ``up_i`` and a
limit meet in one cycle, the cause is DOWN_TRAINING. A limit of zero takes
the link down at the first replay or the first undecodable flit. The pulses
come two cycles after the receive or replay decision that caused them.

8 Counts
========

Each count output is a one-cycle pulse per event, as listed below.

================= ============================================================
Output            Event
================= ============================================================
cnt_tx_flit_o     A new sequenced flit is taken from pack (replays not counted)
cnt_rx_flit_o     A flit is delivered
cnt_replay_o      A replay starts
cnt_nak_o         A NAK is sent
cnt_corrected_o   A good flit had a single flipped bit corrected
================= ============================================================

9 Verification
==============

The unit bench (``make test-llr``, dv/llr) connects two thc_llr units through
channel models that delay, drop, flag as uncorrectable, or corrupt flits (one
to three flipped bits, or a burst of up to 32 bits). Pack traffic on both
sides is random, and pack holds each offer until it is taken. Each seed runs
the phases below.

1. Random traffic with 2% drops, 2% uncorrectable and 2% corrupted flits per
   direction for 30,000 cycles, then a drain.
2. A 200-cycle channel at full load, so the window fills with 254 flits.
3. Reset of one unit in mid-traffic, with an offer in the first cycle after
   reset.
4. An undecodable run, a run of replays that deliver nothing and a loss of
   ``up_i``, each followed by a new link.
5. A loss of ``up_i`` on both units with 2% of each error and ``resume_i``
   set, so the link resumes with flits outstanding (a full window in seeds 2
   and 3) and nothing may be lost or duplicated.
6. Random traffic with 2% of each error while ``tx_ready_i`` of each unit is
   low in 30% of the cycles, drawn at random, for 10,000 cycles, then a
   drain with no link-down. Elsewhere ``tx_ready_i`` is tied high.
7. Random traffic with 3% of each error.

The checks are listed below.

* A scoreboard per direction compares every delivery with the oldest flit
  taken and not yet delivered, and checks after each drain that nothing is
  left.
* Every transmitted flit has the CRC that zlib's crc32 (through DPI-C) gives
  for its message, and the reference itself is checked against the two values
  of the interface specification.
* The receive side is predicted from zlib and the channel flags: a flit is
  delivered, and its lane code given, exactly when the specification says.
  No failed flit is delivered.
* ``rx_corrected_i`` is set at random on 10% of the flits that are not
  flagged uncorrectable, and ``cnt_corrected_o`` must pulse for exactly those
  that pass CRC on a running link.
* ``down_cause_o`` at each link-down of phase 4 against its cause.
* The ack field of every flit against the last in-order sequence number of
  the cycle before, and that number against the deliveries. After each
  link-down, ``up_i`` stays high for 50 cycles before the link restarts.
* Only flits taken by the lane (``tx_ready_i`` high) enter the channel and
  the transmit checks, and the expected ack and lane code are those of the
  last cycle in which a flit was composed.
* No more NAKs than failed flits, idle fill against a model LFSR, lane code
  insertion, a flit in every cycle of up, link-down and retrain within a bound
  for each cause, and the replay count at the limit.
* The order checker of the proof runs as concurrent assertions, with the tag
  in the low 16 slot bits.

Each unit takes ``peer_last_good_i`` from the other unit's ``last_good_o``.
The link bench (``make test-link``, kill runs) resumes a link through
training.

The proof (``make formal-llr``, formal/llr) connects two thc_llr_core
instances with SeqW 3, ReplayDepth 4, MaxOutstanding 4 and 3-bit slots over
two channels that can drop any flit or replace it with any value, flagged as
uncorrectable. Each source stamps its flits with a count, and the checker
asserts that every delivery carries the count of flits delivered before it,
that no delivery runs ahead of the source, and that at most MaxOutstanding
flits are taken and not delivered. The CRC compare and the LFSR are cut
points, so a good flit may also be rejected. The proof therefore assumes that
every corrupted flit fails its code or CRC check, which the bench checks
against zlib. It covers safety (nothing lost, duplicated or reordered among
the flits delivered), not progress. ``up_i`` of both cores can fall in any
cycle and rise in the next. ``tx_ready_i`` of each core is a free input, so
holds of any length come in any cycle, and a channel carries a flit only in
a cycle where its ``tx_ready_i`` is high. The first link starts empty, and every later link
resumes, with each core's ``peer_last_good_i`` taken from the other core's
``last_good_o``. A cover reaches a resume with a flit taken and not yet
delivered, followed by its delivery.

The handoff bench (tb_handoff, run by ``make test-llr`` beside tb_llr for
each seed) connects two sides of two thc_llr units each, one plane per
channel model in each direction, and joins the tunnel ports of the two units
of a side as thc_top does. A stand-in for route takes a plane down on both
sides, freezes its receivers, reads each side's last good number after the
freeze and raises the peer's tunnel request a random number of cycles later,
holding it until ``tunnel_done_o``, or for a plane that has trained again
until the survivor is idle. Every unit sends random pack traffic with
a running tag in the top 16 slot bits. The phases are listed below, each from
reset.

1. Plane 0 dies in mid-traffic with 2% of each error on both planes, while
   the lanes hold each transmitter in 30% of the cycles.
2. Plane 1 dies with a full window: the flits from side A on plane 1 are
   dropped for 600 cycles at full load, so side A tunnels 254 flits that side
   B never saw, while side B's acks keep arriving.
3. Plane 0 dies after all its flits were delivered, a tunnel of no flits.
4. Plane 0 dies with about a hundred flits unacknowledged, and the survivor's
   flits are corrupted for three cycles just before the tunnel starts, so the
   survivor replays after a NAK while the tunnel waits. The phase fails if no
   replay of the survivor falls within the tunnel.
5. Plane 1 dies during a long tunnel with 3% of each error on the survivor.
6. Plane 0 dies and the survivor goes down during the tunnel, then resumes
   first, with 2% of each error on the survivor.
7. Plane 0 dies, the survivor's flits are dropped so that the tunnel items it
   takes are never delivered, and the survivor goes down. Plane 0 comes back
   first and resumes, the survivor's flits are tunneled over it, and the
   survivor then comes back and carries new traffic.
8. Plane 0 dies with flits unacknowledged and the survivor's lanes stopped,
   so no tunnel item goes out, and plane 0 resumes 40 cycles after the
   tunnel request (test FT-6 of the protocol models). The survivor then runs
   with 3% of each error, so tunneled flits arrive late. The tunnel must
   still be sent in full while plane 0 runs, the stand-in holds the request
   until the survivor is idle, and pack's new plane-0 flits, offered from 20
   cycles after the resume, follow. The phase fails if a tunnel item leaves
   while the survivor is stopped.
9. Test FT-3 of the protocol models (late_copy). Plane 0 dies with about
   150 of side A's flits unacknowledged, and side A's plane-1 flits are
   dropped from then on, so the copies side A tunnels stay open under
   go-back-N (replay limit 255 for this phase). Plane 0 trains and resumes
   after its tunnel has ended, and pack offers plane-0 flits from then on.
   Side A stops offering at a count that puts side B's next expected
   plane-0 number inside the tunneled range, 256 or more flits after the
   resume, if the transmitter numbers them. The drop then ends, and 300
   more plane-0 flits follow the copies.
10. As phase 9, and plane 1 dies during the wait (carrier_lost). The wait
    ends, plane 0 resumes, and plane 1's flits, the copies among them, are
    tunneled over plane 0. Plane 1 then resumes and carries new traffic.
11. As phase 10, with the drop on plane 1 started only after 20 tunnel
    items, so side B holds the header and part of the copies and the rest
    of the run arrives in plane 1's tunnel (carrier_lost_run). The phase
    fails unless side B forwarded some but not all of the copies.
12. As phase 11 up to the wait, and plane 1 goes down and resumes 60 cycles
    later without a tunnel (carrier_back), replaying the rest of the copies
    on its own link while plane 0 resumes in parallel.
13. Test FT-5 of the protocol models (copy_then_flit). Plane 0 dies at full
    load, and side A's plane-1 flits fail their CRC from the tunnel header
    until 20 new plane-1 flits have followed the copies. The replay then
    sends the last copy and the next plane-1 flit back to back. The phase
    fails unless side B delivers a plane-1 flit in the cycle after a copy.
14. Both planes down with a started tunnel, and both train in the same
    cycle (both_back_cut0). Plane 0 dies at full load with its flits
    unacknowledged, its tunnel starts on plane 1, whose flits are dropped
    from then on, and plane 1 dies in mid-tunnel. The stand-in keeps the
    request, as route does (Route: stream map, failover, restore, section
    7): plane 1 resumes and replays the items it took, the source goes on
    with the rest, and plane 0's link runs with its transmitter yielding
    until plane 1 has every item acknowledged.
15. As 14 with the planes swapped (both_back_cut1), so plane 1 runs and
    yields while plane 0 carries its tunnel.
16. and 17. As 14 and 15 with the drop on the carrier started only after
    20 tunnel items (both_back_cut0_run, both_back_cut1_run), so side B
    holds the header and part of the tunnel when the carrier dies. The
    phase fails unless side B had taken a tunneled flit by then.

The phases below run alone (``+phase=NAME``, seeds 1 and 2 of each in
``make test-llr``). Each starts as phase 12, with plane 1 dying while plane
0 waits for its copies.

* carrier_wrap. Plane 1 stays down while side A numbers new plane-0 flits
  until side B's next expected plane-0 number is that of a copy side B has
  not received, which is more than 256 - k numbers after the copies. Plane
  1 then resumes and replays the copies on its own link. Without the void
  items side B delivered them by number in place of the flits that carry
  those numbers now (seed 1: 11 of 159 copies forwarded before plane 1
  died, 183 new plane-0 numbers). Plane 1 now sends the 148 copies left as
  void items. The phase fails if plane 1 sends no void item.
* carrier_part. Side A's plane-0 flits are dropped once side B has taken
  about half of the remaining copies from plane 0 itself, so side A's own
  ack covers only part of them when plane 1 resumes. The phase fails unless
  plane 1 sends both void items and copies in full (seed 1: 77 void items
  and 71 copies in full).
* carrier_both. As carrier_part, and plane 0 goes down as well, so both
  planes are down with copies held on plane 1, and both train in the same
  cycle. The same check applies.
* carrier_again. As carrier_part, and plane 0 goes down again while plane 1
  is down and holds the copies. Plane 1 comes back first and carries a
  second tunnel of plane 0, whose header waits until the replayed copies
  are acknowledged, and plane 0 then resumes. The phase fails unless the
  header waited and the second tunnel finishes once on each side (seed 1:
  77 void items, the header held for 151 cycles).

On the design before the void items, carrier_wrap lost 73 of side A's
plane-0 flits and reported 1,001 errors (seed 1). carrier_part
and carrier_both failed there only by their check for void items, because
their numbers do not wrap, and carrier_again passed, so these three check
the mechanism rather than reproduce a loss.

Seven more phases run alone in the same way, each from reset.

* relink_in_tunnel. Plane 0 dies with about 130 flits of each side
  unacknowledged, its tunnels start on plane 1, and plane 0 trains again on
  both sides and resumes while the tunnels are still arriving. The link-up
  is swept over side B's tunnel in steps of 9 cycles from a random first
  offset, from side B's first tunneled flit to past its last, each link-up
  in a run of its own from reset. A tunnel runs one item a cycle, so a
  link-up inside it meets an item in its start cycle. The phase fails unless
  at least 10 of its 16 link starts meet a tunneled flit due at side B's
  plane-0 receiver (14 in seeds 1 and 2).
* peer_lost_clear. Plane 0 dies with flits unacknowledged on both sides,
  its tunnel starts on plane 1 and plane 1 dies after 20 items, so both
  planes are down with a cut tunnel, held items and flits owed in both
  directions. Both sides then clear link retry on both planes with
  ``clear_i``, as the peer-lost cleanup does, the stand-in drops the tunnel
  requests, and the scoreboards and order checkers start over, since the
  flits owed to a lost peer are discarded. Plane 1 links empty, and plane 0
  links 150 cycles later with ``resume_i`` set. The phase fails unless every
  unit shows last good 0xFF, expected number 0 and nothing unacknowledged or
  open after the clear, each side's first sequenced flit on plane 0 is
  numbered 0, and no flit from before the clear is delivered.
* carrier_cut_header. Plane 0 dies with about 120 flits of each side
  unacknowledged and is tunneled on plane 1. Plane 1 dies at an offset
  swept over side A's tunnel in steps of 10 cycles from a random first
  offset, each in a run of its own, while pack still offers a plane-1 flit.
  Plane 0 then comes back first, so the plane-0 tunnel is abandoned, plane
  1 parks the offered flit behind the items it took, and the stand-in
  requests plane 1's tunnel over plane 0 one cycle after the park. Plane 1
  links once that tunnel is done. The parked flit must be delivered exactly
  once, in order. A run hits the case when the receiver took the plane-0
  header on plane 1's own link and not every item behind it, and the
  carrier parked a flit while its tunnel was unfinished. The phase fails
  unless some run hits it (11 of 17 runs in seed 1, 12 of 17 in seed 2).
  Before the empty items every hit run lost the parked flit on both sides
  (section 10.2), and a copy of the design that sends the held items in
  full fails the phase. In no run does the receiver take every item the
  carrier held, so the end of the count at the carrier's own tunnel header
  is not exercised here (a copy without it passes).
* park_at_once. Plane 1 fails over and stays down while plane 0 runs at
  full load. Plane 0 then goes down in the cycle in which plane 1 links
  again, with a flit offered to it, and the stand-in raises plane 0's
  ``park_i`` two cycles later, as thc_plane does, and requests plane 0's
  tunnel over plane 1 in that cycle, as route does for the first plane
  back, or one cycle later. Each runs once with a tunnel of a round trip
  (12 flits) and once with side A's last 120 cycles of plane-0 flits lost
  (130 flits). Two more runs take plane 1 down while it carries plane 0's
  tunnel and plane 0 has trained again, so route drops that tunnel in the
  cycle after the loss and requests plane 1's tunnel over plane 0 in the
  cycle of plane 1's ``park_i``, or one cycle later, with plane 1's flit
  held out by the plane-0 tunnel until then. The header's tunnel_last must
  be the last number of the plane that the bench counted with the offered
  flit, the parked flit must be numbered inside the tunnel and delivered
  once, through it, and no flit of the carrier given after the request may
  reach the peer ahead of it. On a copy of the design that parks only until
  the request, the three runs with the request in the cycle of ``park_i``
  fail in seeds 1 and 2: tunnel_last is one short, the parked flit reaches
  the peer only at its plane's resume, and the carrier's flits given after
  the request reach it first.
* nested_empty. Plane 1 dies with flits of both sides unacknowledged and
  is tunneled over plane 0. Once each side's plane 0 has taken more than 20
  items, plane 0's flits are dropped both ways, so each receiver holds the
  header and part of the items and each carrier holds them all. Plane 0
  dies after the tunnel. Plane 1 comes back first with its flits still
  dropped and carries plane 0's tunnel, which starts after the held header,
  so the held items go in it as empty items, and plane 1 keeps them in its
  replay RAM. Plane 1 takes new flits and dies. Plane 0 comes back first
  and resumes, which sends the held items as empty items into the count
  the peer still holds, and then carries plane 1's flits from the peer's
  last good number: the plane-0 tunnel header, its items with the stored
  empty items among them, and plane 1's new flits. Plane 1 then comes back
  and both planes carry traffic. The phase fails unless each side's
  plane-1 tunnel carries empty items behind a plane-0 tunnel header and
  each plane-0 receiver ends exactly one count at an empty item (seed 1:
  86 and 81 empty items, seed 2: 75 and 79). On the design before the
  source changed these copies, the receiver ended the plane-1 tunnel at
  the first of them and delivered plane 1's new flits as plane-0 flits,
  and llr_rx_void_in_tunnel fired when plane 1 resumed (seed 1: 102
  plane-0 deliveries never sent, 174 assertion failures). A copy with
  the source changed and the receiver still ending a nested run at a
  header of the other plane delivers the rest of the run as plane-1 flits.
* empty_replay. Plane 0 dies with flits of both sides unacknowledged and
  is tunneled over plane 1. Once each receiver has taken an item, plane
  1's flits are dropped both ways, so each carrier holds most of the
  items. Plane 1 takes new flits and dies. Plane 0 comes back first,
  resumes and carries plane 1's flits from the peer's last good number, so
  plane 1's held items go in it as empty items. Once each receiver has
  taken an item of that tunnel, plane 0's flits are dropped. Plane 1 links
  and waits for its copies until plane 0 dies, and then replays its own
  flits, the held items as empty items on its own link, while the peer
  still counts plane 1's tunnel on plane 0. Plane 0 then links and resumes
  the rest of that tunnel. The phase fails unless each side's plane 1
  sends an empty item on its own link while the peer counts its tunnel,
  and unless that count is still open when plane 0 links (seed 1: 108 and
  94 empty items, 147 and 145 items still counted; seed 2: 113 and 89,
  155 and 139). On the design before the empty items had their own outage
  value, the first of them ended the peer's count, which was empty when
  plane 0 linked, and llr_rx_void_in_tunnel fired on the void items that
  followed (292 failures in seed 1, 294 in seed 2).
* abandoned_renew. Plane 1 dies with flits of both sides unacknowledged
  and is tunneled over plane 0. Once each receiver has forwarded 8 items,
  plane 0 dies and plane 1 links again, so the stand-in drops the tunnel
  with most of its items never carried while each receiver still counts
  them. Plane 1 resumes, carries new flits and dies. Plane 0 comes back,
  resumes, and carries a new tunnel of plane 1 from the peer's last good
  number, taking no new flit of its own until that tunnel ends, as route
  holds both streams for the first plane back. The new header meets the
  open count of the abandoned tunnel. The phase fails unless each side
  sends that header into the peer's open count (once on each side in
  seeds 1 and 2). On a copy of the design whose receiver ends the count
  at that header, as it did before, side 0 delivers 17 flits that plane 0
  never sent on plane 0 and plane-0 order breaks, in both seeds.

The checks are listed below.

* A scoreboard per side and plane compares every delivery on ``dlv_valid_o``,
  direct or tunneled, with the oldest flit that pack gave that plane on the
  other side, and checks after each drain that nothing is left.
* Every flit on the wire has the CRC that zlib's crc32 gives for its message.
* The number of tunnel items the survivor takes before ``tunnel_done_o`` is
  the header and the flits after the reported number, counted from the flits
  the bench saw the plane number.
* Once the header is taken, the source offers an item in every cycle in
  which the survivor could take one, up to the last flit.
* In phases 9 to 12, no sequenced flit leaves a plane 0 while plane 1 runs
  and the peer has not yet taken in order the plane-1 flit that carried the
  last tunnel item, counted by the bench from the flits it saw each plane
  number. On a copy of the design without the copy wait, phase 9 delivers
  80 stale copies at side B, and phases 9 to 12 fail this check.
* A side never delivers a tunneled copy in the cycle of a delivery on the
  other plane, because top-level unpack would then meet two flits of one
  stream in one cycle. On a copy of the design that passes the copy on a
  cycle after the carrier takes it, phases 1, 5, 6, 9 and 13 of seed 1 fail
  this check.
* In relink_in_tunnel, every flit of the tunneled plane that a side had
  numbered when its tunnel was requested reaches the peer before any flit
  that the side gave the carrier after the request (Thurso-CCB interface
  specification, section 5.6). park_at_once applies the same check and
  counts the flit offered to the plane at the request among them.
* The proof's checker (thc_handoff_check) runs as concurrent assertions: the
  tag of each delivery on a plane is the count of that plane's deliveries so
  far, and no tunnel header is ever delivered.

The handoff proof (``make formal-handoff``, formal/handoff) connects two
sides of two thc_llr_core instances with SeqW 3, ReplayDepth 4,
MaxOutstanding 4 and 15-bit slots, the least that holds a tunnel header at
these sizes, over four channels that can drop any flit or replace it with
any value flagged as uncorrectable. The lanes take a flit in every cycle,
since holds multiplied the run time and the retry proof covers them. Side A
offers pack flits on both planes, stamped with a per-plane count in the top
three slot bits. Side B offers none and acknowledges. Both planes link
empty. Plane 0 can die in any cycle, and plane 1 stays up. Side B's plane 0
receiver is frozen from the death, and a stand-in for route raises side A's
tunnel request in any later cycle with side B's last good number of plane 0
at that cycle, and holds it until done. From the request on, plane 0 can
train again in any cycle on both sides, during the tunnel or after it. It
then resumes, its receivers open. The stand-in drops the request at done in
every case, so only the copy wait (section 10.2), whose flags are joined
crosswise on each side, keeps plane 0's flits behind the copies.
thc_handoff_check asserts on side B, for each plane, that every delivery
carries the count of that plane's deliveries before it, that no delivery
runs ahead of the source, that at most MaxOutstanding flits are taken and
not delivered, and that no tunnel header is delivered. The CRC compare and
the LFSR are cut points as in the retry proof. Covers reach a tunnel of two
flits or more with its last delivery, plane 1 traffic after a tunnel, a
tunnel of no flits, a plane-0 delivery after a tunnel during which plane 0
trained again, and a plane-0 delivery after plane 0 trained behind an ended
tunnel whose copies were still open.

The proof is bounded to 25 cycles from reset (abc bmc3), which reaches a
tunnel of a few flits with errors on both planes. Unbounded runs (abc pdr,
the prove task of the same file) were stopped undecided after 10 to 25
minutes, with and without lane holds and with the plane 0 checks alone, so
the prove task is not part of the target. The bounded proof also passes on a
copy of the design without the copy wait, so 25 cycles do not reach the wrap
of test FT-3, which the bench covers (phase 9). The proof covers the
failover of one plane. The outage of both planes, lane holds and a tunnel
that starts below the receiver's next expected number are not in it; the
bench covers the first two.

The results are listed in the table below.

==================== ====================================== ==================
Make target          Result                                 Conditions
==================== ====================================== ==================
test-llr             tb_llr and tb_handoff, seeds 1, 2 and  Assertions on
                     3 pass. Tunnels of 0 to 254 flits,
                     254 in phase 2 of every seed.
                     carrier_wrap, carrier_part,
                     carrier_both, carrier_again,
                     relink_in_tunnel, peer_lost_clear,
                     carrier_cut_header, park_at_once and
                     nested_empty pass, seeds 1 and 2
formal-llr           Proved (unbounded), all 3 covers hit   abc pdr, 40 min
formal-handoff       No failure within 25 cycles, all 5     abc bmc3, 2 min
                     covers hit
synth (thc_llr)      Slack +50.8 ps ideal clock, +12.3 ps   Slow corner,
                     layout estimate, 2083 ps period        480 MHz
==================== ====================================== ==================

The synthesis figure was measured with ``make synth SYN_TOP=thc_llr
SYN_F="rtl/common/common.f rtl/link/thc_llr.f"``, with the replay RAM on four
256 x 256 macros. By the layout estimate the worst path runs from the lane
pacing (``tx_ready_i`` or ``up_i``) through the pacing select of the stage 2
slots (section 3) into the first CRC stage. The margin is small because
these are timed as ports with an input delay of 417 ps, while in the plane
they come from registers. With an ideal clock the worst path runs from the
next sequence number through the window compare into the ready flag. The
design before the empty items gave +191.5 ps with an ideal clock and
+2.3 ps by the layout estimate in a run of the same day, so the window
compare now meets the clock with less spare, and the read flag of the
empty items is among the 200 worst endpoints at +298.5 ps, from
``tunnel_valid_i``. The tunnel ports, ``tunnel_out_open_i`` among them, are timed as
ports in the same way, and no path from them is among the 200 worst
endpoints. That also holds for ``sink_o.valid``, which leaves the
receiver's decision stage through the sequence compare, for ``dlv_slots_o``
and for ``tunnel_rx_i``. The path from one plane's compare through the other
plane's tunnel take is timed here only as these two port halves, and so is
the cover count of ``tunnel_rx_i``, which leaves the other plane from a
register and reaches the carrier's void decision, whose result is
registered in stage 1. None of the void or cover registers is among the 200
worst endpoints. The figure moves between runs by tens of picoseconds
(+4.8 ps, +16.4 ps, +29.8 ps, +18.2 ps and +19.5 ps by the layout estimate
in earlier runs, the fourth before the void items).

10 Plane handoff
================

10.1 Tunnel source
------------------

When route raises ``tunnel_valid_i`` of a plane, that plane's thc_llr_tsrc
takes the request and sends the tunnel header and then the flits
``tunnel_from_i`` + 1 to its last sequence number, read from its own replay
RAM, to the transmitter of the other plane. The last number and the header
are fixed in the cycle the request is taken. The header is a flit of its own
with the plane-down message of the interface specification in header slot 0
(plane, last_good equal to ``tunnel_from_i``, tunnel set, tunnel_last equal
to the last number) and all other slot bits zero. It is built in the cycle
after the start and enters the prefetch ahead of the first RAM word.

A plane's own tunnel headers name the other plane, so a RAM word that is a
tunnel header of the source's own plane is a copy of an item that the
plane carried for the other plane (a header or an empty item of an earlier
tunnel of this plane). The source sends such a word as an empty item of the
other plane (section 10.2), because the carrier's receiver would take it as
one of the carrier's own empty items and end its count of the tunnel there.
The plane's receiver counts it in the nested run of the header before it
(section 10.3). The compare sits between the RAM output and the prefetch,
and an assertion checks that no item but the header names the source's
plane.

The replay RAM is single-port. The plane's own transmitter reads it for a
replay and writes it for a new flit or a parked one (section 10.2). While
the request stands (``busy``) the transmitter takes no flit from pack and
replays none. A due park still writes the RAM and holds the start (section
10.2), so once started the tunnel source has the RAM, and its read selects
the address.
The source does not read while stage 1 holds a replay word, which it can
keep in the RAM output across a lane hold. The request is normally raised
while the plane is down, but the plane can train again before the tunnel
ends (Thurso-CCB interface specification, section 5.6). Its link then runs
with idle flits only and its ack time-out stands still, the tunnel goes on
to its end, and the resume replay and new flits follow once route drops the
request and the carrier has acknowledged every tunnel item (section 10.2).
The same path serves the return of both planes in one cycle, in which route
requests the tunnel of plane 1 while plane 1 already runs (Route: stream
map, failover, restore, section 7).

A read returns its word one cycle after the address, so the words pass
through a prefetch FIFO of four entries (thc_fifo). A read is issued while the
words in the FIFO, the read in flight and a pending header together number
fewer than four, which needs no look at the survivor's ready, so the read
address does not depend on the other plane's lane. Once started the source
gives one item per cycle for as long as the survivor takes one per cycle.

``tunnel_done_o`` pulses in the cycle after the survivor takes the last item,
which is the header itself for a tunnel of no flits. The source then stays
idle until ``tunnel_valid_i`` falls. A fall of ``tunnel_valid_i`` before
``tunnel_done_o`` abandons the tunnel and empties the prefetch.

10.2 Survivor transmitter
-------------------------

While ``tunnel_in_hold_i`` is high the transmitter takes no flit from pack
(``tx_ready_o`` low, and no park) and takes tunnel items instead, under the same
conditions as pack flits: link running, no replay, window not full, lane
ready. A tunnel item becomes a sequenced flit of the survivor in every
respect (sequence number, replay RAM, replay, ``cnt_tx_flit_o``). Route raises
the hold with the tunnel request, so pack is held also in the cycles before
the first item arrives, and the header and tunneled flits go ahead of all new
traffic. A tunnel started while the survivor replays waits for the replay to
end.

The survivor keeps the sequence numbers of the last tunnel header and of
the last tunnel item it took. The items are held from the take until the
ack passes the last one, across link-downs, and dropped only by a link that
starts empty or by ``clear_i``. They are open, and ``tunnel_in_open_o`` is high, from the
cycle after the take until the cycle after the ack covers the last item
while the link runs. A stopped link clears the flag. A replay that holds
items sets it again and starts a cycle late, so the flag is high before the
first item leaves again. The other plane takes the flag as
``tunnel_out_open_i`` and holds its own transmitter as during its tunnel:
no flit from pack, no replay and the ack timer at zero, while idle flits
still carry acks and NAKs. This is the copy wait of the interface
specification, section 5.6. A plane carries tunnel items only while the
other plane is down or yields to its own tunnel, and a replay of the
carrier waits while the other plane's flag is high, so the two flags of a
side are never high together, which an assertion checks.

Each plane counts the items of its own latest tunnel that its own ack
covers, and passes the count to the carrier as ``sink_o.covered``. The count
is zero from the start of the tunnel source until the plane's link starts
again, which sets the ack to the peer's receive count and so at or above
the tunnel's last_good. It is then the ack minus last_good, and all ones
once the ack leaves the window below tunnel_last, which a sticky flag keeps.
The carrier keeps the largest count it has seen since it took the tunnel
header. A replay word whose position after the header is within that count
leaves as a void item (interface specification, section 5.6), which stage
1 marks and stage 2 puts in place of the RAM word. The position is formed
only for a replay pointer at or before the last held item, both inside the
window, so it cannot wrap. The count crosses the planes from a register, so
the carrier's decision uses the ack of the cycle before, and the copy wait
is in force from before the first item is replayed. Every item sent in full
was therefore above the copied plane's ack when the copied plane stopped
numbering.

A new tunnel header is not taken while the items of the last tunnel are
held, so the carrier never holds items of two tunnels. A count of the newer
tunnel can still reach the kept maximum before that header, which is safe
because its last_good is not below the older one's.

A flit that pack built for a plane just before the plane went down stays
in pack's flit register, where neither the tunnel nor the resume would carry
it. The transmitter of a plane that is down therefore takes that flit into
its replay RAM as its next sequenced flit (it parks it), when ``park_i`` is
high and the link has run before. The flit then travels in the tunnel or at
the resume, behind every earlier flit of the plane. New flits and tunnel
items are taken only while fewer than MaxOutstanding - 1 flits (254) are
unacknowledged, so the park always finds room in the replay RAM and the
tunnel count of at most 255 flits always holds the parked flit. A resume
with the parked flit still unacknowledged leaves 255 flits outstanding, and
the window stays closed until acks bring the count below 254. A link that
starts empty, or ``clear_i``, discards a parked flit with the rest of the
buffer.

The tunnel source fixes its last number at the start, so the park must come
first. A park is due while ``park_i`` is high, pack offers a flit and the
link is stopped after having run. A plane parks until its own tunnel source
has started, also while the request already stands, and a due park counts
as a use of the replay RAM, which holds the start (``ram_free``). When a
plane goes down in the cycle before the other plane comes back first after
an outage, route requests its tunnel in the cycle in which its ``park_i``
rises (Route: stream map, failover, restore, section 7), and the start then
follows the park by one cycle. A link-down that cuts a replay short delays
the park by one cycle, until the replay flag clears, and the start with it.
An assertion checks that no park is due in the cycle the source starts. A
plane that links again inside its tunnel and goes down again before the
request ends can be offered a flit after the start. That flit parks once
the request has ended and goes at the plane's resume, behind every flit
the tunnel carried.

A carrier that goes down while it takes a tunnel can have the tunnel
abandoned, when the tunneled plane comes back first, and then park a flit
of its own behind the items it took. The header in its replay RAM still
announces the full tunnel, so a receiver would count the parked flit as one
of the header's items and drop it. The survivor therefore keeps the header's
last_good plus the number of items taken, and once it has parked a flit
behind held items it sends the header, when it is read again for a replay,
with tunnel_last set to that value. The header then announces exactly the
items that follow it. The header counts as read only while it is
unacknowledged, because its RAM address can hold a newer flit after that. A
tunnel that goes on after an outage of its carrier never meets a park,
since the hold keeps pack's flit out, so its header is sent as written.

The cut header does not help a receiver that took the header before the
carrier died, because the header is not sent again. The carrier therefore
marks its held items as dropped when its own tunnel source starts from a
number at or after the held header, or while its own ack covers the held
header, which are the cases in which the peer took it. The second covers a
tunnel whose last_good is older than the peer's count. From then on every read of a held item, for its tunnel or for a
replay, returns an empty item in place of the RAM word: a tunnel header of
the other plane with last_good and tunnel_last zero and the outage field
0xFE (interface specification, section 5.8). The read flag is registered with the read,
like the header's, and the select sits on the RAM output ahead of both
readers. A dropped item is never sent as a void item. The mark is cleared
with the held items by the next tunnel header taken, a link that starts
empty or ``clear_i``. A tunnel that starts before the held header carries
the header, cut if a flit is parked, and its items as nested copies. The
receiver side of the rule is in section 10.3.

Pack must build no further flit for a plane once the plane has parked,
because a full window leaves room for one park only, and a second flit
would stay in pack's flit register. Route holds or moves the streams of the
plane in the cycle after the link-down, and pack applies the change one
cycle later, so a park in either of the first two cycles of the link-down
would let pack fill its flit register again. thc_plane therefore drives
``park_i`` from a register of the inverted ``stream_on_i``, which thc_top
raises while a released stream maps to the plane in route. The register is
high in exactly the cycles in which pack's builder of the plane has no
stream, so the park takes the last flit built for the plane, and an
assertion of thc_llr_core checks that pack offers no flit to a down link
after its park. Route requests a tunnel at the earliest one cycle after the
plane has left PL_UP, and no released stream maps to a plane outside PL_UP,
so the register is high in every cycle of a request, which an assertion of
thc_plane checks. The retry bench
leaves ``park_i`` low, and the handoff bench raises it as thc_plane does in
its phases that park (section 9).

10.3 Tunnel sink and freeze
---------------------------

The receiver decodes header slot 0 of every flit in its second stage. When a
flit delivered in order on the wire holds a tunnel header, the receiver
withholds it and the next tunnel_last - last_good flits of its in-order
stream, and passes each of them on ``sink_o`` with its number on the other
plane, counting from last_good + 1. The header and these flits advance this
plane's own receive count and ack like any in-order flit, and pulse
``dlv_wire_o``, but not ``dlv_valid_o``. ``sink_o.last`` marks the last
tunneled flit, and comes alone with every tunnel header taken, because the
start of this plane's tunnel ends the other plane's count of items it held
(interface specification, section 5.8).

``sink_o`` is driven from the third stage, in the cycle of the decision, and
``sink_o.slots`` is ``dlv_slots_o``, which carries the forwarded flit in that
cycle. The tunneled plane therefore delivers a copy in the same cycle as a
wire delivery of that flit would have been, t+3 for a flit on
``rx_valid_i`` in cycle t, and a cycle ahead of the next flit of the
carrying plane. Unpack takes one flit of a stream per cycle, so a copy sent
a cycle later would meet the flit that followed it on the wire, which after
a failover is in the same stream.

The receiver of the tunneled plane takes a flit from ``tunnel_rx_i`` only if
its number is the next expected one. It then delivers it on ``dlv_valid_o``,
``dlv_slots_o`` and ``dlv_seq_o`` and advances its expected and last good
numbers, whether the plane is frozen, down, or starting its link in that
cycle, which a plane that trains during its tunnel can meet with any item
(the Thurso-CCB interface specification, section 5.6, lets it train then).
An assertion checks that every flit taken from ``tunnel_rx_i`` outside a
clear is counted. A tunneled flit that is itself a
tunnel header (only possible after an outage of both planes, section 10.4) is
counted and not delivered, and so are the flits it announces, since the other
plane has replayed them directly since. Inside such a nested run every
tunneled flit counts as the next announced flit and its slots are not
decoded, since a copy can itself be a header or an empty item of either
plane. No flit of the run starts or ends a count. The last announced flit
ends the run, and so does the end of the enclosing tunnel's count on the
other plane (``sink_o.last``), which also comes with a tunnel header taken
there. An assertion checks that each tunneled flit inside a run counts as
one. The run numbers its flits on the other plane from the header's
last_good + 1, so a part of it that this plane sends again on its own link
is forwarded with the numbers of those flits.

An empty item is a tunnel header that names the other plane and has the
outage field 0xFE. Met inside a run on the wire, it is counted as the next
item, is not passed on and ends the run, which pulses ``sink_o.last``. No
item that a carrier took from the other plane's tunnel source is such a
header (section 10.1). Any other tunnel header of the other plane met
inside a run, void items aside, is the header of a new tunnel, which the
carrier takes only once every item it carried of the last tunnel is
acknowledged. The rest of the run are then items of an abandoned tunnel
that were never carried, so the receiver starts the new run at that header
in place of the old one, and pulses ``sink_o.last`` as for any header
taken. Outside a run an empty item is counted and
dropped like a header of no flits, but ``sink_o.last`` stays low for it.
It is a held item that the carrier replays on its own link, and the other
plane can still be carrying the rest of this plane's tunnel, whose count
must stay open. The receiver
takes the plane it belongs to from its parameter Plane, which
thc_llr_core passes down. Assertions check that an empty item ends the
run it meets, that one outside a run starts no run and ends none, and that
a new header inside a run replaces its count. The tunnel count follows the tunneled flits in the
cycle of a resumed start too, is kept across a resumed link, and is cleared
by a link that starts empty and by ``clear_i``.

A void item in the tunnel run (a tunnel header whose outage field is
0xFF) counts as the next item, advances the number on the other plane and
ends the run if it is the last, but ``sink_o.valid`` stays low for it. An
assertion checks that no void item arrives outside a tunnel run. A void
item is formed in the carrier's transmit stage 2 and never written to a
replay RAM, so no copy is a void item.

``freeze_i`` stops deliveries from the wire, so ``last_good_o`` changes only
with tunneled flits while it is high. A tunneled flit that arrives in the
cycle of a wire delivery is not taken. Both can only carry the next
expected number when they are the same flit, which happens once the plane
has trained while the peer's tunnel of it is still in flight. A flit in the receive pipeline when the
plane goes down is therefore not delivered once route freezes the plane.

The lane unit takes ``dlv_wire_o``, the in-order flits from the wire, for its
lane-change and health checks, so a tunneled delivery on a plane that is down
does not reach it.

10.4 Outage of both planes
--------------------------

No port is added for the outage of both planes. Route uses the ports below,
with the sequence numbers of both planes from the training blocks
(``peer_last_good_o`` of thc_plane).

* When the survivor goes down during a tunnel and comes back first, route
  holds ``tunnel_valid_i`` of the failed plane across the outage. The survivor
  resumes and replays the tunnel items it had taken, the receiver continues
  its tunnel count across the resumed link, and the tunnel source continues
  with the items it had not yet given once the survivor takes flits again.
* When the plane that failed first comes back first, route drops the
  interrupted request and releases the freeze of that plane, which resumes
  its own flits from the peer's last good number. Route then freezes the
  other plane and tunnels it over the returned plane from the peer's last
  good number of that plane (``peer_last_good_o``). Tunneled flits of the
  returned plane inside this stream, as nested copies or as empty items
  (section 10.2), are dropped as section 10.3 states.
* When no tunnel had started, the first plane back resumes and route then
  tunnels the other plane from its peer's last good number.

``tunnel_high_o`` tells route how far a tunnel got.

10.5 Plane ports
----------------

thc_plane brings the handoff out as listed in the table below. thc_top joins
the two planes' tunnel paths crosswise and connects the route ports.

==================== ====== ============= ====================================================
Port                 Dir    Type          Connection
==================== ====== ============= ====================================================
stream_on_i          in     logic         A released stream maps to this plane in route
rx_freeze_i          in     logic         Route ``rx_freeze_o`` of this plane
tunnel_valid_i       in     logic         Route ``tunnel_valid_o`` of this plane
tunnel_from_i        in     seq_t         Route ``tunnel_from_o`` of this plane
tunnel_done_o        out    logic         Route ``tunnel_done_i`` of this plane
tunnel_high_o        out    seq_t         Status for route (not connected yet)
tunnel_out_valid_o   out    logic         Other plane ``tunnel_in_valid_i``
tunnel_out_slots_o   out    slots_t       Other plane ``tunnel_in_slots_i``
tunnel_out_ready_i   in     logic         Other plane ``tunnel_in_ready_o``
tunnel_in_hold_i     in     logic         Route ``tunnel_valid_o`` of the other plane
tunnel_in_valid_i    in     logic         Other plane ``tunnel_out_valid_o``
tunnel_in_slots_i    in     slots_t       Other plane ``tunnel_out_slots_o``
tunnel_in_ready_o    out    logic         Other plane ``tunnel_out_ready_i``
tunnel_in_open_o     out    logic         Other plane ``tunnel_out_open_i``
tunnel_out_open_i    in     logic         Other plane ``tunnel_in_open_o``
sink_o               out    tunnel_flit_t Other plane ``tunnel_rx_i``
tunnel_rx_i          in     tunnel_flit_t Other plane ``sink_o``
==================== ====== ============= ====================================================
