.. ============================================================================
.. interface.rst : thc_top interface and register datasheet
.. ============================================================================

==================================
Thurso-CCB interface specification
==================================

1 Overview
==========

Thurso-CCB is a coherent backplane bridge. One thc_top instance joins the
coherent fabric of its socket die to one peer socket over two planes. Each
plane has 18 lanes in each direction, and each lane carries 64 bits per
cycle through the PHY. On the die side the bridge speaks a four-channel
coherent interface (request, snoop, response and data) with 64-byte lines,
MOESI states and per-channel credits.

Every line belongs to one of two streams, chosen by a hash of the line
address. Stream s normally rides plane s, and all messages for one line
travel in that line's stream. When a plane fails, its stream moves to the
surviving plane without a lost or duplicated message, and moves back when the
plane is restored.

1.1 Block diagram
-----------------

The units of one instance are shown below. The units on the right of route
exist once per plane.

::

   die side                                                           backplane side

                +----------+   +-----------+   +-------+   +--------+   +-----+   +------+   +-------+
   d2b_* ------>|          |-->|  out_trk  |-->|       |-->|  pack  |-->|     |-->|      |-->|       |--> phy_tx_o[p]
                | fab_port |   |  in_trk   |   | route |   |        |   | llr |   | lane |   | train |
   b2d_* <------|          |<--| snp_retry |<--|       |<--| unpack |<--|     |<--|      |<--|       |<-- phy_rx_i[p]
                +----------+   +-----------+   +-------+   +--------+   +-----+   +------+   +-------+
                                                             one chain per plane p (p = 0, 1)

   APB4 ------> csr ------> irq_o            (configuration, status and counters of all units)

The outbound path runs from fab_port through a tracker (out_trk for local
requests, in_trk for answers to the peer's requests and snoops, snp_retry
for local snoops), route, pack, link retry (llr), the lane unit and
training. The inbound path is the reverse.

1.2 Clock and reset
-------------------

The block has one clock, ``clk_i`` (480 MHz), for the die interface, the
link logic, the PHY interface and the APB4 port. ``rst_ni`` is an
active-low asynchronous reset, synchronized inside the block for
deassertion. The block leaves reset two ``clk_i`` cycles after ``rst_ni``
rises. Reset behaviour is given in section 5.10.

1.3 Build sizes
---------------

Two builds exist. The reduced build is selected by the ``THC_REDUCED``
define and is reported in VERSION.REDUCED. Both bridges of a link must be of
the same build. The sizes that differ are listed below. All other figures in
this document hold for both builds.

==========================================  ==========  =============
Item                                        Full build  Reduced build
==========================================  ==========  =============
out_trk entries (local requests)            512         64
out_trk entries per stream (one bank each)  256         32
WBs waiting for a grant, per stream         64          32
Granted WBs open, per stream                180         16
in_trk entries                              256         32
in_trk snoop entries, retained lines        64          8
in_trk request entries (the rest)           192         24
Snoop IDs                                   256         32
Snoop credits per stream                    64          8
==========================================  ==========  =============

2 Ports
=======

2.1 Port list
-------------

The ports of thc_top are listed below. Types come from the package thc_pkg.
X stands for one of the channels req, snp, rsp and dat, and L for the lane
count of that channel (ReqLanes = 2, SnpLanes = 2, RspLanes = 4,
DatLanes = 2). The dat channel carries ``fab_dat_t`` and the others
``fab_msg_t``.

==========================  ======  =====================================  ==============================================
Port                        Dir     Type or width                          Description
==========================  ======  =====================================  ==============================================
``clk_i``                   in      1                                      Clock
``rst_ni``                  in      1                                      Asynchronous reset, active low
``phy_tx_o``                out     ``phy_word_t [1:0]`` (2 x 18 x 64)     Lanes to the PHY, one 64-bit word per lane
``phy_rx_i``                in      ``phy_word_t [1:0]`` (2 x 18 x 64)     Lanes from the PHY
``d2b_X_valid_i``           in      L                                      Die to bridge, lane valid
``d2b_X_i``                 in      ``fab_msg_t`` or ``fab_dat_t`` x L     Die to bridge, messages
``d2b_X_crd_o``             out     3 (CrdW)                               Credits returned to the die this cycle
``b2d_X_valid_o``           out     L                                      Bridge to die, lane valid
``b2d_X_o``                 out     ``fab_msg_t`` or ``fab_dat_t`` x L     Bridge to die, messages
``b2d_X_crd_i``             in      3 (CrdW)                               Credits returned by the die this cycle
``psel_i``                  in      1                                      APB4 select
``penable_i``               in      1                                      APB4 enable
``pwrite_i``                in      1                                      APB4 write
``paddr_i``                 in      12 (ApbAddrW)                          APB4 byte address
``pwdata_i``                in      32                                     APB4 write data
``pstrb_i``                 in      4                                      APB4 write strobes
``pprot_i``                 in      3                                      APB4 protection, ignored
``prdata_o``                out     32                                     APB4 read data
``pready_o``                out     1                                      APB4 ready
``pslverr_o``               out     1                                      APB4 error, for an unmapped address
``irq_o``                   out     1                                      Interrupt, level, active high
==========================  ======  =====================================  ==============================================

In ``phy_word_t``, word l is physical lane l (lane 17 is the spare), and
bit i of the word is unit interval i, sent first for i = 0.

2.2 Die message format
----------------------

A ``fab_msg_t`` is 71 bits and a ``fab_dat_t`` is 583 bits. Their fields are
listed below with bit positions inside the packed value.

=========  ================  ========  ====================================================
Bits       Field             Width     Meaning
=========  ================  ========  ====================================================
2:0        ``state``         3         MOESI state (``moesi_e``: I=0, S=1, E=2, O=3, M=4)
14:3       ``ack_id``        12        Handle the receiver uses to answer (section 3.4)
26:15      ``tag``           12        Names the receiver's transaction
66:27      ``addr``          40        Line address (physical address bits 45:6)
70:67      ``op``            4         Opcode (``fab_op_e``)
=========  ================  ========  ====================================================

In ``fab_dat_t`` the line occupies bits 511:0 (byte b of the line in bits
8b+7:8b) and the ``fab_msg_t`` header bits 582:512.

3 Die interface
===============

3.1 Channels and lanes
----------------------

Each direction has four channels. The request, snoop and data channels have
two lanes and the response channel has four. A lane carries one message in a
cycle in which its valid bit is set. In one cycle, lane j is older than lane
j+1, and a sender fills lanes from lane 0 upward, so the valid lanes of a
channel are always lanes 0 to n-1. The bridge obeys this on the b2d
channels. A die that leaves a gap breaks the protocol, and the bridge's
response to it is not specified.

The bridge takes the die's answers to the peer's requests and snoops by
stream, up to two rsp messages and one dat message a cycle for each stream,
in the order of their lanes. Inside the bridge, snoops and SNP_ACK from the
peer and snoop answers from the die (SNP_RSP and SNP_DATA) of one stream
share one snoop-table operation per cycle. Snoops from the peer therefore
reach the b2d snp channel at no more than one every two cycles per stream,
and fewer while snoop answers of that stream are being handled.

The opcodes allowed on each channel are listed below. The same sets hold in
both directions.

=======  ===================================================================
Channel  Opcodes
=======  ===================================================================
req      RD_SHARED (0), RD_UNIQUE (1), UPGRADE (2), WB (3)
snp      SNP_SHARED (4), SNP_INV (5)
rsp      COMP (6), COMP_ACK (7), WB_GRANT (8), SNP_RSP (9), ERR (10)
dat      COMP_DATA (11), SNP_DATA (12), WB_DATA (13)
=======  ===================================================================

3.2 Credits
-----------

Each channel runs on credits held by its sender. One credit allows one
message on one lane. The receiver of a channel returns credits on the
channel's ``crd`` port, from 0 to 4 in a cycle. The bridge does not check a
value above 4 on ``b2d_X_crd_i`` and adds it as given.

After reset the sender of a channel holds no credits. The receiver
returns its initial credits once it is out of reset and ready, and later
returns one credit for each message whose buffer space it has freed. No port
therefore accepts a transfer while the logic behind it is in reset. The
bridge returns the initial credits listed below, at no more than 4 a cycle,
starting after it leaves reset. The cycle in which the first credit appears
is not specified.

=======  ========================  =====================================
Channel  Bridge initial credits    Bridge credit limit for the die side
=======  ========================  =====================================
req      16                        255
snp      16                        255
rsp      32                        255
dat      16                        255
=======  ========================  =====================================

The credits of the rsp and dat channels are shared by the two trackers that
each feeds (out_trk takes COMP_ACK and WB_DATA, in_trk the rest), and the
bridge holds room for all of them at each tracker. A message on a d2b
channel therefore waits only for its own tracker, never behind a message
for the other one, as long as the other tracker's buffer does not hold all
credits of the channel. While it does, the die has no credit left for
either tracker.

The die may give the bridge any number of initial credits from 1 to 255 per
b2d channel. A credit return that takes the bridge's count for a channel
above 255 is a credit overflow (section 6), and the count stays at 255. A
message that the die sends on a d2b channel without a credit is a credit
overflow. It is dropped, and its credit is not returned. The bridge returns
the credit of any other message it drops for an error.

Response and data messages must always be sunk. The receiver of the rsp and
dat channels returns their credits without waiting for progress on any
request or snoop, and sizes its buffers so that this holds. Requests and
snoops may wait. The bridge meets this rule on the d2b channels, and the die
must meet it on the b2d channels. A writeback is therefore a request first
on each die, and its data follows only after the receiver on that die has
granted a buffer for it. On the link the line travels with the writeback
itself, under a writeback-pool credit, and no grant crosses the link
(section 3.5).

3.3 Message set
---------------

The bridge sees two roles on its die. A local cache sends requests to a home
on the peer and answers the peer's snoops. A local home answers the peer's
requests and snoops the peer's caches. The messages are listed below with
their senders, where d2b is die to bridge and b2d is bridge to die.

============  =====  ==========================================  ==========================================
Opcode        Chan.  d2b sender and meaning                      b2d receiver and meaning
============  =====  ==========================================  ==========================================
RD_SHARED     req    Cache reads a peer-homed line to share      Home receives a peer read
RD_UNIQUE     req    Cache reads a peer-homed line to own        Home receives a peer read to own
UPGRADE       req    Cache in S or O asks for ownership          Home receives a peer upgrade
WB            req    Cache writes back a dirty (M or O) line     Home receives a peer writeback
SNP_SHARED    snp    Home snoops peer caches, keep shared        Caches are snooped by a peer home
SNP_INV       snp    Home snoops peer caches, invalidate         Caches are snooped by a peer home
COMP          rsp    Home completes a peer UPGRADE or WB         Cache receives completion of UPGRADE or WB
COMP_ACK      rsp    Cache acknowledges a peer completion        Home receives the peer acknowledgement
WB_GRANT      rsp    Home grants a buffer for a peer WB          Bridge grants room for a WB, cache may
                                                                 send its writeback data
SNP_RSP       rsp    Cache answers a peer snoop without data     Home receives a peer snoop answer
ERR           rsp    Home refuses a peer request                 Cache request or home snoop failed
COMP_DATA     dat    Home completes a peer read with data        Cache receives read data
SNP_DATA      dat    Cache answers a peer snoop with data        Home receives snoop data
WB_DATA       dat    Cache sends writeback data after WB_GRANT   Home receives writeback data
============  =====  ==========================================  ==========================================

