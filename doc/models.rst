.. ============================================================================
.. models.rst : protocol models of the messages and the in_trk pipeline
.. ============================================================================

=============================
Thurso-CCB protocol models
=============================

1 Overview
==========

Four rumur models check the coherence and snoop retry protocol before the
tracker RTL is written. Three of them work at message level across both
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
21 million states), so it is split into the three models below. Each keeps
two sockets, two lines and the snoop ID shared by both streams, and each
checks every property of section 2.3.

=================  ================================  =================================
Model              Exercises                         Leaves out
=================  ================================  =================================
``thc_msg_plane``  Plane loss, handoff and restore   Snoop timeouts, writebacks
``thc_msg_retry``  Snoop timeouts, retries and the   Plane loss, writebacks
                   retained buffer
``thc_msg_wb``     Writebacks crossing snoops        Plane loss, snoop timeouts
=================  ================================  =================================

In ``thc_msg_plane`` either plane can fail and retrain at any time, also both
at once, and a stream whose plane is down delivers nothing. Handoff moves the
stream to the surviving plane with its queues intact, which gives the order
of the cross-plane replay (undelivered flits behind delivered ones), and
restore moves it back. Both are taken in the step of the plane event. A
later handoff only holds the stream longer, and that hold is already one of
the explored interleavings. For the same reason plane loss adds no message
order to the other two models, and they leave the planes out.

The table below gives the sizes.

=============================  ==================================================
Item                           Size
=============================  ==================================================
Lines, streams                 2, 2
Planes                         2 in ``thc_msg_plane``, none in the other models
Snoop IDs                      1, with a generation bit
in_trk request entries         1, with one write-data buffer
Acknowledgement table          1 slot per line
Line values                    0 and 1, so each line is written once
Epochs                         0 and 1 in ``thc_msg_retry`` (EpochW = 1, one
                               retry per snoop), 0 in the other models
Queue depth                    3 per direction, stream and class
Snoops and answers per stream  at most 2 in flight before a retry
=============================  ==================================================

2.2 Flows
---------

Reads (RD_SHARED, RD_UNIQUE, UPGRADE), writebacks (WB_REQ, WB_GRANT, WB_DATA,
COMP) and snoops (SNP_SHARED, SNP_INV, SNP_RSP, SNP_DATA, SNP_ACK) follow the
message flows of the interface specification. A message that the receiving
state does not expect stops the run with an error. Writebacks occur only in
``thc_msg_wb``. In ``thc_msg_retry`` the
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
Open work can always drain                  Liveness: from every state a state with nothing open is reachable
==========================================  ==========================================

The covers below must be reached, or the run fails.

=====================================================  =================
Cover                                                  Model
=====================================================  =================
Snoop answered from the retained buffer                ``thc_msg_retry``
Snoop waits on a retained answer of the other          all three
generation
Snoop ack and reused snoop on different streams        all three
Writeback overtaken by a snoop                         ``thc_msg_wb``
Both planes out with work in flight                    ``thc_msg_plane``
Both streams on one plane                              ``thc_msg_plane``
=====================================================  =================

2.4 Results
-----------

The table below gives the result of ``make model`` for the message models.

=================  ==========  ===========  ======  =============================================
Model              States      Rules fired  Time    Outcome
=================  ==========  ===========  ======  =============================================
``thc_msg_plane``  4,789,190   26,925,204   119 s   No error, liveness proved, all covers reached
``thc_msg_retry``  2,050,706   8,776,356    56 s    No error, liveness proved, all covers reached
``thc_msg_wb``     2,072,622   8,900,460    48 s    No error, liveness proved, all covers reached
=================  ==========  ===========  ======  =============================================

The times were taken with 8 threads on a machine shared with other work.
``thc_msg_plane`` is the largest. On a machine with 2 cores it may exceed
the 300 s limit, and it must then be cut further.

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

==================  ==============================================  ==============================  =================
Copy of             Deliberate test bug                             Result                          States
==================  ==============================================  ==============================  =================
``thc_msg_plane``   An owned local copy is dropped, not written to  No lost dirty data              15,346
                    memory, before a data-less upgrade (no R1)
