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
| `make pnr` | layout of the smaller units one by one from the same config and SDC (outside CI) |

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
| Run time of a whole variant | well under an hour on one machine | P4 72 min wall, 41.5 CPU-minutes in synthesis; P3RT 69 min wall, 35.5 CPU-minutes (see the known issues) | `make synth` |
| Scheduler of one channel alone, unit port budgets of 30% of the cycle | no negative slack | -241.0 ps on 153 input-to-register endpoints, +441.8 ps register to register; 63,434 cells, 7,518 µm², 6.5 CPU-minutes | `make synth-unit UNIT=fy_sched` |
| Layout of the smaller units | every net routed, no DRC, no negative slack | fy_refresh passes (486 cells, setup +947.0 ps slow and +1,118.2 ps fast, hold +14.2 ps); fy_fsw passes (6,422 cells, setup +1,263.3 ps, hold +11.1 ps); see the known issues for the others | `make pnr` |

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not
yet built, with its reason.

- `make synth` runs 69 to 72 minutes per variant on a machine shared with
  other builds (load 10 to 30 on eight cores), with 35.5 and 41.5 CPU-minutes
  in synthesis, so "well under an hour" is missed after two attempts. Each
  scheduler stage-one reduction is its own module now, and
  `make synth-unit UNIT=fy_sched` takes 6.5 CPU-minutes of synthesis against
  about 21 before. What remains is spread over the uniquified instances: the
  four ports and two channels are each synthesized separately, so sharing
  one module per unit would be the next step.
- `make synth-unit UNIT=fy_sched` ends at -241.0 ps on 153 endpoints after
  two restructures. Every failing path starts at `ref_bank_i` and runs
  through the refresh lock, the column and row picks into the bank timers,
  under the unit budget of 30% of the cycle outside the unit. Register to
  register the unit has +441.8 ps. In both variants the worst cclk path runs
  from a fy_refresh register into the same bank timers and meets timing with
  +306.1 ps (P3RT) and +344.6 ps (P4).
- `make pnr`: fy_refresh and fy_fsw pass. A unit's die is sized from its
  pin count where the pins need more edge than 40% utilization gives, and
  hold repair may add buffers up to half the cell count (through a wrapper of
  the flow's repair step, so it depends on the installed flow). fy_rdret
  routes clean with setup +1,440.1 ps but misses hold by 0.5 ps at the slow
  corner after extraction (run before the 10 ps hold margin now in the
  config). fy_qos stops in clock tree synthesis at the resizer's buffer
  limit with hold at -92 ps after 9,792 hold buffers, and fy_mapq had 12,167
  hold endpoints at -338 ps at CTS and was stopped unfinished. The likely cause is
  the SDC: inputs are timed from 50 ps after an ideal clock edge with no
  clock latency, so a register fed straight from an input misses hold by the
  clock tree's insertion delay (158 ps in fy_fsw, 346 ps in fy_qos). fy_regs
  was in global routing with the earlier settings when this was written. The
  gate-level run from X has not been done.
- `make top-stress-refresh-credit` fails (listed in KNOWN_FAILS). Seed 1 of
  the stress test switches from SP2 to SP1 with tXSR of 62 cycles and
  tREFIpb of 32 cycles at SP1, and channel 1 then owes more than eight
  refreshes (assertion `a_no_postpone_past_max` in fy_refresh). The test now
  sets those recorded tables and its first two switches by name. The setting
  is within the switch bound of the settle rule (Na + Nb of 14 or less), so
  the switch must keep the owed count within eight. The refresh unit of this
  tree also issues a REFpb between the MRW entries of the switch, which the
  device model flags as `refresh_in_switch`. With the settle rule built in
  the test passes.
- `make top-stress` (P4 seeds 2 and 5), `make top-p3rt-stress` (seeds 1 and
  5), `make top-switch-reflimit-hold` and `make top-switch-reflimit-drain`
  fail (listed in KNOWN_FAILS). The device
  model flags `refresh_in_switch`: the refresh unit of this tree issues a
  REFpb after the PREAB of a switch and before or between its MRW entries,
  with the credit well below its limit. With the settle rule built in, P4
  seed 5, P3RT seed 2 and `top-stress-refresh-credit` pass, while P4 seed 2
  (a switch from SP0 whose waits span at most 4 intervals), P3RT seeds 1 and
  5 and both postpone-limit switch tests stop on the assertion
  `a_before_within_budget` of fy_fsw.
- `make top-switch-refedge-hold` and `make top-switch-refedge-drain` fail
  (listed in KNOWN_FAILS). A switch whose programmed waits span exactly 14
  refresh intervals, requested with eight refreshes owed, is run in each
  mode. Here the registers take a SETTLE of +7 or -9, a tXSR above
  7 tREFIpb - 16 and a tREFIpb below (tXSR + 16) / 7 without `PSLVERR`, and
  the switch issues a REFpb among its MRW entries. With the settle rule built
  in the same runs stop on `a_before_within_budget`.
- `make top-pd-idle-sp1` and `make top-pd-idle-sp2` fail (listed in
  KNOWN_FAILS). With a row open in every bank, PD_IDLE at 2 tREFIpb and 64
  idle intervals, the channels here enter power-down with banks open and
  wait a new PD_IDLE after each refresh (47% of the time in power-down at
  SP1, 42% at SP2, against 72% and 53% the rule allows at the reset tables).
  With the re-entry rule built in, banks are closed at PD_IDLE / 2 but the
  channel takes 214 (SP1) and 123 (SP2) cycles from PDX back to PDE, which
  gives 57% and 53%.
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
