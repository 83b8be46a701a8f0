.. ============================================================================
.. txn.rst : transaction layer, pack, unpack and route
.. ============================================================================

==============================================
Transaction layer: pack, unpack and route
==============================================

1 Design
========

The transaction layer sits between the trackers (out_trk, in_trk and
snp_retry) and the two link retry units. It moves tracker messages into flits
and flits back into tracker messages, keeps the classes of each stream on
their own credits, and decides which plane carries each stream.

Every message belongs to one of two streams, chosen by ``stream_of`` of its
line address. A stream has five queue classes: request, snoop, response,
response data and writeback data. The two data classes are the two pools of
the stream's data store and never share a queue or a credit, so response data
never waits behind a writeback that waits for an in_trk entry or a
write-data buffer. A writeback crosses the link as one WB_DATA in the
writeback pool, with no request or grant of its own. Order is kept
inside one class of one stream. Order between classes, and between the two
data pools, is free.

The units are listed below. thc_pack and thc_unpack each hold the per-stream
and per-plane parts for the whole instance, so the top level has one of each.

==================  =====  =====================================================
Module              Count  Contents
==================  =====  =====================================================
thc_pack            1      Two thc_pack_stream, two thc_pack_flit, map register
thc_pack_stream     2      Transmit queues, transmit credits, credit returns owed
thc_pack_queue      10     Flop FIFO, two writes a cycle, head window of four
thc_pack_flit       2      Flit builder of one plane, flit register
thc_unpack          1      Two thc_unpack_flit, two thc_unpack_stream
thc_unpack_flit     2      Slot demux of one plane, credit message sum
thc_unpack_stream   2      Receive queues and data store of one stream
thc_unpack_queue    10     Banked RAM FIFO with a prefetch buffer
thc_route           1      Stream hash, stream-to-plane map, epoch
==================  =====  =====================================================

The types shared inside the layer are in the package ``thc_txn_pkg``. Every
unit runs on ``clk_i`` with the asynchronous active-low reset ``rst_ni``.
``flush_i`` clears pack and unpack to their reset state in one cycle. It is
meant for the peer-lost cleanup, after which both sides start with empty
queues.

2 Tracker interface
===================

2.1 Messages
------------

A tracker hands pack a ``txn_msg_t`` (108 bits) or, on a data class, a
``txn_dat_t`` (620 bits). The stream and the data flag of the header slot are
not part of the message, because the port that carries it fixes both. The
fields are listed below.

===========  =============  =====  ============================================
Type         Field          Bits   Use
===========  =============  =====  ============================================
txn_msg_t    ``mtype``      5      Message type (``msg_type_e``)
txn_msg_t    ``body``       103    ``txn_body_t``: epoch, gen, id_a, id_b,
                                   state, addr
txn_dat_t    ``msg``        108    Header of the data message
txn_dat_t    ``data``       512    The line
===========  =============  =====  ============================================

The type must belong to the class of the port (section 2.4), which pack
asserts in simulation. A message on the wrong port would be sent on that
port's credits but land in the queue of its type at the receiver.

2.2 Transmit ports
------------------

Each class of each stream has the three pack ports below, where X is ``req``,
``snp``, ``rsp``, ``rdat`` or ``wdat``. Messages are ``txn_msg_t`` on the
header classes and ``txn_dat_t`` on the two data classes.

==================  ====  ===============================  ===============================================
Port                Dir   Type                             Description
==================  ====  ===============================  ===============================================
``X_valid_i``       in    ``logic [2][TxLanes]``           Lane k of stream s offers a message
``X_i``             in    ``txn_msg_t/txn_dat_t [2][2]``   The messages
``X_ready_o``       out   ``logic [2]``                    The class queue of stream s takes every
                                                           offered lane this cycle
==================  ====  ===============================  ===============================================

Lane 0 is older than lane 1, and lane 1 may be offered only with lane 0.
``X_ready_o`` does not depend on ``X_valid_i``, and once asserted it stays
asserted until a message is taken or ``flush_i`` is raised. It is low in reset
and in the first cycle after reset. A tracker may withdraw an offer that has
not been taken.

2.3 Receive ports
-----------------

