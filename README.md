# Thurso-CCB

Thurso-CCB is a dual-plane coherent backplane bridge in SystemVerilog. One
`thc_top` instance joins the coherent fabric of a socket die to one peer
socket over two planes of 18 lanes, 64 bits per lane per cycle at 480 MHz
(30.72 Gb/s per lane). On the die side it speaks a four-channel coherent
interface (request, snoop, response, data) with 64-byte lines, MOESI states
and per-channel credits. The specification is `doc/interface.rst`.

```
   die side                                                        backplane side
               +----------+   +-----------+   +-------+   +--------+   +-----+   +------+   +-------+
   d2b_* ----->|          |-->|  out_trk  |-->|       |-->|  pack  |-->|     |-->|      |-->|       |--> phy_tx_o[p]
               | fab_port |   |  in_trk   |   | route |   |        |   | llr |   | lane |   | train |
   b2d_* <-----|          |<--| snp_retry |<--|       |<--| unpack |<--|     |<--|      |<--|       |<-- phy_rx_i[p]
               +----------+   +-----------+   +-------+   +--------+   +-----+   +------+   +-------+
                                                          llr, lane and train once per plane p = 0, 1
   APB4 -----> csr -----> irq_o
```

## Features

The items below are built and covered by the tests named.

| Feature | Covered by |
|---|---|
| Flit of 18 lanes by 64 UI with the parity product code: single flips corrected, every double flagged | `make test-lane`, `make formal-pc` |
| CRC-32 as zlib's crc32, pipelined; link retry with 8-bit sequence numbers, cumulative ack, NAK only on a failed check, go-back-N from a 256-flit replay RAM | `make test-llr`, `make test-link`, `make formal-llr` |
| Link retry resumed across a retrain when both sides keep their state | `make test-llr`, `make test-link` (kill runs) |
| Training: block lock at any bit offset, straight or reversed lane order, deskew, lane maps, kept-or-empty state held by each plane from its first ack_seen, a go wait that trains again when the peer does not follow, lanes failing lock moved to the spare | `make test-train`, `make test-link` |
| Lane health: statistical detector, raw-copy compare, isolation-and-check, spare steering and half width through the lane-code handshake | `make test-lane`, `make test-link` |
| Per-stream class queues and credits, flit builder, banked receive queues, two-pool data store | `make test-pack` |
| Die port with per-channel credits, a 32-entry request queue per stream ahead of out_trk's two banks and a receive buffer per tracker; outbound tracker that grants writebacks on the die and sends each one as a single link message with its line, and peer-lost completion | `make test-outtrk` |
| Inbound tracker split by stream, each half taking two die responses and one line a cycle, with duplicate suppression, acknowledgement table and peer-lost cleanup; a snoop wait queue per stream for new snoops that find no snoop entry, retained line or die room, so retries and acknowledgements never wait behind them; snoop retry with snoop IDs per stream, generation bits, retained responses and an expiry wheel that sends a retry exactly SNP_TIMEOUT + 1 cycles after its send; request answers ahead of snoop answers toward pack with a bounded wait for each, and a b2d merge of the halves that lets a passed-over half lead next | `make test-intrk`, `make test-b2d` |
| APB4 registers, first-error log, interrupts, counters; C header `sw/thc_regs.h` generated from the register tables | `make test-csr` |
| Two bridges end to end over the backplane model with MOESI fabric models and a reference model | `make test-top` |
| Plane failover: receiver freeze, plane-down report, tunneled replay of the dead plane's flits over the survivor, copies that their own plane has had acknowledged replayed as void items (rule R9), restore with drain, outage of both planes, both planes training in one cycle with a tunnel open, training held before the outage count could wrap, an abandoned tunnel's header sent again cut to the items taken, and once the receiver has taken that header its items sent again as empty items (with an outage value of their own, so outside a count they end nothing), the count ended by the carrier's own tunnel header, a new tunnel header that replaces an abandoned tunnel's count, held items dropped once the carrier's own ack covers their header, copies of a plane's own tunnel headers sent as empty items of the other plane, nested runs counted whole, and a flit built for a plane as it goes down parked before its own tunnel source starts | `make test-route`, `make test-llr`, `make test-top-failover`, `make formal-route`, `make formal-handoff` |
| Three sockets in a full mesh (six bridges) with a fabric model per socket and one reference model of every line's value and holders: snoops to both peers, die backpressure, socket reset with peer-lost cleanup, writebacks already in the receive queues completed with the home | `make test-mesh` |

Plane failover, restore and the outage of both planes run end to end at the
top level (route's failover machine, the link's tunnel source and sink, and
their wiring in thc_top). A hold-time monitor bound into each bridge of the
two-socket bench prints, at the end of each throughput run, the mean hold of
out_trk and in_trk entries by kind and stage beside its budget, each bank's
occupancy, the credit waits, snoop-ID and retained-line occupancy and the
run's limiting resource.

## Use

