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
and in order                buffer, tunnels idle (section 7)
Credits conserved           4-entry receive pools, both         Unbounded            ``make formal-credit``
                            streams and all five classes
Every accepted request      4-entry out_trk, one watched die    Not proved           ``make formal-once``
completed once, within a    tag                                 (tags and wait
bound after recovery                                            undecided, link
                                                                and epoch
                                                                group unbounded)
Cross-plane handoff keeps   Two link-retry cores per side,      Bounded, 26 cycles   ``make formal-handoff``
each plane's order, every   3-bit sequence, 4-flit replay
flit delivered once         buffer
A stream returns to a       thc_route with free inputs,         Unbounded            ``make formal-route``
plane only after its        drain limit 6
tunnel, holds end within
a bound
Mutant m24 equal to the     Whole thc_top, other units boxed    Equivalence          ``make formal-equiv``
design
Mutant m25 equal to the     thc_lane_ctl                        Equivalence          ``make formal-equiv-lane``
design
==========================  ==================================  ===================  =====================

A bounded result states its depth. A run that ends undecided fails its
target. ``make formal`` runs every task of every proof, as section 5
describes.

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

The results of the credit tasks are given in the table below, from one run
of ``make formal FORMAL_JOBS=3`` at a load average of 40 to 60, with the
processor time of each task beside its wall time. The induction succeeds at
two steps, and the harness runs it at depth 2.

==============================  ==============================================
Item                            Value
==============================  ==============================================
Kind                            Unbounded, k-induction of depth 2
credit-prove                    Proved, 1,771 s, 1,299 s of processor time,
                                about 4 minutes of it elaboration
cover_narrow                    A request's credit of stream 0 returned,
                                reached at step 18, 1,622 s, 1,177 s of
                                processor time
cover_line                      A write line's credit of stream 1 returned,
                                reached at step 17, 837 s, 660 s of
                                processor time
cover                           Both covers on the full harness, not
                                reached, stopped at step 11 in an earlier
                                run, not part of ``make formal``
==============================  ==============================================

Most of the processor time of credit-prove is the one solver query of the
induction step. The elaboration skips the two design checks of prep, which
halves its first step on the 512-bit data paths (89 s of processor time
against 178 s), and the proof flow still checks the design once. The cover tasks run to depth 20, two steps past the
deepest trace. abc bmc3 on cover_narrow with the cover stated as an assertion
(a reach task) reached the same trace at step 18 in a single run, with 834 s
of processor time against 1,177 s, about 500 s of it elaboration and the
conversion to AIG. It is not part of ``make formal``, because the same form
of cover_line was not run.

The covers of the full harness (task cover) are not wrong, only deep. A
returned credit needs B's initial return to reach A, a message spent against
it, its delivery, decode and queue write at B, the take by B's consumer, B's
return and its way back through both credit stages of A. The smtbmc query of
every step carries all the free header bits of both channels, so the search
slowed to minutes a step and stopped at step 11. abc bmc3 with the cover as
an assertion was slower still (step 8 after 143 s, each step about twice the
last). The two narrowed tasks therefore narrow the free inputs to what one
message needs: the first slot of each flit, no stream hold, zero message
bodies from A and zero reserved bits in B's credit returns, with stream 0 requests alone
(cover_narrow) or stream 1 write lines alone (cover_line). A trace of a
narrowed harness is also a trace of the full one, because the narrowing
only adds assumptions. The balance and its invariants are proved in the full
harness by credit-prove.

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
wait_bounded             No request stays open longer than B cycles after
                         the end of a recovery
=======================  ======================================================

The wait of an open request counts every cycle from its acceptance and
starts again while a peer loss is handled (requests refused or cleanup_o
high), so the bound runs from the end of the recovery. The neighbours keep
the timing rules in the table below, each per message or per entry, so no
other traffic can hold back the watched request's own answer or line.

==========  ==================================================================
Bound       Rule
==========  ==================================================================
L           Pack takes the message at the head of each link queue (request,
            COMP_ACK and line) within L cycles
P           The peer queues the answer to every message within P cycles of
            its send, in any order. The link delivers each stream's
            response and data queues in order
D           The die takes the head of each die queue (response and data)
            within D cycles, and sends the lines in grant order, each within
            D cycles of its grant. It offers the COMP_ACK of every completion
            that carries a handle within D cycles of taking the completion,
            in completion order
==========  ==================================================================

The bound is built from the life of one entry and from the stall of a die
queue over its issue limit, which stops every issue in out_trk until the
queue has drained. The sizes it uses are given in the table below.

======  ====================================================  =====
Symbol  Size                                                  Value
======  ====================================================  =====
E       Tracker entries, half of them per stream              4
I       Places of each stream's request queue                 32
Q       Places of the die response queue                      32
Qi      Issue limit of the die response queue                 20
Qd      Places of the die data queue                          8
Qdi     Issue limit of the die data queue                     4
======  ====================================================  =====

