Test plan
=========

Every item of the requirements has one row below. A row names the cover
points that show the case happened and the tests that reach them. An RTL
cover point is an SVA ``cover property`` written with ``FY_COVER`` in the
``COVER POINTS`` block at the end of its module, and its name is given with
the module (``fy_refresh.c_credit_at_max``). A testbench cover point is a bin
of a covergroup in ``dv/tb/fy_tb_cover.svh`` (``cg_switch.x_pair_mode``).
Where a row has no cover point of its own, the line and branch figures of its
unit are the measure. Top-level tests are named by their make target
(``top-<name>`` on P4, ``top-p3rt-<name>`` on P3RT), and unit tests by their
bench and test name.

``make coverage`` fails when any cover point of this plan has no hit.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Item
     - Cover points
     - Tests
   * - Port: AXI4 slave, async FIFOs into cclk, 64 reads and 32 writes
       outstanding
     - port lines and branches
     - ``unit-port`` (both builds), ``top-random``, ``top-p3rt-random``,
       ``top-clkstop-traffic``
   * - Port: burst split into 32-byte requests, every burst type
     - port lines and branches
     - ``unit-port``, ``top-random``, ``top-stress``
   * - Port: read reorder buffer, order kept per ID
     - ``fy_port_rob.c_release_not_oldest``
     - ``unit-port``, ``top-random``, ``top-overlap``
   * - Port and queue: of two reads of one ID to one block, the later never
       returns data older than the earlier returned
     - port and mapq lines and branches
     - ``top-same-id-reads``
   * - Port: eight regions, a violation answers SLVERR and never reaches
       the device
     - ``fy_port_burst.c_region_fail_mid_burst``
     - ``unit-port``, ``top-regions``, ``top-regions-reprog``,
       ``top-p3rt-regions-reprog``
   * - QoS: token buckets (rate, burst), an over-budget port gets idle slots
       only
     - qos lines and branches
     - ``unit-qos`` (``share_regulated``, ``share_space``), ``top-isolation``,
       ``top-isolation-read-p<n>``, ``top-isolation-rw-p<n>``,
       ``top-p3rt-share-limit16``
   * - QoS: no slot for a port over budget while a port within budget has
       a request for the channel, and the real-time port's entries count
       against ``PAGE.RT_RESERVE``
     - qos and mapq lines and branches
     - ``unit-qos`` (``rt_space_wait``), ``unit-mapq`` (``full``),
       ``top-p3rt-rt-drain-share``, ``top-p3rt-rt-isolation``,
       ``top-p3rt-rt-isolation-reverse``
   * - QoS: weighted deficit arbitration
     - qos lines and branches
     - ``unit-qos`` (``weights``, ``share_ch0``, ``share_both``), ``top-isolation``
   * - QoS: starvation counter forces progress within its bound
     - qos lines and branches
     - ``unit-qos`` (``starve``, ``starve_tight``), ``top-lone-read``,
       ``top-p3rt-gen-stall-reserve`` (general ports behind a read that
       waits on a queued write while real-time reads stay urgent, every
       general request within 20,000 cycles)
   * - QoS: only a request admitted within budget keeps its deadline, and a
       write admitted over budget still inherits urgency
     - qos and mapq lines and branches
     - ``unit-qos`` (``random``, ``rt_over_budget``), ``unit-mapq``
       (``budget``, ``urgency``), ``top-p3rt-rt-inherit``
   * - Map and queue: bank-group and bank XOR hash, 48-entry queue per channel
     - mapq lines and branches
     - ``unit-mapq`` (``full``, ``reuse``, ``random``), ``top-stress``
   * - Map: channel, bank group, bank, row and column of every 32-byte
       block at the PHY, with ``CTRL.HASH_EN`` clear and set
     - mapq and port lines and branches
     - ``top-addr-map``, ``top-p3rt-addr-map``
   * - Map and queue: same-address hazard tracking
     - ``fy_mapq_urgency.c_urgency_inherited``
     - ``unit-mapq`` (``urgency``), ``top-hazard``, ``top-overlap``,
       ``top-p3rt-rt-inherit``
   * - Scheduler: FR-FCFS with a cap on row-hit streaks per port
     - ``fy_sched_pick.c_cap_block``, ``c_second_hit_used``,
       ``c_col_back_to_back_bank``
     - ``unit-sched`` (``rowfight``, ``seq``), ``top-perf-seq``
   * - Scheduler: at the PHY, a miss of port 1 that meets a stream of row
       hits of port 0 gets its bank after at most HIT_CAP + 8 hits from its
       AR handshake, and after more than 16 when port 0 has HIT_CAP 63
     - sched lines and branches
     - ``top-hit-cap``
   * - Scheduler: at the PHY, a bank left idle is closed from two cycles
       before to eight cycles after IDLE_CLOSE has passed since its column
       command, and kept open for 400 cycles with IDLE_CLOSE at zero
     - sched lines and branches
     - ``top-idle-close``
   * - QoS: a QOS_RATE raised under saturating traffic gives the port at
       least 0.95 of its new share in every window after the change
     - qos lines and branches
     - ``top-qos-change``
   * - QoS: a port programmed to 25% gets at least 0.95 of its share in
       every window beside three saturating ports whose requests are
       urgent from admission (PORT_DEADLINE 8, URGENCY.THRESH 16)
     - qos and mapq lines and branches
     - ``top-isolation-deadline``
   * - QoS and scheduler: a real-time read of up to 16 beats within budget
       completes within 300 cycles and within its latency budget, with
       every register at its reset value apart from the real-time port's
       QOS_RATE, QOS_BURST and RT_LIMIT, and ARUSER over its whole range
     - qos, mapq and sched lines and branches
     - ``top-p3rt-rt-latency-at-reset``, ``top-p3rt-rt-budget-at-reset``,
       ``top-p3rt-rt-latency-one-bank``, ``top-p3rt-rt-two-drains``
   * - Scheduler: bank state machines and the timing counters (tRCD, tRP,
       tRAS, tRRD, tFAW, tCCD_S/L, tWTR, tRTW)
     - sched lines and branches
     - ``unit-sched`` (``act_rcd``, ``allbank``, ``mix``), every top test
       through the device model, ``make formal``
   * - Scheduler: write-drain watermarks
     - ``fy_sched_dir.c_write_phase``, ``c_read_phase``,
       ``c_write_end_no_eligible``
     - ``unit-sched`` (``dir_c``, ``mix``), ``top-perf-rand``,
       ``top-switch-loaded``
   * - Scheduler: bounded write drain ahead of urgent reads (review cases
       D1 to D3)
     - ``fy_sched_dir.c_drain_turn_writes``, ``c_drain_turn_cycles``
     - ``unit-sched`` (``drain_d1``, ``drain_d2``, ``drain_d3``),
       ``top-p3rt-drain-same-bank``, ``top-p3rt-drain-turn``,
       ``top-p3rt-drain-one-bank``, ``top-p3rt-rt-drain-share``
   * - Deadlines kept only for requests admitted within budget
     - qos and mapq lines and branches
     - ``unit-qos``, ``unit-mapq`` (``budget``), ``top-p3rt-rt-over-budget``
   * - Watermark and drain register rules (review case D5)
     - regs lines and branches
     - ``unit-regs`` (``test_watermark_rules``), ``top-drain-regs``,
       ``top-p3rt-drain-regs``, ``top-stress-watermark``,
       ``top-p3rt-stress-watermark``
   * - Switch or step-down past the settle bound refused, tXSR against
       tREFIpb
     - fsw lines and branches
     - ``unit-fsw`` (``refuse``), ``unit-regs``, ``top-switch-refused``,
       ``top-p3rt-switch-refused``, ``top-switch-refedge-hold``,
       ``top-switch-refedge-drain``, ``top-stress``
   * - Scheduler: deadline escalation
     - ``fy_sched_pick.c_urgent_force_pre``, ``fy_sched_dir.c_owner_turn``
     - ``unit-qos`` (``rt_urgent``), ``top-p3rt-rt-latency``,
       ``top-p3rt-rt-inherit``
   * - Refresh: per-bank refresh, up to eight postponed or pulled in
     - ``fy_refresh.c_credit_at_max``, ``c_credit_at_min``
     - ``unit-refresh`` (``postpone``), ``top-switch-loaded``,
       ``top-switch-reflimit-hold``, ``top-powerdown``
   * - Refresh: credit carried across set points
     - refresh lines and branches
     - ``unit-refresh``, ``top-switch``, ``make formal`` (``refresh:age``)
   * - Sequencer: stop admission, drain or hold, settle refresh, MRW table,
       clock and PHY handshakes, new timing table, resume
     - ``cg_switch.x_pair_mode``
     - ``unit-fsw`` (``main``, ``step_order``, ``step_fixed_target``),
       ``top-switch``, ``top-stress``
   * - Sequencer: MRW entries at the PHY, every valid entry of the boot
       table in table order at initialization, the entries without AFTER
       before the SRE of a switch and those with AFTER after its SRX, the
       next command no sooner than each entry's delay plus one cycle, and
       none in a self-refresh entry or exit
     - fsw lines and branches
     - ``unit-fsw`` (``main``), ``top-mrw-tables``
   * - Sequencer: power-down and self-refresh
     - ``cg_power.cp_move``
     - ``unit-fsw`` (``pd_refresh``, ``sr_command_switch``,
       ``sr_stop_wake``, ``sr_idle_restart``), ``top-powerdown``,
       ``top-selfrefresh``, ``top-p3rt-pd-race``
   * - Read return: retry of each failed read once
     - rdret lines and branches
     - ``unit-rdret`` (``random``), ``unit-mapq`` (``retry``),
       ``top-rderr``, ``top-errors``
   * - Read return: errors counted per window, step down above the threshold
     - rdret lines and branches
     - ``unit-rdret`` (``window``, ``window1``, ``window_floor``),
       ``unit-fsw`` (``step_floor_events``), ``top-errors``,
       ``top-p3rt-errors``
   * - Read return and registers: STATUS.ERR_AT_FLOOR cleared once the
       windows hold no more errors than the threshold, and ERR_TOTAL and
       STATUS.SWITCH_REFUSED cleared by a controller reset
     - rdret, fsw and regs lines and branches
     - ``top-err-floor``
   * - Registers: irq_o the OR of the enabled INT_STATUS bits under random
       INT_ENABLE values, every bit raised by its own event, and W1C
       clearing exactly the bits written with 1
     - regs lines and branches
     - ``top-int-irq``
   * - Registers: APB4 file, timing tables shadowed per set point
     - regs lines and branches
     - ``unit-regs``, ``top-apb-errors``, ``top-stress``
   * - Registers: every field's reset value, access, read-back and refusal
       as the register map gives it
     - regs lines and branches
     - ``top-reg-map``, ``top-p3rt-reg-map``, ``top-reg-map-cmd-pending``,
       ``top-p3rt-reg-map-cmd-pending``
   * - Registers: reset values of WATERMARK and PAGE on P4 and P3RT, over
       APB and in the cclk copy, and the P3RT floor of 16 on
       ``PAGE.RT_RESERVE``
     - regs lines and branches
     - ``unit-regs`` (``test_reset_values``, ``test_watermark_rules``,
       ``test_controller_reset_alone``, ``test_apb_reset_closes_admission``)
   * - Registers: per-port byte and latency counters
     - regs and port lines and branches
     - ``unit-port``, ``top-counters``, ``top-p3rt-counters``
   * - Common cells: synchronizers, async FIFO, CDC handshake, RAM wrapper
     - common lines and branches
     - ``unit-common``, every top test

