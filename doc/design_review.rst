Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only
the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second review of the plan added cases
R17 to R22. Each row gives the failing case, its severity, the change made to
the design and the test or run that covers it.

Ordinary operation
------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - An urgent miss forces PRE on a bank while the column slot issues a hit
       to the same bank in the same cycle, which breaks tRTP or tWR and loses
       an acknowledged write.
     - high
     - The two slots of one cycle never address the same bank, and all-bank
       commands go only in a cycle with no column command.
     - ``make unit-sched`` (slot check of every command), the device model's slot rule in every top-level test
   * - R2
     - Queue R1(A), R2(B), W3(A) behind R1, W4(B) behind R2 at the high
       watermark: the write phase starts with no eligible write and the
       channel hangs. A read waiting on one write below the low watermark
       makes the direction bounce.
     - high
     - The write phase ends at once when no write is eligible (free of
       dependencies), and stays while a read waits on a write not yet issued.
     - ``make top-hazard`` (the queue pattern), the write-phase assertions of the scheduler
   * - R3
     - R2(A) is admitted while W1(A) in entry 5 issues, links to entry 5 and
       misses its leave event. W3(A) later reuses entry 5, so R2 and W3 wait on
       each other.
     - high
     - Dependency bits are cleared by leave events, and an entry leaving in
       the admission cycle is not matched.
     - ``make unit-mapq`` (test ``reuse``), ``make top-hazard``, ``make model``
   * - R4
     - W1 issues from entry 5 and frees it, W2 writes the write data buffer at
       entry 5 in the next cycle, and a late data read sends W2's data with
       W1's WR.
     - high
     - The write data buffer is read in the pick cycle into a data pipe.
     - ``make unit-sched`` (write data checked against its entry), ``make unit-mapq``, ``make model``
   * - R5
     - After an urgent miss forces PRE, the oldest-first row pick opens the
       old row again, over and over, and the real-time read misses its
       limit.
     - medium
     - The row pick serves urgent entries first, and the ACT after a forced
       PRE belongs to the miss that forced it.
     - ``make unit-sched`` (test ``rowfight``), ``make top-hazard``
   * - R6
     - A narrow or FIXED read burst inside one 32-byte block costs one read
       round trip per beat when reads depend on reads.
     - low
     - Reads depend only on older writes, writes on every older entry.
     - ``make unit-mapq`` (dependency matrix compared bit for bit)

