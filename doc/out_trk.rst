.. ============================================================================
.. out_trk.rst : die port and outbound tracker microarchitecture
.. ============================================================================

===================================
Die port and outbound tracker
===================================

1 Overview
==========

thc_fab_port is the die side of thc_top. It buffers the four die-to-bridge
channels under the bridge's own credits, checks opcodes, and hands each
message to the tracker that owns it. In the other direction it merges the
messages of out_trk, in_trk and snp_retry onto the four bridge-to-die
channels under the die's credits.

thc_out_trk holds the local caches' requests to homes on the peer. It
allocates an entry for each request, sends the request to pack, matches the
peer's answers to entries by id_a, completes the request to the cache
through fab_port, and passes COMP_ACK to the link. A writeback is granted
on the die by out_trk itself, and its line goes to the link in one WB_DATA
message that is the whole writeback. The flows are those of the Thurso-CCB
interface specification, section 3.5.

Both units run on ``clk_i`` and reset on ``rst_ni`` (asynchronous, active
low). Every control register is reset. Payload registers and RAMs are not,
and every read of them is guarded by a reset valid or count.

2 fab_port
==========

2.1 Die-to-bridge channels
--------------------------

Each lane of the req, snp and rsp channels is registered at the port, and
the credit and opcode checks work on the registered lanes. The dat channel
has no port register and checks and buffers each lane in the cycle it
arrives, which keeps completion data within the 32-cycle latency budget
(Transaction layer, section 7).

Each channel has a buffer with one slot per credit for each tracker it
feeds, so the response and data channels have two. The request and snoop
buffers are flops, and a copy of their two oldest slots is kept in
registers beside them, so the trackers read the head window straight from
flops. The copy is loaded in the same cycles as the buffer, so it adds no
cycle. The response buffers (32 slots) and the data buffers (16
lines) are thc_ram_1r1w banks, one per lane, with slot s in bank s modulo
the lane count, so the pushes or reads of one cycle never meet in one bank.
A buffer in flops of two entries per lane in front of the banks gives the head window from a short mux. While
the banks hold nothing and no read is in flight, arriving lanes are written
straight into that buffer. Otherwise the banks add two cycles to these two
channels.

The buffer sizes and the opcodes taken on each channel are listed below.
The sizes are the bridge's initial credits, and each buffer of a channel
has that size.

=======  =====  ===================================  ======================
Channel  Slots  Opcodes to the first tracker port    Opcodes to in_trk
=======  =====  ===================================  ======================
req      16     RD_SHARED, RD_UNIQUE, UPGRADE, WB    none
snp      16     SNP_SHARED, SNP_INV (snp_retry)      none
rsp      32     COMP_ACK (out_trk)                   COMP, WB_GRANT,
                                                     SNP_RSP, ERR
dat      16     WB_DATA (out_trk)                    COMP_DATA, SNP_DATA
=======  =====  ===================================  ======================

Credits are owed from reset and are returned at up to four a cycle on
``d2b_X_crd_o``, a register, once ``ready_i`` is high. A buffer slot that is
emptied adds one credit to the amount owed. The port counts the credits the
die holds. A lane beyond that count, or a lane after a gap, is dropped and
flags ``err_d2b_ovf_o``, and its credit is not returned. A lane with an
opcode outside the channel's set flags ``err_bad_op_o`` and is written to
the first buffer with a drop mark. It is skipped when it reaches the head of
that buffer, and its credit is returned then. No lane is
taken while in reset or before ``ready_i``, because the die then holds no
credits.

A request slot also holds the stream of its line (``stream_of`` of the
address), formed as the request is written. It leaves on
``out_trk_req_stream_o`` beside the request, so out_trk sorts requests by
stream without the address hash on its ready path.

Each buffer is read in order. A message goes to the next free lane of its
tracker port and is offered only when every older message of its buffer has
been taken in the same cycle. A message therefore waits only for its own
tracker, never behind a message for the other tracker. The credits of a
channel are shared by its buffers, so the die can fill either one.

2.2 Bridge-to-die channels
--------------------------

