.. ============================================================================
.. in_trk.rst : inbound tracker and snoop retry microarchitecture
.. ============================================================================

=================================
Inbound tracker and snoop retry
=================================

1 Design
========

thc_in_trk stands in for the peer on the local die. It takes the peer's
requests and snoops from unpack, sends them to the local homes and caches
through fab_port, and returns the answers to pack. It holds the write-data
buffers of writebacks taken from the link, the acknowledgement table of
completions that
wait for the peer's COMP_ACK, and the snoop table that suppresses repeated
snoops.

thc_snp_retry holds the snoops that local homes send to the peer. It gives
each one a snoop ID and a generation bit, times it, sends it again with the
next epoch of that snoop when the timer expires, and delivers the accepted
answer to the home. It also holds the line storage of the retained-response
buffer, which in_trk uses on the responding side.

The flows are those of the Thurso-CCB interface specification, section 3.5,
and the outcomes of repeated IDs are those of its section 3.7. Both units run
on ``clk_i`` and reset on ``rst_ni`` (asynchronous, active low). Control
state is reset. RAM contents and queue payloads are not, and every read of
them is guarded by a reset state bit or count. No input port is ready before
the cycle after reset.

The modules are listed below.

=======================  ==================================================
Module                   Contents
=======================  ==================================================
thc_in_trk               Sorting of die answers by stream, shared
                         retained-line ports, peer-lost control
thc_in_trk_half          One stream half: die answer room, die output
                         queues
thc_in_trk_lanes         Die answer queues and lanes of a half
thc_in_trk_link          Link input and output queues of a half, link
                         acknowledgement lanes
thc_in_trk_req           Requester ID vector, intake of requests and
                         writebacks
thc_in_trk_ans           Request entries, answers of the homes,
                         write-data buffers, grant queue
thc_in_trk_ack           Acknowledgement table slice, own queues,
                         peer-lost walk
thc_in_trk_snp           Snoop table pipeline, snoop entries, answer
                         queues toward the peer
thc_in_trk_merge         Two halves' queues onto one b2d channel
thc_in_trk_free          Free list with a two-entry prefetch
thc_in_trk_queue         Multi-lane queue in flops
thc_in_trk_b2d           Queue with an optional fall-through head
thc_in_trk_count         Pipelined count of old entries
thc_snp_retry            Snoop IDs, home records, counts and errors
thc_snp_retry_intake     Die snoop queues, ID allocation per stream
thc_snp_retry_answer     Answers of the peer, ID match
thc_snp_retry_sweep      Issue times, timer sweep, retries
thc_snp_retry_wheel      Expiry slots of one ID bank
thc_snp_retry_out        Queues toward pack and the homes
thc_snp_retry_keep       Retained lines and their free lists
=======================  ==================================================

