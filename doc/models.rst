.. ============================================================================
.. models.rst : protocol models of the messages and the in_trk pipeline
.. ============================================================================

=============================
Thurso-CCB protocol models
=============================

1 Overview
==========

Six rumur models check the coherence and snoop retry protocol before the
tracker RTL is written. Five of them work at message level across both
sockets, each on a part of the protocol, and ``thc_intrk_pipe`` works cycle
by cycle on the in_trk snoop table pipeline. ``make model`` generates each
verifier, compiles it with ``-O2 -mcx16``, runs it for at most 300 s and
fails on any violated property, unreached cover, deadlock or time-out.

2 Message models
================

2.1 Scope
---------

Socket A holds the home of both lines and the snoop retry unit. Socket B holds
a MOESI cache for each line and the in_trk snoop table. Socket A also has a
local MOESI cache per line, which talks to the home without the link. Line l
travels in stream l, which normally rides plane l. Both lines share one snoop
ID with a generation bit, so a snoop can reuse the ID on one stream while the
acknowledgement of its last use is still on the other.

The link is modelled per direction, stream and class (request, snoop,
response, data) as an ordered queue. Because the receive queues of different
classes are independent, any order across classes is explored.

A single model of the whole protocol did not finish within 300 s (more than
21 million states), so it is split into the four models below. Each keeps
two sockets, two lines and one snoop ID with its generation bit, and each
checks every property of section 2.3, except that ``thc_msg_failover``
checks deadlock in place of liveness. ``thc_msg_failover`` joins plane loss
and snoop timeouts with the handoff as built at flit level (section 2.6).

====================  ================================  =================================
Model                 Exercises                         Leaves out
====================  ================================  =================================
``thc_msg_plane``     Plane loss, handoff and restore   Snoop timeouts, writebacks
``thc_msg_retry``     Snoop timeouts, retries and the   Plane loss, writebacks
                      retained buffer
``thc_msg_wb``        Writebacks carrying their line,   Plane loss, snoop timeouts
                      crossing snoops and reads
``thc_msg_failover``  Plane loss, reports, tunnels,     Writebacks, RD_SHARED, UPGRADE,
                      restore and snoop timeouts with   credits, loss of plane 1, a second
                      the handoff as built              failure, a second snoop, requests
                                                        on line 1
====================  ================================  =================================

In ``thc_msg_plane`` either plane can fail and retrain at any time, also both
at once, and a stream whose plane is down delivers nothing. Handoff moves the
stream to the surviving plane with its queues intact, which gives the order
of the cross-plane replay (undelivered flits behind delivered ones), and
restore moves it back. Both are taken in the step of the plane event. A
later handoff only holds the stream longer, and that hold is already one of
the explored interleavings. For the same reason plane loss adds no message
order to the other two models, and they leave the planes out. ``thc_msg_failover``
checks this abstraction at flit level against the handoff as built
(section 2.6).

The table below gives the sizes of the first three models. Section 2.6
gives those of ``thc_msg_failover``.

=============================  ==================================================
Item                           Size
=============================  ==================================================
Lines, streams                 2, 2, except 2 lines in one stream in ``thc_msg_wb``
Planes                         2 in ``thc_msg_plane``, none in ``thc_msg_retry``
                               and ``thc_msg_wb``
Snoop IDs                      1, with a generation bit
in_trk request entries         1, with one write-data buffer
Writeback places, pool         1 place at bridge B and 1 writeback-pool credit
                               per stream in ``thc_msg_wb``
Acknowledgement table          1 slot per line
Line values                    0 and 1, so each line is written once
Epochs                         0 and 1 in ``thc_msg_retry`` (EpochW = 1, one
                               retry per snoop), 0 in the other models
Queue depth                    3 per direction, stream and class
Snoops and answers per stream  at most 2 in flight before a retry
=============================  ==================================================

2.2 Flows
---------

Reads (RD_SHARED, RD_UNIQUE, UPGRADE), writebacks (WB_DATA, COMP) and
snoops (SNP_SHARED, SNP_INV, SNP_RSP, SNP_DATA, SNP_ACK) follow the message
flows of the interface specification. A message that the receiving state
does not expect stops the run with an error. Writebacks occur only in
``thc_msg_wb``, where bridge B grants a writeback once it holds a place for
the line and sends the line in WB_DATA when it holds a writeback-pool
credit. WB_DATA arrives in the writeback queue of the stream, which is
separate from the response-data queue, and in_trk takes it when its request
entry and write-data buffer are free, which returns the credit. Each class
of the stream is one queue taken in order, so a message at the head of a
queue holds up the other line's messages behind it. In ``thc_msg_retry`` the
snoop timer may expire at any time while a snoop is open. A response and an
expiry in one cycle is the interleaving in which the response is taken first,
so the model covers it without a separate rule. After its last retry a snoop
sends no further retry and its entry waits for an answer.

Fields that carry nothing in the current state are undefined, so that states
differing only in them are one state. This includes the kind and epoch of a
retained snoop table entry.

2.3 Properties
--------------

The following properties are checked in each message model.