Each channel has a credit counter that adds ``b2d_X_crd_i`` every cycle and
saturates at 255. A return that would pass 255 flags ``err_b2d_ovf_o``. The
request and snoop channels have in_trk as their only source. The response
and data channels have three sources (out_trk, in_trk and snp_retry), which
take turns at the first place, one step each cycle in which anything is
sent. The source in first place fills the output lanes from its lane 0 and
the next source fills the lanes that are left, up to the credits held.
Output lanes are registered and are filled from lane 0, so the valid lanes
are always contiguous.

2.3 Tracker ports
-----------------

The ports between fab_port and the trackers are listed below. Every port
has one valid, one message and one ready bit per lane, and lower lanes are
older. Messages are ``fab_msg_t``, or ``fab_dat_t`` on the dat ports.

=============================  =====  =============================================
Port group (prefix)            Lanes  Direction and contents
=============================  =====  =============================================
``out_trk_req_``               2      To out_trk, requests, each with its stream
``out_trk_ack_``               4      To out_trk, COMP_ACK
``out_trk_wb_``                2      To out_trk, WB_DATA
``in_trk_rsp_``                4      To in_trk, COMP, WB_GRANT, SNP_RSP, ERR
``in_trk_dat_``                2      To in_trk, COMP_DATA, SNP_DATA
``snp_retry_snp_``             2      To snp_retry, snoops
``out_trk_b2d_rsp_``           4      From out_trk, COMP, WB_GRANT, ERR
``out_trk_b2d_dat_``           2      From out_trk, COMP_DATA
``in_trk_b2d_req_``            2      From in_trk, requests to local homes
``in_trk_b2d_snp_``            2      From in_trk, snoops to local caches
``in_trk_b2d_rsp_``            4      From in_trk, COMP_ACK to homes
``in_trk_b2d_dat_``            2      From in_trk, WB_DATA to homes
``snp_retry_b2d_rsp_``         4      From snp_retry, SNP_RSP and ERR to homes
``snp_retry_b2d_dat_``         2      From snp_retry, SNP_DATA to homes
=============================  =====  =============================================

The handshake rules differ by direction, as listed below.

=================  ==========================================================
Direction          Rule
=================  ==========================================================
To a tracker       Lane k is taken when its valid and ready are both high.
                   Ready must not depend on any valid, because fab_port
                   gates later valids with the ready of earlier messages.
                   Ready for lane k should mean room for k+1 messages.
From a tracker     Valid lanes are contiguous from lane 0 and valid must not
                   depend on ready. fab_port raises ready on a prefix of the
                   valid lanes, and the tracker drops exactly those.
=================  ==========================================================

2.4 Status and errors
---------------------

The status and error outputs are listed below. Each carries one bit, one
opcode or one byte per channel, in the order req, snp, rsp, dat. The error
bits are single-cycle flags.

=====================  =====================================================
Output                 Meaning
=====================  =====================================================
``b2d_credit_o``       Credits held for each bridge-to-die channel
``err_bad_op_o``       A die message with an opcode outside its channel
``err_op_o``           That opcode, of the lowest lane flagged
``err_d2b_ovf_o``      A die message without a credit
``err_d2b_stream_o``   Stream of that message's line, lowest lane flagged
``err_b2d_ovf_o``      A die credit return above 255
=====================  =====================================================

3 out_trk
=========

3.1 Entries
-----------

An entry index i is {bank, row, parity}. The bank is the stream of the
line, so each stream owns half of the OutTrkEntries entries (512, or 64 in
the reduced build). Within a bank, even and odd entries are kept apart, so
two requests of one stream can be allocated in one cycle. The index is the
id_a of the link request or WB_DATA and the ack_id of the WB_GRANT sent to
the die.

The state of every entry is in flops. The states are listed below.

================  ==============================================================
State             Meaning
================  ==============================================================
``ENT_FREE``      Not allocated
``ENT_READ``      RD_SHARED or RD_UNIQUE sent, waits for COMP_DATA or ERR_RSP
``ENT_UPGRADE``   UPGRADE sent, waits for COMP, COMP_DATA or ERR_RSP
``ENT_WB_DATA``   WB_GRANT sent to the die at allocation, waits for WB_DATA
``ENT_WB_COMP``   WB_DATA passed to the link, waits for COMP or ERR_RSP
``ENT_WB_LOST``   Peer lost while in ENT_WB_DATA, waits for WB_DATA to discard
================  ==============================================================

