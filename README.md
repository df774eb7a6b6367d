# Fayal-LPDDRC

Fayal-LPDDRC is a two-channel, x16-per-channel LPDDR5-class memory controller
for a mobile application processor. Up to four AXI4 ports share 20.48 GB/s.
Each AXI beat becomes a 32-byte request, which a per-port regulator admits
into the 48-entry queue of its channel. A scheduler per channel reorders the
queue under FR-FCFS and drives two PHY command slots per controller cycle.
One sequencer initializes the device and moves both channels between three set
points. The block ends at an abstract PHY command-and-data interface.

```
 aclk[p] |                         cclk (320 / 160 / 80 MHz)                          | PHY
         |                                                                            |
 AXI p --+-> fy_port[p] --req--> fy_qos --ch0--> fy_mapq[0] <--> fy_sched[0] --cmd x2-+-> PHY 0
 (x4)    |   split, ROB  <--+           --ch1--> fy_mapq[1] <--> fy_sched[1] --cmd x2-+-> PHY 1
         |                  |                        ^             ^   ^              |
         |                  +---- fy_rdret[0..1] <---+-- rd data --+---|--------------+-- PHY 0/1
         |                                       fy_refresh[0..1]--+   |
 APB  ---+-> fy_regs (pclk) ---- config by handshake ---> fy_fsw -----+-> clock generator, PHY
```

## Variants

| Top | Ports |
|---|---|
| `fy_lpddrc_p4` | four general AXI4 ports |
| `fy_lpddrc_p3rt` | two general ports and one read-only real-time port |

## Features

- Two independent channels, set points of 5120, 2560 and 1280 MT/s
  (cclk 320, 160, 80 MHz), 256-bit datapath, one BL16 burst per cycle per
  channel.
- AXI4 slave ports on their own clocks: 64 reads and 32 writes outstanding,
  INCR, WRAP and FIXED bursts, narrow beats, eight regions per port, a read
  reorder buffer that keeps order per ID.
- Token-bucket regulators, weighted deficit admission and starvation counters
  per port.
- Address map with bank and bank-group XOR hashing, 48-entry queue per channel
  with same-address dependencies, write data buffer.
- FR-FCFS scheduling in two pipeline stages on per-entry vectors: each
  entry keeps its bank and row hit as state, stage one registers per-bank
  winner vectors, and stage two reads only the two picked entries. Bank state
  machines, all the timing parameters of the specification, write drain,
  row-hit streak cap, deadline escalation.
- Per-bank refresh with eight postponed or pulled in.
- Read retry on a PHY error flag and an error window that requests a step
  down.
- One sequencer for initialization, frequency switches in hold or drain
  mode (software command or error step-down), power-down per channel left on
  a request or a due refresh, and self-refresh with clock stop and wake.
- Resets of each domain alone. A port or controller reset reaches the
  controller-clock half of every affected port through a handshake, so no
  torn or replayed request crosses, and a port reset with the clock stopped
  wakes it.
- APB4 registers with shadowed timing and MRW tables per set point, per-port
  byte and read-latency counters read by snapshot, per-channel error counters
  and an interrupt.
- P3RT: a read-only real-time port whose ARUSER carries the deadline, a beat
  limit on its accepted reads, reserved queue entries and a prefetch
  watermark wait before a switch.

The specification is [doc/interface.rst](doc/interface.rst).

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, GCC
and, for the ordering models, Rumur.

```
make lint test elab
```

CI (`.ci/run`) runs these three, then `make mutants` and `make formal-sim`,
with `make formal` side by side in the background.