Errors and refused commands
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Item
     - Cover points
     - Tests
   * - Region violation (SLVERR, no DRAM access)
     - ``fy_port_burst.c_region_fail_mid_burst``, port lines and branches
     - ``unit-port``, ``top-regions``, ``top-regions-reprog``
   * - PHY read error and its retry
     - rdret lines and branches
     - ``unit-rdret``, ``top-rderr``, ``top-errors``, ``top-switch-rderr``
   * - Second failure of a retried read
     - rdret lines and branches
     - ``unit-mapq`` (``errors``), ``unit-rdret`` (``random``),
       ``top-switch-rderr``
   * - APB errors: unmapped address, table write while active or locked
     - regs lines and branches
     - ``unit-regs``, ``top-apb-errors``, ``top-p3rt-apb-errors``
   * - APB errors: a ``WATERMARK`` or ``PAGE`` write outside the watermark
       rule, with every byte-strobe case
     - regs lines and branches
     - ``unit-regs`` (``test_watermark_rules``), ``top-reg-map``,
       ``top-drain-regs``
   * - APB errors: on P3RT, a ``WATERMARK`` or ``PAGE`` write that leaves
       ``RT_RESERVE`` below 16, whole or through the byte strobe, and
       ``RT_RESERVE`` 17 with ``WR_HIGH`` 32
     - regs lines and branches
     - ``unit-regs`` (``test_watermark_rules``, 3-port build),
       ``top-p3rt-reg-map``, ``top-p3rt-drain-regs``
   * - APB errors: a ``CTRL`` write with BOOT_SP 3, whole or in byte 1 alone
     - regs lines and branches, ``a_refused_ctrl_kept``
     - ``unit-regs`` (``test_boot_sp_rule``), ``top-reg-map``,
       ``top-p3rt-reg-map``
   * - APB errors: a timing write that breaks the tXSR rule or the
       self-refresh entry rule
     - regs lines and branches, ``a_self_refresh_within_bound``
     - ``unit-regs`` (``test_entry_rule``), ``unit-fsw`` (``sr_bound``,
       ``sr_past_bound``), ``top-reg-map``, ``top-switch-refused``
   * - Refused commands: CMD while a command is pending, and a CMD write
       with OP 0 or PSTRB[0] low ignored then
     - regs lines and branches
     - ``top-apb-errors``, ``top-p3rt-apb-errors`` (``INT_STATUS.CMD_REFUSED``
       after every refused write), ``top-reg-map-cmd-pending``
   * - Refused commands: a self-refresh entry in self-refresh, and
       self-refresh left on a switch command
     - fsw and regs lines and branches
     - ``top-sr-commands``
   * - Refused commands: a command while another waits to be served, which
       is dropped while the waiting one is still served
     - fsw and regs lines and branches
     - ``top-cmd-queue``
   * - Refused commands: self-refresh entry and exit commands from the entry
       being taken to its SRX, an exit in the entry carried out after the SRE
       with no clock stop request
     - fsw lines and branches
     - ``unit-fsw`` (``sr_entry_window``)

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Item
     - Cover points
     - Tests
   * - Switch requested with eight refreshes owed and writes above WR_HIGH
     - ``fy_lpddrc.c_switch_ref_limit_wr_high``, ``fy_refresh.c_credit_at_max``
     - ``top-switch-reflimit-hold``, ``top-switch-reflimit-drain``,
       ``top-switch-loaded``, ``top-switch-refedge-hold``,
       ``top-switch-refedge-drain``, ``top-stress-refresh-credit``
   * - PHY read error on the last read before a switch
     - ``fy_lpddrc.c_rderr_last_read_switch``
     - ``top-switch-rderr``
   * - Real-time read behind a same-address write of an over-budget port
     - ``fy_lpddrc.c_rt_read_behind_over_budget``,
       ``fy_mapq_urgency.c_urgency_inherited``
     - ``top-p3rt-rt-behind-write``, ``top-p3rt-rt-inherit`` (the write
       of a port over budget behind twelve older writes to its bank, with
       about 7 row-miss reads of port 0 left when it is admitted and 12
       more read after its B, so at least eight reads wait at the
       real-time AR)
   * - Region violation in mid-burst
     - ``fy_port_burst.c_region_fail_mid_burst``
     - ``unit-port``, ``top-regions-reprog``
   * - Port traffic while cclk is stopped
     - ``g_cover_port.cg_stopped_hs`` (AW, W and AR of every port)
     - ``top-clkstop-traffic``, ``top-p3rt-clkstop-traffic``,
       ``top-clkstop-reset``, ``top-switch-clkstop``