A cache writes back only dirty lines (M or O). Clean lines are dropped
without a message. A home answers RD_SHARED and RD_UNIQUE with COMP_DATA,
UPGRADE with COMP or COMP_DATA (section 3.6), WB with WB_GRANT or with COMP
(section 3.7), and any request with ERR when it refuses it. Completions of
RD_SHARED, RD_UNIQUE and UPGRADE require a COMP_ACK from the requester. COMP
of a writeback and ERR do not.

3.4 Field use
-------------

The tag of a message names the receiver's transaction and ack_id is the
handle that the receiver of a completion or grant uses in its answer. The
bridge hands out its own handles: j (in_trk request entry), n (in_trk snoop
entry), i (out_trk entry) and k (acknowledgement table entry). The die's own
tags are t (a cache request), h (a home handle) and hs (a home snoop). The
bridge copies die tags without change and does not interpret them. Which
free entry the bridge allocates for a handle is not specified, except that
the top bit of j and n (bit 7 of j and bit 5 of n in the full build, bit 4
of j and bit 2 of n in the reduced build) and of k (bit 8) is the stream of
the line. The field use on the die is listed below. The addr field holds the line address in
every message in both directions. Fields marked 0 are driven zero by the
bridge and ignored by the bridge when received.

A completion that needs a COMP_ACK reaches the requesting die with the
handle {g, k} in its ack_id. Bits 8:0 hold k, the acknowledgement entry of
the peer bridge that sent the completion. Bits 11:9 hold g, the loss
generation of the receiving bridge: the number of peer losses (section 5.9)
since its reset, modulo 8, when it took the completion from the link. The
die returns the whole handle in the tag of its COMP_ACK.

=========================  =====  ==========  ==========  ===================  =====
Message                    Dir    tag         ack_id      state                data
=========================  =====  ==========  ==========  ===================  =====
RD_SHARED, RD_UNIQUE       d2b    t           0           0                    no
UPGRADE                    d2b    t           0           0                    no
WB                         d2b    t           0           M or O (as held)     no
RD_SHARED, RD_UNIQUE,      b2d    j           0           0                    no
UPGRADE
WB                         b2d    j           0           as received          no
SNP_SHARED, SNP_INV        d2b    hs          0           0                    no
SNP_SHARED, SNP_INV        b2d    n           0           0                    no
COMP (for UPGRADE)         d2b    j           h           granted              no
COMP (for WB)              d2b    j           0           0                    no
COMP (for UPGRADE)         b2d    t           {g, k}      granted              no
COMP (for WB)              b2d    t           0           0                    no
COMP_DATA                  d2b    j           h           granted              yes
COMP_DATA                  b2d    t           {g, k}      granted              yes
COMP_ACK                   d2b    {g, k}      0           0                    no
COMP_ACK                   b2d    h           0           0                    no
WB_GRANT                   d2b    j           h           0                    no
WB_GRANT                   b2d    t           i           0                    no
WB_DATA                    d2b    i           0           0                    yes
WB_DATA                    b2d    h           0           as in the WB         yes
SNP_RSP                    d2b    n           0           final                no
SNP_RSP                    b2d    hs          0           final                no
SNP_DATA                   d2b    n           0           final                yes
SNP_DATA                   b2d    hs          0           final                yes
ERR (refused request)      d2b    j           0           0                    no
ERR (failed request)       b2d    t           0           0                    no
ERR (failed snoop)         b2d    hs          0           I                    no
=========================  =====  ==========  ==========  ===================  =====

A message whose tag names no bridge entry waiting for that opcode is an
unknown-ID error (section 6). The opcode decides which table the tag
indexes: COMP, COMP_DATA, WB_GRANT and ERR index the in_trk request
entries, SNP_RSP and SNP_DATA the in_trk snoop entries and WB_DATA out_trk.
The k of a d2b COMP_ACK names an acknowledgement entry of the peer bridge,
so it is checked there and not on this side. Its g is checked on this side
(section 5.9).

3.5 Flows
---------

The flows below use a cache C on socket A, a home H on socket B, and the
bridges of A and B. Link messages (section 4.5) are written in capitals with
their IDs. All messages of a flow travel in the stream of their line.

**Read (RD_SHARED, RD_UNIQUE, UPGRADE).**

1. C sends req RD_* or UPGRADE (tag t) to bridge A.
2. Bridge A allocates out_trk entry i and sends the request on the link
   with id_a = i and the epoch at which i was allocated.
3. Bridge B allocates request entry j and sends req (tag j) to H.
4. H answers dat COMP_DATA (tag j, ack_id h, state), or for UPGRADE rsp COMP
   (tag j, ack_id h, state).
5. Bridge B stores h in acknowledgement entry k, frees j and sends
   COMP_DATA or COMP with id_a = i, id_b = k.
6. Bridge A sends COMP_DATA or COMP (tag t, ack_id {g, k}, state) to C,
   with g its loss generation (section 3.4), and frees i.
7. C sends rsp COMP_ACK (tag {g, k}). Bridge A sends COMP_ACK with
   id_a = k.
8. Bridge B sends rsp COMP_ACK (tag h) to H and frees k.

**Writeback.** On each die the data of a writeback moves only after a
grant. On the link the line travels in the same message as the writeback
(MSG_WB_DATA), under a writeback-pool credit of the line's stream, and the
link carries no grant.

1. C sends req WB (tag t, state M or O) to bridge A. Once it holds room
   for the line (below), bridge A allocates out_trk entry i and sends rsp
   WB_GRANT (tag t, ack_id i) to C.
2. C sends dat WB_DATA (tag i). Bridge A sends WB_DATA with id_a = i, the
   epoch of i, the state of the req WB, the address and the line.
3. Bridge B takes the WB_DATA from its queue (the writeback credit
   returns), allocates request entry j and a write-data buffer, copies the
   line into the buffer and sends req WB (tag j, state as received) to H.
4. H sends rsp WB_GRANT (tag j, ack_id h). Bridge B sends dat WB_DATA
   (tag h) from the buffer and frees the buffer.
5. H sends rsp COMP (tag j). Bridge B frees j and sends COMP with id_a = i.
6. Bridge A sends rsp COMP (tag t) to C and frees i.

Bridge A grants a WB only while the line's stream has a free place in its
writeback line queue, which holds 16 lines per stream from the grant
until the line is passed to the flit builder. The builder's data queue
holds up to 4 more lines of the stream while they wait for writeback
credits, so at most 20 writebacks of a stream are granted while the peer
returns no writeback credit. A place is counted as used from
the WB_GRANT on, so the WB_DATA of step 2 is always sunk, whatever the
state of the link credits. The granted WBs of a stream hold at most 180 of
its 256 out_trk entries (section 1.3) from the grant until step 6, so its
other requests keep the rest while the peer holds the lines. The bound
covers the 16 line places, 4 builder lines, 128 writeback credits and 32
write-data buffers of the peer that a stream's writebacks can fill. Every WB
waits for its grant in its stream's grant queue (64 WBs, section 1.3)
without an out_trk entry, for at least one cycle and until a place is free
and its stream is below that bound, also while the WB's stream is held for
a failover (section 5.6). Grants of one stream are sent in arrival order,
and the other requests are passed on without waiting for them (section
3.8). A WB still in the grant queue
while bridge A answers new requests with ERR after a peer loss (section
5.9) is answered with ERR (tag t) without a grant.

H may answer the req WB of step 3 with COMP at once, without WB_GRANT, when
it does not need the data (section 3.7). Bridge B then frees the buffer
without sending the line and continues at step 5.

Bridge B treats the WB_DATA of step 2 as a request. It waits in the
writeback queue of its stream (section 4.9) until a request entry and a
write-data buffer are free, and its writeback credit returns only when it
is taken. That queue is separate from the queue of response data, so a
waiting writeback never holds up a COMP_DATA or SNP_DATA (section 3.7).

**Snoop.** Here the home H is on socket A and the snooped caches are on
socket B.

1. H sends snp SNP_SHARED or SNP_INV (tag hs) to bridge A.
2. Bridge A allocates a free snoop ID s of the line's stream (below), in no
   specified order, with its generation bit g. The bit is 0 at the first
   allocation of s after reset and toggles at each later one. Bridge A
   records its current epoch e and starts the snoop timer. It sends the
   snoop with id_a = s, gen = g, epoch = e.
3. Bridge B looks up s in its snoop table (section 3.7 gives the outcomes
   for a repeated ID). For a new snoop it allocates snoop entry n and sends
   snp (tag n) to its caches, at once or after a wait (section 3.7, new
   snoop that cannot go to the caches).
4. The caches answer rsp SNP_RSP (tag n, final state) or dat SNP_DATA
   (tag n, final state, data).
5. Bridge B frees n and sends SNP_RSP or SNP_DATA with id_a = s, gen = g and
   the latest epoch recorded for s. It keeps the line of a SNP_DATA in its
   retained-response buffer until step 7.
6. Bridge A accepts the response only if s is active with generation g and
   the epoch matches the entry. It sends rsp SNP_RSP or dat SNP_DATA
   (tag hs, final state) to H and frees s.
7. For a SNP_DATA only, bridge A then sends SNP_ACK with id_a = s, gen = g.
   Bridge B frees the retained line.

**Snoop IDs.** The top bit of a snoop ID (bit SnpIdW-1, bit 7 of id_a in
the full build and bit 4 in the reduced build) names the stream of the
snoop, so stream s uses the IDs s * SnpIds/2 to (s + 1) * SnpIds/2 - 1 (128
IDs per stream in the full build, 16 in the reduced build). An ID therefore
never moves to the other stream, and every message of one snoop (the snoop,
its retries, its response and SNP_ACK) travels in the stream that the ID
names. The snoop table of bridge B is split by stream on this bit, and a
snoop whose top ID bit does not name the stream it arrives in is dropped.

**Snoop retry.** The snoop timer of s expires T + 1 cycles after the cycle
in which bridge A allocated s or last sent it again, where T is
SNP_TIMEOUT.CYCLES. If no response has been accepted by then, bridge A
sends the snoop again in the expiry cycle with the same s and g and with
the entry's epoch plus one, modulo 16, logs ERR_SNP_TIMEOUT and restarts the
timer. From then on the entry accepts only responses that carry the new
epoch, and a response with any other epoch is dropped and counted
(ERR_STALE_EPOCH). A response checked in the expiry cycle is accepted, and
no retry is sent. After 15 retries the entry has used all 16 epoch values,
so it sends no further retry and waits for its response, or for the
peer-lost cleanup of section 5.9. The epoch of a snoop therefore does not
repeat while the snoop is open, and a late response to an earlier send
cannot be taken for the answer to the latest one. Only a new snoop takes
the current epoch of the map (step 2).

The retry leaves in the expiry cycle when all of the following hold:

* T is at least SnpIds/4 + 3 (67 in the full build, 11 in the reduced
  build).
* SNP_TIMEOUT has not been written since the last send of s.
* The snoop queue of the stream has room.
* No other retry of the same stream falls in that cycle. Two snoops of one
  stream expire together only when they were sent in the same cycle.