==========================================  ==========================================
Property                                    Check
==========================================  ==========================================
Single writer                               At most one E or M copy, no other valid copy beside it, at most one O or M owner
Readers see the latest value                Every S, E, O or M copy holds the last written value
No lost dirty data                          The last value is in memory, an owner, a writeback-pending cache, a data message, the retained buffer or the write-data buffer
Latest value at rest                        With nothing open, the last value is in memory or an O or M owner
No duplicate completion                     A completion that finds no open request, or a second one, is an error
Stream order (``thc_msg_failover`` only)    Every stream message is delivered once and in order per direction and stream
Open work can always drain                  Liveness: from every state a state with nothing open is reachable. In ``thc_msg_failover`` a deadlock check: every state with open work has an enabled rule
==========================================  ==========================================

The covers below must be reached, or the run fails.

=====================================================  ============================
Cover                                                  Model
=====================================================  ============================
Snoop answered from the retained buffer                ``thc_msg_retry``
Snoop waits on a retained answer of the other          all but ``thc_msg_failover``
generation
Snoop ack and reused snoop on different streams        all but ``thc_msg_failover``
                                                       (lines in ``thc_msg_wb``)
Writeback overtaken by a snoop                         ``thc_msg_wb``
Writeback waits for the entry of a read whose home     ``thc_msg_wb``
waits for snoop data
Writeback line waits for a pool credit                 ``thc_msg_wb``
Both planes out with work in flight                    ``thc_msg_plane``
Both streams on one plane                              ``thc_msg_plane``
Tunneled flit in a replay buffer                       ``thc_msg_failover``
Snoop retried while its stream is held                 ``thc_msg_failover``
=====================================================  ============================

2.4 Results
-----------

The table below gives the result of ``make model`` for the message models.

====================  ==========  ===========  ======  =============================================
Model                 States      Rules fired  Time    Outcome
====================  ==========  ===========  ======  =============================================
``thc_msg_plane``     4,789,190   26,925,204   136 s   No error, liveness proved, all covers reached
``thc_msg_retry``     2,050,706   8,776,356    68 s    No error, liveness proved, all covers reached
``thc_msg_wb``        2,526,824   10,692,952   71 s    No error, liveness proved, all covers reached
``thc_msg_failover``  312,356     1,090,194    56 s    No error, no deadlock, all covers reached
``thc_msg_carrier``   1,023,447   3,067,345    161 s   No error, no deadlock, all covers reached
====================  ==========  ===========  ======  =============================================

The times of the three message models were taken with 8 threads on a
machine shared with other work, in one ``make model`` run at a load average
of about 6 to 15. ``thc_msg_wb`` took 232 s in an earlier run at a load
average above 40, so it and ``thc_msg_plane`` must be cut further if a run
exceeds 300 s. A later ``make model`` run on 8 threads, at a load average
of about 20, stopped ``thc_msg_plane`` at that limit in its liveness
check after about 4,780,000 states, and the other message models were not
rerun after it. Every verifier now runs on ``MODEL_THREADS`` threads, 2 by
default.

The ``thc_msg_failover`` and ``thc_msg_carrier`` figures are from one
``make model-thc_msg_failover model-thc_msg_carrier`` run on two threads
each, at a load average of about 20 to 40, on the design with the void
items of rule R9. Earlier runs on lighter load gave the same state counts
in 21 s and 44 s. Before the copy wait of rule R9 was added, with rules R8
and R10 and the read of line 1 cut (section 2.6), ``thc_msg_failover``
explored 323,874 states in 14 s.

The latest-value-at-rest property cannot fail before the no-lost-dirty-data
property does, because a state with nothing open holds no message, retained
line or write-data buffer. It states the rest condition, and no test bug can
make it the first to fail.

2.5 Deliberate test bugs
------------------------

Each property must be able to fail. The deliberate test bugs below were each
applied to a copy of one model, never to the model itself. The table gives
the error that stopped the run of each copy, with the states explored up to
it.

======================  ==============================================  ==============================  =================
Copy of                 Deliberate test bug                             Result                          States
======================  ==============================================  ==============================  =================
``thc_msg_plane``       An owned local copy is dropped, not written to  No lost dirty data              15,346
                        memory, before a data-less upgrade (no R1)
``thc_msg_plane``       RD_UNIQUE leaves the home-socket copy valid     Single writer                   412
``thc_msg_plane``       RD_SHARED of a dirty local line is served from  Readers see the latest value    466
                        memory
``thc_msg_plane``       The request entry is not freed after the        Duplicate completion            594
                        completion
``thc_msg_plane``       The home never sends SNP_ACK                    Not shown, run cut at 280 s in  about 3,490,000
                                                                        the liveness check
``thc_msg_retry``       A suppressed retry leaves the old epoch in the  Deadlock                        35,386
                        snoop table
``thc_msg_retry``       The home drops the line of a SNP_DATA with      Readers see the latest value    4,980
                        final state I
``thc_msg_retry``       The home never sends SNP_ACK                    Deadlock                        358,085
``thc_msg_retry``       A snoop retries until its epoch repeats (no     Not caught                      2,964,930
                        R2)
