.. ============================================================================
.. known_issues.rst : Failing tests, missed targets and unbuilt features
.. ============================================================================

========================
Downpour-PF Known Issues
========================

1 Failing tests and missed targets
==================================

Each test below is in a test list marked ``known-fail``. It runs, and its
failure is reported without failing ``make test`` or ``make accept``. Each
line gives the test, what it shows and the reason.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Issue
   * - unit/idx/saturation_half
     - Review finding R4 at 1/2 sampling. One update and two hitting triggers
       per cycle for 100,000 cycles drop 2 of 200,102 sampled updates with
       16-entry update queues (799 with the planned 8 entries). The target is
       zero. The queues overflow in short bursts although the array slots
       fit on average.
   * - top/0/accept_scan (make accept)
     - Accuracy. On the 16-core range-scan trace in hinted mode at 1/4
       sampling with lookahead pinned at 8, 39% of issued prefetches are used
       against the 75% target. Coverage of recurring misses is 75%, against
       70%, and meets its target. A run with the adaptive throttle has not
       been made.
   * - top/0/accept_scan (make accept)
     - The ISSUED counter of core 3 reads fewer prefetches than the
       testbench sees on the LLC ports (2,218 against 2,253 in one run, 2,390
       against 2,518 in another). The arbiter's issue count equals its LLC
       requests in every cycle of its unit tests, so the loss is in the
       counter path or in the testbench's count, and the cause is not found.
   * - top/0/saturation (make accept)
     - No result. The run at default size did not finish within its time
       limit, so the sustained four records and two issues per cycle are not
       yet measured at the top level.

2 Features not built
====================

The following parts of the specification are not built yet.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Feature
     - State
   * - Table walk on flush
     - A flush by ASID or VMID clears matching on-chip entries and masks
       matches for its length, but the in-memory table is not filtered, so a
       later bucket fill can bring back a flushed entry.
   * - Formal proofs
     - The SymbiYosys proofs of the snoop race, the combiner forwarding and
       the progress bound are not written.
   * - Coverage, mutants, synthesis and layout
     - ``make coverage``, ``make mutants``, ``make synth`` and ``make pnr``
       do not exist yet. No timing figure has been measured.

3 Weaknesses
============

The following weaknesses were found by reasoning or by probes and are not
fixed.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Area
     - Weakness
   * - Timing
     - No synthesis has been run. The paths most likely to miss 2.5 ns are
       the prefetch arbiter's selection (head mask, two round-robin picks,
       filter read, drop, issue), the buffer's allocation victim choice
       returned to the arbiter in the same cycle, the history reader's
       48-bit window check beside the 64-entry queue lookup, and the index
       array's merged placement after the RAM output.
   * - Latency figure
     - The top-level latency checker enforces the 6-cycle bound only in
       directed tests. In random traffic it cannot tell an index-hit first
       successor from an ordinary stream issue at the ports, so it reports
       without checking.
   * - Review finding R9(b)
     - Advancing a sequence counter by 2^32 is tested only at unit level,
       through a testbench deposit, because the top has no such control.
   * - FILLS_DROPPED
     - Two fills can be dropped in one cycle while the counter input takes
       one per cycle. The index fill unit carries the excess over, up to 255,
       so counts are lost only after long runs of double drops.
   * - Top-level scoreboard
     - The scoreboard's table of recorded successor pairs is built from
       consecutive retires and does not model records dropped at a full
       record FIFO. Tests that record faster than four per cycle over all
       cores can report false successor errors, so the latency test paces
       its recording and checks that no record was dropped.
   * - Index array slots
     - A trigger on one array in every cycle starves that array's pending
       writes, updates and walker. Nothing but the trigger rate bounds it.
   * - Drained partial groups
     - A partial history group of a drained core can wait behind complete
       groups while write IDs are short. No test covers the wait.