Limits, errors and mode changes
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R7
     - A clock generator lock time of a few microseconds spans many refresh
       intervals that nobody counts, so banks are refreshed late after the
       switch.
     - high
     - The clock changes with both channels in self-refresh. The credit is
       settled before entry and carried after exit, and the device model
       pauses refresh deadlines in self-refresh.
     - ``make unit-refresh``, ``make formal`` (refresh bound), the device model's refresh deadline in ``make top-switch``
   * - R8
     - A controller reset alone after a step-down runs SP0 initialization
       while the clock and PHY are at SP2, and may talk to a device left in
       self-refresh.
     - high
     - Initialization brings the clock generator and the PHY to the boot set
       point by handshake, with a PHY initialize request that resets the
       device. Every handshake starts only with its acknowledge low.
     - ``make top-reset-ctrl``
   * - R9
     - An APB reset alone, or an APB write racing an error step-down, tears
       the table that the controller clock reads during a switch.
     - high
     - The sequencer copies and locks the target tables before admission
       stops, and the switch reads only that copy.
     - ``make unit-regs`` (table lock), ``make unit-fsw``
   * - R10
     - With the display off, the real-time buffer level never reaches the
       prefetch watermark, so no switch ever happens.
     - medium
     - The wait is skipped when the real-time port is idle or in reset and
       ends at a programmed timeout with a status bit.
     - ``make top-p3rt-rt-watermark``
   * - R11
     - A write given B and still queued is lost at a controller reset, but
       only writes without B were said to be undefined.
     - medium
     - A controller reset initializes the device again, and all DRAM content
       is undefined afterwards.
     - ``make top-reset-ctrl``, ``make top-p3rt-ctrl-reset-writes``

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R12
     - With one request stream per port, four sequential readers move between
       channels together and each channel averages about 0.5 column commands
       per cycle.
     - high
     - Each port has a read request FIFO per channel and offers a request to
       each channel every cycle.
     - ``make top-perf-seq``
   * - R13
     - With the bank group at address bits [15:14] a stream is held to tCCD_L
       (0.5 per cycle), and aligned buffers share a bank because the hash used
       only row[3:0].
     - high
     - Bank group at [7:6], column bit 0 at [5] so a 64-byte request stays in
       one row, and the hash folds every row bit.
     - ``make top-perf-seq``, ``make top-perf-rand``
   * - R14
     - Issued reads hold their queue entries until their data returns, about
       20 entries at 0.9 reads per cycle and 22 cycles of latency.
     - medium
     - None to the structure, because keeping a read until its data is good
       makes retry safe. The PHY read latency is assumed to be 8 cycles or
       less at SP0, which leaves 34 or more entries to reorder.
     - ``make top-perf-seq``
   * - R15
     - The second scheduler stage does not fit 3.125 ns with a 48-way age
       selection, a 48:1 mux and the masking (about 2.8 ns).
     - medium
     - Stage one registers each bank's oldest eligible hit and miss, so stage
       two is a 16-way pick.
     - ``make synth`` (stage two inside each variant, every clock with positive slack), ``make synth-unit UNIT=fy_sched``
   * - R16
     - A real-time read of N beats ends at least N-1 cycles after its first
       beat, so a 256-beat read cannot meet 300 cycles.
     - medium
     - The budget is 117 cycles plus one per beat after the first, and the
       300-cycle limit holds for reads of up to 16 beats.
     - ``make top-p3rt-rt-budget``, ``make top-p3rt-rt-latency``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R17
     - One read waits in the queue while three ports stream writes. The write
       count stays near the high watermark, a write is always eligible, and
       the read never becomes urgent, so it waits as long as the writes last.
     - high
     - A queued read that has waited ``URGENCY.QUEUE_WAIT`` cycles becomes
       urgent, and an urgent read turns the direction.
     - ``make top-lone-read``
   * - R18
     - A controller reset arrives after AW and 6 of 16 W beats. The other 10
       beats are accepted after initialization as data of the next AW, so
       every later write stores shifted data with OKAY.
     - high
     - W beats are accepted only for bursts whose AW was accepted. After a
       controller reset the rest of an interrupted burst is accepted and
       discarded before its SLVERR B.
     - ``make unit-port`` (controller reset with W discard), ``make top-reset-wbeats``
   * - R19
     - A switch from SP2 to SP0 waits tXSR with the SP2 cycle count at
       320 MHz, so MRW reaches a device that is not ready.
     - high
     - The target timing table becomes active right after the clock generator
       acknowledge, before SRX. The device model checks tXSR in absolute
       time.
     - ``make unit-dev`` (tXSR in absolute time), ``make unit-fsw`` (table active before SRX)
   * - R20
     - With cclk stopped in self-refresh and the ports idle, a software
       command or a controller reset cannot reach the cclk side, because the
       wake output only follows the ports.
     - high
     - ``wake_o`` also follows a ``pclk_i`` flag for pending commands and
       configuration, and a flag held from controller reset until the cclk
       side leaves reset.
     - ``make top-selfrefresh`` (wake from an APB access), ``make top-reset-ctrl-phase``
   * - R21
     - Over-budget ports whose requests are all urgent take precedence over a
       port within budget, which then gets only starvation grants.
     - medium
     - Urgency raises a port only while it is within budget. The real-time
       port was first excepted, and a saturating all-urgent real-time port
       then starved a 25% port, so it now follows the same rule.
     - ``make unit-qos`` (class order of every grant, cases rt_over_budget,
       rt_rate and rt_share)
   * - R22
     - The real-time port accepts 64 reads of 16 beats, and the last one waits
       behind about 1,000 beats, far past 300 cycles.
     - medium
     - The real-time port accepts an AR only while its accepted and not yet
       returned beats stay within ``RT_LIMIT``.
     - ``make unit-port`` (64 reads of 16 beats against a limit of 160)

Revised scheduler and reset crossings
-------------------------------------

