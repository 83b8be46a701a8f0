.. ============================================================================
.. route.rst : stream map, failover and restore control
.. ============================================================================

=====================================
Route: stream map, failover, restore
=====================================

1 Overview
==========

thc_route holds the stream-to-plane map and the epoch, and runs the
failover, restore and outage rules of the Thurso-CCB interface
specification, sections 5.6 to 5.9. It keeps one small state machine per
plane for the plane's handoff, and per stream the map entry and the reasons
that hold the stream. The link carries out what route asks for: it freezes
a receiver, sends the report that pack builds from route's body, and sends
the tunnel. Route itself moves no flit.

Every output is a register. The next-state logic works on registered
inputs from the planes and the trackers and on one report per plane from
unpack, and has no wide arithmetic besides the 24-bit recovery timer.

2 Ports
=======

The ports beyond the stream lookup and the map are listed below.

========================  ===  ========================================================
Port                      Dir  Use
========================  ===  ========================================================
``plane_up_i``            in   Plane trained and carrying flits
``link_down_i``           in   One-cycle pulse from link retry when the plane went down
``llr_idle_i``            in   Every flit sent on the plane is acknowledged
``last_good_i``           in   Last in-order sequence number the receiver delivered
``force_down_o``          out  One-cycle pulse that retrains the plane (thc_top ORs it
                               into the plane's ``retrain_i``)
``state_kept_i``          in   This side is kept (links resume rather than start empty)
``peer_lost_i``           in   One-cycle pulse when the peer is declared lost
``peer_seq_valid_i``      in   Per plane, the peer's training blocks carry last_good
``peer_last_good_i``      in   Per plane, the peer's last_good of both planes
``pdown_valid_o``         out  Report to send on that plane, held until taken
``pdown_o``               out  Report body (tunnel clear)
``pdown_ready_i``         in   Pack takes the report
``pdown_rx_valid_i``      in   Plane-down message received on that plane
``pdown_rx_i``            in   Its body. Tunnel headers, and reports whose outage count
                               is not the plane's current one, are dropped here.
``rx_freeze_o``           out  Level. The plane's receiver delivers nothing from the wire
                               (low again once the plane trains during its tunnel)
``tunnel_valid_o``        out  Level. Send this plane's flits after ``tunnel_from_o``
                               over the other plane
``tunnel_done_i``         in   Pulse when the last tunneled flit is taken
``old_open_i``            in   A tracker holds an entry of an older epoch
``recovering_o``          out  STATUS.RECOVERING
``recovery_done_o``       out  Pulse for INT_STATUS.RECOVERY_DONE
``err_recovery_tmo_o``    out  Pulse for ERR_RECOVERY_TMO
``err_link_down_o``       out  Pulse for ERR_LINK_DOWN, with ``err_link_down_info_o``
========================  ===  ========================================================

3 Plane states
==============

Each plane is in one of the states below. A plane that is not in PL_UP has
its receiver frozen. The states PL_FORCE to PL_TUNNEL are a failover
handoff, which the other plane carries and which needs that plane in PL_UP.

==========  ==================================================================
State       Meaning
==========  ==================================================================
PL_DOWN     Down, no handoff open. Also the state of both planes in an outage.
PL_UP       Usable. Only a PL_UP plane carries a stream.
PL_FORCE    The peer reported the plane down while it was up here. Route has
            pulsed ``force_down_o`` and waits for the plane to drop.
PL_FREEZE   Two cycles in which the freeze takes hold. ``last_good_i`` is
            sampled in the second, after the last possible delivery.
PL_REPORT   The report (plane, g) is offered on the other plane.
PL_WAIT     The report is taken. Route waits for the peer's report.
PL_TUNNEL   ``tunnel_valid_o`` with the peer's g until ``tunnel_done_i``.
==========  ==================================================================

4 Transitions
=============

The transitions are listed below in the order of their priority within one
cycle. The carrier is the other plane, and a handoff state is any of
PL_FORCE to PL_TUNNEL.

==============  =========================================  ==========  =====================================
From            Event                                      To          Action
==============  =========================================  ==========  =====================================
PL_UP           ``link_down_i`` or ``plane_up_i`` low,     PL_FREEZE   Streams on the plane move to the
                carrier in PL_UP                                       carrier and are held. Epoch + 1.
PL_UP           Peer's report for the plane, carrier up    PL_FORCE    As above, ``force_down_o``,
                                                                       ERR_LINK_DOWN
PL_UP           Either of the above, carrier not up        PL_DOWN     Map kept, plane marked untunneled
PL_TUNNEL       Carrier leaves PL_UP, plane still down     PL_TUNNEL   Request kept across the outage
                                                                       (section 7)
Handoff         Carrier leaves PL_UP, other cases          PL_DOWN     Handoff abandoned, plane marked
                                                                       untunneled, its stream holds move to
                                                                       the outage rule
PL_FORCE        Plane dropped (link-down or up low)        PL_FREEZE
PL_FREEZE       Plane trained (``plane_up_i`` high after   PL_UP       Handoff ends (section 4.1)
                a low), carrier in PL_UP
PL_REPORT       Same                                       PL_UP       As above
PL_WAIT         Same                                       PL_UP       As above
PL_FREEZE       Second cycle                               PL_REPORT   g = ``last_good_i``
PL_REPORT       ``pdown_ready_i`` of the carrier           PL_WAIT
PL_WAIT         Peer's report seen (stored from any        PL_TUNNEL   ``tunnel_from_o`` = peer's g
                earlier state)