Otherwise the retry is sent later, at a pass of the timer's sweep, which
looks at every snoop ID once every SnpIds/4 cycles (64 and 8) and sends a
retry whose expiry has passed. A pass can be lost only to another retry of
the same stream in that cycle or to a full snoop queue, and the retry then
waits for the next pass. The window in which the retry leaves follows from
this and is listed below, in cycles after the previous send of s at bridge
A's snoop output, where T is the value of SNP_TIMEOUT.CYCLES at the pass.

=============================================  ==============================
Case                                           Retry leaves after the send
=============================================  ==============================
All four conditions hold                       T + 1
Only the first or second condition fails, and  T + 1 to T + SnpIds/4
the first pass after the expiry is not lost    (T + 64, T + 8)
The expiry cycle is lost to the third or       T + 2 to T + SnpIds/4 + 1
fourth condition, the next pass is not lost    (T + 65, T + 9)
Each further pass lost                         SnpIds/4 more
=============================================  ==============================

When SNP_TIMEOUT is written while s is open to a value that the time since
the send already exceeds, the retry leaves at the first pass after the
write instead. A retry never leaves before T + 1 cycles after the send.

The accepted answers follow from the same cycle. A response to any send of
s is accepted when it is checked no later than the cycle in which the retry
leaves, and a response checked in that cycle wins, so the retry is not
sent. A response checked after it carries an earlier epoch and is dropped
as stale. A response to the last send is accepted whenever it is checked.

At the PHY the window is fixed by two pipeline figures of bridge A, which
hold while no other message waits ahead of the snoop or the response in its
plane. They were measured on the full build by ``make test-top-failover``
(runs snoop_race and snoop_race_dirty) and are listed below.

=======  ======  ===========================================================
Figure   Cycles  From, to
=======  ======  ===========================================================
D_tx     10      Allocation or retry of s, to the snoop's flit on phy_tx_o
D_rx     15      Response's flit on phy_rx_i, to its check at bridge A
=======  ======  ===========================================================

A retry therefore leaves the PHY G cycles after the previous send of s,
with G the figure of the window above. A response (SNP_RSP or SNP_DATA)
that reaches bridge A's PHY no more than G - D_tx - D_rx cycles after that
send is accepted, and no retry is sent. A response that reaches it later is
dropped as stale, and the retry leaves G cycles after the send. When all
four conditions hold, G is T + 1 and the last accepted arrival is T - 24.

**Errors.** H may answer a request with rsp ERR (tag j). Bridge B frees j
(and the write-data buffer of a writeback that still holds one) and sends
ERR_RSP with id_a = i.
Bridge A sends rsp ERR (tag t) to C and frees i. The bridge also completes
requests and snoops with ERR when the peer is lost (section 5.9).

3.6 MOESI states
----------------

The bridge copies the state field of each message without checking it. The
states a home may grant and a cache may report are listed below, for the
reference model.

============  ===================  ===============================================
Request       Completion           Granted state
============  ===================  ===============================================
RD_SHARED     COMP_DATA            S, or E when no other cache holds the line
RD_UNIQUE     COMP_DATA            E, or M when dirty data is passed to the requester
UPGRADE       COMP or COMP_DATA    E or M
WB            COMP or ERR          None. The cache holds I after COMP or ERR.
============  ===================  ===============================================

A home answers an UPGRADE with COMP only when its directory shows that the
requester still holds a copy. When the requester has lost the line since it
sent the UPGRADE, for example to a SNP_INV that overtook the request, the
home answers with COMP_DATA. Before it grants an UPGRADE from a peer cache
in S, a home whose line is held in O by a cache on its own socket writes the
line back to memory. The grant invalidates the O copy, and without the write
the latest value would rest only in copies that can be lost before the COMP
arrives.

The outcome of a snoop depends on the state of the snooped line, as listed
below. With SNP_DATA, a final state of O means the cache keeps ownership of
the dirty line and the data is a copy. Any other final state passes the
dirty data to the home. A cache has a writeback open from its req WB until
the COMP, and it keeps the line and its data for that whole time, also
after it has sent WB_DATA.

===========  ==============  ==============================  =====================
Snoop        Cache state     Response                        Final state
===========  ==============  ==============================  =====================
SNP_SHARED   I               SNP_RSP                         I
SNP_SHARED   S               SNP_RSP                         S or I
SNP_SHARED   E               SNP_RSP or SNP_DATA             S or I
SNP_SHARED   O or M          SNP_DATA                        O, S or I
SNP_INV      I, S or E       SNP_RSP (E may use SNP_DATA)    I
SNP_INV      O or M          SNP_DATA                        I
Either       Writeback open  SNP_DATA                        I
===========  ==============  ==============================  =====================

3.7 Meeting on one line or one resource
---------------------------------------

The bridge does not serialize transactions per line. It forwards all
requests and snoops, and the homes serialize. The outcome of each case in
which two messages can meet on one line or one resource is listed below.

===============================  =================================================================
Case                             Outcome
===============================  =================================================================
Request on a busy line           Forwarded to the home like any other. The home serializes it.
Writeback crossing a snoop       The cache answers with SNP_DATA and final state I from the line
                                 it is writing back (section 3.6), before or after it sends
                                 WB_DATA, and the home takes the dirty data from that answer. A
                                 home whose directory no longer shows the writer as owner (O or
                                 M) completes the writeback with COMP and without a write, at once
                                 or after taking its WB_DATA. On the link the SNP_DATA and the
                                 WB_DATA travel in different pools and either can arrive first.
Request following a writeback    Not allowed. The die must send no request for a line while a
from the same socket             writeback of that line from the same socket is open (from its
                                 req WB until its COMP or ERR), whichever cache sends it. The
                                 bridge does not check this. The req WB reaches the home only
                                 after its line has crossed and bridge B has allocated it, so a
                                 later read could reach the home first, and the home, which sees
                                 one requester for the whole socket, would then write the stale
                                 line over the newer value.
Writeback waiting at bridge B    A WB_DATA from the link that finds no free request entry or
                                 write-data buffer waits at the head of its stream's writeback
                                 queue, and the writebacks behind it wait too. COMP_DATA and
                                 SNP_DATA do not wait for it, because they arrive in the
                                 response-data queue and go to out_trk and snp_retry. The
                                 homes can therefore finish reads that wait for snoop data from
                                 the writing side, and free the entries the writeback waits for.
Writeback waiting for room at    The req WB waits in its stream's grant queue in bridge A until its
bridge A                         stream's writeback line queue has a free place and its granted WBs
                                 are below their bound (section 3.5). The other requests
                                 of both streams pass it (section 3.8). A WB_DATA from the die is
                                 never refused or held for link credits, so SNP_DATA behind it on
                                 the data channel never waits for it.
Snoop crossing a completion      Free. A completion and a snoop for one line can pass each other.
                                 A home must not snoop a requester for a line before it has the
                                 requester's COMP_ACK for its read of that line.
Retry meeting a late response    A response in the same cycle as the timer expiry wins, and no
                                 retry is sent. A response with an epoch other than the entry's,
                                 or for an ID no longer active or of the other generation, is
                                 dropped and counted (ERR_STALE_EPOCH).
Repeated snoop ID, (s, g)        Retry. Suppressed. The entry, or the word of the waiting snoop,
active or waiting                records the new epoch, and the answer carries it.
Repeated snoop ID, (s, g)        Retry. Answered again from the retained line with the new epoch.
retained
Repeated snoop ID, (s, g)        Taken as a new snoop. The caches are snooped again and the answer
answered without data            carries the new epoch.
Snoop ID s retained under the    The new snoop is taken into its stream's wait queue, as below,
other generation                 and goes to the caches no earlier than the SNP_ACK for the old
                                 generation frees the line.
Snoop ID s active or waiting     Does not occur with a peer that follows section 3.5. The peer
under the other generation       reuses an ID only after it has accepted the answer to the latest
                                 send of its last use, which the bridge sends only after it has
                                 freed the entry. The bridge holds such a snoop at the head of
                                 its stream's snoop queue until the old snoop is answered, and
                                 logs no error.
New snoop that cannot go to the  A new snoop that finds no free snoop entry, retained line or room
caches                           toward the die, or finds snoops of its stream already waiting, is
                                 taken from the stream's snoop queue into the stream's wait queue,
                                 so the snoops behind it are taken and their SNP credits return
                                 as usual (section 4.9). The waiting snoops go to the caches in
                                 arrival order as a SNP_RSP or SNP_DATA from the die or a SNP_ACK
                                 from the peer frees an entry and a line. Retries and the
                                 repeated IDs of the rows above, other than an ID open under the
                                 other generation, are decided at once, so a retry never waits
                                 behind a waiting snoop. The wait queue holds at most one snoop
                                 per snoop ID of the stream and never fills. Every snoop sent to
                                 the die holds a line reserved for its answer, so a SNP_DATA from
                                 the die does not wait for a line.
SNP_ACK for a (s, g) that is     Dropped and logged (ERR_UNKNOWN_ID). This includes a SNP_ACK of
not retained                     the right generation for an ID that holds no retained line.
Request or WB_DATA with the      Dropped and logged (ERR_DUP_REQ). The requester ID of a WB_DATA
requester ID of an active        is its id_a. The bridge frees an entry before the completion
in_trk entry                     that lets the requester reuse its ID, so a conforming peer
                                 cannot cause this.
Handle reuse                     A bridge handle (i, j, k, n) may be reused as soon as its
                                 transaction step is done. The die must answer each handle
                                 once.
Two answers to one handle in     Taken in lane order, the rsp lanes before the dat lane. WB_GRANT
one cycle                        followed by COMP or ERR for one j completes the writeback: the
                                 home gets WB_DATA and the peer COMP or ERR_RSP. A second answer
                                 to a handle already answered, in the same cycle or later, is
                                 dropped and logged (ERR_UNKNOWN_ID).
Retry meeting a clean answer     A retry of (s, g) that reaches the bridge's snoop table in the
                                 cycle in which the die's SNP_RSP for (s, g) reaches it, or in
                                 either of the next two cycles, is answered again with SNP_RSP,
                                 the same final state and the retry's epoch, and the caches are
                                 not snooped again. The window is three cycles wide because the
                                 table takes the answer ahead of a retry that waits in the same
                                 cycle, and the answer's write of the freed word is passed to
                                 the operations taken in the two cycles after the answer. A
                                 later retry is taken as a new snoop, as for an ID answered
                                 without data. Other table operations taken between the answer
                                 and the retry can delay the retry beyond the window.
Snoop ID of the other stream     A SNP_ACK whose ID top bit (bit SnpIdW-1) is not the stream it
                                 arrived in, and a COMP_ACK whose k names the other stream, is
                                 dropped and logged (ERR_UNKNOWN_ID). A snoop with such an ID is
                                 dropped, as a snoop with an ID beyond the snoop IDs is, and
                                 no error is logged.
Credit overflow                  The message is dropped and logged (ERR_CREDIT_OVF).
Unknown target ID                A link message whose id_a, or a die message whose tag, names no
                                 entry waiting for it is dropped and logged (ERR_UNKNOWN_ID).
Bad opcode                       A die opcode not allowed on its channel, or a link message type
                                 outside section 4.5, is dropped and logged (ERR_BAD_OPCODE).
===============================  =================================================================

3.8 Order
---------

