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
- APB4 registers with shadowed timing and MRW tables per set point.

The specification is [doc/interface.rst](doc/interface.rst).

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang and, for the
ordering models, Rumur.

```
make lint test elab
```

`make test` runs every unit and top-level test and ends with a line
`N passed, N failed`. `make model` runs the Murphi ordering models (outside
CI).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|

## Known issues