unpack delivers each header class of each stream on two lanes and each data
pool of each stream on one lane, with the ports below.

==================  ====  ===============================  ===============================================
Port                Dir   Type                             Description
==================  ====  ===============================  ===============================================
``X_valid_o``       out   ``logic [2][RxLanes]``           Header classes: lane k of stream s holds a
                                                           message
``X_o``             out   ``txn_msg_t [2][2]``             The messages, lane 0 older
``X_ready_i``       in    ``logic [2][RxLanes]``           The consumer takes lane k
``Y_valid_o``       out   ``logic [2]``                    Data pools (Y is ``rdat`` or ``wdat``)
``Y_o``             out   ``txn_dat_t [2]``                Header and line together
``Y_ready_i``       in    ``logic [2]``                    The consumer takes the message
==================  ====  ===============================  ===============================================

A consumer takes lane 1 only in a cycle in which it takes lane 0. A message on
lane 0 that is not taken stays there unchanged. When only lane 0 is taken, the
message on lane 1 moves to lane 0. The consumer decodes the type
to find its tracker. Response and data messages must be taken without waiting
for request or snoop progress, because their credits cover only the receive
queue. Requests and snoops may wait.

2.4 Classes
-----------

The classes, their message types and the peer queue sizes that set the
credits are listed below.

=========  ==========================================  ======================
Class      Message types                               Credits per stream
=========  ==========================================  ======================
req        RD_SHARED, RD_UNIQUE, UPGRADE               256
snp        SNP_SHARED, SNP_INV                         ``SnpEntries`` (64,
                                                       reduced build 8)
rsp        COMP, COMP_ACK, SNP_RSP, SNP_ACK, ERR_RSP   256
rdat       COMP_DATA, SNP_DATA                         256 lines
wdat       WB_DATA                                     128 lines
=========  ==========================================  ======================

3 Pack
======

3.1 Transmit queues
-------------------

Each class of each stream has a flop FIFO that takes two messages a cycle.
The header queues hold 8 messages and show the builder their four oldest. The
data queues hold 4 messages and show the oldest. A queue is ready while at
least two entries are free.

3.2 Transmit credits
--------------------

A counter per class per stream holds the credits for the peer's receive
queue. It starts at zero after reset and after ``flush_i``, and the peer's
first credit returns bring it to the full queue size. A message is sendable
only while its counter is above zero. The counter falls by the number of
messages of the class placed in a flit and rises by the credits that unpack
forwards from received MSG_CREDIT headers (``crd_rx_valid_i``, ``crd_rx_i``,
summed over both planes). A return that would take a counter above its queue
size is a credit overflow. The counter is then held at the queue size and
``err_crd_ovf_o`` pulses.

3.3 Credit returns
------------------

Pack also counts the credits owed to the peer. unpack reports the entries its
consumers take each cycle (``crd_free_i``), and these are added to a pending
count per class per stream. The pending counts start at the full queue sizes
after reset and after ``flush_i``, so the first credit messages after a reset
hand the peer its initial credits.

One MSG_CREDIT header carries the pending counts of all five classes of one
stream, each capped at 255, and the sent amounts are taken off the pending
counts. A stream's returns are sent on the plane that carries the stream, and
like its messages they wait while the stream is held. A return built for a
plane that is down would stay in that builder's flit register and never reach
the peer. A return is urgent when any class has a quarter of its queue size
pending or when a non-zero count has waited 8 cycles. An urgent return goes
ahead of all traffic. Any other non-zero return takes a header slot that no
message needs.

3.4 Flit builder
----------------

There is one builder per plane. It draws from every stream that the map puts
on its plane and that is not held. Each cycle it fills the four header slots,
lowest slot first, from the groups below in this order. The first of the two
streams alternates from flit to flit.

========  ==================================  ====================
Priority  Group                               Headers per flit
========  ==================================  ====================
1         Plane-down report                   0 or 1
2         Urgent credit return, per stream    0 or 1
3         Data message                        0 or 1
4         Responses, per stream               0 to 4
5         Snoops, per stream                  0 to 4
6         Requests, per stream                0 to 4
7         Other credit returns, per stream    0 or 1
========  ==================================  ====================