All messages of one line travel in one stream. On the link each class of
each stream is a FIFO, so the order within a class and stream is kept
across retry, failover and restore. Everything else is free. The order
seen at the die ports is listed below.

===========================================  ==========================================
Message pair (same stream)                   Order at the receiving die
===========================================  ==========================================
Two requests other than WB                   Kept
A WB and any other request                   Free (the WB crosses the link in the
                                             data class)
Two snoops                                   Kept, except that a retried snoop whose
                                             first copy was lost arrives late
Two responses, or two data messages          Free
Messages of different classes                Free
Messages of different streams                Free
===========================================  ==========================================

The bridge sorts the die's messages as they arrive, so their order at the
d2b ports holds only as listed below.

===========================================  ==========================================
Messages at one d2b port                     Order inside the bridge
===========================================  ==========================================
Two requests other than WB of one stream,    Kept
or two WBs of one stream
A WB and another request of one stream       Free. A WB waiting for its grant is
                                             passed by every other request until its
                                             stream's grant queue is full (section
                                             1.3).
Two requests of different streams            Free. A request that waits for an out_trk
                                             entry, a full grant queue or the link (as
                                             in a failover hold) is passed by the
                                             other stream's requests until 32 requests
                                             of its stream wait. The next one then
                                             holds the request channel.
Two messages of one channel for one tracker  Kept
COMP_ACK and another rsp message, or         Free. Each waits only for its own
WB_DATA and another dat message              tracker.
===========================================  ==========================================

A die's WBs that wait for the peer's write-data buffers hold no out_trk
entry until their grant and at most 180 of their stream's 256 entries (16
of 32 in the reduced build) after it, and hold up none of its other
requests until the grant queue of their stream is full.

4 Link format
=============

4.1 Flit geometry
-----------------

A flit is one cycle of one plane, 17 logical columns (lanes) by 64 rows
(unit intervals). Columns 0 to 15 carry payload and column 16 carries row
parity. Rows 0 to 62 carry payload and row 63 carries the column parities.
The coded flit is ``code_word_t``, one 64-bit word per logical column with
bit r in row r. Payload bit k (0 to 1007) sits in row k/16, column k%16.

================  ==================================  ===========================
Rows              Columns 0 to 15                     Column 16
================  ==================================  ===========================
0 to 62           16 payload bits                     Row parity r of the row
63                Column parities c0 to c15           Overall parity u
================  ==================================  ===========================

4.2 Product code
----------------

The code is the parity product code of "An on-communication multiple-TSV
defects detection and localization for real-time 3D-ICs", Section II.B, with
even parity throughout.

* r(i), for rows i = 0 to 62, is the XOR of the 16 payload bits of row i.
* c(j), for columns j = 0 to 15, is the XOR of rows 0 to 62 of column j.
* u is the XOR of all 1008 payload bits, which equals the XOR of the row
  parities and the XOR of the column parities.

All rows and columns of a coded flit then have even weight. The
receiver forms 64 row checks (the XOR of the 17 bits of each row) and 17
column checks (the XOR of the 64 bits of each column). The decision rule is
given below.

========================================  ====================================
Syndrome                                  Result
========================================  ====================================
All checks pass                           Clean
Exactly one row and one column fail       Correctable. The bit at that row
                                          and column is flipped.
Any other pattern                         Uncorrectable. The flit is not
                                          delivered.
========================================  ====================================

The code corrects any single flipped bit and flags any double. The CRC
(section 4.4) is checked after correction, so a miscorrected flit is not
delivered.

4.3 Payload and control field
-----------------------------

The 1008 payload bits (``payload_t``) are laid out as below. Rows 0 to 3
hold the control field, the CRC and slot bits 0 to 7. Rows 4 to 62 hold slot
bits only, which stay the same on every transmission of a flit.

=============  ===============  =================================================
Payload bits   Field            Contents
=============  ===============  =================================================
23:0           ``ctrl``         Control field, below
55:24          ``crc``          CRC-32 (section 4.4)
165:56         ``hdr[0]``       Header slot 0 (slot bits 109:0)
275:166        ``hdr[1]``       Header slot 1 (slot bits 219:110)
385:276        ``hdr[2]``       Header slot 2 (slot bits 329:220)
495:386        ``hdr[3]``       Header slot 3 (slot bits 439:330)
1007:496       ``data``         Data slot, one line (slot bits 951:440)
=============  ===============  =================================================

The control field (``ctrl_t``) is listed below. The control field and the
CRC are generated again on every transmission, replays included.

=======  ==============  ==================================================
Bits     Field           Meaning
=======  ==============  ==================================================
7:0      ``seq``         Sequence number of a sequenced flit, or for an
                         idle flit the next number to be assigned
15:8     ``ack``         Last sequence number delivered in order in the
                         reverse direction (cumulative)
16       ``seqd``        1 for a sequenced flit, 0 for an idle flit
17       ``nak``         Negative acknowledgement (section 5.2)
23:18    ``lane_code``   Lane-management code (section 4.6)
=======  ==============  ==================================================

An idle flit can leave ahead of up to two sequenced flits numbered before
it, so its seq can be up to three above the last sequenced flit on the wire.

An idle flit carries no messages. Its 952 slot bits hold a fill from a
32-bit Galois LFSR (polynomial x^32+x^22+x^2+x+1), with slot bit i equal to
LFSR bit i%32. Each plane transmitter has its own LFSR, set to 0x00000001 by
reset and when link retry starts from empty. An idle flit uses the current
LFSR value, and the LFSR then steps once. It shifts left by one and, if the
bit shifted out (bit 31) was 1, is XORed with 0x00400007. The first three
fills are 0x00000001, 0x00000002 and 0x00000004. The receiver checks code
and CRC of an idle flit and does not read its slots.

In a sequenced flit, unused header slots and a data slot without a data
message are zero.

4.4 CRC-32
----------

The CRC is the IEEE CRC-32 as zlib's ``crc32`` computes it
(reflected, polynomial 0x04C11DB7, initial value 0xFFFFFFFF, final XOR
0xFFFFFFFF). It covers the 122-byte message ``crc_msg_t`` = {slots, ctrl},
976 bits with ctrl in bits 23:0. Byte b of the message is bits 8b+7:8b, so
bytes 0 to 2 are ctrl bits 7:0, 15:8 and 23:16, and byte 3 is slot bits
7:0. The crc field holds the resulting integer, bit j of the field equal to
bit j of the value zlib returns. In Python the reference is
``zlib.crc32(msg.to_bytes(122, "little"))`` for the message as an integer.
Two values are given below for checking a model.

=================================================  ============
Message                                            CRC field
=================================================  ============
All 976 bits zero                                  0x2BCC01E5
ctrl = 0x01052A (seqd, ack 0x05, seq 0x2A), slots  0xCEEA131C
zero
=================================================  ============

4.5 Header slots and link messages
----------------------------------

A header slot (``hdr_t``, 110 bits) holds one message. Its common fields are
listed below.

========  ==============  =====================================================
Bits      Field           Meaning
========  ==============  =====================================================
4:0       ``mtype``       Message type (``msg_type_e``), MSG_NONE (0) for an
                          empty slot
5         ``stream``      Stream of the message's line, for a credit return
                          the stream whose space was freed, zero for a
                          plane-down message
6         ``has_data``    1 for a data-class message. Its line is in the
                          flit's data slot.
109:7     ``body``        One of the three bodies below
========  ==============  =====================================================

A transaction message uses ``txn_body_t``, whose fields sit in the header
as below.

========  ==============  =====================================================
Bits      Field           Meaning
========  ==============  =====================================================
10:7      ``epoch``       Epoch of a request or snoop send (section 3.5),
                          returned in snoop responses
11        ``gen``         Snoop ID generation bit
21:12     ``id_a``        Names the receiver's entry
31:22     ``id_b``        Handle for the answer
34:32     ``state``       MOESI state
74:35     ``addr``        Line address
109:75    ``rsvd``        Zero
========  ==============  =====================================================

The message types, their classes and their field use are listed below.
Fields shown as -- are zero. A transaction message carries its line
address in addr, and its stream field equals the XOR of the 40 address
bits.

================  ====  =====  ============  ======  ==========  =======  ========
Message           Code  Class  id_a          id_b    epoch, gen  state    has_data
================  ====  =====  ============  ======  ==========  =======  ========
MSG_NONE          0     --     --            --      --          --       0
MSG_CREDIT        1     LINK   credit body   --      --          --       0
MSG_PLANE_DOWN    2     LINK   pdown body    --      --          --       0
MSG_RD_SHARED     4     REQ    i             --      epoch       --       0
MSG_RD_UNIQUE     5     REQ    i             --      epoch       --       0
MSG_UPGRADE       6     REQ    i             --      epoch       --       0
MSG_SNP_SHARED    8     SNP    s             --      both        --       0
MSG_SNP_INV       9     SNP    s             --      both        --       0
MSG_COMP          12    RSP    i             k or 0  --          granted  0
MSG_COMP_ACK      13    RSP    k             --      --          --       0
MSG_SNP_RSP       15    RSP    s             --      both        final    0
MSG_SNP_ACK       16    RSP    s             --      gen         --       0
MSG_ERR_RSP       17    RSP    i             --      --          --       0
MSG_COMP_DATA     20    DAT    i             k       --          granted  1
MSG_SNP_DATA      21    DAT    s             --      both        final    1
MSG_WB_DATA       22    DAT    i             --      epoch       M, O     1
================  ====  =====  ============  ======  ==========  =======  ========

COMP_DATA and SNP_DATA draw on the response-data pool and WB_DATA on the
writeback pool (section 4.9). WB_DATA is the whole writeback on the link.
It carries the writer's out_trk entry i, the epoch of that entry, the state
of the req WB, the line address and the line. A flit holds at most one data
message. The receiver takes the header slots of a flit in order 0 to 3, and
a lower slot is older. A header with a type outside the table (codes 7 and
14 included), a has_data bit that does not match its class, or a second
data message in one flit is dropped as a bad opcode.

The credit return (``credit_body_t``) gives the credits freed for the
header's stream, at most 255 per class in one message.

========  ==========  ==============================================
Bits      Field       Credits returned
========  ==========  ==============================================
14:7      ``req``     Request queue entries
22:15     ``snp``     Snoop queue entries
30:23     ``rsp``     Response queue entries
38:31     ``rdat``    Response-data lines
46:39     ``wdat``    Writeback lines
109:47    ``rsvd``    Zero
========  ==========  ==============================================

The plane-down message (``pdown_body_t``) has two uses. A report tells the
peer that this side has taken plane ``plane`` down and gives the last
sequence number it delivered in order on that plane. A tunnel header
announces the replay of that plane's flits over the plane that carries the
message (section 5.6).

========  ================  =============================================
Bits      Field             Meaning
========  ================  =============================================
7         ``plane``         The plane that went down
15:8      ``last_good``     Report: last in-order sequence number received
                            on the plane. Tunnel header: the sequence number
                            before the first tunneled flit.
16        ``tunnel``        0 for a report, 1 for a tunnel header
24:17     ``tunnel_last``   Tunnel header: sequence number of the last
                            tunneled flit
32:25     ``outage``        Report: outage count of the plane (section
                            5.6). Tunnel header: zero, 0xFF for a void
                            item (section 5.6) or 0xFE for an empty item
                            (section 5.8).
109:33    ``rsvd``          Zero
========  ================  =============================================