`make lint test elab` is the test command. CI (`.ci/run`) installs the
packages it needs and runs lint, the tests, the elaboration check,
coverage, the proofs (`make formal`) and the mutants side by side on an 8-core machine,
each part with its log in `build/ci/`. The proofs take three slots of their
own and the other parts share the rest through one make job server. It
ends with one line, `N passed, N failed`, over the parts and fails if any
part fails. On the current design, with an empty HOME, the whole script
passed in 5,966 s on a machine also running layouts: lint (186 s),
elaboration (9 s), the proofs (3,139 s, two listed tasks XFAIL), the
mutants, the tests (5,965 s) and coverage (5,138 s).
These times are past the half hour aimed at. `CI_PARTS` chooses the parts. The tools and their versions are listed in
`tools/README.rst`.
Other targets:

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on the full and reduced builds, with and without the RAM macros |
| `make test` | every unit and top-level bench on fixed seeds, `TEST_JOBS` simulations at a time (6 by default); each run's log is under `build/test/<bench>/`, and `build/test/summary.txt` gives each bench's result, wall time and longest run |
| `make test-<bench>` | one bench, its runs side by side |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make coverage` | the benches of `make test` built again in Verilator: line and branch coverage of `rtl/` per file and in total (90% of each wanted, exclusions with their reasons in `dv/coverage/exclusions`, each found by the text of its lines, and the report fails when that text changes) and the test plan's cover points by name; report in `build/coverage/report.txt` |
| `make formal` | every SymbiYosys and eqy proof task, `FORMAL_JOBS` (4) at a time, one line per task with its time; a task listed in `formal/known_failures` reports XFAIL only if it ends as its entry expects |
| `make model` | the rumur models of the protocol and of the in_trk pipeline |
| `make mutants` | the one-line RTL mutants of the units in `dv/mutants/units_in_ci`, `MUTANT_JOBS` rows at a time (2 by default) |
| `make synth` | full-size synthesis at the ASAP7 slow corner, 480 MHz; fails if the ideal-clock slack or the layout estimate's slack is negative |
| `make pnr` | the reduced build laid out unit by unit, then as a whole: each unit of `PNR_UNITS` (thc_plane with Plane 0, thc_plane_1 with Plane 1, thc_pack, thc_unpack, thc_fab_port, thc_snp_retry, thc_out_trk, thc_in_trk) through synthesis, the stock flow, its abstract (LEF and a timing model per corner), the report check and equivalence, then thc_top with every unit as a block and its own logic (thc_top, thc_txn, thc_csr, thc_route, thc_peer, thc_report_hold, thc_rsp_merge, thc_rsp_dispatch, thc_rst_sync) placed and routed between them; `PNR_JOBS` (2) units at a time; a status line per unit in `build/pnr/status` and a failure if any fails. `make pnr-one PNR_TOP=<unit>` runs one unit, and `make pnr-synth`, `pnr-flow`, `pnr-report` and `eqcheck` its steps. The report check judges every net routed, the router's DRC count and the worst slack of every path group (asynchronous, clk, clk_io) at each corner, setup and hold, and `syn/report_case` holds a small case that it fails on a port path |
| `make eqcheck` | the routed (or synthesized) netlist against its RTL |
| `make gls` | the reduced build's synthesized netlist in the two-socket bench (test smoke), started from X, with a check that every control output is known once reset ends |
| `make test-top-failover` | the top-level failover, restore, outage, reset and peer-lost runs (part of `make test`) |
| `make test-top-park` | the top-level runs in which plane 0 is lost in the cycle in which plane 1 links after training (also in `make test-top-failover`) |
| `make test-top-snoop` | snoop retries crossing SNP_DATA answers over a 96-cycle wire, and an outage of both planes longer than SNP_TIMEOUT under that load (also in `make test-top-failover`) |
| `make test-top-storm` | random storms of plane events under heavy traffic on fixed seeds (not part of `make test`, see Known issues) |
| `make test-top-limit` | the top-level runs in which a peer's plane-down report meets the plane's own undecodable or replay limit (also in `make test-top-failover`) |
| `make test-mesh` | the three-socket mesh bench on short fixed seeds (part of `make test`) |
| `make test-mesh-long` | the mesh bench on longer seeds, 1% lane faults |
| `make target3` | the 1,000 two-lane fault cases of target 3, `TARGET3_JOBS` (6) at a time |
| `make test-lane-sweep` | one faulty lane of each kind on each code lane, at 1% of flits and on every flit, on the lane testbench |

The full build has 512 out_trk entries, 256 in_trk entries, 64 snoop entries
and 256 snoop IDs. `rtl/thc_reduced.f` selects the reduced build (64, 32, 8
and 32). It is 1,124,756 cells after synthesis, past what the flow here placed
in the time available, so place and route runs unit by unit from the same
settings (`syn/config.mk`, `syn/thc_top.sdc`).

## Measured results

The figures below were measured by the make target named. The targets are those
of the Thurso-CCB requirements. Rows marked (earlier design) were measured
before the split intake and the failover fixes described here and were not
run again.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Data slots busy, one plane, 400 ns round trip, random reads, writebacks and snoops | at least 90% | 99.9% and 95.4% (the two directions) | `make test-top` (target1) |
| Data slots busy, both planes | at least 90% each | 82.2% to 82.8% over 40,000 cycles after a 30,000-cycle warm-up | `make test-top` (target1_both) |
| Data slots busy, even read, writeback and snoop mix | at least 90% | 68.1% and 68.3% on one plane, 52.9% to 53.3% on both, over 40,000 cycles after a 30,000-cycle warm-up | `make test-top` (even_mix, even_mix_both) |
| Failover (target 2), resume: plane 0, plane 1 or one direction of plane 0 killed under target-1 traffic; from link-down detection (the first STATUS read over APB that shows the plane down) to the first new message of the dead plane's stream at the peer's PHY (its send on the survivor plus the 64-cycle backplane delay) | within 2,000 cycles | 314 and 318 cycles (plane 0), 314 and 306 (plane 1), 350 and 450 (one direction), one figure per socket | `make test-top-failover` (t2_kill_p0, t2_kill_p1, t2_kill_one_way) |
| Failover (target 2), every transaction completes exactly once across the kill | reference model sees each once | met, in order and without loss | `make test-top-failover` (same runs) |
| Rule R9: tunneled copies replayed by the carrier after more than 256 - k new numbers of the copied plane | every flit once, in order | passes: 148 of 159 copies sent as void items after 183 new plane-0 numbers (carrier_wrap); 77 void items and 71 full copies (carrier_part), 78 and 70 with both planes back in one cycle (carrier_both), a second tunnel header held 151 cycles behind held copies (carrier_again); before the fix carrier_wrap lost 73 flits | `make test-llr` |
| Carrier of a tunnel lost after the receiver took the tunnel header, the tunneled plane back first, a flit parked behind the carried items (loss swept over the tunnel) | every flit once, in order, the parked flit included | passes: 11 of 17 runs (seed 1) and 12 of 17 (seed 2) take the header and deliver the parked flit once; before the repair each of those runs lost it on both sides | `make test-llr` (carrier_cut_header) |
| Peer lost with 96 writeback lines in the home side's receive queues | the home's memory holds each written value | 96 of 96 (both the two-socket bench and the mesh) | `make test-top-failover`, `make test-mesh` (peer_lost_wb_queue) |
| Reset of the bridge alone, in mid-traffic, cut into an APB access, for one clock edge, and a first access in the cycle after it ends, with die messages and credits driven during the reset | no transfer accepted in reset, the specification's outcome after it | passes (reset_alone, reset_mid_traffic, reset_first_access, reset_peer_mid, reset_ports_alone, reset_ports_mid, reset_ports_cut, reset_ports_short, reduced reset_ports_mid) | `make test-top-failover` |
| Peer retry meeting the die's clean snoop answer, swept one cycle at a time | the answer sent again with the retry's epoch in exactly the three cycles of specification section 3.7, one answer at the home | passes: resent at 3 consecutive offsets | `make test-top-failover` (resend_meets_answer) |
| Failover (target 2), survivor data slots busy after the kill, each direction, over 100,000 cycles | at least 85% | 94.0% and 94.0% (plane 0 killed), 92.0% and 92.9% (plane 1), 93.5% and 93.7% (one direction) | `make test-top-extra` (t2_long_p0, t2_long_p1, t2_long_one_way); the t2_kill runs print it over 5,000 cycles without a check (earlier design) |
| Failover (target 2) under a writeback flood: each die writes back its dirty lines at up to 2 a cycle while it reads other lines at up to 2 a cycle, 64-cycle backplane and homes, plane 0 or plane 1 killed; data slots per direction over 16,000 cycles from 2,000 cycles after the handoff | at least 85% each way, every transaction once | 99.9% and 99.9% with each plane killed, about 9,700 to 10,000 reads per socket in the window, resume 321 to 323 cycles; on the design before the writeback grant queue 55.4% and 51.8% in one direction, with 137 to 299 reads on the starved socket | `make test-top-failover` (t2_wb_flood_p0, t2_wb_flood_p1) |
| Failover (target 2) with every dirty line written back, six operations a cycle (ten on one plane with the other disabled) | at least 85% each way | 98.7% to 99.9%, resume 309 to 320 cycles | `make test-top-failover` (t2_wb_p0, t2_wb_p1, wb_one_plane) |
| Failover (target 2) with caches that store to lines and write back the lines their stores made dirty: six operations a cycle per die on 768 lines a stream per home, up to 1,100 open, every cache answer 1 to 4 cycles late, home accesses at 0.15 a cycle, plane 0 or plane 1 killed; ten operations and 2,000 open on one plane with the other disabled; data slots per direction over 16,000 cycles from 2,000 cycles after the handoff | at least 85% each way, every transaction once | 91.1% to 99.9% in the short direction with a plane killed (seeds 113 to 117), 91.7% on one plane (seed 118); the same runs gave 91.0% to 99.8% on the design before the writeback bound, so they do not show the fault that the bound mends (design review F-20) | `make test-top-failover` (t2_wb_dirty_p0, t2_wb_dirty_p1, wb_dirty_one_plane) |
| Two bridges reset together on 40 backplane wirings per build (wire delay 2 to 13 cycles, different on each plane and direction, random reversal per direction, up to six cycles of lane skew and random bit offsets), no traffic; four of them with traffic from reset; twelve with one bridge reset again after link-up | both planes up on both sides within 2,000 cycles and up to the end of the window, no error, every transaction once, no ERR_REPLAY_LIMIT | passes on every wiring (both builds, with traffic, and at the relink); on the design before the held handshake state 16 of 40 (full) and 10 of 40 (reduced) wirings left a plane up on one side and training on the other, 3 of 4 under traffic (with ERR_REPLAY_LIMIT), and 11 of 12 relinks | `make test-top` (train_sweep, train_traffic, train_relink) |
| Handshake against a model peer: the side made kept by its other plane while it sends ack_seen and the peer has gone up; a peer that sends ack_seen and no go block; a peer that shows another state | links in its held state without training again; trains again after the 1,024-cycle go wait with ERR_TRAIN context bit 30; the held ack_seen withdrawn | pass, 8 seeds (32 wirings of the first case); the first two fail on the design before the change | `make test-train` |
| Answer order toward pack in one in_trk half, pack ready in 8% to 15% of cycles with one class offering two answers a cycle | a request answer at the head goes within 2 cycles with pack ready, a snoop answer within 17 | 2 and 17 reached and met in each of the six runs; on the design before the change snoop answers waited up to 580 ready cycles | `make test-intrk` (answer order) |
| b2d merge of in_trk's halves with a die that returns one credit in the cycle of its message, two at once, one two cycles late, or at random | each half passed over at most once between its sends | met; on the merge before the change half 0 was passed over in 1,008 sends in a row | `make test-b2d` |
| Failover (target 2) with the dirty-line load above and homes that serve each line's queue 64 cycles after a request reaches its head, home accesses at 0.15 a cycle that snoop lines the peer holds and one time in five lines it does not, die credits returned 0 to 1 cycles late, plane 0 killed 4,000 cycles after both streams are on their own planes; ten operations and 2,000 open on one plane with the other disabled | at least 85% each way, every transaction once | 97.5% and 100.0% (seed 121), 100.0% and 94.7% (seed 122), resume 315 to 320 cycles; 94.9% and 100.0% on one plane (seed 123); longest snoop answer, die port to die port, 990 cycles. The same runs passed on the design before the answer order change (92.0% to 95.6% in the short direction), so they do not show that fault | `make test-top-failover` (t2_answer_p0, answer_one_plane) |
| Snoop answers behind read data: socket 0 reads home 1's lines faster than one plane carries the data while home 0 snoops lines socket 1 holds dirty, SNP_TIMEOUT 2,048 | every SNP_DATA at home 0 within 2,048 cycles of its cache's answer, no retry, no error, drain | longest wait 508 cycles; on the design before the answer order change 6,587 cycles, 107 retries and then a hang | `make test-top-failover` (answer_snoop_wait) |
| Plane 0 links again while its tunnel on plane 1 still arrives, relink swept from 120 to 440 cycles after the fault (60 to 200 on the reduced build) | every tunneled flit once and in order, requests and snoops of a stream in order at the dies | passes on both builds; on the design before the fix the relink at 180 cycles delivered a stream-0 RD_SHARED after a later request | `make test-top-failover` (relink_tunnel), `make test-llr` (relink_in_tunnel) |
| Peer lost by time-out, the planes brought back one after the other (100 to 150 cycles apart), also with both sides losing each other | LAST_GOOD 0xFF after the cleanup, no request from before the loss at a die | passes on both builds (lost_relink_01, lost_relink_10, lost_relink_both) | `make test-top-failover`, `make test-llr` (peer_lost_clear) |
| Reset of one bridge for 1, 200, 3,000 and 5,800 edges with plane delays d and d + 1 (d = 12, 30, 45), planes linking one cycle apart | no assertion error, traffic as the reference model | passes on both builds (reset_skew) | `make test-top-failover` |
| COMP_ACKs held by the caches when the peer is lost, with the die's rsp credits used up; a COMP_ACK from before the loss sent after the cleanup | the cleanup ends, training resumes, no COMP_ACK from before the loss at the new peer | passes on both builds (ack_hang, ack_hang_both, ack_cross) | `make test-top-failover`, `make test-outtrk` |
| 240 COMP_ACKs from before a peer loss released one a cycle across the link-up, then 240 fresh reads | none reaches the new peer, every rsp credit returns, the fresh reads complete with their COMP_ACKs | passes on both builds (ack_stale_release); before the loss generation in the handle, 91 of 240 reached the reset peer, which logged ERR_UNKNOWN_ID | `make test-top-failover` |
| COMP_ACKs from before a loss sent across the relink, 500 cycles later and among new reads to which the new peer gives the same k; handles held across eight losses | no COMP_ACK from before a loss on the link, every new one with its own k; no completion handed out while the die holds handles of its generation from eight losses back | passes at both tracker sizes, seeds 1 to 3 (216 to 245 old COMP_ACKs dropped per run, 108 to 142 handles held across eight losses); before the change 288 (reduced) and 329 (full) old COMP_ACKs reached the link on seed 1 | `make test-outtrk` |
| Error log, one error at a time from every source of each code: die credit returns and opcodes, unknown IDs from the die and the link, link header types and has_data bits, duplicates, credit overflows of the link classes, frames that do not line up | every field as specification sections 6 and 7.7 give | 40 of 40 cases | `make test-top` (err_log) |
| Change of lane width under traffic, eight changes | flits up to S-1 under the old map, every later flit, idle ones included, under the new map | 8 changes, 1,008 flits after S-1 checked | `make test-link` (width_turns) |
| Change of lane width while a resumed link replays its 254 undelivered flits, requested 0 to 84 cycles after the receiver's first flit | flits up to S-1 under the old map, replays with LC_GO included, every later flit under the new map; every flit once and in order | 8 changes, 416 replays with LC_GO before S-1 (10 to 94 per change), 3,344 flits checked, none under another map; the first flit of a resumed link is the idle flit with the next never-sent number, as specified, so a link whose very first flit is a replay is not reached | `make test-link` (width_resume) |
| Writeback crossing a snoop during failover: in each of 4 rounds socket 0 writes back 24 dirty stream-0 lines in the same cycle as home 1's local agent reads them unique, and plane 0 dies 20 to 140 cycles later | snoops meet open writebacks and are answered with SNP_DATA, final state I; every line keeps its value | 96 of 96 snoops met an open writeback after its WB_DATA, all answered with data; home 1 completed all 96 writebacks without a write; every line read back with its value | `make test-top-failover` (wb_snoop_failover) (earlier design) |
| Directed failover tests of the protocol models (Thurso-CCB protocol models, section 4.1) | the expected results given there | FT-2 and FT-4 pass (FT-2 with the nested copy carried exactly 255 flits after its original, FT-4 with the original snoop at socket 1 before its retry); FT-1 (the stale report dropped, stream 0 back on plane 0) and FT-6 (the handoff ends at the training, each RD_UNIQUE completes once) pass; FT-3 passes, checked by the copy wait of rule R9 (specification section 5.6): with 132 copies and the tunnel header left open on plane 0 and 132 plane-1 flits owed when plane 1 retrained, socket 0 sent idle flits only on plane 1 for the 4,804 cycles until plane 0's ack covered the copies, then socket 1 delivered the copies and 400 new plane-1 numbers in 2,000 cycles, every plane-1 number once; FT-3b (plane 0 killed in that wait, 2,127 cycles in) passes: the wait ended at plane 0's link-down, the copies went as nested copies in plane 0's tunnel, and the plane-0 flit that pack had built with 254 plane-0 flits unacknowledged was parked, so that tunnel carried 255 flits (last_good 56, tunnel_last 55) and socket 1 delivered every plane-0 and plane-1 number in order; FT-5 passes (socket 1 answers the retries with epoch 5 and logs no error) | `make test-top-failover` (ft2_nested_copy, ft4_snoop_retry, ft6_early_retrain, ft1_held_report, ft3_stale_copy, ft3b_carrier_down, ft5_retry_order) (earlier design) |
| Link credits of each class used up on both streams (the receiving die holds its credits) | never exceeded, returned once the hold ends | passes for SNP, RSP, response data and writeback data (credit_snp, credit_rsp, credit_rdat, credit_wdat; credit_snp also on the reduced build); REQ cannot run out (Known issues) | `make test-top` |
| Error responses, replay limit, lane fault at training, lane spare and half width, snoop retries on plane 1 and two in one cycle, plane 1 tunneled on plane 0 | the specification's outcome at the ports | pass (err_rsp, replay_limit, lane_train, lane_train_report, lane_detect, snoop_retry_planes, tunnel_p1); lane_detect_w512 fails on its own expectation (Known issues) | `make test-top`, `make test-top-failover` |
| Peer's plane-down report taken in the cycle in which the plane's own undecodable limit is reached: plane 0 killed from socket 0 to socket 1 only, socket 0's UNDEC_LIMIT swept from 8 to 18 under light traffic | the failover completes on both sides (both tunnel headers within 4,000 cycles), plane 0 links again and stream 0 comes home, every transaction once | passes on both builds; the two meet at UNDEC_LIMIT 12, where socket 0 logs ERR_UNDECODABLE and ERR_LINK_DOWN; a copy with route's forced plane-down left only on link-down and up low together (mutant m45) sends no tunnel header at 12 and hangs | `make test-top-limit` (report_meets_undec) |
| Peer's plane-down report taken in the cycle of the plane's own replay limit: one stream-0 read under failing CRCs (ACK_TIMEOUT 256, REPLAY_LIMIT 2), the kill of plane 0 from socket 0 swept from 583 to 607 cycles after its send | as above, stream 0 home within 10,147 cycles of the revive | passes on both builds; the two meet at offset 595; mutant m45 leaves stream 0 away from plane 0 at 595 | `make test-top-limit` (report_meets_replay) |
| The same at route alone: the link's limit at -3 to +3 cycles from the peer's report, and the time from a plane's loss to its own report | a complete handoff at every offset; the report three cycles after the loss for a drop through training, a forced drop and a link limit | passes, seeds 1 to 3; mutant m45 fails at offsets 0, -1 and -2 and sends the forced plane's report a cycle late | `make test-route` |
| Plane lost as the other plane links after training: plane 1 lost and recovered from, then plane 0 cut into each socket at a gap from plane 1's go block swept from -4 to 4, the last two gaps without a plane-0 report repeated, stream-0 requests and home snoops at every credit | every transaction once, each stream's requests and snoops in order at both dies, streams home and recovery done each round | passes on both builds (window met 5 times a gap on the full build, 9 on the reduced); the design before the park repair fails at gaps -1 and 0 (an UPGRADE delivered after a later stream-0 request, then a recovery that never ends) | `make test-top-park` (park_meets_link) |
| The same at the link: plane 0 lost in the cycle plane 1 links with a flit offered to it and its tunnel requested in the cycle of its park enable or one later, tunnels of 12 and 130 flits; and the carrier lost after the tunneled plane trained | the flit numbered inside the tunnel (tunnel_last includes it), delivered once through it, ahead of the carrier's later flits | passes, seeds 1 and 2; the design before the repair fails the three runs with the request in the park-enable cycle (tunnel_last one short, the flit delivered at its plane's resume) | `make test-llr` (park_at_once) |
| Snoop retries crossing SNP_DATA answers over a 96-cycle wire: both homes snoop the peer's dirty copies while both dies read, upgrade and write back, SNP_TIMEOUT 67 to 768 (full) and 11 to 768 (reduced) | every snoop answered and every transaction once within a drain bound derived from section 3.5 and the retained lines a stream, every snoop entry and retained line free afterwards, only ERR_SNP_TIMEOUT and ERR_STALE_EPOCH | passes: drain 2,707 to 5,219 cycles (full, SNP_TIMEOUT 67 to 256), 1,801 at 768, 7,290 to 15,698 (reduced); the design before the snoop wait queue hangs in every run but full at 768 | `make test-top-snoop` (snoop_long_wire) |
| Outage of both planes for SNP_TIMEOUT + 4,000 cycles under that snoop load, reset SNP_TIMEOUT | as above | passes, drain 1,394 cycles; before the snoop wait queue it hangs with 168 snoops open | `make test-top-snoop` (snoop_long_outage) |
| Snoop retries of dirty lines from one home at SNP_TIMEOUT 67 (and 256 on the reduced build), 64-cycle wire | every snoop answered within the drain bound (SnpIds/2 open snoops passing the peer's retained lines, one snoop life each) | passes on both builds (three runs); before the snoop wait queue each hung with every retained line of a stream held | `make test-top-failover` (retry_snoop_hold) |
| New snoops that find every retained line of a stream held, with the retries that free those lines behind them, an early reuse of a held ID, and a retry of each waiting snoop | every snoop answered, retries answered from the retained lines, waiting snoops at the die in arrival order, nothing lost or doubled | passes, six runs; the design before the wait queue stops at the cycle watchdog (seed 1, reduced seed 4) | `make test-intrk` (retries behind a waiting snoop) |
| Empty items stored by a carrier and tunneled back behind a nested header after four plane losses | every flit once, in order, both directions | passes, seeds 1 and 2; before the repair both seeds delivered plane-1 flits as plane-0 flits (102 and 83) and fired llr_rx_void_in_tunnel | `make test-llr` (nested_empty) |
| Held items of a tunnel replayed as empty items on the carrier's own link while the other plane still carries the rest of the tunnel | every flit once, in order | passes, seeds 1 and 2; with empty items coded as headers of no flits the count was ended early (292 and 294 llr_rx_void_in_tunnel failures) | `make test-llr` (empty_replay) |
| An abandoned tunnel's count still open when the carrier sends a new tunnel header of the same plane | the new header replaces the count, every flit once | passes, seeds 1 and 2; without the change side 0 delivers 17 plane-0 flits that were never sent | `make test-llr` (abandoned_renew) |
| Random storms of plane events under heavy traffic: one- or two-way cuts by zeros or noise lasting 20 to 12,000 cycles, planes back early, noise and drop bursts, events tens to thousands of cycles apart, both planes never down more than 15,000 cycles, SNP_TIMEOUT 1,000,000 | every transaction once with the right data, request and snoop order per stream, streams home, only the errors the events explain, no assertion | 11 of 13 seeds pass (full 201, 202, 205 to 209, 232; reduced 301, 302, 331); full 203 breaks stream order and full 204 ends on llr_tx_cover_in_range (Known issues). Before the copy, empty item and renewed-count repairs, full 201, 204 to 206, 208, 209, 232 and reduced 301 failed with lost order, duplicates or stale data | `make test-top-storm`, `make test-top-failover` (all but 204) |
| Interface outcomes of design review SR-8: interrupt timing, a counter read in its event cycle, prdata outside an access, RETRAIN with PLANE_EN clear, DET_THRESHOLD 0 | as the specification now states | pass (sr8_apb, sr8_det_zero) | `make test-top` |
| Zero-load latency, die port to die port, backplane excluded, every message kind that crosses the link | 32 cycles | 32 or less for every kind on both builds (SNP_RSP 32, SNP_DATA 31); before the snoop table's direct answer SNP_RSP took 35 and SNP_DATA 34 | `make test-top` (latency, latency_snoop, latency_all) |
| Single-lane fault at 1% of flits, either kind, each of the 17 code lanes | on the spare within 65,536 flits | 4,124 to 4,153 flits | `make test-lane-sweep` (earlier design) |
| Single-lane fault at 1% of flits, lanes 0, 7 and 16 | on the spare within 65,536 flits | 4,055 to 4,200 flits | `make test-link` (ones1, trans1) |
| Transition fault masked by repeated data, lanes 9, 3, 12, 8, 15 and 16 | on the spare within 65,536 flits | 3,703 to 4,296 flits | `make test-link` (masked, masked_rows) |
| Two faulty lanes, 1% of flits each (target 3) | at least 95% of 1,000 cases localized in half width | 1,000 of 1,000 (seeds 1001 to 2000) | `make target3` (earlier design) |
| Fault-free plane, single flips on one flit in 1,000 per lane | full width, no lane confirmed | 62 lanes isolated and returned per run of 150,000 flits (both directions, two seeds), none confirmed | `make test-link` (noise) (earlier design) |
| One corrupted idle flit under saturated traffic | one NAK, one replay | one NAK, one replay, 4.2% of the next 4,096 flits sent again | `make test-link` (nak) (earlier design) |
| Product code | every single flip corrected, every double flagged | proved at full flit size (encoder and decoder in two parts); in one run of `make formal` the decoder took 516 s, the encoder 19 s and the covers 28 s | `make formal-pc` |
| Link delivery, 3-bit sequence space, 4-flit replay buffer | exactly once, in order | proved unbounded (abc pdr, 2,196 s alone and 2,542 s within `make formal` on a loaded machine), rerun on the design with the void items of rule R9 with the tunnel ports tied off, so it covers the retry path and not the tunnels | `make formal-llr` |
| Credit conservation, 4-entry pools | proved | proved unbounded (2-induction, 1,771 s within `make formal`); narrowed covers show a request credit returned at step 18 (stream 0 requests, first header slot) and a write line's credit returned at step 17 (stream 1 write lines) | `make formal-credit`, `make formal-credit-cover` |
| Every accepted transaction completes once, within a stated bound after recovery (4-entry out_trk, one watched tag, per-stream request queues) | proved | not proved whole: counts and epoch proved by k-induction, and the link group by 1-induction in five tasks that each take the others' invariants from the cycle before (window, out, rows, die and grant: 44 s to 151 s in one run of these tasks); the tags task, proved on the earlier grant queue, reached its 1,800 s limit on the grant queue without entries on this machine and ended within it on a CI machine (its entry accepts either), once-wait-ack-reach shows the timed die return a COMP_ACK handle, and the wait bound is undecided (Known issues) | `make formal-once` |
| Protocol models | pass | the in_trk pipeline model with the peer-lost flush and cleanup and the snoop table's direct answer passes (2,240,280 states, 75 s); on the current design the failover model passes (312,356 states, 56 s) and its carrier-loss variant with the void items of rule R9, cut down to the snoop flow, passes (1,023,447 states, 161 s), both on two threads; the plane model stopped at its 300 s limit after about 4.78 million states on a loaded machine, and the retry, writeback and message-pipeline models were not rerun | `make model` |
| Line and branch coverage of `rtl/`, test plan cover points | 90% of lines, 90% of branches, every cover point | 98.2% of lines (1,228 of 1,250), 97.9% of branches (1,351 of 1,380), 146 of 147 cover points with 1 excluded with its reason; top-level and mesh runs on the reduced build | `make coverage` (in CI) |
| Full-size synthesis, ASAP7 slow corner, 480 MHz | no negative slack | met: +95.5 ps with an ideal clock, no failing endpoint; by the layout estimate 290 ps to spare at the clock (+81.8 ps against the 1,874.7 ps that synthesis aims at); 1,294,081 cells. Synthesis aims at nine tenths of the period (`tools/synth.tcl`), which took the ideal-clock miss of -155.2 ps on 20 endpoints at the full period to a pass with no RTL change; the worst paths now run from out_trk's intake queue into its die response queue (+95.5 ps) and from fab_port's response credits into in_trk's b2d response count (+124.3 ps) | `make synth` |
| Reduced-build synthesis, same corner and clock | no negative slack | +2.9 ps with an ideal clock and +33.9 ps by the layout estimate, 1,124,756 cells, at the full period before the nine-tenths aim; not run again with the aim | `make synth SYN_F=rtl/thc_reduced.f` |
| Mesh, random reads, writebacks and snoops over three sockets, die backpressure | every transaction completes once, every line's value as the reference model | passed, 47,898 transactions in 21,559 cycles | `make test-mesh-long` (random:11) (earlier design) |
| Mesh, the same on another seed | as above | passed, 47,991 transactions in 21,442 cycles | `make test-mesh-long` (random:12) (earlier design) |
| Mesh, plane 0 between sockets 0 and 1 killed and restored under traffic | target 2, every transaction completes once | met: no message owed after the handoff, all transactions complete once, resume 297 and 284 cycles after link-down detection (measured as in the failover rows above, one figure per socket), RECOVERY_DONE 1,078 and 968 cycles after the move back was seen | `make test-mesh-long` (plane_kill:13) (earlier design) |
| Mesh, faults of both kinds at 1% of flits on three links at once | each lane on the spare within 65,536 flits | passed, spared after 3,021, 3,024 and 3,027 flits, 35,107 transactions in 16,251 cycles | `make test-mesh-long` (lane_faults:14) (earlier design) |
| Mesh, ones-only faults at 10% of flits on two links and a transition-only fault on a third | each lane on the spare within 65,536 flits | passed, spared 3,027, 4,033 and 7,042 cycles after the faults start | `make test-mesh` (lane_faults:3) (earlier design) |
| Mesh, socket 2 reset under traffic, peers clean up and link again | every transaction completes once, first access after reset | passed, 31,885 transactions in 15,839 cycles | `make test-mesh-long` (reset_socket:15) (earlier design) |
| Mesh, plane 0 between sockets 0 and 1 killed and restored under traffic, INT_STATUS.RECOVERY_DONE polled over APB every 16 cycles | resume within 2,000 cycles of link-down detection, RECOVERY_DONE within RECOVERY_TIMEOUT (65,536 cycles) of the handoff plus 256 cycles for the polling | resume 287 and 283 cycles; RECOVERY_DONE 1,254 and 792 cycles after the move back was seen, 1,574 and 1,112 after both planes were seen up | `make test-mesh` (plane_kill:2) (earlier design) |
| Mesh, ones-only fault at 1% of flits on a lane of plane 1 from socket 0 to 1, plane 0 of that pair killed 500 cycles later and restored once the lane is on the spare; resume measured as in the failover rows above, spare as cycles from the fault start to the first P1_LANE_MAP read (every 256 cycles) that shows it | resume within 2,000 cycles of link-down detection, the lane on the spare within 65,536 flits, every transaction once with the reference model's values, recovery within RECOVERY_TIMEOUT after the failover and the restore | passed; resume 433 and 311 cycles (seed 21), 920 and 987 (seed 41), one figure per socket; spared after 3,976 and 3,451 cycles | `make test-mesh` (fault_kill_ones:21), `make test-mesh-long` (fault_kill_ones:41) (earlier design) |
| Mesh, the same with a transition-only fault | as above | passed; resume 740 and 791 cycles, spared after 3,474 cycles | `make test-mesh-long` (fault_kill_trans:42) (earlier design) |
| Mesh, plane 0 between sockets 0 and 1 killed, then a ones-only fault at 1% of flits on a lane of plane 1 from socket 0 to 1 once plane 1 carries both streams, plane 0 restored once the lane is on the spare | as above | passed; resume 283 and 289 cycles, spared after 3,125 cycles | `make test-mesh-long` (kill_fault_ones:43) (earlier design) |
| Mesh, the same with a transition-only fault | as above | passed; resume 281 and 275 cycles (seed 24), 282 and 284 (seed 44); spared after 3,633 and 3,135 cycles | `make test-mesh` (kill_fault_trans:24), `make test-mesh-long` (kill_fault_trans:44) (earlier design) |
| Mesh, a ones-only fault on plane 0 from socket 1 to 2 and a transition-only fault on plane 1 from socket 2 to 0, both at 1% of flits, while plane 0 between sockets 0 and 1 is killed and restored | each lane on the spare within 65,536 flits, target 2 on the killed pair, every transaction once | passed; resume 283 and 271 cycles, spared after 3,370 and 3,629 cycles | `make test-mesh-long` (kill_among_faults:45) (earlier design) |
| Link units alone, same corner and clock | no negative slack | thc_llr +170.3 ps (+5.2 ps by the layout estimate) with the nested-copy repair, not measured after the empty-item and renewed-count changes; thc_train +206 ps and thc_lane +158 ps on an earlier design (ideal clock) | `make synth SYN_TOP=<unit> SYN_F=<lists>` |
| Place and route of the reduced build's units, 480 MHz, slow (WC) and fast (BC) corners, `syn/config.mk` and `syn/thc_top.sdc` | every net routed, no DRC violation, no negative setup or hold slack in any path group, each routed netlist equal to its RTL | `make pnr` from a clean clone of this design, two units at a time (setup / hold slack, WC and BC, ps). Pass: thc_plane (Plane 0) 236,936 of 236,936 nets, 0 DRC, +153.8 / +600.6, +10.0 / +8.4; thc_plane_1 (Plane 1) 245,317 nets, 0 DRC, +150.6 / +606.8, +29.4 / +8.6; thc_pack 179,453 nets, 0 DRC, +251.8 / +768.5, +28.4 / +19.0; thc_snp_retry 94,628 nets, 0 DRC, +228.7 / +658.7, +38.9 / +8.6; thc_out_trk 304,116 nets, 0 DRC, +303.1 / +697.4, +24.0 / +8.7; each equivalent. Fail: thc_fab_port, 233,212 nets, 0 DRC, setup +40.9 / +549.1, hold +48.5 / -38.2 (BC, d2b_dat_valid_i to err_d2b_stream_o); thc_unpack, 8,512 router DRC violations and unrouted nets; thc_in_trk, 560 router DRC violations left and 148 shorts found by extraction, so no sign-off report (on an earlier netlist of the same RTL, synthesized at the full period, it passed alone with 422,214 nets, 0 DRC, +33.7 / +504.3, +8.6 / +1.7, equivalent). See Known issues | `make pnr` |
| Place and route of the reduced build's top with every unit as a block | as above | fails: in `make pnr` it stops for want of thc_unpack's abstract; run only on stand-in unit abstracts taken after pin placement. Die 928.5 by 1,354.0 um with the eight blocks in four rows; placement and the clock tree were reached only with the delay cells HB1xp67 to HB4xp67 allowed, and global routing did not converge (some 27 million tracks over capacity). With the committed settings the clock tree builder stops before it reaches the root. No routed result, no report check. The top's equivalence check ends with no answer on the reset synchronizer | `make pnr` |
| Equivalence of synthesized netlists with their RTL | proved | every unit of the reduced build synthesized on its own and proved equivalent: in_trk (262,263 cells, 766 s), out_trk, unpack, pack, fab_port, train, llr (plane 0), snp_retry, lane, and the small units (csr and route at their default parameters only); the logic of thc_top, thc_plane and thc_txn joining them is not checked, and the whole reduced build ended with no answer after 3,000 s (earlier run) | `make eqcheck` |
| Gate-level run of the reduced build's synthesized netlist from X | passes one top-level test, every control output known after reset | fails on the current design after 452 s: phy_tx_o goes unknown about 722 cycles after reset (Known issues); it passed on an earlier design (987 completions matched, 321 to 350 s) | `make gls` |
| One-line RTL mutants of every unit in `dv/mutants/units_in_ci` (train, llr, csr, fab, in_trk, pack, lane, top, route) | every mutant killed, proved equivalent by eqy or mcy, or its line gone, at most two waived | 45 rows: 33 killed, 4 proved equivalent (m24, m25, m36, m39), 1 waived (m17), 6 lines gone (m10, m13, m19, m20, m26, m29; m13's in_trk line went with snp_retry's commit cycle), 1 does not build (m34); 36 live drawn rows, m31, m32 and m45 chosen by hand (m45 is route's forced plane-down left only on link-down and up low together, killed by `make test-top-limit`); 4,404 s within the CI run on a shared machine | `make mutants` |
| Mutant m25, lane control reset value of go_seq_q | equivalent at every output | proved from reset | `make formal-equiv-lane` |
| Mutants m36 (route) and m39 (tunnel source), reset values | equivalent at every output | m36 proved on thc_route; m39 proved at 32 slot bits (Known issues) | `make formal-equiv-m36`, `make formal-equiv-m39` |

## Known issues

Each line gives an open item and its reason. The listed bench runs and
proof tasks still run (`dv/llr/known_failures`, `dv/link/known_failures`,
`dv/top/known_failures`, `dv/mesh/known_failures`, `formal/known_failures`).
Each entry gives the FAIL line or proof ending it expects. A listed run is
reported as XFAIL only if it ends that way with no RTL assertion error, and
a listed top-level or handoff run must also have run its end checks and
count exactly the problems its entry expects. The handoff bench lists one
problem for each check that failed, with the count of its further failures,
so a new failure of a check that already fails in a listed run only raises
that count. The link and mesh benches print no problem count, so a run
listed there fails.

Data loss and hangs, which a release must not have:

- Two plane storm runs fail. In full seed 203 the carrier's own replay
  sends held items of the other plane's tunnel as empty items before the
  returned plane, lost again, has delivered them, so requests of both
  streams reach die 1 out of order (specification section 5.8 states the
  rule only for a returned plane that has delivered them). In full seed 204
  a plane that trained during its tunnel comes back first after its
  carrier dies and tunnels the carrier's flits from the last_good of its
  own older training blocks, and llr_tx_cover_in_range fires (sections 5.6
  and 5.8 give no rule for a carrier lost while the tunneled plane's link
  runs). A retraining of that plane at the carrier's loss hung another
  seed and was taken out. Seed 204 ends on a design assertion, which no
  known-failure entry covers, so it runs only in `make test-top-storm`.
  Full seed 213, outside the run list, hangs with one writeback lost and
  was not analysed. Where the stale last_good of a tunnel comes from (seeds
  213 and reduced 301, mended at the carrier, design review F-29) was not
  found.

- Found by reasoning and not tested: a carrier that trains again before
  its tunnel is requested and then takes new flits could have them counted
  by an abandoned tunnel's open count. A nested run continued on the
  tunneled plane's own link after its carrier died forwards its items
  numbered from the nested header, which no bench phase reaches. A plane
  that links again inside its tunnel and goes down again while the request
  stands parks the flit it was offered only after the request ends, so it
  goes at the plane's resume. The carrier-lost case of the park repair is
  tested at link level with a stand-in for route only.

- At a peer loss the requesting side's writebacks that have not yet left
  for the lost home (lines in out_trk's outbound queue, and flits in flight
  on the dead planes) are completed toward the die as the specification's
  peer-lost section states, so their values do not reach the lost home.
  The home is unreachable, so no bridge can deliver them; the lines that
  had reached the home side's receive queues are completed with the home
  (`make test-top-failover` and `make test-mesh`, peer_lost_wb_queue).

- Found by reasoning and not tested: when the receiver has taken every item
  the carrier of an abandoned tunnel held, the carrier's own tunnel header
  is what ends the receiver's count (design review F-10). If the other
  plane dies before the receiver takes that header, and the carrier comes
  back first and replays from exactly the flit parked behind the items,
  that flit is still counted as an item and dropped. The case needs three
  plane losses inside one handoff, and carrier_cut_header never has the
  receiver take every held item.

- An earlier intake timing change (registered intake grants, the stream
  bit carried from fab_port and in_trk's error sources registered), applied
  to the tree of an earlier release, gave a stale line value in
  reset_ports_mid seed 72, while that tree without it and the change on a
  still earlier tree both passed that run. The run passes on the current
  design, which carries the stream bit without the other two changes.
  The cause was not found, so it may be a latent fault of the current
  design that other timing can expose, as the hang it caused earlier in
  ft2_nested_copy was (design review F-10). Granting every writeback one
  cycle after its allocation gave the same stale line in the same run, and
  a trace of that line points to the testbench. The line is the one cache 1
  reads at its release. Home 0 grants it E after the relink, and
  forget_reset_socket, which runs once socket 0 has drained (cycle 11,563,
  after the COMP_ACK at 11,531), calls peer_reset again and sets the
  line's directory entry to I. Home 0 then answers cache 1's later WB of
  the line with COMP and no write, and the reference model, which took
  cache 1's store, expects the new value on the next read. The run fails
  or passes according to whether cache 1 writes that line back later in
  the run. The testbench is not changed yet.

Targets and other items:

- Target 1 on both planes is 82.2% to 82.8% against 90%, and the even mix
  68.1% to 68.3% on one plane and 52.9% to 53.3% on both, each measured over
  40,000 cycles after a 30,000-cycle warm-up (within 0.4 points of the
  100,000-cycle window used before). After the window these runs drain,
  check that every transaction completed exactly once and read the error
  log, as the other runs do, and pass those checks, so they fail on the
  shortfall alone (`make test-top`). The split intake lifted both-plane
  target 1 from 46.2% to 47.1% and the one-plane even mix from 51.0%. The
  hold-time monitor of the target1_both run names out_trk's bank entries as
  the limiting resource (a bank full in about 15% of cycles). out_trk
  entries are held 271 cycles on average for a read and 357 to 360 for a
  writeback against the 350-cycle budget, most of it between the link send
  and the peer's answer (268 to 349 cycles against 256), while the peer's
  in_trk holds a read 80 cycles against its 90.
- The even mix on both planes is bounded at 75.3% by the 64 write-data
  buffers (Thurso-CCB architecture, section 7): each is held about 85
  cycles with the bench's 64-cycle home, so they carry 64 / 85 = 0.753
  writebacks a cycle against the 0.9 a cycle that the mix needs at 90% of
  both planes, and 90% x 0.753 / 0.9 = 75.3%. The run is listed against
  that bound and prints its limiting resource.
- A stream whose requests wait (full bank, full writeback grant queue,
  failover hold) holds the die request channel once 32 of its requests are
  queued, and the other stream then waits too. Writebacks wait for their
  grant in the grant queue without an out_trk entry, and a stream's
  granted writebacks hold at most 180 of its 256 entries (16 of 32
  reduced), so they hold up none of the die's other requests until the
  grant queue is full. in_trk's die ready needs room
  in both stream halves, so a full half also holds the other half's answers
  (design review IR-7).
- The die's rsp and dat credits are shared by out_trk's and in_trk's
  receive buffers in fab_port, so while in_trk's buffer holds all 16 dat
  credits the die cannot send WB_DATA to out_trk.
- Once a stream's grant queue (64 writebacks, 32 reduced) is full, its
  requests hold the die request channel, so a sustained writeback flood
  above the rate of the peer's write-data buffers still ends in that hold:
  in t2_wb_flood the die had no request credit, with requests waiting, in
  about 8,200 of 16,000 cycles. Under the snoop-answer load of t2_answer_p0
  and answer_one_plane, which offers more than a plane carries, each die had
  no request credit with requests waiting in all 16,000 cycles of the
  window, with 174 to 869 requests waiting on average; the bench does not
  tell a hold by a full grant queue apart from that backpressure.
- Found by reasoning and not run: a plane that holds the empty state from
  its first ack_seen still reports empty after its side has become kept.
  If the side's other plane goes down before this plane's decision, the
  side has no plane up and takes that report as an empty peer, so a plane
  lost in those few cycles after the first link-up costs a peer-lost
  cleanup instead of a failover. A peer-lost cleanup that starts while a
  plane holds ack_seen withdraws it, and a peer that has already gone up
  on it stays up until its 1,024-cycle go wait trains it again.
- PLANE in the error log of a link message is the plane that carries the
  message's stream when the error is logged, not the plane the message
  arrived on. The two differ only for a message queued across a change of
  the map or sent off its stream's plane by a peer that breaks the map.
- The COMP_ACK handle's loss generation has three bits. While the die
  still holds handles of a generation from eight peer losses back, out_trk
  takes no answer from the peer, and the peer's answers for in_trk and
  snp_retry queued behind one of its answers wait too. A die that keeps a
  COMP_ACK across eight losses therefore stops its socket's traffic to
  that peer until it sends it. The die of the exactly-once harness's
  timed environment returns the COMP_ACK of every completion that carries a
  handle within the die bound, and once-wait-ack-reach shows a handle
  returned. once-wait stays undecided: abc pdr reaches frame 8 within its
  1,200 s limit, and the age invariants for k-induction, including those of
  the held handles and the per-generation counts, are not written. The
  derivation of the wait bound B leaves out the hold after the eighth peer
  loss while the die still holds handles of the wrapped generation (argued,
  no trace).
- A snoop in in_trk's wait queue is served in arrival order, so one whose
  ID is still retained under the other generation holds the waiting snoops
  behind it until that SNP_ACK arrives. A snoop whose ID is active or
  waiting under the other generation still waits at the head of the link
  snoop queue, which only a peer that breaks section 3.5 can cause. A
  waiting snoop holds no snoop entry, so the recovery count of section 5.6
  does not include it. The in_trk pipeline model of `make model` has no
  wait queue (Inbound tracker and snoop retry, model differences).
- The error-log case has no row for a die snoop sent without an SNP
  credit, because the die holds credits in every cycle the bench can reach
  except the first-credit cycle after reset, which the specification leaves
  unspecified.
- Unit synthesis (`make synth SYN_TOP=<unit>`, ideal clock) of the units
  changed in this release: thc_in_trk +81.2 ps before the answer order and b2d merge changes (+34.0 ps with the earlier answer order, +6.9 ps with the b2d change alone, worst paths not through either change; not measured on the final tree), thc_train +188.4 ps (+197.1 ps before the held handshake state), thc_snp_retry +142.6 ps
  before its commit cycle (not measured alone after it), thc_out_trk
  +18.2 ps and its reduced build -10.2 ps on 34 endpoints, thc_llr +170.3 ps (with the nested-copy repair),
  and thc_txn -17.8 ps on 4 endpoints (snp_retry's die response queue from
  in_trk's response queue count). Unit figures do not predict the paths fed
  by fab_port: on them unit and full-size slack differed by 150 to 320 ps.
- The exactly-once completion proof (`make formal-once`) runs at 4 out_trk
  entries with per-entry link, peer and die bounds, the per-stream request
  queues and the writeback grant queues. The link group (window, out, rows,
  die and grant), counts and epoch are proved by induction, each link task
  taking the others' invariants from the cycle before (14 s to 151 s each,
  three tasks at a time). tags passed in 797 s with the COMP_ACK handle
  generations, but on the design whose writebacks wait in the grant queue
  without an entry and are granted a cycle or more after they arrive it
  reached its 1,800 s limit in four runs on this machine, while it ended
  within the limit on a CI machine, so its entry accepts either ending.
  Split by invariant group, with the others held from the cycle before,
  every part that was run passed in 79 s to 808 s, but the part with the
  once properties and both place invariants reached 1,500 s and the front
  part of the agreement invariant was not run. The parts that move a place
  from one structure to another need a same-cycle lemma tying each grant and
  each completion pushed into the die response queue to its source place.
  The wait bound B = (I+E)(T+S) (Proofs and
  equivalence, section 4.2) stays undecided, because its age invariants are
  not written, and its argument was not derived again for a writeback
  waiting in the grant queue. At 4 entries a stream never runs out of line
  places, so the proof does not reach a writeback waiting for one, and no
  invariant states the grant queue's order. The properties run as
  concurrent assertions in the top-level runs.
- The cross-plane handoff proof (`make formal-handoff`) lets either plane
  fail and train again, so a carrier can die holding the other plane's
  copies, and wires the cover counts so that void items are formed. It is
  bounded at 26 cycles (abc bmc3, 749 s alone), which reaches a void item
  (step 22) and a nested copy (step 23) but not a wrap of the sequence
  space, which two fixed cover traces first reach at steps 66 and 69. Each
  further cycle about doubles the run time, so a bound covering a wrap is
  out of reach, and the k-induction invariants are not written; abc pdr
  proved the no_header assertions unbounded and was stopped with the order
  assertions open after 42 minutes. An outage of both planes, a second
  outage of one plane and side B's own tunnels are not in the harness. Its
  cover of a void item tests a non-zero outage field, which empty items now
  also have, so it no longer shows a void item alone.
- `make formal` is part of CI and runs every task, the listed once-wait
  and once-tags to their limits. In CI at 3 jobs it took 3,712 s of wall
  time and 9,485 s of processor time on a machine also running synthesis,
  past the 20 to 25 minutes aimed at. llr-prove took 640 s in an earlier
  run (2,615 s in a more loaded one) and has no inductive
  invariants of its own (section 7 of that document lists them), and the
  credit tasks 5 to 8 minutes each.
- Coverage (`make coverage`) passes, in CI in 2,260 s. Five files were
  below 90% on their own in the run before its last merges: thc_top and thc_in_trk_link in lines (88.9% and
  86.7%), and thc_report_hold, thc_in_trk_half and thc_rsp_dispatch in
  branches (87.5%, 75.0% and 50.0%). One cover point is excluded with its
  reason (cg_failover_states.streams.p1_x_p0), and the reason amounts to no
  run making that sequence, not to a rule of the design. The top-level and
  mesh runs are on the reduced build, where credit_req, credit_rsp,
  credit_rdat and credit_wdat are left out because their credit classes
  cannot run out there. The coverage build keeps RTL functions apart and
  was seen to order a function that read module registers wrongly (out_trk's
  bank lookup, now written with arguments), so an RTL function must read
  only its arguments.
- Three top-level runs fail on the reduced build in both simulators and are
  listed in `dv/coverage/known_failures`, so they give no coverage data:
  hold_stream1 (seed 65, socket 0 took no stream-1 request in cycles 7,429
  to 7,610 of the stream-0 hold), both_back_cut0 (seed 55, socket 0 never
  held plane 0's tunnel while the plane was up) and snoop_race_failover
  (seed 36, a snoop never answered). `make test` runs them on the full
  build only, where they pass. Whether the testbench or the RTL at the
  reduced sizes is at fault was not found.
- `make pnr` fails. The reduced build is laid out unit by unit and then as
  a top with every unit as a block (Tools, section 6). In the run of this
  design (Results) thc_plane, thc_plane_1, thc_pack, thc_snp_retry and
  thc_out_trk passed. thc_fab_port missed hold at BC by 38.2 ps on the
  port-to-port path from d2b_dat_valid_i to err_d2b_stream_o, although its
  hold is repaired to 40 ps: output paths lose up to some 80 ps between the
  repair on the global routes and the routed wires, and the flow has no
  repair after detailed routing (on an earlier netlist it passed with +22.4
  ps). thc_unpack did not route: 8,512 DRC violations were left on its 380
  by 460 um die with 92 register-file columns, and on a 340 by 420 um die
  5,951. thc_in_trk (426,000 cells with its repair buffers on a 323 um
  die) was left with 560 DRC violations by the router, and extraction found
  148 nets touching others, so no sign-off report was written; on the
  netlist synthesized at the full period it had routed clean. The top then
  stopped for want of thc_unpack's abstract. The top has run only on
  stand-in abstracts taken from
  each unit after pin placement: die 928.5 by 1,354.0 um, the eight blocks
  in four rows with 24 um channels, 264,279 buffers added between the
  blocks, worst slack after the clock tree -9,381 ps setup and -6,853 ps
  hold, and global routing left some 27 million tracks over capacity. The
  abstracts close M1 to M6 over every block, so only the channels and M7
  carry the buses between units. That run took the delay cells HB1xp67 to
  HB4xp67 off the platform's list of cells not to use; with the list as the
  platform gives it, which the settings keep, the clock tree builder stops
  short of its root on the block clock pins. The grid's M7 straps land on the
  stand-ins' M6 straps, but a routed unit that uses M7 blocks them in its
  abstract, and the flow does not check supply to the blocks. The top's
  equivalence check ends with no answer (exit 2), because the reset
  synchronizer's register has no partner in the reference under the job's
  control rule; with that rule off it is equivalent in 20 s, which leaves
  pulses on clocks and resets unchecked, so the target keeps the rule.
- The layout gives the port clock `clk_io` one latency for both corners,
  the early one from the fast corner's tree and the late one from the slow
  corner's. Every short path at a port must cover the gap (150 to 230 ps),
  so hold repair adds tens of thousands of buffers a unit (about 109,000 in
  thc_in_trk and 69,000 in thc_pack) and squeezes port-to-port paths
  between hold at BC and setup at WC: thc_in_trk ends with +33.7 ps setup
  and +1.7 ps hold. A timing mode for each corner was not tried.
- The gate-level run (`make gls`) fails on the current design: started from
  X, socket 0's replay RAMs get an unknown enable or address about 717
  cycles after reset and phy_tx_o goes unknown at 722. The first register
  seen to turn unknown is in_trk's wdat_dup_q, which has no reset and loads
  from the write-data payload while it is not valid; the unknown then
  reaches out_trk's allocation row and a reset register of the link ack
  count. That is the order the values turned unknown, not a proven cause;
  whether it is the pessimism of the netlist's X model or a real use of an
  unset value was not found. The RTL with the macro models passes the same
  test from the same start.
- Full-size synthesis meets 480 MHz because it aims at nine tenths of the
  period: at the full period it missed by 155.2 ps with an ideal clock on
  20 endpoints, since synthesis trades all spare time for area by its own
  layout estimate and leaves wide nets to be buffered in layout, which the
  ideal-clock timing does not count. The deepest path, from fab_port's
  response credits through the response arbiter into the three trackers'
  die response queues, is not shortened in the RTL and has +124.3 ps. A
  skid buffer for each response source ahead of fab_port's arbiter, with
  the payload selected by each source's place, gave +50.0 ps at full size,
  but with it full plane storm seeds 201 and 205 to 207 ended on
  llr_tx_cover_in_range (the fault of seed 204), so it was not taken and
  whether it caused that or only moved the timing was not found. The
  reduced build was not synthesized again with the aim.
- Two top-level runs fail on their own expectations and are listed in
  `dv/top/known_failures`. credit_req expects a stream's REQ credits to run
  out, but out_trk holds 256 entries a stream (specification section 1.3)
  against 256 REQ credits that in_trk returns as it takes each request, so
  they cannot run out and the cover bin is out of reach. It fails that
  check once per stream, and its entry expects both. lane_detect_w512
  expects a ones fault on 2% of flits to be spared with a 512-flit
  detector window, which the detector window rule of section 5.4 does not
  give (about 2.6 raw-copy counts a window against a threshold of 4).
- Equivalence runs treat X in the reference as any value, because of reads
  past the end of arrays whose size is not a power of two (thc_csr,
  thc_rsp_merge, thc_rsp_dispatch, thc_fab_port_tx, in_trk, thc_lane_ctl).
- A snoop retry that the expiry wheel does not send (SNP_TIMEOUT below
  SnpIds/4 + 3, SNP_TIMEOUT rewritten while the snoop is open, a full snoop
  queue, or a second retry of the stream in the same cycle) is sent later
  by the sweep, with no fixed bound.
- A plane that dies during a change of width goes down after up to 32 times
  UNDEC_LIMIT failing flits (2,030 cycles in `make test-link` run
  width_kill, against 320 on a running link), because runs under the other
  map can last a replay round trip (specification section 5.5).
- The retained lines (32 per stream half) and the snoop table's one
  operation a cycle per half fall short of the target-1 and even-mix snoop
  rates by the review's estimate (design review IR-5, IR-6).
- A read from a second cache on the writing socket can reach the home ahead
  of that socket's open writeback of the same line. The specification
  forbids the die to send it (section 3.7); the bridge does not check the
  rule, and no test sends such a read.
- The fabric model answers snoops with no cache service time, so a snoop
  round trip is 128 cycles plus the bridges, not the 192 modeled for
  requests.
- Random errors above one flit in 1,000 per lane can still confirm lanes
  that have no fault: the heavy runs of `make test-link` (3% of flits with
  three flips and 1% dropped) end in half width, delivering every flit once.
- A transition fault on every flit is a lane one UI late, which training
  takes as a bit offset after the plane drops, so the link keeps the lane
  in use and runs clean instead of moving it to the spare (trans100); the
  lane testbench, without training, spares it.
- The product-code proof is split into an encoder and a decoder proof; the
  parity identity joining them is checked in simulation only.
- Mutants: m31 and m32 were chosen by hand in the place of gone rows, and
  m45 from a fault that passed every test before the report_meets runs.
  None of the three is counted among the drawn rows. m17 is waived, because it is
  equivalent only at the level of thc_llr, where run_i follows start_i.
  m39 is proved equivalent at 32 slot bits of the tunnel source, not at the
  full 952, with the argument for the narrowing in its proof file; the
  full-width proof did not converge in 20 minutes. m34 does not build.
