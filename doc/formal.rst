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
Every accepted request      8-entry out_trk (4 entries do not   Not proved           ``make formal-once``
completed once, within a    elaborate), one watched die tag     (undecided)
bound after recovery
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

4 Exactly-once completion
=========================

4.1 Harness
-----------

The proof takes thc_out_trk, the tracker that owns a local request from the
die port to its completion, between an abstract die and an abstract peer.
The link proofs deliver each stream exactly once and in order, so the peer's
answers reach out_trk as the peer sent them, and the peer rules below are
what the link and the peer's own trackers must give. Every input is free
within those rules. The die sends reads, upgrades and writebacks over two request lanes, on 3-bit
tags and on addresses that reach both streams. The epoch may change in any
cycle, which covers every failover and restore, because out_trk re-issues
nothing and only counts entries by epoch. A peer loss may come in any cycle
in which new requests are refused and no walk runs.

The checker (``thc_once_check``) is bound into out_trk and follows one die
tag, chosen freely and held. The die's other tags need not be unique,
because out_trk never compares tags. The checker also keeps, per entry, the
link message owed an answer, the grant that waits for its line and the epoch
of the allocation. The rules of the neighbours are assumed by the proof and
asserted in simulation, where the real die and peer must keep them. They are
listed in the table below.

=========================  ====================================================
Rule                       Meaning
=========================  ====================================================
Die tags                   A request never carries the watched tag while that
                           tag is open
Die lines                  WB_DATA names an entry granted and not yet sent
Peer answers               An answer names an entry whose link message was
                           sent and not yet answered, with a message type that
                           fits it (COMP_DATA or ERR_RSP for a read, also COMP
                           for an upgrade, COMP or ERR_RSP for a writeback)
Peer loss                  Messages taken by pack while requests are refused
                           are never answered, and a loss clears every owed
                           answer (pack and link retry are cleared, Thurso-CCB
                           interface specification, section 5.9)
=========================  ====================================================

4.2 Properties
--------------

The properties are listed in the table below. The same properties run as
concurrent assertions wherever the bind file is compiled, with every die tag
kept.

=======================  ======================================================
Property                 Statement
=======================  ======================================================
complete_open            A completion (COMP, COMP_DATA or ERR) names an open
                         request
complete_once            No two completions for one tag in a cycle
complete_fits            The completion is one the request can end with
complete_after_line      A granted writeback completes only after its WB_DATA
                         was taken, and COMP only then
grant_open, grant_free   WB_GRANT goes to an open writeback that has none, and
                         names an entry with no grant outstanding
send_once, line_once     No entry is sent to the link while it is owed an
                         answer
no_unknown_id,           A legal die and peer never raise err_unknown_id_o
no_bad_msg               or err_bad_msg_o
old_counted,             With the epoch steady for two cycles, old_count_o is
recovery_done_empty      at least the number of open entries of older epochs,
                         so old_open_o (which RECOVERY_DONE waits for) is low
                         only when none is left
old_count_exact          With no entry freed in this cycle or the last, the
                         two are equal
wait_bounded             No request stays open longer than B fair cycles
=======================  ======================================================

A cycle is fair when the die takes the head of both die queues, pack takes
the heads of its request and writeback queues, the peer offers an answer on
every stream owing one for R cycles or more, and the die offers WB_DATA
while a grant is W cycles old or more. The waits count fair cycles and
start again after an unfair one, so the bound holds from any state at the
start of a fair run, which covers the end of a failover or a peer-loss
cleanup. The bound stated for the proof is

B = R + W + 4 * min(T, E + 4) + 16

for T die tags, E entries and the 4-entry request queue. The proof uses
R = W = 4, T = 8 and E = 8, so B = 56. Simulation uses R = W = 1024.

4.3 Invariants
--------------

The invariants a k-induction proof needs are listed in the table below.
They follow from the design. The tags task is such a proof, as for the
credits. It asserts the invariants of the watched tag, written in
``thc_once_inv_tags``, together with the row and owed-entry invariants of
``thc_once_inv_rows``, and proves them all with its properties.

====================================  ==========================================
Invariant                             Needed by
====================================  ==========================================
The counter of every epoch equals     Epoch task. The allocation of the last
the open entries of that epoch,       cycle is counted in neither, because the
plus the frees in the result stage    bank state and the counters both take it a
of each bank                          cycle late.
The epoch in both payload copies of   Epoch task, because the result stage frees
every open entry, and in the read     by the epoch it reads back
register of an entry being freed,
equals the epoch of its allocation
The free-row queue and fresh count    Every task, because a row handed out twice
of each parity hold the free rows,    would count and complete twice
each once
An entry is owed an answer exactly    Link task
when its state waits for one and
its message has left the link
queue, and the link queues name no
owed entry
The watched tag sits in exactly one   Tags task, written in
place while the checker has it open   ``thc_once_inv_tags``. The wait task takes
and in none otherwise. A place is a   these rows as given. Formal only, because
request queue slot, an open entry     a bench keeps every tag and the counts
(with the allocation not yet          would run per tag.
written), a result stage or a
completion in a die queue
Every place of the watched tag        Tags task
agrees with the checker's record of
it. An entry's state gives the kind,
a writeback entry waiting for its
line has not sent it, a completion
in a die queue is one the record
allows, and a tag of another kind
was never granted
An entry waiting for its line has     Tags task, because the checker learns
exactly one of a WB_GRANT in the die  the tag of a line from its grant
response queue, a grant taken by the
die, or its line in the input queue
or the bank's line register. The
grant and the grant record carry the
entry's tag
The request, line and die queues      Tags task
keep their pointers and counts in
step, the die queues have room for
every result already looked up, the
request queue holds only reads,
upgrades and writebacks, and both
payload copies of an open entry hold
the same tag
====================================  ==========================================