Link messages are not credited. They are sent only in sequenced flits, so
link retry delivers each of them once. Credit returns and plane-down
messages may use any up plane.

4.6 Lane maps and lane-management codes
---------------------------------------

A lane map (``lane_map_t``, 12 bits) gives the physical lanes of one
direction of a plane. Its fields are listed below.

=======  ================  ===================================================
Bits     Field             Meaning
=======  ================  ===================================================
4:0      ``half_bad``      Physical lane left out in half width
5        ``half``          Half width
10:6     ``spare_col``     Logical column carried by the spare lane
11       ``spare_used``    The spare carries column spare_col
=======  ================  ===================================================

In full width, column c is on physical lane c, except that column spare_col
is on lane 17 when spare_used is set. In half width, the excluded lanes are
half_bad and, when spare_used is set, lane spare_col. The remaining
physical lanes in ascending order are the good lanes, and half-width lane i
(i = 0 to 8) is the i-th good lane. The straight map is all zero.

A physical lane that carries no column (the unused spare, a released lane
after its change is acknowledged, the lanes beyond the ninth good lane in
half width) carries the per-lane check pattern. The pattern contains ones,
zeros and transitions in every flit, and it never forms a valid training
block. Its value is internal to the lane unit and is not part of this
interface. A lane that training left out carries no defined value.

The lane-management codes (``lane_code_e``) are listed below. The receiver
of a direction asks for a change and the transmitter of that direction
answers, both through the lane_code field of the flits they send.

===========  ================  ========  ==============================================
Code         Name              Sent by   Meaning
===========  ================  ========  ==============================================
0x00         LC_NOP            both      No request
0x01-0x11    LC_SPARE(c)       receiver  Move column c = code - 0x01 onto the spare
0x12         LC_UNSPARE        receiver  Move the spared column back to its own lane
0x13-0x24    LC_HALF(l)        receiver  Half width without physical lane
                                         l = code - 0x13
0x25         LC_FULL           receiver  Leave half width
0x30         LC_GO             transm.   The new map applies from the flit after S-1,
                                         the first new sequenced flit sent with
                                         LC_GO (section 5.5)
0x31         LC_ACK            receiver  The new map is in use
Others       reserved          --        Treated as LC_NOP
===========  ================  ========  ==============================================

4.7 Half width
--------------

In half width a flit takes two cycles on nine lanes. The columns are placed
as below, where position i is half-width lane i of the map.

==========  ==================================  ===============================
Cycle       Positions 0 to 7                    Position 8
==========  ==================================  ===============================
First       Columns 0 to 7                      Column 8
Second      Columns 9 to 16                     Framing word 0xB4E19C2D7A630F58
==========  ==================================  ===============================

The framing word (``HalfFrameWord``) lets the receiver find the flit
boundary after a switch and after a replay. The receiver keeps its
two-cycle phase while the framing word appears where it expects the second
cycle, and it moves to a cycle in which the word appears at position 8 in
the other phase. The plane carries one flit every two cycles in half width.
Every flit, idle flits and replays included, is sent once over its two
cycles, and the idle fill steps once per flit.

4.8 Training blocks
-------------------

While a plane trains, each lane carries one training block (``train_blk_t``)
per cycle. The block occupies the 64-bit lane word, with bit 0 sent first.
Its fields are listed below.

=======  ================  ==========================================================
Bits     Field             Meaning
=======  ================  ==========================================================
15:0     ``marker``        0xC5A3, or 0x3A5C (inverted) in the go block
20:16    ``lane``          Sender's physical lane number
21       ``ack_seen``      Sender will go up once it sees the peer's ack_seen
22       ``ready``         Sender's receiver is locked, ordered and aligned
23       ``state_kept``    Sender holds transaction state (kept), else empty
25:24    ``rsvd_map``      Zero
37:26    ``rx_map``        Sender's receive lane map (valid with ready)
45:38    ``last_good_0``   Sender's last in-order receive sequence number, plane 0
53:46    ``last_good_1``   Sender's last in-order receive sequence number, plane 1
54       ``seq_valid``     last_good_0 and last_good_1 are valid
55       ``frame``         Set in every sixteenth block, on all lanes in the same
                           cycle
63:56    ``check``         CRC-8 over bits 55:0
=======  ================  ==========================================================

The check is the CRC-8 with polynomial x^8+x^2+x+1, initial value zero and
no final XOR, taken over bits 55 down to 0 with bit 55 first. It equals the
common CRC-8 (poly 0x07) over the seven bytes of bits 55:0, most significant
byte first. A block with marker 0xC5A3, lane 3 and all other fields zero is
0x710000000003C5A3.

4.9 Class credits
-----------------

Each stream has its own receive space per class, and the sender of a link
direction holds one credit counter per stream and class. One credit covers
one message (request, snoop, response) or one line (data). The initial
credits per stream are listed below.

======================  =========  ===============================================
Class or pool           Credits    A credit returns when
======================  =========  ===============================================
REQ                     256        in_trk takes the request from the queue
SNP                     64 (8)     in_trk takes the snoop from the queue
RSP                     256        the response leaves the queue
DAT, response data      256 lines  the line leaves the data store
DAT, writeback data     128 lines  in_trk takes the WB_DATA from the queue to
                                   allocate it
======================  =========  ===============================================

The figure in parentheses is the reduced build. The response-data and
writeback pools of a stream are delivered through separate queues (writeback
lines to in_trk, response data to out_trk and snp_retry), and a line at the
head of one never holds up the other. The
writeback pool is sized for the link round trip, because a WB_DATA holds its
credit from its send until bridge B takes it for allocation. Bridge A never
sends a WB_DATA without a writeback credit, and a line waiting for a credit
waits in its writeback line queue or in the flit builder's data queue of
its stream (section 3.5), never on the die data channel. A sender's counters start at zero after reset and after a peer
loss, and the receiver starts with its whole receive space owed as credit
returns, so its first credit messages once a plane links with both sides
empty (section 5.3) grant the values above. A count field carries at most
255, so a class of 256 is granted in two messages. The counters are kept
across retraining, failover and restore. A link message that arrives when its class has no free space,
and a credit return that would raise a counter above its initial value, are
credit overflows.

The credit returns of one stream that arrive in one cycle are added
together before this check, over all header slots and both planes, and a
sum above the initial value holds the counter at its initial value. When the
messages of one class and stream in a flit do not all fit in the free space
of their queue, all of them are dropped and no credit is returned for them.

5 Behaviour
===========

5.1 Streams and planes
----------------------

The stream of a line is the XOR of its 40 line-address bits. Stream s rides
plane s while both planes are up, and both streams ride the surviving plane
while one is up. With no plane up, the map is kept and both streams are
held. The map is shown in STATUS.STREAM_PLANE. The epoch is 0 after reset
and advances by one, modulo 16, at each change of the map. A flit builder on a
plane fills its header slots, lowest first, in the order plane-down report,
urgent credit return, data message, responses, snoops, requests and other
credit returns, and places at most one data message. A credit return is
urgent when a class has a quarter of its queue size owed or a count has
waited 8 cycles. Each
plane sends one flit per cycle in full width. A plane sends idle flits when
it has nothing to send and when 254 or more flits are unacknowledged.

Requests and snoops taken from the die while no plane is up wait in the
trackers until a plane comes up, or until the peer is lost (section 5.9).

5.2 Link retry
--------------

Each plane runs go-back-N link retry in each direction with 8-bit sequence
numbers. The transmitter gives each new sequenced flit the next sequence
number, starting from 0 after a link from empty, keeps its slots in a
256-flit replay buffer, and has at most 255 flits unacknowledged. It takes
a new flit only while fewer than 254 flits are unacknowledged, which leaves
room for the flit of section 5.6. The ack
field is 0xFF until the first flit is delivered. Each flit, idle or
sequenced, carries the cumulative ack, the NAK flag and a lane code.

The receiver delivers a flit only if its code check passes (after any
correction), its CRC passes, seqd is set and seq is the next expected
number. Its other cases are listed below.

=====================================  ===================================================
Received flit                          Receiver action
=====================================  ===================================================
Code or CRC check fails                Not delivered. A NAK is sent if none is pending.
Good, sequenced, unexpected seq        Dropped without a NAK. Its ack, NAK and lane code
                                       are used.
Good, idle                             Not delivered. Its ack, NAK and lane code are used.
Good, sequenced, expected seq          Delivered. Its ack, NAK and lane code are used.
=====================================  ===================================================

The ack, NAK flag and lane code of a flit are used only when its code and
CRC checks pass. A NAK is the nak bit set in one transmitted flit. After a
NAK, the receiver sends no other NAK until it delivers a flit in order. If
the replay that follows also fails, the ack time-out of the transmitter
starts the next one.

The transmitter starts a replay from the oldest unacknowledged flit when it
receives a NAK, or when ACK_TIMEOUT cycles pass without the ack advancing
while flits are outstanding. A replay sends the unacknowledged flits again
in order before any new flit. A NAK or time-out during a replay restarts it.
A NAK with nothing outstanding is ignored. An ack outside the window of
unacknowledged flits is ignored.

A plane goes down on any of the conditions below.

====================================================  ===================
Condition                                             Error code
====================================================  ===================
A replay is due after REPLAY_LIMIT consecutive        ERR_REPLAY_LIMIT
replays without the ack advancing
UNDEC_LIMIT consecutive received flits that fail the  ERR_UNDECODABLE
code check
A plane-down report from the peer for this plane      ERR_LINK_DOWN
====================================================  ===================

A replay that delivers a flit advances the ack and so restarts the replay
count. A peer that retrains sends training blocks, which fail the code
check, so the plane goes down through the undecodable run. A plane that goes
down retrains at once if it is enabled. CTRL.RETRAIN takes a plane down in
the same way and retrains it, and clearing its PLANE_EN bit takes it down
and keeps it down. Neither logs an error. A plane-down, whatever its cause,
starts a failover when the other plane is up (section 5.6).

5.3 Training
------------

An enabled plane that is down sends training blocks on all lanes. The
receiver of a plane trains in the steps below.

1. Block lock. For each lane, the receiver finds the 64-bit block boundary
   at any bit offset. A lane locks after four consecutive blocks with a good
   marker and check at one offset, and loses lock after four consecutive bad
   blocks.
2. Lane failures. The lanes are evaluated 64 cycles after the first lane
   locks, or as soon as all lanes have locked. A lane that has not locked
   then has failed. The failed lanes are shown in Pp_LOCK_FAIL.
3. Lane order. The lane fields tell the order. The peer lanes must arrive
   straight (receive lane r carries peer lane r) or reversed (receive lane
   r carries peer lane 17 - r), and the order that more locked lanes agree
   with is taken. A locked lane that does not fit that order has failed too.
4. Receive map. The lanes to exclude are those excluded by the receive map
   held before training (straight after reset) together with the failed
   lanes. With none excluded the map is straight, and a held map that
   already excludes every failed lane is kept as it is. With one excluded
   lane l below 17, column l moves to the spare. A failed spare lane alone
   leaves the straight map. With two excluded lanes, the plane trains in
   half width without them. If one of them is the spare lane, half_bad is
   the other and spare_used is clear. Otherwise spare_col is the lower and
   half_bad the higher. More than two is a training error. A newly failed
   lane that is enabled is reported as localized (ERR_LANE_FAULT).