``thc_msg_retry``       An SNP_ACK of either generation frees the       Not caught                      2,050,706
                        retained line
``thc_msg_wb``          The home writes every writeback to memory (no   No lost dirty data              249,249
                        R3)
``thc_msg_wb``          A cache with an open writeback answers a snoop  No lost dirty data              3,006
                        without data
``thc_msg_wb``          The home never sends SNP_ACK                    Deadlock                        254,354
``thc_msg_wb``          WB_DATA shares the response-data queue, and     Deadlock (the case of DR-1)     44,982
                        in_trk takes it only from the queue head
``thc_msg_failover``    A stream is released when the report arrives    Stream order                    281,446
                        and sends while its tunnel is open
``thc_msg_failover``    A report is acted on whatever its outage count  Tunnel starts at a flit the     352
                        (no R8)                                         replay buffer no longer holds
                                                                        (FT-1)
``thc_msg_failover``    A handoff does not end when its plane trains,   Deadlock (FT-6)                 86
                        and the tunnel waits for the plane's link to
                        stop (no R10)
======================  ==============================================  ==============================  =================

The first ``thc_msg_failover`` row was taken on a copy of an earlier
version of the model, which had a budget of two failures with one plane
down at a time. It has not been run again on the current model. The other
two were run on copies of the current model. Their state counts change
from run to run, because the threads reach the error along different
traces.

The first three ``thc_msg_wb`` rows were taken on the earlier writeback
flow, in which the link carried a request and a grant before the data.
They have not been run again on the current model. The last row was run on
the current model, and its trace is the deadlock of DR-1: a WB_DATA at the
head of the shared queue waits for the request entry, which holds a read
whose home waits for the SNP_DATA behind that WB_DATA.

The ack of either generation is not caught because that case cannot occur
in these models. With one snoop ID, a retained line is freed only by the
acknowledgement of its own generation, so a stale acknowledgement never
meets a retained line. In ``thc_msg_retry`` and ``thc_msg_wb`` the missing
acknowledgement stops the next snoop for good, which deadlock detection
reports before the liveness property is evaluated. In ``thc_msg_plane``
the plane events keep a rule enabled, so only the liveness check can find
it, and that check did not finish within the run. The liveness property has
therefore not yet been shown to fail on its own.

The copy without R2 is not caught either. With EpochW = 1 the wrap gives
the epochs 0, 1 and 0, and no interleaving at this size repeats the
counterexample of R2, which the earlier single model found with three
epochs. These models therefore do not show that R2 is needed, and the
directed test of R2 stays the only check of it.

2.6 Failover model
------------------

``thc_msg_failover`` puts plane loss and snoop timeouts in one run and
models the handoff as built, as Route: stream map, failover, restore
(sections 4 to 7) and Link-level retry (section 10) describe it. Each
direction of each plane has a replay buffer and the receiver's next expected sequence
number. A flit holds one stream message, a plane-down report, or a copy of
a flit of the other plane with that flit's own sequence number. Link retry
is reduced to the delivery of the buffered flit whose number is next
expected, while the receiving side's link runs and its route holds the plane
in PL_UP, and to the acknowledgement of delivered flits while both links
run. Sequence numbers run modulo 2 over one buffered flit, the ratio of 256
numbers to 255 unacknowledged flits in the design.

Each side keeps the state of each plane's link, route's state of the plane
(PL_UP, a handoff, or PL_DOWN), its stream map, its stream holds, its
pending reports and its tunnels. The handoff runs as follows:

* When a link goes down, or a current report arrives for a plane in PL_UP,
  route freezes the plane's receiver at g and queues a report with g for
  the other plane. Every stream that the plane carried moves to the other
  plane and is held (rule R11). A report for a plane in PL_UP also takes
  its link down. With the other plane not in PL_UP the plane goes to
  PL_DOWN and both streams are held.
* The report is sent ahead of all other flits and carries the plane's
  outage count (rule R8). Once its own report is sent and the peer's has
  arrived, the side tunnels its plane-p flits g+1 to its last number ahead
  of all new traffic, and releases the held streams after the last one. A
  tunnel of no flits is the header alone. A report for a plane whose tunnel
  is open is ignored.
* The receiver delivers a tunneled flit only if its plane-p number is next
  expected, and advances its plane-p count. A copy that is itself a
  tunneled flit is counted and not delivered, which the model reduces to
  not tunneling it again.
* Training brings a link up on both sides at once, advances the plane's
  outage count and acknowledges every flit the receiver holds. A handoff
  of the plane whose report is not yet sent or whose tunnel is not yet
  requested ends there (rule R10). Its report and tunnel are dropped, route
  takes the plane to PL_UP, and the held streams move to the plane and are
  released. A requested tunnel goes on while the plane runs, with the
  plane's receiver open. Its transmitter sends nothing of its own until the
  carrier has no unacknowledged flit, and the handoff ends then.
* A plane whose copies the other plane took on its current link sends
  nothing of its own, its tunnel carriage and reports included, while one
  of those copies is in the other plane's replay buffer (the copy wait of
  rule R9). The wait ends when the other plane's link goes down.