The first scheduler stage selected entry fields per bank and did not
synthesize, and a port reset could tear a request on the controller clock
side. We changed the scheduler to work on per-entry vectors and added the
reset-crossing rule, and the change was reviewed again with the same brief.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Bank 3 takes PRE in cycle N while an entry for its open row is
       admitted. The entry keeps a hit bit on a closed bank and no ACT is
       ever picked for it. With an ACT instead, a stream's next burst turns
       into a miss that costs tRP plus tRCD.
     - high
     - Every row-slot command is registered and rewrites, in the next cycle,
       the row-hit bit of every valid entry of its bank, the entry admitted
       in the pick cycle included. An admission in that next cycle compares
       against the table that already holds the command.
     - ``make unit-sched`` (``admit_act``, ``admit_pre``), ``make unit-mapq`` (``rowhit``), the row-hit assertion of the queue in every test
   * - C2
     - Bank 5 holds two older writes and a read for its open row in the read
       phase. The bank offers only the writes, stage two masks them, and the
       read waits until the high watermark.
     - high
     - Winners come only from entries of the current direction and from
       urgent entries of either direction, and the precharge rule counts only
       current-direction hits.
     - ``make unit-sched`` (``dir_c2``)
   * - C3
     - A controller reset drops the controller-clock write pointer of a
       port's R FIFO while the port clock reader runs, so stale beats reach a
       master that is not in reset, and the request FIFOs replay entries
       already answered with SLVERR.
     - high
     - The reset-crossing sequence runs on every port for a controller reset
       too. The outstanding table stays in the port's own domain, and the
       request into the controller clock is the port's held reset state.
     - ``make top-reset-ctrl-phase``, ``make top-reset-ctrl-in-port``, ``make unit-port``
   * - C4
     - A port is reset while both channels are in self-refresh with cclk
       stopped. Its controller-clock half cannot enter reset, READY stays low
       and ``wake_o`` stays low.
     - high
     - A pending port reset request is part of ``wake_o``, and the sequencer
       lets the clock run without leaving self-refresh until the handshake
       ends.
     - ``make top-reset-port-clkstop``, ``make unit-fsw`` (``sr_port_reset``), ``make unit-port``
   * - C5
     - Rewriting row-hit bits from the stage-two pick in the same cycle adds
       about eight logic levels, 3.3 to 3.9 ns in all.
     - medium
     - The rewrite happens in the next cycle from the registered command, a
       column command requires an open bank, a PRE waits at least three
       cycles after its ACT whatever tRAS is so no stale miss winner closes
       a fresh row, and the urgent-class split moves into stage one.
     - ``make synth`` (the rewrite inside each variant, every clock with positive slack), ``make synth-unit UNIT=fy_sched`` (negative slack on input paths only, see the README), ``make top-stress`` (seed 5 draws a tRAS of 2 cycles at SP2)

Write drain under urgent reads
------------------------------