in_trk is split by stream. Each stream half has its own request entries,
write-data buffers, acknowledgement-table slice, snoop table and snoop
entries, and a handle that in_trk gives out carries its half in its top bit:
request entry j and snoop entry n toward the die, acknowledgement entry k
toward the peer. A peer snoop ID carries its stream in its top bit as well
(bit SnpIdW-1, set by the peer's snp_retry). Every message therefore goes to
its half without a lookup, and the two halves share only the die ports, the
retained-line ports and the error and status outputs.

The sizes are listed below, per half. Tables that take two allocations a
cycle are split into an even bank and an odd bank, and an index within a
half is {row, bank}.

=================================  ==========  =============  ==============
Item, per half                     Full build  Reduced build  Storage
=================================  ==========  =============  ==============
Request entries (j)                96          12             Flops, 1R1W
Requester ID vector                512 bits    64 bits        Flops
Acknowledgement entries (k)        256         256            Flops, 1R1W
Write-data buffers                 32 lines    32 lines       1R1W
Snoop table (by peer snoop ID)     128         16             1R1W
Snoop wait queue (snoop IDs)       128         16             Flops
Snoop entries (n)                  32          4              Flops
Retained lines (r)                 32          4              1R1W
Local snoop IDs (s)                128         16             Flops, 1R1W
=================================  ==========  =============  ==============

snp_retry keeps 256 local snoop IDs (32 in the reduced build) for both
streams. Half h of in_trk takes its retained lines from bank h of
snp_retry's line store.

2 in_trk
========

2.1 Requests
------------

Each half takes the requests of its own stream. The two oldest requests of
the stream's input queue are loaded into a lookup register, and a new pair
is loaded once every request in the register has been taken. The register
holds each request with its bit of the half's requester ID vector, so the
vector read and the allocation fall in different cycles. The vector is
indexed by the requester ID (the low bits of id_a, an out_trk index). Its
bit is set at allocation and cleared one cycle after the entry is freed, in
the cycle its completion is queued for pack. The bits of requests allocated
in the load cycle are forwarded into the register.

The requests in the register are taken in order. Lane 0 allocates an entry
in bank 0 when that bank has a free entry (and, for a read, a free
acknowledgement entry in the same bank), and otherwise in bank 1. Lane 1
takes the other bank. A read or upgrade reserves its acknowledgement entry
k at allocation, in the bank of j, so a completion from the home never waits
for a free k. A request that finds no room waits in the register and holds
up the requests behind it. A bank that a writeback takes in the same cycle
(below) counts as full for the requests. A request whose ID bit is set, or
whose ID equals that of lane 0, is taken, dropped and flagged (ERR_DUP_REQ
with the requester ID and epoch). Each half checks the IDs of its own
stream only.

The request states, held in flops, are listed below.

===============  ==============================================================
State            Meaning
===============  ==============================================================
``REQ_FREE``     Not allocated
``REQ_READ``     RD_SHARED or RD_UNIQUE sent to the home
``REQ_UPGRADE``  UPGRADE sent to the home
``REQ_WB_HOME``  Line buffered, WB sent to the home, waits for WB_GRANT, COMP
                 or ERR
``REQ_WB_SENT``  WB_GRANT taken, line queued for the home or sent, waits for
                 COMP or ERR
===============  ==============================================================

A writeback arrives from the link as one WB_DATA that carries its line. It
is taken into a register of its own, one a cycle per half, with its
requester ID bit read as it is loaded, like a request. From there it
allocates an entry, in bank 1 when that bank has a free entry and else in
bank 0, together with a write-data buffer of the half, writes the line, its
state and address into the buffer, and sends req WB (tag j) to the home one
cycle later. It needs die request room as well. The writeback credit
returns when the line is loaded into the register. A WB_DATA whose
requester ID is active is dropped and flagged (ERR_DUP_REQ). The writeback
register is apart from the request register and from the response-data
port, so a writeback that waits for an entry or a buffer holds up only the
writebacks of its stream behind it.

2.2 Answers from the homes and caches
-------------------------------------

The die response and data channels are buffered in input queues per half,
8 responses and 4 lines deep. A message goes to the half named by the top
bit of its tag, which is the stream bit of j or n. Ready for lane k of a
die channel means that both halves have room for k+1 messages, so it never
looks at valid or at the tags.

Each half takes up to three answers a cycle: the two oldest messages of its
response queue on lanes 0 and 1 and the oldest line of its data queue on
lane 2. The lanes are registered and then looked up, so an answer reaches
its entry two cycles after it is read from its queue. Within a cycle the
answers take effect in lane order, which is the order of the die's
response lanes followed by the line. A half takes its answers only while
each queue that they can push (output queues, grant queue, own queues and
cache answer queue) has room for the answers offered in that cycle, on
top of those already in flight, so no lane is refused for the answers of
the others.

The lookups never meet in one RAM port:

* The entry information (requester ID, acknowledgement entry k and write-
  data buffer) is held in one 1R1W RAM per bank and lane, written at
  allocation in all three copies, so every lane reads its own copy.
* The entry states are flops. Each entry applies the answers of its own tag
  in lane order, so two answers to one entry in one cycle end as if they
  had come one after the other.
* WB_GRANT moves its entry to WB_SENT at once and pushes the buffer index
  and the home tag h into the grant queue (depth 8). The grant queue reads
  one line a cycle from the buffer RAM into the die data queue and frees
  the buffer, so two grants in one cycle are both taken.
* A completion that owes a COMP_ACK pushes k, h and the address into the
  own queue of the bank of k (depth 8), which writes one record a cycle into
  that bank of the acknowledgement table. The entry becomes owed when its
  record is written. The COMP_ACK from the peer cannot arrive within the few
  cycles the write waits, and one that did would be flagged, not answered
  with a stale record.

The actions on the request entries are listed below. A request answer whose
tag or entry state matches no row is dropped and flagged (ERR_UNKNOWN_ID).

==========  ========================  ====================================  ==========
Message     Entry state               Action                                Next state
==========  ========================  ====================================  ==========
COMP_DATA   READ, UPGRADE             h stored in k, link COMP_DATA         FREE
                                      (i, k, state, line)
COMP        UPGRADE                   h stored in k, link COMP (i, k,       FREE
                                      state)
COMP        WB_HOME                   Buffer freed, link COMP (i)           FREE
COMP        WB_SENT                   Link COMP (i)                         FREE
WB_GRANT    WB_HOME                   Grant queued, die WB_DATA (tag h)     WB_SENT
                                      from the buffer, buffer freed
ERR         READ, UPGRADE             k released, link ERR_RSP (i)          FREE
ERR         WB_HOME                   Buffer freed, link ERR_RSP (i)        FREE
ERR         WB_SENT                   Link ERR_RSP (i)                      FREE
==========  ========================  ====================================  ==========

The answers that can meet on one entry in one cycle, and the outcome, are
listed below. The first message is on the lower lane.

===========================  =================================================
Pair on one entry j          Outcome
===========================  =================================================
WB_GRANT, then COMP or ERR   Both taken. The line goes to the home from the
                             grant queue and the entry is freed with link COMP
                             or ERR_RSP.
COMP or ERR, then WB_GRANT   The entry is freed by the first. The grant finds
                             it free and is dropped and flagged.
Any other pair               The die has answered one handle twice. The first
                             answer is taken and the second is dropped and
                             flagged.
===========================  =================================================

Cache answers (SNP_RSP on lanes 0 and 1, SNP_DATA on lane 2) are pushed
into the half's cache answer queue in front of the snoop table (depth 8,
three lanes in), which the table drains one a cycle (section 2.4).

2.3 Acknowledgement table
-------------------------

Each half holds an acknowledgement slice of 256 entries. Each entry k holds
a state in flops (free, reserved, owed) and the home tag h with the line
address in a 1R1W RAM per bank, written from the own queues of section 2.2.
Each half takes the acknowledgements of its own stream, up to two a cycle.
They are registered when taken and looked up in the next cycle. A COMP_ACK
whose id_a names an owed entry of its half reads the RAM, frees the entry
and sends rsp COMP_ACK (tag h) to the home one cycle later. A COMP_ACK for
any other entry, or whose top bit names the other half, is dropped and
flagged (ERR_UNKNOWN_ID). Lane 1 waits when both are COMP_ACK for one bank
or both are SNP_ACK. A SNP_ACK is taken only while the acknowledgement
queue of the half's snoop table has room.

2.4 Snoop table
---------------

Each half has its own snoop table, indexed by the low bits of the peer's
snoop ID, held in a 1R1W RAM. A SNP_ACK whose ID top bit does not name the
stream it arrived in is dropped and flagged (ERR_UNKNOWN_ID), and a snoop
with such an ID is dropped like one beyond the table. Each word holds a
state (free, active, retained, waiting), the generation bit, the snoop
entry n, the retained line r, a queued bit, and the kind, line address and
latest epoch of a snoop in the wait queue. A snoop entry, in flops, holds
its state (free, active, orphan), the snoop ID, the generation, the latest epoch
received for the snoop, the local epoch and the reserved line. A vector of
used bits in flops qualifies the RAM words, so that the peer-lost cleanup
can empty the table in one cycle.