PL_TUNNEL       ``tunnel_done_i``, plane not trained, or   PL_DOWN     Streams held for the plane released
                carrier idle after ``tunnel_done_i``
                with the plane trained
PL_DOWN         ``plane_up_i`` after having been low,      PL_UP       Restore follows (section 6)
                other plane in PL_UP
PL_DOWN         Same, no plane in PL_UP                    PL_UP       First plane back (section 7)
==============  =========================================  ==========  =====================================

A plane returns to PL_UP only after ``plane_up_i`` has been low since it
left PL_UP, so a plane that is still dropping is not taken back. No plane
comes back in a cycle in which another leaves PL_UP.

4.1 Training during a handoff
-----------------------------

A plane that trains before its tunnel is requested (PL_FREEZE, PL_REPORT
or PL_WAIT) leaves its handoff at once for PL_UP. Route stops offering its
report (pack drops one it still holds when the plane comes up, and one
already numbered on the carrier reaches the peer with the old outage count
and is dropped there), a stored peer report is cleared, and
every stream held for the handoff moves back to the plane and is released
in the same cycle, so the epoch advances once. The link resumes from the peer's last good number
and replays those streams' flits on the plane itself.

A plane that trains in PL_TUNNEL stays there, because the header may
already be on the carrier. Its receiver is released from the cycle after
it trains, and its own transmitter stays idle while ``tunnel_valid_o`` is
high (Link-level retry, section 10.1). On ``tunnel_done_i`` route keeps the
request, which also keeps new traffic off the carrier, until the first
cycle with ``llr_idle_i`` of the carrier, so that every tunneled flit is
acknowledged before the plane numbers new flits. The plane then passes
through PL_DOWN to PL_UP, and its stream comes home by a restore. A plane
that trains after its tunnel has ended needs nothing from route, because
the link holds its transmitter until the carrier has acknowledged the
tunnel (copy wait, Link-level retry, section 10.2). The hold above is kept
for the plane that trains during its tunnel, although the copy wait alone
would cover it, and it keeps new traffic off the carrier until the idle.

Each plane has an 8-bit outage count, which steps at every rise of
``plane_up_i`` and is cleared by ``peer_lost_i`` and reset. It is sent in
every report, and a received report with another count is dropped before
it can store a g, force the plane down or log an error.

5 Stream holds
==============

A stream is held while any of the reasons below applies. ``stream_hold_o``
and ``stream_plane_o`` change in the same cycle, and the epoch advances by
one in the cycle after every map change and at no other time.

=============================================================  ==========================================
Reason                                                         Ends
=============================================================  ==========================================
No plane in PL_UP                                              A plane comes back (section 7)
Handoff open for a plane the stream rode                       ``tunnel_done_i`` of that plane
Restore drain of the stream                                    Move home, or the drain limit (section 6)
Second drain round of the other stream                         Move home, or the drain limit (section 6)
=============================================================  ==========================================

6 Restore
=========