Resets, switches, power states and variants
-------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Item
     - Cover points
     - Tests
   * - Port reset alone in mid-traffic, access in the first cycle after it
     - port lines and branches
     - ``unit-port``, ``top-reset-port``, ``top-reset-port-phase``,
       ``top-p3rt-reset-port-phase``, ``top-reset-port-clkstop``
   * - Controller reset alone in mid-traffic, access in the first cycle
       after it
     - core lines and branches
     - ``top-reset-ctrl``, ``top-reset-ctrl-phase``, ``top-reset-wbeats``,
       ``top-p3rt-ctrl-reset-writes``, ``unit-rdret`` (``reset``),
       ``top-reset-ctrl-edge`` and ``top-p3rt-reset-ctrl-edge`` (an address
       in the first or second ``aclk_i`` cycle after ``cresetn_i`` falls)
   * - Controller reset with an AR and an AW presented for the third
       ``aclk_i`` edge after ``cresetn_i`` falls, with the reset notice
       late and in time, and an access presented across the release
     - port lines and branches
     - ``unit-port`` (the late notice in the ``meta`` build only)
   * - APB reset alone in mid-traffic, access in the first cycle after it
     - regs lines and branches
     - ``top-reset-apb``, ``unit-regs``
   * - APB reset during a switch that has copied its table (at the PHY
       request, at the clock generator request and after the SRX), which
       runs to its end with DRAM content kept
     - regs and fsw lines and branches
     - ``top-apb-reset-switch``
   * - Controller reset inside a port reset
     - port lines and branches
     - ``top-reset-ctrl-in-port``
   * - Every set-point pair in hold mode and in drain mode
     - ``cg_switch.x_pair_mode`` (six pairs by two modes)
     - ``top-switch``, ``top-stress``
   * - Every power-state transition
     - ``cg_power.cp_move`` (active, power-down, self-refresh, clock stopped)
     - ``top-powerdown``, ``top-selfrefresh``, ``top-p3rt-powerdown``,
       ``top-p3rt-selfrefresh``, ``top-p3rt-pd-race``, ``top-pd-idle-sp1``,
       ``top-pd-idle-sp2`` (re-entry with banks left open)
   * - Self-refresh exit command written 0 to 28 ns after the clock stop
       request, cclk held 1 to 30 ns after the acknowledge if ``wake_o`` is
       low, SRX within tSR plus 96 cycles and traffic afterwards
     - fsw lines and branches
     - ``top-sr-wake-exit``, ``top-p3rt-sr-wake-exit``
   * - Switch command written 0 to 28 ns after the clock stop request, SRX
       as above and the switch served with ``STATUS.CUR_SP`` at its target
     - fsw lines and branches
     - ``top-sr-wake-switch``, ``top-p3rt-sr-wake-switch``
   * - Port reset that runs cclk in self-refresh, and an exit command written
       0 to 28 ns after the second clock stop request
     - fsw and port lines and branches
     - ``top-sr-wake-reset``, ``top-p3rt-sr-wake-reset``
   * - P4 variant
     - all of the above on the P4 bench
     - every ``top-<name>`` test
   * - P3RT variant, real-time port latency and prefetch watermark
     - ``fy_lpddrc.c_rt_read_behind_over_budget``
     - every ``top-p3rt-<name>`` test, ``top-p3rt-rt-latency``,
       ``top-p3rt-rt-budget``, ``top-p3rt-rt-watermark``,
       ``top-p3rt-rt-over-budget``, ``top-p3rt-rt-isolation``,
       ``top-p3rt-share``

Note that ``c_region_fail_mid_burst`` is a refused beat after the first
beat of a burst, so a burst refused from its first beat also hits it. A burst
stays inside one page, so a refusal after an allowed beat needs the regions
to change during the burst.

``top-switch-reflimit-hold`` and ``top-switch-reflimit-drain`` request the
switch a fifth of a refresh interval before the device model counts eight
refreshes owed, with the urgent reader at weight 8 so that its reads stay in
the queue beside the three floods. Its reads hold their rows through a queue
wait of one cycle, because a deadline alone holds no row. An urgent refresh
is served within a few cycles, so a switch requested once eight are owed
reaches the controller after that refresh.
``c_switch_ref_limit_wr_high`` needs the eighth to come due while the switch
stops admission, before it settles the credit, and both tests fail unless
eight were owed between the request and SRE.

``top-apb-reset-switch`` also asserts ``presetn_i`` just after a CMD write.
The switch may then be dropped or run to its end, so that round checks only
that STATUS, the clock and the device models agree on one outcome.

``top-addr-map`` checks where the data lands, which the data checks of the
other tests cannot see, because the device models store a block wherever the
PHY commands put it. It writes unique data to block zero and a random block,
each with every address bit from 5 to 31 flipped alone, and to random bursts.
It reads it all back through every port in turn and then reads the device
models by backdoor. Every block must sit with its bytes at the channel, bank group,
bank, row and column that the bench's reference of the address map gives,
and no other written location of either channel may hold its data. It runs
with ``HASH_EN`` clear and then set, changed once no request is left in the
block.

We planted three deliberate test bugs in a copy of the bench, each alone:
the reference's channel taken from bit 9, the ``row[5:4]`` term left out of
its bank hash, and a device model that also stores every write to column 0
at column 63 of its row. Seed 1 of ``top-addr-map`` failed on each, with 96
and 50 blocks away from the reference location and 48 blocks held twice.

``unit-regs`` builds its bench twice. The 4-port build has no reserve
floor, as on P4, and the 3-port build sets ``RT_RESERVE_MIN`` to 16, as the
core does on P3RT. The bench writes the reset words and the watermark rule
of each build from the register table itself, so it does not take them from
``fy_regs_pkg``. ``test_reset_values`` reads WATERMARK and PAGE field by
field and checks the cclk copy after its first transfer, and the monitor,
``test_controller_reset_alone`` and ``test_apb_reset_closes_admission``
check the cclk copy in and after each reset. On P3RT,
``test_watermark_rules`` holds WR_HIGH at 32, where only the floor can
refuse a PAGE write with RT_RESERVE 15 or 0, and then checks 16 and 17
against it and WR_HIGH 33 against a reserve of 16. On P4 the same task
shows RT_RESERVE 0 and 15 taken at WR_HIGH 32.

