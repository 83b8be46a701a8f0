=============================
Thurso-CCB protocol models
=============================

1 Overview
==========

Two rumur models check the coherence and snoop retry protocol before the
tracker RTL is written. ``thc_msg`` works at message level across both
sockets, and ``thc_intrk_pipe`` works cycle by cycle on the in_trk snoop
table pipeline. ``make model`` generates each verifier, compiles it with
``-O2 -mcx16``, runs it for at most 300 s and fails on any violated property,
unreached cover, deadlock or time-out.

2 Message model
===============

2.1 Scope
---------

Socket A holds the home of both lines and the snoop retry unit. Socket B holds
a MOESI cache for each line and the in_trk snoop table. Socket A also has a
local MOESI cache per line, which talks to the home without the link. Line l
travels in stream l, which normally rides plane l. Both lines share one snoop
ID with a generation bit, so a snoop can reuse the ID on one stream while the
acknowledgement of its last use is still on the other.

The link is modelled per direction, stream and class (request, snoop,
response, data) as an ordered queue. A plane can fail and retrain at any time,
also both at once. A stream whose plane is down delivers nothing. Handoff moves
the stream to the surviving plane with its queues intact, which gives the
order of the cross-plane replay (undelivered flits behind delivered ones), and
restore moves it back. Because the receive queues of different classes are
independent, any order across classes is explored.

The table below gives the sizes.

=============================  =======================================
Item                           Size
=============================  =======================================
Lines, streams, planes         2, 2, 2
Snoop IDs                      1, with a generation bit
in_trk request entries         1, with one write-data buffer
Acknowledgement table          1 slot per line
Line values                    0 to 2, each write adds one
Epochs                         0 to 2, at most 2 retries per snoop
Queue depth                    3 per direction, stream and class
Snoops and answers per stream  at most 2 in flight before a retry
=============================  =======================================

2.2 Flows
---------

Reads (RD_SHARED, RD_UNIQUE, UPGRADE), writebacks (WB_REQ, WB_GRANT, WB_DATA,
COMP) and snoops (SNP_SHARED, SNP_INV, SNP_RSP, SNP_DATA, SNP_ACK) follow the
message flows of the interface specification. A message that the receiving
state does not expect stops the run with an error. The snoop timer may expire
at any time while a snoop is open. A response and an expiry in one cycle is
the interleaving in which the response is taken first, so the model covers it
without a separate rule.

2.3 Properties
--------------

The following properties are checked.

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

2.4 Results
-----------

The table below gives the result of ``make model`` for this model.

=======================  =================================================
Run                      Result
=======================  =================================================
Full exploration         Time-out after 300 s at 21.2 million states, a failure
=======================  =================================================

Earlier runs of the model found the two counterexamples of section 4 before
they were fixed. Depth-bounded runs (16 and 20 steps) were tried and are not
part of ``make model``, because a bounded run cannot prove the liveness
property and one cover was not reached at depth 16.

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
Time            12 s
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
                                                                                       entry of the other generation. Test: one snoop times out 16 times while its
                                                                                       first clean answer is held on a dead plane.
R3     A cache with an open writeback keeps its data until COMP and answers every      Model decision. Test: writeback crossing a snoop during failover.
       snoop with SNP_DATA and final state I. The home completes a writeback without
       a write when its directory no longer shows the writer as O or M owner.
R4     An UPGRADE from a cache that lost its copy is answered with COMP_DATA.          Model decision. Test: SNP_INV overtakes a remote UPGRADE.
R5     in_trk reserves a retained line with each snoop entry, so a data answer never   Pipeline model decision. Test: all retained lines held while snoops arrive.
       waits for one.
R6     A snoop that meets an active entry of the other generation, or an ack with the  Not reached in the pipeline model. The message model reached the first
       right generation and no retained word, is a protocol error.                     only through R2 and has not finished since. The RTL reports both.
R7     The in_trk pipeline of section 3.1, with the stall and the last-write merge.    Pipeline model. Test: cache answer and snoop retry for one ID on consecutive
                                                                                       cycles, and a data answer followed at once by its acknowledgement.
=====  ==============================================================================  ===========================================================================

One more counterexample (a response queue overflow) came from the model's own
bound on retries and was fixed in the model.

5 What the models leave out
===========================

The message model leaves out the following:

* Flits, sequence numbers, link retry and credits. The link proofs cover them, and the model only relies on ordered, exactly-once delivery per stream and class.
* Route's running epoch. Every snoop starts at epoch 0, so old answers meet new snoops of the same epoch more often than in the design.
* out_trk re-issue, ERR_RSP, peer lost and reset.
* The die handshakes on each socket, which are single steps. The home-socket cache acts on the home atomically, and the home waits for COMP_ACK before it snoops the line again.
* Acknowledgement table sizing. R5 has no counterpart for it yet, and in_trk must not accept a read without a free acknowledgement slot.
* More than one request entry, snoop ID or line per stream.

Deadlock detection is on in both models but cannot fire, because plane events
(message model) and the clock (pipeline model) are always enabled. The
liveness properties take its place.

The pipeline model leaves out the request section, the acknowledgement table,
the retained-line data path and the die channels, and it takes one table
operation per cycle. At an even mix of traffic in_trk needs more than that
(three operations for each snoop with data), so the in_trk design must bank
the table or hold the state and generation bits in flops, and the model must
follow that change.
