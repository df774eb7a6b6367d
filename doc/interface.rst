Fayal-LPDDRC interface specification
====================================

Fayal-LPDDRC connects up to four AXI4 masters to two x16 LPDDR5-class
channels. Every AXI beat becomes one 32-byte request, which is admitted into
the 48-entry queue of the channel that owns its address and is issued to the
PHY as one BL16 burst. This note gives everything that is seen at the ports
and the registers. A testbench written from it alone must be able to check
the block.

We ship two variants over one core:

.. list-table::
   :header-rows: 1

   * - Variant
     - Top module
     - Ports
   * - P4
     - ``fy_lpddrc_p4``
     - four general read/write ports, 0 to 3
   * - P3RT
     - ``fy_lpddrc_p3rt``
     - general ports 0 and 1, read-only real-time port 2 (``rt_*``)

Both tops take the size parameters ``DEPTH``, ``MAX_READS``,
``ROB_BANK_SLOTS``, ``CMD_FIFO_DEPTH``, ``DATA_FIFO_DEPTH`` and
``READ_FIFO_DEPTH``, whose defaults (48, 64, 64, 16, 8 and 16) give the sizes
in this note. With other values the queue of each channel holds ``DEPTH``
entries and a port accepts up to ``MAX_READS`` reads at a time. While
``cclk_i`` is stopped, a general port then takes ``CMD_FIFO_DEPTH`` AR and AW
and ``DATA_FIFO_DEPTH`` W handshakes (fewer ARs when ``MAX_READS`` is
smaller), and the real-time port up to ``CMD_FIFO_DEPTH`` ARs. The register
rules and the performance figures are those of the defaults, so the
watermark rule counts 48 entries whatever ``DEPTH`` is. The least
``PAGE.RT_RESERVE`` of P3RT, which is also its reset value, is a third of
``DEPTH`` rounded down: 16 at the default.

Types named below (``phy_cmd_t``, ``phy_cmd_e``, ``phy_req_e``) come from the
package ``fy_pkg``, whose declarations are part of this specification.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Clock
     - Frequency
     - Domain
   * - ``cclk_i``
     - 320, 160 or 80 MHz at SP0, SP1, SP2 (5120, 2560, 1280 MT/s)
     - controller, both channels, PHY interface, handshakes
   * - ``aclk_i[p]``, ``rt_aclk_i``
     - 320 MHz
     - one AXI port each, asynchronous to every other clock
   * - ``pclk_i``
     - up to 100 MHz
     - APB registers, asynchronous to every other clock

Each clock has an active-low asynchronous reset (``cresetn_i``,
``aresetn_i[p]``, ``rt_aresetn_i``, ``presetn_i``), synchronized inside the
block on release. ``cclk_i`` may stop during a switch and in self-refresh, as
described under the clock generator handshake. Every number of cycles in this
note counts ``cclk_i`` cycles at the active set point unless it names another
clock.

Ports
-----

AXI ports
~~~~~~~~~

Each general port is a 256-bit AXI4 slave. The P4 top carries four of them as
arrays indexed by port (``s_awvalid_i[p]``, ``s_awaddr_i[p]`` and so on), the
P3RT top two. Signals that are not listed (LOCK, CACHE, PROT, QOS, REGION,
AWUSER, WUSER, BUSER, RUSER) are not present.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Notes
   * - ``s_awvalid_i``, ``s_awready_o``
     - in, out
     - 1
     -
   * - ``s_awid_i``
     - in
     - 6
     -
   * - ``s_awaddr_i``
     - in
     - 32
     - byte address
   * - ``s_awlen_i``
     - in
     - 8
     - beats minus one
   * - ``s_awsize_i``
     - in
     - 3
     - 0 to 5
   * - ``s_awburst_i``
     - in
     - 2
     - FIXED 0, INCR 1, WRAP 2
   * - ``s_wvalid_i``, ``s_wready_o``
     - in, out
     - 1
     -
   * - ``s_wdata_i``, ``s_wstrb_i``, ``s_wlast_i``
     - in
     - 256, 32, 1
     -
   * - ``s_bvalid_o``, ``s_bready_i``
     - out, in
     - 1
     -
   * - ``s_bid_o``, ``s_bresp_o``
     - out
     - 6, 2
     - OKAY 0, SLVERR 2
   * - ``s_arvalid_i``, ``s_arready_o``
     - in, out
     - 1
     -
   * - ``s_arid_i``, ``s_araddr_i``, ``s_arlen_i``, ``s_arsize_i``, ``s_arburst_i``
     - in
     - 6, 32, 8, 3, 2
     - as for AW
   * - ``s_rvalid_o``, ``s_rready_i``
     - out, in
     - 1
     -
   * - ``s_rid_o``, ``s_rdata_o``, ``s_rresp_o``, ``s_rlast_o``
     - out
     - 6, 256, 2, 1
     -

The P3RT real-time port has the AR and R signals only, named ``rt_ar*`` and
``rt_r*``, plus:

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Notes
   * - ``rt_aruser_i``
     - in
     - 8
     - deadline in units of 16 cycles, zero is none
   * - ``rt_level_i``
     - in
     - 8
     - buffer level of the real-time master, in ``rt_aclk_i``

The real-time port accepts an AR only while the beats it has accepted and not
yet returned, together with the new burst, stay within ``RT_LIMIT``. Its R
channel returns at most one beat per cycle, so this bounds the time a new read
waits behind reads already accepted. A burst longer than ``RT_LIMIT`` is accepted
once no beat of the port is outstanding.

APB
~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Notes
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     -
   * - ``paddr_i``
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - ``pstrb_i`` selects bytes, ``pprot_i`` is ignored
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - no wait states
   * - ``irq_o``
     - out
     - 1
     - level, in ``pclk_i``

PHY command and data
~~~~~~~~~~~~~~~~~~~~

All PHY signals are in ``cclk_i``. Index ``c`` is the channel.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Notes
   * - ``phy_cmd_o[c][0]``
     - out
     - ``phy_cmd_t``
     - row slot: every command but RD and WR
   * - ``phy_cmd_o[c][1]``
     - out
     - ``phy_cmd_t``
     - column slot: RD, WR or NOP only
   * - ``phy_wr_valid_o[c]``, ``phy_wr_data_o[c]``, ``phy_wr_strb_o[c]``
     - out
     - 1, 256, 32
     - write burst, one cycle after its WR
   * - ``phy_rd_valid_i[c]``, ``phy_rd_data_i[c]``, ``phy_rd_err_i[c]``
     - in
     - 1, 256, 1
     - read burst with error flag, in RD order

``phy_cmd_t`` has the fields ``cmd`` (``phy_cmd_e``), ``bg``, ``bank``,
``row``, ``col``, ``mr_addr`` and ``mr_data``. A slot whose ``cmd`` is
``CMD_NOP`` carries no command, and the other fields are then free.

