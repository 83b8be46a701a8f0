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
| Training: block lock at any bit offset, straight or reversed lane order, deskew, lane maps, kept-or-empty state, lanes failing lock moved to the spare | `make test-train`, `make test-link` |
| Lane health: statistical detector, raw-copy compare, isolation-and-check, spare steering and half width through the lane-code handshake | `make test-lane`, `make test-link` |
| Per-stream class queues and credits, flit builder, banked receive queues, two-pool data store | `make test-pack` |
| Die port with per-channel credits; outbound tracker that grants writebacks on the die and sends each one as a single link message with its line, and peer-lost completion | `make test-outtrk` |
| Inbound tracker with duplicate suppression, acknowledgement table and peer-lost cleanup; snoop retry with generation bits and retained responses | `make test-intrk` |
| APB4 registers, first-error log, interrupts, counters; C header `sw/thc_regs.h` generated from the register tables | `make test-csr` |
| Two bridges end to end over the backplane model with MOESI fabric models and a reference model | `make test-top` |
| Plane failover: receiver freeze, plane-down report, tunneled replay of the dead plane's flits over the survivor, restore with drain, outage of both planes | `make test-route`, `make test-llr`, `make test-top-failover`, `make formal-route`, `make formal-handoff` |
| Three sockets in a full mesh (six bridges) with a fabric model per socket and one reference model of every line's value and holders: snoops to both peers, die backpressure, socket reset with peer-lost cleanup | `make test-mesh` |

Plane failover, restore and the outage of both planes run end to end at the
top level (route's failover machine, the link's tunnel source and sink, and
their wiring in thc_top).

## Use