Row m45 of the mutant table takes the floor out of the watermark rule, and
``make mutants MUTANT_UNITS=m45`` reports it killed. In that run the 3-port
build fails on seed 1 in ``test_random_access``, where the bench expects
``PSLVERR`` on a PAGE write below the floor, and ``a_watermark_legal`` of
``fy_regs_file`` stops the run one cycle later. On a copy with the same
mutant, run with ``+verilator+error+limit+100000`` so that the assertion does
not stop it, ``test_watermark_rules`` also failed on RT_RESERVE 15, 0 and
the lane write of 15.

``top-same-id-reads`` fails unless at least 100 of its reads overlap a write
of their block and at least 50 pairs of consecutive reads saw different
writes, so the ordering rule cannot pass unexercised.

``top-hit-cap`` counts the hits from the AR handshake of the miss, because
the cycle of its admission cannot be seen at the ports, and allows 16 cycles
for the crossing and admission at one hit per tCCD_L. That allowance is
assumed (``top-lone-read`` assumes 32 cycles). On seeds 1 to 3 it saw 5 to 9
hits after the miss at HIT_CAP 1 to 4, with 9 at HIT_CAP 1 exactly on the
bound, and 23 to 46 at HIT_CAP 63. The count hardly changes from HIT_CAP 1
to 4, so the check tells a missing cap from a working one but not a cap
that is off by a few hits.

``top-idle-close`` saw every close of an idle bank exactly one cycle after
IDLE_CLOSE had passed since its column command, on seeds 1 to 3.
``top-int-irq`` does not reach an event that meets the W1C clear of its own
bit, because the ``pclk_i`` cycle in which an event arrives cannot be seen
at the ports, so that rule of ``INT_STATUS`` has no top-level test.
``top-qos-change`` gave port 3 between 2,134 and 2,152 admissions per
window at QOS_RATE 0x0010 on seeds 1 to 3, because a port over budget takes
the slots that no port within budget uses. That is 0.86 of the share at
0x0040, so the test tells the new rate from the old one by about 9%.

``top-p3rt-rt-latency-at-reset`` presents one real-time AR at a time and
takes its beats from a bucket of 96 beats that gains 0.49 beats per cycle
at the AR handshake, so any n cycles accept at most 96 + 0.49 (n - 1) beats,
within the budget rule at QOS_BURST 128 and L 32. The general ports run two
reads in three for the first half of the window and two writes in three for
the second. The latency budget of each read is computed from WATERMARK and
the SP0 timing table as read back over APB (212 cycles for 16 beats at the
reset values). ``top-p3rt-rt-budget-at-reset`` runs each length ten times,
one read at a time. ``top-p3rt-rt-latency-one-bank`` keeps the same real-time
reads and settings, while ports 0 and 1 issue single-beat reads and writes at
random rows and columns of bank 0 of bank group 0 of channel 0, three writes
in five on port 0 and three in ten on port 1, so the queue of channel 0
fills with row misses to one bank. It counts the load in a sample only when
both ports have eight requests accepted and unanswered, together at least a
queue of them, and one of them an address that is not yet taken.
``top-isolation-deadline`` counts the column commands on the rows of port 3
on both channels against 2,500 per window, and the saturating ports never
address those rows.

The ``sr-wake`` tests run six rounds per seed, each at set point SP0, SP1
or SP2 in turn, with ``pclk_i`` at 3 ns. The CMD write is taken at the first
``pclk_i`` edge at or after an offset drawn from 0 to 26 ns after the rise
of ``clk_req_o``. The APB setup phase takes one cycle, so no write lands
earlier than about 4.5 ns after the rise. The specification gives no latency
for a self-refresh exit, so the tests take the 96 cycles that a whole switch
may add to its programmed waits and handshakes, on top of tSR and the clock
generator's own delays. The bound is counted from the later of the accepted
write and the rise of ``clk_ack_i``, and the acknowledge is awaited for at
most 201 ns, just past the largest drawn delay. The SRX is checked before any
other wait on the block, so a round whose cclk stays held fails at that bound
with a message that gives the time cclk was held from. The run then ends 40 us
later unless the SRX comes late. Every later wait of a round has its own bound
in simulated time, and the AXI traffic is bounded by the watchdog of the bench.
The FIGURE line gives the largest SRX delay of the run as a share of its
bound, with the SRX edge time taken from the device model. A step-down that becomes pending between the stop
request and the stop has no top-level test, because the specification does
not give the phase of the error windows, and the end of a window cannot be
placed in that interval from the ports.

Two items have no cover point of their own yet: the access in the first
cycle after each reset, and the refused CMD write. Both are checked by the
tests named, and only the line and branch figures show that the code ran.

Test runs
=========

Every bench build and every bench run of ``make test`` goes through
``dv/timed-run``, which stops the command at a wall-time limit. A build or
run stopped there fails its test and leaves a line beginning with
``TIME LIMIT`` in its log, so a stall is listed like any other failure
instead of holding CI until its own limit. The mutant runner counts such a
stop as a time-out, never as a kill. ``make test`` writes the wall time and
exit code of every run to ``run_times.txt`` beside its results.

The top-level runs of ``dv/tests/top_tests.list`` and ``dv/tb_perf.mk`` start
from random initial values drawn from their seed
(``+verilator+rand+reset+2``), as the unit benches of the port, register
file, sequencer and common cells do. The bench
drives every reset high and then low in the first time step, so each
asynchronous clear sees a falling edge, and the device model, the clock
generator and the AXI reset checks start after the first edge of their
clocks, while every reset is still asserted. In simulation the reset
synchronizers gate their output with their input, so a domain whose
synchronizer stages start released still reads in reset until its first
clock edge. Synthesis takes the last register alone, because a flop held by
its clear is cleared in silicon whatever its edge, and the gate put a
combinational path with the fanout of the whole reset tree on the ports'
resets (P3RT at ``GLS_SIZES`` missed 320 MHz on ``aclk`` by 1,695 ps with it).

We ran every test of ``dv/tb_perf.mk`` at its seed 1 from zero and from
random initial values drawn with seeds 1, 2 and 3. Every log was the same
apart from its run times, so at that seed no figure changed with the
initial values.

The limits are make variables, in seconds. They were set from one coverage
run on an 8-core machine shared with other builds, with a load average
between 20 and 40, where coverage builds ran up to ten times slower than
alone. Coverage builds are also slower than plain ones.

.. list-table::
   :header-rows: 1

   * - Variable
     - Applies to
     - Limit (s)
     - Longest measured (s)
   * - ``UNIT_BUILD_TIMEOUT``
     - every unit bench build
     - 3,600
     - 1,653 (``unit-fsw``)
   * - ``UNIT_TIMEOUT``
     - every unit bench run and testbench self-test run
     - 600
     - 31 (``unit-port``)
   * - ``TB_BUILD_TIMEOUT``
     - every top-level bench build
     - 3,600
     - 1,702 (P4)
   * - ``TB_TIMEOUT``
     - every top-level run
     - 1,800
     - 198 (``top-p3rt-share``)

