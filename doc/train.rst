==========================
Plane training (thc_train)
==========================

1 Design
========

One thc_train sits between the PHY and thc_lane on each plane. While the plane
is down it sends training blocks on all 18 lanes and trains its receiver on the
blocks of the peer. It finds the block boundary on each lane, works out whether
the lanes arrive in straight or reversed order, lines the lanes up in deskew
buffers and then runs a handshake with the peer. When the handshake completes
the unit switches both directions to flits. From then on it only carries data,
with the bit shift, lane order and deskew that training found.

The unit runs on ``clk_i`` and is reset by ``rst_ni`` (asynchronous, active
low). It is built from four modules and one package.

The modules are listed in the table below.

=================== ==========================================================
Module              Contents
=================== ==========================================================
thc_train           State machine, lane order, output order, peer fields
thc_train_lock      Per lane: two-word window, bit shift, marker hunt, lock
thc_train_deskew    Frame ages, lane delays and one 8-entry buffer per lane
thc_train_tx        Block assembly and the transmit register
thc_train_pkg       Block layout, timing constants, CRC-8, lane map rule
=================== ==========================================================

The unit has one parameter, listed in the table below.

=========== ======= ==========================================================
Parameter   Default Meaning
=========== ======= ==========================================================
TxLead      2       Cycles by which ``up_o`` rises ahead of the switch of the
                    transmit mux to ``lane_tx_i``. It must equal the transmit
                    latency of thc_lane, from ``tx_valid_i`` to ``lane_tx_o``.
=========== ======= ==========================================================

2 Ports
=======

The ports are listed in the table below. Lane vectors and maps on the receive
side (``lock_fail_o``, ``lane_rx_o``) are indexed by the peer's transmit lane,
that is after the lane order has been undone.

=================== ====== ============ ==============================================
Port                Dir    Type         Function
=================== ====== ============ ==============================================
phy_rx_i            in     phy_word_t   Raw lanes from the PHY
phy_tx_o            out    phy_word_t   Training blocks, or ``lane_tx_i`` while up
lane_tx_i           in     phy_word_t   Coded lanes from thc_lane
lane_rx_o           out    phy_word_t   Shifted, deskewed and ordered lanes
lane_rx_valid_o     out    logic        ``lane_rx_o`` carries flits
enable_i            in     logic        Plane enable
retrain_i           in     logic        Pulse: drop the plane and train again
rx_map_i            in     lane_map_t   Receive map kept from before training
lane_en_i           in     lane_vec_t   Lane enables, for the fault report only
peer_rx_map_o       out    lane_map_t   Peer's advertised receive map, valid at up
lock_fail_o         out    lane_vec_t   Lanes that failed in the last evaluation
fault_o             out    logic        Pulse: a lane newly failed at training
fault_lane_o        out    lane index   Lane of ``fault_o``
fault_half_o        out    logic        The map of ``fault_o`` is half width
state_kept_i        in     logic        This side holds transaction state
link_kept_o         out    logic        State of the handshake, and start state of the link
peer_state_kept_o   out    logic        Peer's state bit, valid with ``peer_valid_o``
peer_valid_o        out    logic        Good blocks from the peer are arriving
hold_i              in     logic        Do not finish training
seq_valid_i         in     logic        ``last_good_i`` is meaningful
last_good_i         in     seq_t [1:0]  Last in-order sequence per plane
peer_seq_valid_o    out    logic        Peer's ``seq_valid``
peer_last_good_o    out    seq_t [1:0]  Peer's ``last_good`` per plane
up_o                out    logic        This side sends flits
train_err_o         out    logic        Pulse: training error
train_unaligned_o   out    logic        Pulse: the frames did not line up
train_no_go_o       out    logic        Pulse: the peer's go block did not follow
reversed_o          out    logic        The peer's lanes arrive reversed
=================== ====== ============ ==============================================

3 Training block
================

Every lane carries one 64-bit block per cycle while training, with UI 0 in bit
0. The layout is ``train_word_t`` in thc_train_pkg. It keeps the field order of
``train_blk_t`` in thc_pkg and uses bit 55 as a frame bit. The check is the
CRC-8 with polynomial x^8+x^2+x+1 and a zero start value, taken over bits 55
down to 0 with bit 55 first.

The fields are listed in the table below.