* A stream moves back to its own plane when both planes are in PL_UP, the
  stream is not held and the plane carrying it has no unacknowledged flit.
  The drain hold of route only waits for that idle, so the move is one step.

A received report whose outage count is not the current one is dropped.
The model keeps the count as a stale mark, set on every report of a plane
that is in a replay buffer when the plane trains, which stands for a count
that never wraps. A report not yet sent is dropped at the training. The 8-bit wrap of the design is not modeled.

A link whose peer receiver is frozen by a handoff gets no ack for its
undelivered flits, so its replay limit takes it down. This link-down is
free. Apart from it and the other side following, only the first link-down
of plane 0 is taken, once per run.

Above the link the model runs the coherence and snoop retry flows of
``thc_msg_retry`` with RD_UNIQUE, SNP_INV and local reads. Line 0 carries
the dirty data and one snoop with its retry. Line 1 carries no request
(see the cuts below), so stream 1 is idle. A parity bit per direction and
stream, carried by every stream message, detects a message that is lost,
repeated or taken out of order when it is delivered.

Because the budgets of snoops and failures end every run at rest, the
liveness property is replaced by deadlock detection in its stuck mode
(``--deadlock-detection stuck``), with a rule that is enabled only at rest,
with nothing open and no stream held.
Every state with open work and no enabled rule is reported. A cycle that
never reaches rest is not. With liveness, a run of the copy described below,
before the loss of plane 1 was cut, explored 4.7 million states and did not
finish the liveness proof within 300 s.

The sizes are listed below.

=============================  ==================================================
Item                           Size
=============================  ==================================================
Lines, streams, planes         2, 2, 2
Replay buffer                  1 flit per direction and plane
Sequence numbers               0 and 1
Plane failures                 1 link-down of plane 0, then the free ones above
Stream transmit queue          3 messages per direction and stream. A remote
                               read waits until its stream's queue is empty
Receive queue                  2 messages per direction, stream and class
Epochs                         0 and 1, one retry per snoop
Snoops                         1 per run, from the local read unique of line 0
Requests                       RD_UNIQUE, write at the remote cache and read
                               unique at the local cache, all of line 0 only
=============================  ==================================================

The cuts and what each leaves out are listed below.

==========================================  ==========================================================
Cut                                         Leaves out
==========================================  ==========================================================
One snoop per run                           A second snoop and with it the generation bit of a reused
                                            snoop ID, which the other message models cover
Only plane 0 fails                          The loss of plane 1, so stream 1 moves only by rule R11
                                            while both streams ride plane 0 after a restore race
No request on line 1                        Stream 1 traffic beside the tunnel on plane 1, so the
                                            order of new traffic behind tunneled flits is checked for
                                            stream 0 only
One failure per run                         An outage of both planes and a second outage
Stuck-state deadlock check for liveness     Cycles that never reach rest, such as a link that keeps
                                            retraining
==========================================  ==========================================================

The read of line 1 was cut to keep the run within 300 s. With it, and
with the stream transmit queue cut to two messages instead, a copy of the
model found no error and reached both covers in 5,228,031 states
(22,183,956 rules fired, 337 s at a load average of about 40). The copy is
not kept, because it differs from the model in those two lines.

``thc_msg_carrier`` is this model with one more failure: plane 1 can go
down once while copies of plane 0 are open on it, so that it resumes with
copies that plane 0 has since numbered past (rule R9). With the coherence
flows of ``thc_msg_failover`` it explored 9.5 million states without an
error and had not ended when it was stopped at 900 s, at a load average of
about 40. It is therefore cut further: line 0 starts in M at the remote
cache, with the written value, and the remote cache neither sends a request
nor writes. The only traffic is then the snoop of the local read unique,
its retry and their answers (SNP_INV, SNP_DATA and SNP_ACK), and each of
them can be tunneled, voided or replayed as before. The cut model reaches
every cover and is part of ``make model``. A copy of it without the void
items, a deliberate test bug, fails in 12,724 states with a stream message
lost, repeated or out of order, so the cut keeps the case that R9 needs.

Before rules R8 and R10 were built the model failed with a deadlock (test
FT-6, section 4.1). The training of a plane before its tunnel header was
sent stalled the tunnel for good, because route left a handoff only on
``tunnel_done_i`` or the loss of the carrier, and the tunnel source waited
for the plane's link to stop, so both streams stayed held.

3 Pipeline model
================

3.1 Pipeline
------------

The snoop table holds one word per snoop ID (state free, active or retained,
generation, snoop entry, retained line) in a 1R1W RAM whose read data comes
one cycle after the address, and a read of the word written in the same cycle
returns the old word. Snoop entries (ID, generation, epoch, retained line,
cache answer pending) and both free lists are flops. One operation enters the
pipeline per cycle. The stages are listed in the table below.

