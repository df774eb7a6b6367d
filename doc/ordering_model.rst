Ordering models
===============

We keep two Murphi models of request ordering in ``model/`` and check them
with Rumur. The message model follows transactions from two AXI ports through
one channel queue, the PHY and the ROB, and checks what a master can observe.
The pipeline model follows the channel queue cycle by cycle and checks the
dependency tables and the same-cycle cases that the message model folds into
single steps. Both are kept small, at a size where requests to one address
collide in each pairing of kinds that the rules tell apart, and both finish
inside the five-minute limit on one core.

Message model
-------------

``model/ordering_messages.m`` contains:

- two masters and their ports. Port 0 issues reads and writes, port 1 issues
  writes only, and each port issues two transactions. Every transaction is one
  32-byte request to one of two addresses, and a read uses one of two IDs.
- a port with in-order AW and AR queues toward admission, a B queue in AW
  order, and a ROB of two slots (its bank for the modelled channel) with a
  list of slots per ID.
- one channel queue of three entries with a dependency vector per entry, the
  WDB, the tag FIFO (entry, port, slot, attempt), a PHY that returns reads in
  command order, and the memory.
- one frequency switch, in drain or hold mode, which may start in any state.

Every step is one message: AW or AR accepted, request admitted, B to the
master, column command, read return, R to the master, switch start and clock
change. A message that its receiver does not expect stops the run with an
error statement (B or R with nothing outstanding, B out of AW order, R out of
order within its ID, a return with no tag, a tag naming an entry that is not
waiting for data, a stale attempt, or data for a ROB slot that is not waiting).

Every attempt of a read may fail, so a read fails at most twice. The first
failure re-arms the entry and the second writes SLVERR to the ROB. The model
holds 1,346,228 states.

The model checks:

- the queue-order, AXI and ID-coherence data rules given below, on every R
  with OKAY.
- R order within an ID and B order per port, against the master's own list of
  outstanding transactions.
- nothing lost or duplicated: every response must match an outstanding
  transaction, and the liveness property requires that every state can reach
  the state in which all four transactions are complete.
- deadlock freedom: Rumur's check for a state with no enabled rule (the model
  ends in an idle rule once all work is done), plus the invariant that while
  work remains some rule that moves accepted work is enabled. New requests and
  a switch start do not count as such a rule.
- that a B is only given for a write already in the queue, that an entry
  waits only on valid entries, and that the tag FIFO and the PHY hold the same
  number of reads.

Covers make the run fail unless the model reaches each of these: a read
re-armed, a retry pending behind a later write to its address, a read retried
while a drain-mode switch waits, a failed read held across a hold-mode clock
change, admission waiting for a free entry, a B given while its write still
waits in the queue, a later read of an ID filled ahead of an earlier one, and
SLVERR after two failures.

The model leaves out:

- the second channel, bursts of more than one request, and region checks. Beat
  interleaving within a burst and a B that waits for requests in both channels
  are not exercised.
- reads on port 1, and IDs on writes. B follows AW order whatever the ID.
- a full ROB. With two slots and two reads the AR never waits for a slot.
- the choice of entry and slot. Admission takes the highest free entry and the
  AR the highest free slot.
- scheduler priority, DRAM timing, refresh and power-down. Any eligible entry
  may be picked.
- write data in flight at the clock change. A write reaches memory at its
  column command.

Pipeline model
--------------

``model/ordering_pipeline.m`` has one rule per clock cycle. In a cycle it can
admit one request (read or write, to one of two addresses) into any free
entry, pick one eligible entry for its column command, and take one read
return, good or bad, from the PHY. Requests may arrive in every cycle without
end, and the PHY returns reads in command order at least one cycle after the
command.

It holds these tables for a queue of four entries: entry valid, write, address,
issued and retried bits, the dependency matrix, the age matrix, the WDB, the
tag FIFO (entry, attempt), the PHY read FIFO and the last WR picks. Entries and
addresses are symmetric, so Rumur checks one representative of each
permutation. Data is kept as a version counted from the memory contents of
its address, which keeps the state finite with unbounded traffic.

Within a cycle the model applies only the two bypasses of the design: an entry
with a leave event in the cycle is not matched by that cycle's admission, and
the WDB is read in the cycle the WR is picked. The dependency vectors, the
eligibility and the free list are otherwise registered. The model holds 22,122
states.

The model checks:

- no entry waits on a freed entry, and no entry waits on an entry younger than
  itself. The second property is what fails when a freed entry is reused in
  the next cycle.