Cache answers wait in a queue of eight and SNP_ACK in a queue of four in
front of the table, and snoops wait in the stream's link input queue. One table operation of the
half enters the pipeline a cycle, in the order below:

1. The oldest cache answer, whose ID and generation are read from its
   entry, while the answer queues toward the peer have room for it.
2. Else the oldest SNP_ACK.
3. Else the oldest snoop of the link snoop queue or the head of the wait
   queue. A queue whose snoop is in stage 1 or 2 is passed over, because
   that snoop is still at the head of its queue, so one snoop of each
   queue can be in the pipeline. A snoop taken in stage 3 in the same
   cycle lets the next snoop of its queue enter at once. The head of the
   wait queue is picked only while a snoop entry, a retained line and die
   snoop room are free, and after it has found its ID retained only once a
   SNP_ACK has freed a line. When both queues are ready they take turns.

A snoop that arrives at an empty link snoop queue is picked in the cycle it
is pushed. It is written into its queue all the same and leaves it in stage
3 as above.

The order puts the die's answer ahead of the peer's retry of the same
snoop when both wait in one cycle. A SNP_ACK goes ahead of a cache answer
that waits for answer queue room. That room is freed only by the peer's
response credits, which the peer returns only once its own response queue
moves, and the head of that queue can be a SNP_ACK waiting for this table.
The SNP_ACK queue therefore drains on the table alone, and the SNP_ACK
lanes never wait for the peer. A SNP_ACK (s, g) never needs the cache answer
it passes, because the peer sends it only after it has accepted the answer
of (s, g), and a later snoop of s waits for the SNP_ACK.

The pipeline has three stages. These are the stages, tables, stall and
bypass of the cycle-level model of the snoop table pipeline (``make
model``).

* Stage 1 drives the RAM read address.
* Stage 2 takes the read data. If the write of the last cycle went to the
  same ID, its word replaces the read data, because a read in the cycle of
  a write to the same word returns the old word. If stage 3 holds the same
  ID, stages 1 and 2 stall for a cycle, stage 3 empties and stage 2 takes
  its word from the write of that cycle.
* Stage 3 decides, writes the RAM and updates the entries, the free lists
  and the epochs. A snoop leaves its queue here, unless it waits, and a
  snoop moved to the wait queue is pushed there.
* One cycle later the die snoop or the answer to the peer is queued, and a
  retained line read in stage 3 returns.

A cache answer needs no table word, because its entry holds everything it
decides on. A cache answer picked while stages 1 and 2 are empty therefore
enters stage 3 in the next cycle (a direct answer). It passes nothing picked
before it, and under load the answer takes all three stages.

The write that a SNP_RSP makes carries the answer's generation and final
state in the bypass. Stage 2 also keeps the writes of the two cycles before
the last one and takes the clean mark from them only when a direct answer
made them, so the operations picked in the two cycles after a cache answer
see its clean mark whether or not the answer took stages 1 and 2. A snoop
that takes its word from that write (a retry that met the clean answer in
the pipeline) finds the word free with a clean answer of its own generation,
and sends SNP_RSP again with that final state and its own epoch instead of
snooping the caches again. Without this the answer, which carries the older
epoch, is dropped as stale by the peer.

A new snoop that cannot go to the caches at once moves to the wait queue
of the half, which holds snoop IDs in arrival order. The snoop leaves the
link snoop queue, and its kind, line address and epoch are written into its
table word, which becomes waiting. From then on every new snoop of the
stream is queued behind it until the queue is empty, so the snoops reach
the caches in arrival order, while retries are decided at once. The head
of the wait queue enters the pipeline like a snoop, and stage 3 sends it
to the caches with the word's kind, address and epoch. An ID enters the
queue only from a free word or a retained word without the queued bit, and
its word stays waiting or queued until it leaves, so the queue holds at
most one entry per ID and never fills.

The outcomes of a snoop (s, g, e) from the link in stage 3 are listed
below.

===============================  ==================================================
Word state                       Outcome
===============================  ==================================================
Free, wait queue empty           New snoop. Entry n and a retained line are
                                 reserved, the word becomes active with g, n and
                                 r, snp (tag n) goes to the caches.
Free, wait queue not empty, or   New snoop, queued. The word becomes waiting with
no free entry, line or die       g and the snoop's kind, address and e, and s is
snoop room                       pushed into the wait queue.
Free, clean answer of g in the   Retry. SNP_RSP with the answer's final state and
bypass                           e goes to the peer.
Active, generation g             Retry. Taken, entry n records e, nothing is sent.
Waiting, generation g            Retry. Taken, the word records e, nothing is
                                 sent.
Active or waiting, other         Waits at the head of its queue.
generation
Retained, generation g           Retry. SNP_DATA with e and the retained line goes
                                 to the peer.
Retained, other generation,      New snoop, queued. The word keeps the line and
queued bit clear                 sets the queued bit with the snoop's kind, address
                                 and e, and s is pushed into the wait queue.
Retained, other generation,      Retry of the queued snoop. Taken, the word
queued bit set                   records e, nothing is sent.
===============================  ==================================================

The head of the wait queue is decided as below.

===============================  ==================================================
Word state                       Outcome
===============================  ==================================================
Waiting, entry, line and die     Entry n and a retained line are reserved, the
snoop room free                  word becomes active, snp (tag n) goes to the
                                 caches, and s leaves the wait queue.
Waiting, no entry, line or       Stays at the head.
room, or retained and queued
===============================  ==================================================

A cache answer frees entry n. SNP_RSP frees the word and the reserved line
and sends SNP_RSP (s, g, latest e). SNP_DATA writes the line, its final
state and address into r, makes the word retained and sends SNP_DATA (s, g,
latest e). SNP_ACK (s, g) frees a retained word of generation g and its
line, and a word with the queued bit set becomes waiting for the other
generation. Any other SNP_ACK, and a cache answer for a free entry, is
dropped and flagged (ERR_UNKNOWN_ID).