=======  ===============================================================================
Stage    Work
=======  ===============================================================================
1        Pick one operation: a cache answer first, then a snoop acknowledgement, then the snoop at the head of a stream queue. A stream may have only one snoop in stages 1 to 3. A cache answer reads its snoop ID and generation from the snoop entry, and goes to stage 3 in the next cycle when stages 1 and 2 are empty. Drive the RAM read address.
2        Take the RAM word and replace it with the newest of the writes of the last three cycles to the same ID. The clean mark of the two older writes counts only when a cache answer that skipped stages 1 and 2 made them. Stall (stage 3 gets a bubble, stage 1 holds, the RAM is read again) when stage 3 holds the same ID.
3        Decide, write the RAM, update the snoop entry and the free lists, send the die snoop or the answer, and record the write in the last-write registers.
=======  ===============================================================================

Stage 3 takes these decisions:

* Snoop on a free word: take a snoop entry and a retained line, or leave the snoop at its queue head when either list is empty.
* Snoop on an active word of the same generation: write its epoch into the snoop entry and answer nothing.
* Snoop on a retained word of the same generation: answer from the retained line with the snoop's epoch.
* Snoop on a retained word of the other generation: leave the snoop at its queue head and pick it again later.
* Acknowledgement of a retained word of the same generation: free the word and its line. Any other acknowledgement is dropped.
* Cache answer: clean frees the word, the entry and the line. Data keeps the line as retained and frees the entry. The answer carries the epoch read from the snoop entry in stage 3.

A snoop leaves its queue only in stage 3, and the queue head is not picked
again while it is in the pipeline.

The peer-lost cleanup is modelled from its flush cycle, which the clock
takes as a choice of its own at most twice per run. In that cycle and
during the cleanup, stage 3 decides only cache answers, each of which frees
its snoop entry and nothing else, and stage 1 picks only cache answers. At
the end of the flush cycle the table, the last-write registers, the snoop and
acknowledgement queues and the snoops and acknowledgements in the stages are
cleared, open snoop entries become orphans, every retained line is free and
the peer's snoop retry unit forgets its snoops. The cleanup ends when the
stages, the cache answer queue and the snoop entries are empty, and a new
session starts.

3.2 Sizes and checks
--------------------

The model has 2 snoop IDs, 2 snoop entries, 2 retained lines, 2 snoop streams
and input queues 2 deep. The peer's snoop retry unit sends a snoop and at most
one retry with a new epoch, takes answers by generation and epoch, and sends
the acknowledgement of a data answer after any delay. A reference table
applies each operation on its own in the order the operations reach stage 3.

The following properties are checked.

================================  =======================================================
Property                          Check
================================  =======================================================
Same decision                     Stage 3 takes the decision of the reference for every operation
Same epoch                        Every answer carries the epoch the reference gives
Table equals the reference        State and generation of every word after every cycle
No leak, no double allocation     Every snoop entry and retained line is free or held by exactly one word, and an orphan entry only in the cleanup
No double release                 No retained line is released while free
Empty cleanup                     During the cleanup every word is free and every retained line is free
Free lists                        Free counts equal the reference's
Pipeline drains                   Liveness: every state can reach an empty pipeline and an empty table
================================  =======================================================

3.3 Results
-----------

The table below gives the result of ``make model`` for this model.

==============  ======================================================
Item            Result
==============  ======================================================
States          2,240,280
Rules fired     6,889,096
Time            75 s
Outcome         No error, liveness proved, all covers reached, among
                them a cache answer that skips stages 1 and 2, a retry
                that takes the clean mark of such an answer from two or
                three cycles back, a cache answer of an open entry
                decided in the flush cycle, an orphan answered in the
                cleanup and a second session lost
==============  ======================================================

Two deliberate test bugs, each applied to a copy of the model and never to
the model itself, show that both hazard paths are needed. Without the stall,
and without the last-write merge, stage 3 takes a decision that differs from
the reference (6,034 and 15,315 states).

4 Rules and directed tests
==========================

Each rule below is needed by the models and belongs in the interface
specification. Each counterexample becomes a directed test.

=====  ==============================================================================  ===========================================================================
No.    Rule                                                                            Origin and test
=====  ==============================================================================  ===========================================================================
R1     Before granting a data-less UPGRADE, the home writes an O copy held by another  Counterexample: local O copy dropped while COMP was in flight. Test: remote
       cache to memory.                                                                S upgrade while the home-socket cache holds the line in O.
R2     The epoch of a snoop never repeats while the snoop is open. A retry takes the   Counterexample: after the epoch wrapped, an early clean answer freed the ID
       entry's epoch plus one, and a snoop stops retrying after 2^EpochW - 1 retries.  while in_trk re-snooped for a retry, and the next use of the ID met an active
       After the last retry the entry waits for its answer without further retries.    entry of the other generation. Test: one snoop times out 16 times while its
                                                                                       first clean answer is held on a dead plane.
R3     A cache with an open writeback keeps its data until COMP and answers every      Model decision. Test: writeback crossing a snoop during failover.
       snoop with SNP_DATA and final state I. The home completes a writeback without
       a write when its directory no longer shows the writer as O or M owner.
R4     An UPGRADE from a cache that lost its copy is answered with COMP_DATA.          Model decision. Test: SNP_INV overtakes a remote UPGRADE.
R5     in_trk reserves a retained line with each snoop entry, so a data answer never   Pipeline model decision. Test: all retained lines held while snoops arrive.
       waits for one.
