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
- FR-FCFS scheduling in two pipeline stages, bank state machines, all the
  timing parameters of the specification, write drain, row-hit streak cap,
  deadline escalation.
- Per-bank refresh with eight postponed or pulled in.
- Read retry on a PHY error flag and an error window that requests a step
  down.
- One sequencer for initialization, frequency switches in hold or drain
  mode (software command or error step-down), power-down per channel and
  self-refresh with clock stop and wake.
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

`make test` runs every unit and top-level test, four at a time, and ends with
a line `N passed, N failed`. A test in the known-issues list below still runs
and is reported as KNOWN without failing the run.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both variants, the register header through GCC |
| `make elab` | Yosys elaboration of both variants, no latch, loop, undriven or multiply driven net, RAM macro mapping |
| `make test` | unit benches, testbench self-test, top-level tests on both variants |
| `make formal` | SymbiYosys proofs of scheduler timing, refresh bound and queue hold |
| `make mutants` | one-line deliberate test bugs of the mutant table, each on a copy |
| `make model` | Murphi ordering models (outside CI) |
| `make synth-unit UNIT=fy_qos` | one unit through ASAP7 synthesis and timing at 320 MHz |
| `make synth`, `make pnr` | whole P4 synthesis, layout of the smaller units (outside CI) |

The C register header is `sw/fy_lpddrc_regs.h`.

## Measured results

Figures are from seed 1 of each named test, at SP0 with refresh on unless
stated.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Data-bus utilization, four ports of sequential 2 KB reads | at least 90% per channel | 99.98% and 99.98% | `make top-perf-seq` |
| Data-bus utilization, random 64 B, 2:1 reads to writes | at least 60% per channel | 63.0% and 62.9% | `make top-perf-rand` |
| Share of a port programmed to 25% beside three saturating ports | at least 95% in every 10,000-cycle window | 99.6% (worst window) | `make top-isolation` |
| Switch overhead beyond programmed waits and handshakes, hold mode | at most 96 cycles | 23 worst, 16.7 mean over 12 switches | `make top-switch` |
| Switch overhead, drain mode | at most 96 cycles | 25 worst, 16.5 mean over 12 switches | `make top-switch` |
| Lone read behind three write streams | served within its wait bound | 49 cycles | `make top-lone-read` |
| Setup slack at 320 MHz, slow corner, per unit after synthesis | no negative slack | fy_qos 605 ps, fy_refresh 1024 ps, fy_mapq 950 ps, fy_port 1203 ps, fy_rdret 1457 ps, fy_fsw 1465 ps, fy_regs 1178 ps | `make synth-unit` |

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not
yet built, with its reason.

- The P3RT latency target (every real-time read of up to 16 beats within 300
  cycles under saturating traffic) has no test yet, so it is not measured.
  P3RT runs only `top-p3rt-smoke` and `top-p3rt-random`.
- The switch corner case with refresh postponed at its limit and writes above
  the high watermark is not reached by the stimulus of `make
  top-switch-loaded` (at most 5.1 of 8 refreshes owed).
- `make synth` does not finish: the first scheduler stage (about 156,000
  generic gates per channel) stays in abc for over 45 minutes, so there is no
  cell count or slack for fy_sched or the whole P4 design. Layout (`make pnr`)
  has not been run.
- The fy_fsw bench case `step_same_target` fails (reported as KNOWN by
  `make unit-fsw`): a step-down pending at SP0 still runs after a queued
  software switch to SP1 has reached its target, so the block ends at SP2.
- `make coverage` is not built, and `make formal` is not run in CI. The
  scheduler timing proof is bounded at depth 24, and the refresh proof runs at
  2 banks.
- Review cases R10 (prefetch watermark wait), R16 (real-time budget) and R20
  (wake from a stopped clock) have no test.
- With programmed rates that add up to more than a channel, the weights
  decide among ports within budget, and a 25% port with weight 1 against
  aggressors of weight 8 got a quarter of its share in a unit probe.
- Under a steady stream of urgent reads, writes wait until the queue fills.
- At SP2, a run of error windows over the threshold raises
  INT_STATUS.STEP_DOWN once, where the specification says once per window.
- A power-down channel leaves power-down on a tREFIpb timer rather than on
  the refresh credit.
- A port reset asserts the reset of the cclk half of its FIFOs
  asynchronously, so an admission in the same instant could take a torn
  request. No simulation can show the window.
- The reference model composes read data per byte, so it would accept a mix
  of two overlapping writes within one 32-byte block.