A snoop entry keeps the epoch of the last snoop received for its ID, with
no comparison. The copies of one snoop arrive in the order they were sent,
because they travel in one stream, so the last one received carries the
newest epoch even when the epoch has wrapped. A retry that meets a retained
word is answered with its own epoch.

The retained-line ports to snp_retry take one write, one read and one
release a cycle. The halves share them and take turns going first, one
cycle each. A stage 3 operation that needs a port the other half takes in
that cycle holds its whole pipeline for one cycle.

The snoop section of each half has answer queues of its own, four deep per
class, which share the pack lanes of its stream with the request section
(section 2.5). An operation enters stage 1 only while the answer
queues have room for every operation already in flight, so stage 3 never
waits for them.

The design differs from the model in the points below.

* The model treats an active word of the other generation as an error. A
  home side that reuses an ID only after an answer never sends such a
  snoop, and the design lets it wait.
* The model has no wait queue. Its new snoop waits for a line at the head
  of its queue, and its retained word of the other generation holds the
  snoop there as well.
* The model has one half. The halves share no table, and the sharing of the
  retained-line ports only adds stall cycles, which the model's stall
  covers.
* The waits for die snoop room and answer queue room and the dropping of
  snoop IDs beyond SnpIds are not in the model. The peer-lost cleanup is
  modelled from its flush cycle, with the used bits as a clear of the whole
  table, but not the acknowledgement walk or the request section.

2.5 Queues and room
-------------------

Every output comes from a queue in flops. A stage issues only while its
queue has room for everything it can push in the next cycle on top of the
pushes of this cycle and the die answers held in the lane register, so no
stage needs a ready from its queue. The queues of one half are listed
below.

=====================  =====  ========  ==============================================
Queue                  Depth  Lanes in  Pushed by
=====================  =====  ========  ==============================================
Die response in        8      4         fab_port, sorted by tag
Die data in            4      2         fab_port, sorted by tag
Link requests in       4      2         unpack, ready for lane k with k+1 free
Link snoops in         4      2         unpack, ready for lane k with k+1 free
Link acks in           4      2         unpack, ready for lane k with k+1 free
Snoop wait queue       128    1         Snoop table, snoop IDs (16 in the reduced
                                        build)
Cache answers at the   8      3         Die answer lanes
snoop table
SNP_ACK at the snoop   4      1         Link acknowledgement lanes
table
Grant queue            8      3         Die answer lanes
Own queue, per bank    8      3         Die answer lanes
Die requests out       8      3         Request intake, writebacks from the link
Die snoops out         8      1         Snoop table
Die responses out      16     4         COMP_ACK lookups and walk, completions in
                                        cleanup
Die data out           4      1         Grant queue
Link responses out     16     3         COMP, ERR_RSP
Link data out          8      3         COMP_DATA
Snoop answers out      4      1         Snoop table, one queue for SNP_RSP and
                                        one for SNP_DATA
=====================  =====  ========  ==============================================

Each b2d channel merges the two halves' queues of that channel. Lane 0 takes
the head of one half's queue, the halves taking turns cycle by cycle when
both have a message, and the lanes above it take the next messages of the
same half and then of the other, so the valid lanes stay contiguous. A half
whose message is passed over in a cycle in which the channel takes a
message leads in the next such cycle, whatever the turn, so die credits
that come back in step with the turn cannot hold one half back. The b2d channels keep
no order between the halves, as the interface specification allows for
messages of different streams.

The answers of the request section and of the snoop section of a half share
the two pack lanes of each path of its stream. The response path carries
COMP, ERR_RSP and SNP_RSP, and the response-data path carries COMP_DATA and
SNP_DATA. Request answers take the lanes from lane 0, one for each answer at
their head, and snoop answers take the lanes left, because a request answer
that waits holds an in_trk entry and a snoop answer does not. A snoop answer
at the head that gets no lane in SnpAnswerWait (16) cycles in which pack is
ready on its path goes first in the next such cycle, taking the lanes from
lane 0. A snoop answer therefore goes to pack no later than the 17th cycle
in which pack is ready on its path, and a request answer no later than the
second. A class alone on its path takes both lanes, so the order adds no
latency at zero load. Each class keeps its own order.

The snoop answer queues and the link response queue of each half fall
through, as do the queues of snp_retry (section 3). While such a queue holds nothing that has
not been shown already, its pushes appear at its head lanes in the cycle
they are pushed. They are written all the same, and those taken in that
cycle are popped one cycle later under a shift of the head window. The
select uses only the registered count and ready reaches only the pointers,
so no path runs from a consumer's ready into the write enables. The count
of such a queue still holds the messages taken for that one cycle, so its
room is low by them for a cycle.

A queue first orders its pushes into slots, slot k taking the lane with k
pushes below it, and a one-hot write pointer then places the slots in the
rows behind the tail. The push bits arrive late in the cycle, and this keeps
them out of a pointer adder, a row decoder and a priority chain.

The room of each die request queue is registered. It is formed a cycle
early from the next count for each possible number of allocations, and the
allocations of the cycle pick one, which gives the value of a direct
compare in the cycle of use.

2.6 Peer lost
-------------

A pulse on ``peer_lost_i`` starts the cleanup of both halves one cycle
later, in the flush cycle. In that cycle the link input and output queues
are flushed together with every push of the same cycle, the requester ID
vectors and the snoop tables and wait queues are cleared, snoops and
SNP_ACK in the table pipelines are dropped, active snoop entries become orphans, and
``keep_flush_o`` frees every retained line. No acknowledgement is taken
from the link in the flush cycle, and one taken in the pulse cycle is
looked up in the flush cycle, before the walk below reads its first row.
From the flush cycle on, no answer is pushed toward the link. Then:

* A read completion from a home is answered with rsp COMP_ACK (tag h) and
  its reserved k is released.
