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
| Three sockets in a full mesh (six bridges) with a fabric model per socket and one reference model of every line's value and holders: snoops to both peers, die backpressure, socket reset with peer-lost cleanup | `make test-mesh` |

The failover and restore state machine with the cross-plane handoff is not
built yet.

## Use

`make lint test elab` is the test command and what CI runs (`.ci/run`
installs the packages it needs first). Other targets:

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on the full and reduced builds, with and without the RAM macros |
| `make test` | every unit and top-level bench on fixed seeds |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make formal` | the SymbiYosys proofs (product code, link delivery, credits) |
| `make model` | the rumur models of the protocol and of the in_trk pipeline |
| `make mutants` | the one-line RTL mutants of the units in `dv/mutants/units_in_ci` |
| `make synth` | full-size synthesis at the ASAP7 slow corner, 480 MHz |
| `make target3` | the 1,000 two-lane fault cases of target 3 (about two hours) |
| `make test-mesh` | the three-socket mesh bench on short fixed seeds (part of `make test`) |
| `make test-mesh-long` | the mesh bench on longer seeds, 1% lane faults |

The full build has 512 out_trk entries, 256 in_trk entries, 64 snoop entries
and 256 snoop IDs. `rtl/thc_reduced.f` selects the reduced build (64, 32, 8
and 32), which is also the build named for place and route. The tools and
their versions are listed in `tools/README.rst`.

## Measured results

The figures below were measured on the current design by the make target
named. The targets are those of the Thurso-CCB requirements.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Data slots busy, one plane, 400 ns round trip, random reads, writebacks and snoops | at least 90% | 99.6% and 93.3% (the two directions) | `make test-top` (target1) |
| Data slots busy, both planes | at least 90% each | 77.7% to 78.2% | `make test-top` (target1_both) |
| Data slots busy, even read, writeback and snoop mix | at least 90% | 67.1% to 67.3% on one plane, 42.4% to 42.7% on both | `make test-top` (even_mix, even_mix_both) |
| Zero-load latency, die port to die port, backplane excluded | 32 cycles | 34 (RD_SHARED), 39 (COMP_DATA) | `make test-top` (latency) |
| Single-lane transition fault at 1% of flits, lanes 0, 7 and 16 | on the spare within 65,536 flits | 4,052 flits | `make test-link` (trans1) |
| Transition fault masked by repeated data, lanes 9 and 3 | on the spare within 65,536 flits | 3,695 and 3,696 flits | `make test-link` (masked) |
| One corrupted idle flit under saturated traffic | one NAK, one replay | one NAK, one replay, 4.2% of the next 4,096 flits sent again | `make test-link` (nak) |
| Product code | every single flip corrected, every double flagged | proved at full flit size (encoder and decoder in two parts) | `make formal-pc` |
| Link delivery, 3-bit sequence space, 4-flit replay buffer | exactly once, in order | proved unbounded | `make formal-llr` |
| Credit conservation, 4-entry pools | proved | bounded to depth 8 only | `make formal-credit` |
| Protocol models | pass | four models pass, 11 to 119 s each | `make model` |
| Full-size synthesis, ASAP7 slow corner, 480 MHz | no negative slack | -73.8 ps with an ideal clock, +5.8 ps by the layout estimate | `make synth` |
| Link units alone, same corner and clock | no negative slack | thc_llr +247 ps, thc_train +206 ps, thc_lane +174 ps (ideal clock) | `make synth SYN_TOP=<unit> SYN_F=<lists>` |
| Mesh, random reads, writebacks and snoops over three sockets, die backpressure | every transaction completes once, every line's value as the reference model | passed, 47,913 transactions in 21,508 cycles | `make test-mesh-long` (random:11) |
| Mesh, the same on another seed | as above | passed, 48,049 transactions in 21,429 cycles | `make test-mesh-long` (random:12) |
| Mesh, plane 0 between sockets 0 and 1 killed and restored under traffic | target 2, every transaction completes once | failed: 217 messages sent before the kill still undelivered 5,000 cycles later, 2 lost at the restore, hang | `make test-mesh-long` (plane_kill:13) |
| Mesh, faults of both kinds at 1% of flits on three links at once | each lane on the spare within 65,536 flits | passed, spared after 3,024, 11,072 and 11,075 flits, 48,321 transactions in 24,739 cycles | `make test-mesh-long` (lane_faults:14) |
| Mesh, socket 2 reset under traffic, peers clean up and link again | every transaction completes once, first access after reset | passed, 33,155 transactions in 15,972 cycles | `make test-mesh-long` (reset_socket:15) |

## Known issues

Each line gives an open item and its reason. The listed bench runs still run
and are reported as XFAIL (`dv/link/known_failures`, `dv/top/known_failures`,
`dv/mesh/known_failures`).

- Failover: route keeps the stream map and epoch but has no failover and
  restore machine, no plane-down handoff and no tunneled replay, so a plane
  kill under traffic is not yet survived without loss (target 2 not met; the
  failover run of `make test-top-extra` measured 31.3% on the survivor). The
  rule for an outage of both planes (specification section 5.8) is not built.
  The plane_kill runs of the mesh bench hang with messages of the killed
  plane's stream lost between the two sockets of that plane.
- Ones-only lane faults in the mesh bench: at 10% of flits on lanes 5 and 12
  of plane 0 (sockets 0 to 1 and 2 to 0, run lane_faults:3 of
  `make test-mesh`) neither lane is moved to the spare within 65,536 flits
  and nothing is logged, while a transition-only lane on a third link is
  spared after 3,024 flits (target 3 not met in that case). At 1% the same
  links were spared within 11,075 flits in `make test-mesh-long`.
- Target 1 on both planes is 77.7% to 78.2% (`make test-top`, run
  target1_both), and the even mix 67.1% to 67.3% on one plane and 42.4% to
  42.7% on both (runs even_mix and even_mix_both). In the two-plane runs
  out_trk holds 485 to 488 of its 512 entries on both sockets, so the caches'
  requests wait for entries. The one-plane even mix shows no printed
  resource near full (out_trk 323 of 512), and its limit is not yet traced.
  At 90% on both planes each die would have to give its bridge about four
  answers a cycle in target 1 (about 2.5 of them to in_trk) and about five
  responses a cycle on the four-lane d2b rsp channel in the even mix.
- A writeback waits at the head of the die request channel while its
  stream's 16 writeback line places are taken, which also holds up the other
  stream's requests (for example while a stream is held in a failover).
- Zero-load latency is 34 cycles for a request and 39 for completion data,
  above the 32-cycle budget; the link stack takes 19 of them.
- Target 3, two faulty lanes: 30 of the first 40 seeded cases of `make target3`
  end with both lanes localized in half width, against 95% over 1,000 cases;
  most misses have two transition-only lanes and never ask for half width.
- A transition fault on lanes of columns 8 to 15 under slot data that is the
  same in every row is not localized (specification section 5.4, dv/link run
  masked_rows:26); the same run on lane 3 (masked_rows:25) also fails, cause
  not yet found.
- In heavy random flips the detector can confirm lanes that have no fault and
  take a direction to half width.
- Width changes: replays of flits up to the switch point go out under the old
  map until the acknowledgement; more than the undecodable limit of them in a
  row takes the plane down. No test reaches this case.
- The credit-conservation proof reaches only depth 8, which does not cover a
  delivered message; unbounded runs did not finish.
- The product-code proof is split into an encoder and a decoder proof; the
  parity identity joining them is checked in simulation only.
- Full-size synthesis misses 480 MHz at the slow corner by 73.8 ps (ideal
  clock; +5.8 ps by the layout estimate) after two rounds of pipelining. The
  worst path runs from one stream's response queue output through the
  response dispatch and snp_retry's stream pick into the other stream's
  queue free count.
- Mutants (`dv/mutants/mutants.tsv`, deliberate test bugs applied to copies):
  24 of 30 are killed and one is waived. Five survive and keep their units
  (lane, pack and the top-level modules) out of the CI mutant run: m20 is
  unreachable while route sends no plane-down report, m24, m25 and m26 are
  believed equivalent (an unused error code, a reset value overwritten
  before use, an output the top leaves unread) but not proved with eqy, and
  m28 needs a test that sends a request before the first link-up.
- Coverage, the formal target and the remaining mutants are not yet in CI;
  place and route has not been run.