R6     A snoop that meets an active entry of the other generation, or an ack with the  Not reached in any model, also not in a copy of the message model without
       right generation and no retained word, is a protocol error.                     R2 (section 2.5). The RTL reports both.
R7     The in_trk pipeline of section 3.1, with the stall and the last-write merge.    Pipeline model. Test: cache answer and snoop retry for one ID on consecutive
                                                                                       cycles, and a data answer followed at once by its acknowledgement.
R8     Each plane has an 8-bit outage count, advanced on both sides when the plane     Counterexample in ``thc_msg_failover``: a report delayed on the survivor
       links and cleared with the peer. A plane-down report carries the count of its   took the retrained plane down again and started a tunnel at a flit already
       plane, and a side drops a report whose count is not its current one.            freed from the replay buffer. Test FT-1. The model keeps the count as a
                                                                                       stale mark that never wraps.
R9     A tunneled flit is never tunneled again. While a tunneled copy of a flit of     Counterexamples in ``thc_msg_failover``: a copy tunneled back onto its own
       plane p, or p's tunnel header, is open on the other plane q, p's running link   plane met that plane's count (FT-2), and a copy left on the survivor after
       sends no sequenced flit of its own, new or replayed, and its ack time-out       its plane trained matched a later use of its number (FT-3). Dropping a copy
       stands still, during the tunnel and after its end. The wait ends when q's ack   whose plane had trained since it was made fixed FT-3 and broke order
       covers the last tunneled item or when q's link goes down, and a replay of q     (FT-5), so copies stay matched by number and p waits instead. Tests FT-2,
       that holds copies opens it again. A copy that q replays after p's own link has  FT-3 and FT-5. Link bench phases late_copy, carrier_lost, carrier_lost_run
       had it acknowledged goes as a void item, and q takes a new tunnel of p only     and carrier_back. With a loss of the carrier during the wait
       with no copy of the last one held.                                              (``thc_msg_carrier`` without the void items), a copy replayed by the
                                                                                       carrier after p had numbered a report met p's count again (17 rules, 21,539
                                                                                       states). Link bench phases carrier_wrap, carrier_part, carrier_both and
                                                                                       carrier_again.
R10    When plane p trains before its side has requested p's tunnel, the handoff       Counterexample FT-6 in ``thc_msg_failover`` with the handoff as built: a
       ends. An unsent report is dropped, no tunnel follows, and the streams held for  tunnel that waited for p's link to stop stalled once p trained, and both
       the handoff move to p and are released at once. A tunnel already requested is   streams stayed held. Model decisions for the rest. Stopping a requested
       sent in full while p runs, p's transmitter sends no flit of its own until the   tunnel would leave the receiver counting tunneled flits that never come, so
       other plane has acknowledged it, and restore moves stream p home later. A       it runs to its end. p then waits for the other plane to acknowledge every
       report for a plane whose tunnel is being sent is ignored.                       copy, because the link bench with errors on the survivor showed a late copy
                                                                                       matching a new flit of p after 256 numbers, the case of FT-3. Moving a
                                                                                       stream with flits on the other plane back without the drain reordered a
                                                                                       snoop and its retry in an earlier model, so only held streams move at once.
                                                                                       Tests FT-6 and FT-1.
R11    Every stream that plane p carries when it goes down is held until p's tunnel    Counterexample in ``thc_msg_failover``: stream 0 rode plane 1 before its
       has been sent, not only stream p. When a handoff ends, a held stream goes to    restore when plane 1 failed, so the snoop retry went on plane 0 ahead of
       the plane that holds its unacknowledged flits, or else to its own plane.        the original still on plane 1. Test FT-4.
=====  ==============================================================================  ===========================================================================

One more counterexample (a response queue overflow) came from the message
model's own bound on retries and was fixed in the model.

The handoff as built (Route: stream map, failover, restore, sections 4 to
7, and Link-level retry, section 10) follows R8 to R11, and
``thc_msg_failover`` models it so (section 2.6).

4.1 Directed tests from the failover model
------------------------------------------

The counterexamples of ``thc_msg_failover`` with the handoff as the
interface specification states it (sections 5.6 and 5.8) are written as
directed tests for the top-level testbench below. Each gives the result
expected with rules R8 to R11 and the result the specification's text
leads to. The specification states R8 to R10 (section 5.6), so for FT-1,
FT-3, FT-5 and FT-6 the last column gives what the benches show and what
was seen before these rules.