Every head of a die queue leaves within D + 1 cycles, and while a queue is
over its limit at most 2E messages already in flight join the two queues.
A stall therefore lasts at most S cycles. An entry's grant and its
completion each wait behind a full die response queue, and its line comes
within D + 1 cycles of the grant. Its message waits behind the other
entries at pack, the peer answers within P cycles, and the line, the answer
and the lookup each wait behind the other entries and one stall. A request
waits behind the other requests of its stream's queue, each of which takes
an entry as soon as one of its stream is free and no stall runs. The bound
stated for the proof is

S = (Q - Qi + Qd - Qdi + 2 * E) * (D + 1)

T = (2 * Q + 1) * (D + 1) + E * (L + 1) + P + 1 + 3 * E * (S + 1) + 8

B = (I + E) * (T + S)

The proof uses L = P = D = 2, so S = 72, T = 1,094 and B = 41,976. The
top-level bench uses L = P = D = 1024 with the full build, and there the
wait also starts again in any cycle in which a neighbour is later than its
bound, as seen at the ports of out_trk, because the neighbours of the bench
are not held to these bounds. A late answer seen at the port may also be
out_trk's own stall, so the proof never restarts the wait on it.

4.3 Invariants
--------------

The properties alone are not inductive. A state that no run reaches, such as
a row in the free-row queue while its entry is open, can hand an entry out
twice and break a property many cycles later. The invariants in the table
below close the link, counts, epoch and tags tasks by k-induction. They are
written in four modules bound into out_trk and its queues
(``thc_once_inv_rows``, ``thc_once_inv_epoch``, ``thc_once_inv_tags`` and
``thc_once_window``), which read its queues, bank states and payload RAMs
and the records of the checker. Their loops run over the package sizes. An
entry counts as live from the cycle after its allocation, while the bank
still holds its state write, to the cycle its free sits in the result stage,
so it keeps one place in every sum while it moves between the bank state,
the free and the counters.

Where an invariant puts a message, a grant or the watched tag in at most
one place, each place sets its own bit and no set bit may follow another,
instead of the places being summed. A sum over a queue of 32 slots with free
pointers was the part of the induction step that did not end, while two set
bits lead the solver back to two slots of the cycle before. For the same
reason every flop queue carries the window invariant, which states the
slots the queue holds in the next cycle from its pointers, its pushes and its
pops. It follows from the queue's lane placement alone whenever the pushes
fit. The grant queues of the two streams are flop queues and carry it too.

============================================  ======================  ==============
Invariant                                     Module, needed by       In simulation
============================================  ======================  ==============
Every row of a bank half is in exactly one    rows, every task        None
place: above the fresh count, in the
free-row queue, in the register that carries
a freed row to the queue, taken and waiting
for its state write, or open
Every bank state is one of the six states,    rows, every task        None
and a pending allocation writes a waiting
state into a free entry
An entry has at most one of its request in a  rows, link tasks        None
link request queue, its line in the result
stage or a line queue, an answer in the
bank's link register, or an answer owed by
the peer, and its state fits that one
Every message in the link queues, the bank's  rows, link tasks        None
link register and the grant queues names an
entry of its own stream, and the link
register holds COMP_DATA with data or COMP
or ERR_RSP without
A writeback entry (ENT_WB_DATA or             rows, link tasks        None
ENT_WB_LOST) has exactly one of its grant in
the die response queue, a grant held by the
die, or its line in the input queue or the
bank's line register
The writeback places held equal the           rows, link tasks        None
writeback entries plus the line in the
result stage, and the line queue leaves room
for the places
The die response and data queues hold only    rows, link tasks        None
completions and grants of the right kind and
have room for every result looked up
From a peer loss to the end of the walk       rows, link tasks        None
requests are refused, nothing is owed, and
the walk finds the link queues and the link
register empty
Every queue read has its write pointer at     rows, every task        None
its read pointer plus its count, and no more
entries than places
err_unknown_id_o and err_bad_msg_o are low    rows, link tasks        None
The counter of every epoch, plus the          epoch, epoch group      None
allocations of the last cycle of that epoch,
equals the live entries of that epoch
The open count less the counter of an epoch   epoch, epoch group      None
equals the live entries of all other epochs,
and the open count plus the allocations of
the last cycle equals all live entries
The epoch in both payload copies of every     epoch, epoch group      None
live entry, and in the read register of an
entry being freed, equals the epoch of its
allocation
An allocation waiting for its state write     epoch, epoch group      None
carries a waiting state and the epoch of the
pending count, which counts exactly the
waiting allocations
A free in a bank's result stage and its push  epoch, epoch group      None
to the free-row queue name the same row
The watched tag sits in exactly one place     tags, tags task (given  None
while the checker has it open and in none     in the wait task)
otherwise: a slot of a stream's request
queue or grant queue, an open entry, a
result stage or a completion in a die queue
Every place of the watched tag agrees with    tags, tags task         None
the checker's record of it (kind, grant,
line sent, completions the record allows)
An entry waiting for its line has exactly     tags, tags task         None
one of a WB_GRANT in the die response queue,
a grant taken by the die, or its line on its
way, and the grant carries the entry's tag.
A writeback in a grant queue has no entry,
no grant and no line
Both request queues hold only reads,          tags, tags task         None
upgrades and writebacks, and both payload
copies of an open entry hold the same tag
In the next cycle a flop queue holds exactly  window, every once      None
the slots it writes now and the slots it      task but counts and
holds now that are not popped, whenever the   epoch
pushes fit, and the pushes of a cycle fill
the slots from the write pointer on
============================================  ======================  ==============