5. Deskew. Lanes are aligned on their frame blocks. Up to six cycles of
   skew between lanes are absorbed, and the PHY must not present more. If
   the frame blocks of the used lanes do
   not line up within 64 cycles, training fails with a training error.
6. Ready. The receiver sets ready in its blocks and advertises its receive
   map. A side takes the rx_map of the peer's ready blocks as its transmit
   map.

A used lane that loses lock before the plane is up restarts training. The
plane then comes up through the handshake below.

1. A side sets ack_seen once it is ready, sees the peer's blocks with ready
   set and the same state_kept value as the plane's own, and has no
   peer-lost cleanup in progress.
2. The state_kept value of a plane follows the side's state while the plane
   sends no ack_seen. From the plane's first ack_seen block until the plane
   withdraws it, is up or trains again, the value is held. The side
   becoming kept because its other plane has linked does not change it. The
   held value is sent in the blocks, compared with the peer's, and taken as
   the start state of the link.
3. A side withdraws ack_seen only when its deskewed blocks show the peer's
   ready blocks with a state_kept value other than its held one, when a
   peer-lost cleanup starts, or when training starts again. A peer that has
   sent ack_seen in its current handshake shows the same value, so a peer
   that shows another value has not acted on this side's ack_seen. The
   training hold of section 5.6 for a report on its way starts only when its
   own plane links, so it never withdraws a held ack_seen.
4. When it has sent ack_seen for at least four cycles and sees ack_seen from
   the peer, it sends one go block (marker 0x3A5C, other fields as before) on
   all lanes, and flits from the next cycle on. Its decision cycle is the
   first cycle that has its fourth ack_seen block, or a later one, on its
   transmit lanes and follows a cycle in which its deskewed blocks showed
   the peer's ack_seen. It sends two more ack_seen blocks and then the go
   block, in the third cycle after the decision cycle.
5. The receiver takes the cycle after the peer's go block as the first flit.
   A side whose deskewed blocks show the peer's go block in or before its
   own decision cycle trains again.
6. A side that has sent its go block and whose receiver has not seen the
   peer's go block 1,024 cycles later takes the plane down, logs ERR_TRAIN
   and trains again. This covers a peer that withdrew its ack_seen for a
   cleanup, and any other peer that does not follow.

A training error logs ERR_TRAIN and training starts again. Training runs
without a time limit while the plane is enabled. The peer-lost time of
section 5.9 bounds the time with both planes down.

While a side is kept, its training blocks carry seq_valid and both
last_good values. A plane that links with the kept value resumes link retry
from the peer's values. The transmitter treats the flits up to the peer's
last_good of the plane as acknowledged and replays the rest. A plane that
links with the empty value starts both directions from sequence number 0
with empty replay buffers, and both sides become kept.

A plane can link with the empty value while both sides are already kept,
when the other plane linked during its handshake. Any link-up makes a side
kept, so that plane has not been up since the side was last empty, and the
reset or the cleanup left its link retry with nothing to resume. The side
stays kept, and the class credits of section 4.9, which belong to the
streams, are not set back. With the other plane up, the new plane takes
its stream back by the restore of section 5.7. If the other plane goes down
before this plane's decision cycle, the side has no plane up and takes the
peer's held empty value as a report of an empty peer (section 5.9). If it
goes down after that cycle, this plane is the first back after an outage of
both planes. Because seq_valid follows the side and not the held value, the
other plane's flits then follow as a tunnel as in section 5.8.

5.4 Lane health
---------------

The lane unit follows the on-communication test of "An on-communication
multiple-TSV defects detection and localization for real-time 3D-ICs",
Section II, applied to backplane lanes. The receiver of each direction
counts errors per lane over a window of DET_WINDOW flits. A corrected or
uncorrectable flit adds one to the count of each failing column (greedy
localization, Section II.C of that paper), unless its failing columns lie
on more than two lanes, because one or two faulty lanes cannot cause such a
flit.

The receiver also keeps the raw code bits of a flit that failed decode, and
holds them until the flit with the sequence number expected at that time is
delivered. When that delivery decoded clean, the slot bits of the two copies
are compared, which are rows 4 to 62 and row 3 of columns 8 to 15. If one or
two columns differ, one is added to each of them. This finds a lane that
flips each one it carries, whose column check does not fail.

Only one raw copy is held at a time, so the compare adds at most one count
for each link-retry round trip. A lane that is found by the compare alone
is counted about once in every R + 1/f flits, where R is the round trip in
flits and f the fraction of flits on which the fault is active. It becomes
a suspect only when DET_WINDOW holds DET_THRESHOLD such intervals. For
example, with R of 150 flits, a fault on 2% of flits gives about 2.6 counts
in a window of 512 flits and about 20 in the reset window of 4,096 flits.

At the end of a window, lanes with a count of at least DET_THRESHOLD are
suspects. A lane whose count is zero is never a suspect, so a DET_THRESHOLD
of zero acts as one, and a clean plane isolates no lane. The suspect with
the highest count (the lowest lane on a tie) is isolated. In full width
with the spare free, the receiver asks LC_SPARE for its column. With the spare already taken, it asks LC_HALF for its lane. In
half width no further lane is isolated. The detector and the check pause
from request to acknowledgement.

After the change is acknowledged, the isolated lane carries the check
pattern. The receiver skips 16 flits, which can have left the transmitter
before the lane was released, and then checks the pattern for CHECK_LEN
flits. Pattern errors in at least CHECK_LEN/256 of these flits (at least
one) confirm the lane as faulty. It stays isolated and ERR_LANE_FAULT is
logged. A lane with fewer errors is returned with LC_UNSPARE or LC_FULL. A
fault active on 1% of flits gives 2.56 times the confirming count on
average.

Under random single-bit flips on up to one flit in 1,000 on each lane, a
lane isolated on a false suspicion passes its check and is returned, no
lane is confirmed, and a fault-free plane stays at full width. At that rate
a check of 2048 flits confirms a fault-free lane with a probability of
about 0.13%, and releases a lane with a fault on 1% of flits with a
probability of about 0.06%. The noise runs of ``make test-link`` measure
this (two seeds, 150,000 flits each way at that rate). Higher rates can
confirm lanes that have no fault.

A transition-only fault changes a bit only where its lane changes value
from the bit sent before it. Rows 0 to 2 carry the control field and the
CRC, so under slot data that is the same in every row the fault still
changes row 3 of columns 8 to 15, or row 4 of the other columns, in about
half of the flits, and the compare reads both. A lane that carries the same
value in every row of a flit and of the flit before it is not disturbed in
that flit.

5.5 Lane-change handshake
-------------------------

A change of a lane map in one direction runs the handshake below. The
receiver is the receiving side of that direction and sends its codes in the
flits of the opposite direction.

1. The receiver sends the request code in every flit until it receives
   LC_GO.
2. The transmitter answers with LC_GO in every flit it sends, replays
   included, until it receives LC_ACK, and ignores other requests until
   then. S-1 is the first new sequenced flit that it sends with LC_GO.
   Replayed flits carry LC_GO as well but never become S-1, because an
   earlier copy of the same flit sent without LC_GO may already have been
   delivered. Without traffic, an empty sequenced flit carries LC_GO.
3. The transmitter sends flits numbered S-1 or lower under the old map, and
   later flits, idle ones included, under the new map. During a spare
   change, the columns of both maps are driven until the ACK.
4. The receiver decodes each flit with the map of its expected sequence
   number, so it changes map when it delivers the first flit with LC_GO,
   which is S-1. It then sends LC_ACK in every flit until it receives a
   code other than LC_GO. Flits that arrive under the other map fail
   decode and are replayed.
5. After the first LC_ACK, the transmitter drives the check pattern on the
   released lane.

Spare changes decode under either map, because both lanes of the spared
column are driven from the request to the ACK. While every flit fails, a
receiver waiting for LC_GO of a spare change therefore decodes with the new
map after every 16 failing flits in a row, so that a lane that corrupts
every flit can still be moved to the spare. A change of width cannot, and two cases
give long runs of flits under the other map. While the receiver still uses
the old map, the flits after S-1 fail until a replay brings S-1 again.
Once it uses the new map, a replay of flits up to S-1 goes out under the old
map until the ACK arrives. Both happen between the request and the first
code from the peer that is neither LC_GO nor LC_ACK, and for that time the
rules below apply.

* A flit that fails the code check reaches link retry only if it is the
  1st, 33rd, 65th and so on of a run of failing flits. The first one starts
  the replay, and a dead link still reaches UNDEC_LIMIT, after 32 times as
  many flits. The other failing flits are not counted, because a run under
  the other map lasts until a replay brings S-1 again, about one replay
  round trip, which can be longer than UNDEC_LIMIT flits. A plane that dies
  during a change of width is therefore taken down after at most
  32 x UNDEC_LIMIT failing flits in a row (2,048 at the default), unless
  the peer's replay limit ends the link first.
* After the switch, the receiver decodes with the other map after every 16
  failing flits in a row. A receiver that switched on a replayed flit older
  than S-1, which carried LC_GO, then also takes the flits sent under the
  old map. If both directions switched in this way at once, neither LC_ACK
  would arrive otherwise. The code check and the CRC reject a flit decoded
  under the wrong map.

One lane_code field carries both handshakes of a side, the one it runs as
receiver and the one it runs as transmitter. When more than one code is
due in a flit, LC_ACK is sent first, then LC_GO, then a request. The codes
that are not sent follow in later flits.

5.6 Failover
------------

A side that takes plane p down while plane q is up fails over. The steps are
listed below, from the view of each side.

1. The side freezes its plane-p receiver at the last in-order sequence
   number g and sends a plane-down report (plane p, last_good g, outage
   count of p) on plane q. A side that receives a report with the current
   outage count for an up plane takes the plane down (ERR_LINK_DOWN) and
   sends its own report. ERR_LINK_DOWN is logged only for such a report,
   with the report's plane and last_good as context. A report for a plane
   that is already down on the receiving side is not an error.
2. The map moves stream p to plane q and the epoch advances (section 5.1).
   Stream p is held from the moment plane p goes down. Every stream that
   rode plane p at that moment moves and is held in the same way.
3. Once it has sent its own report and holds the peer's report with g,
   the side requests the tunnel and sends on plane q a tunnel header
   (plane p, last_good g, tunnel_last equal to its last sequence number on
   plane p), followed at once by its plane-p flits g+1 to tunnel_last, in
   order, one per plane-q flit. These tunneled flits are
   sequenced on plane q and go ahead of all new traffic on plane q. The
   number of tunneled flits is tunnel_last - g modulo 256, and can be zero.
4. The receiver takes the tunneled flits that follow a tunnel header as
   plane-p flits g+1 to tunnel_last. It delivers one only if its plane-p
   number is the next expected on plane p, so each plane-p flit is
   delivered once. Its receive count for plane p advances with each.
5. After the last tunneled flit, new stream-p traffic is released on
   plane q. The handoff is the cycle in which the link reports the last
   tunneled flit (or the header alone) taken by plane q.