A stream s that rides the other plane starts a drain when plane s and the
carrier are both in PL_UP, no handoff is open for s and no other drain or
back-off is running. The drain holds s. After at least DrainSettle cycles
(4), the first cycle with ``llr_idle_i`` of the carrier moves s home, which
releases it and advances the epoch. The settle time covers pack's map
register and flit register, so no stream-s flit can still be on its way to
the carrier's link retry when the idle is read.

The idle condition is stronger than the one the specification asks for
(the ack of the last flit that carried stream s), because route sees no
sequence numbers. Under steady traffic of the other stream the carrier
never idles, so after DrainLimit cycles (2,048) without an idle cycle the
drain holds every stream for a second round. The carrier then sends no new
sequenced flit and idles within an ack round trip, after which s moves home
and both streams are released. If the second round also reaches
DrainLimit, for example while the carrier replays, the drain gives up,
releases both streams on their planes and is tried again after
DrainBackoff cycles (2,048). A drain therefore holds a stream for at most
2 x DrainLimit + 3 cycles.

7 Outage and peer lost
======================

A plane that goes down with no plane in PL_UP, or whose handoff is
abandoned, is marked untunneled. The map is kept and both streams are held.

A plane in PL_TUNNEL keeps its request when its carrier goes down, because
the carrier's resume replays the tunnel items it had taken and the tunnel
source goes on from there. If the carrier comes back first, it takes every
stream, both streams stay held and the tunnel ends with ``tunnel_done_i``
as usual. If instead the tunneled plane's ``plane_up_i`` rises first, the
request is dropped and the plane is marked untunneled. No plane comes back
in that cycle, so that in the next one the two planes come back by the
rule below, with the tunneled plane's own resume in place of its tunnel.
If both rise in the same cycle, the request is kept. The peer's receiver
may have taken the tunnel header, and it counts the items it still expects
against whatever follows on the carrier, so a new tunnel there would be
taken as the old one's items. The carrier comes back first, and the
tunneled plane finishes its tunnel as a plane that trained during its
tunnel (section 4.1), its transmitter yielding until the carrier has every
item acknowledged.

The first plane r to come back takes every stream. Its own replay buffer
replays at resume inside link retry. If the other plane o is untunneled,
this side is kept and r's training blocks carried the peer's last_good
values, route puts o in PL_TUNNEL with ``tunnel_from_o`` equal to the
peer's last_good of o from r's training, and both streams stay held until
``tunnel_done_i`` of o. Otherwise both streams are released at once. The
plane that did not come back first returns to PL_UP when its tunnel is
done, and its home stream then comes back by a restore. When o went down in
the cycle before r came back, the request rises in the cycle in which o's
park enable does, and the link parks the flit pack built for o before its
tunnel source starts (Link-level retry, section 10.2).

If both planes come back in one cycle and a tunnel would be due, neither
plane tunnels, because a tunnel of a running plane holds that plane's own
transmitter idle until the tunnel ends. Both planes go to PL_UP, each
resumes its own flits, and both streams are released. Each stream goes to
the plane it was last released on, where its unacknowledged flits wait.
This rule is not used after the outage dropped a started tunnel, because
the carrier's resume repeats only the part of that tunnel it had sent.
Plane 0 is then taken as first and plane 1 as the plane to tunnel, and
plane 1's transmitter yields to its tunnel until it is done. Since a
started tunnel is kept when both planes train in one cycle, this case
needs a dropped tunnel followed by the return of both planes in one cycle
before either is up again, which the rules above do not produce.

A plane-down report of plane p that this side has made may still be on
its carrier when p links again. thc_report_hold, beside route in thc_top,
counts p's link-ups from the handoff of the oldest such report and holds
p's training (``hold_i`` of thc_plane) at 255 of them, until the carrier
has the report slot of pack and its flit register empty and every flit
acknowledged, or the peer is lost. The peer therefore never matches the
report's outage count after it has wrapped.

``peer_lost_i`` abandons every handoff, clears the untunneled marks and all
holds except the one for no plane in PL_UP, and ends a recovery without
RECOVERY_DONE, so no tunnel follows. The cleanup clears link retry on both
planes (Link-level retry, section 7): the plane that links first starts
empty, and the other resumes from cleared numbers on both sides.

8 Recovery
==========

The recovery tracking is in thc_route_recovery, instantiated in
thc_route.