An entry is not owed an answer whenever its state waits for one. A message
that pack takes while requests are refused is never answered, and a peer
loss clears the owed answers before the walk frees their entries. The
invariant therefore allows a waiting entry with nothing in flight and
nothing owed.

No invariant runs in simulation. The epoch invariants name the array inside
the RAM wrapper, which the macro build replaces, the tag invariants follow
one watched tag where a bench keeps every tag, and the row and window
invariants have a concurrent form that the top-level bench does not
compile.

4.4 Abstraction
---------------

The tracker size is the package constant OutTrkEntries, and out_trk has no
parameter for it. The proof therefore compiles a copy of the package under
build/ with that one constant set to 4, which leaves one row per bank half.
The row number of such a bank half is one bit wide and always zero, so the
row invariants also require every row held in a register or queue to be in
range, and they build an entry's index with the package function
bank_index, as the banks do.

A stream then has 2 entries and 16 line places, so it never runs out of
places. A writeback enters its stream's grant queue, which has 2 slots at
this size, only while the die response queue is over its issue limit or an
older writeback of the stream waits there. The wait of a grant for a line
place is therefore not reached in the proof, although the invariants count
the places in the same way for every size.

Outside the timed environment the die's COMP_ACK port is held idle,
because an acknowledgement completes nothing. It only lowers out_trk's
count of the handles that the die holds, which the other properties never
read. In the timed environment the die returns every handle, because
without them out_trk would wait for ever after eight peer losses for the
handles of the wrapped loss generation. Lines are zero. The
die uses 2-bit addresses, which reach both streams, and the plane of each
request is free. Following one watched tag loses nothing, because the tag is
free and out_trk treats every tag alike. The peer answers carry state I and
k = 0, which out_trk passes to the die without reading them.

The properties are proved in nine tasks, listed in the table below. A task
asserts one group of properties and leaves out the state that the group
does not read. The link and epoch groups read no die tag, so their tasks
drop the two die tag rules. Dropping a rule of the neighbours only adds
behaviour, so a property proved without it also holds with it.

The link group, with the row and window invariants, is proved in five
tasks. link_window asserts the window invariants, link_out the link
properties, link_rows the invariants of the rows, the link messages and the
peer loss, link_die those of the line places, the line tags and the die
queues, and link_grant the invariant of the granted writebacks. Each task
takes what the others assert, but only for the cycle before, from a
register that holds it. The window invariants are also taken in the same
cycle, because they follow from the queue's inputs and pointers in that
cycle alone, and link_window takes nothing of that cycle. In the first cycle
in which any of them failed, all of them held in every cycle before, and
the window invariants in that cycle too, so the task that asserts it would
have a counterexample. The five tasks together therefore prove the whole
group.

The tags task keeps the tag rules and takes the link group and the row
invariants as given, which the link tasks prove without assuming anything
of the tags. The wait task also takes the tag invariants as given, which the
tags task proves without assuming wait_bounded. No proof therefore rests on
a circle in one cycle. The covers are removed from the prove tasks.

The wait task alone runs in the timed environment of the harness, which
keeps the bounds of section 4.2. The peer there holds one answer queue per
stream for responses and one for data, puts each owed answer into one of
them within P cycles of its send, in any order, and offers the heads in
order until out_trk takes them. The die sends its lines in the order of the
grants it took. A request is refused only from a peer loss on, so a refused
message is always one that the loss handles.

The die of the timed environment keeps the handle and address of every
COMP_DATA and of every COMP of an upgrade that it takes, in a queue in
completion order with room for 40, the places of both die queues. It offers
them on its COMP_ACK lanes from the head, lane 0 first, and offers each one
at the latest D cycles after taking its completion. The die knows an
upgrade from its own tag. Since the harness's tags need not be unique, an
upgrade there always carries the top tag bit and no other request does,
which out_trk never reads. The assertion die_acks_room checks that the
queue never runs over, because a die that could not keep a handle would
break the rule rather than the design.

These rules only remove behaviour from the free environment, so the other
tasks, proved in the free environment, hold in the timed one. The reach task
wait_reach shows that the timed rules leave runs in which a writeback of the
watched tag waits eight cycles or more and then completes. The reach task
wait_ack_reach shows a handle of generation 0 returned with no peer loss:
the die's COMP_ACK is taken, out_trk's count of the generation falls back
to zero and pack takes the COMP_ACK.