=========== ======== =========================================================
Bits        Field    Use
=========== ======== =========================================================
15:0        marker   16'hC5A3, or 16'h3A5C in the go block
20:16       lane     Sender's physical lane number
21          ack_seen Sender has seen the peer ready and accepts to go up
22          ready    Sender's receiver is locked and aligned
23          kept     Sender's ``link_kept_o`` (section 8)
25:24       rsvd     Zero
37:26       rx_map   Sender's receive map (section 6)
45:38       lg0      ``last_good_i[0]``
53:46       lg1      ``last_good_i[1]``
54          seqv     ``seq_valid_i``
55          frame    Set on every 16th block, on all lanes in the same cycle
63:56       check    CRC-8 over bits 55:0
=========== ======== =========================================================

All lanes carry the same fields in the same cycle, so the check of each lane is
the check of the common fields XORed with a constant for its lane number. A
disabled unit sends zero on every lane.

4 Block lock
============

Each lane keeps its last two PHY words as a 128-bit window, the older word in
the low half. A block at bit offset k (0 to 63) is window bits k+63 down to k.
The unit compares the marker at all 64 offsets in parallel and takes the lowest
match at or above a search start. It then sets the barrel shift to that offset
and, two cycles later, checks marker and CRC on the shifted word every cycle.

* Lock is confirmed after 4 consecutive good blocks at one offset.
* A bad block before that rejects the offset. The search start moves past it,
  so a copy of the marker inside the block costs one attempt.
* A locked lane loses lock after 4 consecutive bad blocks.

A good block is one with either marker and a correct check. Only one CRC-8
tree and one shifter per lane are needed, because the marker comparison alone
chooses the candidate offsets.

A lane locks 7 cycles after the first whole block is in its window (one cycle
to pick, two to settle, four good blocks). Every rejected offset adds 4 cycles.

5 Lane order and failed lanes
=============================

The unit waits until all 18 lanes are locked, or until 64 cycles have passed
since the first lane locked. It then compares the lane field of every locked
receive lane j with j (straight) and with 17-j (reversed). The order that more
lanes agree with is taken, and ``reversed_o`` shows it. A lane that is not
locked, or whose lane number does not fit the order taken, has failed. Failed
lanes are written to ``lock_fail_o`` in peer lane numbering and stay there until
the next evaluation.

Failed lanes are counted together with the lanes that ``rx_map_i`` already
leaves out. More than two is a training error. ``train_err_o`` pulses and
training starts again. An order other than straight or reversed therefore ends
as a training error unless it moves at most two lanes.

When the evaluation is no training error, every failed lane that is enabled
in ``lane_en_i`` and that ``rx_map_i`` does not leave out is reported on
``fault_o`` for one cycle, with ``fault_half_o`` from the advertised map. Two
such lanes are reported in consecutive cycles, the lower first. The top level
logs each report as ERR_LANE_FAULT with the training bit set. Because the held
map follows the advertised one while the plane is down, a lane is not reported
again when training restarts.

6 Lane map
==========

The receiver advertises the map that it will use, and the peer's transmitter
adopts it. The advertised map is formed by ``train_rx_map`` in thc_train_pkg
from ``rx_map_i`` and the failed lanes. The top level must load thc_lane's
``rx_map_init_i`` from the same function, and the peer's ``peer_rx_map_o`` into
its ``tx_map_init_i``. A lane that ``rx_map_i`` leaves out stays out after
retraining.

The map rule is given in the table below, with "out" the failed lanes plus the
lanes that ``rx_map_i`` leaves out (its spare column and its half-width lane).

=============================== ==============================================
Lanes out                       Advertised map
=============================== ==============================================
No failed lane beyond rx_map_i  ``rx_map_i`` unchanged
None, or the spare lane alone   Straight, spare unused
One lane c below 17             Spare carries column c
The spare lane and lane c       Half width without lane c, spare unused
Lanes a < b, both below 17      Spare carries column a, half width without b
Three or more                   Training error
=============================== ==============================================

7 Deskew
========

After the bit shift each lane delivers one block per cycle, but lanes can be
several cycles apart. Because every block looks alike, the frame bit marks one
block in 16 on all lanes at once. Each receive lane counts cycles modulo 16
from its last frame block, so a frame block lost to a bit error leaves the
count right. Alignment takes the first cycle in which every used lane has seen
a frame since training started, every count is at most 6 and one count is 0.
The counts are then the lane delays. Because 16 is more than twice 6, the
frames behind those counts left the peer in the same cycle.

Every lane writes its shifted word, with its good and go flags, into its own
8-entry thc_ram_1r1w every cycle. The lane with delay d reads the entry written
d+1 cycles ago, so the lane that arrives last passes with no extra delay. The
buffers cover 6 cycles of lane-to-lane skew after the bit shift. More skew
never aligns, and after 64 cycles in alignment ``train_err_o`` and
``train_unaligned_o`` pulse and training starts again.

