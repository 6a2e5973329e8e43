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
     - Accuracy. The 16-core range-scan trace in hinted mode at 1/4
       sampling has not been measured on this revision. With the run-ahead
       policy of section 5.2 and the adaptive lookahead, on a development
       copy of the stream engine before the fixes of review findings P3 and
       P4 and with the test changed to leave the lookahead adaptive, the run
       (seed 702) gave 77.3% coverage of recurring misses against 70% and
       67.1% accuracy against 75%. Two attempts were made (depth ramped with
       confirmations, 67.1%, and depth fixed at 16, 65.2%). Most unused
       prefetches are issued at stream ends, where a recorded scan stops at
       a point the stream cannot predict, and a lower lookahead turns them
       into late lines instead, because a core misses about every 10 cycles
       against 40 to 60 cycles of LLC latency. Reaching 75% probably needs
       a scan-boundary mark in the history or a choice among several
       pointers.
   * - top/0/accept_scan (make accept)
     - The ISSUED counter of core 3 reads fewer prefetches than the
       testbench sees on the LLC ports (2,218 against 2,253 in one run, 2,390
       against 2,518 in another). The arbiter asserts in every cycle of every
       test that its per-core issue counts add up to its valid LLC requests
       and that each request counts against the core it names, so the count
       leaving the arbiter is exact. The test reads the 240 counters one
       register at a time and compares them with the testbench's totals only
       after the last read, so any prefetch issued after core 3's ISSUED read
       shows as a shortfall. The run has not been repeated to confirm this.
   * - top/0/saturation (make accept)
     - No result. The run at default size has not been completed since the
       test was reworked, so the sustained four records and two issues per
       cycle are not yet measured at the top level. A profile of the earlier
       run showed the design's own evaluation, not the testbench, taking the
       time.
   * - top/0/accept_mixed (make accept)
     - Every trace family interleaved over 16 cores, hinted, 1/4 sampling,
       with light snoop traffic. It reports coverage, accuracy and the
       unused-prefetch breakdown without a target. It has not yet been run,
       so it is listed until it has passed without a scoreboard error.
   * - top/0/saturation_short
     - The same checks over a 600-cycle window with 200-line chains. It has
       not been run on build 0. A trial on build 1 (4 cores, where the
       replay ends before the window) failed on three counts: no record fell
       in the window, FILLS_DROPPED read 617 because index misses on
       recording cores start bucket fills that overflow the eight miss
       entries, and the ports carried 0.88 issues per cycle against 2. The
       fill drops may also break the no-drop rule at default size.
   * - top/0/random, top/0/reset_mid, top/2/random, top/3/random,
       top/3/reset_mid
     - Builds 0, 2 and 3 (seeds 300, 400, 302, 303 and 403). The latency
       monitor reports triggers whose index contents it cannot know for
       certain and whose first successor was requested 9 to 13 cycles after
       the lookup handshake (for example build 2 core 0, trigger 00411dac60
       at cycle 12514, build 3 core 13, trigger 00114e8942 at cycle 6505,
       and build 0 core 2, trigger 0041b2b13b at cycle 27164, 12 cycles).
       Until one is traced, these may be violations of the 6-cycle bound. In both cases the trigger line itself is prefetched
       again for the core just before the successor, which points to an
       ordinary issue of a stream that already held both lines rather than
       an admitted index hit, but no cycle-by-cycle trace has confirmed it.
       The monitor does not classify such a request, and it also misses an
       array hold whose eight cycles include a retry.
   * - top/0/r5_latency
     - Review finding R5 at default size (seed 502). The test fails on its
       own premise: under the run-ahead policy of section 5.2 streams no
       longer run ahead without demand confirmation, so the background
       traffic does not bring the in-flight table near full, and the
       trigger bursts are not measured against a nearly full table. The
       stimulus must confirm its background streams with lookups.
   * - top/0/e2e_chain
     - Default size (seed 200). Core 1 hits 38 of the 39 chain lines after
       the head, where the test expects every one. The same test passes on
       build 1. The missing line has not been traced, so it may be a late
       line under the new arbiter stage or a fault.
   * - top/1/invall_traffic
     - The stimulus misses its own premise (seed 706). The mixed traffic
       before the invalidate-all issued 26 prefetches in all, so no fill was
       in flight when the command started, and the test fails on that check.
       Two history writes were outstanding, and the table read zero after
       the command. The traffic must be replaced by replays of recorded
       chains so that streams run at the command.

2 Features not built
====================

