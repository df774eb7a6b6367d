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
| Data-bus utilization, four ports of sequential 2 KB reads | at least 90% per channel | 99.98% and 99.98% | `make top-perf-seq` |
| Data-bus utilization, random 64 B, 2:1 reads to writes | at least 60% per channel | 63.6% and 64.2% | `make top-perf-rand` |
| Share of a port programmed to 25% beside three saturating ports | at least 95% in every 10,000-cycle window | 99.6% (worst window) | `make top-isolation` |
| Real-time read of up to 16 beats under saturating traffic (P3RT), AR to last R | at most 300 cycles | worst 72, 99th percentile 68, mean 50.2 over 598 reads | `make top-p3rt-rt-latency` |
| Real-time read by length, 1 to 16 beats (P3RT) | at most 300 cycles | worst 71 (14 beats) | `make top-p3rt-rt-budget` |
| Real-time read behind a same-address write of a port over budget, with about 20 reads pending and 12 older writes to its bank (P3RT) | at most 300 cycles | 34 to 46 cycles over 4 cases | `make top-p3rt-rt-inherit` |
| Switch overhead beyond programmed waits and handshakes, hold mode | at most 96 cycles | 31 worst, 19.5 mean over 12 switches | `make top-switch` |
| Switch overhead, drain mode | at most 96 cycles | 20 worst, 15.4 mean over 12 switches | `make top-switch` |
| Switch with 8.01 refreshes owed and 69 write beats waiting (WR_HIGH 32) | at most 96 cycles | 32 (hold), 14 (drain) | `make top-switch-reflimit-hold`, `make top-switch-reflimit-drain` |
| Lone read behind three write streams | served within its wait bound | 49 cycles | `make top-lone-read` |
| Setup slack at 320 MHz, slow corner, per unit after synthesis | no negative slack | fy_qos 605 ps, fy_refresh 1024 ps, fy_mapq 962 ps, fy_port 660 ps, fy_rdret 1481 ps, fy_fsw 1488 ps, fy_regs 907 ps | `make synth-unit` |
| P4 whole after synthesis, 320 MHz on cclk and every aclk, APB clock 100 MHz | no negative slack | cclk +344.6 ps, aclk0 to aclk3 +1,464.5, +1,464.5, +1,464.5, +1,439.6 ps, pclk +3,370.3 ps; 643,619 cells, 46 macros, 97,693 µm² | `make synth-p4` |
| P3RT whole after synthesis, same clocks and rt_aclk at 320 MHz | no negative slack | cclk +306.1 ps, aclk0 +1,436.7 ps, aclk1 +1,464.9 ps, rt_aclk +768.1 ps, pclk +3,438.0 ps; 522,059 cells, 37 macros, 78,800 µm² | `make synth-p3rt` |
| Scheduler of one channel alone, unit port budgets of 30% of the cycle | no negative slack | -241.0 ps on 153 input-to-register endpoints, +441.8 ps register to register; 63,434 cells, 7,518 µm², 6.5 CPU-minutes | `make synth-unit UNIT=fy_sched` |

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
| fy_regs | 31,205 (46,169 with four ports) | `NUM_PORTS=2` | running | running | running | | running | `make pnr-fy_regs` |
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

- `make synth-unit UNIT=fy_sched` ends at -241.0 ps on 153 endpoints after
  two restructures. Every failing path starts at `ref_bank_i` and runs
  through the refresh lock, the column and row picks into the bank timers,
  under the unit budget of 30% of the cycle outside the unit. Register to
  register the unit has +441.8 ps. In both variants the worst cclk path runs
  from a fy_refresh register into the same bank timers and meets timing with
  +306.1 ps (P3RT) and +344.6 ps (P4).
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
- `make top-stress-refresh-credit` fails (listed in KNOWN_FAILS). Seed 1 of
  the stress test switches from SP2 to SP1 with tXSR of 62 cycles and
  tREFIpb of 32 cycles at SP1, and channel 1 then owes more than eight
  refreshes (assertion `a_no_postpone_past_max` in fy_refresh). The same
  seed passes with tXSR of 35 or less. The specification does not bound
  tXSR, the switch time or `REFCFG.SETTLE` against tREFIpb, so either it
  gets such a bound or the refresh unit must pull refreshes in ahead of a
  switch. The trace also shows per-bank refreshes between the MRW entries of
  a switch, and the specification lists settling before PREAB and the MRW
  entries without saying whether that order is binding.
- The specification does not say when refreshes of open banks are pulled in.
  In one stress run at SP1 with PD_IDLE above tREFIpb, a channel with open
  rows refreshed each bank only when due and never entered power-down.
- A bank whose only urgent hit was picked in the last cycle offers no second
  hit in the next one, so it takes a column command on consecutive cycles
  only from non-urgent hits.
- An R or B beat written into a port's response FIFO in the very edge where
  `aresetn_i` or `cresetn_i` asserts can be torn in silicon, because the
  port-clock side stops taking beats two edges later, the depth of the pointer
  synchronizer. Three-stage synchronizers on those FIFOs would remove it. No
  simulation can show the window.
- The specification does not say what sets `INT_STATUS.CMD_REFUSED` when a
  `CMD` write is refused with `PSLVERR`. `make top-apb-errors` prints the
  value and does not check it.
- `make top-p3rt-rt-isolation` and `make top-p3rt-share` fail (listed in
  KNOWN_FAILS). With every real-time read urgent (ARUSER 6, URGENCY.THRESH 8)
  and RT_LIMIT at 32 beats, the real-time port takes about 0.75 requests per
  cycle of channel 0, and a general port programmed to 25% gets about 1% of
  its share. In `share` the two general ports reach 0.47 and 0.94 of their
  rates while each channel is idle 47% of the time. The specification admits
  urgent real-time requests ahead of every budget, so RT_LIMIT over the
  read latency is the only bound, and the forced precharges of urgent misses
  leave the channel idle with about 40 general requests waiting. With
  RT_LIMIT of 8 or 16 beats both checks pass (`make top-p3rt-rt-isolation-limit8`,
  `make top-p3rt-share-limit16`). Whether the share targets of the
  requirements hold with a saturating real-time port is left to the
  specification.
- The number of address and data handshakes a port takes while cclk is
  stopped is not in the specification. `make top-clkstop-traffic` checks at
  least 8 of each (the smallest request FIFO of the architecture) and sees
  16 AR, 16 AW and 8 W beats per general port.
- With programmed rates that add up to more than a channel, the weights
  decide among ports within budget, and a 25% port with weight 1 against
  aggressors of weight 8 got a quarter of its share in a unit probe.
- Under a steady stream of urgent reads, writes wait until the queue fills.