The entry payload (``entry_t``, 62 bits) holds the address, the requester
tag, the opcode, the state of a writeback, the plane and the epoch. It is
written once at allocation into thc_ram_1r1w RAMs. Each bank has one RAM
per parity and each RAM has two copies, one read by the response lookup and
one by the writeback stage, so every RAM sees one write and one read a
cycle.

Free entries of each bank and parity come from a counter of rows not used
since reset, and then from a queue of freed rows. Nothing has to be filled
after reset. A freed row joins the queue one cycle after its entry is
freed.

OutTrkEntries must be a power of two and at least 4. At 4 entries, the
tracker size named for the proofs, each bank half has one row. The row
number then keeps one bit, which is always zero and is left out of the
index.

3.2 Allocation
--------------

Requests from fab_port are sorted by stream into two queues of 32 entries
(thc_out_trk_intake, one per stream). Each request's stream comes with it
from fab_port's request buffer, its plane is taken from route's lookup port
as it enters, and the epoch is taken from ``epoch_i`` at allocation. Lane k
of the request port is ready while the queue of its stream has room for it
and for the older lanes of the same stream. Each stream looks at its two
oldest requests every cycle. A request is taken when its bank has a free
entry and the stream's request queue to pack has room, and the second only
when the first is taken. Two requests of one bank take the even and the odd
half, so up to four entries are allocated in a cycle.

A request whose bank is full waits at the head of its stream's queue and
holds up only the requests of that stream. The other stream keeps being
allocated until the waiting stream's queue is full. Then the next request
of the waiting stream stays in fab_port's request buffer, and the die's
request channel stops behind it. A full tracker stops the channel in the
same way, by keeping its credits.

A writeback needs, in place of an entry and room in the link request
queue, room in its stream's grant queue (64 slots, 32 in the reduced
build). The grant queue holds the whole request (plane, state, tag and
address) and no entry. Its head is granted from the cycle after it
arrives, when the grant finds what it needs: a free entry, a free line
place, room under the bound on open writebacks and room in the die
response queue. The grant allocates entry i with the epoch of that cycle
and pushes rsp WB_GRANT (tag t, ack_id i) into the die response queue. Up
to two writebacks of a stream are granted a cycle, in arrival order. The
grant queue takes the bank halves ahead of the requests of the same cycle,
and the stream's die lanes ahead of their refusals.

Each stream has 16 line places, one per line of its link writeback queue.
A place is held from the grant until the bank passes the line to the link
queue or discards it, and then for as long as the line waits there. The
die's WB_DATA therefore always finds room and never waits for link
credits, so the snoop data behind it on the die data channel does not wait
either. The granted writebacks of a stream may hold at most WbOpenMax
entries of its bank (180, or 16 in the reduced build), counted from the
grant until the entry is freed, so the other requests of the stream always
keep the rest.

A writeback that waits for its grant holds up only the writebacks behind
it in the grant queue. The other requests of its stream are allocated and
sent past it, so a peer whose write-data buffers are all held slows the
writebacks of the die but not its reads. Only a writeback that finds the
grant queue full waits at the head of its stream's queue, like a request
whose bank is full.

While ``reject_i``, ``peer_lost_i`` or the peer-lost walk is active, a
request is not allocated. It is answered at once with ERR (tag t), and so
is every writeback that reaches the head of a grant queue.

3.3 Answers from the peer
-------------------------

Each bank takes one answer a cycle from its stream, either a response
(lane 0 of the unpack response port) or a COMP_DATA (the unpack data port),
in turn when both wait. The answer is held in a register, looked up in the
next cycle, and completed to the die in the cycle after. The lookup reads
the entry state, decides and writes the new state in one cycle, so two
answers for one entry in a row see each other. The payload read finishes in
the second cycle.

The actions are listed below. An answer whose id_a is outside the bank, or
that finds the entry in any other state, is dropped and flags
``err_unknown_id_o``. Its ``err_unknown_info_o`` holds the ID, the message
type and the stream (the bank's for a link answer, the line's for a die
WB_DATA), with bit 31 set for a die tag. A message type that out_trk never
receives, or a data flag that does not match COMP_DATA, is dropped and flags
``err_bad_msg_o`` with the type on ``err_bad_mtype_o``.