.. list-table::
   :header-rows: 1

   * - ``cmd``
     - Code
     - Fields used
   * - ``CMD_NOP``
     - 0
     -
   * - ``CMD_ACT``
     - 1
     - bg, bank, row
   * - ``CMD_RD``, ``CMD_WR``
     - 2, 3
     - bg, bank, col
   * - ``CMD_PRE``
     - 4
     - bg, bank
   * - ``CMD_PREAB``
     - 5
     -
   * - ``CMD_REFPB``
     - 6
     - bg, bank
   * - ``CMD_REFAB``
     - 7
     -
   * - ``CMD_MRW``
     - 8
     - mr_addr, mr_data
   * - ``CMD_PDE``, ``CMD_PDX``
     - 9, 10
     - power-down entry and exit
   * - ``CMD_SRE``, ``CMD_SRX``
     - 11, 12
     - self-refresh entry and exit

Every burst is 32 bytes. The byte at offset ``k`` of ``phy_wr_data_o`` is
stored when bit ``k`` of ``phy_wr_strb_o`` is set. Write data is valid exactly
one cycle after the cycle that carries its WR. The PHY returns one read burst
per RD, in RD order, after a latency that the block does not need to know.
It returns no read burst for an RD issued before ``cresetn_i`` fell, because
its read path is reset with the controller. ``phy_rd_err_i`` marks a burst
whose data is wrong.

Handshakes
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Notes
   * - ``phy_req_o[c]``, ``phy_ack_i[c]``
     - out, in
     - four-phase, per channel
   * - ``phy_req_type_o``
     - out
     - ``PHY_REQ_INIT`` 0, ``PHY_REQ_FREQ`` 1
   * - ``phy_req_sp_o``
     - out
     - target set point
   * - ``clk_req_o``, ``clk_ack_i``
     - out, in
     - four-phase, to the clock generator
   * - ``clk_sp_o``
     - out
     - target set point
   * - ``clk_stop_o``
     - out
     - the request stops the clock instead of changing it
   * - ``wake_o``
     - out
     - asks the clock generator to run ``cclk_i``

Both handshakes are four-phase. A request rises only while its acknowledge is
low, and its data (type, set point, stop) is stable from the rise of the
request until the fall of the acknowledge. The acknowledges are synchronized
inside the block, so they may come from any clock.

A controller reset lowers ``phy_req_o`` and ``clk_req_o`` at once, and their
data may change while an acknowledge is still high. The PHY and the clock
generator end such a handshake by lowering the acknowledge. Initialization
starts only once both acknowledges are low.

A PHY request has two phases. The PHY raises ``phy_ack_i`` when it is ready
for the clock change (for ``PHY_REQ_INIT`` it has also reset the device). The
block then runs a complete clock generator handshake and lowers
``phy_req_o``. The PHY lowers ``phy_ack_i`` when it runs at the new rate, which
completes the change. The block always raises and lowers both channels'
requests together.

A clock generator request with ``clk_stop_o`` low changes ``cclk_i`` to the
target set point. The clock generator raises ``clk_ack_i`` once ``cclk_i``
runs at the new rate. A request with ``clk_stop_o`` high is made only in
self-refresh. The clock generator raises ``clk_ack_i`` and may then stop
``cclk_i``. It starts ``cclk_i`` again, at the same rate, while ``wake_o`` is
high, and the block then completes the handshake. ``wake_o`` is the OR of:

- a registered activity flag of every port front (any AXI valid, or any
  transaction not yet completed);
- a ``pclk_i`` flag that is set while a command or a configuration change
  written over APB has not yet been taken by the ``cclk_i`` side;
- a flag that is set asynchronously by ``cresetn_i`` low and cleared once the
  ``cclk_i`` side is out of reset;
- a flag of every port that is set while the reset of the port waits for
  ``cclk_i``. It rises within four ``aclk_i`` cycles of ``aresetn_i[p]`` or
  ``cresetn_i`` falling and falls once the ``cclk_i`` half of the port is in
  reset. It rises again when both resets have ended and falls once that half
  is out of reset;
- a ``cclk_i`` flag that is set while an exit command, a switch or a
  step-down waits in self-refresh after the SRE (see Power states).

A port reset while ``cclk_i`` is stopped therefore starts the clock, and a
port that stays in reset does not keep it running.

While ``cclk_i`` is stopped, a port keeps taking transfers into its crossing
FIFOs and lowers READY once they are full. A general port whose FIFOs are
empty when the clock stops therefore takes exactly 16 AR, 16 AW and 8 W
handshakes. The real-time port takes ARs until 16 are waiting or its
accepted beats reach ``RT_LIMIT``, whichever comes first. Once ``cclk_i`` runs
again, the waiting transfers are served as if they had arrived then.

Address map
-----------

The 32-bit AXI address covers 4 GB, 2 GB per channel, 16 banks in 4 bank
groups, 65,536 rows of 2 KB and 64 bursts per row.

.. list-table::
   :header-rows: 1

   * - Address bits
     - Field
   * - [4:0]
     - byte in the 32-byte burst
   * - [5]
     - column bit 0
   * - [7:6]
     - bank group
   * - [8]
     - channel
   * - [13:9]
     - column bits 5 to 1
   * - [15:14]
     - bank
   * - [31:16]
     - row

With ``CTRL.HASH_EN`` set, the bank is XORed with
``row[1:0]^row[5:4]^row[9:8]^row[13:12]`` and the bank group with
``row[3:2]^row[7:6]^row[11:10]^row[15:14]``. The channel bit is never hashed.
``HASH_EN`` must be set before traffic starts and not changed while any request
is in the block. The PHY ``col`` field carries the column in bursts, bits
[5:0] as above.

Transactions
------------

Requests
~~~~~~~~

Every AXI beat becomes one 32-byte request at the 32-byte block that holds the
beat's address. Beat addresses follow AXI4 for INCR, WRAP and FIXED bursts
and for every size from 1 to 32 bytes. A narrow or unaligned write beat writes
only the bytes that both its lane and ``WSTRB`` select. A read beat returns
the whole 32-byte block, so the lanes of a narrow beat carry the addressed
bytes. Bursts must not cross a 4 KB boundary, as AXI4 requires. The block does
not check this.

Each port accepts up to 64 read and 32 write transactions at a time, counted
from the address handshake to the last R beat or the B handshake. The port
accepts W beats only for bursts whose AW handshake has completed, so
``WREADY`` stays low while no accepted burst has beats left.

Regions
~~~~~~~

Each port has eight regions (base page, limit page, read and write
permission, enable, with 4 KB pages). A request passes when some enabled region
holds its address with the permission it needs. A request that fails never
reaches DRAM:

- a read beat returns ``SLVERR`` with zero data;
- a write beat is dropped, and the burst's B is ``SLVERR``.