- no cycle of dependencies, found by a transitive closure over the dependency
  matrix.
- every entry can leave: while the queue is not empty some entry is eligible
  or a read is in flight, no state has only idle cycles (stuttering deadlock),
  and the liveness property requires that every state can reach an empty
  queue.
- read data order: a good return carries the latest write to its address
  admitted before the read, writes to one address reach memory in admission
  order, and a write never reaches memory while an older read of its address
  is still in the queue.
- one tag per read in flight, and a tag always names an issued read with the
  same attempt.
- the WDB row of a picked WR is not written again before it is read. With
  the read in the pick cycle this holds by construction, and the check is
  there for the copies that read the row later.

Covers require admission while a write to its address leaves, an entry reused
in the cycle after its WR pick, a write that reuses the entry its last write to
the same address left while a read admitted beside that leave still waits, a
full queue, a read re-armed, a write admitted behind a read waiting for its
retry, and a retry issued while a later write to its address waits.

The model leaves out the ports, the ROB and the switch. The tag carries no
port or slot. The data path after the WDB read is not modelled, so memory is
written at the WR pick. A queue of five entries did not finish inside the
limit in a run by hand, so the checked size stays at four.

Data rules
----------

We check three rules on every read that returns OKAY. They are stated over the
queue order of writes, which is the order in which writes to one address are
admitted to the channel queue.

- Queue order (exact): the read returns the latest write to its address
  admitted before the read, or the reset contents if there is none.
- AXI: let W be the writes to the read's address whose B was given before the
  AR was accepted. The read returns the latest write of W in queue order, or a
  write to its address that follows it in queue order. It returns the reset
  contents only if W is empty.
- ID coherence: two reads of one ID to one address never return an older
  write after a newer one.

The queue-order rule implies the other two when B is given only after the
write is admitted and the reads of one ID reach the queue in AR order. The AXI rule alone does not require the retry rule (see the
case of a retry seen by ID order below), so the specification should state
the ID-coherence rule.

Results
-------

Both figures were measured by ``make -C model`` with one verifier thread.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Wall time
     - Result
   * - ``ordering_messages``
     - 1,346,228
     - 4,874,388
     - 84 s
     - no error, all covers hit
   * - ``ordering_pipeline``
     - 22,122
     - 174,584
     - 13 s
     - no error, all covers hit

With every rule on, neither model found a counterexample.

Rules the specification must state
----------------------------------

The models could not be written without deciding the following. Each is a
rule that the specification must state.

#. A dependency vector is written only at admission. After that its bits are
   only cleared.
#. Admission matches the entries valid at the start of the cycle, except those
   with a leave event in that cycle.
#. An entry freed in cycle t can be allocated from cycle t+1. Allocation uses
   the registered valid bits.
#. An entry whose last dependency leaves in cycle t is eligible from cycle
   t+1. There is no other same-cycle bypass.
#. The leave events are a write's WR command, a read's good return, and a
   read's second failed return. A first failed return is no leave event, and
   the read keeps its entry, age and the bits that later entries hold on it.
#. A re-armed read can be picked from the cycle after its failed return. Its
   tag carries attempt 1, which makes a second failure final. An assertion
   should check that a tag's attempt matches the entry's retried bit.
#. Every attempt of a read may fail, so a read fails at most twice. The second
   failure returns SLVERR in the read's ROB slot.
#. The PHY gives exactly one return per RD, in RD order. The tag FIFO holds at
   least as many tags as the queue has entries.
#. Within a channel the DRAM applies writes and serves reads in column command
   order.
#. Admission is closed from the start of a switch until issuing resumes. The
   clock changes only when the tag FIFO is empty, in both modes, and in drain
   mode only when the queue is empty as well. The retried bit survives the
   switch, so a read that failed during a hold-mode wait has one attempt left.
#. The clock change must also wait for the data of the last WR, which the PHY
   takes PHY_WDATA_DELAY cycles after the command. The models do not cover
   this.
#. B is given per port in AW order, once every request of the burst is in a
   channel queue or dropped. A B waits behind the B of an earlier AW.
#. A ROB slot is reserved when the AR is accepted. R leaves in AR order within
   an ID, and a SLVERR beat takes its turn like data.
#. The WDB row is read in the WR pick cycle and held in an output register for
   the PHY. A new entry may write the row from the next cycle, and no
   read-during-write behaviour of the RAM is relied upon.