The epoch group is proved in two tasks. The counts task proves the epoch
invariants and the free-row part of the row invariants for one epoch, left
free by the proof and held from the reset on, so they hold for every epoch.
The counts of one epoch are inductive without those of the other epochs,
because the counter of an epoch moves only with allocations and frees of
that epoch. The epoch task then takes the epoch invariants for every epoch
as given and proves old_counted, recovery_done_empty and old_count_exact.

===========  ====================================  ====================
Task         Asserted                              Also assumed
===========  ====================================  ====================
link_window  Window invariants                     Link properties and
                                                   row invariants held
                                                   from the cycle
                                                   before, die tag
                                                   rules dropped
link_out     die_op_known, grant_free,             Row invariants held
             die_data_op, send_once, line_once,    from the cycle
             no_unknown_id, no_bad_msg             before, window
                                                   invariants, die tag
                                                   rules dropped
link_rows    Invariants of the rows, states, link  As for link_out,
             messages, queue bounds and peer       and the link
             loss                                  properties held
link_die     Invariants of the line places, line   As for link_rows
             tags and die queues
link_grant   Invariant of the granted writebacks   As for link_rows
counts       Epoch invariants for one free epoch,  None, die tag
             free-row invariants                   rules dropped
epoch        old_counted, recovery_done_empty,     Epoch invariants,
             old_count_exact                       die tag rules
                                                   dropped
tags         complete_open, complete_once,         Link group, row and
             complete_fits, complete_after_line,   window invariants
             complete_wb_sent, grant_open, tag
             invariants
wait         wait_bounded                          Link group, tag and
                                                   window invariants,
                                                   timed environment
===========  ====================================  ====================

The row invariants read whole queue arrays, which are then no longer taken
as memories. For the link, counts and tags tasks the write multiplexers of
the queues are split to the bit, so most of the line data drops out of the
models. link_out and link_rows use yices, and the other link tasks and the tags
task bitwuzla, which ended the step of the die response invariant where
yices did not within 240 s.

4.5 Result
----------

The results of the once tasks on the current design, with a request queue
and a grant queue per stream, are given in the table below. Each is from its
own run of the task under ``make formal-tasks FORMAL_ONLY=...``, with one or
two tasks at a time on the shared machine at a load average of 1 to 16 on 8
cores. A time is the clock time of the whole task, elaboration included,
with its processor time in parentheses. The induction step of link_grant
took 139 s and that of every other link task at most 13 s.

==============================  ==============================================
Task                            Result
==============================  ==============================================
link_window                     Proved, k-induction of depth 1, bitwuzla,
                                36 s (42 s)
link_out                        Proved, k-induction of depth 1, yices,
                                33 s (37 s)
link_rows                       Proved, k-induction of depth 1, yices,
                                36 s (40 s)
link_die                        Proved, k-induction of depth 1, bitwuzla,
                                48 s (55 s)
link_grant                      Proved, k-induction of depth 1, bitwuzla,
                                173 s (180 s)
counts                          Proved, k-induction of depth 2, bitwuzla,
                                25 s (27 s)
epoch                           Proved, k-induction of depth 2, yices,
                                11 s (12 s)
tags                            Proved, k-induction of depth 1, bitwuzla,
                                685 s (699 s), of which the induction step
                                took 636 s, within its 900 s limit
wait                            Undecided, abc pdr stopped by its 1,200 s
                                limit at frame 8, no counterexample,
                                1,202 s (1,223 s)
wait_reach                      Reached in 14 steps, abc bmc3, 357 s (348 s)
wait_ack_reach                  Reached in 13 steps, abc bmc3, 234 s (226 s)
Cover of a read answered        Both reached, yices, 20 s (22 s)
across an epoch change, and
of an ERR completion after a
peer loss
==============================  ==============================================

With the places summed, the link task as one task and the tags task did not
end their induction steps within 1,200 s to 3,000 s with either solver. The
request queues hold 64 requests in all, the die response queue 32 messages
from 8 push lanes and each line queue 16 lines, and every place is free
state in the induction step. With the place bits, the window invariants and
the link group split in five, every link task ends, and since each task
holds the others' invariants only from the cycle before, the five together
prove the group. The induction step of tags ends within its limit only
with most of a processor to itself. At a load average of 50 to 60 it did
not end within 900 s. The wait task is listed in formal/known_failures, so
``make formal`` reports it as XFAIL. The bound is therefore stated and
argued, not proved.

The invariants can fail. With a copy of the bank that also returns the row
of a writeback marked lost to the free-row queue, a deliberate test bug, the
induction step of the link task fails on the free-row invariant. With
old_count_exact strengthened in a copy, the epoch task fails its step. At 4
entries the induction step of the link task first failed on a row register
holding row 1, which no run reaches, and the tags task on the same state.
The range part of the row invariants now excludes it. With a request queue
per stream, up to four entries are allocated in a cycle, and the counts step
first failed on inv_epoch_count and inv_open_count, because the invariants
read the three-bit allocation count through a two-bit port. With the grant
queues, link_grant first failed its step on inv_grant_once and link_die on
inv_line_places, both with a writeback entry in its grant queue that the
invariants did not count. With a copy of the intake that grants the head of
the grant queue without popping it, a deliberate test bug, link_grant fails
its step on inv_grant_once. No invariant failed its base case.