=============  ==========================  ==================================  ==============
Message        Entry state                 To the die                          Next state
=============  ==========================  ==================================  ==============
COMP_DATA      READ, UPGRADE               dat COMP_DATA (t, {g, k}, state)    FREE
COMP           UPGRADE                     rsp COMP (t, {g, k}, state)         FREE
COMP           WB_COMP                     rsp COMP (t)                        FREE
ERR_RSP        READ, UPGRADE, WB_COMP      rsp ERR (t)                         FREE
=============  ==========================  ==================================  ==============

3.4 Writeback data and COMP_ACK
-------------------------------

WB_DATA from the die names the entry in its tag. Up to two are taken a
cycle, one per bank, and each waits in a register of its bank for the entry
lookup. Its line already holds a place in the link writeback queue, so the
register is free again in the next cycle whatever pack does, and the lines
of one stream never wait behind those of the other. An entry in ENT_WB_DATA sends WB_DATA to pack's writeback class with
id_a = i and the epoch, state and address from the entry, and moves to
ENT_WB_COMP. The line waits in the writeback queue of its stream until pack
takes it, in the place its grant reserved.

COMP_ACK from the die needs no entry. Its tag is the handle {g, k} that
the completion carried, and it goes to pack's response class of the stream
of its address with id_a = k. Up to four are taken a cycle. One whose g is
not the current generation is taken and dropped without a flag, so
fab_port returns its credit, and from a peer loss until a plane links
again every one is dropped (section 3.6).

thc_out_trk_ack keeps the generation, a 3-bit count of peer losses since
reset. It advances two cycles after ``lost_q``, the registered
``peer_lost_i``, when the last answer that the banks took before the loss
has left the result stage with the old value. The banks put the current g
into the ack_id of each COMP_DATA and of the COMP of an upgrade. For each
of the eight values a counter of 11 bits holds the handles pushed into the
die queues and not yet returned. A push adds to the counter of the current
value, and a COMP_ACK taken from fab_port subtracts from the counter of its
own g, but not below zero, so a COMP_ACK with no handle given for it
changes nothing. Both sides are registered first and counted a cycle
later.

At each advance the new value is marked stale, and it stays stale until
its counter is zero, which is at once unless the die still holds handles
of that value from eight losses earlier. While it is stale, a COMP_ACK of
that value is dropped like an older one, and the banks take no answer from
unpack, so no handle of it is given. The banks also take no answer while
the counter of the current value is 1,024 or more. A peer gives at most
512 handles before their COMP_ACKs free its entries, so this never happens
with a peer that keeps the protocol, and the counters cannot overflow.

3.5 Queues and room
-------------------

Every output of out_trk comes from a queue in flops (thc_fab_port_queue),
except the die data queue, which is a pair of RAM banks like the fab_port
data buffer. A stage issues only while its queue has room for every message
already in flight behind it, so no stage needs a ready from its queue. The
queues are listed below.

=====================  ======  ===========  ===================================
Queue                  Depth   Lanes in     Issue rule
=====================  ======  ===========  ===================================
Requests in            32 per  2            Ready for lane k with room for it
                       stream               and the older lanes of its stream
COMP_ACK in            8       4            Ready for lane k with k+1 free
WB_DATA in             4       2            Ready for lane k with k+1 free
Die responses          32      8            Lookups and allocation issue at
                                            20 or fewer
Die data               8       2            Lookups issue at 4 or fewer
Link requests          8       2 per        Allocation at 6 or fewer
                               stream
Link COMP_ACK          8       2 per        Taken while free lanes remain
                               stream
Link writeback data    16      1 per        One place per granted writeback
                               stream       (section 3.2)
=====================  ======  ===========  ===================================

A flop queue whose storage would pass 4,096 bits, the largest flop array
that synthesis accepts, keeps it in slices of at most that size, split by
bit and sharing one set of pointers. Only the link writeback queue is that
large (16 lines of 620 bits), and it is stored in three slices.

3.6 Peer lost
-------------

A pulse on ``peer_lost_i`` flushes the link queues and the lookup input
registers one cycle later, and starts a walk that visits one entry of each
bank every cycle in which the die queues have room. An open entry is
completed with ERR (tag t) and freed. An entry in ENT_WB_DATA moves to
ENT_WB_LOST and is completed with ERR when its WB_DATA arrives, because the
die has its grant. Writeback data that arrives while the walk runs is
discarded in the same way. ``cleanup_o`` stays high until the walk is done
and no entry is left in ENT_WB_LOST.

