.. ============================================================================
.. formal.rst : proofs and equivalence checks
.. ============================================================================

==========================
Proofs and equivalence
==========================

1 Proofs
========

The proofs run in SymbiYosys at small sizes under ``make formal``. Each proof
harness drives the units through abstract neighbours and states its
properties as immediate assertions. The same properties are written as
concurrent assertions, which the unit testbench binds into its units. The
proofs are listed in the table below.

==========================  ==================================  ===================  =====================
Property                    Size                                Kind                 Make target
==========================  ==================================  ===================  =====================
Every single flip           Full flit                           Unbounded            ``make formal-pc``
corrected, every double
flagged
Link delivery exactly once  3-bit sequence, 4-flit replay       Unbounded            ``make formal-llr``
and in order                buffer
Credits conserved           4-entry receive pools, both         Unbounded            ``make formal-credit``
                            streams and all five classes
Mutant m24 equal to the     Whole thc_top, other units boxed    Equivalence          ``make formal-equiv``
design
==========================  ==================================  ===================  =====================

A bounded result states its depth. A run that ends undecided fails its
target.

2 Credit conservation
=====================

2.1 Harness
-----------

The harness holds two pack and unpack pairs. Side A sends on both streams and
in every class, side B only consumes and returns credits. Each receive pool of
B has 4 entries, which A's pack takes as its credit limit. The tracker ports
of A and the consumer ports of B are free inputs, so every order and rate of
sending and taking is covered, with backpressure on both link ports.

Each direction of the link is kept as counts of what is on the way, per
stream and class. A delivery is any well-formed flit within those counts. The
channel can therefore hold a message for any time, deliver messages of a
stream in any order and put several into one flit. The stream-to-plane map
is a free constant after reset and may hold either stream.

2.2 Balance
-----------

For every stream and class the terms in the table below add up to the pool
size in every cycle after reset.

=====================================  ==============================================
Term                                   Counted where
=====================================  ==============================================
Credits held by A                      Credit counter of A's pack
Messages on the way to B               From the load of A's flit register (the cycle
                                       the credit is spent) to the delivery at B
Messages being decoded                 Decode register of B's unpack
Entries in B's receive queue           Free count of the queue
Returns owed by B                      Pending count of B's pack
Returns waiting to leave B             B's flit register
Returns on the way to A                From the handshake at B's flit register to the
                                       delivery at A
Returns being summed at A              Both credit stages of A's unpack
=====================================  ==============================================

Every term is summed at 16 bits, so no wrapped counter can balance the sum.
The proof also asserts that B's unpack never flags a receive overflow and A's
pack never clamps a credit return.

2.3 Invariants
--------------

The balance alone is not inductive, because a receive queue splits its
entries over a free count, the count taken in the last cycle, the RAM, the
reads in flight and an output buffer. A state in which these disagree can
free more entries than the queue has, many cycles later. The invariants in
the table below are therefore proved with the balance.

==================================  =========================================  ==============
Invariant                           Reason                                     In simulation
==================================  =========================================  ==============
Free entries, entries taken in the  A wrong split frees entries that were      Every receive
last cycle, entries in the RAM,     never used                                 queue
reads in flight and entries in the
output buffer add up to the queue
size
A stream is decoded on one plane    Unpack takes one plane's part of a         Both
at a time                           stream, so a second part would be lost     directions
B's transmit queues stay empty      A message left in them could carry any     None, B sends
                                    type, a credit return among them           in the bench
==================================  =========================================  ==============

The bound of every term, the counts of the abstract channel among them,
follows from the balance, because all terms are unsigned and summed without
wrapping. No term can exceed the pool size.

The case statements of the units (``msg_class`` among them) are elaborated
as logic rather than as ROMs. A ROM is state to the induction, which may then
start from a table that decodes a request as data.

2.4 Abstraction
---------------

The messages on the way to B are counted from the cycle A's pack spends the
credit, not from the slots of A's flit register. The flit register and link
retry are therefore part of the abstract channel. This is sound for the
balance, because B's units see only the delivered flits and A's counters see
only the returns. Any flit that A's register and link retry can deliver is
also a delivery of the abstract channel, and the channel can deliver more.

The proof does not check that A's flit carries the message types of the
queues it popped, so a flit builder that puts a request into a snoop slot is
not caught here. The unit testbench catches it, because its checker counts
the delivered flits of the real builder against the same balance. Pack and
unpack must also see no flush and no reset after the first one, which the
unit testbench covers with its reset phase.

Which message draws on which pool is decided in one function of the checker
(``queue_of``). A change that moves the writeback line onto its request,
under the writeback pool, needs an edit there and in the harness's type and
data-flag constraints of the tracker ports and the channel. The pools and
classes themselves are loops over ``NumQc``.

2.5 Result
----------

The result of ``make formal-credit`` is given in the table below. The
induction succeeds at two steps, and the harness runs it at depth 4.

==============================  ==============================================
Item                            Value
==============================  ==============================================
Kind                            Unbounded, k-induction of depth 4
Base case                       Passed to depth 4 in 36 s
Induction step                  Passed in 12 to 17 minutes
Elaboration                     About 6 minutes
Run time, shared machine        18 and 23 minutes in two runs
Cover of the round trip         Not reached, stopped at step 11
==============================  ==============================================

The run takes 18 to 23 minutes. Nearly all of it
is the induction query and the elaboration of the 512-bit data paths, which
play no part in the credits. The cover task (``make formal-credit-cover``)
was stopped after 4 minutes at step 11, short of the round trip, so no trace
of a returned credit has been shown by the proof harness. The unit testbench
sends many times the pool size in every run, so its traffic depends on
returned credits, and its balance checks see every return.

3 Mutant equivalence
====================

Mutant m24 survives its test because it changes nothing that the outputs of
thc_top show. It is proved equal to the unchanged design by eqy at the ports
of thc_top, with the reason given in the table below.

=====  ==============  ========================================================
Row    Module          Reason the mutant is equivalent
=====  ==============  ========================================================
m24    thc_top         Bit 0 of the error vector is the code ERR_NONE. No later
                       line sets it, and thc_csr masks it off before its log
                       and interrupt
=====  ==============  ========================================================

Both sides of the check elaborate thc_top and thc_csr. Every other unit below
thc_top is the same black box on both sides, because a whole thc_top with its
RAMs is too large for one partition. The cut is sound, since the boxed units
are the same module on both sides and every net into them is a compare point.
Equal inputs to equal units give equal outputs, so the equivalence holds for
the whole design. The mutant is applied to a copy under the build folder, as
the mutant runner does. A copy with a real fault in the same block (the
duplicate-request error bit held high) was seen to fail the check.

The line of m26 (the epoch strobe of thc_route) no longer exists, because
route was rewritten without that output. The mutant runner reports the row as
``line gone`` and the table keeps it with that status.

4 Not proved
============

The requirements name a proof that every accepted transaction completes once
within a stated bound after recovery, at 4 tracker entries. It is not built.
The tracker sizes are set only by the full and reduced builds (512 and 64
outbound entries), so a 4-entry tracker needs a build of its own first.
