.. ============================================================================
.. known_issues.rst : Failing tests, missed targets and unbuilt features
.. ============================================================================

========================
Downpour-PF Known Issues
========================

1 Failing tests and missed targets
==================================

Each test below is marked ``known-fail`` in its test list, so it runs and its
failure is reported without failing ``make test`` or ``make accept``. The
make targets at the end of the table miss their requirement. Each row gives
what fails, the best figure with the make target that measured it, and the
reason.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test or target
     - Issue
   * - top/0/saturation (make accept), top/0/saturation_short and
       top/0/saturation_chains
     - The recurring trace issues 0.290, 0.278, 0.326 and 0.301 prefetches
       per cycle against 2 at seeds 703 to 706 (top/0/saturation_short,
       1,000-cycle window, ``make test``), and its form over chains of new
       lines 0.266, 0.318, 0.524 and 0.307 at seeds 721 to 724
       (top/0/saturation_chains). Streams still start and die at about one
       per core every ten lookups. A first line takes about 67 cycles, a
       read-ahead line about 84, and most first lines come back after their
       core has passed the eight lookups that the catch-up compare reaches.
       HIST_STARVED rises by about 1,600 per core over the window, and the
       history request port carries about 0.45 of its 0.5 requests per
       cycle, half of them first lines of streams that are then killed
       (design review, findings K9 and S1). The target has been missed on
       every attempt and is listed with the figures above, which fall below
       the 0.296 given for it on earlier revisions at three of the eight
       seeds.
   * - top/1/pf_rate_chain_four_g2
     - Four cores walking their own chains at one lookup every 2 cycles,
       two lookups per cycle over the block, issue 0.897, 0.890, 0.877 and
       0.898 prefetches per cycle against 2 at seeds 1601 to 1604 (chains of
       800 lines). Every core stays behind its walk (LATE 764 of 800
       lookups). D is at most 3 where this gap asks for 5, so the demand
       rule drops about 190 chosen addresses per core, and a core in turn
       mode is taken at most once in three cycles while its turns come every
       two (design review, findings K3 and K5).
   * - top/0/w2_fast_core
     - Beside twelve cores at the saturation rate, one core walking a chain
       at one lookup per cycle leaves the others' HIST_STARVED rising by 945
       to 1,073 per core over the 1,000-cycle window (seed 707). The same run
       with the fast core idle (plusarg ``+fast_idle``) gives 916 to 1,106,
       so the twelve cores starve of history reads without the fast core, as
       in top/0/saturation_short, and the fast core's refusals are counted.
   * - unit/idx/saturation_half
     - One update and two hitting triggers per cycle at 1/2 sampling drop 3
       of 200,102 sampled updates in the coverage build that CI runs (seed
       28, ``make test COVER=1``), and none in the plain build, whose
       stimulus differs from the same seed (weaknesses, unit testbench
       seeds). Nothing bounds how many sampled updates the hash puts on one
       array, so a 16-entry queue per bank keeps a small drop rate.
   * - make pnr
     - Build 1's layout fails with its default unit list, because three of
       its 21 entries do not route. ``dpf_pbuf`` at 8 lines passed 6 GB in
       the first pass of detailed routing at 40% and 65% utilization, with
       global routing clean. At 72% and a placement density of 0.85, as
       the config now sets, its first pass finished with 7,470 violations,
       and the second stopped at the run's 8 GB limit (7.9 GB peak). It was
       not run at the default 10 GB. ``dpf_hwc_rd`` at answer depth 2
       routes globally with no overflow once its tiles are centred, and its
       detailed routing stopped at a 6 GB limit in its first pass. It was
       not run at the default 10 GB, and before the tiles were centred its
       global routing failed with 3,396 overflows. ``dpf_hwc_wq`` at 24
       lines was floorplanned only, with its tiles at the die edge as
       ``dpf_hwc_rd``'s were. Detailed routing of these units grows with the
       die area, and the cause of the memory was not found. Two entries are
       stale: ``dpf_pfq`` whole routed clean before the arbiter's kill mend
       and the filter's split, and is now set to 4 filter sets, which has
       not been run, and ``dpf_pfq_inflight`` was not laid out again after
       the kill mend (a run on the present RTL was stopped after the first
       pass of detailed routing, with 5,546 violations). The other 16 route clean on their present RTL (README,
       section Layout). The own logic of ``dpf_str``, ``dpf_hwc`` and
       ``dpf_idx`` is not laid out, because each stays over 40,000 cells at
       the lowest sizes that its RTL accepts with four cores, and the top
       level and the wires between units are not laid out either. The whole
       list was never run in one ``make pnr``, and its run time on eight
       cores was not measured.
   * - make gls
     - ``dpf_idx`` passed the reset check at its layout sizes
       (``UpdQueueDepth`` 8) on 672ed5c, and its smoke test was stopped at
       6.0 GB in Verilator, so the target fails there. Its RTL has changed
       since and it was not run again. Every other unit passes both checks
       on the revisions that the README's gate-level table gives.
   * - CI run time
     - A clean-clone ``.ci/run`` of this revision (empty HOME, 6 jobs, on an
       eight-core machine beside four layouts and a synthesis run) took 48
       minutes wall and 194 CPU minutes. Taken at face value that is about
       97 minutes on two cores, over the hour it must fit and the 30 minutes
       aimed at. Much of the rise over earlier runs is contention, but no run
       on two cores was made. No test length was cut.