The other beats of the burst are served normally, also when the failing beat
is in the middle of the burst. A write burst with at least one failing beat
still writes its passing beats.

Responses and ordering
~~~~~~~~~~~~~~~~~~~~~~

- B is sent once every beat of the burst has been admitted into a channel
  queue or dropped by a region check. B responses of a port leave in AW
  order.
- R beats of one ID leave in AR order. Beats of different IDs may interleave.
- ``RRESP`` and ``BRESP`` are ``OKAY`` or ``SLVERR``. ``RDATA`` is zero on
  every ``SLVERR`` beat.

Where requests meet on one 32-byte block, the outcome is:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - a write, then a read or write from any port whose address handshake
       follows the write's B handshake
     - the later request sees the write
   * - two writes of one port
     - they take effect in AW order, whatever their IDs
   * - a read and a write that overlap in time (the read's AR handshake
       precedes the write's B handshake)
     - the read returns the data before or after the write; the choice is
       free and may differ per beat, within the rule for beats of one read
       below
   * - two writes from different ports that overlap in time
     - they take effect in one of the two orders, each as a whole 32-byte
       request with its strobes; the order is free
   * - two reads
     - free to reorder; both return the same data unless a write meets them
   * - two reads of one ID to one block, or two beats of one read (a FIXED
       or WRAP burst) to one block
     - the later read or beat never returns data older than the earlier one
       returned
   * - a read that fails once at the PHY
     - it is issued again and returns the data it would have returned the
       first time, because no later write to its block can pass it
   * - a read that fails twice
     - the beat returns ``SLVERR`` with zero data
   * - a frequency switch in hold or drain mode
     - no request is lost, duplicated or reordered against the rules above

Frequency switch
----------------

The block moves both channels between SP0, SP1 and SP2 on a software command
(``CMD``) or on a step-down from the error policy. The sequence seen at the
PHY interface is, on both channels together:

1. Admission stops. The ports keep accepting into their buffers.
2. In drain mode (``CTRL.DRAIN_MODE``), the queues are served until empty. In
   hold mode, no further request is issued, and the queues keep their
   requests.
3. The block waits until no read is in flight. A read that fails here is
   retried before the switch in drain mode, and after it in hold mode.
4. The refresh credit is settled down to ``REFCFG.SETTLE`` with REFpb or REFab.
5. All banks are precharged (PREAB).
6. The MRW entries of the target table without the after flag are issued, each
   followed by its delay.
7. SRE. Then the PHY request (``PHY_REQ_FREQ``, target) to its acknowledge,
   the complete clock generator handshake to the target, and the fall of the
   PHY request to the fall of its acknowledge.
8. The target timing table becomes active, then SRX, tXSR of the target table,
   the MRW entries with the after flag, and admission opens.

A software command and an error step-down are served one at a time. A
step-down takes precedence over a pending software command for a higher rate.
A software switch to the step-down's target or lower is served instead, and
the step-down is then dropped. The target of a step-down is one set point
below the set point active when it was requested. It is also dropped when a
switch has reached that target before the step-down is served, so a step-down
never moves more than one set point below the rate at which its errors were
counted.

On the P3RT top, a switch first waits for the real-time master to fill its
buffer. After the target table has been copied and before admission stops,
the block waits until ``rt_level_i`` is at or above
``RT_PREFETCH.WATERMARK``, the real-time port is idle, or
``RT_PREFETCH.TIMEOUT`` cycles have passed. The port is idle while it has no
AXI read accepted and not yet completed and ``rt_arvalid_i`` is low, and also
while ``rt_aresetn_i`` holds it in reset. The level and the idle state reach
``cclk_i`` through synchronizers, so the wait sees them a few cycles late.
``STATUS.WM_TIMEOUT`` is cleared when a wait begins and set when a wait ends
on the timeout, so it reports the last switch. The wait is not part of the
switch overhead. Initialization and self-refresh entry do not wait.

Refresh credit across a switch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A switch from set point a to set point b settles the refresh credit of each
channel in step 4 to the level ``L``, where ``Na`` and ``Nb`` count the
refresh intervals that the programmed waits can span, each at the set point
where its waits run::

   L  = max(-8, min(REFCFG.SETTLE, 6 - Na - Nb))
   Na = ceil((W[a] + tRP[a] + sum_before(tMRW[a] + tMRD[a] + delay) + 3) / tREFIpb[a])
   Nb = ceil((tXSR[b] + sum_after(tMRW[b] + tMRD[b] + delay) + 3) / tREFIpb[b])

``W[a]`` is the longest of tRFCab, tRFCpb, tpbR2pbR, tRAS, tRTP, tWR and tXP
at a. The last refresh of the settle, the last column command or the PDX
that ended a power-down can hold back the PREAB or the SRE by that much. The
sums run over the valid entries of the copied MRW table of b without and with
the AFTER flag. As in the timing rules, a wait of 0 counts as 1, and so does
a tREFIpb of 0. An MRW delay counts as programmed, 0 as 0. tSR and the PHY
and clock generator handshakes fall in self-refresh, where no interval is
counted, and the partial interval at SRE counts as one. A self-refresh entry uses the same rule with a and b both the
active set point and no MRW entries.

The constant 3 is the number of cycles per phase that the sequence takes
beyond its programmed waits, and no cycles are added per MRW entry. We count
them from the sequencer states with the handshake latencies that this
specification already assumes: a channel takes an injected command in the
cycle in which its last wait ends, the refresh unit reports the level in the
cycle in which the credit reaches it, and the scheduler sees the refresh
request one cycle after the refresh unit raises it. A wait of ``t`` after a
command ends in the cycle that may issue the next one, so that cycle belongs
to the wait. Every sequencer state lasts at least one cycle.

Before the clock change, the window runs from the cycle that ends the settle
to the cycle of the SRE:

- The cycle that ends the settle is the last one in which the scheduler can
  issue a refresh of its own, because the injected PREAB blocks every other
  command from the next cycle on. It counts 1.
- The PREAB follows that cycle within ``W[a]``.
- The first MRW follows the PREAB in the next cycle, with no wait, and counts
  1.
- Each later MRW follows the one before by the longer of tMRW and its delay
  plus one cycle, which is at most ``tMRW + delay``.
- The SRE follows the last MRW by the longer of tMRD and its delay plus one
  cycle, and the PREAB by at least tRP.

This gives 2 cycles. After the clock change, the window runs from the cycle
of the SRX to the first cycle in which a refresh can be issued:

- The cycle of the SRX counts 1.
- The first MRW follows the SRX by tXSR, and each later one follows as above.
- Admission opens, and the refresh hold ends, in the last cycle of the last
  entry's delay, or in the cycle of the SRX when there is no entry.
- The refresh unit drops the hold in the next cycle, and the scheduler sees
  the refresh request one cycle later, so a refresh can be issued 2 cycles
  after admission opens. tMRD after the last MRW is part of the sum.

This gives 3 cycles, which is also taken for the window before the clock
change. The sequencer checks both windows in simulation against the cycles
it counts from the settle to the SRE and from the SRX to the refresh.

A switch is supported when ``Na + Nb`` is 14 or less. The credit of a channel
is then at most 7 when admission opens, so no more than eight refreshes are
owed at any time during or after the switch.

A switch beyond that bound is refused. The block computes ``Na`` and ``Nb``
after it has copied the target's tables, from the active timing table and the
target's timing and MRW tables, and before admission stops. A refused switch
issues no command and changes neither the set point, nor the clock, nor the
PHY request. It raises ``INT_STATUS.SWITCH_REFUSED``, which is enabled by bit
4 of ``INT_ENABLE`` and cleared by writing 1 to it, and sets
``STATUS.SWITCH_REFUSED``. ``STATUS.SWITCH_REFUSED`` stays set until the next
switch passes that check, and a reset of the controller also clears it. A
command to the active set point copies no table and leaves the bit as it is,
and so does a self-refresh entry. A refused switch raises no
``SWITCH_DONE``. A step-down of the error policy is checked in the same way
and reports a refusal with the same two bits. The step-down is then dropped,
and the next window over the error threshold requests it again.

Software can avoid a refusal by keeping every pair of set points it switches
between within the bound. The registers refuse a tXSR or tREFIpb write after
which a timing table has ``tXSR + 3`` greater than 7 times tREFIpb (see
Registers), which keeps ``Nb`` of a switch with no MRW entry after the clock
change at 7 or less. They also refuse a timing table write after which a
self-refresh entry at that set point would have ``Na`` above 7, so every
self-refresh entry is within the bound and none is refused.

Settling ends when both channels have reached L. From then until admission
opens, no refresh is pulled in and a postponed one is issued only when its
channel owes eight. With a supported switch that count is not reached, so no
REFpb is issued between the MRW entries.

Switch overhead
~~~~~~~~~~~~~~~

The switch overhead is counted from step 1 (in drain mode, from the cycle the
queues are empty) to the first RD or WR at the new set point. The programmed
waits (tRP, tRFCpb, tRFCab, tMRW, tMRD, the MRW delays, tSR, tXSR) and the
handshake latencies (request to acknowledge and its return, each at the block's
ports) are subtracted. The rest is at most 96 cycles.

Power states
------------

Power-down is entered per channel. Its idle count runs in every cycle in
which the channel's queue is empty, none of its reads is in flight, every
port is idle and no switch or self-refresh sequence is pending, and any other
cycle restarts it. A refresh neither restarts nor stops the count, and the
count goes on in power-down.

- When the count reaches ``PD_IDLE`` / 2 (rounded down) and a bank of the
  channel is open, the block issues one PREAB. Refreshes are pulled in only
  into closed banks without queued work, so the refreshes of banks left open
  are pulled in from this PREAB on.
- PDE is issued once the count has reached ``PD_IDLE``, all banks are closed
  and no refresh is due. A due refresh is one that has been postponed. Each
  refresh pulled in before the entry lengthens the stay by one tREFIpb, and
  no more than one refresh is owed when the channel leaves.
- A channel in power-down issues PDX when a request arrives, a refresh comes
  due or a sequence must start. The due refresh is issued after tXP, and PDE
  follows again as soon as no refresh is due, with no new ``PD_IDLE`` wait.

A request or a due refresh that arrives in the cycle of the PDE, or while
tCKE runs, does not cancel the PDE. The PDX then follows once tCKE has
passed. One that arrives in the cycle of the PDX or while tXP runs is served
after tXP, and the channel does not enter power-down again before it has been
served. After a request, ``PD_IDLE`` idle cycles must also pass again.

Self-refresh is entered for both channels on ``CMD`` (self-refresh entry) or
after ``SR_IDLE`` idle cycles. Admission stops, the queues drain, the refresh
credit is settled, and PREAB and SRE are issued. The settle level is that of
a switch from the active set point to itself with no MRW entry, which the
register rules keep within the bound. The block then asks the clock generator
to stop ``cclk_i`` (``clk_stop_o``). The request is made only
after the ``pclk_i`` side holds the current status word and every pending
interrupt event, so ``STATUS.SELF_REFRESH`` reads 1 and ``INT_STATUS`` is up
to date while ``cclk_i`` is stopped. Self-refresh is left
with SRX on ``CMD`` (self-refresh exit), on port activity, on a step-down or
on a switch command. An exit command, a switch or a step-down that reaches
the ``cclk_i`` side after the SRE keeps ``wake_o`` high until the clock stop
handshake is over, so a clock stopped at the acknowledge starts again and the
SRX follows. Admission then opens, and no command follows the SRX within tXSR.

A self-refresh entry is taken when the sequencer starts it, which is the
cycle in which admission stops. From then until its SRX has been issued, a
command counts as written in self-refresh:

- a self-refresh entry is refused.
- a self-refresh exit is accepted, except while the SRX is being issued,
  when it is refused and self-refresh ends anyway. An exit accepted before
  the SRE does not cancel the entry. The SRE is issued and the SRX follows
  it at once, with no clock stop, so ``STATUS.SELF_REFRESH`` reads 1 briefly
  or not at all.
- a switch is accepted and served after the SRX.

Before the entry is taken, an accepted entry command waits to be served (for
example behind a running switch), and every command written in that time is
refused. Once the SRX has been issued, an entry is accepted and an exit is
refused again. An exit written after ``STATUS.SELF_REFRESH`` reads 1 is
therefore accepted unless self-refresh is already ending or over.

If ``cclk_i`` keeps running, the block lowers ``clk_req_o`` once ``clk_ack_i``
is high and, once ``clk_ack_i`` has fallen, asks again, for as long as
self-refresh lasts.

When ``cclk_i`` runs again in self-refresh only because a port reset is
pending, the block completes the clock stop handshake and stays in
self-refresh until the reset handshake of that port is over. It then asks
for the clock stop again, with no SRX. An exit reason that arrives in that
time ends self-refresh as above.

Initialization
--------------

After ``cresetn_i`` is released and ``CTRL.INIT_EN`` is set, the block:

1. copies the table of ``CTRL.BOOT_SP``;
2. runs a PHY request with ``PHY_REQ_INIT`` and the boot set point, with a
   complete clock generator handshake to the boot set point inside it, as in
   step 7 of a switch (the PHY resets the device);
3. makes the boot table active and issues every valid MRW entry of it, after
   and before flags alike, in table order;
4. issues one REFab;
5. sets ``STATUS.INIT_DONE``. Requests are admitted while ``CTRL.ADMIT_EN`` is
   set.

DRAM content is undefined after initialization.

DRAM timing
-----------

Every timing parameter is a number of cycles at the set point of its table.
A rule "A to B, t" means that B may be issued ``t`` or more cycles after A,
counting A's cycle as zero. A value of 0 acts as 1.

When a set-point change or a stop of ``cclk_i`` falls between A and B,
``t`` is taken from the table of A's set point and converted to time at the
period of that set point, and B may be issued once that time has passed. The
cycles counted after the change do not apply. With the reset tables, a REFab
issued at SP2 allows an SRX at SP0 212.5 ns later (17 cycles of SP2).

.. list-table::
   :header-rows: 1

   * - Parameter
     - Rule
   * - tRCD
     - ACT to RD or WR, same bank
   * - tRP
     - PRE to ACT or REFpb, same bank; PREAB to any ACT, REFpb or REFab
   * - tRAS
     - ACT to PRE, same bank
   * - tRTP
     - RD to PRE, same bank
   * - tWR
     - WR to PRE, same bank
   * - tRRD
     - ACT to ACT, any two banks
   * - tFAW
     - at most four ACTs in any tFAW cycles
   * - tCCD_S, tCCD_L
     - RD or WR to RD or WR, different or same bank group
   * - tWTR
     - WR to RD, any banks
   * - tRTW
     - RD to WR, any banks
   * - tRFCpb
     - REFpb to ACT or REFpb of the same bank
   * - tpbR2pbR
     - REFpb to REFpb, different banks
   * - tRFCab
     - REFab to any command
   * - tMRW, tMRD
     - MRW to MRW, MRW to any other command
   * - tCKE, tXP
     - PDE to PDX, PDX to any command
   * - tSR, tXSR
     - SRE to SRX, SRX to any command
   * - tREFIpb
     - average interval between REFpb commands

Further rules:

- ACT needs a closed bank, RD, WR and PRE an open one, REFpb a closed one, and
  REFab and SRE all banks closed.
- PREAB counts as a PRE of every open bank for tRAS, tRTP and tWR. A PRE
  counts for tRP before a REFab, and a REFpb counts for tRFCpb before a
  REFab.
- A PRE or PREAB comes at least three cycles after the ACT of its bank, also
  when tRAS is programmed to 1 or 2.
- The two slots of one cycle never address the same bank. PREAB, REFab, MRW,
  PDE, PDX, SRE and SRX are issued only in a cycle with no column command.
- In power-down only PDX is issued, and in self-refresh only SRX (besides the
  handshakes).
- The block keeps a refresh credit per channel, from eight REFpb pulled in to
  eight postponed, and visits the banks in the fixed order 0 to 15 (index
  ``{bg, bank}``). A REFab counts as one full round. Settling uses REFab
  when three or more refreshes above the settle level are owed.
- The n-th per-bank refresh of a bank follows the (n-1)-th within
  33 tREFIpb of the active set point, in absolute time, with time in
  self-refresh not counted. A REFab refreshes every bank. The first refresh of
  each bank is counted from the REFab of initialization.
- While ``CTRL.REFRESH_EN`` is clear, no refresh is issued apart from the
  REFab of initialization, and the refresh rules do not apply. When it is set
  again, the per-bank order starts at bank 0 with no refresh owed, and the
  deadlines count from then.

Error policy
------------

Each channel counts PHY read errors (``phy_rd_err_i``) in fixed windows of
``ERRCFG_WINDOW`` cycles, each flag once. When the count in a window exceeds
``ERRCFG_THRESH``, the block raises ``INT_STATUS.STEP_DOWN`` once for that
window. With ``CTRL.AUTO_STEP_DOWN`` set and the active set point above SP2,
it also switches down one set point. At SP2 it sets ``STATUS.ERR_AT_FLOOR``,
whether or not ``CTRL.AUTO_STEP_DOWN`` is set.

The event is raised for every window over the threshold, also when several
such windows follow each other, at SP2 and with ``CTRL.AUTO_STEP_DOWN``
clear. ``STATUS.ERR_AT_FLOOR`` is cleared at the end of a window at or below
the threshold. The windows of the two channels run in step, and each channel
raises its own event, so one window over the threshold on both channels can
set ``INT_STATUS.STEP_DOWN`` twice before software clears it.

Quality of service
------------------

Each channel admits at most one request per cycle. A token bucket per port
holds up to ``QOS_BURST`` tokens and gains ``QOS_RATE`` tokens per cycle
(8.8 fixed point). Each admission costs one token, so a port admitted on both
channels in one cycle pays two. A port is within budget in a cycle when its
bucket holds one token or more at the start of that cycle. The real-time port
of P3RT has a bucket of its own, programmed through its ``QOS_RATE`` and
``QOS_BURST`` (0x200 and 0x204), and is within budget by the same rule.
Admission follows this precedence on each channel:

1. a port whose request has waited ``STARVE_BOUND`` cycles;
2. the real-time port of P3RT while it is within budget, whatever the
   deadline of its request;
3. general ports within budget, shared by weighted deficit in proportion to
   ``QOS_WEIGHT``, whatever their deadlines;
4. ports over budget, only in cycles in which no port within budget has a
   request for that channel, whether or not the queue has an entry for it,
   and only while the queue keeps its over-budget margin free.

A deadline never changes the order of admission, and urgency never lifts a
port over budget. A real-time request over budget is admitted under rule 4,
or under rule 1 once it has waited the port's own ``STARVE_BOUND`` (0x20C).

A port can use a slot when it has a request for that channel and the queue of
the channel has an entry for it. Each queue keeps a reserve for the real-time
port of ``PAGE.RT_RESERVE`` entries less the entries that port holds in the
queue, whether admitted within or over budget, and never less than zero. A
read leaves the queue when its data has come back without a PHY error or
from its retry, and a write at its column command. A general port has an
entry only while more entries are free than the reserve, and the real-time
port while one is free. On P3RT the reserve is at least 16 entries, which
hold every request of a 16-beat read on one channel, and the reset
watermarks leave the general ports a quarter of their 32 entries for reads
when writes reach WR_HIGH. Under rule 4 a port needs the over-budget margin of
12 entries (a quarter of the queue) free
beyond that, so idle slots go to ports over budget only while a port within
budget that asks next still finds an entry. Rules 1 to 3 do not look at the
margin. A request granted in the cycle before already counts as taking an
entry, and a real-time entry counts against the reserve from the second
cycle after its grant. A port within budget that waits for an entry keeps
the slots from the ports over budget
(rule 1 aside), so the entries that leave collect until it fits. A real-time
request over budget can take a reserved entry only in a cycle in which no
general port within budget has a request for the channel.

The bucket is empty after reset and never falls below minus two tokens, so
idle slots used while over budget build no lasting debt. A weight or a
starvation bound of zero acts as one. A request is admitted within
``STARVE_BOUND`` plus 3 of the cycles in which the queue of its channel had
an entry for the port and admission was open. A change of a QoS register
takes effect one cycle after it reaches the controller clock.

At SP0 and outside switch windows, a real-time read of up to 16 beats
completes within 300 cycles, from its AR handshake to its last R beat, while
the real-time port stays within budget. Let ``L`` be the larger of
``RT_LIMIT`` and the longest read of the port. The port stays within budget
when its bucket is full at the start (no admission for ``QOS_BURST`` /
``QOS_RATE`` cycles) and, in every interval of ``n`` cycles, the beats of the
reads it accepts number at most ``QOS_BURST - L + QOS_RATE * (n - 1)``.

The latency budget of such a read is 117 cycles plus one per beat after the
first, plus one write drain at ``WATERMARK.DRAIN_CYCLES`` and the two
turnarounds around it, each of tRTW or tWTR plus two cycles for the change of
direction. With the reset values at SP0 (``DRAIN_CYCLES`` 64, tRTW 4, tWTR 8)
a 16-beat read has a budget of 212 cycles. A ``DRAIN_CYCLES`` above 152 can
break the 300-cycle limit.

A read admitted while the port is over budget has no latency bound beyond
the starvation bound above. Budget is decided per 32-byte request, so a
real-time read can be admitted partly within and partly over budget. Such a
read, and every later read of its ID (which waits for it in the reorder
buffer), is outside the 300-cycle limit.

Urgency comes in two classes. A real-time read admitted within budget is
urgent from its admission until it leaves the queue, and a queued read that
has waited ``URGENCY.QUEUE_WAIT`` cycles becomes urgent. Both are forcing. An
entry whose deadline has fewer than ``URGENCY.THRESH`` units left is urgent
by deadline. Urgency passes to every older queued entry that the urgent entry
must wait for (a write to the same address, for example), one level per
cycle, and a forcing entry passes on forcing urgency. A write of a port over
budget that blocks an urgent read is therefore issued ahead of older writes.

An urgent entry is served ahead of the other entries of its direction, both
for column commands and for the misses that get a row command. A forcing
entry is also served ahead of row hits that are not urgent. It closes a row
that holds such hits of other entries unless another entry owns the row, the
row opened for it stays open until its column command, and its row can be
opened while the channel serves the other direction. An entry urgent by
deadline closes a row only when no hit of another entry waits there or
through the ``HIT_CAP`` limit on a streak of hits, and its row is opened only
while the channel serves its own direction. This keeps the deadlines of
saturating ports from closing the rows of a port within budget. Both classes
count as urgent reads in the drain rules below.

Writes are drained when their count in the queue reaches
``WATERMARK.WR_HIGH`` and one of them is free to issue, whether or not urgent
reads wait. The drain ends when the count falls to ``WR_LOW`` or no write is
free to issue. While an urgent read waits, it also ends once ``DRAIN_MIN``
writes have been issued in the drain or the drain has lasted
``DRAIN_CYCLES`` cycles, whichever comes first. At the reset values
``DRAIN_MIN`` equals ``WR_HIGH - WR_LOW``, so urgent reads end a drain only
through the cycle limit, which bounds their wait, while a writer that
saturates the queue still moves its whole span per drain. Within a drain
only writes take column commands, and a row is opened for a forcing read only
in a bank that holds no write free to issue. After a drain that urgent reads
ended, the channel serves reads until every read that was urgent at the turn
has been issued, and only then can the next drain start.

On P3RT, requests of the real-time port that still wait for an entry or for
their admission at the turn are not yet queued. If the port offers a request
within budget for the channel at the turn or in the cycle before it, no
drain starts while it keeps offering one, and every read that becomes urgent
in that time counts as urgent at the turn. A single cycle without an offer
does not end this. It ends at the latest ``DRAIN_CYCLES`` cycles after the
turn, so a real-time port at a high rate holds the next drain back by at
most ``DRAIN_CYCLES`` cycles plus the time to issue the reads counted by
then.

A write that has been free to issue for ``URGENCY.QUEUE_WAIT``
cycles turns the channel to writes until one write is issued or a row opened
for a forcing read waits for its column command. A row opened for a forcing
entry stays open until that entry's column command, unless a refresh at its
postpone limit needs the bank. With
``QUEUE_WAIT`` at zero neither bound applies. The deadline of a request comes from ``PORT_DEADLINE`` on a general port
and from ``rt_aruser_i`` on the real-time port, in units of 16 cycles from
admission, zero meaning none. It acts only in the queue. On the real-time
port it changes the service of no read, because a read admitted within
budget is urgent already and one admitted over budget enters without a
deadline.

The arbiter hands the queue, with each admitted request, whether its port was
within budget in the cycle of the grant. Only a request admitted within
budget keeps its deadline. A request admitted over budget (rule 4, or rule 1
while over budget) enters the queue without one, so a read is then bounded by
``URGENCY.QUEUE_WAIT`` alone. Inheritance does not depend on the budget, and a
write admitted over budget still takes urgency from a read that waits on it.

Resets of one domain
--------------------

.. list-table::
   :header-rows: 1

   * - Reset alone
     - Effect
   * - ``aresetn_i[p]``
     - The port drops requests not yet admitted, waits until none of its
       reads is in flight and discards their data. Admitted writes complete to
       DRAM, so a write burst interrupted by the reset may be written in part.
       A request of the port can still be admitted for four ``aclk_i`` cycles
       and then four ``cclk_i`` cycles after ``aresetn_i[p]`` falls, and at
       most one more on each channel after that. While admission is closed
       that last request waits, and the port stays in reset until admission
       opens. Every AXI ``READY`` of the port stays low until both halves of
       the port are out of reset. A port reset that overlaps a controller
       reset, or begins and ends inside one, also completes. Other ports are
       not affected.
   * - ``cresetn_i``
     - The queues are lost and the device is initialized again, so DRAM
       content is undefined. Each port completes every accepted transaction
       with ``SLVERR``: remaining R beats with zero data, and B after the
       remaining W beats of the burst have been accepted and discarded. No
       request queued before the reset is admitted after it. An address can
       still be accepted in the window after ``cresetn_i`` falls (below)
       and is answered in the same way. From then on ``AWREADY`` and
       ``ARREADY`` stay low until initialization ends. An R beat or B
       response that the port presents for the first time in the window
       is delivered as it was (``OKAY`` with its data) and held until the
       master accepts it, and every response the port presents for the
       first time later is ``SLVERR``. A response that the controller side
       hands to the port in the ``cclk_i`` edge where ``cresetn_i`` falls
       can be torn, and is never delivered.
   * - ``presetn_i``
     - Registers return to their reset values, which closes admission. The
       block keeps refreshing with its active timing, so DRAM content
       survives. A switch that has not yet copied its table is dropped, and
       one that has runs to its end. Traffic resumes when software sets
       ``CTRL.ADMIT_EN`` again. Every STATUS field but CMD_PENDING reads
       zero until the first status copy after the release of ``presetn_i``
       arrives, within 11 ``pclk_i`` plus 10 running ``cclk_i`` cycles.
       From then on STATUS shows the state of the controller, which an APB
       reset does not change (INIT_DONE stays set, CUR_SP is the running set
       point).

The port hears of a controller reset through a two-stage synchronizer in
``aclk_i``, and ``AWREADY`` and ``ARREADY`` fall once it has resolved. The
window is counted in ``aclk_i`` edges from the fall of ``cresetn_i``, and
its length depends on how the first stage of that synchronizer resolves:

.. list-table::
   :header-rows: 1

   * - Reset notice
     - Edges that can accept an AR or AW
   * - Nominal, two ``aclk_i`` cycles
     - first and second
   * - One cycle late (metastable first stage)
     - first, second and third

An address accepted in the window never reaches the controller. A read gets
ARLEN + 1 R beats with ``SLVERR``, zero data, its ARID and RLAST on the last
beat. A write gets exactly one B with ``SLVERR`` and its AWID, after its W
beats have been accepted and discarded. These responses do not wait for the
reset to end. An address presented in the window but not accepted stays
presented, and is accepted and served as usual once initialization ends.

Apart from this window, no port accepts a transfer while the logic behind it
is in reset.

Registers
---------

Registers are 32 bits wide. Reads of an address not listed return zero with
``PSLVERR``, and writes to it are ignored with ``PSLVERR``. Writes to
read-only fields are ignored, and bits that no field holds read as zero and
ignore writes, all without ``PSLVERR``. A write to the timing or MRW table of
a set point is refused with ``PSLVERR`` while that table is locked by a switch
or initialization, or when it belongs to the active set point after
``STATUS.INIT_DONE``. Five more writes are refused with ``PSLVERR`` and leave
every register as it was:

- a ``CTRL`` write with BOOT_SP 3, because only SP0 to SP2 exist.
- a ``REFCFG`` write with SETTLE outside -8 to +6 (7 to 23 as written).
- a write to tXSR or tREFIpb of a timing table after which that table has
  tXSR + 3 greater than 7 times tREFIpb, with a tXSR of 0 taken as 1. A
  tREFIpb of 0 is therefore always refused.
- a write to a timing table after which that table has W + tRP + 3 greater
  than 7 times tREFIpb, where W is the longest of tRFCab, tRFCpb, tpbR2pbR,
  tRAS, tRTP, tWR and tXP and a wait of 0 is taken as 1 (the self-refresh
  entry rule).
- a ``WATERMARK`` or ``PAGE`` write after which any one of WR_LOW < WR_HIGH
  <= 48 - RT_RESERVE, 1 <= DRAIN_MIN <= WR_HIGH - WR_LOW, DRAIN_CYCLES > 0
  and, on P3RT, RT_RESERVE >= DEPTH / 3 (16 at the default) no longer holds, with the fields taken
  after the byte strobes are applied (the watermark rule).

``INT_STATUS.CMD_REFUSED`` is set for every ``CMD`` write that is not carried
out. That is a write refused with ``PSLVERR`` because CMD_PENDING is set, and
a command that the sequencer drops: a switch or self-refresh entry before
``STATUS.INIT_DONE``, a command while another waits to be served, a
self-refresh entry in self-refresh, a self-refresh exit outside self-refresh
or while its SRX is being issued, and a switch to SP 3. The window in which a
command counts as written in self-refresh is given under Power states. A ``CMD`` write with OP 0 or with ``PSTRB[0]`` low is
ignored, with neither ``PSLVERR`` nor CMD_REFUSED.

A write to a configuration register (every RW register but INT_ENABLE,
RT_LIMIT, COUNTER_CTRL and the tables) reaches ``cclk_i`` within 8 ``pclk_i``
plus 12 ``cclk_i`` cycles after its access phase, and an RT_LIMIT write
reaches ``rt_aclk_i`` within 8 ``pclk_i`` plus 12 ``rt_aclk_i`` cycles. A unit
that registers a setting uses it one cycle later. STATUS, ERR_COUNT,
ERR_TOTAL0, ERR_TOTAL1, INT_STATUS and ``irq_o`` show an event of the
controller within 9 ``cclk_i`` plus 13 ``pclk_i`` cycles of the ``cclk_i``
cycle in which it happens. A counter snapshot takes the counts of each port at
one edge of the port's clock within 8 ``pclk_i`` plus 14 ``aclk_i`` cycles
after the access phase of the COUNTER_CTRL write, counting the handshakes made
two or more ``aclk_i`` cycles before that edge and no later one, and BUSY
falls within 13 ``pclk_i`` plus 14 ``aclk_i`` cycles. These are upper bounds
outside resets. They allow every synchronizer to resolve one cycle late, and
cycles in which a clock is stopped do not count. Regions are checked for each
beat as the burst is split in ``cclk_i``, so a region write under traffic
applies per beat, and one burst may meet both settings.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - CTRL
     - RW
     - [0] ADMIT_EN (0), [1] HASH_EN (0), [2] DRAIN_MODE (0), [3]
       AUTO_STEP_DOWN (0), [4] REFRESH_EN (1), [5] INIT_EN (0), [9:8] BOOT_SP
       (0). Refused with ``PSLVERR`` with BOOT_SP 3
   * - 0x004
     - STATUS
     - RO
     - [1:0] CUR_SP, [2] INIT_DONE, [3] SWITCH_BUSY, [4] SELF_REFRESH, [6:5]
       POWER_DOWN per channel, [7] WM_TIMEOUT, [8] ERR_AT_FLOOR, [9]
       CMD_PENDING, [10] SWITCH_REFUSED. SWITCH_BUSY is set from the table
       copy of a switch or step-down to its end or its refusal
   * - 0x008
     - CMD
     - WO
     - [1:0] OP (1 switch, 2 self-refresh entry, 3 self-refresh exit), [5:4] SP.
       Reads as zero. Refused with ``PSLVERR`` while CMD_PENDING is set
   * - 0x00C
     - INT_STATUS
     - W1C
     - [0] SWITCH_DONE, [1] STEP_DOWN, [2] INIT_DONE, [3] CMD_REFUSED, [4]
       SWITCH_REFUSED (0). SWITCH_DONE is raised when a switch has ended
       (admission open at the new set point), for a software switch and a
       step-down alike, and at once for a command to the active set point,
       which issues nothing. A step-down that is carried out therefore
       raises both STEP_DOWN and SWITCH_DONE. INIT_DONE is raised when
       initialization has ended. An event that meets a clear of its bit
       leaves the bit set
   * - 0x010
     - INT_ENABLE
     - RW
     - same bits (0). ``irq_o`` is the OR of the enabled status bits
   * - 0x014
     - WATERMARK
     - RW
     - [5:0] WR_HIGH (32 on P4, 24 on P3RT), [13:8] WR_LOW (8), [21:16]
       DRAIN_MIN, writes (24 on P4, 16 on P3RT), [31:24] DRAIN_CYCLES (64).
       Refused with ``PSLVERR`` outside the watermark rule
   * - 0x018
     - URGENCY
     - RW
     - [7:0] THRESH (4), [31:16] QUEUE_WAIT, cycles, zero none (1024)
   * - 0x01C
     - PAGE
     - RW
     - [7:0] IDLE_CLOSE, cycles, zero never (0), [13:8] RT_RESERVE (0 on
       P4, a third of ``DEPTH`` on P3RT: 16). On P4 it reserves nothing and counts only in the
       watermark rule; on P3RT it is never below a third of ``DEPTH``.
       Refused with ``PSLVERR`` outside the watermark rule. With IDLE_CLOSE
       non-zero, an open row whose bank has no queued request is precharged
       once IDLE_CLOSE cycles have passed since its ACT or last column
       command
   * - 0x020
     - REFCFG
     - RW
     - [4:0] SETTLE, two's complement credit, -8 to +6 (0)
   * - 0x024
     - ERRCFG_WINDOW
     - RW
     - [23:0] WINDOW (65536)
   * - 0x028
     - ERRCFG_THRESH
     - RW
     - [15:0] THRESH (16)
   * - 0x02C
     - PD_IDLE
     - RW
     - [15:0] cycles, zero never (0)
   * - 0x030
     - SR_IDLE
     - RW
     - [23:0] cycles, zero never (0)
   * - 0x034
     - RT_PREFETCH
     - RW
     - [7:0] WATERMARK (0), [31:16] TIMEOUT, cycles (4096)
   * - 0x038
     - ERR_COUNT
     - RO
     - [15:0] channel 0, [31:16] channel 1, errors in the current window
   * - 0x03C
     - RT_LIMIT
     - RW
     - [8:0] beats the real-time port may have accepted and not yet
       returned (160)
   * - 0x040
     - COUNTER_CTRL
     - RW
     - [0] SNAPSHOT, write 1 to copy every port's counters into its counter
       registers, reads 0, ignored while BUSY, [1] CLEAR, the snapshot also
       clears the counters (0), [31] BUSY, RO, a snapshot has not yet arrived
       from every port. A port in reset answers with zeros
   * - 0x044
     - ERR_TOTAL0
     - RO
     - [31:0] read errors of channel 0 since controller reset
   * - 0x048
     - ERR_TOTAL1
     - RO
     - [31:0] read errors of channel 1 since controller reset

Per port ``p`` (0 to 3) at ``0x100 + 0x80 * p``. The registers of a port that
the variant does not have read as zero and ignore writes without ``PSLVERR``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (reset value)
   * - +0x00
     - QOS_RATE
     - RW
     - [15:0] tokens per cycle, 8.8 fixed point (0x0100)
   * - +0x04
     - QOS_BURST
     - RW
     - [15:0] tokens (64)
   * - +0x08
     - QOS_WEIGHT
     - RW
     - [7:0] WEIGHT (1), [13:8] HIT_CAP, row hits in a streak (16)
   * - +0x0C
     - STARVE_BOUND
     - RW
     - [15:0] cycles (256)
   * - +0x10
     - PORT_DEADLINE
     - RW
     - [7:0] units of 16 cycles, zero none (0)
   * - +0x20, +0x24
     - RD_BYTES_LO, HI
     - RO
     - bytes of R beats handshaken, 64 bits, at the last snapshot
   * - +0x28, +0x2C
     - WR_BYTES_LO, HI
     - RO
     - bytes of W beats handshaken, 64 bits, at the last snapshot
   * - +0x30
     - LAT_SUM
     - RO
     - [31:0] sum of read latencies in ``aclk`` cycles, saturating
   * - +0x34
     - LAT_MAX
     - RO
     - [15:0] largest read latency in ``aclk`` cycles, saturates at 0xFFFF
   * - +0x38
     - LAT_COUNT
     - RO
     - [31:0] reads counted
   * - +0x40 + 8n
     - REGION_BASE n
     - RW
     - [19:0] BASE page, [28] ENABLE, [29] READ, [30] WRITE (region 0: 0
       with ENABLE, READ and WRITE set; others 0)
   * - +0x44 + 8n
     - REGION_LIMIT n
     - RW
     - [19:0] LIMIT page, inclusive (region 0: 0xFFFFF; others 0)

The counters of a port run in its own ``aclk`` and are not reset by a
controller or APB reset. A beat counts ``2^AxSIZE`` bytes. A read's latency
runs from its AR handshake to the handshake of its last R beat. The counter
registers hold the values of the last snapshot, which is taken for every port
at once from the point of view of each port's clock.

Timing tables at ``0x400 + 0x80 * sp`` for SP0 to SP2, one parameter per
register in bits [7:0] (tREFIpb in [11:0]):

.. list-table::
   :header-rows: 1

   * - Offset
     - Parameter
     - SP0
     - SP1
     - SP2
   * - +0x00
     - tRCD
     - 6
     - 3
     - 2
   * - +0x04
     - tRP
     - 6
     - 3
     - 2
   * - +0x08
     - tRAS
     - 14
     - 7
     - 4
   * - +0x0C
     - tRTP
     - 3
     - 2
     - 1
   * - +0x10
     - tWR
     - 14
     - 7
     - 4
   * - +0x14
     - tRRD
     - 2
     - 1
     - 1
   * - +0x18
     - tFAW
     - 7
     - 4
     - 2
   * - +0x1C
     - tCCD_S
     - 1
     - 1
     - 1
   * - +0x20
     - tCCD_L
     - 2
     - 1
     - 1
   * - +0x24
     - tWTR
     - 8
     - 4
     - 2
   * - +0x28
     - tRTW
     - 4
     - 3
     - 2
   * - +0x2C
     - tRFCpb
     - 29
     - 15
     - 8
   * - +0x30
     - tRFCab
     - 68
     - 34
     - 17
   * - +0x34
     - tpbR2pbR
     - 29
     - 15
     - 8
   * - +0x38
     - tMRW
     - 4
     - 2
     - 1
   * - +0x3C
     - tMRD
     - 5
     - 3
     - 2
   * - +0x40
     - tXP
     - 3
     - 2
     - 1
   * - +0x44
     - tCKE
     - 3
     - 2
     - 1
   * - +0x48
     - tXSR
     - 70
     - 35
     - 18
   * - +0x4C
     - tSR
     - 5
     - 3
     - 2
   * - +0x50
     - tREFIpb
     - 78
     - 39
     - 19

MRW tables at ``0x600 + 0x40 * sp``, eight entries of one register each at
``+4 * n``: [7:0] MR address, [15:8] MR value, [23:16] delay in cycles after
the command, [30] AFTER (issued after the clock change), [31] VALID. The reset
value is 0. The block gives the entries no meaning of its own.
