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
  machines, all the timing parameters of the specification, row-hit streak
  cap, deadline escalation, and a write drain that starts at the high
  watermark ahead of urgent reads and is bounded in writes and cycles.
- Deadlines kept only for requests admitted within their port's budget.
  A real-time read within budget is urgent from its admission and goes
  first at admission, and an over-budget admission leaves a margin of
  queue entries free.
- Per-bank refresh with eight postponed or pulled in.
- Read retry on a PHY error flag and an error window that requests a step
  down.
- One sequencer for initialization, frequency switches in hold or drain
  mode (software command or error step-down), power-down per channel left on
  a request or a due refresh, and self-refresh with clock stop and wake. A
  switch whose programmed waits the refresh settle rule cannot cover is
  refused with a status bit and an interrupt.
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
make lint test elab COVERAGE=1
make coverage-report
```

CI (`.ci/run`) runs `make test COVERAGE=1`, `make coverage-report` and
`make mutants` in turn, with `make lint elab COVERAGE=1`, `make formal` and
`make formal-sim` side by side in the background. Where ccache is installed,
the benches compile through it (cache under `build/ccache`), so the mutant
copies rebuild only what their change reaches. Plain `make lint test elab`
runs the same tests without coverage points. A clean-clone run of `.ci/run`
with an empty compiler cache took 87 minutes (5,234 s) on an 8-core machine
that also built and ran a few single tests beside it. The mutant copies of
the sequencer bench took longest, at about 20 minutes for its baseline
build and run.

`make test` runs every unit and top-level test, four at a time, and ends with
a line `N passed, N failed`. A test in the known-issues list below still runs
and is reported as KNOWN without failing the run. Every bench build and every
run has a wall-time limit (`UNIT_BUILD_TIMEOUT`, `UNIT_TIMEOUT`,
`TB_BUILD_TIMEOUT`, `TB_TIMEOUT`), and a run cut at its limit fails. The
top-level tests of `dv/tests/top_tests.list` and `dv/tb_perf.mk` and the unit
tests of the port, register file, sequencer and common cells start from random
initial values drawn from their seed (`+verilator+rand+reset+2`).

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both variants, the register header through GCC |
| `make elab` | Yosys elaboration of both variants, no latch, loop, undriven or multiply driven net, RAM macro mapping |
| `make test` | unit benches, testbench self-test, top-level tests on both variants |
| `make coverage` | `make test COVERAGE=1` then `make coverage-report`: line, branch and cover point figures of `rtl/` per unit, at least 90% each and every test plan point hit (see [doc/verification.rst](doc/verification.rst)) |
| `make formal` | SymbiYosys proofs of scheduler timing, refresh bound and queue hold, side by side (see [doc/verification.rst](doc/verification.rst)) |
| `make formal-sim` | the same properties as concurrent SVA in Verilator under random legal inputs |
| `make mutants` | one-line deliberate test bugs of the mutant table, each on a copy |
| `make mutant-equiv` | SymbiYosys proof that a surviving mutant marked equivalent gives the design's outputs |
| `make model` | Murphi ordering models (outside CI) |
| `make synth-unit UNIT=fy_qos` | one unit through ASAP7 synthesis and timing at 320 MHz |
| `make synth` | `synth-p4` and `synth-p3rt`, each variant whole through ASAP7 synthesis and timing per clock (outside CI) |
| `make gls` | the netlist of each variant synthesized at the reduced sizes of `GLS_SIZES` (`make synth-gls-p4`, `synth-gls-p3rt`): reset from X in Icarus, and `smoke` and `random` in Verilator (outside CI) |
| `make pnr` | layout of every unit one by one from the same config and SDC, `make pnr-fy_sched` for one (outside CI) |

The C register header is `sw/fy_lpddrc_regs.h`.

## Measured results

Figures are from seed 1 of each named test, at SP0 with refresh on unless
stated.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Data-bus utilization, four ports of sequential 2 KB reads, each through its own row of every bank and starting in a different bank, HASH_EN clear | at least 90% per channel | 99.99% and 99.98% | `make top-perf-seq` |
| Data-bus utilization, random 64 B, 2:1 reads to writes | at least 60% per channel | 64.8% and 63.8% | `make top-perf-rand` |
| Share of a port programmed to 25% beside three saturating ports | at least 95% in every 10,000-cycle window | 99.8% (worst window) | `make top-isolation` |
| Share of a port programmed to 25% beside three saturating ports, each of ports 0 to 3 as the victim, aggressors reading or writing one burst in three | at least 95% in every 10,000-cycle window | 99.5% (worst window of the eight tests, seed 1) | `make top-isolation-read-p<n>`, `make top-isolation-rw-p<n>` |
| Share of a port programmed to 25% beside three saturating ports with PORT_DEADLINE 8 and URGENCY.THRESH 16, 2-beat reads and writes | at least 95% in every 10,000-cycle window | 108.8% (worst window over seeds 1 to 6) | `make top-isolation-deadline` |
| Share of a port after its QOS_RATE is raised from 0x0010 to 0x0040 beside three saturating ports, from 1,000 cycles after the write | at least 95% of the new share in every 10,000-cycle window | 99.8% (worst of three windows) | `make top-qos-change` |
| Real-time read of up to 16 beats under saturating traffic (P3RT), AR to last R, every register at its reset value (so PAGE.RT_RESERVE 16 and WR_HIGH 24) but the real-time port's QOS_RATE 0x0080, QOS_BURST 128 and RT_LIMIT 32, ARUSER 0 to 255, the port within its budget | at most 300 cycles, and within the latency budget of the specification | worst 155.9 over 5,930 reads (seeds 1 to 4), every read at least 42.1 cycles inside its budget | `make top-p3rt-rt-latency-at-reset` |
| Real-time read by length, 1 to 16 beats one at a time, same conditions (P3RT) | at most 300 cycles, and within the latency budget | worst 122.9 (seeds 1 to 4), every read at least 85.1 cycles inside its budget | `make top-p3rt-rt-budget-at-reset` |
| Real-time reads as in `rt-latency-at-reset`, same settings, while ports 0 and 1 fill channel 0 with single-beat reads and writes at random rows of one bank, so an entry leaves the queue about once per row cycle (P3RT) | at most 300 cycles, and within the latency budget | worst 141.9 over 5,480 reads (seeds 1 to 4), every read at least 59.1 cycles inside its budget | `make top-p3rt-rt-latency-one-bank` |
| Four 8-beat real-time reads for one channel in consecutive cycles, 32 requests against a reserve of 16, during a drain of row-miss writes to one bank, RT_LIMIT 32, 16 rounds (P3RT) | at most 300 cycles, and within the latency budget (204 cycles) | worst 76.0 over 128 reads (seeds 1 and 2) | `make top-p3rt-rt-two-drains` |
| Real-time read of up to 16 beats under saturating traffic (P3RT), AR to last R, at settings beyond the specification's conditions: real-time port QOS_RATE 0x0080, QOS_BURST 128, STARVE_BOUND 256 and RT_LIMIT 32, ARUSER 6 on every read, URGENCY.THRESH 8 and QUEUE_WAIT 1024, PAGE.RT_RESERVE 16, general ports at their reset QoS, at most two real-time reads outstanding | at most 300 cycles | worst 122.9 over 583 reads | `make top-p3rt-rt-latency` |
| Real-time read by length, 1 to 16 beats one at a time, then 32 and 64 beats for data only (P3RT), at the same settings beyond the specification's conditions | at most 300 cycles | worst 105.9 | `make top-p3rt-rt-budget` |
| Real-time read behind a same-address write of a port over budget, with 17 to 20 reads pending and 12 older writes to its bank (P3RT) | at most 300 cycles | 47 cycles worst over 4 cases, every case reached (seeds 1 and 2) | `make top-p3rt-rt-inherit` |
| Real-time reads, every one urgent, beside a saturating writer and a saturating reader at reset watermarks (P3RT) | at most 300 cycles | worst 136.9 over 1,326 reads | `make top-p3rt-rt-drain-share` |
| Urgent real-time reads arriving during a drain of row misses to one bank (P3RT) | at most 300 cycles | worst 58.0 over 40 reads | `make top-p3rt-drain-one-bank` |
| Share of each general port with a saturating real-time port at RT_LIMIT 32 (P3RT) | at least 0.95 of its rate in every 10,000-cycle window | 0.964 and 1.006 | `make top-p3rt-share` |
| Share of the general ports with the real-time port over its budget (P3RT) | at least 0.95 of its rate | 1.006 and 1.101 | `make top-p3rt-rt-over-budget` |
| Switch overhead beyond programmed waits and handshakes, hold mode | at most 96 cycles | 25 worst, 16.8 mean over 12 switches | `make top-switch` |
| Switch overhead, drain mode | at most 96 cycles | 27 worst, 16.9 mean over 12 switches | `make top-switch` |
| Switch requested with 7.83 refreshes owed, eight owed before SRE, and 68 write beats waiting (WR_HIGH 32) | at most 96 cycles | 25 (hold) and 14 (drain), at most 8.12 owed | `make top-switch-reflimit-hold`, `make top-switch-reflimit-drain` |
| Switch exactly at the settle bound (Na + Nb = 14) and one step past it, requested with eight owed, hold (SP0 to SP2) and drain (SP0 to SP1) | past the bound refused, every bank within its postpone limit | refused past the bound, at most 8.28 owed in absolute time, no device violation | `make top-switch-refedge-hold`, `make top-switch-refedge-drain` |
| Idle channel with every bank left open, PD_IDLE of two tREFIpb, 64 idle intervals | in power-down most of the period | 87.3% at SP1, 81.7% at SP2 (worst round and channel) | `make top-pd-idle-sp1`, `make top-pd-idle-sp2` |
| Lone read behind three write streams, 8 reads at each QUEUE_WAIT | served within its wait bound | worst 78.1 cycles at QUEUE_WAIT 1024, 40.0 at QUEUE_WAIT 64 | `make top-lone-read` |
| Line and branch coverage of `rtl/` over the unit and top-level tests | at least 90% per unit | 99.7% of lines and 97.9% of branches in total, lowest unit fsw at 98.7% of lines and 94.9% of branches, every test plan point hit (see [doc/verification.rst](doc/verification.rst)) | `make coverage` |
| Netlist of each variant from X in Icarus, 16 + 100 cclk cycles after reset release, at `GLS_SIZES` (16-entry queue, 16 reads and ROB slots per port, FIFO depths 4, 2 and 4) | every control output known | P4 (306,510 cells) and P3RT (250,146 cells): no X or Z in 1,823 samples each | `make gls-x-p4`, `make gls-x-p3rt` |
| The same netlists in Verilator, `smoke` and `random` seed 1 | pass | P4: pass, 33,719 R beats and 2,673 B checked in random (635 s), write drain and read limit of 16 reached; P3RT: pass, 30,804 R beats and 1,472 B (524 s), same | `make gls-p4-smoke-1`, `gls-p4-random-1`, `gls-p3rt-smoke-1`, `gls-p3rt-random-1` |
| Setup slack at 320 MHz, slow corner, per unit after synthesis | no negative slack | fy_qos 612 ps (`NUM_PORTS=4`), fy_refresh 1006 ps, fy_mapq 707 ps (`DEPTH=48 RT_PORT=2`), fy_port 660 ps (785 ps in the real-time configuration), fy_rdret 1481 ps, fy_fsw 746 ps, fy_regs 951 ps with the crossing bound (`NUM_PORTS=2 RT_RESERVE_MIN=16`) | `make synth-unit` |
| fy_port at its layout sizes | under 40,000 cells | 32,015 cells, +1,142 ps (general), 28,954 cells, +737 ps (real-time) | `make synth-unit UNIT=fy_port UNIT_PARAMS=...` with `PNR_PARAMS_fy_port`, `PNR_PARAMS_fy_port_rt` |
| P4 whole after synthesis, 320 MHz on cclk and every aclk, APB clock 100 MHz | no negative slack | +157.2 ps worst over every clock (cclk), pclk +2,613.5 ps, every aclk at least +1,439.6 ps; 9,961 crossing paths, all within the bound, worst +2,136.1 ps; 661,824 cells, 46 macros | `make synth-p4` |
| P3RT whole after synthesis, same clocks and rt_aclk at 320 MHz | no negative slack | +164.6 ps worst over every clock (cclk), rt_aclk +718.0 ps, pclk +2,589.3 ps; 6,998 crossing paths, all within the bound, worst +2,087.5 ps; 546,974 cells, 37 macros | `make synth-p3rt` |
| Scheduler of one channel alone, unit port budgets of 30% of the cycle | no negative slack | +273.8 ps worst, +564.1 ps register to register; 68,264 cells, 8,055 µm² | `make synth-unit UNIT=fy_sched` |

The variant figures of `make synth` are from this release's RTL, run with
the crossing bound on a machine shared with a layout (1,573 s for P4 and
1,387 s for P3RT). Synthesis of a whole variant has no target in the
requirements. On both variants the worst path runs inside the sequencer,
from its timing table to the settle budget.

## Layout

Each unit is laid out alone on ASAP7 by `make pnr-<design>`, from the same
config and SDC as synthesis, at 320 MHz on cclk and aclk and 100 MHz on the
APB clock. A unit passes with every net routed, no violation in the router's
DRC report, no negative setup or hold slack at the slow (WC) and fast (BC)
corners on extracted parasitics, and no crossing path unconstrained or over
its bound. `make pnr` runs every row below.

Every path between two clocks has a maximum delay of one period of the faster
clock, with clock latency left out, from the launching flop or FIFO storage
word to the first synchronizer stage or capture flop. The bits of a Gray
pointer, and a handshake word and its request, then arrive within one
destination period of each other. A hold check between unrelated clocks
means nothing, so those paths have none. No clock group is set, because a
group would override the bound. `make synth-unit` and `make pnr-<design>`
report the number of crossing paths checked and their worst slack, and fail
on negative slack there or on a register or macro pin of one clock that a
register of another clock reaches without the bound. The system reset inputs
of the variant tops are not timed, because each is released through a reset
synchronizer in its own domain. `wake_o` of a variant top is timed from pclk
alone, because the clock generator synchronizes it.

A unit's port delays are given against a register clock pin of the unit's
own tree (`set_input_delay` and `set_output_delay` with `-reference_pin`),
the first clock pin by name of each clock's registers. The blocks around a
unit launch and capture on the same tree, so each corner then follows its own
insertion delay. Minimum and maximum delays are separate on every port, and
logic outside the unit keeps 30% of the cycle. Hold is repaired by the flow
alone, within its own buffer budget, with a margin of 25 ps for the
difference between estimated and extracted parasitics. A unit past 40,000
cells after synthesis is laid out at reduced sizes through its parameters,
with the 256-bit datapath and every clock kept.

| Design | Cells after synthesis | Sizes | Setup WC / BC (ps) | Hold WC / BC (ps) | Router DRC | Run time | Result | Make target |
|---|---|---|---|---|---|---|---|---|
| fy_refresh | 393 | full | +950.4 / +1,106.9 | +46.6 / +47.2 | 0 | 7 min | pass | `make pnr-fy_refresh` |
| fy_mapq | 14,077 | `DEPTH=16` | +805.4 / +1,028.4 | +48.0 / +22.9 | 0 | 44 min | pass | `make pnr-fy_mapq` |
| fy_qos | 11,974 | `NUM_PORTS=4` | +560.4 / +935.8 | +46.8 / +32.2 | 0 | 131 min | pass | `make pnr-fy_qos` |
| fy_fsw | 5,495 | full | +694.3 / +1,496.0 | +45.1 / +28.2 | 0 | 28 min | pass | `make pnr-fy_fsw` |
| fy_rdret | 4,354 | full | +1,286.1 / +1,774.7 | +50.8 / +39.5 | 0 | 68 min | pass | `make pnr-fy_rdret` |
| fy_regs | 33,100 | `NUM_PORTS=2 RT_RESERVE_MIN=16` | +859.5 / +1,068.9 | +50.0 / +24.1 | 0 | 58 min | pass | `make pnr-fy_regs` |
| fy_sched | 30,734 (64,948 at 48 entries) | `DEPTH=16` | +11.1 / +812.6 | +47.5 / +33.9 | 0 | 136 min | pass | `make pnr-fy_sched` |
| fy_port | 32,015 | `PNR_PARAMS_fy_port` | +856.0 / +1,572.7 | +57.0 / +25.8 | 0 | 106 min | pass | `make pnr-fy_port` |
| fy_port, real-time port | 28,954 | `PNR_PARAMS_fy_port_rt` | +561.6 / +940.1 | +35.1 / +0.9 | 0 | 62 min | pass | `make pnr-fy_port_rt` |

fy_fsw, fy_qos, fy_regs, fy_mapq and both fy_port rows were laid out with
the crossing bound, and every other row under the SDC before it. fy_mapq
has one clock, so no path crosses in it. Of the units
laid out, fy_regs and the two fy_port rows have more than one clock. Every
crossing path has the bound, with at least 2,067.0 ps (WC) and 2,627.4 ps
(BC) to spare over 1,196 paths in fy_port, 1,792.3 ps and 2,491.1 ps over
691 paths in the real-time port, and 2,934.6 ps and 3,042.4 ps over 2,027
paths in fy_regs. The clear pins of the reset synchronizers (8 in each
fy_port row, 24 in fy_regs) are cut by name, and no clear pin is reached
across clocks. The real-time port meets hold at the fast corner with 0.9 ps
to spare. fy_refresh, fy_rdret, fy_fsw, fy_mapq, fy_regs and both fy_port
rows are on this release's RTL. fy_sched has since changed in the split of
urgency into forcing and deadline classes and in the hold of the next drain
for real-time requests, and fy_qos by one output, which tells each channel
that the real-time port offers a request within budget and is a constant
zero in the laid-out configuration. fy_qos ran beside other layouts and
syntheses, so its run time is long for its size.
fy_sched passes at the slow corner with 11.1 ps to spare. The real-time
port row is fy_port as P3RT instantiates it (`PORT_ID=2`, `READ_ONLY=1`,
`USE_ARUSER=1`) at the sizes of `PNR_PARAMS_fy_port_rt`. Under the earlier SDC, which timed ports against one
estimated insertion delay for both corners, fy_fsw and fy_rdret passed with
fast-corner hold margins of +9.3 and +3.5 ps, and fy_qos stopped in clock
tree synthesis with hold at -30.5 ps. With the reference pin fy_refresh kept
+47.2 ps of fast-corner hold with no hold buffer, and fy_qos passed with 62
hold buffers at clock tree synthesis against 3,916.

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not
yet built, with its reason.

- `make top-p3rt-rt-isolation` and `make top-p3rt-rt-isolation-reverse` fail
  (listed in KNOWN_FAILS). Every port works on channel 0 only. A general
  reader programmed to 25% (QOS_RATE 0x0040, weight 1) reads its own row of
  every bank in sequential 256-byte bursts. The other general port (weight 8,
  QOS_RATE 0x0010) saturates with bursts of the same kind through its own row
  of every bank, one write in three. The real-time port takes its full rate
  (QOS_RATE 0x0080) with every read urgent and RT_LIMIT 32, in reads of 1 to 8
  beats at random places of its own row in every bank. The reader falls short
  on either port and in either order. In its worst 10,000-cycle window it gets
  0.786 (port 0) and 0.885 (port 1) of its share with seed 1, and with port 1
  first, 0.773 (port 1) and 0.796 (port 0). The real-time port and the other
  general port are admitted at their programmed rates (0.500 and 0.061 to
  0.064 request per cycle), and channel 0 carries 0.762 to 0.787 bursts per
  cycle, less than the 0.8125 that the rates within budget add up to. The
  reader's share is
  bounded only by what the channel leaves after the real-time port and the
  other general port, and it depends on the real-time traffic, not only on
  the programmed rates. The test passes at RT_LIMIT 8
  (`make top-p3rt-rt-isolation-limit8`). Whether the share target assumes
  rates within what the traffic lets a channel carry is not settled.
- The ARUSER deadline of the real-time port changes the service of no
  read. A read within budget is urgent from its admission, so that the
  300-cycle limit holds at every ARUSER value, and a read over budget enters
  the queue with no deadline. ARUSER is taken and kept with each request,
  but it orders nothing.
- On P3RT the reserve of 16 entries for the real-time port leaves the
  general ports 32 entries per channel, and the P3RT reset watermarks (WR_HIGH
  24) leave 8 of them for reads when writes reach WR_HIGH. Two cases of the
  design review (Real-time reserve floor, E4 and E6) stay open, and no test
  covers them. Software may set WR_HIGH up to 48 - RT_RESERVE, 32 on P3RT as
  48 on P4; a drain then starts only once every general entry is a write, so
  a queued general reader holds the writers back. And while the real-time
  port keeps urgent reads in the queue, general reads that each wait on a
  queued write below WR_HIGH can hold every general entry, so that no drain
  starts and no general request finds an entry; the specification bounds
  this only through `URGENCY.QUEUE_WAIT`, and not at all with QUEUE_WAIT 0.
  A drain that also starts when a general port within budget finds no entry
  and a write is free to issue would close both; it is not built.
- The utilization figures are measured on P4 only. On P3RT the general ports
  reorder within 32 entries while the real-time port is idle, and no test
  measures their utilization.
- Beyond the reserve, a real-time request within budget still waits for an
  entry to leave. The real-time latency tests run at RT_LIMIT 32, so that
  up to 32 requests of the port meet in one queue, and none runs at a
  larger RT_LIMIT.
- `make top-p3rt-drain-same-bank` also passes with urgency turned off in the
  bench (worst 185.9 cycles), so it does not tell the drain rule for urgent
  reads in the same banks from the old one. The unit case `drain_d1` of
  `make unit-sched` does.
- `make top-apb-reset-switch` also asserts `presetn_i` just after a CMD
  write, where the switch may be dropped or run to its end. On seeds 1 to 3
  that switch was dropped every time, so a switch that completes after such
  an early reset is not reached by the test.
- `make pnr`: fy_refresh, fy_rdret, fy_fsw, fy_mapq, fy_regs, fy_port and
  the real-time port pass on this release's RTL, all but fy_refresh and
  fy_rdret with the crossing bound.
  fy_sched and fy_qos passed on earlier RTL and have not been laid out
  again since their changes in this release: fy_sched in the split of
  urgency and the hold of the next drain for real-time requests, fy_qos by
  the output that tells each channel that the real-time port offers a
  request within budget. After synthesis fy_sched at 48 entries has +273.8
  ps at 68,264 cells, and fy_qos (`NUM_PORTS=4`) +612.3 ps at 11,977 cells
  (`make synth-unit`). The detailed route of fy_qos alone peaked
  at 12.6 GB, so two detailed routes of this size do not fit in the 23 GB of
  the machine together. The reference is one register clock pin, so the
  skew within a unit (170 to 231 ps of WC insertion delay on fy_mapq) shows
  as a change in the port budget of the other registers.
- The crossing check finds an untimed crossing only where it starts at a
  register or macro and ends at a register or macro pin. A crossing from an
  input port or into an output port is counted when it is timed, but one
  left without the bound is not reported. `wake_o` of a variant top, cut
  from every clock but pclk, is such a port. Synthesis timing checks no
  clear pin, because the reset nets are not buffered yet. With recovery
  checks on, as in sign-off, the clear pins of the reset synchronizers are
  cut and found by name (an instance name ending in `sync` holding the
  registers of fy_reset_sync). A reset synchronizer under another instance
  name keeps its recovery check and is listed among the clear pins reached
  across clocks.
- `make gls`: the netlists were synthesized (`make synth-gls-p4`,
  `synth-gls-p3rt`) before the last RTL changes of this release: the
  refusal of `CTRL.BOOT_SP` 3, the self-refresh exit during an entry, the
  real-time reserve floor of P3RT with its reset watermarks, and the hold of
  the next drain for real-time requests. They have not been synthesized
  again. The Verilator bench takes each cell
  as its Liberty function, because with the PDK's cell models Verilator's
  front end ran out of memory after 65 minutes (peak 9.8 GB); it now builds
  in 22 to 34 minutes at 3.3 to 3.9 GB on a loaded machine. The netlist runs
  do not start from random initial values.
- The settle allowance after the clock change (3 cycles) has no margin: a
  probe with every allowance at zero filled the after window exactly in one
  case. `a_after_within_budget` checks it in every test.
- An AR or AW can be accepted on the first two `aclk_i` edges after
  `cresetn_i` falls, and on the third when the first stage of the reset
  notice's synchronizer resolves late. Every address accepted in that window
  is answered with SLVERR and never reaches the controller (the `meta` build
  of `make unit-port` takes 4 to 7 ARs and 4 to 9 AWs per seed on the third
  edge, each answered so). The window of the specification is two cycles.
- An `sr-wake` round reaches a clock held at the stop point only when
  `clk_req_o` is still high there, which depends on the drawn write offset
  and clock generator delays, and the tests do not require such a round in
  every seed. Against the RTL from before `wake_o` covered an exit reason
  waiting in self-refresh, seed 1 of `make top-sr-wake-exit` still passed
  with cclk never held. Seed 2 of that test, seeds 1 and 2 of the switch and
  reset tests and seeds 1 and 2 of all three P3RT forms failed on the
  missing SRX.
- After an APB reset alone, STATUS reads zero (but for CMD_PENDING) until
  the first status copy reaches `pclk_i`, and that copy needs `cclk_i`
  edges. A reading of the RTL suggests that in self-refresh the clock can be
  stopped again before that copy arrives, so that STATUS reads zero until
  the clock next runs. This is not confirmed, and no test covers it.
- Verilator 5.052 reads part of a packed value wrongly (a packed struct
  field, a part-select or bit-select, or an element of a packed array) when
  that part is added to or subtracted from an integer and the sum is used in
  a real-valued operation, as in `(t_sr + 96) * period`, a product with a time
  literal, `$itor()`, a real function argument or a delay. The bits above the
  part are kept, so the value comes out too large. The part alone in a real
  expression, in `real'()`, in a comparison or in a `%f` format is read
  correctly. The `sr-wake` tests copy tSR into an integer first. A cast does
  not serve instead, because `int'(x)` multiplied by a real stops Verilator
  with an internal error. We searched the elaborated tree (`--json-only`) of
  every Verilator build under `dv/` for such a sum: both variants, the
  stand-in and reference-model benches, the reduced-size builds and every
  unit bench. No other was found. `tb_gls_x.sv` runs in Icarus and has no
  real-valued expression.