Two cycles after alignment the frames are checked at the output. Frames that
do not coincide on all used lanes restart training, and so does a used lane
that loses lock before the go block.

8 Handshake and exit
====================

The handshake uses the fields of the peer's blocks after deskew, taken from the
lowest used lane that has a good block in that cycle. ``peer_valid_o`` is set
by a good block and cleared after 4 cycles in a row without one. The fields
hold their values in between, so a single bit error cannot withdraw an ack
just before the exit.

The state that the unit handshakes with is ``link_kept_o``. It follows
``state_kept_i`` while the unit sends no ``ack_seen``. From the cycle whose
comparison starts the ack it is held until the ack is withdrawn or training
starts again, so it stays the same through the ack blocks, the go block and
the whole link. The ``kept`` field of every block carries it, and the top
level starts link retry with it.

1. A side sends ``ready`` once its receiver is aligned.
2. A side starts ``ack_seen`` while its receiver is aligned, the peer shows
   ``ready``, ``hold_i`` is low and the peer's ``kept`` equals
   ``link_kept_o``.
3. A side that sends ``ack_seen`` goes on sending it until ``hold_i`` rises,
   training starts again, or the peer's blocks show ``ready`` with a
   ``kept`` other than ``link_kept_o``. A peer that has sent its own ack
   shows the held value, so the peer cannot have gone up on an ack that is
   withdrawn for its ``kept``. Missing or not-ready peer blocks do not
   withdraw it.
4. A side that has sent ``ack_seen`` for 4 cycles, still meets rule 3 and
   sees the peer's ``ack_seen`` with the same ``kept`` sets ``up_o``. It
   sends ack blocks for TxLead - 1 more cycles, then one go block on every
   lane, and from the next cycle it sends ``lane_tx_i``. The flit that the
   retry unit presents in the first cycle of ``up_o`` leaves thc_lane in the
   cycle the mux switches, so it follows the go block on the wire and is
   flit 0 of that direction.
5. The receiver sees the go block on its used lanes in one aligned cycle. The
   next cycle is flit 0, and ``lane_rx_valid_o`` is set from that cycle on
   while ``up_o`` is set.
6. A side whose receiver has not seen the go block in the first GoWait
   (1,024) cycles after its own go block pulses ``train_err_o`` and
   ``train_no_go_o``, drops ``up_o`` and starts training again.

Once ``up_o`` is set the unit is committed. Only ``retrain_i``, a low
``enable_i`` or the go wait of rule 6 stops it. The ``seqv``, ``lg0`` and
``lg1`` fields hold their values from the cycle before ``up_o`` rises to the
go block, so the go block carries the fields of the blocks before it.

Rule 4 makes every side send at least 4 acks before its go block. The peer
then sees the ack well before the go block arrives, so it has gone up by the
time the first flit reaches it, and ``lane_rx_valid_o`` never rises before
``up_o``. A go block that arrives at a side that has not gone up means that
the two sides disagree, as when ``hold_i`` rose after the ack was sent.
That side starts training again. The peer, which is already up, receives
training blocks, which its receiver never takes as flits, and link retry
with no traffic to send never takes the plane down. Rule 6 takes it down.

A side that holds state and sees the peer report an empty state runs peer-lost
cleanup under ``hold_i`` and clears ``state_kept_i``. The state bits then match
and the plane can come up. The top level sets ``state_kept_i`` once a plane
is up. Because ``link_kept_o`` is held, the other plane's link-up does not
withdraw an ack that the peer may already have acted on, and a plane that
started its ack while the side was empty links empty while the side stays
kept.

9 After up
==========

While up the unit transmits ``lane_tx_i`` and passes received words through the
fixed shift, deskew and order. Block lock and the frame check are frozen, and
nothing else is watched, because a plane that fails on data is taken down by
thc_llr through undecodable flits. ``retrain_i`` drops ``up_o`` and
``lane_rx_valid_o`` and starts training at once. ``enable_i`` low does the same
and sends zero until it rises again.

10 Timing
=========

The transmit path has one register, so a word on ``lane_tx_i`` is on
``phy_tx_o`` in the next cycle. ``up_o`` rises TxLead + 1 cycles before the
first flit is on ``phy_tx_o``. The receive path has six registers from
``phy_rx_i`` to ``lane_rx_o`` on the lane that arrives last: the two window
words, the shifted word, the buffer write, the buffer read and the output
register. Other lanes wait in the buffers to match it. The CRC-8 check, the
64-offset marker compare and the barrel shift each take one stage.