A recovery starts at every map change and ends when the trackers report no
entry of an older epoch. The handoff is the cycle in which the last stream
hold ends after the change: ``tunnel_done_i`` for a failover, the move for a
restore, the release of the first plane back after an outage. The tracker
count lags an epoch change by a few cycles, so ``old_open_i`` is trusted
only OpenSettle cycles (8) after the last change and only with no stream
held.

The recovery signals behave as listed below.

======================  ==============================================================
Signal                  Behaviour
======================  ==============================================================
``recovering_o``        Set from the map change until recovery is complete
``recovery_done_o``     One pulse when the count is zero after the handoff
``err_recovery_tmo_o``  One pulse if the count is not zero RECOVERY_TIMEOUT cycles
                        after the handoff, raised one cycle after that check.
                        ``recovering_o`` stays set.
======================  ==============================================================

9 Top-level wiring
==================

``force_down_o`` is ORed into the plane's ``retrain_i``, so a report for an
up plane takes it down through training. The llr then reports link-down
with the training cause, which logs no error of its own. ERR_LINK_DOWN
comes from route alone. ``old_open_i`` is the OR of the three trackers'
flags.

``rx_freeze_o``, ``tunnel_valid_o``, ``tunnel_from_o`` and
``tunnel_done_i`` connect to the plane of the same index (section 10.5 of
the link-retry description).

10 Verification
===============

The checks of route are listed below.

==========================  ==================================================================
Check                       Covers
==========================  ==================================================================
``make test-route``         Unit bench with two plane models, a peer and a link model: kill of
                            each plane, the peer's report before, with and after link-down,
                            report for an up plane, tunnel header dropped, both planes down in
                            both orders with the handoff open (tunnel kept or dropped) or
                            complete, both back at once,
                            peer lost, restore idle and under steady traffic, drain give-up
                            and retry, recovery done and a 200-cycle RECOVERY_TIMEOUT, a plane
                            that trains before its tunnel request (FT-6) followed by the
                            peer's stale report (FT-1), a plane that trains during its
                            tunnel, and a report with the previous outage count for an up
                            plane. On each plane the link's own replay or undecodable limit
                            meets the peer's report at offsets of -3 to +3 cycles. The link
                            model pulses link-down in the cycle after the limit and drops the
                            plane one cycle later, so a report at offset 0 is taken before
                            link-down. Every offset must end in one own report, a tunnel from
                            the peer's g, release on the carrier and a restore, with the epoch
                            stepping once at the drop and once at the restore, and with
                            ERR_LINK_DOWN and a forced retrain only for a report taken before
                            link-down. The time from the loss of a plane to its report must be
                            the event cycle and two PL_FREEZE cycles, the same for a drop
                            through training, a forced drop and a link limit.
                            The same target runs tb_report_hold on thc_report_hold:
                            plane 0 flaps about every 100 cycles while its reports stay on the
                            carrier for 1 to 40 cycles per stage, or for 30,000 to 40,000 in
                            every second 100,000 cycles. The peer's count match of each
                            delivered report is checked against the bench's own outage count,
                            and in the long holds plane 0 must be held after 128 to 255 link-
                            ups. On a copy without the hold, 1,105 link-ups passed with a
                            report in flight and the run failed.
``make formal-route``       Unbounded proof with free inputs (DrainLimit 6): a stream comes
                            back on another plane only after that plane's tunnel was taken, a
                            peer lost, a link from empty or a move home with the carrier
                            idle. The epoch steps once per map change. A report never names a
                            plane that carries a released stream. A hold ends the cycle after
                            a tunnel_done accepted with the carrier in PL_UP and the plane
                            down, and with both
                            planes up and no events a
                            hold lasts at most 2 x DrainLimit + 3 cycles. A plane is forced
                            down only by a report that carries the outage count the harness
                            keeps by the specification.
Assertions in thc_route     Hold while a handoff is open, handoff closed only by tunnel_done,
                            by the plane training before its tunnel or with every stream
                            held, epoch once per map change, no report for an up plane,
                            released streams on PL_UP planes, tunnel only with the carrier up
                            or down, never in a handoff of its own, a handoff without a
                            tunnel request ends when its plane trains, a report with a stale
                            outage count forces nothing down
==========================  ==================================================================