`make test` runs every unit and top-level test, four at a time, and ends with
a line `N passed, N failed`. A test in the known-issues list below still runs
and is reported as KNOWN without failing the run.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both variants, the register header through GCC |
| `make elab` | Yosys elaboration of both variants, no latch, loop, undriven or multiply driven net, RAM macro mapping |
| `make test` | unit benches, testbench self-test, top-level tests on both variants |
| `make coverage` | `make test` with every bench built for Verilator line coverage, then line, branch and cover point figures of `rtl/` per unit (see [doc/verification.rst](doc/verification.rst)) |
| `make formal` | SymbiYosys proofs of scheduler timing, refresh bound and queue hold, side by side (see [doc/verification.rst](doc/verification.rst)) |
| `make formal-sim` | the same properties as concurrent SVA in Verilator under random legal inputs |
| `make mutants` | one-line deliberate test bugs of the mutant table, each on a copy |
| `make mutant-equiv` | SymbiYosys proof that a surviving mutant marked equivalent gives the design's outputs |
| `make model` | Murphi ordering models (outside CI) |
| `make synth-unit UNIT=fy_qos` | one unit through ASAP7 synthesis and timing at 320 MHz |
| `make synth` | `synth-p4` and `synth-p3rt`, each variant whole through ASAP7 synthesis and timing per clock (outside CI) |
| `make pnr` | layout of every unit one by one from the same config and SDC, `make pnr-fy_sched` for one (outside CI) |

The C register header is `sw/fy_lpddrc_regs.h`.

## Measured results

Figures are from seed 1 of each named test, at SP0 with refresh on unless
stated.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Data-bus utilization, four ports of sequential 2 KB reads | at least 90% per channel | 99.98% and 99.99% | `make top-perf-seq` |
| Data-bus utilization, random 64 B, 2:1 reads to writes | at least 60% per channel | 64.3% and 62.5% | `make top-perf-rand` |
| Share of a port programmed to 25% beside three saturating ports | at least 95% in every 10,000-cycle window | 99.7% (worst window) | `make top-isolation` |
| Real-time read of up to 16 beats under saturating traffic, real-time port within its budget of QOS_RATE 0x0080 and QOS_BURST 128 (P3RT), AR to last R | at most 300 cycles | worst 76, 99th percentile 69, mean 50.5 over 585 reads | `make top-p3rt-rt-latency` |
| Real-time read by length, 1 to 16 beats, same budget (P3RT) | at most 300 cycles | worst 69 (12 beats), 64 at 16 beats | `make top-p3rt-rt-budget` |
| Real-time read behind a same-address write of a port over budget, with about 20 reads pending and 12 older writes to its bank (P3RT) | at most 300 cycles | 34 to 46 cycles over 4 cases | `make top-p3rt-rt-inherit` |
| Switch overhead beyond programmed waits and handshakes, hold mode | at most 96 cycles | 34 worst, 18.5 mean over 12 switches | `make top-switch` |
| Switch overhead, drain mode | at most 96 cycles | 18 worst, 15.8 mean over 12 switches | `make top-switch` |
| Switch with 8.01 refreshes owed and 69 write beats waiting (WR_HIGH 32) | at most 96 cycles | 35 (hold), 14 (drain) | `make top-switch-reflimit-hold`, `make top-switch-reflimit-drain` |
| Switch whose programmed waits span 14 refresh intervals, requested with eight owed, hold (SP0 to SP2) and drain (SP0 to SP1) | every bank within its postpone limit | at most 8.28 owed in absolute time (eight plus the interval not yet counted), no device violation | `make top-switch-refedge-hold`, `make top-switch-refedge-drain` |
| Idle channel with every bank left open, PD_IDLE of two tREFIpb, 64 idle intervals | in power-down most of the period | 87.3% at SP1, 81.7% at SP2 (worst round and channel) | `make top-pd-idle-sp1`, `make top-pd-idle-sp2` |
| Lone read behind three write streams | served within its wait bound | 47 cycles | `make top-lone-read` |
| Setup slack at 320 MHz, slow corner, per unit after synthesis | no negative slack | fy_qos 605 ps, fy_refresh 1006 ps, fy_mapq 962 ps, fy_port 660 ps, fy_rdret 1481 ps, fy_fsw 1242 ps, fy_regs 907 ps | `make synth-unit` |
| P4 whole after synthesis, 320 MHz on cclk and every aclk, APB clock 100 MHz | no negative slack | cclk +344.6 ps, aclk0 to aclk3 +1,464.5, +1,464.5, +1,464.5, +1,439.6 ps, pclk +3,370.3 ps; 643,619 cells, 46 macros, 97,693 µm² | `make synth-p4` |
| P3RT whole after synthesis, same clocks and rt_aclk at 320 MHz | no negative slack | cclk +306.1 ps, aclk0 +1,436.7 ps, aclk1 +1,464.9 ps, rt_aclk +768.1 ps, pclk +3,438.0 ps; 522,059 cells, 37 macros, 78,800 µm² | `make synth-p3rt` |
| Scheduler of one channel alone, unit port budgets of 30% of the cycle | no negative slack | +186.2 ps worst, +513.8 ps register to register; 63,633 cells, 7,562 µm², 6.7 CPU-minutes | `make synth-unit UNIT=fy_sched` |