A group takes as many slots as it has sendable messages, up to the slots
left. At most one data message goes into a flit. Its header carries
``has_data`` and its line fills the data slot. The data message is picked
round-robin over the two pools of the streams on the plane. The data header
ranks with the responses, ahead of them, so a waiting line fills the data slot
of every flit. Unused header slots are MSG_NONE and an unused data slot is
zero.

The flit is registered. ``tx_valid_o`` and ``tx_slots_o`` stay unchanged until
``tx_ready_i``, and a new flit is built in the cycle the old one is taken, so
the builder can hand link retry a flit every cycle. Counts in the allocation
are thermometer codes, which keeps the running sum over the groups at two gate
levels a group.

3.5 Other ports
---------------

The ports of pack other than the tracker ports are listed below.

=====================  ====  ======================  ==============================================
Port                   Dir   Type                    Description
=====================  ====  ======================  ==============================================
``stream_plane_i``     in    ``logic [2]``           Plane that carries stream s
``stream_hold_i``      in    ``logic [2]``           Stream s sends no message
``pdown_valid_i``      in    ``logic [2]``           Plane-down report to send on plane p
``pdown_i``            in    ``pdown_body_t [2]``    Its body
``pdown_ready_o``      out   ``logic [2]``           Report taken
``tx_valid_o``         out   ``logic [2]``           Flit for link retry of plane p
``tx_slots_o``         out   ``slots_t [2]``         The flit
``tx_ready_i``         in    ``logic [2]``           Link retry takes the flit
``credit_o``           out   ``crd_vec_t [2]``       Transmit credits, for status
``pending_o``          out   ``crd_vec_t [2]``       Returns owed, for status
``crd_rx_valid_i``     in    ``logic [2]``           Credits returned by the peer, from unpack
``crd_rx_i``           in    ``crd_rx_vec_t [2]``    Their counts per class
``crd_free_i``         in    ``crd_free_t [2]``      Receive entries freed this cycle, from unpack
``err_crd_ovf_o``      out   ``logic``               Credit overflow (section 6)
``err_crd_info_o``     out   ``err_info_t``          Its stream and context
``flush_i``            in    ``logic``               Clear to the reset state
=====================  ====  ======================  ==============================================

The map and hold inputs are registered in pack, so a change applies one cycle
after route makes it. One plane-down report per plane is held in pack until
its builder sends it, and ``pdown_ready_o`` is low while one is held.

4 Unpack
========

4.1 Ports
---------

The ports of unpack other than the tracker ports are listed below.

=====================  ====  ======================  ==============================================
Port                   Dir   Type                    Description
=====================  ====  ======================  ==============================================
``dlv_valid_i``        in    ``logic [2]``           Flit delivered by link retry of plane p
``dlv_slots_i``        in    ``slots_t [2]``         Its slots
``crd_rx_valid_o``     out   ``logic [2]``           Credits returned by the peer for stream s
``crd_rx_o``           out   ``crd_rx_vec_t [2]``    Their counts per class, both planes summed
``crd_free_o``         out   ``crd_free_t [2]``      Entries taken by consumers this cycle
``pdown_valid_o``      out   ``logic [2]``           Peer's plane-down report received on plane p
``pdown_o``            out   ``pdown_body_t [2]``    Its body
``count_o``            out   ``crd_vec_t [2]``       Receive queue occupancy, for status
``err_crd_ovf_o``      out   ``logic``               Receive overflow (section 6)
``err_crd_info_o``     out   ``err_info_t``          Its stream and context
``err_bad_opcode_o``   out   ``logic``               Header dropped (section 6)
``err_bad_mtype_o``    out   ``msg_type_e``          Type of the first header dropped
``err_clash_o``        out   ``logic``               Stream on both planes (section 6)
``err_clash_mtype_o``  out   ``msg_type_e``          Type of plane 1's first message dropped
``flush_i``            in    ``logic``               Clear to the reset state
=====================  ====  ======================  ==============================================

4.2 Slot demux
--------------

