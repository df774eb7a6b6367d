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
``FORMAL_JOBS`` at a time (by default one per core), and CI runs it after the
tests. Each proof has ``FORMAL_TIMEOUT`` (2,400 s) of wall time. The rules are:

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
waiver. After the mutants have run, ``dv/mutants/run.sh`` runs the named target
once on the unmodified repository, and the row passes only if that target
exits 0 in the same run. A missing or malformed target name fails the row.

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

Other queue depths are not proved. We also ran the task by hand with the age
assumption removed, and with a row that inverts the same-bank compare, and
both ended in FAIL, with ``first_o`` among the outputs that differ.