- The R and B write pointers cross into aclk through three synchronizer
  stages, so R and B responses take one aclk cycle more than before, and the
  read-latency counters count it.
- With programmed rates that add up to more than a channel, the weights
  decide among ports within budget, and a 25% port with weight 1 against
  aggressors of weight 8 got a quarter of its share in a unit probe.
- Power-down closes banks left open with one PREAB at half of `PD_IDLE`, so
  a short gap in traffic longer than that loses the open rows of the
  channel.
- A bank whose only urgent hit was picked in the last cycle offers no second
  hit in the next one, so it takes a column command on consecutive cycles
  only from non-urgent hits.
- The scheduler registers the refresh requests, so an urgent refresh has
  tREFIpb minus one cycle to be served, and no refresh is served in the
  first cycle of a refresh hold.
- `make top-hit-cap` counts row hits from the AR handshake of the waiting
  miss and allows 8 hits for its crossing and admission, so it tells a
  missing HIT_CAP from a working one but not a cap off by a few hits. The
  rule that an event meeting the W1C clear of its `INT_STATUS` bit leaves
  the bit set has no top-level test, because the `pclk_i` cycle of the
  event cannot be seen at the ports.
- The reference model's whole-request check of a read stops at 64
  candidate writes per block and then fails the test as undecided. At ten
  times the normal length `top-overlap` (seed 42, 3,000 transactions) met
  67, because writes fully covered by later ones are kept until the oldest
  outstanding read of any port ends. No listed test reaches the limit.