6. The trackers count their open entries of an older epoch: out_trk and
   in_trk entries allocated in one, and snoops last sent in one. A snoop
   retry is a send, and the
   epoch that a retry carries (section 3.5) plays no part in the count.
   Recovery is complete when the count reaches zero after the handoff
   (INT_STATUS.RECOVERY_DONE). If entries are still open RECOVERY_TIMEOUT
   cycles after the handoff, ERR_RECOVERY_TMO is logged once, one cycle
   later, and the entries stay open. STATUS.RECOVERING is set from the map
   change until recovery is complete, so it stays set after the time-out.
   A peer lost ends the recovery without RECOVERY_DONE.

A side that is still waiting for the peer's report waits without a time
limit while plane q is up. If plane q goes down before the handoff, the
failover is abandoned and section 5.8 applies.

The tunneled flits carry their original messages with their stream fields,
so requests, responses, data and credit returns all reach the same stream
queues behind everything delivered before on plane p. The time limit for
the handoff is target 2 of section 8.

A flit that was built for plane p but had not yet been given a plane-p
sequence number when plane p went down is numbered as the next plane-p flit
before any tunnel of plane p takes its tunnel_last, and sent with the
others, in the tunnel or at the resume of plane p. No
other flit is built for plane p once it is down, so there is at most one
such flit, and the window of section 5.2 always leaves room for it. Its
messages therefore keep their place in their streams.

Each side keeps an 8-bit outage count per plane. The count is zero after
reset and after a peer lost (section 5.9), and advances by one, modulo 256,
in every cycle in which the plane links (section 5.3), so both sides hold
the same count for a plane from its link-up on. A report carries the count
of its plane when it is made. A side drops a received report whose count
differs from its own count of that plane, with no action and no error,
because the plane has linked again since the report was made.

A report is sent only while its plane is down and its carrier is up. A
report that has not been sent when its carrier goes down, or when its plane
links again, is dropped. A report that was already given a sequence number
on the carrier is still delivered after a resume of the carrier, and the
receiver drops it by its count if the plane has linked since. A side
therefore does not let a plane link a 256th time while a report of it that
the side made may still be on its way. The report is on its way from the
cycle it is handed to the flit builder until the carrier holds no report
and no flit for the link and has every sequenced flit acknowledged, or
until the peer is lost. Once the plane has linked 255 times in that time,
its training is held until the report has arrived, so the count of a report
matches only for the link-up it was made for.

A plane can link again while its handoff is still open on a side. If the
side has not yet requested the tunnel of p (step 3), the handoff ends in
the cycle in which the side sees plane p up. The side sends no report and
no tunnel of p, releases the freeze of p, and moves every stream that is
held for the handoff back to plane p and releases it in the same cycle,
which advances the epoch and is the handoff of step 5. Link retry on p
resumes from the peer's last_good of p in the training blocks (section
5.3), so every flit after it is replayed on p itself ahead of any new flit
and keeps its order. A stream that rode plane q when p went down was not
held, stays on q and returns home by a restore (section 5.7).

If the side has already requested the tunnel of p, the tunnel is sent in
full, from the header to tunnel_last. Plane p's link runs and its receiver
delivers from the wire, but its transmitter sends no sequenced flit until
the tunnel has ended and the copy wait below is over. The side keeps the
request, and takes no new traffic on plane q, until plane q has
acknowledged every flit it sent, the tunneled ones included. The handoff
of step 5 is then the first cycle in which plane q has no unacknowledged
flit after the last tunneled flit was taken. The held streams are released
on plane q in it, and stream p returns to plane p by a restore. A report
for a plane whose tunnel is being sent is ignored.

A tunnel item of p is open while plane q holds it unacknowledged and q's
link runs, from the cycle q sends it, or from the cycle q starts a replay
while holding it, until q's ack covers q's sequence number of the last tunnel
item (the tunnel header counts as an item). While an item of p is open on
plane q and p's link runs, during the tunnel or after its end, p's
transmitter sends idle flits only. It sends no new and no replayed sequenced
flit, and its ack time-out stands still. The idle flits carry acks, NAKs and
lane codes as usual, p's receiver delivers as usual, and plane q carries new
traffic unless a tunnel request still holds it (previous paragraph). This
copy wait ends in the first cycle after q's ack covers the last tunnel item,
or when q's link goes down. A replay of q that holds items of p starts one
cycle late, so the wait is in force before the first item is sent again.

If plane q goes down during a copy wait, the wait ends and p resumes its
own flits. p may then number any count of new flits before q comes back, so
a copy that q sends again cannot be matched by its number alone. The rules
below keep every copy either redundant and void, or within 255 numbers of
p's next number.

* Plane p counts the items of its latest tunnel that its own link has had
  acknowledged (its cover count). The count is zero from the tunnel request
  until p links, then p's ack minus the last_good of the tunnel, and all
  items once p's ack has passed tunnel_last. It never falls until the next
  tunnel request of p.
* Plane q keeps the largest cover count seen since it took the tunnel
  header. When a replay of q sends an item whose position after the header
  is within that count, q sends a void item in its place: a plane-down
  message of plane p in header slot 0 with tunnel set, last_good and
  tunnel_last zero and the outage field 0xFF, the other slots zero. A void
  item is never sent outside a replay.
* Within a tunnel, the receiver takes a tunnel header whose outage field
  is 0xFF as a void item. It counts it on plane q as the next item of
  the tunnel (it ends the tunnel if it is the last) and delivers nothing.
* Plane q takes the header of a new tunnel of p only after its ack covers
  every item of p's previous tunnel.

A void item replaces a flit that the receiver has already delivered on p,
because p's ack never runs ahead of the receiver's count. An item sent in
full was not covered when it was sent, and p numbers nothing new while it
is open, so the receiver's next expected number on p is less than 256
beyond it and a match by number is the flit itself. Items are sent in order on q,
so every flit of p up to tunnel_last is delivered before any later flit of
q. The cases are covered as follows.

* Plane q is tunneled over p (step 3 for plane q, or section 5.8). The
  items travel in q's tunnel behind p's own replay on p. If the receiver
  had not taken their tunnel header, they follow that header as q's replay
  buffer holds them, except that an item that is a tunnel header of plane q
  goes as an empty item of plane p (section 5.8). The receiver counts them
  on q as the nested run of that header and drops them. If it had, they go
  as empty items, and the header of q's tunnel ends the count of them that
  the receiver holds (section 5.8).
  Every flit of p that the receive count of p does not cover is still in
  p's replay buffer, so nothing is lost or repeated.
* Plane q trains before its tunnel is requested, or comes back first after
  an outage of both planes, and replays the items on its own link. Covered
  items go as void items and the others in full, with p in the copy wait.
  This holds for any count of new flits of p while q was down. Once q's
  own tunnel has started at or after the items' header, every item goes
  as an empty item instead (section 5.8).
* Both planes link in one cycle. p's cover count starts from the
  last_good of the training blocks, and q's replay waits for the copy wait
  as above.
* Plane p goes down again while q still holds items of its previous
  tunnel. p's cover count stays as it was until the new request, and the
  new header waits until q has those items acknowledged. A cover count of
  the new tunnel also bounds the old items, because its last_good is not
  below the old one.
* A copy of p that is itself a tunnel header (a nested copy) is an item
  like any other and is voided or sent in full by the same rule.

The tunnel header is sent alone in its flit, in header slot 0, with the other
slots zero, and a receiver looks for it only in header slot 0. Neither the
header nor a tunneled flit is delivered as a plane-q flit. The receive count
of plane p, which a side reports as its last good number of plane p, advances
with each tunneled flit delivered, also while plane p is frozen. No new
traffic is taken on plane q from the moment the side decides to tunnel until
the last tunneled flit is sent.

5.7 Restore
-----------

When plane p is up again while stream p runs on plane q, the side stops new
stream-p traffic, waits until the plane-q ack covers the last flit that
carried a stream-p message, and then moves stream p back to plane p, which
advances the epoch. The drain keeps stream-p order across the move. A
restore starts only when no failover handoff is open for stream p.

The bridge waits for a stronger condition than the ack of the last stream-p
flit: every flit sent on plane q is acknowledged, at least four cycles
after stream p is held. If that does not happen within 2,048 cycles, as
under steady stream-q traffic, stream q is held as well until plane q is
idle, for at most another 2,048 cycles. Should that also fail, both streams
are released on their planes and the restore is tried again 2,048 cycles
later. The move back is the handoff of section 5.6, and recovery complete
and its time-out work as there.

5.8 Outage of both planes
-------------------------

When both planes are down and the peer is not lost, both streams are held.
The first plane to come back trains with both sides kept, and the training
blocks carry the last_good of both planes. That plane then replays first
the replay buffer of the plane that failed last, from the peer's last_good
of that plane plus one, and then the flits of the other plane's buffer that
have not been tunneled yet (above the highest tunneled sequence number), as
tunneled flits under a tunnel header. Both streams stay held until then. The
receive count of each plane advances for its flits delivered directly or
tunneled, so no flit is lost or delivered twice. If the other plane links
again before that tunnel ends, the tunnel is finished and acknowledged as
section 5.6 states for a requested tunnel, also when both planes link in
the same cycle. The copy wait of section 5.6 applies to a plane that links
while items of its own tunnel are open on the other plane, whichever plane
came back first. Items held by a link that has gone down are not open while
that link is down. They are open again from the cycle in which the carrying
plane starts the replay that holds them, as section 5.6 defines, and the
replay sends the covered ones as void items.

A tunnel that the outage interrupted continues where it stopped when its
carrying plane comes back first or in the same cycle as the tunneled plane.
In the second case the tunneled plane's link runs and its transmitter waits
as in the copy wait of section 5.6 until the tunnel has ended and every item
is acknowledged. The carrying plane's resume replays the tunnel header and
tunneled flits it had sent, and the receiver keeps its count of tunneled
flits still to come across the resume. When the plane that failed
first comes back first instead, the interrupted tunnel is abandoned. That
plane resumes its own flits from the peer's last_good, and then carries the
other plane's flits from the peer's last_good of that plane as a tunnel.
The carrying plane's flits can then start inside the abandoned tunnel. The
receiver may have taken that tunnel's header and part of its items on the
carrying plane's own link before it died, and still counts the rest of
tunnel_last. A flit parked behind the items (section 5.6) must be delivered
as a flit of the carrying plane all the same. The rules below, with p the
returned plane and q the carrying plane, stop the count at the last item
that q had taken.

* A receiver that takes the header of q's tunnel on p ends any count it
  holds on q of items of a tunnel of p. Plane p carries q's flits only once
  it has resumed its own, so every such item that q still holds is a copy
  that p has delivered or replays itself. An empty item is not such a
  header.
* A tunnel of q whose last_good is at or after the header of p's tunnel
  that q holds shows that the receiver has taken that header, and so does
  q's own ack covering that header when the tunnel starts. The last_good of
  a tunnel can be older than the receiver's count, and a tunnel from before
  the header then still meets a receiver that has taken it. From the
  start of such a tunnel on, q sends every item of p's tunnel that it still
  holds as an empty item, in its tunnel and in any replay on its own link.
  An empty item is a tunnel header of plane p with last_good and
  tunnel_last zero and the outage field 0xFE in header slot 0, and the
  other slots zero. Outside a count the receiver counts it as the next
  flit of its link and delivers nothing. It starts no count, and it ends
  no count on the other plane, because q can replay it on its own link
  while p still carries the rest of a tunnel of q. Inside a count it is
  counted on q as the next item, delivered nowhere, and ends the count,
  because every item left is sent the same way. No item of a count of p's
  items is a copy of a header of plane p. A flit of p's own that is a
  tunnel header names q, and a tunnel header of plane p in p's replay
  buffer is a copy of an item that p carried for q (a header or an empty
  item of an earlier tunnel of p). A tunnel of p's flits sends such a copy
  as an empty item of plane q, and the receiver counts it on p like any
  other tunneled flit.