A delivered flit is decoded in the cycle ``dlv_valid_i`` is high and
registered. Each header slot is sorted by stream and class. A credit message
is passed to the credit sum, and a plane-down report goes to route on
``pdown_valid_o`` and ``pdown_o`` of that plane. A header of an undefined
type, a data type without ``has_data``, another type with it, or a second
data header in one flit is dropped and raises ``err_bad_opcode_o`` for one
cycle. The other slots of the flit are kept.

A stream must arrive on one plane at a time. Route moves a stream between
planes only after the old plane has delivered its last message of the stream.
If both planes deliver messages of one stream in the same cycle, the messages
of plane 1 are dropped and ``err_clash_o`` pulses.

4.3 Receive queues
------------------

Each header class of each stream has a queue of its credit size, built as four
banks of thc_ram_1r1w so that a whole flit of one class (up to four headers)
is written in one cycle. Header k of the flit goes to the bank that follows
the bank of header k-1. Reads fetch the two oldest entries each cycle into an
eight-entry flop buffer, and the tracker ports show the two oldest entries of
that buffer. Fetches count reads still in flight, so the buffer never
overflows. Eight entries cover the entries being delivered, the reads in
flight and the reads being issued at two a cycle.

While the banks hold nothing and no read is in flight, a flit part is
written straight into the flop buffer, provided the buffer has room for a
whole part. A message then reaches the tracker port one cycle after the
demux register instead of three. The select of this bypass uses registered
counts only.

Each data pool of each stream is the same queue with one bank and one lane
(256 entries for response data, 128 for writeback data, 620 bits each), so the
line is handed over with its header. A header class takes at most four
messages a cycle and a pool at most one, since a flit holds one line.

4.4 Credit returns and overflow
-------------------------------

A queue position counts as used from the cycle a message is written until the
cycle a consumer takes it, and the entries taken each cycle go to pack as
``crd_free_o``. A flit part that does not fit in the free space of its queue
is a credit overflow. The messages of that class in the flit are dropped, no
credit is returned for them, and ``err_crd_ovf_o`` pulses one cycle later. The credit fields of all credit
messages of one plane are summed per stream one cycle after the decode, and
the sums of both planes go to pack.

5 Route
=======

5.1 Stream-to-plane map
-----------------------

Route looks up the stream of a line address for the trackers (``stream_of``,
an XOR fold of the line address) and keeps the map below.

=====================  ============================  ===========================
Planes up              Stream 0                      Stream 1
=====================  ============================  ===========================
Both                   Plane 0                       Plane 1
Plane 0 only           Plane 0                       Plane 0
Plane 1 only           Plane 1                       Plane 1
Neither                Unchanged, held               Unchanged, held
=====================  ============================  ===========================

Every change of the map advances the 4-bit epoch by one. A stream is held while the plane that
the map gives it is down. After reset the map is the both-planes map and the
epoch is zero.

5.2 Failover and restore
------------------------

The failover and restore machine, its ports, plane states, stream holds and
recovery are described in "Route: stream map, failover, restore", sections
2 to 8. In short, on a plane-down route holds every stream that rode the dead plane, freezes its receiver, sends a
plane-down report over the survivor, and releases the held streams on the
survivor only after link retry has tunneled the dead plane's flits. On
restore it waits until the survivor's link retry is idle before it moves a
stream back. Every map change advances the epoch by one.

6 Errors
========

The error outputs are listed below. Each is a one-cycle pulse per event. The
context beside it is that of the lowest stream, plane and class in error. A
credit overflow gives the class as ``msg_class_e`` in bits 2:0 and the pool in
bit 3 (1 for the writeback pool), and pack's sets bit 30 because each of its
overflows is a credit return. The logs of in_trk and out_trk for a link
message take as PLANE the plane that carries the message's stream, set in
thc_txn from ``stream_plane_i``.

=========================  ======  ===================================================
Output                     Unit    Condition
=========================  ======  ===================================================
``err_crd_ovf_o``          pack    Credit return above the peer's queue size
``err_crd_ovf_o``          unpack  Messages arriving without queue space, dropped
``err_bad_opcode_o``       unpack  Undefined type or wrong data flag, header dropped
``err_clash_o``            unpack  One stream delivered on both planes in one cycle
``err_recovery_tmo_o``     route   An old-epoch entry still open RECOVERY_TIMEOUT cycles after the handoff
=========================  ======  ===================================================