The wait task does not close. wait_bounded is bounded liveness written as a
safety counter, and k-induction needs every open request's wait bounded by
its progress: its place in its stream's request queue, the ages of the
entries of its stream, of the messages and answers ahead of it in the link
and peer queues, and the fill of the die queues. The COMP_ACKs add two
more: the age of every handle in the die's queue, bounded by D and the
drain of out_trk's COMP_ACK queues, and out_trk's count of each generation,
equal to the handles of that generation in the die queues and the die's
queue. None of these invariants is written. With the die returning its
COMP_ACKs, abc pdr reaches frame 8 within 1,200 s, where it reached frame
14 with the COMP_ACK port idle, and die_acks_room is undecided with
wait_bounded. In the timed environment no other traffic can pass the watched
request without limit. Each stream's request queue is served in order and
allocates only in its own stream's bank, so the other stream never takes
its entries. The link queues, the grant queues, the peer's answer queues,
the die queues and the die's lines are all served in order, the two streams push into the die
response queue in the same cycle without arbitration, and each bank takes
responses and data in turns when both wait. No change to the arbitration of
out_trk was therefore made. This is argued from the design, because the
proof is undecided.

The derivation of B does not count one hold. After the eighth peer loss
out_trk takes no answer until the die has returned every handle of the
wrapped generation, and such a handle can still wait in a die queue when
the recovery ends, if the eight losses came close together. The hold then
lasts until the die has taken those completions and out_trk has taken their
COMP_ACKs, at most about (Q + Qd) * (D + 1) + D cycles and the time the
COMP_ACK queues need to take them. No trace shows a wait beyond B, and the
bound is unchanged.

The concurrent assertions of the checker are compiled into the top-level
bench from ``formal/once/once_sim.f``, where the real link and peer must
keep the rules that the proof assumes. wait_bounded runs there with
L = P = D = 1024 and the restart on a late neighbour. With the bound of
section 4.2 the checker passes in the runs smoke (85 s) and target1 (469 s),
each run alone through ``make test-top-quick``. It passed in t2_kill_p0 and
peer_lost (``make test-top-failover``) with the earlier bound, which was not
rerun.

5 Proof runs
============

``make formal`` runs the tasks listed in formal/run/tasks, up to
``FORMAL_JOBS`` at a time (4 by default), longest limit first. Each task is
one SymbiYosys task or one eqy target and runs under its own time limit, and
a task past its limit fails. A prove or bounded task passes on a PASS status.
A reach task turns a cover into an assertion and passes only on a
counterexample of an assertion named ``reach_*``, which is then the trace of the
cover. A missing status, an engine error, an undecided result or a time-out
fails the task. The target prints one line per task as each ends, with its
result, its wall time and its processor time (that of the task and every
process it waited for), and closes with the wall time, the total processor
time and the counts of passed and failed tasks. On the shared machine the
processor time is the better measure of a task's work, because the wall time
grows with the load of the other users.

A task that fails or ends undecided on the current design is listed in
formal/known_failures with its reason and the ending it is expected to
have, the runner's time-out or the status that SymbiYosys leaves. It still
runs, and if it ends that way it is reported as XFAIL and does not fail
the target. A listed task that passes is reported as XPASS, and a listed
task that ends in another way as FAIL, and either fails the target. ``FORMAL_ONLY`` names a
subset of the tasks, for a rerun of one proof.

The run times in the table below were measured task by task under
``FORMAL_ONLY`` with one or two tasks at a time, on the shared machine at a
load average of 30 to 45, so each task had well under one processor. They
are not from one run of ``make formal``. The once rows were measured in the
same way at a load average of 1 to 16 (section 4.5), and the equivalence
rows are from earlier runs of that proof (section 3). The
handoff rows were measured with each task run alone in SymbiYosys, at most
two at a time, at a load average of 40 to 60.

=====================  ======================================  ==========
Task                   Result                                  Run time
=====================  ======================================  ==========
pc-enc                 Passed, bounded, depth 4                18 s
pc-dec                 Passed, bounded, depth 5                552 s
pc-enc-cover           Covers reached                          5 s
pc-dec-cover           Covers reached                          20 s
llr-prove              Proved, unbounded                       2,827 s
llr-cover              Covers reached                          206 s
handoff-bmc            Passed, bounded, depth 26               749 s
handoff-cover          Covers reached                          131 s
handoff-cover-deep     Covers reached                          128 s
handoff-cover-nested   Covers reached                          191 s
route-prove            Proved, unbounded                       12 s
route-cover            Covers reached                          5 s
credit-prove           Proved, unbounded                       1,325 s
credit-cover-narrow    Cover reached at step 18                1,376 s
credit-cover-line      Cover reached at step 17                912 s
once-link-window       Proved, unbounded                       36 s
once-link-out          Proved, unbounded                       33 s
once-link-rows         Proved, unbounded                       36 s
once-link-die          Proved, unbounded                       48 s
once-link-grant        Proved, unbounded                       173 s
once-counts            Proved, unbounded                       25 s
once-epoch             Proved, unbounded                       11 s
once-tags              Proved, unbounded                       685 s
once-wait              Undecided, XFAIL                        1,202 s
once-wait-reach        Reached in 14 steps                     357 s
once-wait-ack-reach    Reached in 13 steps                     234 s
once-cover             Covers reached                          20 s
equiv                  Equivalent                              21 s
equiv-lane             Equivalent                              85 s
=====================  ======================================  ==========