#. Reads of one ID to one address never return an older write after a newer
   one.

Rule removals
-------------

To show that the checks can fail, ``make -C model teeth`` applies each of the
deliberate test bugs below to a copy of a model in ``build/model/mutants`` and
expects the verifier to fail with the listed message. Some copies also delete
the properties that fail first, to show that the ones behind them catch the
same bug. These runs are not part of ``make -C model``. All 20 were caught.

.. list-table::
   :header-rows: 1

   * - Copy
     - Rule removed
     - Properties deleted
     - Failure reported
   * - ``pipe_mask_valid``
     - leaving entries masked at admission
     - none
     - an entry waits only on valid entries
   * - ``pipe_mask_cycle``
     - leaving entries masked at admission
     - valid, older and can-move invariants, deadlock check off
     - no cycle of dependencies
   * - ``pipe_mask_stuck``
     - leaving entries masked at admission
     - valid, older, cycle and can-move invariants
     - deadlock
   * - ``pipe_mask_live``
     - leaving entries masked at admission
     - valid, older, cycle and can-move invariants, deadlock check off
     - the queue can always drain (liveness)
   * - ``pipe_retry_pass``
     - read held to its retry
     - none
     - write passes an older read of its address
   * - ``pipe_retry_data``
     - read held to its retry
     - write passes an older read
     - read data is not the latest older write
   * - ``pipe_wdb_delay1``
     - WDB read at pick (read one cycle later)
     - none
     - WDB read collides with the write of a new entry
   * - ``pipe_wdb_delay2``
     - WDB read at pick (read two cycles later)
     - none
     - WDB entry rewritten before its read
   * - ``msg_b_early``
     - B after admission (B at AW acceptance)
     - none
     - B only for a write in the queue
   * - ``msg_b_early_data``
     - B after admission
     - B only for a write in the queue
     - read missed an acknowledged write
   * - ``msg_retry``
     - read held to its retry
     - none
     - read did not see the write ahead of it in the queue
   * - ``msg_retry_coherence``
     - read held to its retry
     - queue-order assertion
     - read of an ID returned an older write than the read before it
   * - ``msg_retry_hold``
     - read held to its retry, errors only during a hold-mode switch
     - none
     - read did not see the write ahead of it in the queue
   * - ``msg_switch_progress``
     - clock change waits for reads in flight
     - none
     - some rule moves accepted work
   * - ``msg_switch_stuck``
     - clock change waits for reads in flight
     - progress and FIFO-count invariants
     - deadlock
   * - ``msg_switch_data``
     - clock change waits for reads in flight
     - progress and FIFO-count invariants, deadlock check off
     - read did not see the write ahead of it in the queue
   * - ``msg_raw``
     - read waits on older writes
     - none
     - read did not see the write ahead of it in the queue
   * - ``msg_war``
     - write waits on older reads
     - none
     - read did not see the write ahead of it in the queue
   * - ``msg_waw``
     - write waits on older writes
     - none
     - read did not see the write ahead of it in the queue
   * - ``msg_rob_order``
     - R in AR order within an ID
     - none
     - R out of order within its ID

The traces give these cases. In each, the expected result is what the design
does with the rule, and the observed result is what the copy did without it.

Admission beside a leaving write, then reuse (``pipe_mask_cycle``)
   Stimulus: W1(A) is admitted to entry 2. In the next cycle W1 is picked
   while R2(A) is admitted, and in the cycle after that W3(A) is admitted to
   entry 2. Expected: R2 does not wait on W1, so it issues and returns W1's
   data, and W3 waits for R2. Observed: R2 waits on the freed entry 2, W3 in
   entry 2 waits on R2, and the two never leave. Rule: admission does not
   match an entry with a leave event in its cycle.