7 Zero-load latency
===================

The bridge latency limit is 32 cycles one way at zero load, from a d2b port
to the peer's b2d port with the backplane delay left out (Thurso-CCB
interface specification, section 8). The table below gives the cycles of
every unit on the way for five paths: a request (RD_SHARED from a cache to
the peer's home), completion data (COMP_DATA from the home back to the
cache), a snoop (SNP_INV from a home to the peer's caches), a snoop answer
(SNP_RSP or SNP_DATA back to the home) and the COMP of a writeback (from the
home to the cache). A unit's cycles count from the cycle a message is on its
input to the cycle it is on the input of the next unit. Where the answer
column gives two figures, the first is for SNP_RSP and the second for
SNP_DATA.

===================  ======================================  =======  ====  =====  ======  ====
Unit                 Stages                                  Request  Data  Snoop  Answer  COMP
===================  ======================================  =======  ====  =====  ======  ====
fab_port receive     Port register (not on the data          2        1     2      2, 1    2
                     channel), checks, buffer write
out_trk              Request queue, allocation into the      2        \-    \-     \-      \-
                     link request queue
snp_retry            ID allocation register                  \-       \-    1      \-      \-
in_trk               Request and answer paths below          \-       4     \-     5       3
pack                 Class queue, flit builder and flit      2        2     2      2       2
                     register
llr transmit         Source select and RAM write, slot       4        4     4      4       4
                     register, first CRC stage, CRC fold
                     and output register
lane transmit        Parities and flit map, overall parity   2        2     2      2       2
                     and spare mux
train transmit       Output register                         1        1     1      1       1
backplane            Left out (64 cycles in the top-level    \-       \-    \-     \-      \-
                     testbench)
train receive        Window words, shift, deskew buffer      6        6     6      6       6
                     write and read, output register
lane receive         Row and column checks, syndrome,        3        3     3      3       3
                     correction
llr receive          Slot partials, CRC compare, delivery    3        3     3      3       3
                     register
unpack               Slot demux register, receive queue      2        2     2      2       2
                     buffer
in_trk               Request and snoop paths below           4        \-    5      \-      \-
snp_retry            Answer hold register                    \-       \-    \-     1       \-
out_trk              Answer register (through                \-       3     \-     \-      3
                     rsp_dispatch), lookup, die buffer
fab_port transmit    Arbitration and output register         1        1     1      1       1
Total                                                        32       32    32     32, 31  32
===================  ======================================  =======  ====  =====  ======  ====

The in_trk stages of each path are listed below.

========  ===================================================================
Path      in_trk stages
========  ===================================================================
Request   Lookup register, allocation, die request register and queue
Data      Die data queue, lane register, lookup, link data queue
Snoop     Snoop table stages 1, 2 and 3, output register, die snoop queue
Answer    Die response or data queue, lane register, cache answer queue,
          snoop table stage 3, output register
COMP      Die response queue, lane register, lookup
========  ===================================================================

in_trk holds an answer of the home in its die data queue and a lane
register before the lookup, which out_trk does not need for a request, and
out_trk completes the line one cycle sooner than in_trk sends a request to
the home. The die data channel has no port register in fab_port instead (a
lane is checked and buffered in the cycle it arrives), so the request and
data paths both take 32 cycles.

Bypasses take the figures to the budget, each selected from registered
counts only. The RAM buffers of fab_port and out_trk (thc_fab_port_lines)
and the receive queues of unpack write an arriving message straight into
their flop output buffer while their banks are empty. Without this a RAM
buffer adds two cycles (bank write and fetch), and the data path, which
passes two such buffers that the request path does not, would be five
cycles slower than a request instead of one. The fall-through queues of
in_trk and snp_retry show a push into an empty queue at their head in the
push cycle. These are snp_retry's die snoop queues, its snoop queues toward
pack and its die answer queues, and in_trk's snoop answer queues and link
response queues (the inbound tracker and snoop retry document, section
2.5). in_trk's snoop table also picks a snoop from an
empty link snoop queue in the cycle it arrives.

A cache answer reads no snoop table word, so when snoop table stages 1
and 2 are empty it goes from the head of the cache answer queue straight
into stage 3 (the inbound tracker and snoop retry document, section 2.4).
snp_retry reads the home record of an answer in the cycle it takes the
answer from unpack, so an accepted answer enters the die answer queue in its
check cycle, which is still the arrival that the snoop timer counts. The
cache answer queue has no fall-through, because that would carry the lane
register through the table's pick in one cycle, which missed 480 MHz by
79 ps in ``make synth SYN_TOP=thc_in_trk``.

The request, snoop and response channels keep their port register. Taking
it out of every channel took the request and data paths one cycle lower
(31 and 32 cycles), but the one-plane target 1 run then fell to 89.4% of
data slots busy, and only the data channel needs the cycle.

The request and data figures are measured by the latency run of ``make
test-top``, which sends one request at a time on lines of both streams. The
snoop, answer and COMP figures are measured by its latency_snoop run, which
snoops lines that cache 0 holds shared and exclusive and writes back a
modified line, one message at a time on both streams.

8 Verification
==============

The unit testbench (``make test-pack``) joins two pack and unpack pairs
through an ideal in-order channel per plane in each direction, which stands in
for link retry with a fixed delay and a random ready. Random messages of every
class go both ways on both streams, with random backpressure at the tracker
ports. The reference model is one FIFO per source side, stream and class. It
checks that every message arrives exactly once, in order, with its line.
After each phase the sources stop and the testbench waits for quiescence.
Then it checks that every credit came home, that the credits returned on the
link equal the initial credits plus the messages sent, and that every receive
queue is empty.

Each side also has a small map model in the testbench in place of route,
whose map drives its pack. The reference model checks the stream lookups,
the map and the epoch of both sides in every cycle. Route has its own unit
testbench (``make test-route``).

The phases are listed below. Three seeds run at full size and one at the
reduced size.

====================  ========================================================
Phase                 Checks beyond delivery and credits
====================  ========================================================
Random                Backpressure at every port and at the channel
Independence          Requests are not taken at one side. The request credits
                      of the other side reach zero with at least 256 requests
                      held, while every response, snoop and line that it sent
                      is delivered
One plane             Plane 1 down, then plane 0 down, so that route puts
                      both streams on the live plane, with a plane-down
                      report on each side
Saturation            Channel delay 96 cycles each way, all ports offering and
                      taking every cycle, data-slot occupancy over 4,000
                      cycles must be at least 90%
Reset                 Side 0 reset and side 1 flushed in mid-traffic, no
                      tracker port ready in reset, traffic resumes after it.
                      Plane 1 takes no flit from the reset on and is down
                      until the phase drains, so every initial credit return
                      must come over plane 0
Errors                Flits put into the channel with an undefined type, two
                      data headers, a credit return above the queue size, one
                      stream on both planes at once, and snoops past the
                      receive queue. Each error output must pulse, and the
                      messages that must be kept must arrive
====================  ========================================================

The results below were measured by ``make test-pack``.

======================================================  ====================
Result                                                  Value
======================================================  ====================
Data-slot occupancy under saturation, each plane and    100%
direction
Shortest delay from pack input to unpack output over    11 cycles
a 6-cycle channel
Messages taken per cycle at one side under saturation,  req 2.33 to 2.37,
both streams together (full size, three seeds)          snp 0.61 to 0.62,
                                                        rsp 2.47, rdat 1.00,
                                                        wdat 1.00
======================================================  ====================

Under saturation the snoops and responses are limited by their credits. The
credit loop of the saturation phase is about 210 cycles (the 192-cycle channel
round trip, the pipelines and the wait for a credit message). Over it, 64
snoop credits per stream allow about 0.3 snoops per stream per cycle, the 8 of
the reduced build about 0.04, and 256 response credits about 1.2 responses.

9 Known limitations
===================

* A flit that waits in a builder's register when its plane goes down is not
  sent until that plane is up again, and its messages then arrive after later
  messages of their streams on the survivor. The failover machine must hand
  this flit over with the replay.
* The testbench runs the flush of one side only together with a reset of the
  other side, as on a peer loss. A flush alone is not tested.
* The testbench does not start the units from a random state. Two seeds with
  random initial flop values passed in the simulator, but no make target runs
  them yet.