2 Sign-off not complete
=======================

The following parts of the sign-off are incomplete, or carry a caveat.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Feature
     - State
   * - Formal proofs
     - ``make formal`` proves the buffer's snoop race and the index array's
       hold bound unbounded, and the combiner's forwarding bounded at depth
       20. The 18k-cycle bound on queued updates, drains, ring resets and
       wraps, answers from memory and larger sizes are not proved.
   * - Mutants
     - The table of ``make mutants`` holds 43 rows of deliberate test bugs.
       Thirteen are marked gone because their lines are gone, so 30 are live,
       and rows 31 to 43 were drawn in later draws, each named in the table.
       28 live rows are killed, and rows 28 and 31 survive and are waived
       with their reasons in the table. Row 43 (seed name
       arbiter-rewrite-replacement) was drawn in place of row 22, whose line
       left with the rewrite of the round-robin arbiter.
   * - Antenna rules
     - Not checked in ``make pnr``, because the flow has no antenna diode cell
       for ASAP7.

3 Weaknesses
============

The following weaknesses were found by reasoning or by probes and are not
fixed.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Area
     - Weakness
   * - Whole-block timing margin
     - ``make synth`` meets 2.5 ns by 14.5 ps, without placement or wires,
       on paths from a stream context's address compare through its kill
       into the arbiter's input registers. These paths cross from ``dpf_str`` into ``dpf_pfq``, and no
       layout times them end to end, because the units are laid out alone
       against port budgets.
   * - Filter banks
     - ``dpf_pfq_filter`` is built of four banks, so ``FilterSets`` must be a
       multiple of four. Every tested build has 64 sets, and the elaboration
       check of ``dpf_pfq_filter_bank`` refuses a count of fewer than four
       sets.
   * - Catch-up compare
     - A history line that arrives after its core is more than eight lookups
       past it finds no match, and with ``kill_threshold`` at 0 a diverged
       catching-up stream lives until its core has looked up 38 lines. A
       longer reach alone would not keep such a stream (design review,
       finding K9).
   * - Start slot race test
     - unit/str/start_slot_race passes without the start-slot fix, so only
       unit/str/random_one to random_three catch that race.
   * - Write queue intake
     - The write queue takes a line whenever an entry is free.
       unit/hwc/intake_joined and intake_joined_c16 check that in every cycle
       while they hold AW off for 47 of every 50 cycles at four records per
       cycle, so that the queue reaches its depth. With 40 of every 50 cycles
       they found 15,404 and 16,546 cycles of a line refused with room on the
       queue before its intake took a line without a reference of its own,
       and the setting of 47 was not run on that queue. Marks are not held
       back while cores wait at slot 11.
   * - REFUSED bounds
     - REFUSED counts refused triggers together with the index hits and
       starts that the stream engine refuses, so the top-level check bounds
       each core by INDEX_HITS <= REFUSED + STARTED <= TRIGGERS rather than
       exactly.
   * - Reallocation test counts
     - top/1/v2_realloc, v2_realloc_stale and v2_realloc_held check the
       follower's STARTED, TRIGGERS and KILLED over the walk exactly only
       while none of its candidates is dropped. A drop, which the folded
       in-flight match and the partial tags of the recent-prefetch filter
       allow for a line that aliases another, turns them into bounds,
       under which a new stream killed by a wrong old answer and replaced
       by a later trigger would pass. The ports do not show whether an old
       read still waits in the stream engine's request register at the
       kill, so that case is checked only through the old lines that the
       new stream would prefetch.
   * - Unit testbench seeds
     - With ``$urandom`` the plain and coverage builds of the stream unit
       testbench draw different stimulus from one seed, from the first lookup
       on and also with random initial state turned off
       (``+verilator+rand+reset+0``), so a seed does not fix the stimulus
       across builds. The Verilator mechanism was not found. With a generator
       of the testbench's own, unit/str16/level_skip took one address within
       the demand window of its lookup, so that change was not kept.
   * - Review finding R5 stimulus
     - top/0/r5_latency speeds its walks up 32 lookups ahead of each burst
       so that at least 112 of 128 prefetches are in flight at the bursts.
       With 24 lookups seed 502 held 109 after the history write priority
       moved the walk's start by 62 cycles, and seeds 505 and 506 held 109
       and 111. With 32, seeds 502 to 512 held 113 to 118, so the margin
       still depends on the seed and on the timing of the history and write
       paths. Of its watched triggers, those in index sets that the
       reference model counts as overfilled or holding unsure entries are
       excluded from the bound, and the test fails only when they are more
       than half of the watched ones.
   * - Stream end at a mark
     - Once a stream ends at a region-end mark its kept addresses are no
       longer matched, so a lookup of its last issued line before that
       request is valid can be a trigger.
   * - Stream policy
     - Findings P6, P7, P10, P12 and P16 of the run-ahead reviews are not
       fixed, and section 5.2 of the interface specification states their
       outcomes (design review, sections 4 and 5).
   * - Detached lines
     - A late advance zeroes the run-ahead count while events of detached
       lines still arrive, so a stream can exceed its depth by up to its
       lookahead, bounded by its held count at twice the lookahead.
   * - Region-end marks at saturation
     - At a sustained four records per cycle the selector has almost no free
       turn, so nearly every mark is dropped and counted, and marks help only
       below saturation (unit/hwc/saturation_marks).
   * - Region-end checks
     - MARKS_DROPPED is global, so the marks found are summed against it only
       where every core with region ends is drained and its ring has not
       wrapped, which only the region-end tests do.
   * - Acceptance accounting
     - A snoop of a line that a full bank may already have evicted is counted
       as snooped, so EVICTED may exceed the testbench's count by those
       snoops (182 in the mixed trace of ``make accept``).
   * - Latency figure
     - Where the testbench cannot know the index contents, or a lookup may be
       a late match of a stream, a sample over 6 cycles is judged per core at
       the end of the test against INDEX_HITS, so a single late index hit can
       be missed.
   * - Counter checks
     - ISSUED, USED, GATED and STRAY_OR_ERROR are checked exactly at the end
       of each top-level test. TRIGGERS, LATE, INDEX_HITS, REFUSED, STARTED,
       KILLED and the index and victim counters depend on events not seen at
       the ports and are checked as bounds.
   * - Top-level scoreboard
     - The record FIFO is modelled by an occupancy bound with a margin, so a
       record drop outside that bound is reported as an error rather than
       predicted.
   * - Chain test timing
     - A stream trailing a dependent walk at the longest LLC latency (59 or
       60 cycles) can find its line still pending, so top/1/e2e_chain accepts
       lines found pending as well as hits.
   * - Port budgets and timing model
     - Each unit's input and output delays take a fifth of the cycle, and
       ``make synth`` buffers each unit alone without wires or setup repair,
       so paths between units are timed only there and 82 slew violations
       remain.
   * - First set bit in synthesis
     - ``make synth`` maps every instance as a module of its own, so ABC
       maps each ``dpf_first_set`` without the arrival times at its inputs
       and can trade its tree depth for area. A mapping of ``dpf_str`` alone
       at build 1, run by hand with its sub-units cut at their pins, made the
       paths from the history answer into the contexts longer than before the
       module was used, and as short as before with the module flattened into
       ``dpf_str`` ahead of mapping. ``make synth`` was not run.
   * - Stream engine area
     - Each stream keeps three history lines (36 addresses) in flops for an
       AXI read latency of 80 cycles, and a per-core RAM array was not tried.
   * - Combiner area
     - ``dpf_hwc`` maps to about 240,000 cells, mostly open and closed lines
       with their read multiplexers and the write queue's keys in flops.
   * - Buffer macros
     - Each core's buffer data takes 22 fakeregfile_32x46 macros for 16 Kbit,
       because the platform has no two-port macro under 32 rows.
   * - R5 walk timing
     - The walk of top/0/r5_latency is tuned to the present history read
       timing. With one or two cycles saved in the history read path, its
       lowest in-flight count at the bursts fell from 117 to between 105 and
       109 of 128, below the 112 it checks, although every latency check held
       (design review, section 11).
   * - History reads at saturation
     - On the saturation trace the history reads keep the R channel full
       (0.90 beats per cycle), so about one read in ten takes longer than the
       read latency bound of 80 cycles from AR to its last beat, although the
       testbench draws 4 to 40 cycles (design review, section 11).
   * - History read IDs
     - 24 history read IDs carry one line per 3 cycles only up to an AXI read
       latency of about 68 cycles, against the 80 cycles the stream engine is
       sized for, a figure derived from the RTL and not measured through it.
   * - Ring-register writes
     - A ring-register write is held with PREADY low until no history read of
       the ring is in progress, which can hold APB for an AXI read latency.
   * - Proof harness build
     - The proofs' simulations are built without ``-fno-inline-funcs-eager``,
       because with it Verilator ran past 22 GB on the combiner's harness
       after the region-end changes. The cause inside Verilator was not found.
   * - Verilator expansion
     - Without ``-fno-expand`` Verilator can mix two ``$urandom`` draws in a
       slice of a wide array, which widens the buffer testbench's probe pool
       but leaves its checks correct.
   * - Review finding R9(b)
     - Advancing a sequence counter by 2^32 is tested only in the combiner's
       unit testbench, because the top has no such control.
   * - Table walk length
     - No test measures the walk time of a full-size table or the bucket
       fills it drops, and FILLS_DROPPED is not checked for fills requested
       during a walk.
   * - Invalidate-all checks
     - top/1/invall_lookups and top/0/invall_lookups take the end of the
       command from ``irq_o``, so their checks of lookups and LLC requests
       stop two cycles before the interrupt rises. They bound LATE by the
       lookups up to cycle w that did not hit plus those that found their
       line pending, rather than exactly. invall_lookups records its chains
       at fewer than four retires per cycle over all cores, so that no
       record is dropped and no stream reaches the end of its history
       early. Its replays pace the lookups 24 cycles apart without waiting
       for data, and every core must then hold two valid and two pending
       lines, which the first five of its lookups in cycles w-2 to w+2 meet.
       The pending lines come from hits on the core's valid lines in the
       order of its walk, and while the core has fewer than two, one more
       hit follows in each of up to three further rounds. A walk can start
       a second stream behind the addresses that its first stream skipped in
       turn mode, and a hit on a line of the second stream moves nothing
       once the first one's match has killed it (interface specification,
       section 5.2). Before, the
       replays waited for each line, a walk caught up with its stream and
       took every line it fetched, and on build 1 (seed 1401) one core had
       no line to look up, which was a fault of the stimulus. The listed
       seeds of invall_lookups, invall_line_complete and invall_first_updates
       pass on builds 0 and 1, and on build 1 they also passed at seeds 2101
       to 2103, run by hand on the binary of ``make test``. On build 0
       invall_lookups passed at seeds 1403 to 1410, run by hand.
       top/1/invall_records relies on every record being placed two cycles
       after its retire, which holds only while four cores or fewer offer
       records, so it runs on build 1 alone. invall_line_complete and
       invall_first_updates rely on it too and retire on cores 0 to 3 only,
       so they also run on build 0. The reference model takes back the
       records of cycles w-1 and w only while the ring has not wrapped over
       the lines they completed, and it predicts no index entry formed while
       an invalidate-all runs, because the update may meet the on-chip
       clear. The interface specification gives no time for that clear, so
       whether the update of P on core 2 of invall_first_updates, formed 300
       cycles after the write, would reach the index after the clear is not
       known from the ports.
   * - Review findings X7 to X14
     - The review of the port choice, the separate head queries and the
       reset and invalidate-all text (design review, findings X7 to X14)
       found the faults listed there. X9 was a wording fault of section 8
       and is corrected there. X12 is the index update case fixed in
       ``dpf_idx``, now stated in section 8 and tested by
       top/1/invall_first_updates and top/0/invall_first_updates. X13 was a
       wording fault of section 8, corrected there and tested by
       top/1/invall_line_complete and top/0/invall_line_complete. X7, X8,
       X10 and X14 are fixed and tested in the pfq unit testbench, and X9
       has a unit test (unit/pfq/x9_lane_one_alone). None of X7 to X10 and
       X14 has a top-level test of its own. X11 was a gap of the reset
       contract and is closed in section 7. Its tests pass in builds 0 and
       1, and an APB transfer cut by the fall of ``rst_ni`` is not tested.
   * - Reset and invalidate-all fixes
     - The index updates cleared by an invalidate-all, the withdrawn
       candidates of a stream ended at a mark and the marks dropped in the
       pulse cycle are tested in the unit testbenches only
       (unit/idx/inv_update_race, unit/str/mark_end_kill,
       unit/hwc/mark_inv_all), not at the top level. The APB transfer set up
       in reset is tested in unit/csr/reset_window and at the top level in
       top/0/reset_apb_setup and top/1/reset_apb_setup. An APB transfer cut
       by the fall of the reset has no test.
   * - First clock edge
     - A reset that starts low resets flops in Verilator only at the first
       clock edge, so the top-level testbench holds assertions off until that
       edge and the csr and hwc unit testbenches start their reset high.
   * - Seed sweep
     - Sweeps with new seeds and drawn initial states (about 1,300 unit runs
       and 91 top-level runs over builds 0 to 3) found no fault of the RTL.
       A later sweep ran the random and mixed-traffic top-level tests 203
       times with new seeds, the initial state drawn from the same seed, and
       none failed. Build 1 ran ten seeds of each of its 15 such tests
       (random, e2e_chain, snoop_race, reset_mid, the four flush tests,
       drain_resize, invall_traffic, invall_records, fill_lookup,
       fill_snoop, lookup_snoop and region_end_short). Builds 0, 2 and 3 ran
       random, e2e_chain, snoop_race, reset_mid and r8_flush, and builds 2
       and 3 also the fill and snoop pair tests, at one to seven seeds each
       (23, 14 and 16 runs), because their runs take about 15 to 165 s of CPU.
       top/1/invall_traffic passed at all ten of its new seeds. The listed
       tests start from one drawn state each, except named seed entries.
   * - Coverage measure
     - Verilator places line points on statement blocks, toggle coverage is
       not measured, and the cover points see only the top-level ports.
   * - Gate-level reset check
     - The expected reset values come from the RTL run from four initial
       states, so a control bit the RTL itself leaves unreset is not flagged,
       and the register-file models treat an unknown enable as low.
   * - Turn mode
     - At four cores a core rarely waits two cycles for its port turn, so it
       rarely enters turn mode, and a chosen address can still wait three
       port turns there. unit/str/offer_after_wait requires one back-to-back
       take where it required 16 before turn mode, because a core in turn
       mode is taken one candidate at a time. A core with no candidate stays
       in turn mode, so a slow walk still skips D addresses after a late
       advance, and a core in turn mode is taken at most once in three
       cycles even where its turns come every two (design review, finding
       K5).
   * - Trigger flood
     - Admitted triggers hold their port's slot in their check cycle
       whatever their outcome, so triggers admitted on both lanes in every
       cycle keep every ordinary candidate in its slot for as long as they
       last (design review, finding K2). No test covers it.
   * - Skip distance
     - D follows the core's last lookup gap and is at most 3. Where the
       bound of section 5.2 asks for more (gaps of one or two cycles, three
       at 16 cores), a chosen address is looked up before its request is
       valid and the demand rule drops it, taking a turn of the core. Uneven
       gaps, a port closed for several cycles and a catch-up decided by a
       lookup before the latest one give too small a D as well (design
       review, findings K3, S3, S4, S5 and S8).
   * - Held trigger
     - A miss of a core whose confirmed stream waits for its first line is
       no trigger, so it reads neither the index nor the in-memory bucket. A
       line held only in the bucket is then not installed, and a hit whose
       allocation would have fallen after the wait ends is not started
       (design review, finding S1).
   * - Second successor
     - In turn mode a late find of the first successor, before the second
       stored successor has been chosen, skips the second successor, which
       is then never requested (design review, finding S9).
   * - Bank preference
     - At saturation the first selection of each pair takes its preferred
       port, so the second core's bank preference is not used and it can
       evict a valid line while its other bank holds an invalid one (design
       review, finding P4).
   * - Saturation side effects
     - top/0/saturation_chains dropped one bucket fill (FILLS_DROPPED) in
       its window at seed 723, and top/0/saturation_short at seed 705
       reported no index-hit trigger sample in a test that expects them.
       Neither was investigated.
   * - History write share
     - On top/1/record_rate_new history takes exactly the 0.667 W beats per
       cycle that four records per cycle need, and the index-table writes
       the rest, so the run shows no margin. A history burst offered while
       two W beats are still owed gets its first line read in the cycle its
       first beat can be needed, which relies on the line read's priority on
       the write queue's RAM port (checked by the assertion
       ``a_w_never_waits``).
   * - Drain and index hit test
     - top/1/drain_hit_race and top/0/drain_hit_race accept either a started
       or a refused hit at every offset of the drain, so they do not check
       that the refusal falls in the cycle that section 5.2 of the interface
       specification names.
   * - Stray response test
     - top/1/errors injects its stray LLC response with the fixed id 0x55,
       which is taken as a real response if that id happens to be
       outstanding on the same port.