Retry behind a later write (``msg_retry``, ``pipe_retry_data``)
   Stimulus: R(A) is admitted and issued, W(A) is admitted behind it (in the
   pipeline, in the cycle the read's first return fails), and the read fails
   once. Expected: W waits for the retry, and R returns the data it would have
   read before W. Observed: W is written first and the retry returns W's data.
   Rule: a read leaves only after its retry.

Retry seen by ID order (``msg_retry_coherence``)
   Stimulus: port 0 issues R1(A) and R2(A) on ID 0, and port 1 writes W(A),
   admitted behind both. R2 returns good and R1 fails once. Expected: W waits
   for R1's retry, and R1 and R2 both return the old data, in that order.
   Observed: R1 returns W's data and R2 then returns the older data, which
   the AXI rule allows and the ID-coherence rule does not. Rule: a read leaves
   only after its retry, and the specification states ID coherence.

Failed read across a hold-mode switch (``msg_retry_hold``)
   Stimulus: R(A) and W(A) on port 0, R admitted first and issued. A hold-mode
   switch starts, R fails while the switch waits, and the clock changes.
   Expected: after the clock change R's retry is issued before W, and R
   returns the old data. Observed: W is issued first and R's retry returns W's
   data. Rule: a read leaves only after its retry, and the retried bit and the
   dependency bits survive the switch.

Read in flight at the clock change (``msg_switch_stuck``, ``msg_switch_data``)
   Stimulus: R1(A) is issued, and a hold-mode switch changes the clock while
   R1 is still in the PHY. R2(B) may follow after the switch. Expected: the
   clock change waits for R1's return. Observed: R1's return is lost with the
   PHY pipeline and its tag stays in the FIFO. R2's data is then paired with
   R1's tag and written to R1's slot, or, without R2, R1 never completes. Rule:
   the clock changes only with the tag FIFO empty. The copy treats reads still
   in the PHY at the clock change as lost.

B before admission (``msg_b_early_data``)
   Stimulus: AW W(A) is accepted and its B is given at once. AR R(A) is then
   accepted on the same port and admitted before W. Expected: B waits until W
   is in the queue, so R, accepted after B, returns W's data. Observed: R
   returns the reset contents. Rule: B only when every request of the burst is
   in a channel queue.

WDB row reused after a WR pick (``pipe_wdb_delay1``)
   Stimulus: W1(A) is admitted to entry 2 and picked, and in the next cycle
   W2 is admitted to entry 2. Expected: the PHY receives W1's data, read in
   the pick cycle. Observed with the WDB read one cycle after the pick: the read
   of row 2 collides with W2's write of the same row. Rule: the WDB is read in
   the WR pick cycle.

Dependency kinds (``msg_raw``, ``msg_war``, ``msg_waw``)
   Stimulus: three runs, each admitted in this order to one address. W then
   R, R then W, and W1 from port 0 and W2 from port 1 followed by R. Expected:
   R returns W's data, the old data, and W2's data. Observed: R returned the
   old data, W's data, and W1's data. Rules: a read waits on older writes to
   its address, and a write waits on every older entry to its address.

R order within an ID (``msg_rob_order``)
   Stimulus: R1(A) and R2(A) on ID 0, with R2 issued and returned first.
   Expected: R1's data leaves the ROB first. Observed: R2 left first. Rule: R
   leaves the ROB in AR order within an ID.

Cases for the testbench
-----------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - admission beside a leaving write
     - W1(A) picked for its WR in the cycle R2(A) is admitted, then W3(A)
       admitted to W1's entry in the next cycle
     - R2 returns W1's data, W3 is written after R2's return, and the queue
       drains
   * - entry reuse after a WR pick
     - any request admitted to an entry in the cycle after its WR was picked
     - the PHY receives the old write's data
   * - retry behind a later write
     - R(A) fails once, and W(A) is admitted behind it (also in the cycle of
       the failed return)
     - W is written after R's retry returns, and R returns the data older
       than W
   * - retry seen by ID order
     - R1(A) and R2(A) on one ID, W(A) from another port behind both, R2 good
       and R1 failing once
     - R1 and R2 return the same old data, in AR order
   * - double failure
     - both attempts of one read fail
     - SLVERR for that beat in AR order within its ID, and a later write to
       its address is released when the second failure returns
   * - failed read across a hold-mode switch
     - R(A) then W(A), hold-mode switch, R fails during the wait for reads in
       flight
     - R's retry is issued after the clock change and before W, and R
       returns the old data
   * - failed read across a drain-mode switch
     - as above in drain mode
     - R's retry and W are both done before the clock change
   * - read in flight at a switch
     - switch requested while a read is in the PHY, then another read
     - the clock change waits for the return, and each read gets its own data
   * - B before a read on another port
     - W(A) on one port, and after its B an R(A) on the other port
     - R returns W's data or a later write to A
   * - same-address kinds
     - W then R, R then W, W then W then R, to one address
     - the read returns the latest write admitted before it
   * - ID order with reordered returns
     - two reads of one ID where the second returns from the PHY first, and a
       read of another ID interleaved
     - R in AR order within each ID, and the IDs may interleave