* A writeback with its line buffered completes with the home as usual.
* A WB_DATA held in the writeback register or waiting in unpack's writeback
  pool is not dropped. It allocates a request entry and a write-data buffer
  and completes with the home like any writeback, and its COMP or ERR is
  dropped. unpack keeps its writeback pool, and the WB_DATA parts of its
  flit register, through its flush.
* A cache answer is dropped and frees its snoop entry. This holds in the
  flush cycle as well, in which an entry that is about to become an orphan
  still reads active, so no cache answer writes, reads or releases a
  retained line or writes the snoop table after the flush.
* Once a half's own queues are empty, its walk reads two acknowledgement
  entries a cycle, one per bank, in cycles in which the half's die response
  queue has room, and sends COMP_ACK (tag h) for each owed entry.

``cleanup_o`` falls three cycles after both walks are done and both halves
are empty: every request entry, snoop entry, write-data buffer and
acknowledgement entry is free, the writeback register, the snoop table
pipeline, the acknowledgement lanes and every link queue and answer queue
are empty, and unpack shows no WB_DATA. Assertions check that no link push
happens from the flush cycle on, that no retained-line port is used in the
cleanup, and that the halves are empty when ``cleanup_o`` falls.

2.7 Entries of older epochs
---------------------------

Every request and snoop entry records ``epoch_i`` at allocation. A request
or snoop entry that is open with another epoch is old. A snoop ID of
snp_retry does not keep route's epoch (section 3.3), so it has an old flag
instead. The flag is set by every change of ``epoch_i`` and cleared when
the ID is allocated or retried. The old entries of both halves are counted
by a two-cycle adder tree, so ``old_count_o`` lags by two cycles and
``old_open_o`` is high while it is not zero.

3 snp_retry
===========

3.1 Snoop IDs
-------------

The IDs of a stream are those whose top bit names it (Thurso-CCB interface
specification, section 3.5). Each stream's IDs form an even bank and an odd
bank, and an ID is {stream, row, bank}, so the full build has four banks of
64 rows and the reduced build four banks of 8.

Die snoops are sorted by the stream of their line (the XOR of the address
bits) into an input queue of four per stream. Each stream allocates an ID
for the snoop at the head of its queue every cycle, in its even bank when
that bank has a free ID whose sweep record is not rewritten by a retry in
the next cycle, and
otherwise in its odd bank. Both streams can allocate in the same cycle. The
die lanes are ready while both queues have room for them. The generation bit
of an ID is 0 at its first allocation after reset and toggles at each later
one. The allocation takes the ID from its free list. In the next cycle, the
commit cycle, the ID becomes active with the ``epoch_i`` of the allocation
cycle, its home tag and line are written into a home record RAM, and its
issue time (the allocation cycle), line, kind and stream into a sweep RAM.
The snoop goes to the snoop queue of its stream in the commit cycle. The
input
queues and the snoop queues fall through (section 2.5), so a snoop that
finds both empty is allocated in its arrival cycle and offered to pack one
cycle later.

While ``reject_i`` is high, or during the cleanup, a die snoop is not
allocated and is answered at once with rsp ERR (tag hs, state I).

3.2 Answers
-----------

Lane 0 takes SNP_DATA from the data pool of one stream a cycle and lane 1
takes SNP_RSP from lane 0 of the response port of one stream a cycle, the
streams taking turns. Lane 1 waits when both name IDs of one bank. The
answers taken are held in a register and checked in the next cycle, the
check cycle. The home record of the answer's ID is read in the take cycle,
before any check. An answer is accepted when its ID is active with the same
generation and epoch. An answer taken in its ID's commit cycle is dropped
as stale, because it read the record of the ID's last generation. An
accepted answer frees the ID and goes to the home as rsp SNP_RSP or
dat SNP_DATA (tag hs, final state) in its check cycle, through die answer
queues that fall through (section 2.5). One cycle later SNP_DATA also sends
SNP_ACK (s, g) to the SNP_ACK queue of its stream toward pack. Every
SNP_ACK in that queue holds a retained line of its stream at the peer, so
the queue has as many entries as the peer has retained lines per stream (32
in the full build and 4 in the reduced build) and never fills. The answers
are therefore taken without waiting for the peer's response credits. Any
other answer is dropped, counted on the plane that carries its stream
(``stale_count_o``) and flagged (ERR_STALE_EPOCH with ID, generation and
epoch).

3.3 Timer
---------

Each ID has its issue time in the sweep RAM, written at allocation and at
each retry from a free-running 21-bit cycle counter. A second copy of the
RAM, written in the same cycles, gives the expiry wheel its own read port.
An ID issued in cycle A with a timeout of T cycles (``cfg_timeout_i``)
expires in cycle A + T + 1, and its retry is sent in that cycle.

A sweep reads one row of every bank each cycle, so each ID is looked at
once every SnpIds/4 cycles (64 in the full build, 8 in the reduced build).
The sweep runs in four stages:

1. The sweep RAMs are read.
2. The time since issue and the distance to the expiry are formed for each
   bank. A sweep record written in the read cycle is forwarded, and so is
   the record of an ID committed in the cycle of stage 2.
3. An active ID whose expiry lies 3 to SnpIds/4 + 2 cycles ahead is placed
   in its bank's wheel. An active ID is due when it is marked expired or the
   time since its issue is at least T. Neither applies once the retry count
   in the sweep record has reached 15, nor to an ID whose record was
   written by a retry in the cycle of stage 2.
4. The retry stage, below.

The wheel of a bank has SnpIds/4 slots and a pointer that steps once a
cycle. An ID is placed in the slot that the pointer reaches in cycle
A + T - 1. In that cycle the row is read from the second RAM copy, and in
the next cycle (stage 3) it is due when it is still active, not expired and
its issue time is still A, so that a later send or a new allocation of the
row is never retried early. An ID from the wheel takes the retry stage of
its bank ahead of one found by the sweep, which stays due for its next
visit. The generation and epoch of the due row are registered for stage 4.