In that run three unit bench builds were cut at the earlier build limit of
1,200 s, which is why the limit is now 3,600 s.

Coverage
========

Coverage is collected from the test runs themselves. With ``COVERAGE=1``
every target builds under ``build/cov``, and every Verilator bench is built
with ``--coverage-line --coverage-user``. The unit benches and the top-level
benches of both variants each write one data file per run to
``build/cov/dat``, which ``make test`` empties when it starts.
``make coverage-report`` merges the data files with ``verilator_coverage``,
and ``dv/coverage/report.py`` writes the figures of ``rtl/`` per unit and in
total to ``build/cov/summary.txt``. The testbench's own code is left out.

``make coverage`` is ``make test COVERAGE=1`` followed by
``make coverage-report``. CI runs ``make test COVERAGE=1``, with
``make lint elab COVERAGE=1`` beside it, and then ``make coverage-report``, so
the suite runs once. The test results count as in ``make test``, so a failed
test fails ``make coverage`` as well.

A bench built for coverage is run through a short script that
``dv/coverage/verilator-cov`` writes next to the executable. It names the data
file after the bench folder and the plusargs of the run, because the unit
rules run every bench from the repository folder and Verilator would
otherwise write every run to one ``coverage.dat``.

What is counted
---------------

Verilator's ``--coverage-line`` puts one point on every statement block, and
every arm of an ``if``, a ``?:`` or a ``case`` is a block of its own. We
count:

- lines: every source line that a line or branch point spans. A line is hit
  when any point that spans it has a count.
- branches: the arms, that is every ``if``, ``else if`` and ``else`` point,
  both arms of every ``?:`` and every ``case`` item, ``default`` included.
- cover points: every ``cover property`` of ``rtl/`` and every covergroup
  bin of ``dv/tb/fy_tb_cover.svh``.

Points of one source position are summed over instances and benches, so a
branch counts as hit when any instance of the module took it in any run.
Expression coverage (``--coverage-expr``) and FSM coverage are not counted.

The target is 90% of lines and 90% of branches in every unit and in total,
and a hit for every cover point. The report fails on a unit or the total
below target, on a cover point with no hit, on a cover point named in the
test plan that has no point in the data, on a top-level run that left no
data file (tests listed in ``KNOWN_FAILS`` excepted, because a failed run
writes none), on a bench that was built but left none, and on a line of the
merged data that it cannot parse. A covergroup entry of the plan, such as
``cg_switch.x_pair_mode``, needs a hit in every one of its bins. ``build/cov/annotate`` holds the sources
with every point that has no hit marked, and ``build/cov/coverage.info`` the
same data in lcov format.

Exclusions
----------

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with the file, a
piece of source text that occurs on exactly one line of it, and the reason.
An exclusion removes the points that begin on that line. A region is never
excluded because no test reaches it, only when it cannot be reached by
design (assertion-only code, a ``default`` arm of a full ``case``, a path
used only for debug). A line of the file whose text is not found once fails
the report.

Results
-------

The figures below were measured by ``make coverage-report`` in a clean-clone
run of ``.ci/run``, on the data of one pass of every test with
``COVERAGE=1`` (108 passed, 0 failed, the two tests of the known-issues list
not counted).

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines hit / total
     - Lines (%)
     - Branches hit / total
     - Branches (%)
   * - port
     - 364 / 364
     - 100.0
     - 158 / 159
     - 99.4
   * - qos
     - 155 / 155
     - 100.0
     - 33 / 34
     - 97.1
   * - mapq
     - 185 / 185
     - 100.0
     - 45 / 46
     - 97.8
   * - sched
     - 672 / 672
     - 100.0
     - 172 / 173
     - 99.4
   * - refresh
     - 57 / 57
     - 100.0
     - 19 / 20
     - 95.0
   * - rdret
     - 79 / 79
     - 100.0
     - 30 / 30
     - 100.0
   * - fsw
     - 518 / 525
     - 98.7
     - 203 / 214
     - 94.9
   * - regs
     - 387 / 389
     - 99.5
     - 146 / 148
     - 98.6
   * - common
     - 111 / 111
     - 100.0
     - 34 / 34
     - 100.0
   * - core and top
     - 26 / 26
     - 100.0
     - 2 / 2
     - 100.0
   * - total
     - 2,554 / 2,563
     - 99.6
     - 842 / 860
     - 97.9

Every cover point of the test plan was hit, and every unit and the total
meet the target.

Cost of coverage
----------------

We built the P4 top-level bench twice, once as ``make tb-build-p4`` builds it
and once with the coverage options, and ran the cases of ``make top-smoke``,
``make top-random`` (seed 1) and ``make top-perf-seq`` on each. Both builds
and both sets of runs shared a loaded 8-core machine at the same time, so the
figures are only a guide.

.. list-table::
   :header-rows: 1

   * - Step
     - Without coverage (s)
     - With coverage (s)
   * - Build of the P4 bench, wall time
     - 338
     - 397
   * - ``top-smoke``, wall time (CPU)
     - 0.9 (0.7)
     - 1.7 (1.2)
   * - ``top-random`` seed 1, wall time (CPU)
     - 24.5 (24.2)
     - 29.8 (25.5)
   * - ``top-perf-seq``, wall time (CPU)
     - 40.3 (35.3)
     - 33.4 (33.1)

The runs cost about 5% more CPU time and the build about 18% more, which is
small beside a second run of the suite. CI therefore runs its tests on
coverage builds and reports coverage from those runs.

In the pass of the results above, on a machine with a load average between
20 and 40, the coverage builds of the P4 and P3RT benches took 1,702 s and
1,696 s side by side, the top-level tests took 984 s four at a time, and
``make coverage-report`` took 5 s over 309 data files.

Formal proofs
=============

We prove with SymbiYosys the properties that random simulation reaches least
easily: the DRAM timing rules at the command slots, the refresh bound, and
that no request is lost or duplicated in the command queue across a hold.
Each proof runs on a small harness around one unit, at two banks and a
four-entry queue. The harness states every property once as an immediate
assertion, because Yosys reads no SVA implications, and a bound module states
it again as concurrent SVA for the Verilator run of the same harness.

Running the proofs
------------------

``make formal`` runs every proof of ``FORMAL_PROOFS`` side by side,
``FORMAL_JOBS`` at a time (by default one per core), and CI runs it in the
background beside the tests, as it does ``make formal-sim``. Each proof has
``FORMAL_TIMEOUT`` (2,400 s) of wall time. The rules are:

- a proof passes only when SymbiYosys ends in PASS;
- a proof listed in ``FORMAL_KNOWN_ISSUES`` must end in FAIL, and is then
  reported as a known issue without failing the target;
- an undecided proof, an error, a time-out or a missing result line fails the
  target in both cases.

