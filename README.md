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
| Die port with per-channel credits; outbound tracker with writeback grants and peer-lost completion | `make test-outtrk` |
| Inbound tracker with duplicate suppression, acknowledgement table and peer-lost cleanup; snoop retry with generation bits and retained responses | `make test-intrk` |
| APB4 registers, first-error log, interrupts, counters; C header `sw/thc_regs.h` generated from the register tables | `make test-csr` |
| Two bridges end to end over the backplane model with MOESI fabric models and a reference model | `make test-top` |

The failover and restore state machine with the cross-plane handoff, and
the three-instance mesh bench, are not built yet.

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
| Data slots busy, one plane, 400 ns round trip, random reads, writebacks and snoops | at least 90% | 90.7% and 90.6% (the two directions) | `make test-top` (target1) |
| Data slots busy, both planes | at least 90% each | 45.6% to 45.8% | `make test-top` (target1_both) |
| Data slots busy, even read, writeback and snoop mix | at least 90% | 42.0% on one plane | `make test-top` (even_mix) |
| Zero-load latency, die port to die port, backplane excluded | 32 cycles | 34 (RD_SHARED), 39 (COMP_DATA) | `make test-top` (latency) |
| Single-lane fault at 1% of flits, either kind, each of the 17 code lanes | on the spare within 65,536 flits | 4,124 to 4,153 flits | `make test-lane-sweep` |
| Single-lane fault at 1% of flits, lanes 0, 7 and 16 | on the spare within 65,536 flits | 4,055 to 4,200 flits | `make test-link` (ones1, trans1) |
| Transition fault masked by repeated data, lanes 9, 3, 12, 8, 15 and 16 | on the spare within 65,536 flits | 3,703 to 4,296 flits | `make test-link` (masked, masked_rows) |
| Two faulty lanes, 1% of flits each (target 3) | at least 95% of 1,000 cases localized in half width | 350 of 350 run (seeds 1001 to 1250 and 1501 to 1600); the other 650 not run | `make target3` |
| Fault-free plane, single flips on one flit in 1,000 per lane | full width, no lane confirmed | 62 lanes isolated and returned per run of 150,000 flits (both directions, two seeds), none confirmed | `make test-link` (noise) |
| One corrupted idle flit under saturated traffic | one NAK, one replay | one NAK, one replay, 4.2% of the next 4,096 flits sent again | `make test-link` (nak) |
| Product code | every single flip corrected, every double flagged | proved at full flit size (encoder and decoder in two parts) | `make formal-pc` |
| Link delivery, 3-bit sequence space, 4-flit replay buffer | exactly once, in order | proved unbounded | `make formal-llr` |
| Credit conservation, 4-entry pools | proved | bounded to depth 8 only | `make formal-credit` |
| Protocol models | pass | four models pass, 11 to 119 s each | `make model` |
| Full-size synthesis, ASAP7 slow corner, 480 MHz | no negative slack | -73.8 ps with an ideal clock, +5.8 ps by the layout estimate | `make synth` |
| Link units alone, same corner and clock | no negative slack | thc_llr +247 ps, thc_train +206 ps, thc_lane +158 ps (ideal clock) | `make synth SYN_TOP=<unit> SYN_F=<lists>` |

## Known issues

Each line gives an open item and its reason. The listed bench runs still run
and are reported as XFAIL (`dv/link/known_failures`, `dv/top/known_failures`).

- Failover: route keeps the stream map and epoch but has no failover and
  restore machine, no plane-down handoff and no tunneled replay, so a plane
  kill under traffic is not yet survived without loss (target 2 not met; the
  failover run of `make test-top-extra` measured 31.3% on the survivor). The
  rule for an outage of both planes (specification section 5.8) is not built.
- Target 1 on both planes is 45.6% to 45.8% and the even mix 42.0%: in_trk's
  64 write-data buffers are held from the writeback grant to the home's
  acceptance, about 330 cycles, which caps writebacks near 0.2 per cycle and
  stalls reads queued behind them.
- Zero-load latency is 34 cycles for a request and 39 for completion data,
  above the 32-cycle budget; the link stack takes 19 of them.
- Target 3 is measured on 350 of the 1,000 cases of `make target3` (seeds
  1001 to 1250 and 1501 to 1600, all localized in half width, run in chunks
  of 50); the other 650 were not run for lack of machine time.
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