`make lint test elab` is the test command. CI (`.ci/run`) installs the
packages it needs, runs it and then `make mutants`. Other targets:

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on the full and reduced builds, with and without the RAM macros |
| `make test` | every unit and top-level bench on fixed seeds |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make formal` | the SymbiYosys proofs (product code, link delivery, plane handoff, route, credits, exactly-once completion) and the eqy proofs of mutants m24 and m25 |
| `make model` | the rumur models of the protocol and of the in_trk pipeline |
| `make mutants` | the one-line RTL mutants of the units in `dv/mutants/units_in_ci` |
| `make synth` | full-size synthesis at the ASAP7 slow corner, 480 MHz |
| `make test-top-failover` | the top-level failover, restore, outage and peer-lost runs (also part of `make test`) |
| `make test-mesh` | the three-socket mesh bench on short fixed seeds (part of `make test`) |
| `make test-mesh-long` | the mesh bench on longer seeds, 1% lane faults |
| `make target3` | the 1,000 two-lane fault cases of target 3, `TARGET3_JOBS` (6) at a time |
| `make test-lane-sweep` | one faulty lane of each kind on each code lane, at 1% of flits and on every flit, on the lane testbench |

The full build has 512 out_trk entries, 256 in_trk entries, 64 snoop entries
and 256 snoop IDs. `rtl/thc_reduced.f` selects the reduced build (64, 32, 8
and 32), which is also the build named for place and route. The tools and
their versions are listed in `tools/README.rst`.

## Measured results

The figures below were measured on the current design by the make target
named. The targets are those of the Thurso-CCB requirements.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Data slots busy, one plane, 400 ns round trip, random reads, writebacks and snoops | at least 90% | 91.3% and 91.5% (the two directions) | `make test-top` (target1) |
| Data slots busy, both planes | at least 90% each | 46.2% to 47.1% | `make test-top` (target1_both) |
| Data slots busy, even read, writeback and snoop mix | at least 90% | 51.0% and 51.1% on one plane, 25.3% to 25.6% on both | `make test-top` (even_mix, even_mix_both) |
| Failover (target 2), resume: plane 0, plane 1 or one direction of plane 0 killed under target-1 traffic; from link-down detection (the first STATUS read over APB that shows the plane down) to the first new message of the dead plane's stream at the peer's PHY (its send on the survivor plus the 64-cycle backplane delay) | within 2,000 cycles | 300 and 320 cycles (plane 0), 311 and 310 (plane 1), 348 and 447 (one direction), one figure per socket | `make test-top-failover` (t2_kill_p0, t2_kill_p1, t2_kill_one_way); the same in the t2_long runs |
| Failover (target 2), every transaction completes exactly once across the kill | reference model sees each once | met, in order and without loss | `make test-top-failover` (same runs) |
| Failover (target 2), survivor data slots busy after the kill, each direction, over 100,000 cycles | at least 85% | 94.0% and 94.0% (plane 0 killed), 92.0% and 92.9% (plane 1), 93.5% and 93.7% (one direction) | `make test-top-extra` (t2_long_p0, t2_long_p1, t2_long_one_way); the t2_kill runs print it over 5,000 cycles without a check |
| Writeback crossing a snoop during failover: in each of 4 rounds socket 0 writes back 24 dirty stream-0 lines in the same cycle as home 1's local agent reads them unique, and plane 0 dies 20 to 140 cycles later | snoops meet open writebacks and are answered with SNP_DATA, final state I; every line keeps its value | 96 of 96 snoops met an open writeback after its WB_DATA, all answered with data; home 1 completed all 96 writebacks without a write; every line read back with its value | `make test-top-failover` (wb_snoop_failover) |
| Directed failover tests of the protocol models (Thurso-CCB protocol models, section 4.1) | the expected results given there | FT-2 and FT-4 pass (FT-2 with the nested copy carried exactly 255 flits after its original, FT-4 with the original snoop at socket 1 before its retry); FT-1 (the stale report dropped, stream 0 back on plane 0) and FT-6 (the handoff ends at the training, each RD_UNIQUE completes once) pass; FT-3 passes, checked by the copy wait of rule R9 (specification section 5.6): with 132 copies and the tunnel header left open on plane 0 and 132 plane-1 flits owed when plane 1 retrained, socket 0 sent idle flits only on plane 1 for the 4,804 cycles until plane 0's ack covered the copies, then socket 1 delivered the copies and 400 new plane-1 numbers in 2,000 cycles, every plane-1 number once; FT-3b (plane 0 killed in that wait, 2,127 cycles in) passes: the wait ended at plane 0's link-down, the copies went as nested copies in plane 0's tunnel, and the plane-0 flit that pack had built with 254 plane-0 flits unacknowledged was parked, so that tunnel carried 255 flits (last_good 56, tunnel_last 55) and socket 1 delivered every plane-0 and plane-1 number in order; FT-5 passes (socket 1 answers the retries with epoch 5 and logs no error) | `make test-top-failover` (ft2_nested_copy, ft4_snoop_retry, ft6_early_retrain, ft1_held_report, ft3_stale_copy, ft3b_carrier_down, ft5_retry_order) |
| Zero-load latency, die port to die port, backplane excluded | 32 cycles | 32 (RD_SHARED), 33 (COMP_DATA) | `make test-top` (latency) |
| Single-lane fault at 1% of flits, either kind, each of the 17 code lanes | on the spare within 65,536 flits | 4,124 to 4,153 flits | `make test-lane-sweep` |
| Single-lane fault at 1% of flits, lanes 0, 7 and 16 | on the spare within 65,536 flits | 4,055 to 4,200 flits | `make test-link` (ones1, trans1) |
| Transition fault masked by repeated data, lanes 9, 3, 12, 8, 15 and 16 | on the spare within 65,536 flits | 3,703 to 4,296 flits | `make test-link` (masked, masked_rows) |
| Two faulty lanes, 1% of flits each (target 3) | at least 95% of 1,000 cases localized in half width | 1,000 of 1,000 (seeds 1001 to 2000) | `make target3` |
| Fault-free plane, single flips on one flit in 1,000 per lane | full width, no lane confirmed | 62 lanes isolated and returned per run of 150,000 flits (both directions, two seeds), none confirmed | `make test-link` (noise) |
| One corrupted idle flit under saturated traffic | one NAK, one replay | one NAK, one replay, 4.2% of the next 4,096 flits sent again | `make test-link` (nak) |
| Product code | every single flip corrected, every double flagged | proved at full flit size (encoder and decoder in two parts), 13 minutes a run (decoder 709 s, encoder 34 s, covers 22 s) | `make formal-pc` |
| Link delivery, 3-bit sequence space, 4-flit replay buffer | exactly once, in order | proved unbounded | `make formal-llr` |
| Credit conservation, 4-entry pools | proved | proved unbounded (k-induction, depth 4); a run takes 18 to 23 minutes | `make formal-credit` |
| Every accepted transaction completes once, within a stated bound after recovery (8-entry out_trk, one watched tag) | proved | not proved as a whole: completion exactly once, open and fitting, grants, link sends and the older-epoch count behind RECOVERY_DONE are proved unbounded by k-induction (tasks link, counts, epoch and tags, 1 to 9 minutes each); the wait bound B ends undecided after 20 minutes of abc pdr with the tag invariants given, no counterexample, so the target fails; covers of a read answered across an epoch change and of an ERR after a peer loss reached | `make formal-once` |
| Protocol models | pass | four models pass in 10 to 136 s each, and the failover model passes in 21 s (312,356 states, with rules R8 to R11 and the read of line 1 cut) | `make model` (failover model: `make model-thc_msg_failover`) |
| Full-size synthesis, ASAP7 slow corner, 480 MHz | no negative slack | +15.9 ps with an ideal clock, +9.1 ps by the layout estimate, run before the link transmitter's 254-flit window change, not run again after it | `make synth` |
| Reduced-build synthesis, same corner and clock | no negative slack | -26.8 ps with an ideal clock on 2 endpoints, +0.7 ps by the layout estimate (-99.0 ps ideal and +42.3 ps by the estimate in the run before) | `make synth SYN_F=rtl/thc_reduced.f` |
| Mesh, random reads, writebacks and snoops over three sockets, die backpressure | every transaction completes once, every line's value as the reference model | passed, 47,898 transactions in 21,559 cycles | `make test-mesh-long` (random:11) |
| Mesh, the same on another seed | as above | passed, 47,991 transactions in 21,442 cycles | `make test-mesh-long` (random:12) |
| Mesh, plane 0 between sockets 0 and 1 killed and restored under traffic | target 2, every transaction completes once | met: no message owed after the handoff, all transactions complete once, resume 297 and 284 cycles after link-down detection (measured as in the failover rows above, one figure per socket), RECOVERY_DONE 1,078 and 968 cycles after the move back was seen | `make test-mesh-long` (plane_kill:13) |
| Mesh, faults of both kinds at 1% of flits on three links at once | each lane on the spare within 65,536 flits | passed, spared after 3,021, 3,024 and 3,027 flits, 35,107 transactions in 16,251 cycles | `make test-mesh-long` (lane_faults:14) |
| Mesh, ones-only faults at 10% of flits on two links and a transition-only fault on a third | each lane on the spare within 65,536 flits | passed, spared 3,027, 4,033 and 7,042 cycles after the faults start | `make test-mesh` (lane_faults:3) |
| Mesh, socket 2 reset under traffic, peers clean up and link again | every transaction completes once, first access after reset | passed, 31,885 transactions in 15,839 cycles | `make test-mesh-long` (reset_socket:15) |
| Mesh, plane 0 between sockets 0 and 1 killed and restored under traffic, INT_STATUS.RECOVERY_DONE polled over APB every 16 cycles | resume within 2,000 cycles of link-down detection, RECOVERY_DONE within RECOVERY_TIMEOUT (65,536 cycles) of the handoff plus 256 cycles for the polling | resume 287 and 283 cycles; RECOVERY_DONE 1,254 and 792 cycles after the move back was seen, 1,574 and 1,112 after both planes were seen up | `make test-mesh` (plane_kill:2) |
| Mesh, ones-only fault at 1% of flits on a lane of plane 1 from socket 0 to 1, plane 0 of that pair killed 500 cycles later and restored once the lane is on the spare; resume measured as in the failover rows above, spare as cycles from the fault start to the first P1_LANE_MAP read (every 256 cycles) that shows it | resume within 2,000 cycles of link-down detection, the lane on the spare within 65,536 flits, every transaction once with the reference model's values, recovery within RECOVERY_TIMEOUT after the failover and the restore | passed; resume 433 and 311 cycles (seed 21), 920 and 987 (seed 41), one figure per socket; spared after 3,976 and 3,451 cycles | `make test-mesh` (fault_kill_ones:21), `make test-mesh-long` (fault_kill_ones:41) |
| Mesh, the same with a transition-only fault | as above | passed; resume 740 and 791 cycles, spared after 3,474 cycles | `make test-mesh-long` (fault_kill_trans:42) |
| Mesh, plane 0 between sockets 0 and 1 killed, then a ones-only fault at 1% of flits on a lane of plane 1 from socket 0 to 1 once plane 1 carries both streams, plane 0 restored once the lane is on the spare | as above | passed; resume 283 and 289 cycles, spared after 3,125 cycles | `make test-mesh-long` (kill_fault_ones:43) |
| Mesh, the same with a transition-only fault | as above | passed; resume 281 and 275 cycles (seed 24), 282 and 284 (seed 44); spared after 3,633 and 3,135 cycles | `make test-mesh` (kill_fault_trans:24), `make test-mesh-long` (kill_fault_trans:44) |
| Mesh, a ones-only fault on plane 0 from socket 1 to 2 and a transition-only fault on plane 1 from socket 2 to 0, both at 1% of flits, while plane 0 between sockets 0 and 1 is killed and restored | each lane on the spare within 65,536 flits, target 2 on the killed pair, every transaction once | passed; resume 283 and 271 cycles, spared after 3,370 and 3,629 cycles | `make test-mesh-long` (kill_among_faults:45) |
| Link units alone, same corner and clock | no negative slack | thc_llr +158.9 ps (+18.2 ps by the layout estimate), thc_train +206 ps, thc_lane +158 ps (ideal clock) | `make synth SYN_TOP=<unit> SYN_F=<lists>` |
| One-line RTL mutants of every unit in `dv/mutants/units_in_ci` (train, llr, csr, fab, in_trk, pack, lane, top) | every mutant killed, proved equivalent by eqy or mcy, or its line gone, at most two waived | 26 killed, 2 proved equivalent (m24, m25), 3 lines gone (m19, m20, m26), 1 waived (m17), of 32, in about 12 minutes with the unmutated runs | `make mutants` |
| Mutant m25, lane control reset value of go_seq_q | equivalent at every output | proved from reset | `make formal-equiv-lane` |

## Known issues

Each line gives an open item and its reason. The listed bench runs still run
and are reported as XFAIL (`dv/link/known_failures`, `dv/top/known_failures`,
`dv/mesh/known_failures`).

- Failover: a plane-down report held for 256 or more link-ups of its plane
  would match the outage count again.
- A plane that waits for the other plane to acknowledge tunneled copies
  of its flits (rule R9 of the protocol models document) stops waiting when
  that plane's link goes down. If that plane then resumes on its own link
  and replays the copies, they are matched by number again, which is safe
  only while the waiting plane has numbered fewer than 256 - k new flits
  meanwhile (k copies left). The link bench phase carrier_back stays below
  that count.
- After an outage that dropped a started tunnel, two planes that train in
  the same cycle resume through that tunnel, sent on the running plane while
  its own transmitter yields. No bench run reaches this case.
- Zero-load latency is 32 cycles for a request and 33 for completion data,
  one over the 32-cycle budget (`make test-top`, latency). Bypasses of the
  empty RAM buffers of fab_port and out_trk and of unpack's receive queues
  took it from 34 and 39. Taking out fab_port's port register as well gave
  31 and 32, but the one-plane target 1 run then fell to 89.4%, for a
  reason not found, so the register was kept (Transaction layer, section 7).
- Target 1 on both planes is 46.2% to 47.1%, and the even mix 51.0% on one
  plane and 25.3% to 25.6% on both. The die-side intake caps the
  transaction rate at about the same level on one plane and on two: up to
  about 100 (target 1) and 215 (even mix) die responses wait at each die's
  d2b port for credits, because in_trk takes at most two die answers a
  cycle (one per bank), its snoop table one operation a cycle, and fab_port
  delivers each channel in order. The runs print the mean occupancy of
  out_trk (363 to 481 of 512), in_trk request entries (131 to 173 of 192)
  and write-data buffers (26 to 54 of 64). A wider intake (six die answers a
  cycle into in_trk, a snoop table split in two, four-lane die receive
  buffers) measured 77.7% to 78.2% on both planes, with out_trk then the
  limit at 485 to 488 of 512 entries, but it put a path about 570 ps longer
  than the clock period into in_trk and made the mesh run reset_socket:4
  deliver a request that no die had sent, so it was taken out again.
- A writeback waits at the head of the die request channel while its
  stream's 16 writeback line places are taken, which also holds up the other
  stream's requests (for example while a stream is held in a failover).
- A writeback line that has reached the peer's receive queues when the peer
  is declared lost is discarded with those queues (specification section
  5.9), so the home keeps the old value. Draining those queues into the home
  during cleanup is not built.
- A read from a second cache on the writing socket can reach the home ahead
  of that socket's open writeback of the same line. The specification
  forbids the die to send it (section 3.7); the bridge does not check the
  rule, and no test sends such a read.
- The exactly-once completion proof (`make formal-once`, Proofs and
  equivalence, section 4) does not close as a whole, so the target fails.
  The link, counts, epoch and tags tasks are proved by k-induction. The
  wait bound B (wait_bounded) ends undecided: its k-induction needs
  invariants that bound each request's wait by its progress, which are not
  written, and abc pdr finds neither a proof nor a counterexample in 20
  minutes. Whether B holds is open, because the peer may answer owed
  entries in any order and other requests can pass the watched one. The
  proof runs at 8 out_trk entries through a copy of the package. Four
  entries now elaborate, but the invariants were written and run at 8. The
  properties pass as concurrent assertions in the top-level runs, and
  completion exactly once across failover is otherwise checked in
  simulation by the reference models of `make test-top-failover` and
  `make test-mesh`.
- The snoop timer does not expire a fixed time after the send: with
  SNP_TIMEOUT at 253, retries went out 254 to 307 cycles after the first
  send, and responses that reached the PHY up to 39 cycles after the
  time-out were still accepted (snoop_race). The specification gives the
  time-out in cycles with no tolerance, so the bench sweeps the response
  across the expiry one cycle at a time and checks each outcome, but cannot
  pin the race of section 3.7 to its cycle from the ports.
- Random errors above one flit in 1,000 per lane can still confirm lanes that
  have no fault: the heavy runs of `make test-link` (3% of flits with three
  flips and 1% dropped) end in half width, delivering every flit once.
- A transition fault on every flit is a lane one UI late, which training takes
  as a bit offset after the plane drops, so the link keeps the lane in use and
  runs clean instead of moving it to the spare (trans100); the lane testbench,
  without training, spares it. A flip-ones lane on every flit is moved to the
  spare by training only.
- During a change of width, failing flits reach link retry only one in 32, so
  a link that dies in that time reaches the undecodable limit 32 times later.
- The credit-conservation proof closes unbounded in 18 to 23 minutes, but its
  round-trip cover was stopped at step 11 without a trace, so the harness has
  not shown a returned credit (Proofs and equivalence, section 2.5).
- The product-code proof is split into an encoder and a decoder proof; the
  parity identity joining them is checked in simulation only.
- Synthesis of the final design meets 480 MHz at full size by 15.9 ps with
  an ideal clock (`make synth`, worst from the lane decoder's row syndrome
  into its double-error flag) and +9.1 ps by the layout estimate (from
  fab_port's response buffer into out_trk's COMP_ACK input queue). The run
  before had missed by 141.6 ps in snp_retry, from the held peer answer
  through its ID lookup into the retry stage's per-ID epoch and expired
  bits. The retry stage now checks the held answer against registered
  copies of the due ID's generation and epoch, and no snp_retry endpoint is
  within 160 ps of the clock. The reduced build
  (`make synth SYN_F=rtl/thc_reduced.f`) misses by 26.8 ps with an ideal
  clock on 2 endpoints, from peer's down count into the top bits of
  route's timer, and its layout estimate is +0.7 ps. In the run before, it
  missed by 99.0 ps on 25 endpoints (csr's peer-lost time register into
  the error log's information field, now +46.2 ps, and out_trk's peer-lost
  walk), with +42.3 ps by the layout estimate. Paths whose logic did not
  change move by tens to about a hundred picoseconds from run to run,
  because synthesis trades speed for area differently in each run. Each
  figure here is from one run.
- Mutants (`dv/mutants/mutants.tsv`, deliberate test bugs applied to copies):
  the lines of m20 and m26 are gone (plane-down logging and the epoch
  output moved into route), m24 is proved equivalent by `make formal-equiv`
  and m25 by `make formal-equiv-lane` (eqy, undefined values set to zero on
  both sides alike), and m17 is waived. m28 is killed by the prelink run
  (`make test-top-prelink`), and the top-level modules run in the CI
  mutant run. The lane unit joined it too: m15 and m21 are killed by the
  spare and isolation bounds of the lane testbench. m31 mutates the line of
  route that took over m20's work (the plane a received plane-down report
  names) and is killed by `make test-route`. m19's line in snp_retry's
  retry stage changed with its timing fix, and m32 mutates the new line in
  its place. Every unit's mutants now run in CI, with m17 the one waived.
- Coverage and the formal target are not in CI, and place and route has not
  been run.