``thc_msg_plane``   RD_UNIQUE leaves the home-socket copy valid     Single writer                   412
``thc_msg_plane``   RD_SHARED of a dirty local line is served from  Readers see the latest value    466
                    memory
``thc_msg_plane``   The request entry is not freed after the        Duplicate completion            594
                    completion
``thc_msg_plane``   The home never sends SNP_ACK                    Not shown, run cut at 280 s in  about 3,490,000
                                                                    the liveness check
``thc_msg_retry``   A suppressed retry leaves the old epoch in the  Deadlock                        35,386
                    snoop table
``thc_msg_retry``   The home drops the line of a SNP_DATA with      Readers see the latest value    4,980
                    final state I
``thc_msg_retry``   The home never sends SNP_ACK                    Deadlock                        358,085
``thc_msg_retry``   A snoop retries until its epoch repeats (no     Not caught                      2,964,930
                    R2)
``thc_msg_retry``   An SNP_ACK of either generation frees the       Not caught                      2,050,706
                    retained line
``thc_msg_wb``      The home writes every writeback to memory (no   No lost dirty data              249,249
                    R3)
``thc_msg_wb``      A cache with an open writeback answers a snoop  No lost dirty data              3,006
                    without data
``thc_msg_wb``      The home never sends SNP_ACK                    Deadlock                        254,354
==================  ==============================================  ==============================  =================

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
1        Pick one operation: a cache answer first, then a snoop acknowledgement, then the snoop at the head of a stream queue. A stream may have only one snoop in stages 1 to 3. A cache answer reads its snoop ID and generation from the snoop entry. Drive the RAM read address.
2        Take the RAM word and replace it with the last-write register when that holds the same ID. Stall (stage 3 gets a bubble, stage 1 holds, the RAM is read again) when stage 3 holds the same ID.
3        Decide, write the RAM, update the snoop entry and the free lists, send the die snoop or the answer, and record the write in the last-write register.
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
No leak, no double allocation     Every snoop entry and retained line is free or held by exactly one word
Free lists                        Free counts equal the reference's
Pipeline drains                   Liveness: every state can reach an empty pipeline and an empty table
================================  =======================================================

3.3 Results
-----------

The table below gives the result of ``make model`` for this model.

==============  ======================================================
Item            Result
==============  ======================================================
States          774,156
Rules fired     1,795,116
Time            11 s
Outcome         No error, liveness proved, all covers reached
==============  ======================================================

Two deliberate test bugs, each applied to a copy of the model and never to
the model itself, show that both hazard paths are needed. Without the stall,
and without the last-write merge, stage 3 takes a decision that differs from
the reference (1,665 and 14,394 states).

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
=====  ==============================================================================  ===========================================================================

One more counterexample (a response queue overflow) came from the message
model's own bound on retries and was fixed in the model.

5 What the models leave out
===========================

The message models leave out the following:

* Flits, sequence numbers, link retry and credits. The link proofs cover them, and the models only rely on ordered, exactly-once delivery per stream and class.
* Writebacks together with snoop timeouts, and either of them together with plane loss. Plane loss only holds streams, so the second loses no order, but a writeback crossing a retried snoop is in no model.
* A second write to a line. A stale value that is older than the last write but not the first is therefore not told apart, as in a stale writeback landing over newer data.
* More than one retry per snoop (EpochW = 1), which puts the counterexample of R2 out of reach.
* Route's running epoch. Every snoop starts at epoch 0, so old answers meet new snoops of the same epoch more often than in the design.
* out_trk re-issue, ERR_RSP, peer lost and reset.
* The die handshakes on each socket, which are single steps. The home-socket cache acts on the home atomically, and the home waits for COMP_ACK before it snoops the line again.
* Acknowledgement table sizing. R5 has no counterpart for it yet, and in_trk must not accept a read without a free acknowledgement slot.
* More than one request entry, snoop ID or line per stream.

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