The summary gives one line per proof with its mode, depth, engine and time,
and the wall time of the whole run. It is written to
``build/formal/summary.txt``.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 16 44 12 8 12

   * - Proof
     - Properties
     - Kind
     - Depth
     - Engine
   * - ``sched:bmc_same``
     - DRAM timing rules at both command slots, for two banks in one bank
       group
     - bounded
     - 24
     - abc bmc3
   * - ``sched:bmc_apart``
     - the same rules, for two banks in different bank groups
     - bounded
     - 24
     - abc bmc3
   * - ``refresh:free``
     - refresh credit within its range, urgent request at the postpone limit,
       with the scheduler left free
     - unbounded
     - none
     - abc pdr
   * - ``refresh:served``
     - no lost interval, interval length, at most 18 interval ends per bank
       between two refreshes, with urgent requests served within two cycles
     - unbounded
     - none
     - abc pdr
   * - ``refresh:age``
     - refresh interval per bank in absolute time, across set-point changes in
       self-refresh
     - bounded
     - 64
     - abc bmc3
   * - ``mapq``
     - admission into exactly one free entry, entries kept until their leave
       event, only read completions leave during a hold, age order and
       dependency bits
     - unbounded
     - none
     - abc pdr

Results
~~~~~~~

The figures below come from one run of ``make formal`` with all six proofs
side by side on an 8-core machine that other builds were also using, so the
times are only a guide.

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Time (s)
   * - ``sched:bmc_same``
     - PASS
     - 257
   * - ``sched:bmc_apart``
     - PASS
     - 271
   * - ``refresh:free``
     - PASS
     - 2
   * - ``refresh:served``
     - PASS
     - 21
   * - ``refresh:age``
     - PASS
     - 436
   * - ``mapq``
     - PASS
     - 15

The wall time of that run was 436 s. Under heavier load an earlier run of
``refresh:age`` stayed on step 61 until a limit of 900 s and failed, which is
why the limit is now 2,400 s.

Scheduler harness
~~~~~~~~~~~~~~~~~

``fy_sched`` runs with a four-entry queue whose entries are free inputs in
every cycle, apart from a strict age order and no issued write. The bank field
of an entry selects one of two banks (``BANK_A`` and ``BANK_B``) and the row
field one of two rows, so every hit and miss case occurs. The row-hit bit of
an entry is not free. The harness sets it from the scheduler's open-row table
of the previous cycle, which is what the queue holds after its admission
compare and the rewrite from the registered row command. Window counters in
the harness track ACT, PRE, RD and WR per bank and across the channel, and
check:

- ACT only to a closed bank, after tRP, tRRD and tFAW;
- RD and WR only to an open bank, after tRCD, tCCD_S or tCCD_L, tWTR and tRTW;
- PRE only to an open bank, and PRE or PREab only after tRAS, tRTP and tWR;
- no column command while the sequencer holds the queue.

Each table value keeps its low four bits (``TABLE_W=4``), so every window is
at most 15 cycles long and a run of 24 cycles reaches its end. The table may
change only in self-refresh, and a window that spans self-refresh is not
checked.

The harness leaves out:

- the 14 other banks. The two tracked banks must carry every ACT, which is
  asserted.
- table values of 16 cycles and more, and behaviour after cycle 24.
- the refresh, mode-register and power-state timings (tRFCpb, tRFCab,
  tpbr2pbr, tMRW, tMRD, tXP, tCKE, tXSR, tSR). Sequencer commands come in
  through the injection port as free inputs.
- write data, which is tied to zero.

Refresh harness
~~~~~~~~~~~~~~~

``fy_refresh`` runs with two banks and tREFIpb between 3 and 6 cycles. The
interval may change only in self-refresh. In ``served`` and ``age`` the
scheduler serves an urgent request within two cycles and refreshes nothing in
self-refresh, and the sequencer settles the credit, holds the settle level and
enters self-refresh only after the settle is done. In ``free`` these
assumptions are dropped and only the credit properties are proved.

A bank sees at most 18 interval ends between two refreshes (two banks plus
twice the credit limit of 8). ``age`` checks the same bound in absolute time,
counting each cycle as a share of the interval in force, so a set-point
change in self-refresh keeps the count correct.

The harness leaves out real interval lengths (thousands of cycles), the other
14 banks, and the scheduler itself, whose service is assumed.

Queue harness
~~~~~~~~~~~~~

``fy_mapq`` runs with four entries. Admission, column picks, read completions
and retries are free inputs that follow the queue's contracts: an admission
only with space, a pick only of a valid, eligible entry not yet issued, a
completion or retry only of an issued read. Write data is tied off, and the
row command and open-row table are free inputs, because row hits play no part
in conservation. The harness leaves out the 44 other entries and the write
data buffer contents.

Simulation of the same properties
---------------------------------

``make formal-sim`` builds each harness in Verilator with its concurrent
properties bound in and drives it with random legal inputs, three seeds of
20,000 cycles each. A run passes only if it prints ``TEST PASSED``, which
requires that every case the harness counts (for example a per-bank refresh,
an all-bank refresh, an urgent request and a self-refresh) appeared. CI runs
it after ``make formal``.

Planted faults
--------------

``make formal-teeth`` applies each line of ``formal/teeth.txt`` to a copy of
``rtl/`` and runs the named proof, which must end in FAIL. These are
deliberate test bugs and never reach the design. The target is not part of CI.

Equivalent mutants
------------------

A row of the mutant table that survives its unit test must be killed by a new
test, waived (at most two rows), or proved equivalent. A proved row has the
status ``equivalent (make <target>): <reason>`` and is not counted as a
waiver. Once the last row has started, ``dv/mutants/run.sh`` runs each
target named in the drawn rows once on the unmodified repository, beside the
rows still running, and a surviving row passes only if its target exits 0 in
the same run. A missing or malformed target name fails the row.

``make mutant-equiv`` runs the proofs of ``formal/mutants/mutants.sby``, one
task per row in ``MUTANT_EQUIV``, and fails on any status but PASS. Each task
writes the mutant into its own SymbiYosys folder from the table row, by the
same line rule as ``run.sh``, and renames the module with the row id. If the
row's text no longer applies, the proof stops with an error. The miter drives
the design and the mutant from the same free inputs and asserts that every
registered output is equal in every cycle. It starts in reset.

Row m40 clears the diagonal of ``same_bank`` in ``fy_sched_stage1``. That
bit is read only through ``older_same[i][i]``, which also needs
``older_i[i][i]``, and every use of it is masked by ``hit_class``,
``miss_class`` or ``miss`` of entry ``i``, which need the entry to be valid.
The miter therefore assumes the stage's age contract and nothing else: out of
reset, no valid entry is older than itself (``a_age_irreflexive``). The queue
meets it because ``fy_mapq_age`` writes an entry's own bit from its valid bit
at allocation, and only free entries are allocated. The figures below come
from one run of ``make mutant-equiv``.

.. list-table::
   :header-rows: 1

   * - Proof
     - Size
     - Kind
     - Engine
     - Result
     - Time (s)
   * - ``mutants:m40``
     - ``DEPTH=4``
     - unbounded
     - abc pdr
     - PASS
     - 6
   * - ``mutants:m30``
     - ``DEPTH=4``
     - unbounded, induction over one cycle
     - smtbmc yices, depth 4
     - PASS
     - 64
   * - ``mutants:m44``
     - rate, burst and cost free
     - unbounded, induction over one cycle
     - smtbmc yices, depth 2
     - PASS
     - 3

Other queue depths are not proved. We also ran the task by hand with the age
assumption removed, and with a row that inverts the same-bank compare, and
both ended in FAIL, with ``first_o`` among the outputs that differ.