In stage 4 the retry is sent if the ID is still active, its row was not
written in the cycle before, no answer for it is accepted in this cycle, and
the stream's snoop queue has room. A stream sends one retry a cycle, and
when both its banks have one, an ID from the wheel goes first and two of
the same kind take turns. The held answer is
compared with the registered generation and epoch of the due ID instead of
the tables, so the check is not on the path into the ID's own epoch and
expired bits. The ID takes its own epoch plus one (modulo 16) and a new
issue time, and the retry is queued in the next cycle with the same ID,
generation and new epoch. An ID that finds no room, or gives way, is marked
expired and is retried at a later visit of the sweep.

Stage 4 is the expiry cycle. An answer whose check cycle is the expiry cycle
(taken from unpack one cycle before it) is accepted and no retry is sent. An
answer to the earlier send checked after the retry has left carries the old
epoch and is dropped. The retry leaves stage 4 exactly T + 1 cycles after
the issue when T is at least SnpIds/4 + 3, SNP_TIMEOUT has not been written
since the issue, the snoop queue has room and no other retry of the stream
expires in the same cycle. Otherwise the ID is retried by the sweep at a
visit no earlier than that, and answers are accepted until the retry leaves.
Two IDs of one bank never share an expiry cycle while T is unchanged,
because a bank writes at most one record a cycle. Each retry counts on the
plane of its stream (``retry_count_o``) and flags ERR_SNP_TIMEOUT with the
retry's epoch.

A retry never takes ``epoch_i``, which changes only with the stream map and
would usually repeat the epoch of the first send. The first send's late
answer would then be accepted after the retry had left, and the peer would
take the retry as a new snoop once the ID was freed. Its answer, possibly
dirty, would be dropped as stale and never acknowledged, which holds the
peer's retained line and blocks the next generation of the ID. An ID that
has been retried 15 times stays active and waits for the answer to its last
send, as the interface specification requires (section 3.5, snoop retry).

3.4 Retained lines
------------------

The retained-response buffer is split between the two units. in_trk holds
the snoop table, which maps a peer snoop ID to its line, and makes every
decision. snp_retry holds the line RAM (RetainLines lines of 555 bits:
final state, address and data) and the free lists of its two banks. in_trk
reserves a line with every new snoop entry, so a SNP_DATA from a cache always
finds its line, and a new snoop waits in the wait queue when no line is
free. The lines are released by SNP_RSP, by SNP_ACK and by
``keep_flush_i``.

A snoop that waits for a line holds only its place in the wait queue. The
retries that lead the home side to acknowledge a retained line are decided
without waiting, and the SNP_ACK that frees a line arrives through the
acknowledgement lanes and is picked ahead of every snoop, so the wait ends
once the home side acknowledges the data answer.

3.5 Peer lost
-------------

One cycle after a pulse on ``peer_lost_i``, in the flush cycle, the link
queues are flushed and every snoop, retry or SNP_ACK pushed toward them in
that cycle is dropped with them. From the next cycle a walk visits one row
of all four banks a cycle, in cycles in which the die response queue has
room. Each active ID is freed and its home gets rsp ERR (tag hs, state I).
An answer checked in the flush cycle is still accepted and frees its ID
before the walk reads it, and answers taken later are dropped, so each home
snoop ends with exactly one answer or ERR. ``cleanup_o`` is high until the
walk is done and no answer, SNP_ACK, retry or walk closure is left in the
pipeline and the link queues are empty.

4 Ports
=======

The ports of thc_in_trk are listed below. The die ports follow fab_port's
tracker rules (Die port and outbound tracker, section 2.3): ready for lane k
never looks at valid, and valid lanes toward fab_port are contiguous. The
link ports follow pack's and unpack's rules (Transaction layer, section 2),
and the unpack ports carry only the message types named here, so the top
sorts unpack's response and data outputs by type and merges the pack inputs
of the three trackers.

====================================  ===  ==============================================
Port                                  Dir  Meaning
====================================  ===  ==============================================
``epoch_i``                           in   Current epoch, from route
``peer_lost_i``                       in   Pulse, start the cleanup
``cleanup_o``                         out  Cleanup in progress
``old_open_o``, ``old_count_o``       out  Entries open from an older epoch
``unpack_req_*``                      in   RD_SHARED, RD_UNIQUE, UPGRADE
``unpack_snp_*``                      in   SNP_SHARED, SNP_INV
``unpack_rsp_*``                      in   COMP_ACK, SNP_ACK
``unpack_wdat_*``                     in   WB_DATA, the whole writeback
``pack_rsp_*``                        out  COMP, ERR_RSP, SNP_RSP
``pack_rdat_*``                       out  COMP_DATA, SNP_DATA
``rsp_*``, ``dat_*``                  in   fab_port ``in_trk_rsp_``, ``in_trk_dat_``
``b2d_req_*``, ``b2d_snp_*``          out  fab_port ``in_trk_b2d_req_``, ``in_trk_b2d_snp_``
``b2d_rsp_*``, ``b2d_dat_*``          out  fab_port ``in_trk_b2d_rsp_``, ``in_trk_b2d_dat_``
``keep_*``                            --   Retained lines, to thc_snp_retry
``err_dup_req_o``                     out  Duplicate requester ID, with ``err_dup_info_o``
``err_unknown_id_o``                  out  Unknown ID or tag, with ``err_unknown_info_o``
====================================  ===  ==============================================

The ports of thc_snp_retry are listed below.