The table below is from one whole run of ``make formal FORMAL_JOBS=3``, at
a load average of 40 to 60 on the shared machine, on the design before the
once link task was split and the handoff harness was widened (its once-link
and handoff rows are those of the earlier tasks). The
column Before gives the run time of the task before this run's changes,
measured task by task under ``FORMAL_ONLY`` with one or two tasks at a time
(llr-prove, credit-prove and pc-dec on the current design, the others in
earlier runs of their proofs). All times are in seconds.

=====================  ==========================  ========  ========  =========
Task                   Result                      Before    Wall      Processor
=====================  ==========================  ========  ========  =========
pc-enc                 Passed                      18        19        16
pc-dec                 Passed                      526       516       486
pc-enc-cover           Passed                      5         6         5
pc-dec-cover           Passed                      20        22        19
llr-prove              Passed                      2,196     2,542     1,909
llr-cover              Passed                      206       194       188
handoff-bmc            Passed                      68        73        57
handoff-cover          Passed                      54        52        49
route-prove            Passed                      12        10        9
route-cover            Passed                      5         6         5
credit-prove           Passed                      1,140     1,771     1,299
credit-cover-narrow    Passed                      1,376     1,622     1,177
credit-cover-line      Passed                      912       837       660
once-link              Passed, listed              107       627       535
once-counts            Passed                      45        108       96
once-epoch             Passed                      28        43        41
once-tags              Known failure, time-out     306       1,802     138
once-wait              Known failure               1,203     1,202     1,021
once-wait-reach        Passed                      165       535       468
once-cover             Passed                      55        65        54
equiv                  Passed                      21        252       183
equiv-lane             Passed                      85        69        64
=====================  ==========================  ========  ========  =========

In this run the processor time of a task stopped at its limit misses the
solvers that were stopped with it. The runner now adds the time of the
task's live processes before it stops them, which has not yet been seen in
a whole run. The whole run took 4,192 s (70 minutes) of wall time and
8,479 s of processor time. CI gives ``make formal`` about 3 to 4 processors
for about 20 to 25 minutes, and the run does not fit. llr-prove alone needs
about 32 minutes of processor time, credit-prove and the two credit covers
11 to 22 minutes each, and once-tags and once-wait end at their limits
(1,800 s and 1,200 s). With one processor per job the other tasks would
still need about 55 minutes on the two other jobs beside llr-prove.
once-link passed in this run (XPASS), so the run failed on the stale line
of the known-failure list and on nothing else.

llr-prove is proved by abc pdr without invariants of its own, and section 7
lists the invariants that k-induction would need. pc-dec is one bounded
step of abc bmc3 over the whole flit, and its time is the solver's work on
the row and column parity chains. Two other forms were tried on the shared
machine and stopped. A split that proves the syndrome of the flips as a
lemma of its own and takes it as given in the decoder task had not decided
the lemma after 2 minutes of processor time, and pc-dec as a whole takes
6.5 to 8 minutes. smtbmc with bitwuzla had not decided the single step of
pc-dec after 6 minutes of wall time.

6 Cross-plane handoff
=====================

6.1 Harness
-----------

The harness joins two sides, each with one link-retry core per plane, and a
stand-in for route on side A. Side A sends on both planes and side B only
acknowledges. Each plane's source stamps its flits with a running count. The
checker at B requires every delivery of plane p, direct or tunneled, to carry
the count of plane-p flits delivered before it, so every plane-p flit arrives
once and in order, and a tunnel header is never delivered.

The harness is written against the failover rules of the Thurso-CCB
interface specification, section 5.6, and not against the copy handling of
the transmitter. It reads only the ports of the retry core and cuts the CRC
match and scrambler state by name, so a change inside the transmitter that
keeps those needs no edit of the harness. It assumes what is
listed in the table below.

==================================  ==========================================
Assumption                          Case of section 5.6 it stands for, or
                                    leaves out
==================================  ==========================================
One reset at the start, both        Link-up with empty sides
planes link empty after it
Each plane goes down at most once,  Failover of either plane onto the other,
in any cycle in which the other     and the loss of a carrier that still
plane is up and its tunnel is not   holds copies of the other plane's tunnel
requested                           (a nested copy). An outage of both planes
                                    (section 5.8), a carrier lost while a
                                    tunnel is requested and a second outage
                                    of one plane are left out