``reject_i`` must be held from the peer loss until a plane links again, so
that new requests are answered with ERR. It also acts one cycle late.
Answers from the peer that were already taken may complete entries normally
during the walk.

From the cycle after the pulse until the cycle after ``reject_i`` falls,
the COMP_ACK input queue and the link COMP_ACK queues are held flushed.
Every COMP_ACK from fab_port is then taken and dropped without an error,
and fab_port returns its credit. A COMP_ACK left queued would hold a die
rsp credit that in_trk's cleanup needs for the homes' answers. The
generation has advanced by the time ``reject_i`` falls, so a COMP_ACK for
a completion from before the loss is dropped after the relink as well
(section 3.4).

3.7 Entries of older epochs
---------------------------

A counter per epoch value counts the open entries allocated in that epoch.
An allocation adds to the counter of ``epoch_i`` and a freed entry
subtracts from the counter of the epoch in its payload. ``old_count_o`` is
the number of open entries minus the counter of the current epoch, and
``old_open_o`` is high when it is not zero. Both lag the entries by up to
three cycles.

3.8 Ports
---------

The ports of out_trk other than those of section 2.3 are listed below.

============================  =====  ==========================================
Port                          Dir    Meaning
============================  =====  ==========================================
``pack_req_*``                out    Requests, per stream, two lanes
``pack_rsp_*``                out    COMP_ACK, per stream, two lanes
``pack_wdat_*``               out    WB_DATA, per stream, two lanes
``unpack_rsp_*``              in     COMP and ERR_RSP per stream.
                                     Only lane 0 is taken.
``unpack_rdat_*``             in     COMP_DATA per stream
``lookup_addr_o``             out    Addresses of the requests from fab_port
``lookup_stream_i``           in     Their streams, from route (checked
                                     against ``req_stream_i`` only)
``lookup_plane_i``            in     Their planes, from route
``epoch_i``                   in     Current epoch
``old_open_o``                out    Entries open from an older epoch
``old_count_o``               out    Their number
``open_count_o``              out    Open entries
``peer_lost_i``               in     Pulse, start the peer-lost walk and
                                     advance the generation
``reject_i``                  in     Answer new requests with ERR and drop
                                     COMP_ACK
``cleanup_o``                 out    Peer-lost walk or discards pending
``err_unknown_id_o``          out    Answer or WB_DATA for no waiting entry
``err_unknown_info_o``        out    Its ID, type and stream (``err_info_t``)
``err_bad_msg_o``             out    Message type out_trk does not take
``err_bad_mtype_o``           out    That message type
============================  =====  ==========================================

The pack ports follow pack's rule: the valid lanes are contiguous and a high
ready takes all of them. The unpack ports follow unpack's rule: lane k is
taken when valid and ready are both high. The response and data messages
of the three trackers share pack's and unpack's ports, so the top must
merge the pack inputs and sort the unpack outputs by message type.

4 Verification
==============

The unit testbench in dv/outtrk joins thc_fab_port, thc_out_trk and
thc_route between a die model and a peer model, and runs under
``make test-outtrk`` at both tracker sizes. The die model issues random
reads, upgrades and writebacks with unique addresses and tags, checks that
each WB_GRANT names a free entry of the line's bank, answers it with
WB_DATA after a random delay, returns COMP_ACK, gives the bridge 1 to 8
credits per channel and returns them at random. The peer model answers
each request after a random delay, out of order, with COMP_DATA, COMP or
ERR_RSP, answers each WB_DATA with COMP or ERR_RSP, and checks WB_DATA
(entry, epoch, state, address and line) and COMP_ACK against its own
records. Stand-ins for in_trk and
snp_retry send and take numbered messages on every channel, so order, loss
and duplication on the shared channels are checked as well.

The cases run on every seed are listed below.

=======================  ======================================================
Case                     Checked
=======================  ======================================================
Random traffic           Each request completes once, to its tag, with the
                         peer's data, state and k. Writeback lines reach the
                         link. Unknown IDs and bad opcodes are flagged.