The following parts of the specification are not built yet.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Feature
     - State
   * - Formal proofs
     - The SymbiYosys proofs of the snoop race, the combiner forwarding and
       the progress bound are not written.
   * - Coverage and layout
     - ``make coverage`` and ``make pnr`` do not exist yet.
   * - Synthesis figures
     - ``make synth`` runs the flow on the default build and times the
       netlist at the slow corner, but no run has completed. Two runs of an
       earlier revision, one of build 0 and one of build 1, were stopped
       unfinished after 100 and 75 minutes on a shared, overloaded machine.
       No cell count, area or slack has been measured.
   * - Mutants
     - The table holds 30 live rows and 7 rows whose lines are gone. Rows 3
       (index array victim room), 23 (round-robin mask) and 26 (read ID pool)
       survive every test of their unit and have no new test yet, so
       ``make mutants`` fails. Rows 28 and 31 are waived with their reasons.
       CI runs the rows of the csr and pfq units, the only ones run
       against this revision. The catching tests of the pbuf, hwc, str, idx
       and mif rows were found on earlier states of their units and have not
       been run against this revision.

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
     - No synthesis run has completed. The paths most likely to miss 2.5 ns are
       the prefetch arbiter's round-robin stage (two dependent picks over
       16 cores), its head path (buffer probe of the first successor in 16
       buffers, drop, issue), which the first-prefetch bound keeps in one
       cycle, the buffer's allocation victim choice after the lookup tag
       match, returned to the arbiter in the same cycle, and the history
       reader's 48-bit window subtraction, which feeds the choice between
       memory and a local answer in the cycle of the 112-entry queue
       lookup. The index array's two placements of a merged update pair
       were made to run side by side after the RAM output, and the window
       check was left as it is, both before any timing report.
   * - Stream policy
     - Findings P1 and P5 to P10 of the review of the run-ahead policy are
       not fixed (see the design review table). The most serious, P1, lets
       lines that the core never looks up hold the unresolved count of a
       stream at its lookahead until they are evicted, so the stream stops
       issuing while the demand still follows it. P6 is a consequence of the
       rule that no line has two prefetches in flight, so a core that trails
       another on the same leaves loses the lines the leading core took.
   * - Arbiter selection stage
     - The second selection stage of the arbiter, which moved the drop
       checks of ordinary candidates one cycle later, was added after the
       review of the stream policy and has not been reviewed.
   * - CI run time
     - ``make lint test elab`` builds ten unit testbenches and four
       top-level builds, and takes well over the ten minutes it aims at on a
       machine with two cores.
   * - Buffer replacement
     - The buffer evicts lines of reallocated streams first, but it does not
       know that a stream was killed until its context is allocated again,
       so lines of a killed stream still count as lines of a live stream.
   * - Latency figure
     - The top-level latency checker runs in every top-level test. It knows
       an index entry for certain only at 1/1 sampling, with the update
       settled for 200 cycles and no more than eight addresses ever written
       to the set since the last invalidate-all. Elsewhere it takes any
       recorded successor of the trigger line as its first successor. A
       sample over 6 cycles fails the test unless the successor may have
       been filtered, another trigger or short resources may have refused
       the trigger, or a bucket fill may have started the stream. Refusals
       are counted per core only, so refused index-resident triggers are
       reported beside the REFUSED counters rather than matched one by one.
   * - Review finding R9(b)
     - Advancing a sequence counter by 2^32 is tested only at unit level,
       through a testbench deposit, because the top has no such control.
   * - Table walk length
     - A flush walk reads every bucket of the in-memory table, 2^TABLE_SIZE
       bursts of 8 beats, and bucket fills are dropped for its whole length.
       No test measures the walk time of a full-size table or the fills it
       drops at the top level.
   * - Top-level scoreboard
     - The record FIFO is modelled by an upper bound of its occupancy,
       drained at a fair share of four records per cycle, with a margin of
       two records and a history-write backlog of half the write queue. A
       record past that bound may have been dropped, so the successor table
       also takes the pairs that skip it, and REC_DROPPED is checked against
       the count of such records. A drop outside the bound (a combiner
       stalled for another reason) would be reported as an error.
   * - Drain in the register shadow
     - The testbench's register shadow releases a drained core when one of
       its ring registers is written, while the specification keeps it
       drained until CORE_CTRL is written with rec_enable set. The drain
       test presents no retire on a drained core between the two writes, so
       the difference is not exercised.
   * - Records during invalidate-all
     - The specification does not say whether a record retired while an
       invalidate-all runs enters a discarded open line. The invalidate-all
       test stops retiring before the command and resumes once it is done,
       so such records are not tested.
   * - Flush fills dropped
     - The flush tests do not check FILLS_DROPPED for bucket fills requested
       while a table walk runs.