=====  ==========================================================  ===========================================  ===========================================
Test   Stimulus                                                    Expected                                     Seen under the specification's text
=====  ==========================================================  ===========================================  ===========================================
FT-1   Kill plane 0 so that side A detects it first, and hold      Plane 0 stays up after its training, no      With R8 the report is dropped by its outage
       side A's plane-down report on plane 1 by corrupting the     second ERR_LINK_DOWN, every transaction      count. The route unit bench drops it after
       A-to-B flits of plane 1 until plane 0 has retrained and     completes once and stream 0 resumes on       the training and keeps plane 0 up (``make
       side B's pending plane-0 flits are delivered and            plane 0.                                     test-route``). Without R8: side B took the
       acknowledged on plane 0. Then let plane 1 recover.                                                       retrained plane down again and started a
                                                                                                                tunnel at g+1, a flit already freed from
                                                                                                                its replay buffer.
FT-2   Kill plane 0 so that side B tunnels its undelivered         Each plane-0 flit is delivered once.         The nested copy of a plane-0 flit is
       plane-0 flits on plane 1, then kill plane 1 before it                                                    compared with plane 0's own count, which
       acknowledges them, and retrain plane 0 first, so that the                                                the flits carrying it have advanced by 256,
       plane-0 flit that carries a nested copy (section 5.8) is                                                 so it is delivered a second time.
       numbered 255 after the original.
FT-3   During a handoff of plane 1 onto plane 0, keep plane 0 in   Each plane-1 flit is delivered once.         With the copy wait of R9, plane 1 sends
       go-back-N replays so that a tunneled copy stays             Plane 1 sends no sequenced flit after its    nothing sequenced until the copies are
       undelivered, retrain plane 1 so the original is delivered   training until plane 0 has acknowledged      acknowledged, and every flit is delivered
       directly, then run 256 plane-1 flits (credit returns        every tunneled copy.                         once (link bench phase late_copy, with the
       count) before plane 0 recovers.                                                                          planes swapped). Without it: the stale copy
                                                                                                                matches plane 1's count after 256 more
                                                                                                                plane-1 flits and is delivered as the
                                                                                                                current flit of that number, and the real
                                                                                                                flit is then dropped as a repeat.
FT-4   Kill plane 0 and let stream 0 move to plane 1. Retrain      The retry reaches side B after the           Plane 1's handoff holds only stream 1.
       plane 0, and hold plane 1's acknowledgement with replays    original snoop, and the snoop completes      Stream 0 moves to plane 0 at once, and its
       so that stream 0 is not yet restored. Send a snoop on       once.                                        retry is delivered before the original,
       stream 0, which goes on plane 1, kill plane 1 before it                                                  which still waits on plane 1.
       is delivered, and let the snoop time out.
FT-5   Kill plane 1, let its handoff finish, then send a snoop     The original snoop reaches side B before     With the copy wait of R9, plane 0 sends
       on stream 0 and kill plane 0 before it is delivered.        its retry.                                   nothing sequenced until plane 1 has the
       Retrain plane 1 first so that side A tunnels the snoop                                                   copy acknowledged, so the copy is delivered
       onto it and releases stream 0 there, retrain plane 0                                                     ahead of the retry behind it on plane 1.
       before the copy is delivered, and let the snoop time out.                                                The top-level run passes. With a drop of the copy
                                                                                                                by outage count instead, the retry on plane
                                                                                                                1 overtook the original, which plane 0's
                                                                                                                link retry sent later.
FT-6   With no flit outstanding on plane 0, kill plane 0 so that   Plane 0 returns to PL_UP on each side and    No deadlock in ``thc_msg_failover`` with
       one side detects it and the other follows on its report.    both streams are released. A side that had   R10 (section 2.4). Unit benches: route
       Retrain plane 0 before either side's tunnel header is       requested its tunnel sends it in full,       moves stream 0 back at the training (``make
       sent, by holding plane 1 in replays while the reports are   header first, with no plane-0 flit of its    test-route``), and a requested tunnel is
       crossing. Then send a remote RD_UNIQUE on each line.        own before its end. A side that had not      sent while plane 0 runs (``make test-llr``,
                                                                   ends its handoff at the training. The        phase train_in_tunnel). Without R10: route
                                                                   RD_UNIQUE of each line completes once.       stayed in PL_TUNNEL, the tunnel source
                                                                                                                waited for plane 0's link to stop, and both
                                                                                                                streams stayed held.
=====  ==========================================================  ===========================================  ===========================================

FT-1, FT-2, FT-4 and FT-6 run in the top-level testbench (``make
test-top-failover``, runs ft1_held_report, ft2_nested_copy, ft4_snoop_retry
and ft6_early_retrain) and end with the expected results above. FT-3 runs
there as well (run ft3_stale_copy) and passes. Because the copy wait of R9
keeps plane 1 from numbering 256 flits while the copies are open, the run
checks the wait instead: side A sends idle flits only on plane 1 until plane
0's ack covers the copies, and side B then delivers every plane-1 flit once.
Run ft3b_carrier_down kills plane 0 during that wait and passes. The wait
ends, the copies go as nested copies in plane 0's tunnel, and the plane-0
flit that pack built with the replay buffer nearly full is parked and
travels in that tunnel. Before the window of new flits was cut to 254, that
flit was sent only after plane 0 retrained, behind later messages of its
stream. FT-5 also runs
there (run ft5_retry_order) and passes: side B takes the original and then
the retries, and answers with the epoch of the last retry. It first failed,
because the receiver delivered the copy one cycle late, into the cycle of
the next flit of the carrying plane, and unpack dropped that flit's part as
a clash.