A saturating real-time port with every read urgent held the read phase past
the high watermark. Writes filled the queue, the general ports could no
longer be admitted, and the real-time port took their slots over budget. We
changed the plan so that only entries admitted within budget keep a
deadline, and the high watermark starts a bounded drain ahead of urgent
reads. One reviewer checked the change.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Writes at the high watermark share banks with urgent reads to other
       rows. The row pick precharges the write row for the urgent read and
       the owned-row rule keeps it, so the drain never reaches its minimum
       and never ends.
     - high
     - In a drain the column winners are writes only, rows for urgent reads
       open only in banks with no eligible write, and the owned-row rule
       waits for the drain to end.
     - ``make unit-sched`` (``drain_d1``), ``make top-p3rt-drain-same-bank``
   * - D2
     - Writes are still at the high watermark when the minimum is reached.
       The urgent read ends the drain and the next cycle starts another, so
       no read ever issues.
     - high
     - After a drain that urgent reads ended, the channel stays in reads
       until every read that was urgent at the turn has issued.
     - ``make unit-sched`` (``drain_d2``), ``make top-p3rt-drain-turn``
   * - D3
     - Sixteen write misses to eight rows of one bank take about 280 cycles,
       so a drain bounded only in writes keeps an urgent read waiting about
       390 cycles.
     - high
     - The drain also ends at a programmed cycle limit, and the real-time
       latency budget includes that limit and both turnarounds.
     - ``make unit-sched`` (``drain_d3``), ``make top-p3rt-drain-one-bank``
   * - D4
     - A real-time read admitted partly over budget loses the deadline of its
       tail, and a later read of the same ID waits for it in the reorder
       buffer.
     - medium
     - None to the structure. The latency limit holds while the port stays
       within its programmed rate, and the specification states that such
       reads are outside it.
     - ``make unit-mapq`` (``budget``), ``make top-p3rt-rt-over-budget``
   * - D5
     - WR_HIGH above 48 - RT_RESERVE is never reached by general writes, and
       a minimum of zero restores the old rule.
     - medium
     - A write is refused with PSLVERR unless WR_LOW < WR_HIGH <=
       48 - RT_RESERVE, 1 <= DRAIN_MIN <= WR_HIGH - WR_LOW and DRAIN_CYCLES
       is not zero.
     - ``make unit-regs``, ``make top-drain-regs``, ``make top-p3rt-drain-regs``
   * - D6
     - A real-time port held over budget by RT_LIMIT takes every slot in
       which only the reserved entries are free and refills the reserve as
       entries leave. A general reader within budget is refused for want of
       space and gets 0.026 to 0.033 of its share.
     - high
     - Entries of the real-time port count against PAGE.RT_RESERVE, and a
       port over budget gets no slot while a port within budget has a request
       for the channel, with or without queue space.
     - ``make unit-qos`` (``rt_space_wait``), ``make unit-mapq`` (``full``),
       ``make top-p3rt-rt-drain-share``, ``make top-p3rt-rt-isolation``
       (not met on either port, because the rates within budget exceed
       what the channel carries in that mix)
   * - D7
     - A self-refresh entry is never refused, and its first wait (the longest
       of tRFCab, tRFCpb, tpbR2pbR, tRAS, tRTP, tWR and tXP, plus tRP) is
       limited by no register. SP1 with tXSR 4, tREFIpb 1 and the reset
       tRFCab of 34 passes the tXSR rule, yet its entry spans 40 intervals
       before SRE, settles at -8 and can owe more than eight refreshes.
     - high
     - The registers refuse a timing table write after which W + tRP + 3
       exceeds 7 tREFIpb, which with the tXSR rule keeps every entry at 14
       intervals or less. The sequencer checks in simulation that no
       self-refresh entry settles past the bound.
     - ``make unit-regs`` (``test_entry_rule``), ``make unit-fsw``
       (``sr_bound``, and ``sr_past_bound`` stopped by
       ``a_self_refresh_within_bound``), ``make top-reg-map``,
       ``make top-switch-refused``

Real-time reserve floor
-----------------------

On P3RT each queue keeps a reserve for the real-time port of at least a
third of its entries, 16 at the default ``DEPTH``. ``PAGE.RT_RESERVE``
resets to that floor, and a write below it is refused under the watermark
rule. The general ports then hold at most 32 entries, so P3RT has reset
watermarks of its own: WR_HIGH 24, WR_LOW 8 and DRAIN_MIN 16. They leave 8
general entries for reads when the writes reach WR_HIGH. P4 has no floor and
keeps its reset values.

