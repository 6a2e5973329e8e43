.. ============================================================================
.. known_issues.rst : Failing tests, missed targets and unbuilt features
.. ============================================================================

========================
Downpour-PF Known Issues
========================

1 Failing tests and missed targets
==================================

Each test below is in a test list marked ``known-fail``. It runs, and its
failure is reported without failing ``make test`` or ``make accept``. The
last two rows are sign-off targets of make that miss their requirement. Each
line gives the test or target, what it shows and the reason.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Issue
   * - unit/idx/saturation_half
     - Review finding R4 at 1/2 sampling. One update and two hitting triggers
       per cycle for 100,000 cycles drop 1 of 200,102 sampled updates at
       seed 28 on this revision (``make test``, earlier revisions gave 1 to
       2), with 16-entry update queues per bank. The target is zero. In the
       drop traced at seed 28, one array received 17 updates in 20 cycles while
       triggers took it in 10 of them. A queue model of one bank gives about 5
       drops per 100,000 cycles at 16 entries, 0.02 at 24 and 6e-5 at 32,
       and at 1/4 sampling, the rate of the saturation run, about 3e-12 per
       update at 16. A 32-entry queue passed this test and a second seed, but
       it adds 27 kbit of flops (four pushes and four pops per cycle keep it
       out of the RAM macros) and doubles the queue multiplexers, so the
       queues stay at 16. No depth removes drops entirely, because nothing
       bounds how many sampled updates the hash puts on one array.
   * - top/0/accept_scan (make accept)
     - Accuracy. The 16-core range-scan trace, passed through each core's L1
       model (section 13.1 of the interface specification), in hinted mode
       at 1/4 sampling (seed 702) covers 75.7% of recurring misses against
       70% and reaches 66.4% accuracy against 75%. The largest loss is
       lines evicted unused beyond the end of the current scan (13.6% of
       issued lines), then late lines (7.6%) and lines evicted unused that
       another core held or had in flight when issued (3.8%). 5.8% were
       still held at the end of the trace (section 13.3 of the interface
       specification). No pinned lookahead reached
       the target on an earlier revision (``make curve``), the best being
       68.0% at lookahead 6 with 75.1% coverage, and the throttle holds the
       lookahead between 4 and 8. Three policy attempts before the trace
       change gave 67.1%, 65.2% and 67.9%, and the L1 filter gave 67.3%. The
       second attempt after it, a shared fill of one read for two cores
       (finding P6), was measured first and would have lowered accuracy, so
       it was not built (design review, section 7). Dropping every candidate
       whose line another core holds or has in flight would reach at most
       71.2% on an earlier revision (71.1% on this one) and take coverage
       below 70%. Reaching 75% probably needs a
       scan-boundary mark in the history or a choice among several
       pointers.
   * - top/0/accept_scan_unfiltered (make accept)
     - The same trace with every load at the ports, kept to show the change
       of trace. 77.5% coverage and 67.3% accuracy (seed 702).
   * - top/0/saturation (make accept) and top/0/saturation_short
     - Target two prefetch issues and four records per cycle with no drop other
       than sampling decisions. The recurring trace (every core replays chains
       recorded by other cores, a lookup and a retire every 4 cycles per core,
       throttle pinned at lookahead 16 and 1/4 sampling) presents 4.00 records
       per cycle with every drop counter unchanged over the window, but issues
       0.341 prefetches per cycle (341 issues, 23 cycles with two) in
       top/0/saturation_short of ``make test`` (seed 703, 1,000-cycle
       window). Over the counter interval around the window TRIGGERS rose by
       6,781, REFUSED by 3,103 (index refusals only, see the weaknesses),
       STARTED by 497, KILLED by 465, FILT_DEMAND by 904 and HIST_STARVED by
       27,618, so the test's check that HIST_STARVED stays unchanged fails as
       well. With kept addresses, catch-up and the one-first-line rule a
       stream now survives its successors, but a trace of core 0 shows its
       first history line arriving about 70 cycles after the allocation, when
       the core has made more than eight lookups past it, and streams are
       still started and killed about once per 30 cycles per core. The kill
       causes at full load were not split in the time available. The first
       attempt at the figure reached 0.099 and a second 0.105 (design review,
       section 9).
   * - top/0/r5_latency
     - On this revision the test fails its stimulus check: the walks bring
       only 26 of 128 prefetches in flight to the trigger bursts (peak 107),
       against the seven eighths it needs, while the latency itself holds
       (350 index-hit samples, maximum 6 cycles, none over 6). The walks'
       lookups are triggers for about 70% of the lookups, as on the earlier
       revision, but the one-first-line rule of the interface specification
       (section 5.2) now refuses most of them, so far fewer first successors
       are issued (1,898 prefetches against about 3,240). Why so many walk
       lookups still match no stream was not found in the time available.
       The test is not marked known-fail, because it passed before.
   * - top/1/flush_asid
     - On this revision the walks of the two classes that the flush keeps
       hit only 12 of 40 and 19 of 46 lookups after the flush, where at
       least half must hit. The test passed before the stream start changes.
       A copy without the first-line kill (96 cycles from allocation) and
       the 38-lookup kill failed with the same hit counts, and the cause was
       not traced in the time available.
   * - top/0/w2_fast_core
     - Stream starts beside a fast core. Twelve cores run the recurring
       saturation trace while a thirteenth looks up a chain that another core
       recorded, one lookup per cycle (seed 707, 1,000-cycle window). HIST_STARVED rose by
       102 to 288 on each of the twelve cores, against the target of no
       change. The fast core's REFUSED rose by 720, within its 1,313 lookups
       that could hit the index, while 416 of its streams started and 416
       were killed. The twelve cores' streams starve on this revision without
       a fast core too (top/0/saturation_short), so the test cannot yet tell
       the fast core's share of the history reads.
   * - top/1/w1_first_successor
     - Late match of a first successor. A core looks up the head of a
       recorded chain, an index hit, and its first successor 4 cycles later,
       before the first prefetch is valid. The successor must be a late match of the new
       stream, so TRIGGERS and STARTED must each rise by one, but both rose
       by two (seed 908). With 3 cycles between the lookups, where the
       successor is a trigger of its own, TRIGGERS rose by two as required.
   * - top/1/region_end_long
     - The stream engine does not yet stop at a region-end mark, so a scan
       past the recorded scan's end prefetches the mark value as a line and
       7 of the lines recorded after the scan's region (seed 1302).
   * - top/0/region_end_saturation
     - Sixteen cores presenting two-record regions at four records per
       cycle drop no record through the 2,000-cycle window, but 284 records
       (16 to 21 per core) are dropped within the last 51 records of each
       core as the trace ends, against none allowed, while the 52 marks
       written, MARKS_DROPPED (6,812) and the 128 regions that lost every
       record add up to the 6,992 region ends (seed 1303).
   * - make synth
     - The whole default build, linked as one block and timed at the slow
       corner without placement or wire parasitics, misses 2.5 ns by
       583.3 ps at 97,151 of 359,142 endpoints. The failing endpoints lie in
       three units. In ``dpf_pfq`` (4,723 failing, worst -583.3 ps) every
       worst path starts at one flop of ``dpf_str``, runs through an
       eight-level buffer tree (590 ps), a serial chain of 16 five-input AND
       gates (820 ps), a fan-out to the 64 contexts and a context's offer,
       into the arbiter's selection stage (950 ps). In ``dpf_str`` (92,076
       failing, nearly every flop of the contexts, worst -322.5 ps) the same
       chain fans out to the context state. In ``dpf_pbuf`` 352 endpoints
       failed by up to 121.3 ps on that run. A timing run of the buffer
       alone with its kill and reallocation inputs made late points to the
       line links and event valid bits behind those inputs, which come from
       the stream engine's context logic. The buffer now registers both
       inputs, but the whole block has not been synthesized again, so
       ``make synth`` has not confirmed the fix. The
       stream engine's choice was cut into two registered stages and the
       admission and write-queue paths were fixed, but the chain and the
       arbiter's combinational take of an offer remain. The index cache now
       maps as sub-units (arrays and update queues mapped once) in about 4.5
       processor minutes and meets timing with +160.7 ps, and the combiner
       meets it with +227.8 ps. This is the second attempt at the clock, so
       the miss is listed here.

   * - make gls
     - ``make gls`` runs build 1 one unit at a time. On this revision
       ``dpf_thr``, ``dpf_rec``, ``dpf_csr``, ``dpf_mif``, ``dpf_ifl`` and
       ``dpf_pfq`` passed the smoke test and the reset check, ``dpf_idx``
       passed the reset check but its top-level build was stopped unfinished
       after more than an hour in Verilator, and ``dpf_hwc``, ``dpf_str`` and
       ``dpf_pbuf`` were not run for lack of time, so the target with its
       default list has not passed. The reset
       check holds every input idle and compares only the output bits that
       the RTL sets from all four initial states, so a control bit that the
       RTL itself leaves to its initial state is not checked, and the
       register-file models treat an unknown enable as low. The memory limit
       holds the address space of each process of a step, not their sum.