Row m30 resets ``ref_mask_q`` of ``fy_sched_pick`` to one. The mask gates
only the refresh requests, and ``fy_sched`` registers those requests with a
reset value of zero, so they are low in reset and in the first cycle after
it. From the first edge out of reset the mask is loaded from ``ref_done_o``
and ``refab_done_o``, which are then low in both copies. The miter assumes
that contract and asserts equal outputs and equal registers of the two
copies, the mask only from the second cycle out of reset, so induction
closes over one cycle. With the contract removed the task ends in FAIL on
``a_outputs_equal``. abc pdr had not finished on this miter after six minutes.

Row m44 turns the floor compare of ``fy_qos_bucket`` from ``<`` into ``<=``.
The two differ only when ``level_q`` equals ``floor_limit_q[k]``. The design
then takes the sum branch, and ``level_q + step_q[k]`` is exactly the floor,
while the budget compare fails because the floor lies below one token. Both
copies therefore load the floor and clear ``in_budget_q``. The miter needs no
contract beyond starting in reset. It asserts equal outputs and equal
registers of the two copies, so induction closes over one cycle. The time
above is from the ``make mutant-equiv`` run inside
``make mutants MUTANT_UNITS=qos``. We also ran the task by hand on a copy
with a row that inverts the compare (``>``). It does not pass: the induction
step fails, the two-cycle base case is too short to reach a difference, and
sby reports UNKNOWN.

Netlist simulation
==================

``make gls`` runs the netlist that ``make synth-gls-p4`` and
``make synth-gls-p3rt`` leave in
``build/syn/results/asap7/<design>_gls/base/1_2_yosys.v``. These synthesize
each variant through the flow of ``make synth`` at the sizes of
``GLS_SIZES`` (``DEPTH=16``, ``MAX_READS=16``, ``ROB_BANK_SLOTS=16`` and FIFO
depths of 4, 2 and 4), given as parameters of the variant top. The datapath,
ports, channels and clocks are those of the product. ``make gls`` does not
synthesize, so a missing netlist fails the variant, and ``make gls-rtl`` runs
the same tests on the RTL at those sizes. For Icarus the netlist is read with
the RVT stdcell models and ``empty.v`` of the ASAP7 platform, where the flow
keeps them. For Verilator, Yosys first replaces every cell by the function of
its entry in the TT Liberty files (``build/gls/<variant>/netlist.v``), because
Verilator's inlining of the PDK's cell models costs time in the square of
the instances of each cell. The register file macros are replaced by our own models in
``dv/gls`` (``fakeregfile_32x46``, ``fakeregfile_64x64`` and
``fakeregfile_128x64``), which have the pins of the macros' Liberty and LEF
views. A macro model writes the bits set in ``wmask_in`` on ``wclk`` and
reads on ``rclk`` while ``ren_in`` is high, and holds ``rdata_out`` otherwise.
A read of the word written on the same edge returns X, because the macro does
not define it. ``fy_ram_1r1w`` bypasses that case.

Each variant runs two benches:

- the top-level testbench in Verilator, built with ``FY_GLS`` defined, on the
  tests of ``GLS_TESTS`` (``smoke`` and ``random``, seed 1). The covergroups
  of ``fy_tb_cover.svh`` read core signals that synthesis renames, so that
  build leaves them out. A run passes as in ``make top-tests``;
- ``dv/gls/tb_gls_x.sv`` in Icarus, started from X. Every flop and every
  macro word starts at X. The bench holds every reset low for 8 ``cclk``
  cycles and releases them together. It holds every AXI input idle and every
  PHY read input low, and four ``pclk`` cycles after the release it writes
  ``CTRL`` with ``INIT_EN``, ``REFRESH_EN`` and ``BOOT_SP`` set to SP2, the
  rate at which it runs ``cclk`` (80 MHz). It answers each PHY and clock
  generator request four ``cclk`` cycles later without changing the rate, so
  the initialization sequence runs while the outputs are checked.

From ``GLS_SETTLE_CYCLES`` (16) ``cclk`` cycles after the release, the reset
bench samples the outputs below just after every falling edge of ``cclk``,
``pclk`` and each port clock, for ``GLS_CHECK_CYCLES`` (100) ``cclk`` cycles.
Any X or Z fails the run, and so does a ``CTRL`` write that has no ``PREADY``
within 64 ``pclk`` cycles. The log gives the number of PHY requests, clock
generator requests and row slot commands seen, to show how far
initialization got.

.. list-table::
   :header-rows: 1

   * - Outputs
     - Checked bits
   * - ``s_awready_o``, ``s_wready_o``, ``s_bvalid_o``, ``s_arready_o``,
       ``s_rvalid_o``, and on P3RT ``rt_arready_o``, ``rt_rvalid_o``
     - every port
   * - ``phy_cmd_o[c][s]``
     - the ``cmd`` field of each slot
   * - ``phy_wr_valid_o``, ``phy_req_o``
     - both channels
   * - ``clk_req_o``, ``pready_o``, ``irq_o``, ``wake_o``
     - the bit

Before that run, ``make gls-x-<variant>`` runs the same bench with
``+no_reset``, which leaves the resets released from time zero, and requires
that run to fail with unknown outputs. This shows that the check sees the X
state of the netlist.

Testbench at reduced sizes
--------------------------

Both the Verilator build of ``make gls`` and ``make gls-rtl`` define
``FY_TB_SIZES`` and hand ``DEPTH`` and ``MAX_READS`` of ``GLS_SIZES`` to
``tb_top`` as parameters. On the RTL every size of ``GLS_SIZES`` also reaches
the variant top by ``defparam``. The netlist was synthesized at these sizes,
so there the two values reach the testbench alone. The bench then differs
from the full-size one as follows:

- After initialization and before ``CTRL.ADMIT_EN`` is set, it writes
  ``WATERMARK`` with the reset watermarks of the variant scaled to the queue
  depth and rounded. For 16 entries ``WR_HIGH`` is 11 and ``WR_LOW`` 3 on P4
  (from 32 and 8), and 8 and 3 on P3RT (from 24 and 8). ``DRAIN_MIN`` is
  their difference, as at reset, and ``DRAIN_CYCLES`` keeps its reset value
  of 64. The write must pass without ``PSLVERR`` and read back unchanged.
  ``PAGE.RT_RESERVE`` keeps its reset value, 0 on P4 and a third of the queue
  on P3RT (5 for 16 entries), which the bench reads and checks before the
  write, and neither ``smoke`` nor ``random`` changes it. The scaled
  ``WR_HIGH`` stays within 48 less that value, so the write keeps to the
  watermark rule. With ``+reset_watermarks`` the bench leaves the reset
  values.
- The scoreboard fails an AR handshake on a port that already has
  ``MAX_READS`` reads outstanding, counted from the AR handshake to the
  handshake of the last R beat. A last R beat and an AR in the same edge
  count as a read leaving before the next arrives.
- ``random`` fails unless some port reached ``MAX_READS`` outstanding reads
  and the drain phase below showed a drain.

``random`` ends with two phases at every size, after the random traffic has
completed. In the first, every port holds ``RREADY`` low while it offers eight
single-beat reads more than ``MAX_READS``, for up to 5.5 µs. In the second,
the ports other than port 0 each offer 24 reads of 8 beats to row 3 of
channel 0, in banks of their own, with ``RREADY`` high and no gap between
ARs. 100 ns later port 0 writes ``WR_HIGH`` + 1 single-beat blocks to
another bank of channel 0. The reads are sized to end within
``URGENCY.QUEUE_WAIT`` cycles at one RD per cycle (576 beats on P4 and 384 on
P3RT, against 1,024 cycles), so no write should become urgent by age, and
within a drain only writes take column commands. The phase therefore
requires a run of at least ``WR_HIGH - WR_LOW`` WR commands on channel 0
with no RD between them, during all of which a read waited.

