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
   * - unit/idx/saturation_half
     - One update and two hitting triggers per cycle at 1/2 sampling drop 1
       of 200,102 sampled updates (seed 28, ``make test``). Nothing bounds
       how many sampled updates the hash puts on one array, so a 16-entry
       queue per bank keeps a small drop rate.
   * - top/0/saturation (make accept) and top/0/saturation_short
     - The recurring trace issues 0.315 prefetches per cycle against 2
       (top/0/saturation_short, seed 703, 1,000-cycle window, 315 of 2,000
       port slots), with REFUSED +6,583, STARTED +441, KILLED +417 and
       HIST_STARVED +26,801 over the counter interval (``make test``). First
       history lines reach their streams about 67 cycles after allocation,
       because history reads keep the R channel full and take about 50
       cycles from AR to their last beat, and 40% of them return to streams
       already killed or reallocated (design review, section 11). ``make
       accept`` gave 0.311 over 4,000 cycles (seed 701) on an earlier
       revision and was not run again. Earlier revisions reached 0.099,
       0.105 and 0.333 (0.341 on an earlier run of the last of them). The
       target has been missed on every attempt and is listed with 0.341 as
       the best figure.
   * - top/0/w2_fast_core
     - Beside twelve cores at the saturation rate, one core walking a chain
       at one lookup per cycle leaves the others' HIST_STARVED rising by 929
       to 1,060 per core over the 1,000-cycle window (seed 707). The same run
       with the fast core idle (plusarg ``+fast_idle``) gives 921 to 1,081,
       so the twelve cores starve of history reads without the fast core, as
       in top/0/saturation_short, and the fast core's refusals are counted.
   * - make synth
     - The whole default build misses 2.5 ns at the slow corner by 178.6 ps
       at 4,279 of 381,114 endpoints, without placement or wires, every one
       of them in the arbiter. The worst paths run from a stream context
       through the core's decision that a context can take a new stream and
       the first successor's issue (about 860 ps) into the arbiter's filter
       compare, selection and in-flight table (about 1,800 ps). The first
       successor has a stated bound of 6 cycles, so the path needs the
       arbiter to compare and select the head candidate without waiting for
       its late qualifier, not a register. Maintenance kills, allocations and
       the arbiter's head drops still reach every context group from one
       source, because a registered copy of each would move a cycle that the
       interface specification states, and so does the history answer.
       Earlier attempts missed by 583.3 and 293.5 ps, so the miss is listed
       with -178.6 ps as the best figure. The arbiter has since been changed
       to compare the head candidate before its issue bit arrives (design
       review, finding X6), and ``make synth`` has not been run on that
       revision.
   * - make pnr
     - Build 1's layout has not passed with its default unit list. Of this
       revision ``dpf_csr``, ``dpf_rec``, ``dpf_idx_admit``, ``dpf_pfq_sel``
       and ``dpf_pfq_issue`` are routed clean. ``dpf_ifl`` was stopped at its
       9 GB limit in detailed routing with 5,394 violations (WC setup +264.2
       ps after global routing), and its run at 4 miss entries was stopped
       in its first steps to leave the machine's memory to CI and synthesis. ``dpf_idx_updq``, lowered to 8 entries, was
       stopped by hand in detailed routing with 2,817 violations at 4.1 GB.
       ``dpf_mif`` needed more than 10 GB in detailed routing at build 1
       twice and ``dpf_pfq_inflight`` stopped at 8 GB with about 8,000
       violations, and neither has been routed at its lowered size.
       ``dpf_pbuf``, ``dpf_str_ctx``, ``dpf_str_core``,
       ``dpf_idx_array_data``, ``dpf_pfq_filter``, ``dpf_hwc_rd`` and
       ``dpf_hwc_wq`` have no layout of this revision. The own logic of the
       split units and of the top level and the wires between units are not
       laid out.
   * - make gls
     - ``dpf_hwc``, ``dpf_rec``, ``dpf_csr``, ``dpf_pfq``, ``dpf_pbuf`` and
       ``dpf_str`` pass the smoke test with their netlist and the reset check
       from unknown state on ef82128. ``dpf_thr``, ``dpf_mif`` and
       ``dpf_ifl`` passed both on earlier RTL. ``dpf_idx`` passes the smoke
       test on ef82128 at 9.9 GB of the 10 GB limit, and its reset check
       passed only on earlier RTL.
   * - top/1/invall_lookups and top/0/invall_lookups
     - On build 1 (seed 1401) core 3 holds no valid or pending line when the
       lookups start, because its replay ran to the end of the chain
       without leaving one, so it has no lookup in cycles w-2 to w+4 and
       the stimulus check fails. The checks of the other three cores pass.
       The build 0 entry has not been run.
   * - CI run time
     - A clean-clone ``.ci/run`` of this revision (empty HOME, 5 jobs, beside
       a synthesis and a gate-level run on an eight-core machine) took 24
       minutes wall and 122 CPU minutes, so about 61 minutes or more on two
       cores, over the hour it must fit. The top-level builds and tests take
       64.2 CPU minutes of it with the evaluation files of builds 0 and 1 at
       -O1 (79.0 at -O0). No test length was cut, and the mutant builds do
       not reuse the unit builds.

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
     - ``make mutants`` holds 30 live rows of deliberate test bugs. Rows 28
       and 31 survive and are waived with their reasons in the table. Row 11
       left it when the region-end rule replaced its line, and row 41 was
       drawn in its place (seed name stream-mark-replacement).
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
   * - Kept addresses of a stream
     - A candidate waiting in the arbiter, or an address skipped after a late
       advance, can be pushed out of a stream's four kept addresses before its
       request is valid, so the core's lookup of it is a mismatch and a
       trigger (unit/str/late_clears_mismatch shows the second case).
   * - Catch-up compare
     - A history line that arrives after its core is more than eight lookups
       past it finds no match, and with ``kill_threshold`` at 0 a diverged
       catching-up stream lives until its core has looked up 38 lines.
   * - Start slot race test
     - unit/str/start_slot_race passes without the start-slot fix, so only
       unit/str/random_one to random_three catch that race.
   * - Write queue intake
     - The write queue's arrival order (224 references for 112 lines) keeps
       the reference of every line that joined a burst from behind until it
       reaches the head, and the head stays on a waiting line in every cycle
       in which its burst may form but the formed-request FIFO is full or no
       burst slot is free (300 to 400 of every 500 cycles at saturation). On
       top/0/region_end_saturation (seed 1303, a build with a probe on the
       queue) these references grew from 26 to 224 over the 3,500 saturated
       cycles with 55 to 60 lines queued, and the order filled just as the
       retires ended. With the
       plusarg ``+window=4000`` it filled at cycle 16,300 with 33 to 40 lines
       queued, the queue then took a line once per 4 to 5 cycles, cores
       waited at slot 11, 2,815 records were dropped and 3.692 records per
       cycle were measured. Marks are not held back while cores wait at slot
       11.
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
   * - Buffer banks of a lone core
     - By reading ``dpf_pfq_sel``: the arbiter gives port 0 to a candidate
       whenever port 0 has room, and a valid line counts as room because it
       can be evicted. The prefetches
       of a core that runs alone therefore all fill bank 0 and evict its
       oldest valid lines, which the walk needs next, while bank 1 stays
       empty. A stream holding more lines than half the buffer loses lines
       before use, which a late advance on a pending line caused before
       chosen addresses stopped matching at their request.
   * - Unit testbench seeds
     - With ``$urandom`` the plain and coverage builds of the stream unit
       testbench draw different stimulus from one seed, from the first lookup
       on and also with random initial state turned off
       (``+verilator+rand+reset+0``), so a seed does not fix the stimulus
       across builds. The Verilator mechanism was not found. With a generator
       of the testbench's own, unit/str16/level_skip took one address within
       the demand window of its lookup, so that change was not kept.
   * - Review finding R5 stimulus
     - top/0/r5_latency holds 116 of 128 prefetches in flight at its bursts
       (seed 502) against 112 required, and two other seeds held 113 and 114,
       so the margin depends on the seed. Its walks now give 26 to 37
       index-hit latency samples where the earlier walks gave about 1,300.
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
       lookups up to cycle w that did not hit, rather than exactly.
       top/1/invall_records relies on every record being placed two cycles
       after its retire, which holds only while four cores or fewer offer
       records, so it runs on build 1 alone. The reference model takes back
       the records of cycles w-1 and w only while the ring has not wrapped
       over the lines they completed.
   * - Top-level checks in reset
     - The top-level testbench checks the ready outputs only from cycle 4
       after a reset release, so cycle 3, the first ready cycle of section 7
       of the interface specification, is checked only by an assertion of
       ``dpf_top``. The first answer, acknowledge and APB cycles of that
       section are not checked.
   * - APB access in the reset window
     - A probe of ``dpf_csr`` behind the reset synchronizer (not kept) showed
       that a transfer whose setup phase is in cycle 0 or 1 after a reset
       release completes in cycle 3 decoded at offset 0x000, so a read of
       TABLE_SIZE returned ID and a write of CTRL was lost, both without
       PSLVERR. The address is taken only in the setup phase, while the
       registers are still in reset. Section 7 of the interface
       specification gives only transfers set up from cycle 2 on.
   * - Index updates at an invalidate-all
     - An update that reaches the index in the cycle of the command's pulse,
       or waits in an update queue then, is applied after the walker has
       cleared its row when that row is among the first the walker visits,
       and the entry outlives the command (seen at row 0 with a probe of the
       index unit testbench, not kept). The combiner hands the update formed
       by a placement in the cycle of the command's write to the index in
       the cycle of the pulse. Its pointer can name a slot of the open line
       that the command discards, which later records refill under the same
       sequence number, so the tag check does not catch it.
   * - Stream end before an invalidate-all
     - By reading ``dpf_str_ctx`` and ``dpf_pfq_sel``: the last candidate of a
       stream that ended at a region-end mark is not withdrawn, and the
       command kills only active streams, so that candidate can be requested
       while the command runs, against section 11.1 of the interface
       specification, and its line can then hit. Not run.
   * - Marks during invalidate-all
     - Section 5.1 of the interface specification drops a mark pending or
       requested while an invalidate-all is in progress, but ``dpf_hwc``
       drops marks only in the cycle after the command's write, so a mark
       requested later in the command is written.
   * - First clock edge
     - A reset that starts low resets flops in Verilator only at the first
       clock edge, so the top-level testbench holds assertions off until that
       edge and the csr and hwc unit testbenches start their reset high.
   * - Seed sweep
     - Sweeps with new seeds and drawn initial states (about 1,300 unit runs
       and 91 top-level runs over builds 0 to 3) found no fault of the RTL.
       The listed tests start from one drawn state each, except named seed
       entries.
   * - Coverage measure
     - Verilator places line points on statement blocks, toggle coverage is
       not measured, and the cover points see only the top-level ports.
   * - Gate-level reset check
     - The expected reset values come from the RTL run from four initial
       states, so a control bit the RTL itself leaves unreset is not flagged,
       and the register-file models treat an unknown enable as low.
