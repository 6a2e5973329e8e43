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
     - The recurring trace issues 0.341 prefetches per cycle against 2
       (top/0/saturation_short, seed 703, 1,000-cycle window, 23 cycles with
       two issues) and 0.311 over 4,000 cycles (``make accept``, seed 701),
       and HIST_STARVED rises in the window. Streams
       now survive their stored successors, but their first history lines
       arrive about 70 cycles after allocation, when the core is more than
       eight lookups past them. Earlier attempts reached 0.099 and 0.105.
   * - top/0/w2_fast_core
     - Beside twelve cores at the saturation rate, one core walking a chain
       at one lookup per cycle leaves the others' HIST_STARVED rising (102 to
       288 per core on the revision the test was written on), because the
       twelve cores starve of history reads without it too.
   * - top/1/region_end_short and top/1/region_end_long
     - Streams stop at region-end marks, but on the scan that ends before the
       recorded one a stream issues more than 16 leaves past the current end,
       and 4 (short) and 9 (long) streams of the follower are killed where
       none may be. The kills were not traced, and the catching-up kills of
       section 5.2 of the interface specification are the likely cause.
   * - top/1, top/2 and top/3 fill_lookup, fill_snoop and lookup_snoop, and
       top/0/e2e_chain and top/2/e2e_chain
     - LATE rises by one more than expected. A stream keeps its last four
       chosen addresses matchable until later choices push them out, so a
       lookup of a line whose request is already valid is a late match of the
       stream as well as a lookup of a pending (or snooped) line. The
       architecture keeps an address matchable only until its request is
       valid, so the stream engine must drop a kept address once the LLC
       request for it is valid.
   * - top/1/flush_asid, top/1/flush_vmid and top/1/flush_both
     - After the stream start changes the walks of the classes a flush keeps
       start a new stream on most lookups (27 allocations in about 41 lookups
       of one core) and hit only 10 to 19 of 40 to 46 lookups, where at least
       half must hit, and in flush_vmid and flush_both a kept class stops
       prefetching during the flush. The cause was not found.
   * - top/1/successors_at_once
     - After a core hits both stored successors of a recorded chain, the
       third line is never requested (seed 1204). It passed before the stream
       start changes, and the cause was not traced.
   * - unit/str16/random_one
     - The sixteen-core stream test passes in the plain build but fails in
       the coverage build of CI, whose drawn initial state differs, with two
       history reads that the model expected and the stream engine withheld
       (streams 57 and 58, seed 11). It was not traced.
   * - make synth
     - The whole default build misses 2.5 ns at the slow corner by 293.5 ps
       at 4,284 of 379,866 endpoints, without placement or wires. The worst
       paths run from a stream context's offer through the arbiter into its
       in-flight table, because the arbiter's take still reaches the contexts
       combinationally and the per-group registered copies of architecture
       section 15.2 are not built. Earlier attempts missed by 583.3 ps.
   * - make pnr
     - Build 1's layout has not passed with its default unit list, and of
       this revision only ``dpf_pfq_issue`` and ``dpf_pfq_sel`` are routed
       clean. ``dpf_mif`` meets timing after global routing but its detailed routing needs more
       than 10 GB (stopped at the limit with 8,975 violations in its second
       pass, the second attempt), ``dpf_pfq_inflight`` stopped at 8 GB with
       about 8,000 violations, ``dpf_idx_array_data`` has 6,873 pins against
       3,824 positions and ``dpf_idx_updq`` does not elaborate alone. Units
       whose RTL changed since their layout (``dpf_rec``, ``dpf_csr``,
       ``dpf_str_core``) were not laid out again, and
       ``dpf_ifl``, ``dpf_pbuf``, ``dpf_str_ctx``, ``dpf_hwc_wstream``,
       ``dpf_pfq_filter``, ``dpf_hwc_rd`` and ``dpf_hwc_wq`` were not run. The top level's own logic and the wires
       between units are not laid out.
   * - make gls
     - ``dpf_hwc``, ``dpf_rec``, ``dpf_csr``, ``dpf_pfq``, ``dpf_pbuf`` and
       ``dpf_str`` pass the smoke test with their netlist and the reset check
       from unknown state on ef82128. ``dpf_thr``, ``dpf_mif`` and
       ``dpf_ifl`` passed both on earlier RTL. ``dpf_idx`` passes the smoke
       test on ef82128 at 9.9 GB of the 10 GB limit, and its reset check
       passed only on earlier RTL.
   * - CI run time
     - A clean-clone ``.ci/run`` with an empty HOME and 6 jobs took 34
       minutes wall and 140 CPU minutes while layout and other builds shared
       the machine, so about 70 minutes on two cores, over the hour it must
       fit. That run failed on four checks that were fixed or marked after it
       (lint of build 3, the proof harness build, unit/str16/random_one and
       top/0/e2e_chain), and it was not repeated.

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
     - On one revision of top/0/region_end_saturation the write queue took a
       closed line only once per 7 to 8 cycles while half empty, so cores
       waited at slot 11 and dropped 284 records at the end of the trace. The
       same RTL of the recorder and combiner passes on this revision, the
       cause was not found, and marks are not held back while cores wait at
       slot 11.
   * - REFUSED bounds
     - REFUSED counts refused triggers together with the index hits and
       starts that the stream engine refuses, so the top-level check bounds
       each core by INDEX_HITS <= REFUSED + STARTED <= TRIGGERS rather than
       exactly.
   * - Reallocation tests
     - top/1/v2_realloc and v2_realloc_held start 10 streams where 2 would
       follow their chain, which was not traced, and their KILLED count
       assumes that no later trigger takes a filler's context first.
   * - Review finding R5 stimulus
     - top/0/r5_latency holds 117 of 128 prefetches in flight at its bursts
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
   * - Records during invalidate-all
     - The specification does not say whether a record retired during an
       invalidate-all enters a discarded open line, and no test retires then.
   * - Invalidate-all timing
     - The specification gives no cycle by which buffer lines are freed after
       an invalidate-all, so the test lets a lookup in the command's cycle or
       the next hit a line from before it.
   * - Top-level checks in reset
     - The third cycle after reset release is checked in neither direction,
       because section 7 of the interface specification can be read with or
       without the release cycle.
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