The floor answers E1, in which a real-time read within budget waited for a
freed entry once per request. We reviewed it by hand from the requirements
and the specification, working each case through the rules of Quality of
service and the register rules, and ran no test for this review. E5 is
closed in the text and E2 at the reset watermarks. E1 is closed only while
the real-time port cannot hold more entries in one queue than the reserve,
which RT_LIMIT at most RT_RESERVE ensures for reads of up to 16 beats.
Beyond the reserve the wait stays, and E3 is closed by a change of the drain
rule, which came after the review and was not reviewed with it. E4 and E6
stay open, and E7 is closed in the text.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - P3RT at reset values but the real-time port's QOS_RATE 0x0080,
       QOS_BURST 128 and RT_LIMIT 32, with RT_RESERVE 0. Two general ports
       fill channel 0 with row misses to one bank, so an entry leaves about
       once per row cycle. Each request of a real-time read waits for an
       entry of its own, and the waits of one read add up past its budget
       and past 300 cycles.
     - high
     - The floor. A request of the real-time port finds an entry while the
       port holds fewer than RT_RESERVE entries in the queue, because the
       general ports never hold more than 48 - RT_RESERVE. With RT_LIMIT at
       most RT_RESERVE, 16 at the floor, that holds for every request. With
       RT_LIMIT 32 a request beyond the reserve still waits, which is E3.
     - ``make top-p3rt-rt-latency-one-bank`` (RT_LIMIT 32, so it can also
       meet E3)
   * - E2
     - The general ports hold at most 48 - RT_RESERVE entries. With WR_HIGH
       equal to that, a drain starts only when every general entry is a
       write, so a queued general reader holds the writers back and a
       general port falls far below its rate beside a saturating real-time
       port.
     - high
     - The P3RT reset WR_HIGH is 24, so a drain starts with up to 8 general
       reads in the queue and no longer needs every general entry to be a
       write. Closed at the reset watermarks. WR_HIGH 32 is E6.
     - ``make top-p3rt-share``, ``make top-p3rt-rt-over-budget``,
       ``make top-p3rt-rt-drain-share``
   * - E3
     - RT_LIMIT 32. Port 0 keeps channel 0 full of row-miss writes to one
       bank, and during a drain the real-time port accepts four 8-beat reads
       for channel 0. The first 16 requests take the reserve, and the other
       16 wait for entries and are not queued when the drain ends, so they
       are not among the reads urgent at the turn. The next drain starts
       once those have issued, before the first reads leave the queue, and
       the later reads see two drains where the budget counts one.
     - high
     - When the real-time port offers a request within budget at the turn,
       the next drain waits while it keeps offering, for at most
       DRAIN_CYCLES from the turn, and the reads that become urgent
       meanwhile count as urgent at the turn. A port at a high rate holds
       the writes back by at most that bound and the issue of those reads.
     - ``make top-p3rt-rt-two-drains``, ``make unit-sched`` (``drain_rt``)
   * - E4
     - Reset watermarks. Port 0 writes 23 blocks of channel 0 and reads back
       nine of them while the real-time port keeps urgent reads in the
       queue. The general ports hold their 32 entries, every read waits on
       its write and the writes stay below WR_HIGH, so no drain starts and
       no general request finds an entry. The specification bounds this
       only through URGENCY.QUEUE_WAIT (1,024 cycles at reset), and not at
       all with QUEUE_WAIT 0. The starvation bound does not count these
       cycles, because the queue has no entry for the port.
     - high
     - None built. At the reset watermarks the case needs nine waiting
       reads, and at WR_HIGH 32 one (E6). A drain that also starts when a
       general port within budget finds no entry and a write is free to
       issue would close it and E2 and E6 by rule, with an end stated so
       that it issues at least one write.
     - Not covered by a listed test. ``make top-p3rt-gen-stall-reserve``
       runs the form with 31 writes and one read.
   * - E5
     - The specification did not say when an entry leaves the queue, or
       whether reserved entries count as queue space in the starvation
       bound.
     - low
     - Both are stated in Quality of service.
     - Text only
   * - E6
     - Software writes the P4 reset watermarks (WR_HIGH 32, WR_LOW 8,
       DRAIN_MIN 24) on P3RT at RT_RESERVE 16. The watermark rule accepts
       them, because WR_HIGH may reach 48 - RT_RESERVE. E2 then returns
       unchanged, and E4 needs only one read that waits on a write.
     - high
     - None built. The drain rule proposed under E4 closes it. A watermark
       rule that keeps WR_HIGH at most 40 - RT_RESERVE on P3RT would close
       E2 at every setting but leave E4 at nine reads.
     - Not covered
   * - E7
     - At reduced ``DEPTH`` the specification gives the least RT_RESERVE as
       a third of ``DEPTH`` (5 at ``DEPTH`` 16, the GLS sizes), while the
       watermark rule and the ``PAGE`` row require 16. The reset value then
       breaks the rule as written, so a testbench from the specification
       cannot tell which ``PAGE`` and ``WATERMARK`` writes are refused.
     - medium
     - The watermark rule and the ``PAGE`` row now name the least
       RT_RESERVE of the build, a third of ``DEPTH`` and 16 at the default.
     - Text only