Full tracker             The peer holds its answers and the die's requests
                         take the streams in turn. Every entry is busy, and
                         once the stream queues have filled no request
                         credit is returned for 300 cycles. All entries
                         count as old after the epoch advances.
Held stream              Pack takes nothing of stream 0, as in a failover.
                         Writebacks of stream 0 take all 16 line places and
                         wait for grants, with 16 reads behind them that
                         wait for the link. Stream 1 then gets one request a
                         cycle for 2,000 cycles and at least 400 of them
                         must be allocated, while stream 0 sends and grants
                         none and its queue never runs empty.
Held lines               Pack takes no writeback line of stream 0 and the
                         peer answers within 40 cycles. Writebacks of
                         stream 0 take all 16 line places and wait for
                         grants. Stream 0 then gets one read or upgrade a
                         cycle for 2,000 cycles, and at least 400 of them
                         must reach the link while no writeback is granted.
Held writebacks          The peer holds every answer. Stream 0 gets
                         WbOpenMax + WbWaitDepth / 2 writebacks and then one
                         read a cycle for 2,000 cycles. At most WbOpenMax
                         writebacks are granted, and at least BankEntries -
                         WbOpenMax reads reach the link.
Peer lost                Pack takes no writeback line until shortly before
                         the loss, and the peer is lost once writebacks are
                         granted again, so some wait for their grants then.
                         Every open request completes, with ERR unless its
                         answer was taken before the loss, including
                         writebacks granted before the loss whose data the
                         die sends after it.
                         No request, writeback line or COMP_ACK reaches the
                         link after the loss.
COMP_ACK across a loss   Pack takes no response until the die has no rsp
                         credit left, and the peer is lost with COMP_ACKs
                         in out_trk's queues and the link down until the
                         relink. The die sends more COMP_ACKs during the
                         cleanup and after it, each time followed by
                         answers for in_trk. Before the relink every rsp
                         credit is back and the answers have reached
                         in_trk's port. No COMP_ACK from before the loss
                         reaches the link after the relink.
Handles across a loss    The die keeps the COMP_ACKs of its reads and
                         upgrades, and the peer is lost. A third of them is
                         sent one a cycle across the relink, a third 500
                         cycles later, and the rest while the new peer hands
                         out the same k for new reads. None reaches the
                         link, every new one does with its own k, and each
                         completion carries the generation that the die
                         model counts.
Eight losses             The die keeps handles across eight losses. After
                         the last relink new reads reach the link, but no
                         completion with a handle reaches the die until it
                         has sent the held COMP_ACKs, none of which reaches
                         the link.
Reset in traffic         No credit and no message in reset or before
                         ready_i. The first request is sent in the cycle
                         after the first credit and completes.
After each case          All credits are back and the tracker is empty.
=======================  ======================================================

The throughput runs of ``make test-top`` (target1, target1_both, even_mix
and even_mix_both) also print, for each bridge, the mean hold of out_trk
entries by kind and stage, the same for in_trk's requests and write-data
buffers, the occupancy of each out_trk bank, of snp_retry's open snoops and
of the retained lines, the cycles in which a writeback line waits for a
writeback credit or the die has no credit left on the rsp or dat channel,
and the resource that is full most often. A monitor bound into every
thc_top (dv/top/tb_top_hold.sv) watches the ports of the units and follows
each transaction by its line address. It prints only, beside the budgets
of the architecture, and checks nothing.

5 Limits
========

The limits of this version are listed below.

* A request whose bank is full, or a writeback that finds its stream's
  grant queue full, holds up the requests of its own stream. Once 32 of
  them wait, the next one holds up the die's request channel, including the
  other stream.
* The die's credits of the rsp and dat channels are shared by the buffers
  of both trackers. While in_trk's buffer holds all 16 dat credits, the die
  cannot send a WB_DATA to out_trk either, which lengthens the die's
  grant-to-line time of a writeback.
* Each bank takes one answer a cycle, so lane 1 of the unpack response port
  is never taken.
* While the die holds handles of the generation value from eight losses
  earlier, out_trk takes no answer from the link. Responses behind one of
  its answers in unpack, for in_trk or snp_retry, wait with it.
* The stored plane is not read yet, because re-issue on the other plane is
  not built.