2 Sign-off not complete
=======================

The following parts of the sign-off are incomplete, or carry a caveat.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Feature
     - State
   * - Formal proofs
     - ``make formal`` runs three SymbiYosys proofs at small sizes, each
       followed by a Verilator run of the same properties as concurrent
       assertions. The buffer proof (one core, 4 lines, 4 in-flight indices,
       addresses from 8 lines, one data byte) is unbounded (abc pdr). A line
       is hit only with the data of a clean fill of its latest prefetch and
       with no snoop, lookup or invalidate-all since that request, no address
       is held by two lines, a fill is written only to the line that holds its
       own in-flight index and address, and every lookup and snoop is answered
       in cycle t+2. The index array proof (two rows per array) is unbounded
       (k-induction, k = 12). With a trigger in every cycle that the array is
       not held, at most 8 cycles in a row pass with an access waiting and none
       served. It assumes that the victim buffer is drained in every cycle.
       The combiner proof (one core, 8-line write queue, 64-line ring) is
       bounded at depth 20 (smtbmc with bitwuzla). A local answer for the
       line of one tracked record carries the recorded address, an answer to
       a read sent after the record was taken includes it, a read outside the
       window or for a core that is not built is stale, a read beyond the
       open line is answered as not yet written, every answer echoes its
       read's line slot and sequence number, the ring reports a read in
       progress while one is open, no memory read starts while the ring is
       held, and no memory read of the line is sent before its write burst. Not
       proved: the 18k-cycle bound for queued updates and installs, drains,
       ring resets and ring wraps in the combiner, the contents of answers from
       memory, the buffer's victim order and events, and larger sizes.
   * - Layout
     - ``make pnr`` lays out build 1 one unit at a time, and the units past
       40,000 cells as their sub-units. ``dpf_thr``, ``dpf_rec``, ``dpf_csr``,
       ``dpf_pfq_rsv``, ``dpf_pfq_sel``, ``dpf_str_core`` and ``dpf_str_hist``
       route with no router violation and no negative slack at WC and BC.
       ``dpf_mif`` met timing after global routing and was stopped by the
       system out of memory in detailed routing (8.7 GB) while a CI run shared
       the machine. ``dpf_ifl`` was stopped in detailed routing, with 10 hold
       endpoints at -7.9 ps at BC left by the repair after global routing, and
       ``dpf_pbuf`` (57,034 cells) in global routing, both by hand when the
       time for layout ran out. ``dpf_pfq_issue`` is now placed at 25%
       utilization, where its 1,802 pins fit 2,168 positions, but it has been
       taken only through pin placement. The other sub-units of ``dpf_pfq``,
       ``dpf_str``, ``dpf_hwc`` and ``dpf_idx`` have not been run, and
       ``dpf_pfq_filter``, ``dpf_hwc_rd`` and ``dpf_hwc_wq`` are past 40,000
       cells with no smaller piece that the flow can take without a wrapper. So
       the target with its default list has not passed. This is the second
       attempt at the layout, so the miss is listed here. Only one instance of
       ``dpf_rec`` and of ``dpf_str_core`` is laid out. The own logic of the
       split units and of the top level and the wires between units are not
       laid out at all. Antenna rules are not checked, because the flow has no
       antenna diode cell for ASAP7.
   * - Mutants
     - The table of ``make mutants`` holds 30 live rows and 10 rows whose
       lines are gone. Row 19
       left the table when the combiner's close buffer was removed, and row
       38 was drawn in its place (``draw.sh``, seed name
       combiner-rework-replacement) and is killed by unit/csr/counters.
       Rows 28 and 31 survive and are waived with their reasons, so CI runs
       the rows of every unit. Rows 21 and 34 left the table when the index
       admission took over the trigger lanes, and rows 39 and 40 were drawn
       in their place (seed name idx-admission-replacement). Row 39 is
       killed by unit/thr/random and row 40 by unit/str/random_one. Nearly
       all of the run time is the testbench builds, one per row, compiled
       through ccache. The test of row 3
       (unit/idx/victim_room) holds the victim requests of the index arrays
       from the testbench, because the victim output has no ready signal.