4.4 Abstraction
---------------

The tracker size is the package constant OutTrkEntries, and out_trk has no
parameter for it. The proof therefore compiles a copy of the package under
build/ with that one constant set to 8. Four entries leave a single row per
bank half, and the free-row queue and the bank index do not elaborate at that
size, so 8 is the smallest size that builds.

The die's COMP_ACK port is held idle, because an acknowledgement only passes
through out_trk to the peer and completes nothing here. Lines are zero, and
the line bits drop out of the model once its registers are split by bit.
The die uses 2-bit addresses, which reach both streams, and the plane of
each request is free. Following one watched tag loses nothing, because the
tag is free and out_trk treats every tag alike. The peer answers carry state
I and k = 0, which out_trk passes to the die without reading them.

The properties are proved in four tasks, listed in the table below. A task
asserts one group of properties and leaves out the state that the group
does not read. The link and epoch groups read no die tag, so their tasks
drop the two die tag rules. Dropping a rule of the neighbours only adds
behaviour, so a property proved without it also holds with it, and the tag
bits of the die queues, the payload RAMs and the grant records then fall out
of the model. The tag and wait tasks keep the tag rules and assume the
groups that another task proves. The wait task also takes the invariants of
the watched tag (section 4.3) as given, which the tags task proves without
assuming wait_bounded. The link task assumes no property, so no proof rests
on a circle. The epoch group is assumed nowhere, because its counters would
then enter every task. The covers are removed from the prove tasks.

The queues and RAMs come out of the front end as whole-array registers with
bit-wise write multiplexers, which keep every line data bit alive. For the
k-induction task these multiplexers are split to the bit, and the data bits
then drop out, so the tags model holds 2,090 state bits instead of about
22,500.

=======  ====================================  ===============  ==========
Task     Asserted                              Also assumed     State bits
=======  ====================================  ===============  ==========
link     die_op_known, grant_free,             None, die tag    693
         die_data_op, send_once, line_once,    rules dropped
         no_unknown_id, no_bad_msg
epoch    old_counted, recovery_done_empty,     None, die tag    792
         old_count_exact                       rules dropped
tags     complete_open, complete_once,         Link group       2,090
         complete_fits, complete_after_line,
         complete_wb_sent, grant_open, the
         invariants of section 4.3
wait     wait_bounded                          Link and tag     1,734
                                               groups, tag
                                               invariants
=======  ====================================  ===============  ==========

The state bits of a pdr task are the latches of the model that the engine
reads, and those of a k-induction task the register bits of its SMT model.
A single pdr model with every property holds about 1,660.

4.5 Result
----------

The results of ``make formal-once`` and ``make formal-once-cover`` are given
in the table below. The tasks run one after the other. The link and epoch
tasks have a 330-second time-out, the tags and wait tasks 20 minutes.

==============================  ==============================================
Item                            Value
==============================  ==============================================
Kind                            k-induction of depth 1 for the tags task,
                                abc pdr for the others, unbounded where a
                                task closes
link task                       Undecided at its time-out, deepest frame 12,
                                1 of 20 assertions proved, no counterexample
epoch task                      Undecided at its time-out, deepest frame 7,
                                0 of 3 assertions proved, no counterexample
tags task                       Proved, 51 assertions, smtbmc with
                                bitwuzla, 511 seconds
                                (``make formal-once ONCE_TASKS=tags``)
wait task                       Undecided at its time-out with the invariants
                                of the watched tag given, deepest frame
                                14, no counterexample (task run alone)
Result                          Not proved, so the target fails
Run time, shared machine        Not measured for the whole target since
                                the tags task became k-induction
Cover of a read answered        Reached at step 8
across an epoch change
Cover of an ERR completion      Reached at step 11
after a peer loss
==============================  ==============================================

Splitting the properties halves the model of the link and epoch groups.
Under abc pdr the engine deepens its frames without finding the invariants
of section 4.3. The epoch task stays at frames 6 and 7 while its clause set
grows past 6,000, which is the mark of a counting invariant.

The tags task closes once those invariants are written as assertions. Its
earlier counterexamples to induction showed states that no run reaches,
each now excluded by an invariant: a new entry written over an open one, a
request queue slot with an opcode the die never sends, three lines in
flight on the two lanes of the die data queue, and a tag record of no
known kind.

The wait task does not close. wait_bounded is bounded liveness written as a
safety counter, and k-induction needs every open request's wait bounded by
its progress: its place in the request queue, the owed and grant ages of
the entries ahead of it and the fill of the die queues. Those invariants
are not written. k-induction of depth 3 with the invariants of the watched
tag given fails its step at once, from a state with the wait one below B
and the tag's completion in the die data queue. abc pdr with the same
invariants given, which is sound because the tags task does not assume
wait_bounded, reaches frame 14 in 20 minutes with no counterexample.
Whether B holds is open. The peer may answer any owed entry of a stream
and the die may send the line of any granted entry, so other requests can
pass the watched one for a number of cycles that B has to cover, and no
run so far bounds that number.

The concurrent assertions are compiled into the top-level bench from
``formal/once/once_sim.f``, where the real link and peer must keep the rules
that the proof assumes. They pass in the runs of ``make test-top-quick`` and
in the t2_kill_p0, restore and recovery_timeout runs of
``make test-top-failover``.