B's report reaches A any number     Steps 1 and 3, with g taken from B's
of cycles later, while the plane    frozen receive count of the plane
is still down
A requests the tunnel from the      Steps 3 to 5, the request falls at the
report on and keeps it until the    handoff
link reports it done
A plane may train again once, in    Training before the report ends the
any cycle after it went down, and   handoff without a tunnel. A tunnel
resumes with its receivers open     already requested is sent in full while
                                    the plane runs
The copy wait of each plane is the  The copy wait, p sends idle flits while
link's own open-copy flag of the    an item of p is open on q
other plane
Each plane's cover count reaches    Void items in place of copies that
the other plane's transmitter       their own plane has had acknowledged
Side B requests no tunnel           B sends no sequenced flit, so its tunnel
                                    would hold a header alone
Any flit may be dropped, or         Link retry on both planes
replaced by any value and flagged
as uncorrectable, in both
directions
A link that stops at a retry limit  The retraining that follows a retry
stays stopped, unless its plane's   limit is left out
outage is still to come
Full width, no lane hold, no lane   Covered by the link retry proof
code, the lane unit always ready,
CRC match and scrambler state free
==================================  ==========================================

The sizes are those of the link retry proof: 3-bit sequence numbers, a
4-flit replay buffer, at most 4 flits outstanding, an ack time-out of 6
cycles and retry limits of 3. The slots are 23 bits wide, so that a void
item carries its whole outage field. The source's count sits in the top 3
bits, which overlap the outage field only in flits that are not plane-down
messages.

6.2 Covers
----------

A cover task fails unless it reaches every one of its covers within its
depth. The task cover searches the whole environment. The tasks cover_deep
and cover_nested each follow a single trace of it, which the harness fixes
by assumptions, because a search of the whole environment slows down too
fast to reach the wraps. In both no flit is dropped or corrupted, plane 1's
source always offers, every report and every training comes in the first
cycle the rules allow, and every register and RAM word without a reset
starts at zero. In cover_deep plane 1 goes down at once and plane 0 once it
has taken 3 flits. In cover_nested plane 0's source stops at 3 flits, plane
0 goes down when they are all acknowledged, so that its tunnel is the header
alone, and plane 1 goes down in the cycle after that tunnel is done, with
the header still on its way to B. Such a trace is also a trace of the whole
environment, so its step is an upper bound on the first step at which the
cover can be reached. Every cover trace is also checked against the
assertions, so the traces of cover_deep and cover_nested each run through
wraps of both planes, and the second through a nested copy as well, without
a failure. That is a result for two traces and no proof.

The covers and the steps at which they were reached are listed below.

==========================  ============================================  ============  ====
Cover                       Reached when                                  Task          Step
==========================  ============================================  ============  ====
cover_empty_tunnel          Plane 0's tunnel is done with no flit in it   cover         9
cover_no_tunnel             Plane 0 trained before the report and         cover         11
                            delivers again without a tunnel
cover_back_copies_open      Plane 0 trained while its copies were open    cover         16
                            on plane 1, and delivers after the wait
cover_tunneled              Two flits tunneled, then a plane-0 delivery   cover         18
cover_plane1_after          A plane-1 delivery after a tunnel with flits  cover         18
cover_void                  A void item reaches B intact, then a          cover         22
                            delivery follows                              cover_deep    40
cover_back_in_tunnel        Plane 0 trained during its tunnel             cover         23
cover_nested                B's tunnel sink passes a copy that is itself  cover         23
                            a tunnel header, then that copy's carrier     cover_nested  53
                            delivers
cover_wrap_1                From its tunnel request on, plane 1 takes 8   cover_deep    66
                            new flits and B delivers the eighth, after a
                            copy wait of plane 1
cover_wrap_0                The same for plane 0                          cover_deep    69
cover_wrap_both_nested      Both wraps and a nested copy in one trace     cover_nested  84
==========================  ============================================  ============  ====

6.3 Result
----------

The proof is bounded at 26 cycles (task bmc, abc bmc3). It passed in 749 s
run alone, and in 857 s within ``make formal-handoff``, which ran its four
tasks two at a time in 1,115 s, both at a load average of 40 to 60. The
bound reaches a void item (step 22) and a nested copy (step 23), but not a
wrap of the sequence space, so it falls short of the requirement, which
asks for a wrap on both planes with a nested copy within the bound. The
earliest wrap found is at step 66, and a trace with both wraps and a nested
copy at step 84. A stale copy needs a plane to number 8 flits after a copy
of the same number was left open on the other plane, which takes a wrap.

Each further cycle roughly doubles the run time of abc bmc3, as the table
below shows for the bmc task. A depth of 66 is therefore far out of reach.

=====  =========================
Depth  Time to pass, cumulative
=====  =========================
22     27 s
23     56 s
24     123 s
25     312 s
26     734 s
=====  =========================

The two deliberate test bugs below are applied by a define to a copy of
the harness, never to the design, and are not part of ``make formal``. The
second shows that the bound reaches a mistake in the handling of nested
copies, and the first that it does not reach one that needs a wrap.