Synthesis of a whole variant has no target in the requirements. `make synth`
took 72 minutes of wall time for P4, with 41.5 CPU-minutes in synthesis, and
69 minutes for P3RT, with 35.5 CPU-minutes, on a machine shared with other
builds.

## Layout

Each unit is laid out alone on ASAP7 by `make pnr-<design>`, from the same
config and SDC as synthesis, at 320 MHz on cclk and aclk and 100 MHz on the
APB clock. A unit passes with every net routed, no violation in the router's
DRC report and no negative setup or hold slack at the slow (WC) and fast (BC)
corners on extracted parasitics. `make pnr` runs every row below.

The blocks around a unit launch and capture on the same clock tree, so a
unit's ports are timed against a virtual clock whose source latency is the
unit's estimated insertion delay (`PNR_LATENCY_<design>` in the Makefile,
130 ps unless given). Logic outside the unit keeps 30% of the cycle on every
port. Before clock tree synthesis the real clock carries the same estimate as
ideal latency. The tree is about twice as slow at WC as at BC, and one SDC
serves both corners, so the estimate is the mean of the unit's insertion
delay at the two corners, as `make pnr-<design>` reports it. Hold is
repaired by the flow alone, within its own buffer budget, with a margin of
25 ps for the difference between estimated and extracted parasitics. A unit
past 40,000 cells after synthesis is laid out at reduced sizes through its
parameters, with the 256-bit datapath and every clock kept.

| Design | Cells after synthesis | Sizes | Setup WC / BC (ps) | Hold WC / BC (ps) | Router DRC | Run time | Result | Make target |
|---|---|---|---|---|---|---|---|---|
| fy_refresh | 409 | full | +946.7 / +1,117.7 | +44.3 / +22.5 | 0 | 6 min | pass | `make pnr-fy_refresh` |
| fy_fsw | 3,959 | full | +1,322.6 / +1,738.3 | +36.2 / +9.3 | 0 | 23 min | pass | `make pnr-fy_fsw` |
| fy_rdret | 4,354 | full | +1,322.7 / +1,739.1 | +71.5 / +3.5 | 0 | 36 min | pass | `make pnr-fy_rdret` |
| fy_qos | 12,469 | full (`NUM_PORTS=4`) | not reached | -30.5 at clock tree synthesis | not reached | 25 min to the stop | fail (first attempt, 130 ps estimate) | `make pnr-fy_qos` |
| fy_port, real-time port | 56,782 | needs reduced sizes | not run | not run | not run | | not run | `make pnr-fy_port_rt` |
| fy_port | not run | needs reduced sizes | not run | not run | not run | | not run | `make pnr-fy_port` |
| fy_regs | 31,205 (46,169 with four ports) | `NUM_PORTS=2` | not finished | not finished | not finished | | not finished | `make pnr-fy_regs` |
| fy_mapq | not run | `DEPTH=16` | not run | not run | not run | | not run | `make pnr-fy_mapq` |
| fy_sched | 63,434 at 48 entries | `DEPTH=16` | not run | not run | not run | | not run | `make pnr-fy_sched` |