The bench counts from the PHY commands and the AXI handshakes alone. A read
waits on a channel while the beats of accepted reads for that channel
outnumber its RD commands, so a read still in its port counts as waiting.
Every test prints the figures below at its end, and only ``random`` at
reduced sizes checks them.

.. list-table::
   :header-rows: 1

   * - Figure
     - Meaning
   * - WR, WR while a read waited
     - WR commands of each channel, and those issued while a read of that
       channel waited
   * - runs behind reads, longest
     - runs of ``WR_HIGH - WR_LOW`` WR commands with no RD between them and a
       read waiting throughout, and the longest such run
   * - peak, ARs at the limit
     - the most reads a port had outstanding, and the AR handshakes that
       brought it to ``MAX_READS``

The count of runs behind reads over the whole of ``random`` does not show a
drain. Runs of that length (8 on P4 and 5 on P3RT at 16 entries) occur at
the reset watermarks as well, where the queue never reaches ``WR_HIGH`` (see
the results below), because reads that wait in their port leave the queue
to the writes.

Memory and run time
-------------------

The Verilator build leaves out the data-flow graph optimizations
(``-fno-dfg``) and compiles the generated C++ without optimization, which
takes minutes where ``-Os`` took hours. It runs ``GLS_JOBS`` compile jobs, and
``build/gls/<variant>/build.stats`` gives its wall time and the peak resident
size of its largest process.

Results
-------

The figures come from ``make synth-gls-p4`` and ``make synth-gls-p3rt`` and
the ``make gls`` steps named below, on an 8-core machine shared with layouts,
CI and other builds. The netlists were synthesized from the RTL of this
release before its last two changes, the refusal of ``CTRL.BOOT_SP`` 3 in
``fy_regs_file`` and the self-refresh exit during an entry in
``fy_fsw_seq``. The runs are of the bench with the scaled watermarks, the
drain phase and the read-limit check.

.. list-table::
   :header-rows: 1

   * - Step
     - P4
     - P3RT
   * - Synthesis wall time, cells, macros, worst setup slack
     - 4,394 s, 306,510, 66, +148.6 ps
     - 3,587 s, 250,146, 53, +144.3 ps
   * - Verilator build (``make gls-build-<variant>``), wall time and peak
     - 1,306 s, 3.9 GB
     - 1,998 s, 3.3 GB
   * - ``smoke`` seed 1 in Verilator
     - passed, 80 R beats and 12 B checked, 21 s
     - passed, 60 R beats and 9 B checked, 9 s
   * - ``random`` seed 1 in Verilator
     - passed, 33,719 R beats and 2,673 B checked, 635 s
     - passed, 30,804 R beats and 1,472 B checked, 524 s
   * - Drain phase of ``random``, longest run of WR with no RD while reads
       waited (at least 8)
     - 8
     - 9
   * - Read-limit phase of ``random``, peak reads per port, AR handshakes at
       the limit of 16
     - 16 on every port, 4, 4, 3 and 5
     - 16 on every port, 3, 3 and 6
   * - Reset run with ``+no_reset``
     - failed as required
     - failed as required
   * - Reset run (``make gls-x-<variant>``), 100 cycles
     - passed, no unknown value in 1,823 samples
     - passed, no unknown value in 1,823 samples
   * - Initialization seen in the reset run
     - one PHY request, one clock generator request, 12 row slot commands
     - one PHY request, one clock generator request, 12 row slot commands

With the PDK's cell models the Verilator build of the P4 netlist was stopped
by the kernel for lack of memory after 65 minutes in Verilator's own passes,
at 9.8 GB. The full-size netlists (644,638 and 525,408 cells) passed the
reset run in Icarus before this release's unit changes, and never finished a
Verilator build.

In the runs with ``+no_reset`` the first reported unknown outputs were the
VALID and READY outputs of every port (``s_wready_o`` excepted), all four
command slots, ``phy_wr_valid_o``, ``phy_req_o``, ``clk_req_o``, ``irq_o``
and ``wake_o``. ``s_wready_o`` and ``pready_o`` were known at the first
sample even there.

The netlists are not of the final RTL of this release (see above), and the
runs do not start from random initial values. Both netlists predate the
P3RT reserve floor, so the P3RT netlist runs had ``RT_RESERVE`` 0 and the
watermarks scaled from the P4 reset values (11 and 3). They have not been
run again.

The runs below are of ``random`` on the RTL at ``GLS_SIZES``
(``make gls-rtl``, and ``make gls-rtl-<variant>-random-2
GLS_TESTS=random:2`` for seed 2). Every run passed, with every R beat
compared. The probe rows are the same seeds run with ``+reset_watermarks``,
where the drain phase must fail and did. The scaled watermarks are
``WR_HIGH`` 11 and ``WR_LOW`` 3 on P4, and 8 and 3 on P3RT with
``RT_RESERVE`` 5, so the drain phase writes 12 blocks on P4 and 9 on P3RT,
and a run counts from 8 WRs on P4 and from 5 on P3RT. The P3RT rows are of
the RTL with the reserve floor. The P4 rows are older, and the P4 bench has
not changed since.

.. list-table::
   :header-rows: 1

   * - Run
     - Drain phase: longest WR run behind reads (WR while a read waited, of
       ``WR_HIGH`` + 1)
     - Whole run: WR, WR while a read waited, runs of ``WR_HIGH - WR_LOW``
       behind reads, channel 0 / 1
     - Peak reads per port, ARs at the limit of 16
   * - P4 seed 1
     - 8 (10)
     - 12,341, 10,291, 671 / 13,174, 11,126, 749
     - 16 on every port, 4, 4, 3, 5
   * - P4 seed 2
     - 9 (10)
     - 12,716, 10,464, 645 / 13,612, 11,328, 740
     - 16 on every port, 4, 3, 4, 3
   * - P3RT seed 1
     - 7 (9)
     - 7,513, 5,465, 633 / 7,757, 5,709, 721
     - 16 on every port, 4, 3, 3
   * - P3RT seed 2
     - 6 (8)
     - 7,346, 5,297, 659 / 7,496, 5,448, 689
     - 16 on every port, 4, 2, 1
   * - P4 seeds 1 and 2, ``+reset_watermarks``
     - 3 (8) and 4 (6), failed as required
     - runs of 8: 525 / 612 and 496 / 568
     - not compared
   * - P3RT seeds 1 and 2, ``+reset_watermarks``
     - 3 (9) and 3 (9), failed as required
     - runs of 5: 513 / 507 and 465 / 460
     - not compared

Seed 1 took 74 s on P4, and each P3RT run 12 s. At full sizes ``random`` passed seeds 1
to 4 on both variants (``make top-random``, ``make top-p3rt-random``), and
every port reached 64 reads. On P4 its drain phase gave a run of 26 WRs in
every run, where ``WR_HIGH - WR_LOW`` is 24. At the P3RT reset watermarks,
where ``WR_HIGH - WR_LOW`` is 16, it gave runs of 18, 18, 17 and 18 WRs on
seeds 1 to 4. Neither figure is checked at full sizes. The limit check of the scoreboard found
no port above 16 reads in these runs. It has not been shown to fail, because
that needs a design that accepts a seventeenth read.