===============  ==========================================  =====================================
Task             Deliberate test bug                         Result
===============  ==========================================  =====================================
bmc_nowait       The copy wait is cut                        No failure within 25 cycles (230 s)
bmc_header_lost  Each receiver is not told that a tunneled   Fails at step 21 on no_header and
                 copy is itself a tunnel header              order_ahead (30 s)
===============  ==========================================  =====================================

An unbounded proof by k-induction needs invariants of the retry core that
relate the replay buffer, the acknowledged and next sequence numbers, the
receiver's expected number, the open copies on the carrier and the cover
counts. Those invariants are not written. The unbounded task prove (abc
pdr) was stopped after 42 minutes on this harness, at a load average of 50
to 60. It proved the two no_header assertions, one per plane, in frame 7,
so a tunnel header is never delivered at any depth, and the six order
assertions were still open at frame 17. The task is not part of ``make
formal``. In simulation the handoff testbench drives a late copy after a
wrap (phase late_copy, test FT-3) and a failure of the carrier during a
copy wait (phases carrier_lost, carrier_lost_run and carrier_back). No
proof covers the late copy.

7 Link retry
============

7.1 Harness
-----------

The harness joins two retry cores over abstract channels, one in each
direction. Each side stamps the flits it offers with a running count, and
the checker at the other side requires every delivery to carry the count of
the flits delivered before it. The flits accepted and not yet delivered are
also held at 4 or fewer, so no delivery a whole count space ahead can pass.
The sizes are 3-bit sequence numbers, a 4-flit replay buffer, at most 4
flits outstanding, an ack time-out of 6 cycles and retry limits of 3. The
inputs are driven as the table below gives.

==========================  ===============================================
Input                       Behaviour in the harness
==========================  ===============================================
Flit offers                 Any cycle, on both sides
Lane holds                  Any cycle, on both sides
Channels                    Each flit delivered, dropped, or replaced by
                            any value and flagged uncorrectable
Corrected flag              Any cycle with an intact flit
Training                    Drops in any cycle and returns in any later
                            one. The first link starts empty, every later
                            one resumes with the peer's last good number
CRC match, idle fill        Free in every cycle
Park, freeze, tunnel ports  Tied off
==========================  ===============================================

7.2 Scope
---------

The proof covers go-back-N replay, acks and NAKs, the ack time-out, both
retry limits, lane holds, dropped and corrupted flits and the resume after
a link-down. The tunnel ports are tied off, so the tunnel source and sink,
the carried items and the void items of the failover rules (Thurso-CCB
interface specification, section 5.6) take no part. No item is ever
carried, so the transmitter never forms a void item, and a 3-bit slot
cannot hold the tunnel bit, so no delivered flit decodes as a tunnel header
or a void item. The proof was run again on the design with void items, and
it holds for the retry path with the tunnels idle. Tunnels and copies are
covered by the bounded handoff proof of section 6 and by simulation only.

7.3 Invariants
--------------

llr-prove is proved by abc pdr, which finds its own invariants. It took
2,196 s on its own and 2,542 s (1,909 s of processor time) within ``make
formal FORMAL_JOBS=3``, both at a load average of about 40 to 60. k-induction
would need the invariants in the table below, for each direction, and they
are not written. The last two need a copy of the next sequence number that
travels with each flit and ack through the stages, because the transmit
stages hold under lane pacing while the receive stages move every cycle.

==============================================  ==============================
Invariant                                       State it relates
==============================================  ==============================
Next number equals the checker's accepted       Transmitter, checker
count, expected number equals its delivered
count plus a delivery in the output register,
last good number is one below the expected
Acknowledged number at or below the peer's      Transmitter, peer receiver
last good, which is below the next number,
with at most 3 flits outstanding
Ready flag only with room in the window         Transmitter
Replay buffer holds the flits of the last 4     Replay buffer, transmitter
numbers written since the link was cleared,
each flit equal to its number
Replay pointer inside the written numbers       Transmitter
while a replay runs
Every sequenced flit in the transmit and        Transmit stages, channel,
receive stages carries its own number           receive stages
Every such number lies in a window below the    Transmit and receive stages
next number that is narrower than the number
space, in the order of the stages
Every ack on the way back is at most 4 below    Peer transmitter, receive
the peer's last good number and never ahead     stages
of it
Carried items, void bound and tunnel sink       Transmitter, receiver
count stay empty
==============================================  ==============================

llr-cover shows a delivery after a resume at step 11, after a replay at
step 13 and past a wrap of the sequence space at step 34. It runs to depth
36, two steps past the deepest trace. The run of section 5 still used depth
60, which changes nothing once every cover is reached.

Three faster forms were tried and not taken. A split by direction needed
2,228 s for one direction alone in an earlier run, and abc pdr with its
schedule for several outputs turned off ran slower (frame 34 after 760 s of
solver time, against 489 s). Cutting the ack timer,
the replay limit and the undecodable limit to free inputs, which only adds
behaviour, left abc pdr with 5 of 6 properties proved after 24 minutes at a
load average of about 45, no faster than the proof without the cuts, so it
was stopped.