The real-time port row is fy_port as P3RT instantiates it (`PORT_ID=2`,
`READ_ONLY=1`, `USE_ARUSER=1`). The fy_qos row is its first attempt, with
a 130 ps estimate. The first attempts of fy_fsw and fy_rdret, with a 150 ps
estimate and a 10 ps hold margin, missed hold at BC by 10.4 and 15.7 ps
after 71 and 89 minutes, while the machine was heavily loaded.

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not
yet built, with its reason.

- `make pnr`: fy_refresh, fy_fsw and fy_rdret pass. The first attempts of fy_fsw and
  fy_rdret routed clean with setup to spare but missed hold at the fast
  corner by 10.4 and 15.7 ps, on registers that drive output ports. They used
  an estimate of 150 ps, about their insertion delay at WC, so at BC, where
  the tree is about twice as fast, each output needed about 90 ps of hold
  buffers,
  and the extracted parasitics came out about 20 ps worse than the estimated
  ones the flow repaired on. With the mean of both corners (110 and 115 ps)
  and a 25 ps margin they pass, fy_fsw with 188 hold buffers at clock tree
  synthesis against 590 before and fy_rdret with 29 against 106.
- `make pnr-fy_qos` stops in clock tree synthesis at the flow's buffer
  limit, with hold at -30.5 ps after 3,916 hold buffers on paths from the
  request inputs into the admission registers. Its 5,168 pins set the die
  (8.5% utilization), so its clock tree has five buffer levels. The
  starting hold slack of -136 ps on those paths puts its insertion delay at
  WC near 300 ps, against the 130 ps estimate it ran with (not measured,
  because the run stopped before the tree was written). One latency serves
  both corners, so a larger estimate moves hold buffers from its 4,493
  inputs at WC to its 674 outputs at BC, and we expect a pass to need a latency
  per corner, which an SDC cannot set. Its second attempt, with a 230 ps
  estimate, had not finished when this was written.
- fy_port has 56,782 cells after synthesis in its real-time configuration,
  past 40,000. The general port was not synthesized. Its sizes (the crossing FIFO
  depths of the port package, MAX_READS and ROB_BANK_SLOTS) are package
  constants rather than module parameters, so it has no reduced-size layout
  yet. fy_regs has 46,169 cells with four ports, so it is laid out with two
  (31,205 cells), and that run had not finished when this was written.
  fy_mapq and fy_sched at 16 entries have not been laid out.
  The gate-level run from X has not been done.
- The settle level of a switch covers its programmed waits only when
  `Na + Nb` is 14 or less (Frequency switch, refresh credit across a switch,
  in the interface specification). The registers only limit tXSR against
  tREFIpb of its own table, so the bound, with the MRW delays and the sum
  that combines the timing table of one set point with the MRW table of
  another, is not checked on the write. A switch past the bound runs with the level
  at -8 and can owe more than eight refreshes.
- The settle rule allows 48 sequence cycles per phase of a switch and 4 per
  MRW entry. These allowances come from the sequences seen in simulation,
  where a P3RT self-refresh entry needed more than 16, and are checked by
  the assertions `a_before_within_budget` and `a_after_within_budget` of
  fy_fsw in simulation only. The register check on tXSR against tREFIpb
  still uses 16.
- The scheduler registers the refresh requests, so it sees a request one
  cycle after the refresh unit raises or drops it. In the first cycle of the
  hold that follows settling it can still serve a request raised before the
  hold, and the assertion `a_hold_at_limit` of fy_refresh, which allows a
  refresh in the hold only at the postpone limit, would then fail, although
  such a refresh comes before the PREAB and not between MRW entries. No test
  has hit it. For the same reason an urgent refresh has tREFIpb minus one
  cycle to be served.