* A header of plane p that is neither a void nor an empty item, met inside
  a count of p's items on q, is the header of a new tunnel of p. Plane q
  takes it only once its ack covers every item of p's previous tunnel that
  it carried, so the rest of the count are items of an abandoned tunnel
  that q never carried. The receiver ends that count and starts the count
  of the new tunnel at the header, as outside a count.
* A carrying plane that has parked a flit behind items it holds, and does
  not send them as empty items, sends the abandoned tunnel's header,
  wherever it sends it again, with tunnel_last set to the number of the
  last flit it had tunneled, so the header announces only the items that
  follow it.

A tunnel header found among these tunneled flits, and the flits it
announces, are counted on the other plane and not delivered, because they
are flits of the returned plane that its resume has already delivered.
Every tunneled flit of such a nested run is counted as the next flit that
the header announces, whatever it holds, since a copy can itself be a
tunnel header or an empty item of either plane. Only the last flit the
header announces, or the end of the enclosing count, ends the run.

5.9 Peer lost
-------------

The peer is lost when both planes have been down for PEER_LOST_TIME cycles,
counted from reset as well, or when a side that is kept and has no plane up
sees the peer report empty in its training blocks. The second condition is
not applied while a plane is up, because a plane can come up on one side a
few cycles before the other side becomes kept. The side then runs the
cleanup below, with STATUS.CLEANUP set and training held.

* Each open out_trk entry completes to the die with rsp ERR (tag t). A
  writeback entry whose WB_DATA has not yet come from the die first waits
  for it and discards it. Lines in the writeback line queues that have not
  been sent are discarded, and their entries complete with ERR like the
  others.
* Each open snp_retry entry completes to its home with rsp ERR (tag hs,
  state I).
* in_trk finishes its entries with the local homes. A read entry waits for
  its completion, drops it and sends COMP_ACK (tag h) to the home. A
  writeback entry holds its line from allocation, so it completes its
  writeback with the home (WB_DATA on the home's WB_GRANT, then COMP or
  ERR) and sends nothing to the peer. A snoop entry waits for the cache
  response and drops it.
* Every WB_DATA that has reached the side's receive queues before the
  cleanup starts is kept when the other receive queues are discarded. Each
  such line allocates a request entry and a write-data buffer as in the
  writeback flow of section 3.5 and completes its writeback with the home,
  so the home's memory holds the written value. Its COMP or ERR is dropped
  and nothing is sent toward the lost peer. The cleanup is not done while
  such a line waits.
* Each entry of the acknowledgement table sends COMP_ACK (tag h) to its
  home.
* Retained snoop lines are freed, link retry on both planes is cleared,
  the class credits are set back to their initial values and the outage
  counts of both planes are set to zero.

A home must take an ERR answer to a snoop as meaning that the peer holds no
copy. When the cleanup is done the side is empty, logs ERR_PEER_LOST and
lets training finish. Until a plane links again (STATUS.PEER_STATE = 3),
new requests and snoops from the die for the peer complete with ERR.
A COMP_ACK from the die is dropped and its credit returned from the start
of the cleanup until a plane links again, and after that whenever the g of
its tag is not the current loss generation. No error is logged for it.
Each peer loss advances the generation, so no COMP_ACK for a completion
from before a loss reaches the link, however late the die sends it.

The generation comes back to a value after eight losses. While the die
still holds handles of that value from eight losses earlier, the bridge
takes no answer for its out_trk entries from the link, so it gives the die
no new handle of that value, and a COMP_ACK of that value is dropped as
above. Answers are taken again once the die has returned every such
handle.

Each side reports in its training blocks whether it is kept or empty.
Reset makes a side empty. A plane links only when both sides report the
same value, and both become kept at link-up from empty. A plane reports the
side's state until it sends ack_seen and holds that value from then until
it withdraws ack_seen, is up or trains again (section 5.3). A side that
becomes kept when its other plane links during this plane's handshake
therefore still reports empty on this plane, and links it empty. A kept side with no plane up that
sees such a held empty value takes it as a report of an empty peer. A kept
side that sees the peer report empty runs the cleanup first, so both sides
start with empty trackers. If both sides declare the peer lost after a long
outage, both are empty and link at once. A side that goes up on the peer's
ack_seen and does not see the peer's go block within 1,024 cycles trains
again and logs ERR_TRAIN, so a peer that started a cleanup instead of
following is then seen reporting empty.

5.10 Reset
----------

``rst_ni`` is asserted asynchronously and must stay low across at least one
rising edge of ``clk_i``, so the shortest allowed pulse holds one edge. Such
a pulse resets the block as fully as a longer one. A pulse that holds no
edge is not allowed.

While ``rst_ni`` is low, and for two cycles after it rises, the outputs hold
the values below and the block accepts no transfer.

=======================  ===================================================
Output                   Value in reset
=======================  ===================================================
``phy_tx_o``             Zero on every lane
``b2d_X_valid_o``        Zero
``d2b_X_crd_o``          Zero
``pready_o``             Zero (an APB access waits)
``pslverr_o``            Zero
``irq_o``                Zero
=======================  ===================================================

While ``rst_ni`` is low, and for two cycles after it rises, messages on the
d2b channels, credits on the b2d channels and flits on ``phy_rx_i`` are
ignored, and no error is logged for
them.

After reset the block holds no credits on the b2d channels, whatever the
die returned during the reset, and hands out its d2b credits as in section
3.2. It sends training blocks on both enabled planes with state_kept
clear. The first APB access after reset completes
in the first cycle after the block leaves reset (``pready_o`` is high from
the third rising edge of ``clk_i`` after ``rst_ni`` rises, for an access
already waiting). An access whose access phase is open when ``rst_ni``
falls sees ``pready_o`` low, waits in the same way and completes in that
cycle too. The first die message can be sent in the cycle after the first
credit for it appears.

A reset of one bridge alone drops its transactions. Transactions open on
its own die are lost, and the die endpoints of the four channels must be
reset with the bridge. The peer receives zero lanes during the reset and
training blocks after it, and takes its up planes down (ERR_UNDECODABLE, or
ERR_REPLAY_LIMIT during a long reset). It then sees this side report empty
in training and runs peer-lost cleanup. The open home transactions of the peer that involved
this side then close, and the next access to those lines completes.

6 Errors
========

Each error sets its bit in INT_STATUS and is offered to the first-error
log (section 7.7). The errors, their actions and the context logged with
them are listed below. Corrected flips and failed code or CRC checks are not
errors. They are counted (section 7.8) and handled by retry.

====  ==================  ===========================================  ===================================
Code  Name                Condition and action                         ERR_CTX and log fields
====  ==================  ===========================================  ===================================
1     ERR_DUP_REQ         Link request with the requester ID of an     [9:0] requester ID, [19:16] epoch.
                          active in_trk entry. Dropped.                PLANE, STREAM, MTYPE.
2     ERR_UNKNOWN_ID      Link message whose id_a, or die message      [11:0] ID or tag, [31] 1 for a die
                          whose tag, names no entry waiting for it.    message. PLANE (link), STREAM,
                          Dropped.                                     MTYPE.
3     ERR_CREDIT_OVF      Message without credit, link message with    [2:0] link class (msg_class_e: 1
                          its queue full, or credit return above the   link, 2 request, 3 snoop, 4
                          limit. Message dropped, or return            response, 5 data) or die channel
                          saturated.                                   (0 req, 1 snp, 2 rsp, 3 dat),
                                                                       [3] pool (1 writeback), [30] 1
                                                                       for a credit return, [31] 1 for
                                                                       the die. STREAM.
4     ERR_BAD_OPCODE      Die opcode not allowed on its channel, or    [4:0] opcode or message type as
                          bad link header (section 4.5). Dropped.      received, [31] 1 for the die.
5     ERR_STALE_EPOCH     Snoop response dropped (epoch, ID or         [7:0] snoop ID, [8] gen,
                          generation does not match).                  [19:16] epoch. PLANE, STREAM,
                                                                       MTYPE.
6     ERR_SNP_TIMEOUT     Snoop timer expired and a retry sent         [7:0] snoop ID, [8] gen,
                          (section 3.5).                               [19:16] epoch of the retry.
                                                                       STREAM.
7     ERR_LINK_DOWN       Plane-down report from the peer. Failover,   [7:0] last good sequence number.
                          retrain.                                     PLANE.
8     ERR_TRAIN           More than two lanes to exclude, frame        [17:0] failed lanes, [30] 1 when
                          blocks that do not line up, or no go block   the peer's go block did not
                          from the peer within 1,024 cycles of the     follow, [31] 1 when the frames
                          own go block. Retrain.                       did not line up. PLANE.
9     ERR_LANE_FAULT      Lane localized by the check or at            [4:0] physical lane, [8] 1 for half
                          training. Spare or half width.               width, [9] 1 at training. PLANE.
10    ERR_PEER_LOST       Peer lost. Cleanup (section 5.9).            [0] 1 when the peer reported
                                                                       empty, 0 for the time-out.
11    ERR_RECOVERY_TMO    Entries of an older epoch still open         [9:0] open entries (saturating),
                          RECOVERY_TIMEOUT after a handoff.            [19:16] current epoch.
12    ERR_REPLAY_LIMIT    Replay limit reached. Plane down, failover,  [7:0] last good sequence number.
                          retrain.                                     PLANE.
13    ERR_UNDECODABLE     Undecodable run reached. Plane down,         [7:0] last good sequence number.
                          failover, retrain.                           PLANE.
====  ==================  ===========================================  ===================================

Unused ERR_CTX bits are zero. PLANE, STREAM and MTYPE are zero where the
table does not name them. STREAM is the stream of the message's line, and 0
for a die credit return. PLANE of a link message is the plane that carries
its stream when the error is logged.

.. include:: registers.rst

8 Budgets and targets
=====================

The figures below are the targets that verification measures, each with a
test in the top-level testbench under ``make test``. Targets 1 to 3 are
those of the Thurso-CCB requirements, and the latency budget is that of the
Thurso-CCB architecture, section 7.

=====================================  ================================================================
Item                                   Target
=====================================  ================================================================
Bridge latency                         32 cycles or less one way at zero load, from a d2b port to the
                                       peer's b2d port, with the backplane delay left out
Throughput (target 1)                  Random reads, writebacks and snoops over spread lines with a
                                       400 ns modeled round trip, at least 90% of data slots busy on
                                       both planes in each direction over 100,000 cycles
Failover (target 2)                    After a plane is killed mid-stream, traffic resumes on the
                                       survivor within 2,000 cycles of link-down detection, every
                                       transaction completes once, and the survivor keeps at least 85%
                                       of its data slots busy
Lane faults (target 3)                 A fault on a single lane that flips only ones, or only on
                                       transitions, active on at least 1% of flits, the lane is moved
                                       to the spare within 65,536 flits and no corrupted flit is
                                       delivered. Across 1,000 seeded two-lane cases, at least 95% end
                                       with both lanes localized and the plane in half width.
=====================================  ================================================================