====================================  ===  ==============================================
Port                                  Dir  Meaning
====================================  ===  ==============================================
``epoch_i``                           in   Current epoch, from route
``stream_plane_i``                    in   Plane of each stream, for the counts
``cfg_timeout_i``                     in   SNP_TIMEOUT.CYCLES (20 bits)
``peer_lost_i``                       in   Pulse, start the walk
``reject_i``                          in   Answer new snoops with ERR
``cleanup_o``                         out  Walk in progress
``old_open_o``, ``old_count_o``       out  IDs open from an older epoch
``empty_o``                           out  No ID open
``snp_*``                             in   fab_port ``snp_retry_snp_``
``b2d_rsp_*``, ``b2d_dat_*``          out  fab_port ``snp_retry_b2d_rsp_``, ``_dat_``
``pack_snp_*``                        out  SNP_SHARED, SNP_INV
``pack_rsp_*``                        out  SNP_ACK
``unpack_rsp_*``                      in   SNP_RSP, lane 0 only
``unpack_rdat_*``                     in   SNP_DATA
``keep_*``                            --   Retained lines, from thc_in_trk
``retry_count_o``                     out  Retries per plane this cycle (0 to 2)
``stale_count_o``                     out  Stale answers per plane this cycle (0 to 2)
``err_stale_o``                       out  ERR_STALE_EPOCH, with ``err_stale_info_o``
``err_timeout_o``                     out  ERR_SNP_TIMEOUT, with ``err_timeout_info_o``
====================================  ===  ==============================================

The retained-line ports, driven by in_trk and served by snp_retry, are
listed below. Line indices are {row, bank}.

===========================  ==========  =========================================
Port (in_trk side)           Lanes       Meaning
===========================  ==========  =========================================
``keep_avail_i``             2           A free line in bank b
``keep_line_i``              2           That line
``keep_take_o``              2           Line taken for a new snoop entry
``keep_write_o``             1           SNP_DATA line written, with line and data
``keep_read_o``              1           Line read, data one cycle later
``keep_release_o``           1           Line freed by SNP_RSP or SNP_ACK
``keep_flush_o``             1           Free every line (peer lost)
===========================  ==========  =========================================

Error outputs carry ``err_info_t``, with the context of the error table of
the specification, section 6. The stream of a die answer is that of its line.
PLANE is left zero, and the transaction layer sets it for a link message. They
and the counts are registered, so they follow their event by one cycle. When
two errors of one kind fall in one cycle, one is reported.

5 Verification
==============

The unit testbench in dv/intrk joins thc_in_trk and thc_snp_retry through
their retained-line ports and runs under ``make test-intrk``, three seeds at
full size, two at the reduced size and one at full size from a random start
state. Its die model has homes that answer
requests after random delays with COMP_DATA, COMP, WB_GRANT followed by
COMP, a stale COMP or ERR, and caches that answer snoops with SNP_RSP or
SNP_DATA. Its peer model plays the peer's out_trk (sending each writeback
as one WB_DATA with its line) and snp_retry toward
in_trk, and the peer's in_trk toward snp_retry, answering snoops after random
delays, ignoring some so that the timer retries them, and sending late
answers with an old epoch. Ready is random on every output. The expected
values come from the testbench's own records of what each model sent.

The cases are listed below.

=====================  =============================================================
Case                   Checked
=====================  =============================================================
Random traffic         Every peer request reaches a home once and completes once
                       with the home's data, state and an ack entry that leads
                       to COMP_ACK for the right home tag. Every snoop reaches
                       the caches once and its answer carries the cache's data
                       and the latest epoch. Every home snoop gets the peer's
                       answer once. Retries leave exactly T+1 cycles after
                       the previous send, or between T+1 and T+SnpIds/2+4
                       cycles when another snoop of the stream left in the
                       same cycle, each with the epoch of the previous send
                       plus one, and at most 15 times.
                       Stale answers counted equal the answers taken minus
                       those accepted, SNP_ACK equals the accepted data
                       answers, retries counted equal retries seen.
Duplicate              A request with the ID of an open entry is dropped and
                       flagged with its ID.
Retained lines         Per round: a retry while the cache holds its answer is
                       suppressed and the answer carries the retry's epoch, a
                       stale-generation SNP_ACK is flagged and leaves the line,
                       a retry is answered again from the line, and the ID is
                       reused in its stream before its SNP_ACK, which keeps
                       the new snoop from the caches until the SNP_ACK.
Lines held             Every retained line is held by an unacknowledged data
                       answer. A new snoop does not reach the caches within
                       200 cycles, and reaches them within 100 cycles of one
                       SNP_ACK.
Retries behind a       Every retained line of stream 0 holds a data answer
waiting snoop          whose SNP_ACK waits for a retry. Two new snoops, then
                       the retries, the reuse of one held ID and a retry of
                       each waiting snoop arrive. Every retry is answered
                       from its line while the new snoops wait, no snoop
                       reaches the caches before a SNP_ACK, the SNP_ACKs free
                       the lines, and the waiting snoops reach the caches
                       once each, in arrival order, and are answered with
                       their latest epochs.
Expiry race            The peer's answer is checked in the expiry cycle of its
                       ID. It is delivered and no retry is sent.
Snoop rate             Home snoops of the two streams alternate on the die
                       lanes, half the IDs of each stream in all. Each stream
                       takes one ID a cycle. In every case the top ID bit of a
                       snoop names the stream it leaves on.
Retry loop             snp_retry's snoops, answers and SNP_ACK pass through
                       in_trk in an order set by the case. A clean first
                       answer held until the retry has left is dropped as
                       stale, in_trk takes the retry as a new snoop, and the
                       caches' dirty answer to it reaches the home and is
                       acknowledged. A first data answer held in the same
                       way is dropped, and the retry is answered from the
                       retained line with its own epoch and accepted. In both
                       cases no retained line is left, the next generation
                       of the ID reaches the caches at once, and late copies
                       of the old answers are dropped as stale. A snoop whose
                       answers are all held is retried exactly 15 times with
                       consecutive epochs, while route's epoch moves, and is
                       then closed by the answer to its last retry.
Table collisions       A cache answer and a retry of its snoop reach in_trk
                       from 8 cycles before to 10 cycles after each other,
                       with and without data, so that they meet in every
                       stage of the table pipeline. The retry is answered
                       with its own epoch and every answer carries the
                       cache's line.