- The stress test's draws and `make top-switch-refedge-hold` and
  `make top-switch-refedge-drain` compute the switch bound with an earlier
  form of the settle rule (16 cycles per phase, no term for the longest of
  tRFCab, tRFCpb, tRAS and tWR). The edge tests therefore run past
  the bound of the specification rather than at it, and the stress draws
  may include switches past it. All of them pass, with at most 8.28
  refreshes owed in absolute time, but the edge of the final rule is not
  tested.
- Power-down closes banks left open with one PREAB at half of `PD_IDLE`, so
  a short gap in traffic longer than that loses the open rows of the
  channel.
- A bank whose only urgent hit was picked in the last cycle offers no second
  hit in the next one, so it takes a column command on consecutive cycles
  only from non-urgent hits.
- An R or B beat written into a port's response FIFO in the very edge where
  `aresetn_i` or `cresetn_i` asserts can be torn in silicon, because the
  port-clock side stops taking beats two edges later, the depth of the pointer
  synchronizer. Three-stage synchronizers on those FIFOs would remove it. No
  simulation can show the window.
- `make top-p3rt-rt-isolation`, `make top-p3rt-share` and
  `make top-p3rt-rt-over-budget` fail (listed in KNOWN_FAILS). Every
  real-time read is urgent (ARUSER 6, URGENCY.THRESH 8), RT_LIMIT is 32
  beats and the real-time port saturates against its own QOS_RATE of 0x0080
  (0x0020 in `rt-over-budget`). The port still takes 0.72 to 0.76 requests
  per cycle of channel 0 in `rt-isolation`, where a general port programmed
  to 25% gets under 1% of its share, and 0.6 per cycle in `share`, where the
  general ports reach 0.44 and 0.83 of their rates with each channel idle
  about half the time. In `rt-over-budget` port 0 reaches 0.47 of its
  rate. With urgency limited to a port within budget in the arbiter, the
  figures stay about the same in `rt-isolation` and `share`, and port 0 reaches
  0.88 in `rt-over-budget`. Every real-time read in these tests completes
  within 120 cycles, far inside the starvation limit. With RT_LIMIT of 8 or
  16 beats both share checks pass (`make top-p3rt-rt-isolation-limit8`,
  `make top-p3rt-share-limit16`). A per-cycle count in a probe copy of
  `share` (channel 0, 20,000 cycles) found 7,306 cycles with no column
  command while some queued command could legally issue: 3,711 from the
  read and write phases (2,344 with an urgent read holding the read phase,
  874 with a row opened for an urgent read waiting for its column command),
  2,522 with the row slot busy while another PRE or ACT was legal, 704 of
  stage-one lag and only 345 from forced precharges of urgent misses.
  Urgent reads hold the read phase past the high watermark, 20 to 35 of the
  48 entries fill with writes, and the general ports can no longer be
  admitted, so the slots count as idle and the real-time port takes them
  over budget through its reserved entries. A fill of idle column slots with
  hits of the other direction was tried and moved none of the figures.
- With programmed rates that add up to more than a channel, the weights
  decide among ports within budget, and a 25% port with weight 1 against
  aggressors of weight 8 got a quarter of its share in a unit probe.
- Under a steady stream of urgent reads, writes wait until the queue fills.
- `make coverage` has not yet finished a full run, so the coverage of `rtl/`
  per unit and the hits of the test plan's cover points are not measured.
  The target is 90% of lines and of branches in every unit, with every
  cover point hit.
- Built for coverage, the scheduler unit bench makes no progress in its
  `reset` test (seed 1 ran 37 minutes without output and was stopped, and a
  2,000-cycle run stopped at a 90-second limit), while its other tests
  finish and the plain build passes `reset` on all three seeds. A build with
  `--coverage-line` alone stalls the same way. `make
  coverage` therefore reports `unit-sched` as failed. The unit
  rules have no time limit of their own, so such a run holds CI until its
  overall limit.