FT-6 was found by ``thc_msg_failover`` with the handoff as built before
R10, and its expected result is the one that rule R10 gives. The other
counterexamples were found with numbers modulo 3 over two buffered flits,
so FT-2 and FT-3 appeared after three flits. The tests scale them to the
design's 256 numbers and 255 unacknowledged flits.

The copy wait of R9 (interface specification, section 5.6) closes FT-3, and
keeps the order of FT-5, which ft5_retry_order shows. A plane that links while copies of its flits are unacknowledged on
the other plane sends nothing sequenced until they are, so its numbers
cannot wrap onto them, and the other plane keeps carrying new traffic. Of
the two directions that were open, the other one (dropping copies by outage
count and holding every stream behind them until the originals are
delivered) was not taken. The link bench runs FT-3 at the link level
(``make test-llr``, tb_handoff phase late_copy), which fails on a copy of
the design without the wait. Its phases carrier_lost, carrier_lost_run and
carrier_back take the other plane down during the wait, twice tunneled over
the waiting plane and once resuming on its own link, and every flit is
delivered once. The specification leaves one case open. When the other
plane goes down during the wait and later resumes on its own link, its
copies are matched by number again, which is safe only while the waiting
plane numbers fewer than 256 - k new flits in between (k copies left open).

5 What the models leave out
===========================

The message models leave out the following:

* Flits, sequence numbers, link retry and credits, except the flits and sequence numbers of ``thc_msg_failover`` and the writeback places and pool credit of ``thc_msg_wb``. The link proofs cover the rest, and the models only rely on ordered, exactly-once delivery per stream and class.
* Writebacks together with snoop timeouts or plane loss. A writeback crossing a retried snoop, or a WB_DATA in a tunnel, is in no model.
* More than one cache per line on a socket. Finding W-1 of the design review (a read from a second cache behind an open writeback) needs two, so no model reaches it.
* A second write to a line. A stale value that is older than the last write but not the first is therefore not told apart, as in a stale writeback landing over newer data.
* More than one retry per snoop (EpochW = 1), which puts the counterexample of R2 out of reach.
* Route's running epoch. Every snoop starts at epoch 0, so old answers meet new snoops of the same epoch more often than in the design.
* out_trk re-issue, ERR_RSP, peer lost and reset.
* The die handshakes on each socket, which are single steps. The home-socket cache acts on the home atomically, and the home waits for COMP_ACK before it snoops the line again.
* Acknowledgement table sizing. R5 has no counterpart for it yet, and in_trk must not accept a read without a free acknowledgement slot.
* More than one request entry or snoop ID, and more than one line per stream outside ``thc_msg_wb``.

``thc_msg_failover`` also leaves out the following:

* Credit returns and other link messages, which can use any plane and advance its sequence numbers without a stream message. FT-3 depends on them in the design.
* A case of FT-3. The model has the copy wait of rule R9, but without credit returns and with one buffered flit per plane it does not reach a copy that would meet a later use of its number, so it checks only that the wait adds no deadlock and breaks no stream order.
* NAK, ack time-out and replay timing. Delivery is reduced to the next expected flit of the sender's buffer.
* The tunnel header as a flit of its own. Each tunneled flit carries its plane and number.
* The map epoch.
* Writebacks, RD_SHARED, UPGRADE, the remote cache dropping a clean line, the local shared read, write and evict, every request, write and snoop on line 1 (so stream 1 carries no message), and a second buffered flit per plane, cut to finish within 300 s. Snoop ID reuse across streams and a second snoop are left to the other message models.
* The 8-bit wrap of the outage count (rule R8), which the model keeps as a stale mark that never wraps, and the skew between the two sides' link-up, since training brings a plane up on both sides in one step.
* The loss of plane 1 and more than one plane failure, so that an outage of both planes and a second outage, which FT-2 to FT-5 need, are out of reach of the model as it stands. The rules for the first plane back after an outage are in the model but not reached.
* The restore's second drain round and give-up, the settle times, RECOVERY_TIMEOUT and the recovery count of route.
* Liveness. Deadlock is checked on stuck states only (section 2.6).

``thc_msg_carrier`` leaves out everything that ``thc_msg_failover`` leaves
out except the loss of plane 1 and the outage of both planes, and also the
following, cut to finish within 300 s:

* The read unique of the remote cache and its write. Line 0 starts written
  at the remote cache, so RD_UNIQUE, COMP_DATA and COMP_ACK never cross the
  link. A tunnel, void item or carrier loss therefore meets only snoop
  traffic (SNP_INV, its retry, SNP_DATA and SNP_ACK). The request flow
  across a plane loss is left to ``thc_msg_failover``.
* A request of line 0 after the snoop has taken the line back to socket A,
  so the run ends once the snoop is done.

Deadlock detection is on in every model. It cannot fire in
``thc_msg_plane`` (plane events) or in ``thc_intrk_pipe`` (the clock),
because a rule is always enabled, and the liveness properties take its
place there.

The pipeline model leaves out the request section, the acknowledgement table,
the retained-line data path and the die channels, and it takes one table
operation per cycle. At an even mix of traffic in_trk needs more than that
(three operations for each snoop with data), so the in_trk design must bank
the table or hold the state and generation bits in flops, and the model must
follow that change.