Training time after both sides start is the sum of these parts.

================================== ===========================================
Step                               Cycles
================================== ===========================================
First whole block at the receiver  Up to 7 (register, skew up to 4, window)
Block lock                         7, plus 4 per rejected offset
Waiting for a failed lane          64 after the first lock
Order and map                      3
Alignment                          Up to 16 + 6, plus 2 to settle
Handshake                          About 2 one-way trips plus 6
================================== ===========================================

The go wait of section 8 runs from the go block to the peer's go block and is
1,024 cycles, far above 2 one-way trips plus the 4 ack blocks of a peer that
follows.

The testbench requires both sides to be up and receiving flits within 200
cycles with no failed lane and within 280 cycles with failed lanes. The table
below gives the times measured by ``make test-train`` (8 seeds).

=================================== ====================
Case                                Cycles to both up
=================================== ====================
Clean start, random skew and offset 72
Training under bit errors           72 to 88
One or two failed lanes             130 to 136
Retrain of one side                 110
Reset of one side with cleanup      94 to 141
=================================== ====================

The retrain and reset cases include the 32 undecodable flits after which the
testbench's stand-in for the retry unit retrains the far side.

11 Verification
===============

The testbench (dv/train) joins two units through lane channel models that
apply a per-lane bit offset of 0 to 63, a per-lane skew of 0 to 4 cycles and a
lane order, and can hold lanes at zero. The bench also stands in for the top
level (state bit, cleanup under ``hold_i``, and a kept state from the other
plane being up, which turns off the cleanup) and for the retry unit (retrain
after 32 undecodable flits, or after 256 cycles up with no flits). The retrain
without flits is off in the phases of the handshake rules, because link retry
has none. Each channel can delay all of its lanes by up to 32 more cycles. A
peer model can take the place of side 1 toward side 0. It sends straight,
aligned blocks with its own ``ready``, ``ack_seen`` and ``kept`` and never a go
block, and side 1 is disabled while it runs. Its retry
stand-in offers a random word in every cycle of ``up_o``, and its lane
stand-in passes the word to ``lane_tx_i`` two cycles later, so TxLead is
checked against a transmit latency of 2. Every received word is checked
against a queue per direction, from flit 0 on, on every lane that did not
fail. The words offered in the last two cycles of ``up_o`` never reach the
wire and leave the queue when ``up_o`` falls. Failed lanes that are held at zero must read zero. At each link-up it
checks the peer fields, ``lock_fail_o``, ``reversed_o`` and the peer map
against its own map rule, that no side went up under ``hold_i`` and that the
state bits matched. It checks every transmitted training block against a
bit-serial CRC-8 that is itself checked against the standard check value
(0xF4 over "123456789").

The phases are listed in the table below.

===================== ========================================================
Phase                 Expected result
===================== ========================================================
clean                 Both up with random offsets, skews and order
noisy training        One bit flipped in 16 of 1024 words per wire, both up
retrain               One side retrains, the far side follows, both up
reset                 One side reset in traffic, cleanup, both up
one stuck lane        Lock fail on that lane, spare map, both up
two stuck lanes       Half-width map, both up
swapped pair          Two lanes fail the order check, half-width map
lane lost in training A lane stops during alignment, training restarts
false markers         Marker copy in every block, offsets rejected, both up
hold                  No side up while one holds, up after release
kept during ack       Four wirings, one channel 12 to 30 cycles longer than the
                      other. The side that decides last becomes kept while it
                      sends its ack and the peer is up. Both up within 200
                      cycles, that side with ``link_kept_o`` clear, no retrain
no go from peer       The model acks and never sends a go block. Side 0 is up,
                      drops after 1,024 to 1,064 cycles with ``train_no_go_o``,
                      then comes up again after its cleanup
peer shows other      The model shows ``ready`` without an ack. The side's ack
state                 and ``kept`` stay while its ``state_kept_i`` rises, the
                      ack falls when the model shows the other state, and the
                      side acks and goes up with the new state
three stuck lanes     Training errors, no side up
rotated order         Training errors, no side up
===================== ========================================================

Noise stops in the cycle the first side goes up, because the testbench checks
flits exactly. Not covered: noise on flits, a lane that loses lock only
after the handshake (which is left to thc_llr by design), and a ``hold_i``
that rises while an ack is held.