3 Weaknesses
============

The following weaknesses were found by reasoning or by probes and are not
fixed.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Area
     - Weakness
   * - Region-end marks
     - Every ring check reads MARKS_DROPPED first, but the counter is global,
       so the marks found are added up against it only where every core with
       region ends is drained and its ring has neither wrapped nor moved
       (the region-end tests alone), and successor counts are checked only in
       index entries written to memory, of which the region-end scans write
       none. Sequence numbers are predicted without marks, so the recurrence
       oracle's ring window reaches back up to one line per 12 marks further
       than the block's.
   * - Acceptance accounting
     - A snoop of a line that the testbench still holds, but that a full
       bank may already have evicted, is counted as snooped. The EVICTED
       counters may therefore exceed the testbench's evicted count by those
       snoops (182 in the mixed trace), and the check allows that.
   * - Region-end marks in the RTL
     - The combiner writes marks and sends index updates with a successor
       count of 0, 1 or 2 (interface specification, section 5.1), but the
       index array still stores a count of 2 for every update, and the stream
       engine does not yet stop at a mark. Until it does, a stream that reads
       a mark prefetches line 0xFF_FFFF_FFFE, and top-b1/e2e_chain fails for
       that reason. In the
       combiner's unit testbench the cycle in which each mark is placed is
       taken from the design and every rule around it is checked, so the
       order among several pending marks is not predicted independently.
   * - Port budgets
     - The maximum input and output delays of ``syn/dpf.sdc`` each take a
       fifth of the cycle at every unit boundary, so a path between units is
       bounded by neither unit's layout alone. Only ``make synth`` times
       such paths, without wires. The port delays are referred to the clock at
       one flop of the unit, which stands for the neighbour's flop on the
       same tree. The skew between that flop and the others of the unit is
       timed, but a neighbour whose tree is shallower or deeper than the
       unit's own, as at the block's top level, is not.
   * - Timing
     - ``make synth`` buffers each unit netlist alone with the OpenROAD
       resizer, so a net between units ends in one input buffer per unit
       instance and is not repaired across the boundary. 82 slew violations
       remain in the linked block, reset recovery and removal are not
       checked, ABC's area script does not resize gates, and no repair of
       setup paths is run. Every prefetch buffer is linked to the netlist of
       core 0, which differs from the others only in one snoop-mask bit. The
       enable of each index array drives its 27 RAM macros from one gate
       until layout buffers it (882 ps in the per-unit timing of ``make
       synth``).
   * - Stream policy
     - Findings P6, P7, P9, P10, P12 and P16 of the reviews of the
       run-ahead policy are not fixed (design review, sections 4 and 5), and
       section 5.2 of the interface specification states their outcomes. P6 is
       a consequence of the rule that no line has two prefetches in flight. A
       shared fill of one read for both cores was measured on the range-scan
       trace (``make accept``, line accept_scan) on an earlier revision. In
       that run, of 468 candidates dropped for another core's read, 117 would
       have been hit, so accuracy would fall from 66.5% to 65.7% while coverage
       rose from 76.2% to 78.0%. On this revision 94 of 328 would have been
       hit, and accuracy would fall from 66.4% to 65.9%. It was not built
       (design review, section 7). P7 and P16 let a stream that has left the
       demand's path issue two lines beyond its depth for each detached line
       the demand finds, and one for each line taken before a late advance and
       dropped after it. P9 makes a lookup of an address the arbiter has taken
       a mismatch and a trigger. P10 makes misses on lines snooped ahead of the
       demand count towards the kill. P12 lets lookups out of program order
       detach lines and turn removed addresses into triggers, bounded by the
       held count at twice the lookahead. P13 is fixed in the arbiter alone
       (unit/pfq/p13_wait_lookup). With that fix the former walks of
       top/0/r5_latency, one lookup per 7 cycles on every core from the start,
       brought the in-flight table to at least 91 of 128 at the bursts (peak
       100), because the arbiter no longer requests lines that the core has
       already missed, so the walks were rewritten (review finding R5
       stimulus, below). Run outside the test list with the former walks at
       gaps of 6 and 10 cycles, the table held at least 68 and 65 at the
       bursts, and at the gap of 10 cycles two first successors were
       requested after 7 cycles. That case was not analysed.
   * - Detached lines
     - A late advance sets the run-ahead count to zero while the events of the
       detached lines still arrive and lower it again. The stream engine now
       keeps an exact count of the lines each stream holds (issues less events)
       and offers nothing while it holds twice its lookahead or more, which an
       assertion checks, so the excess is bounded by the lookahead rather than
       removed. Charging the events of detached lines first stalled a stream
       whose detached lines sat in the L1 (unit/str/p1_l1_lines).
   * - Latency samples of unknown index state
     - Until the latency monitor changed, top/0/random, top/0/reset_mid,
       top/2/random, top/3/random and top/3/reset_mid failed on triggers
       whose index contents the monitor cannot know and whose successor was
       requested 9 to 13 cycles after the lookup handshake. All five now
       pass. Four such samples of builds 0, 2 and 3 were traced cycle by
       cycle in a copy of the design with printouts, and none is a late
       first successor. Each trigger was admitted and missed the index, so
       it started no stream. A stream of the core that was already running
       then requested the trigger line and, one or two cycles later, its
       recorded successor as ordinary issues, which section 5.2 of the
       interface specification exempts from the bound. In build 2 core 0,
       trigger 00411dac60 at cycle 12514 missed the index in cycle 12518, and
       stream 0 requested the trigger line in cycle 12523 and the successor in
       cycle 12524. The monitor still misses an array hold whose eight cycles
       include a retry.
   * - Chain test timing
     - Under the run-ahead policy of section 5.2 of the interface
       specification the stream requests the
       fourth chain line of e2e_chain only when the demand hits the second,
       7 cycles after that lookup, and the core looks the fourth line up 66
       cycles after it. A fill must arrive before the lookup cycle, so an
       LLC latency of 59 or 60 cycles, within the testbench's range of 40
       to 60, leaves the line pending, and section 5.3 of the interface
       specification makes it a miss
       counted in LATE. The test therefore requires every chain line after
       the head to be hit or found pending, and LATE of the replaying core
       to equal the lookups of pending lines that the testbench saw. With
       seed 214 at build 1, outside the test list, 38 lines hit and one was
       found pending. A stream that trails a dependent walk at the longest
       LLC latency can lose a line in this way.
   * - CI run time
     - CI runs test, lint, elab, coverage, formal and mutants in one make with
       one job per core (``CI_JOBS`` overrides it). A clean-clone run with an
       empty HOME and eight jobs took 74 minutes and 203
       CPU minutes (user 11,579 s and system 611 s) on a machine shared with
       layout runs, so about 102 minutes on two cores. The two-hour limit
       holds, but the hour that CI must fit is missed, and so is the half
       hour it aims at. The growth since the revision before (182 CPU
       minutes, on a quiet machine) is mostly the seven new top-level tests
       and the contention of the shared machine. The largest
       items are the mutant builds (about 25 CPU minutes), the top-level
       tests at builds 0 and 2, the four top-level builds (6 to 8 minutes
       each at -O0, since -O1 did not finish one generated file in 10
       minutes) and the combiner's bounded proof. No test was shortened,
       because every top-level test stops soon after its case and about half
       of each build-0 and build-2 test is the invalidate-all that clears
       the table.
       A top-level mutant finds none of its test build's files in ccache,
       because Verilator numbers its temporaries afresh and every file
       includes the model's class header precompiled. Compiling the 20
       files of build 1 that hold the design's evaluation at -O1 cut the
       smoke test from 11.5 to 3.2 CPU seconds for about 110 s more compile
       time, which is not yet part of the build.
   * - Stream engine area
     - Each stream keeps three history lines (36 addresses) in flops, sized
       for an AXI read latency of 80 cycles, which about doubles a context
       in a generic Yosys mapping (2,398 to 4,996 cells, 765 to 1,600
       flops). The engine therefore grows where the history supply was meant
       to leave it unchanged, and a per-core array behind a RAM wrapper was
       not tried. The response path decodes 64 contexts and compares 48-bit
       sequence numbers in one cycle. ``make synth`` times it only without
       placement and wires.
   * - Combiner area
     - ``dpf_hwc`` maps to about 240,000 cells. Its largest parts are the
       open lines and the per-core closed-line registers with their read
       multiplexers, the write queue's entry keys in flops with two
       112-entry compare arrays, and the read path. Writing closed lines
       straight into the queue RAM saved 26,000 cells but lost 698 ps of
       slack and dropped records at 16 cores and 120-cycle B latency.
   * - Arbiter and buffer area
     - Each core's buffer data takes 22 fakeregfile_32x46 macros for 16 Kbit
       (``make synth``), because the platform has no two-port macro under 32
       rows and two full-line fills per cycle need at least 23 columns of 46
       bits. The
       twelfth column of each bank is kept in flops. The arbiter's candidate
       stage still looks up kills with a 64-to-1 multiplexer per candidate.
   * - History reads through the metadata manager
     - 24 history read IDs carry one line per 3 cycles only up to an AXI read
       latency of about 68 cycles, against the 80 cycles the stream engine is
       sized for. This was derived from the manager's RTL, not measured
       through it. The combiner now holds four read tags more than the
       manager's IDs, measured alone at 0.366 lines per cycle by
       unit/hwc/read_budget (``make test``).
   * - Ring-register writes
     - A ring-register write is held with PREADY low until no history read
       of the ring is in progress, which can keep APB busy for the AXI read
       latency plus the stream engine's queue. The held write and the drain
       are checked in the unit tests and by top/1/v2_drain_move.
   * - Verilator expansion
     - Without ``-fno-expand``, Verilator evaluates ``$urandom`` more than
       once in an assignment to a slice of a wide packed array at a variable
       index, so the slice mixes bits of two draws. The buffer testbench
       draws its probe addresses that way, so a probe can be an address
       outside its pool. The checks stay correct, but the probes are spread
       wider than intended. The option stays off, because with it the
       top-level tests ran about 30% longer at -O0 while the build saved only
       about 7% (``make top-b1``).
   * - Latency figure
     - The top-level latency checker runs in every top-level test. It knows
       an index entry for certain only at 1/1 sampling, with the update
       settled for 200 cycles and no more than eight addresses ever written
       to the set since the last invalidate-all. Elsewhere it takes any
       recorded successor of the trigger line as its first successor. A
       sample over 6 cycles fails the test unless the successor may have
       been filtered, another trigger or short resources may have refused
       the trigger, or a bucket fill may have started the stream. Where the
       index state of the trigger is unknown, the sample may also be an
       ordinary issue of a stream after the trigger missed the index or
       matched a queued address. Such samples are judged per core at the end
       of the test. They fail it when INDEX_HITS exceeds the triggers
       answered within 6 cycles plus those whose expected successor may have
       been filtered plus REFUSED, because an index hit that the stream
       engine refuses issues no first successor. A trigger that missed the index but saw a stream's
       ordinary issue within 6 cycles counts as answered, so this check
       can miss a late index hit. Refusals are counted per core only, so
       refused index-resident triggers are reported beside the REFUSED
       counters rather than matched one by one.
       Takes, drops and skips of stream addresses are not seen at the
       ports, so a lookup on a line that a recorded history places within
       64 records after one of the core's last eight lookups may be a late
       match. Its sample over 6 cycles is judged per core in the same way,
       even where the index is known to hold the line. A lookup on the
       successor of a possible index hit of the core in the 3 cycles after
       it is not taken as a late match of the new stream. An index hit
       within 128 cycles of a possible start of the same core that a later
       lookup may have confirmed is taken as possibly refused, since the
       testbench cannot see when the first history line returns. A sample
       of a lookup that a test names in advance (top/0/r5_latency) is never
       excused as a late match.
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
   * - Review finding R5 stimulus
     - top/0/r5_latency (``make test``, seed 502) brings at least 117 of 128
       prefetches in flight to every trigger burst, against the 112
       required. At the test's 60-cycle LLC latency the two ports keep at
       most about 120 ordinary prefetches in flight, so the margin cannot
       grow much. Every core walks its chain at one lookup per 20 cycles
       until its stream leads by the lookahead, then at one per 10 cycles,
       and at one per 7.5 cycles in the 16 lookups before each burst, which
       asks for slightly more than two issues per cycle. Over the walk 3,863
       prefetches were issued and 3,768 used, 51 lookups were late (while
       the leads grew), and the demand rule dropped none. Run outside the
       test list, seeds 511 and 512 held at least 114 and 113 at the bursts,
       and seed 512 had 221 late lookups and 130 demand-rule drops, so its
       leads ran out in places. That was not analysed. With one fast window
       from the first burst to the last, seed 511 held only 110. Because the
       streams keep ahead of their cores, the walk gives about 26 to 37
       index-hit latency samples where the former walks gave about 1,300.
       On seed 512, three samples over 6 cycles (up to 13) were excused by
       the scoreboard as possibly refused.
   * - Counter checks
     - Every top-level test compares the counters with the testbench's
       counts at its end, read while no prefetch, lookup, retire, snoop or
       metadata read crosses the ports. ISSUED, USED, GATED and
       STRAY_OR_ERROR are exact. RECORDS and DUPLICATES are exact unless the
       record FIFO may have been full, and their sum with REC_DROPPED is
       exact. The others are bounds, because the events behind them are
       not seen at the ports. TRIGGERS and LATE depend on the queued
       addresses of the streams, INDEX_HITS, REFUSED, STARTED and the
       update, fill and victim counters depend on the LFSR sampling
       decisions and the index contents, EVICTED on the context allocation
       that decides the victim, KILLED on the mismatch counts, and SNOOPED
       and POISONED on whether a line was evicted first.
   * - Records during invalidate-all
     - The specification does not say whether a record retired while an
       invalidate-all runs enters a discarded open line. The invalidate-all
       test stops retiring before the command and resumes once it is done,
       so such records are not tested.
   * - Coverage measure
     - Verilator places a line point on each statement block rather than on
       each source line, and a continuous assignment carries no line point,
       only branch points for its conditional operators. Toggle coverage is
       not measured. The cover points see only the top-level ports, so the
       ring wrap and the stream head that reads a line in the combiner have
       none. The cover point for an in-flight table of 120 or more entries
       is compiled only into builds whose buffers can hold 120 lines,
       because every prefetch in flight holds a buffer line and build 1 has
       64, so the build-1 coverage leaves it out. It is reached at build 0
       by top/0/inflight_full, which pins the LLC latency at 80 cycles,
       outside the 40 to 60 of the other tests, because at 60 cycles two
       issues per cycle keep at most about 122 prefetches in flight.
   * - Invalidate-all timing
     - The specification gives invalidate-all no cycle by which buffer lines
       are freed. The invalidate-all test lets a lookup handshaked in the
       cycle the MAINT_CMD write completes, or the cycle after, hit a line
       from before the command, and sends no snoop between the command and
       its completion, because the reference model cannot place the cycle at
       which the lines are freed.
   * - Flush fills dropped
     - The flush tests do not check FILLS_DROPPED for bucket fills requested
       while a table walk runs.
   * - Seed sweep
     - New stimulus seeds, each run from a new drawn initial state on the
       binaries of ``make unit-<name>`` and ``make top-b<build>`` outside make,
       found no fault in the RTL on the unit testbenches of ``dpf_pbuf`` (310
       runs), ``dpf_csr`` (208), ``dpf_mif`` (200), ``dpf_hwc`` (192),
       ``dpf_rec`` (90), ``dpf_ifl`` (88), ``dpf_thr`` (75), ``dpf_str`` (71),
       ``dpf_pfq`` (29) and ``dpf_idx`` (2), and on top-level builds 1 (36
       runs), 2 (27), 3 (27) and 0 (1). Besides the first-edge failures of the
       next row, a stray that unit/mif/stray sent in the last cycle before its
       count check was counted after it (7 of 40 seeds before the change), so
       the testbench now pauses injection before that check. Failing seeds of
       ``dpf_csr``, ``dpf_hwc`` and ``dpf_mif`` stay in their test lists as
       named entries, and the other listed tests pass no ``+verilator+seed``,
       so they start from one drawn state.
   * - First clock edge
     - A reset that starts low gives the flops behind it no falling edge at
       time zero, so Verilator resets them only at the first clock edge, where
       11 of 16 drawn states failed at the top level (behind the reset
       synchronizer), 27 of 104 sweep runs of ``dpf_csr`` (``port_ready`` high
       in reset) and 23 of 96 of ``dpf_hwc`` (address checks of the write queue
       RAM). The top-level testbench holds assertions off until that edge has
       passed, and the ``dpf_csr`` and ``dpf_hwc`` testbenches now start their
       reset high and drop it at time zero (104 and 96 new runs passed). On a
       copy with the reset held low from time zero, the testbenches of
       ``dpf_rec``, ``dpf_thr``, ``dpf_ifl``, ``dpf_mif``, ``dpf_pfq``,
       ``dpf_pbuf``, ``dpf_str`` and ``dpf_idx`` (its directed tests) passed
       402 runs with new drawn states, and the other 3 were
       unit/pfq/p13_wait_lookup failing as listed. The idx_one testbench was
       not run so, and the RAM testbench has no reset.
   * - Kept addresses of a stream
     - A stream keeps its last four chosen or skipped addresses matchable.
       A candidate that waits in the arbiter for a credit, a buffer line or
       an in-flight entry can be pushed out by four later choices before its
       request is valid, and an address skipped after a late advance can be
       pushed out by a burst of choices that the stream's counts allow
       before its core reaches it. The core's lookup of such an address is
       then a mismatch and a trigger (unit/str/late_clears_mismatch shows
       the second case). Blocking choices while a skipped address is the
       oldest kept one was tried and stalled streams whose core skips lines
       in its L1, so it was withdrawn.
   * - Stream refusals in REFUSED
     - REFUSED counts refused triggers together with the index hits and
       starts that the stream engine refuses (interface specification,
       section 5.2), and the ports cannot tell them apart. Every index hit is
       started or refused and every start comes from an admitted trigger, so
       the top-level counter check bounds each core by INDEX_HITS <= REFUSED
       + STARTED <= TRIGGERS. The latency report lets the index hits of a
       core that were not served within 6 cycles number up to its REFUSED,
       and the overload run of the saturation tests accepts FILLS plus
       FILLS_DROPPED anywhere between the on-chip misses implied by the
       smallest and the largest number of engine refusals. Only the stream
       engine's unit test checks the refusals one by one.
   * - Reallocation tests
     - top/1/v2_realloc, v2_realloc_stale, v2_realloc_held and v2_drain_move
       hold three filler streams that are never confirmed, so each is killed
       as a catching-up stream once the follower has looked up more than 38
       lines since its allocation (interface specification, section 5.2). The
       tests therefore expect KILLED of the follower to rise by exactly 4 (the
       failed or stale stream and the fillers) or, after the ring move, by
       exactly 3. Each filler chain is followed by 39 records that are never
       looked up, so no catch-up compare can match. The count assumes that no
       later trigger takes a filler's context before its kill, which the ports
       do not show. v2_realloc and v2_realloc_held (seeds 902 and 905) start
       10 streams where the walk of a recorded chain at one lookup per 40
       cycles should need 2, and v2_realloc_stale starts 2. Where the 8 extra
       starts come from was not traced, and the tests check only that at
       least 2 start. v2_realloc_held releases the held read 4 cycles after
       the new stream's trigger, so that it returns into the reallocated
       context while the new stream's own first read stays within the read
       bound.
   * - History starvation test
     - top/1/hist_starved runs its history reads at 76 cycles, inside the
       80-cycle read bound, with the LLC pinned at 40 cycles so that the
       first successor is hit before the first history line returns. A
       slower read would be a first line later than the bound plus the
       request path, which kills the catching-up stream before it is counted
       as starved. The test also expects KILLED of the follower to stay
       unchanged.
   * - Start slot race test
     - unit/str/start_slot_race starts streams on one core in consecutive
       cycles while history requests are taken at random, but it passed with
       the start-slot fix removed. The random tests (unit/str/random_one to
       random_three) fail without the fix, so they are what covers it.
   * - Catch-up compare
     - A catching-up stream compares each history line with the last eight
       lookups of its core when the line arrives. When the core is more than
       eight lookups past a line, that line finds no match, and only a later
       line can end the catch-up. A stream whose every line was compared
       without a match is killed only once its mismatch count has reached
       the kill threshold, so with ``kill_threshold`` at 0 such a stream
       lives until its core has looked up 38 lines.
   * - Top-level checks in reset
     - The scoreboard checks every port while ``rst_ni`` is low, in the
       cycle it rises and in the two cycles after, and from the fourth cycle
       after it that the never-stall ports are ready. The third cycle after
       the release is checked in neither direction, because the three cycles
       of section 7 of the interface specification can be counted with or
       without the release cycle. The check starts after the first clock
       edge (row First clock edge), and on the LLC response port, which has
       no ready, it checks the peer.