Short time-out         SNP_TIMEOUT drops to SnpIds/8 in traffic and returns to
                       its value. Below the wheel's reach, and for snoops sent
                       before a change, retries leave between T+1 and
                       T+2*SnpIds+4 cycles after the previous send (T the
                       smaller and the larger time-out). At least one retry is
                       sent by the sweep later than T+1. The latest retry past
                       the time-out is printed for both kinds (seed1: 65
                       cycles with another retry of the stream, the end of
                       the window for a lost expiry cycle, and 96 below the
                       wheel's reach, a lost pass after a window of 64).
Backpressure           Random traffic with ready at 35% and the local snoop
                       queues taken at 5%. At least one retry must wait as
                       expired for a full snoop queue.
Full section           With the homes holding their answers, exactly
                       InReqEntries requests reach the homes, and no more
                       are taken than the input queues and the lookup
                       register hold.
Peer lost              Cleanup in traffic. No link message after the loss,
                       every owed COMP_ACK reaches its home, every open home
                       snoop ends with ERR, and new snoops get ERR while
                       rejected. Traffic then runs again.
Peer lost at an event  Twelve more rounds pulse the loss in the cycle of one
                       event: an answer or a snoop answer pushed toward the
                       link, a cache answer that reaches stage 3 in the flush
                       cycle through stage 2 or directly, a COMP_ACK for
                       acknowledgement row 0 taken from the link, a SNP_ACK
                       pushed or accepted for the flush cycle, a retry
                       pushed or fired for the flush cycle, a new home
                       snoop, and a peer answer checked in the pulse or the
                       flush cycle. The checks of the peer lost case
                       hold, no SNP_ACK leaves after the pulse cycle and the
                       next, and every entry, retained line and link queue is
                       free in the cycle ``cleanup_o`` falls. A round whose
                       event does not occur within 30,000 cycles fails.
Two answers to one     A home answers a writeback with WB_GRANT and COMP on
entry                  lanes 0 and 1 of one cycle, and with COMP followed by
                       WB_GRANT. The first pair sends the line to the home
                       and COMP to the peer once each. In the second, the
                       grant is flagged and no line is sent.
Both halves at full    Both streams' peers send four requests and two snoops
rate                   a cycle for 3,000 cycles with every ready high, and
                       the homes and caches answer within 6 and 4 cycles.
                       Each half must take two responses and a line in one
                       cycle, and in the full build both halves in the same
                       cycle. The answers per cycle of each half are
                       printed.
Answer order           Pack is ready in 15% of cycles on both paths while
                       both peers send two upgrades a cycle and a snoop every
                       four cycles, and then in 8% of cycles on one path at a
                       time while they send two snoops a cycle and an
                       upgrade every eight cycles. The first run lasts
                       6,000 cycles and the others 4,000 cycles. Every
                       answer meets the bound of section 2.5,
                       and on each loaded path the waiting class meets two
                       answers of the busy class at least 50 times with
                       pack ready. The peer sends each COMP_ACK at least 16
                       cycles after its completion here, because a
                       completion's record can wait in its own queue for up
                       to 8 cycles at this load.
Retry meeting a clean  Run within the table collision rounds below. At least
answer                 one clean round must end with two answers, the second
                       with the retry's epoch, and one snoop at the caches,
                       and the count is printed.
Reset in traffic       No ready and no valid in reset. Reads and writebacks of
                       both streams, peer snoops and home snoops are valid in
                       the first cycle out of reset, and no input port is
                       ready in that cycle. They are then completed and
                       checked like any other, and traffic runs again.
Random start           One run (random6) starts both units from random
                       two-state values before reset and runs every case.
=====================  =============================================================

6 Limits
========

The limits of this version are listed below.

* Each half takes up to two die responses and one die line a cycle, and
  allocates one writeback from the link a cycle.
* Each half's snoop table takes one operation a cycle, cache answers first,
  and has one snoop of each queue in the pipeline at a time, so a stream
  takes at most one snoop from the link every two cycles, and fewer while
  cache answers and SNP_ACK are handled. A snoop that waits takes the table
  twice.
* The halves share the retained-line ports (one write, read and release a
  cycle), so a half can stall for a cycle when both need one port.
* A request or WB_DATA whose requester ID is active in the other half is
  not flagged as a duplicate.
* A retry of a snoop whose clean answer was handled before the retry
  entered the bypass window of section 2.4 is taken as a new snoop, as the
  interface specification gives for an ID answered without data.
* Each stream has half of the request entries, write-data buffers,
  acknowledgement entries, snoop entries and retained lines, so traffic
  whose lines fall mostly in one stream finds half the resources.
* WB_DATA from the link waits for a request entry, a write-data buffer and
  room in the die request queue, so its writeback credit can wait for the
  home to take requests and to grant writebacks.
* A request loaded into the request register before a WB_DATA with the same
  requester ID is allocated is not checked against it, so that duplicate is
  not flagged.
* The stale count is charged to the plane that carries the stream when the
  answer is taken, because unpack does not give the plane of delivery.
* A snoop whose ID is active or waiting under the other generation waits at
  the head of the link snoop queue (section 2.4).
* The wait queue is served in arrival order, so a snoop at its head whose
  ID is still retained under the other generation holds the snoops behind
  it until that SNP_ACK arrives.
* A snoop in the wait queue holds no snoop entry, so it is not counted as
  an entry of an older epoch (section 2.7).
* A home snoop that has been retried 15 times waits for its answer without
  a bound. It is closed only by an answer or by the peer-lost cleanup.
* A retry that the wheel does not send (SNP_TIMEOUT below SnpIds/4 + 3 or
  written while the snoop is open, a full snoop queue, or a second retry of
  the stream in the same cycle) is sent by the sweep, which has no fixed
  bound. An ID that meets a retry of the other bank of its stream, or a
  wheel ID of its own bank, at its visit waits for a later visit.
* The testbench does not drive unknown die tags, link messages of a wrong
  type or IDs beyond the table sizes, so those error paths are not run.
* ``make test-intrk`` simulates in four states, every flop unknown until
  reset, except the random6 run, whose two units start from random
  two-state values. The simulator marks that start as a trial feature.
