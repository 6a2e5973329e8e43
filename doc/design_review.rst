.. ============================================================================
.. design_review.rst : Design review findings and their coverage
.. ============================================================================

=========================
Downpour-PF Design Review
=========================

1 Findings
==========

The plan was reviewed against the requirements by reviewers who worked
concrete cases through it. Every finding below was fixed in the plan before
the RTL was written. The table gives, for each finding, the failing case, its
severity, the fix and the test or run that covers it. A test named here is a
unit test (``unit/<unit>/<test>``) or a top-level test (``top/<build>/<test>``)
of ``make test``. Where the covering test does not exist yet, or fails, the
table says so and the case is in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A lookup hit frees buffer line 5 one cycle late, while an allocation
       takes line 5 for prefetch Y in the same cycle. The old fill then lands
       as valid under Y's tag. A snoop at the same moment does the same.
     - Critical
     - A hit frees its line in the tag-match cycle. Lines matched by a lookup
       or snoop in the current cycle are not chosen as victims while another
       line is free. Each pending line keeps its in-flight index, and a fill
       carrying another index is discarded.
     - unit/pbuf/r1_lookup_m1, r1_lookup_0, r1_lookup_p1, r1_snoop_m1,
       r1_snoop_0, r1_snoop_p1, and the buffer assertion ``a_fill_own_index``
       that a fill writes only a line holding its own in-flight index.
       Pipeline Murphi model (``make model``).
   * - R2
     - Core 0 fetched L itself, a stream prefetches L into the buffer, core 0
       upgrades L without a snoop to its own buffer, writes and evicts it,
       then loads L and hits the stale buffer copy.
     - Critical
     - Home node contract: every ownership request, the buffer's own core
       included, is preceded by an invalidating snoop covering every buffer
       that may hold the line. Checked in the Murphi message model.
     - unit/pbuf/own_upgrade, top/1/r2_upgrade, Murphi message model (``make
       model``).
   * - R3
     - Reset one cycle after a snoop handshake loses the acknowledge. Reset
       after an AW accepted under W backpressure misaligns the W stream. A B
       from before the reset arrives on a reused ID.
     - Critical
     - Reset contract: the peers reset their channel state with the block,
       memory contents kept. Prefetching stays off after reset until an
       invalidate-all completes.
     - top/1/reset_mid with the AXI protocol and snoop-acknowledge checkers,
       then a lookup in cycle 3 after the release, the first cycle that
       section 7 of the interface specification opens the ports in.
       top/1/reset_ports and top/3/reset_ports (at 4 and 16 cores) hold a
       lookup on every core, a retire or hint on every core and a snoop
       valid from the release, and check that every ready is low in cycles
       0 to 2 and high in cycle 3 and that each request is taken in cycle 3.
       Their APB read has its setup phase in cycle 2 and must complete in
       cycle 4, and a stray response on both LLC ports in cycle 3 is
       counted. top/1/reset_hold_outputs holds requests valid on core 0's,
       the snoop and the APB port while ``rst_ni`` is low. In every
       top-level test the scoreboard checks that every valid, ready and
       acknowledge output, ``pready`` and ``irq_o`` are low in reset and in
       cycles 0 to 2 (``pready`` also in cycle 3), and that every ready is
       high from cycle 3. The units are reset in traffic
       by unit/mif/reset, unit/pfq/reset, unit/idx/reset_mid,
       unit/csr/reset_midway and unit/pbuf/reset_mid_traffic.
   * - R4
     - At 1/4 sampling, one update (two array accesses) and two hitting
       triggers (read and LRU write each) need six accesses of four per cycle.
       Update queues overflow on the saturation trace.
     - Critical
     - LRU ages in flops, so a lookup is one read. Each bank is two 1RW
       arrays, eight accesses per cycle. Saturation held at 1/4 sampling, and
       1/2 fits.
     - unit/idx/saturation_quarter passes with no drop in 100,109 sampled
       updates (seed 27, ``make test``), and unit/idx/saturation_half drops 3
       of 200,102 in the coverage build (seed 28, known issue). At the top level UPD_DROPPED, like every
       drop counter, stays unchanged over the window of
       top/0/saturation_short at 1/4 sampling (seed 703). That test fails on
       its issue rate and HIST_STARVED and is a known issue.
   * - R5
     - Three index-hit triggers in one cycle, two triggers in one bank, or a
       core triggering in consecutive cycles with its bank all pending. The
       first successor issues after cycle 6, or the refused trigger silently
       leaves the latency figure.
     - Major
     - Five-cycle trigger path with one retry cycle for an array conflict.
       Admission reserves a port slot, an in-flight entry and a buffer line.
       Ordinary issue leaves one non-pending line per bank and four in-flight
       entries. Refused triggers are counted and reported beside the latency
       maximum.
     - unit/idx/conflict, unit/pfq/rsv_grant, unit/pfq/head_latency, and
       top/0/r5_latency (four hits in two cycles, a same-bank pair and one
       core triggering in three consecutive cycles at lookahead 16, with the
       in-flight table near full). It reports the latency maximum beside the
       index hits and REFUSED. Refused index-resident triggers are counted
       per core only (known issues, latency figure). On this revision (seed
       502, ``make test``) the maximum was 6 cycles over 27 index-hit
       samples, with at least 116 of 128 prefetches in flight at the burst
       lookups and no trigger refused. The background walks keep their
       streams ahead of the cores (known issues, review finding R5
       stimulus).
   * - R6
     - A dependent 40-leaf chain at 60-cycle LLC latency. Late, evicted,
       snooped or dropped prefetches never return to the stream, so its count
       sticks at the lookahead and duplicate streams start.
     - Major
     - Every issued line ends in exactly one hit or release event with stream
       and generation. A miss on a pending line is late for that stream, and
       neither a mismatch nor a trigger.
     - unit/str/r6chain, r6late, r6fast, top/1/r6_chain40.
   * - R7
     - At 60-cycle B latency, 14 single-line write IDs carry 0.23 lines per
       cycle against 0.33 needed. The write queue fills and records drop.
     - Major
     - A burst carries every complete queued line of an aligned four-line
       group. 64-line write queue, enlarged to 112 lines by the fix of D4.
     - unit/hwc/saturation_b60, saturation_b60_c16, saturation_b120,
       saturation_b120_c16.
   * - R8
     - A flush of ASID 7 clears the on-chip set, then a fill requested
       before or during the flush installs an ASID-7 entry and starts a
       stream.
     - Major
     - The flush match is applied for its whole length at update writes,
       fill installs, lookup hits and stream allocation.
     - unit/idx/flush, unit/str/maint, unit/str/head, unit/ifl/flush,
       top/1/r8_flush, flush_asid, flush_vmid, flush_both, flush_fill, and
       the stream engine's ``a_no_flushed_alloc`` assertion.
   * - R9
     - After reset the sequence restarts, a new line's write fails, and a
       pointer reads the pre-reset line with the same tag. A 32-bit sequence
       wraps in minutes and an idle in-memory entry passes the tag check.
     - Major
     - 48-bit sequence in counters and pointers, window check on 48 bits, tag
       on the low 32. A history write error makes the ring stale until the
       core is re-enabled.
     - (a) unit/hwc/r9a_reset_failed_write and top/1/r9_stale_tag. (b)
       unit/hwc/r9b_seq_wrap, in which a pointer 2^32 lines back is
       answered stale, also after a full ring, and unit/str/stale, in which
       a stale answer kills the stream. No test runs (b) end to end, because
       the top level cannot move a sequence counter by 2^32 through
       its ports.
   * - R10
     - A recent-prefetch filter of 256 entries with 32-bit tags exceeds 4,096
       bits and becomes a macro with too few ports. A line-only match drops a
       second core's prefetches of lines the first core used.
     - Major
     - Flops under 4,096 bits with partial tags keyed by {core, line}, two
       inserts and four reads per cycle.
     - unit/pfq/r10. The filter is 3,968 flop bits, checked at elaboration,
       and ``make synth`` maps no RAM macro in the arbiter.

2 Second review
===============

A second review of the plan worked five more cases through it. Each is
listed below with the same columns.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - Core 0's L1 holds X modified when a stream of core 0 prefetches X.
       The home node serves the current value without taking ownership from
       core 0, which stores again with no request and no snoop. After the L1
       evicts X, the next load hits the old value in the buffer.
     - Critical
     - Home node contract: a prefetch read first downgrades any owner to
       shared, the requesting core's own L1 included, so the next store needs
       an ownership request and its snoop.
     - Murphi message model with the L1 (``make model``). Removing the rule
       gives a stale hit in 14 steps. The top-level home node follows the
       rule in every test.
   * - S2
     - The home node snoops core 0's L1 before its buffer. A lookup hits the
       buffer between the two snoops, the L1 installs the line after its own
       snoop, and the buffer snoop finds nothing. The L1 keeps a stale copy.
     - Critical
     - Home node contract: the buffer is snooped first, the L1 only after
       the buffer's acknowledge, and the L1 applies that snoop to a hit line
       it is still installing.
     - Murphi message model (``make model``). An L1 that ignores the snoop
       during a hit install gives a stale copy.
   * - S3
     - With one context per core, five short streams reuse the 2-bit
       generation. Releases of the first stream's old lines match the fifth
       stream, whose count drops below zero and wraps, so it stops issuing.
     - Major
     - When a context is reallocated, every buffer line linked to it drops
       its link and sends no later event. The generation guards only events
       already in the pipeline. The arbiter drops, without an event, the
       waiting candidates of a reallocated stream.
     - unit/pbuf/realloc, unit/pfq/realloc, unit/str/gen.
   * - S4
     - After reset and an invalidate-all, a core records into a small ring,
       is drained and is given a large ring at the same base. An index entry
       from before the resize points inside the new window at a line left
       from before the reset with a matching tag.
     - Major
     - Each core keeps a first valid sequence number, set when its ring
       registers are written or its recording is re-enabled. Reads below it
       are stale.
     - unit/hwc/window_tag, unit/csr/ring_reset, top/1/drain_resize.
   * - S5
     - A history read of a line is torn by a ring wrap. Beat 0 comes from
       the newer line and beat 1, with the tag, from the old one, so the tag
       check passes on mixed data.
     - Major
     - The window check is repeated against the current sequence number when
       the last beat returns.
     - unit/hwc/torn_read.

3 Findings during implementation
================================

The following faults in the plan were found while the units were built and
tested.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - D1
     - The home node serves a read of a line after the snoop of an ownership
       request and before the store. The buffer allocated the line in the
       cycle after the snoop, so the snoop does not cover it, and the fill
       brings the old value, which a later lookup hits.
     - Critical
     - Home node contract: no read of a line is served between an ownership
       snoop and the store that follows it.
     - Pipeline Murphi model (``make model``). Removing the rule gives a
       stale hit.
   * - D2
     - A buffer bank has one line that is not pending, and a lookup hits it
       in the cycle an allocation needs a victim. Excluding lines matched in
       the current cycle leaves no victim for a reserved first successor.
     - Major
     - The matched line, freed by the hit in the same cycle, is taken when no
       other line is free or valid. The freeing and the allocation are one
       state update.
     - unit/pbuf/r1_lookup_0, r1_snoop_0, pipeline Murphi model.
   * - D3
     - One update and two hitting triggers per cycle at 1/2 sampling fit the
       array slots on average, but 8-entry update queues overflow in bursts
       and drop about 0.4% of sampled updates.
     - Major
     - Update queues of 16 entries. unit/idx/saturation_half drops 3 of
       200,102 at seed 28 in the coverage build and none in the plain build.
       Nothing bounds the updates that the hash puts on one array, so the
       test is a known issue.
     - unit/idx/saturation_half.
   * - D4
     - Four records per cycle at a mean B latency of 120 cycles. With 16 cores
       recording evenly a four-line group of one ring fills in 192 cycles, so
       lines wait for their group and for their B response, and about 104
       lines are resident against the planned 64. The queue fills and
       records drop (25,948 of 120,000 at 16 cores, 264 at 4 cores).
     - Major
     - Write queue of 112 lines. While a line that completes its group is
       queued and five or fewer write IDs are free, partial bursts wait, so
       complete groups get the IDs first.
     - unit/hwc/saturation_b120, saturation_b120_c16.
   * - D5
     - An AXI error on a table-walk bucket is routed, like any index-table
       error, to the core named in the request. The walker names core 0, so
       core 0 loses its recording for an error that is not its own.
     - Major
     - Table-walk errors carry their own error source (3) in ERR_STATUS, are
       logged against core 0 and disable no core's recording.
       MAINT_STATUS.walk_failed reports the failed command.
     - unit/ifl/walk_flush, unit/csr/errors.
   * - D6
     - During a flush by ASID, a dirty matching entry is evicted on chip
       before the index walker reaches it, after the table walk has passed
       its bucket. Its write-back puts the flushed entry back in memory.
     - Major
     - A victim that matches a running flush is discarded. Other victims are
       written, ordered by bucket against the walk, and fills are dropped
       while the walk runs.
     - unit/ifl/walk_flush.
   * - D7
     - After a flush by ASID and VMID starts, core 0 requests a line of a
       flushed stream 4 cycles after the MAINT_CMD write. The stream's
       candidate logic loads a candidate of a stream killed in the same
       cycle, and the arbiter drops only candidates of reallocated streams.
     - Major
     - A killed stream offers nothing in its kill cycle, and a candidate of
       it that is not taken in that cycle is withdrawn. The kill is carried
       to the arbiter as a reallocation is, and its candidates leave the
       input registers, the handshake and the port slots without an event.
       No LLC request of a killed stream is valid from cycle w+2, where w is
       the cycle the MAINT_CMD write completes.
     - unit/pfq/kill, unit/str/maint, top/1/flush_both.

4 Review of the stream run-ahead policy
=======================================

The run-ahead policy of section 5.2 of the interface specification was
reviewed after it was written. The findings are listed below with the same
columns. The arbiter's second selection stage, which moved the drop checks of
ordinary candidates one cycle later, was added after this review and is
covered by the review of section 5 below. Other section numbers in the
table are those of the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P1
     - Lookahead 2. A new stream issues both stored successors, which the
       core never looks up because they are still in its L1, so they stay
       valid and unused in the buffer. Every later miss matches the stream's
       queue and advances it late, which clears the run-ahead count, but the
       unresolved count stays at 2 and the stream offers nothing more until
       the two lines are evicted.
     - Major
     - A late advance detaches every line the stream has issued, because all
       of them lie behind the demand, and sets the unresolved count to zero.
       A later event of a detached line is counted like any other, and the
       count stops at zero.
     - unit/str/p1_l1_lines (the stored successors stay unused in the
       buffer, and every line of the walk after the first late advance
       hits), unit/str/p1_off_path (a stream advanced late that leaves the
       demand's path issues exactly its depth and stops), and the unit's
       reference model in every stream test.
   * - P2
     - A context is reallocated four times, so its 2-bit generation wraps,
       and a hit on a line of the first occupant credits the fourth and
       drives its unresolved count below the lines it really has in flight.
     - Major
     - Already prevented. The buffer unlinks every line of a context in the
       cycle the context is reallocated, and an unlinked line returns no
       event, so only lines of the current occupant ever reach the stream.
     - unit/pbuf/realloc, unit/pbuf/replace_unlinked, unit/str/gen.
   * - P3
     - At lookahead 1 an allocation leaves the unresolved and run-ahead
       counts at 1, so the second stored successor waits for an event of the
       first. The two stored successors are not issued while the history
       line is read.
     - Major
     - The second stored successor is exempt from the lookahead and
       run-ahead limits. It is offered whatever the counts and counted in
       them when taken.
     - unit/str/lookahead_one (index hit and bucket start at lookahead 1).
   * - P4
     - The throttle counts only hits as used. Raising the lookahead needs at
       least 64 used and late lines in a 64-issue window, and a stream whose
       lines are all found late lowers its lookahead in every window.
     - Major
     - Rules 1 and 3 of section 10 compare used + late with used_lo and
       used_hi. Rule 3 still needs late >= late_hi.
     - unit/thr/late_raise, unused_lower, random.
   * - P5
     - late_hi_shift of 7 or more gives late_hi = 0, so rule 2 lowers the
       lookahead in every window and rule 3 never applies. Rules 2 and 3
       share one threshold.
     - Minor
     - late_hi stops at 1, so a late_hi_shift above 6 acts as 6. Rules 2
       and 3 still share the threshold, so a window in which both evicted and
       late lines reach it lowers the lookahead.
     - unit/thr/late_hi_clamp (shifts 6, 9, 12 and 15), unit/thr/random
       (shifts 0 to 8 against the unit's model).
   * - P6
     - Cores 0 and 1 walk the same recorded leaves 10 cycles apart. Each
       line goes to whichever core offered it first, because a line in
       flight for one core is filtered for the other, and the trailing
       core's misses on those lines count as mismatches and can kill its
       stream.
     - Major
     - No fix. The requirements allow no line two prefetches in flight, so
       the in-flight filter stays block-wide. Listed as a known weakness
       with its effect on the overlapping range-scan trace. A shared fill
       of one read for both cores was measured and reviewed (section 7 of
       this review) and not built, because it lowers accuracy on that trace.
     - top/0/accept_scan and top/0/accept_mixed report the effect (``make
       accept``), and top/0/accept_scan counts the candidates dropped for
       another core's read.
   * - P7
     - Lines issued before a late advance are hit afterwards and lower the
       run-ahead count again, so a stream can issue more than its depth of
       unconfirmed lines after it leaves the demand's path.
     - Minor
     - Not fixed. The fix of P1 does not remove it, because an event does not
       show whether its line was issued before or after the late advance.
       Section 5.2 of the interface specification states the resulting
       bound. Each detached line that the demand finds afterwards lets a
       stream off the demand's path issue up to two lines beyond its depth,
       and the held count stops every stream at twice its lookahead.
       Removing it needs the unlinking late advance proposed for P12, which
       changes the buffer and the arbiter. Listed as a known weakness.
     - unit/str/p7_detached_hit (the bound with one such line),
       unit/str/p1_off_path (without one) and unit/str/detach_bound (the
       held count).
   * - P8
     - The events of an allocation cycle are not specified. The head-path
       request of the first successor could count as an arbiter take, and a
       queue match computed against the previous occupant could act on the
       new stream.
     - Minor
     - Specified in section 5.2. In the allocation cycle the allocation row
       alone sets the new stream's counts, depth and queue, and a requested
       first successor is counted there, not as a take. Events and takes of
       that cycle concern the previous occupant. A lookup matched in that
       cycle is matched against the previous occupant's queue, so it can
       count as late and is then no trigger. The RTL already behaved so. The
       rule loses nothing the new stream needs, because the lookup lies on
       the old stream's path.
     - unit/str/p8_alloc_cycle (a first successor counted once, then a
       start, a lookup of the old queue and a hit of an old line in one
       cycle), and the unit's reference model in every stream test.
   * - P9
     - The arbiter takes X in cycle a and the core looks X up in cycle a.
       The demand-miss rule suppresses the request, X has left the queue, and
       the lookup matches nothing, so the correct stream takes a mismatch.
     - Minor
     - Not fixed. Section 5.2 states the outcome. A lookup handshaked in the
       take cycle or later matches no queue, raises the mismatch count and
       can be a trigger, and the candidate is then dropped by the demand rule
       and returned as dropped. A taken address can wait in the arbiter for
       any number of cycles, so the stream alone cannot tell when a lookup
       suppresses its request. The proposed fix is that the arbiter returns a
       demand drop as late rather than dropped, which clears the stream's
       mismatch count and confirms it. The trigger would remain. Listed as a
       known weakness.
     - unit/str/p9_taken_lookup (mismatch, trigger and the drop of the taken
       line), unit/pfq/demand_offsets (the drop).
   * - P10
     - Another core's writes snoop four issued lines ahead of the demand.
       The demand misses them, matches nothing and kills a stream that is on
       its path.
     - Minor
     - No fix. The snoop event of a line names its stream but not its
       address, so a later miss on the line cannot be matched to the stream.
       Section 5.2 states that such a miss raises the mismatch count like any
       unmatched miss. Lines written by another core ahead of the demand are
       useless prefetches anyway, and each miss that counts towards the kill
       is itself a trigger that can start a stream from the index again, so
       the loss is a restart of the stream.
     - unit/str/p10_snooped_ahead (two snooped lines kill a stream at kill
       threshold 2, and each miss on them is a trigger).

5 Review of the detaching late advance and the arbiter's second stage
=====================================================================

The run-ahead policy of section 5.2 of the interface specification, as
revised by the fixes of P1 and P5, was reviewed again together with the
arbiter's second selection stage and the preference of buffer replacement
for lines of reallocated streams. The
review read the requirements and the interface specification only. Its
findings are listed below with the same columns. P11 is fixed. P8, P15 and
P17 to P21 are settled in the specification, and P14 was already prevented.
P12 and P16 remain known weaknesses, and so does the part of P13 in which a
candidate waits in the arbiter. Section numbers in the table are those of
the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P11
     - Kill threshold 4, lookahead 8, LLC latency 60. A new stream follows a
       walk whose misses come 10 cycles apart, so for about 60 cycles every
       miss on the path finds the stream's line pending. Between these
       misses the core misses one line that no stream holds. Only a hit
       clears the mismatch count, so the fourth unrelated miss kills a
       stream whose every line was wanted.
     - Major
     - A hit, a line found pending by a demand lookup and a late advance
       each clear the stream's mismatch count, and they outweigh an
       unmatched miss in the same cycle (section 5.2).
     - unit/str/late_clears_mismatch. The stream outlives four unrelated
       misses between pending finds and four between late advances, and
       four unrelated misses in a row still kill it.
   * - P12
     - Only the retire port is in commit order, so a core can look up X6
       before X1 to X5. With lookahead 4, X1 to X4 pending and X5 to X8
       queued, the miss on X6 is a late advance that detaches X1 to X4 and
       zeroes the counts. The stream takes X7 to X10, the later lookups of
       X1 to X4 lower the run-ahead count again, and it takes X11 to X14,
       eight lines ahead at lookahead 4. The lookup of X5 matches nothing,
       so it is a mismatch and a trigger.
     - Major
     - Not fixed. Section 5.2 now states that lookups can arrive out of
       program order, that a lookup ahead of the walk detaches the lines of
       the lookups it overtook, and that a lookup of an address it removed
       matches nothing. The held count stops the stream at twice its
       lookahead. The proposed fix remains. A late advance would unlink the
       stream's issued lines and candidates as a reallocation does, and the
       addresses it removes would be kept in a short list whose matches
       count as late and as neither mismatch nor trigger. It changes the
       buffer and the arbiter, and would also remove P7 and P16. Listed as a
       known weakness.
     - unit/str/p12_out_of_order (lookahead 4: the early lookup, three
       overtaken lines found pending, the removed address a trigger, the
       bound of section 5.2 and fewer than eight lines held).
   * - P13
     - Section 5 does not give the arbiter's stages by cycle. An ordinary
       candidate leaves the queue in its offer cycle o and is requested in
       o+3, so for three cycles it is neither queued nor pending, while the
       demand rule covers lookups in r-2 and r-1 only. A lookup in cycle o
       is a trigger and a mismatch (as P9), and the request is not
       suppressed. The text does not say whether the head candidate passes
       the second stage.
     - Major
     - Specified in section 5.2.2: the take in cycle o, selection from
       o+1, the drop checks in the port slot in r-1 and the request in r,
       r = o+3 when nothing waits, that a first successor has no slot, and a
       demand rule that covers every cycle from the take to the request
       (before r-2 only for a lookup that missed). A lookup in o-1 or earlier
       still finds the address queued. Each waiting candidate keeps a
       sticky bit, set by a registered compare with every missed lookup of
       its core, which moves with it into the port slot, so the rule holds
       however long the candidate waits.
     - unit/pfq/demand_offsets (lookups in r-4 to r-1),
       unit/pfq/p13_wait_lookup (a lookup while the candidate waits for a
       buffer line), unit/pfq/random and unit/pfq/random_small, whose
       reference model applies the rule over the whole wait.
   * - P14
     - A context passes from stream A to stream B in cycle n while A's
       candidate Y waits in the second stage. If Y is requested in n+1 its
       line is linked to the context after the unlink of cycle n, and its
       hit credits B. Behind a flush the same candidate gives a request in
       cycle w+2.
     - Minor
     - Already prevented by the arbiter's second stage. A kill or
       reallocation in cycle n withdraws the stream's candidates from the
       input registers, the handshake and the port slots in cycle n, so
       none is requested after cycle n, and a line requested in its
       context's reallocation cycle is unlinked at once, so it credits no
       later stream. Behind a flush no request of a killed stream is valid
       from cycle w+2 (D7). Section 5.2.2 states the rule.
     - unit/pfq/p14_withdraw (kill and reallocation in each cycle from the
       take to two cycles after the request), unit/pfq/realloc, kill,
       unit/pbuf/replace_unlinked.
   * - P15
     - Every event that lowers the run-ahead count also lowers the
       unresolved count, and a late advance zeroes both, so the unresolved
       count never exceeds the run-ahead count and its limit never decides.
       Both are defined as numbers of lines, yet a detached line's event
       lowers them, and at lookahead 1 the table and the definition give
       different offers.
     - Minor
     - Fixed in the specification. Section 5.2 defines the run-ahead count
       and the depth by the event table alone and keeps the exact held
       count with its limit of twice the lookahead. The unresolved limit is
       removed, because every event that lowers the run-ahead count also
       ends a line. The stream engine kept the unresolved count behind an
       assertion until it was shown never to decide an offer, and it has
       since been removed with its limit.
     - unit/str/lookahead_one, and random_one to random_three against the
       unit's reference model, which has no unresolved limit.
   * - P16
     - Lookahead 16 and no credit on port 0 for ten cycles, so candidates Y1
       and Y2 wait in the arbiter. A late advance zeroes the counts, the
       stream takes Z1 to Z4, then Y1 and Y2 are dropped as in flight for
       another core and each drop lowers the run-ahead count. The stream
       issues six lines after leaving the path where section 5.2 allows
       four.
     - Minor
     - Specified. The bound of section 5.2 adds one line for each candidate
       taken before a late advance and dropped after it. The fix proposed for
       P12 would remove it. Listed as a known weakness with P7.
     - unit/str/p16_drop_after_advance (depth 3 plus two dropped lines).
   * - P17
     - A head candidate for X of core 0 reaches the ports in the cycle an
       ordinary candidate for X of core 1 is due. Section 8 serves the head
       first but also lets either candidate win, and does not say whether a
       losing first successor counts as filtered. No outcome is given for an
       ordinary candidate without credit, buffer line or in-flight entry.
     - Minor
     - Specified in section 8, one row per case. Of two first successors
       lane 0's is requested, of two ordinary candidates port 0's. A first
       successor is requested ahead of an ordinary candidate, which is
       dropped for the same line and counted in FILT_INFLIGHT of its own
       core, and waits in its slot when it shares the port or the core. A
       first successor that finds its line in flight is dropped and counted
       in FILT_INFLIGHT. An ordinary candidate without a credit, buffer line
       or in-flight entry waits and is not dropped. The arbiter already
       behaved so.
     - unit/pfq/p17_head_first (both lanes, same and other core, and a
       candidate that waits for a buffer line), unit/pfq/rsv_grant.
   * - P18
     - Two streams of a core hold L among their first four queued
       addresses. A miss on L advances both, and the text does not say
       whether LATE and the window's late count rise once or once per
       stream.
     - Minor
     - Specified in section 5.2. A miss that matches several streams
       advances each and adds one to LATE and to the window's late count
       however many streams it advances, and one more when it also finds its
       line pending in the buffer. The RTL already counted so.
     - unit/str/p18_late_once, unit/thr/random (a pending find and a late
       advance in one cycle count two).
   * - P19
     - A flush kills a stream whose queue holds A to D, and the context is
       not reused. A later miss on A reads as a late advance of the dead
       stream under one reading of section 5.2 and as a trigger under
       another.
     - Minor
     - Specified in section 5.2. A killed stream's queue is emptied in its
       kill cycle and it takes part in no match from the next cycle, so a
       later miss on its addresses can be a trigger. A lookup matched in the
       kill cycle still advances it late, which for maintenance means a
       lookup handshaked up to cycle w. The RTL already behaved so.
     - unit/str/p19_killed_no_match.
   * - P20
     - A hit arrives in the cycle the 64th issue closes a throttle window.
       Section 10 does not say which window it belongs to, nor whether
       events of lines unlinked by a reallocation count.
     - Minor
     - Specified in section 10. An event belongs to the window open in the
       cycle its counter counts it, so events of the closing cycle belong to
       the closing window, and every hit, late find and eviction counts
       whether or not its line is still linked. The RTL already behaved so.
     - unit/thr/p20_closing_cycle (events in the closing cycle and the next,
       and an issue carried into the next window), unit/pbuf/realloc and
       replace_unlinked (hits and evictions of unlinked lines counted, against
       the unit's model in every cycle).
   * - P21
     - Invalidate-all discards the fill of L for core 0 while the request
       is still at the LLC, then completes, and a new stream of core 1
       requests L. The text does not say whether the discarded request
       still counts as in flight, nor whether a trigger during the command
       can start a stream from an entry not yet cleared.
     - Minor
     - Specified in section 11.1. A request stays in the in-flight table
       until its response arrives, across an invalidate-all, and prefetching
       is off from cycle w+1 until the command completes, so no trigger is
       admitted and no stream is started from an entry not yet cleared. The
       RTL already behaved so.
     - unit/pfq/p21_inv_all_inflight, unit/csr/inv_all (prefetching off
       while the command runs), unit/str/maint.

6 Review of the revisions after the first synthesis and acceptance runs
=======================================================================

The revisions of the history supply, the saturation trace and the timing
method were reviewed against the requirements and the plan before their RTL
was written. The findings V1 to V5 are listed below with the same columns,
followed by faults found while the revisions were built (T1 to T4).

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - V1
     - A stream starts from a pointer into core 0's open line s and, with
       room for a second line, also asks for s+1. The combiner answers s
       partial and s+1 stale, so the stream is killed. Every stream that
       catches up with recording dies, and likewise one line later from s-1.
     - Major
     - A read beyond the current sequence number is answered as not yet
       written, which never kills. A stream that received a partial or
       not-yet-written line asks again only after its next confirmation.
       Only the lower window bound, the tag check and errors make a read
       stale (sections 5.2.1 and 5.4 of the interface specification).
     - unit/str/v1_open_line, unit/hwc/unwritten_ahead, the combiner proof's
       not-yet-written property (``make formal``), top/1/v1_open_line.
   * - V2
     - Stream 5 has two history reads out. The first returns stale and kills
       it, the context is reallocated to a stream of another VMID, and the
       second read returns into the new stream. A drain reports done with a
       read queued, software moves the ring, and the read returns DECERR.
     - Major
     - Every read carries a token (context, generation, line slot, expected
       seq) that the answer echoes, and a stream accepts only the answer it
       waits for. A kill or reallocation drops the stream's queued requests.
       Drain completion and ring-register writes wait until no history read
       of the ring is queued in the stream engine or the combiner or
       outstanding at the manager, and reads of a held or drained ring are
       answered stale without an AXI read.
     - unit/str/v2_token, unit/hwc/busy_hold, unit/csr/ring_hold, the
       combiner proof's token and busy properties, and top/1/v2_drain_move.
       In top/1/v2_realloc, v2_realloc_stale and v2_realloc_held the first
       read fails or is stale while the next read of the old ring is in
       flight or held at AR, and that read is answered after the context
       has gone to a stream of another VMID, every read within the read
       latency bound. They check that no line of the old ring is
       prefetched, that the old stream is killed once and a failed read
       logged once, and, while no candidate is dropped, that the new stream
       is the walk's only trigger and start and that the fillers die by the
       lookup limit.
   * - V3
     - A front is refilled from a shared line RAM through one read port. A
       late advance that empties the front leaves the next miss unmatched, and
       a refill that reads the row written in the same cycle returns the old
       contents.
     - Major
     - No shared line RAM. Each stream keeps three lines in a 36-entry flop
       queue whose front is read directly, so the addresses after a late
       advance over the whole front are matchable in the next cycle.
     - unit/str/v3_late_front.
   * - V4
     - Trailing streams at saturation need one history line per 3 cycles,
       twice the planned budget, and in a trigger burst the first line of a
       new stream queues behind read-ahead.
     - Major
     - The specification states the AXI read latency (80 cycles) the stream
       queue is sized for and restates the read budget. First lines go ahead
       of read-ahead in both request stages. The combiner keeps four read
       tags more than the manager's history read IDs.
     - unit/str/v4_first_line (a burst of 16 triggers), unit/hwc/read_budget.
       The saturation run with the starved-stream count at zero is
       top/0/saturation_short, in which HIST_STARVED rises. It fails and is a
       known issue. The manager carries the budget only up to about 68
       cycles, a figure derived from its RTL and not measured (known issues).
   * - V5
     - Sixteen cores replaying at one miss per 4 cycles get about one issue
       per 8 cycles each, so nearly every line is late, the throttle moves
       unless pinned, and four counters narrow "no drops other than
       sampling decisions".
     - Major
     - The saturation run is a throughput run with the throttle pinned
       (lookahead 16, sampling 1/4). Every drop counter is read at both ends
       of the window and must be unchanged, and the filter decisions are
       counted (FILT_INFLIGHT, FILT_HELD, FILT_RECENT, FILT_DEMAND) and
       reported beside them. The mixed run stays as an overload test that
       checks that every drop is counted.
     - top/0/saturation (``make accept``), top/0/saturation_short and
       top/0/saturation_overload, and the unit/pfq model's check of the four
       FILT counters in every test. The issue rate is a known issue.
   * - T1
     - Timing was judged unit by unit, so paths that cross units were never
       timed end to end, and the trigger path across the stream engine, the
       admission and the RAM enables needed about 2.6 ns.
     - Major
     - ``make synth`` links every buffered unit netlist under the synthesized
       top level and times the block as one. The index admission registers
       each core's set and one-hot array from the cycle-1 lookup, so cycle 2
       forms each array's read from flops. The history-request choice takes
       two registered stages.
     - ``make synth``, unit/idx/conflict, unit/idx/admission, the
       ``a_lookup_set`` assertion, top/0/r5_latency.
   * - T2
     - A killed stream's buffer lines counted as lines of a live stream
       until its context was reused, so replacement evicted useful lines
       first.
     - Minor
     - Each buffer takes the kills of its own core's contexts and treats the
       killed stream's lines as unlinked from the next cycle.
     - unit/pbuf/kill_unlinked, ``make formal`` (buffer proof with kills
       unconstrained).
   * - T3
     - After a late advance, events of detached lines lower the count of
       later lines, so a stream can hold more unresolved lines than its
       lookahead.
     - Minor
     - The engine keeps an exact held count and offers nothing at twice the
       lookahead, so the excess is bounded, not removed (known issues).
     - unit/str/detach_bound and the ``a_held_bound`` assertion.
   * - T4
     - Build 3 (one context per core). A bucket-fill start that meets an
       index hit of the same core in one cycle gets no context and is lost
       without a count.
     - Minor
     - With fewer than two contexts per core, the index cache drops a start
       that goes out in the cycle of an index hit of the same core and counts
       it in the core's REFUSED (sections 5.2 and 9.2 of the interface
       specification). The ``a_start_alone`` assertions of the index cache and
       the stream engine check that a start never meets such a hit.
     - unit/idx_one/start_hit (the index testbench at build 3), the other
       unit/idx_one tests, top/3/random and top/3/reset_mid.

7 Review of a shared fill for cores on one walk
===============================================

Finding P6 leaves a core that trails another on the same leaves without the
lines that the leading core has in flight. A shared fill was proposed for it.
A candidate of core B whose line is in flight for core A would be sent as a
join on the port of A's read, naming the read's id, and B's buffer would take
a pending line with the same in-flight index. The home node would add B to the
read, and the one fill would be installed in both buffers, each by its own
line state. The proposal was measured first and then reviewed against the
requirements, the interface specification and the coherence model. It was
not built.

The measurement is the accept_scan line of ``make accept`` (seed 702), run
alone on an earlier revision with the testbench reading the arbiter's drop
checks.
The run issued 7,664 prefetches and 5,093 were hit, for 66.5% accuracy and
76.2% coverage. The arbiter dropped 1,277 candidates as in flight
(FILT_INFLIGHT, 39 to 150 per core) and 715 as held (FILT_HELD). Of the
in-flight drops, 468 were of a line in flight for another core. At the
dropping core's next lookup of the line, a second install would have been hit
for 117 of them (all recurring) and found late for 3. 196 were hit in a copy
that the core prefetched for itself later, and 152 were never looked up. If
every such candidate had joined, hits would rise by 117 and issues by 272
(468 joins less the 196 requests they replace), so accuracy would fall to
65.7% while coverage rose to 78.0%. On the trace of every load (line
accept_scan_unfiltered) the run hit 7,671 of 11,477 prefetches, for 66.8%
accuracy and 77.0% coverage. There 700 candidates were dropped for another
core's read, of which 194 would have been hit, 5 found late, 315 hit in the
core's own copy and 186 never looked up, so accuracy would fall to 66.3%
and coverage rise to 79.0%. Kills avoided by the extra hits are not counted
in these figures. The shared fill therefore cannot raise accuracy
by a few percent, and it was not built.

The same line on this revision (``make accept``, seed 702) issued 7,633
prefetches, of which 5,069 were hit (66.4% accuracy, 75.7% coverage). It
dropped 328 candidates for another core's read. A second install would have
been hit for 94 of them, 130 were hit in a copy that the core prefetched for
itself later, and 104 were never looked up, so joins would lower accuracy to
65.9% and raise coverage to 77.2%. 3,685 prefetches were issued while another
core held the line or had it in flight, and 2,261 of them were hit (61.4%,
against 71.1% for the others).

The cheaper changes in the buffer and the arbiter do no better on the earlier
run.
The testbench finds 1 prefetch evicted before its lookup, so no replacement
order can recover more than that. 3,731 prefetches were issued while another
core held the line or had it in flight, and 2,291 of them were hit (61.4%,
against 71.2% for the others). An arbiter that dropped them would reach at
most 71.2% accuracy and would lose up to 2,291 recurring hits, which takes
coverage below its target.

The findings are listed below with the same columns, for the case that the
shared fill is taken up again. None of them has a test, because nothing was
built. The coherence rules of J1 and J4 are checked by the shared-fill model
of section 12 of the interface specification (``make model``).

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - J1
     - B's join reaches the home node after it has served A's read. A store
       by another agent in between snoops only core A, so B's line is filled
       with the old value and hit after the store.
     - Critical
     - The home node applies a join only to a read it has not served yet,
       and the response carries a joined bit. B's fill is installed only
       when the bit is set, and a refused join's line is freed.
     - Shared-fill model. Its copy that applies late joins gives a buffer
       line that the home node does not attribute to its core, and with
       that check removed a stale hit.
   * - J2
     - The in-flight table matches 16-bit folds of the address, so a join
       can name the read of another line with an equal fold and install
       that line's data under B's address.
     - Critical
     - The join carries the full address, and the home node refuses a join
       whose address differs from the read's.
     - None.
   * - J3
     - A snoop masked for one of the two cores is handshaked in the fill
       cycle or the cycle after.
     - Major
     - Each install keeps its own buffer line, allocated pending in the
       join's request cycle, and each buffer applies its own snoops. The
       snooped core discards its fill and the other installs it.
     - None. The buffer's fill-snoop tests cover a single install.
   * - J4
     - A snoop masks core A only while B's line is pending.
     - Minor
     - No fix needed. A served joined read sets both sharer bits, so a snoop
       without B's bit belongs to an ownership request ordered before the
       serve, and the fill already carries the written value. If the join
       was refused, B discards the fill anyway.
     - Shared-fill model (three cores).
   * - J5
     - B's bank of the read's port has no free or valid line, or B's
       candidate sits in the slot of the other port.
     - Major
     - A fill of port p reaches bank p only, so a join takes a line of B's
       bank of the read's port and is sent on that port. Without room there,
       or from the other port's slot, the candidate is dropped as in flight,
       as it is now.
     - None.
   * - J6
     - B's lookup takes its pending line before the fill, or B's buffer
       already holds the line.
     - Minor
     - A pending-drop line discards its fill, and A's install does not
       depend on it. A candidate of a line that the core holds is dropped as
       held before a join is considered.
     - None.
   * - J7
     - The join is chosen in the cycle A's response arrives, or sent in it,
       and the freed in-flight index is taken by a later read of the same
       line.
     - Major
     - No join is chosen for an entry whose response arrives in the choice
       cycle. A join sent in the response cycle is refused, because the home
       node has answered, and B's line index is bypassed into the fill
       register so that B's line is freed. The home node takes the requests
       of both ports in cycle order and ignores a join for an id it has
       answered, so a join never attaches to a later read with the same id.
     - None.
   * - J8
     - The stream of A or of B is killed or reallocated while the line is
       pending.
     - Minor
     - Each line carries its own stream and generation, and a kill unlinks
       only the killed stream's lines, so the other install keeps its
       events. A kill in the join's choice cycle withdraws the candidate as
       it withdraws any candidate.
     - None.
   * - J9
     - The response is poisoned, or the join is refused.
     - Minor
     - A poisoned response is discarded by both buffers, and each core counts
       one poisoned line. A refused join ends like a poisoned fill and is
       counted as poisoned, which mixes the home node's refusals into an
       error counter.
     - None.
   * - J10
     - Invalidate-all runs while a joined read is in flight, or in the
       join's cycle.
     - Minor
     - Both pending lines turn pending-drop, and a line allocated by a join
       in that cycle is allocated pending-drop, as an ordinary allocation
       is. The in-flight entry stays until its response.
     - None.
   * - J11
     - A flush runs while a joined read is in flight.
     - Minor
     - No fix needed. A flush acts on streams and index entries, not on
       buffer lines.
     - None.
   * - J12
     - Reset with a joined read outstanding.
     - Minor
     - No fix needed. Under the reset contract the LLC drops every
       outstanding request, joins included.
     - None.
   * - J13
     - A join is not an LLC read, but it is a prefetch of core B.
     - Minor
     - A join spends no credit and no in-flight entry and gets no response
       of its own. ISSUED counts it for B, so ISSUED exceeds the LLC reads
       by the joins, and the testbench counts each join as an issue.
     - None.

8 Faults found by the register and top-level tests
==================================================

The faults below were found while the HIST_STARVED counter was mapped and
while the top-level tests were extended from the interface specification
alone. Each was a fault of the specification or of a test, not of the RTL.
Section numbers in the table are those of the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T5
     - The stream engine counted HIST_STARVED, but no register mapped it.
     - Minor
     - Mapped at +0x8C and defined in section 9.2.
     - unit/csr/counters, top/1/hist_starved, the starved bounds of every
       top-level counter check.
   * - T6
     - unit/pbuf/replace_unlinked expected a fill 4 cycles after its request
       while three earlier fills with random response times shared the
       bank's fill lane, so some random draws failed it.
     - Minor
     - The test waits 12 cycles, as kill_unlinked does.
     - unit/pbuf, 40 seeds, with and without ``-fno-expand``.
   * - T7
     - Section 3.6 called per-core offsets outside 0x40 to 0x78 unmapped,
       while section 9.2 maps the filter counters at 0x7C to 0x88.
     - Minor
     - Section 3.6 gives 0x40 to 0x8C.
     - top/1/spec_registers.
   * - T8
     - Section 3.6 did not list the unmapped words of the global range (for
       example 0x00C), which the RTL answers with PSLVERR.
     - Minor
     - Every word below 0x1000 that section 9.1 does not list is unmapped.
     - top/1/smoke, top/1/spec_registers.
   * - T9
     - Section 3.5 forbade a read and a write outstanding to one granule,
       while section 4.2 expects a history read torn by a ring wrap. The RTL
       sends the write of a wrapping line while an older read of it is
       outstanding (seed 1102, the read's last beat returned the new tag).
     - Major
     - Section 3.5 orders reads and writes behind outstanding writes only. A
       torn read is found stale by the tag and the window check.
     - top/1/spec_wrap_torn, top/1/spec_wrap_stale.
   * - T10
     - Section 11.2 did not say that a bucket write error disables the
       recording of the victim's owner.
     - Minor
     - Stated in the section 11.2 row.
     - top/1/spec_err_victim.
   * - T11
     - The specification did not say what ERR_STATUS.kind, core and source
       read after valid and overflow are cleared.
     - Minor
     - They keep the last log.
     - top/1/spec_err_fill.
   * - T12
     - The reset value of CORE_STATUS was given as 0, while its lookahead and
       exponent fields show the throttle's reset values.
     - Minor
     - The reset column gives 0, 8, 2, 0.
     - top/1/spec_registers.

9 Review of the trigger advance
===============================

The saturation trace showed each core's four contexts reallocated every few
triggers, before the first history line of any of them returned, and every
first successor dropped by the demand rule. A trigger advance was therefore
reviewed, built and measured. With it, a trigger whose index entry points
into the history that a stream of its core holds or reads moves that stream
instead of taking a context. It raised top/0/saturation_short (``make
test``) only from 0.095 to 0.105 issues per cycle (seed 703, on the
revision it was built on) and left top/0/r5_latency failing, so it was
withdrawn and the block does not contain it. The review of failing cases
made before its RTL is kept below. Rows A11 to A14 were found while it was
built. The tests, assertions and runs named
in the last column were written or made with the change and were withdrawn
with it. None of the unit/str tests named there is in the test lists, and no
test of this revision covers these findings.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run of the withdrawn change
   * - A1
     - Stream 4 has three of four mismatches, and an unmatched miss reaches
       it in the cycle a trigger advances it, or a stale answer of stream 4
       kills it in that cycle. The stream is moved and killed at once, and
       the first successor is issued for a dead context.
     - Major
     - The advance clears the mismatch count and outweighs an unmatched
       miss, as a confirmation does. A stream that receives a history
       answer in the cycle is not advanced, so the trigger allocates.
     - unit/str/adv_kill, assertions ``a_move_alone`` and ``a_move_quiet``
   * - A2
     - Lane 0 advances stream 5 of core 1 while lane 1, also of core 1,
       allocates, and the replacement choice (oldest credit) is stream 5.
       Two owners write one context.
     - Critical
     - A trigger advances a stream only when it is the only allocation of
       its core in the cycle, trigger or bucket-fill start.
     - unit/str/adv_two_lanes, ``a_move_alone``, ``a_one_lane_per_ctx``
   * - A3
     - The advance moves the walk from line 300 to line 301 while the read of
       line 300 is out. Its answer arrives later and is queued at the old
       walk position, behind the demand, or a line answered ahead of an
       older one sits at queue positions computed from the old walk.
     - Major
     - The queue head moves by exactly the positions passed, so the mapping
       of positions to queue entries is kept. Lines that end at or before
       the new walk position are no longer waited for. A stream holding a
       line answered ahead of an older one is not advanced.
     - unit/str/adv_lines, unit/str model on every advance
   * - A4
     - The answer for the dropped line 300 arrives after the advance, and its
       line slot has meanwhile been given to the read of line 303.
     - Major
     - The answer's token no longer matches a line waited for and is
       ignored. The slot stays busy until its answer arrives, so line 303
       waits for it.
     - unit/str/adv_lines, ``a_rsp_busy``, ``a_take_pending``
   * - A5
     - A flush of ASID 7 starts in the cycle a trigger of ASID 7 advances
       stream 2. The stream survives the flush, or a first successor is
       issued for the flushed tag.
     - Critical
     - The stream must carry the entry's ASID and VMID and read the
       pointer's ring, so a flush, drain or prefetch disable that kills it
       also blocks the trigger.
     - unit/str/adv_flush, ``a_move_alone``, ``a_no_flushed_alloc``
   * - A6
     - The pointer lies in line 410, whose answer is queued in the advance
       cycle. The answer is pushed from the old start slot while the walk
       moves, duplicating or losing addresses.
     - Major
     - A stream that receives an answer in the cycle is not advanced, and
       the trigger allocates.
     - unit/str/adv_answer
   * - A7
     - A stream held at its lookahead of 16 is advanced every 4 cycles before
       its events return. Each advance adds a first successor, so the
       unresolved count passes 16 and the held count passes 32, past their
       counter widths.
     - Major
     - A stream is advanced only while its unresolved and run-ahead counts
       are below the lookahead and it holds fewer than twice the lookahead,
       each counted with the candidate it offers, taken or not. The first
       two versions left that candidate out, or counted it only in its
       handshake cycle, and top/0/r5_latency stopped on ``a_held_bound``
       with 33 unresolved lines.
     - unit/str/adv_held, top/0/r5_latency, ``a_issued_no_wrap``,
       ``a_held_bound``, ``a_ahead_range``
   * - A8
     - A late advance detached six lines of the stream, then a trigger
       advances it. Events of the detached lines could be lost or counted
       twice.
     - Minor
     - None needed. The advance adds only its first successor to the
       counts, and every line still ends in exactly one event.
     - unit/str/adv_detached, ``a_held_exact``
   * - A9
     - Two triggers of core 3 in one cycle both point into stream 12. Both
       move it, the queue is moved twice and two heads carry one stream.
     - Major
     - Covered by the fix of A2. Neither advances, and each allocates.
     - unit/str/adv_two_lanes
   * - A10
     - The trigger is the demand's own miss on the first successor of the
       previous advance, which the demand rule dropped. Its pointer lies one
       position behind the stream's queue head, so without a margin it
       takes a context, and every second trigger still allocates.
     - Major
     - The window begins four positions behind the queue head. Such a
       trigger leaves the queue alone and offers its first successor.
     - unit/str/adv_rule, top/0/saturation_short
   * - A11
     - The candidate staged from stream 6 is taken in the advance cycle or
       later, and the advance has already removed its address, so the
       handshake removes another address.
     - Major
     - The advance clears the staged mark, as an allocation does, and a
       handshake in the advance cycle is folded into the advance's removal.
     - unit/str/random_one to random_headdrop, whose model checks the queue
       on every advance (12 to 18 advances each). No directed test aims at
       it.
   * - A12
     - A context's flags of lines answered ahead are left over from its
       previous stream, so a check of the flags alone holds back streams
       that wait for nothing.
     - Minor
     - Only the line slots in use are checked.
     - unit/str model, which decides each advance from its own line slots
   * - A13
     - The window compare subtracts the 48-bit sequence numbers of the entry
       and the stream for two lanes and every context in cycle 4, ahead of
       the head's stream number and the allocation steering.
     - Major
     - Not fixed and not timed.
     - None. ``make synth`` was not run on this revision.
   * - A14
     - On the saturation trace a new stream has nothing queued while its
       first line is read, and every miss of its core is unmatched. At one
       miss per 4 cycles and a kill threshold of 4 it is killed after about
       16 cycles, before a read of 20 to 60 cycles returns (KILLED rose by
       3,557 in the window of top/0/saturation_short).
     - Major
     - A stream with nothing queued is not charged for an unmatched miss.
       Such a stream that also waits for a confirmation is then left to the
       replacement order.
     - unit/str/adv_wait_charge, top/0/saturation_short (KILLED rose by 2)

10 Review of the second closure round
=====================================

The second closure round left the saturation trace at 0.099 issues per
cycle, the range scan at 66.4% accuracy and the stream engine's offer path
583 ps short of the clock. The revisions that answer them were reviewed by
working concrete cases through them, and the findings below were fixed in
the plan before the RTL changed.

Before the stream engine changed, one core of top/0/saturation_short (seed
703) was traced over 200 cycles. Each stream's first successor was looked
up in the cycle after the allocation and matched nothing, so it became a
trigger whose index hit started another stream. A second successor taken by
the arbiter before its lookup matched nothing either, and only second
successors still queued at their lookup were late matches. Every lookup
past the second successor was a mismatch, contexts were killed every 4 to
16 cycles, and every history answer in the window arrived for a stream
already killed or reallocated. The sequence matches the cause that finding
W1 states.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - W1
     - Saturation, 16 cores at a lookup every 4 cycles. A surviving stream
       gets one port slot per 8 cycles and stays level with its core. Its
       second successor and every later take are the core's next line,
       looked up before the request is valid, so the demand rule drops them
       and the lookup, matching nothing, becomes a trigger.
     - Major
     - A stream keeps its first successor and its last four chosen or
       skipped addresses matchable, so a lookup on them is a late match. A
       stream whose core is in turn mode skips ahead by a distance
       derived from the core count (3 at 16 cores) after a late match
       (interface specification, section 5.2).
     - unit/str/first_succ_cycle4, unit/str/p9_taken_lookup,
       unit/str16/level_skip, top/1/w1_first_successor,
       top/0/saturation_short (0.315 issues per cycle, known issues)
   * - W2
     - A core walks a recorded chain at one lookup per cycle. No stream is
       confirmed, every lookup is a trigger, contexts are reallocated every
       16 cycles, and first-line reads fill the R channel.
     - Major
     - A core has at most one stream waiting for its first history line. A
       further index hit replaces it unless it is confirmed, and is refused
       and counted in REFUSED if it is.
     - unit/str/one_first_line, top/0/w2_fast_core (known issues)
   * - W3
     - Three-miss walks whose recorded instances went on elsewhere keep
       confirmed catching-up streams for 38 lookups and refuse every trigger
       of the core for about 150 cycles.
     - Major
     - A catching-up stream is killed once every line it requested has been
       compared without a match, when its core has looked up more lines
       than it holds, and when its first line is later than the read bound
       plus its request path.
     - unit/str/w3_diverging, unit/str/catch_no_match,
       unit/str/catch_two_lines
   * - W4
     - Hinted mode, sixteen cores at a retire every 4 cycles in regions of
       two records. Closing the line at each region end writes 2 lines per
       cycle against one W beat, and a mark that takes a selector turn needs
       six entries per cycle from a selector of four.
     - Critical
     - A region end is one mark slot with a reserved value. It is placed
       only in a selector turn that no record takes while the write queue
       holds fewer than half its lines, and is otherwise dropped and counted
       in MARKS_DROPPED (interface specification, sections 4.1 and 5.1).
     - unit/rec/mark_same_cycle, mark_nested, mark_empty_region,
       mark_mode_change, mark_tail, reserved_lines; unit/hwc/mark_place,
       mark_room, mark_turns, random_marks, saturation_marks (and their
       16-core forms); top/0/region_end_saturation; top/1/region_end_short
       and region_end_long; make accept, accept_scan at 75.8%
       accuracy and 76.4% coverage
   * - W5
     - Two layouts of 10 GB each and a CI run on one 24 GB machine. A layout
       is stopped out of memory in detailed routing.
     - Major
     - Each layout run is held to a memory limit (``PNR_MEM_GB``, 10 GB by
       default) and reports its peak. Two run at once only while no CI or
       other large build runs.
     - ``make pnr``. The README's Layout section holds the record. Its
       table of the units routed on this revision gives each run's peak
       memory and what ran beside it (CI for ``dpf_pfq_sel`` and
       ``dpf_pfq_issue``), and its table of the runs that did not finish
       gives the peak of each and says that no CI run was beside them. The
       table of the units routed on an earlier revision gives the peak
       memory only, so whether CI ran beside those four runs is not
       recorded.

The following cases were found while the revisions were built (X1 to X6)
and by a review of the port choice, the arbiter's queries, the reset
contract and the invalidate-all rules (X7 to X14).

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - X1
     - A stream that skips after every late match pushes its skipped
       addresses out of the four kept ones before its core reaches them, so
       the core's lookups become triggers and the R5 walks lose their
       streams.
     - Major
     - A stream skips only after a late match made while its core is in
       turn mode, which the arbiter enters when the core's candidates wait
       for port turns (interface specification, section 5.2.2).
     - unit/str16/level_skip, top/0/r5_latency
   * - X2
     - Two index hits of one core in one cycle both allocate, and the
       one-first-line rule cannot hold.
     - Minor
     - At most one allocation per core per cycle. The second is refused and
       counted in REFUSED.
     - unit/str/one_first_line
   * - X3
     - A kept address stays matchable after its LLC request is valid, until
       four later choices push it out. A lookup of the pending line then
       counts LATE twice, and a lookup after a snoop of the line is a late
       match where it should be a miss.
     - Major
     - A chosen address, and the first successor, stop matching a miss in
       the cycle the buffer allocates the pending line of their request, or
       their drop event arrives. A core's candidates end in the order taken,
       so each end belongs to the stream's oldest chosen address still
       waiting. A requested address is kept only as a marker that a lookup
       reaches by hitting the line or finding it pending, which skips the
       stream as a late advance would and adds nothing to LATE (interface
       specification, sections 5.2 and 5.2.2).
     - unit/str/x3_kept_until_request, unit/str16/level_skip,
       fill_lookup, fill_snoop and lookup_snoop of top-level builds 1 to 3,
       top/0/e2e_chain, top/2/e2e_chain, top/1/flush_asid, flush_vmid,
       flush_both, region_end_short and region_end_long
   * - X4
     - With the demand rule applied over a candidate's whole wait, the R5
       walks no longer bring the in-flight table near full, because the
       cores had already missed many of the lines the arbiter requested.
     - Minor
     - The walks run ahead of their cores so that the prefetched lines are
       not yet looked up.
     - top/0/r5_latency (114 of 128 in flight at every burst, seed 502)
   * - X5
     - Region-end marks written by the combiner reach a stream as an address
       and are prefetched as line 0xFF_FFFF_FFFE.
     - Major
     - A stream ends at a mark without a kill, and a mark is never queued,
       offered or matched. The index array stores the successor count.
     - unit/str/mark_mid, mark_start, mark_last; unit/idx/refresh;
       top/1/e2e_chain, top/1/random
   * - X6
     - The head's issue bit reaches the arbiter about 860 ps after the clock,
       behind the stream engine's decision to allocate. It chose whether a
       port's filter, in-flight and demand checks served the head or the
       slot, so every compare waited for it, and ``make synth`` missed by
       178.6 ps in the arbiter.
     - Major
     - Each head and each slot has a query of its own, four filter reads and
       four in-flight queries. The issue bits, kills and reallocations only
       gate the results of the compares.
     - unit/pfq/late_issue, random and random_small. ``make synth`` was not
       run on this revision.
   * - X7
     - In cycle s core A's candidate in port 0's slot is held, because a
       first successor is checked on port 0. Port 1 selects A's next
       candidate, which is cancelled, so port 1 sends nothing although
       other cores prefer it. Port 0 selects core B, whose candidate needs
       the slot that A still holds, and its outcome is open. Whether the
       round-robin orders and A's last port move is not stated. If they
       stay, port 1 selects A again in s+1 and stays idle while first
       successors keep holding A (one per cycle when A's waiting stream is
       replaced every cycle).
     - Major
     - A core whose slot candidate is held by a reserved first successor,
       and a port whose slot is held, take no part in the selection, so no
       selection is cancelled. The orders and last ports move only on a
       selection that enters a slot. ``dpf_pfq_sel`` finds held slots from
       the head's valid bit and core alone, so the late issue bit and kills
       stay off the port choice.
     - unit/pfq/x7_held_slot and x7_held_slot_small (both fail on the
       earlier RTL), top/0/random, top/0/r5_latency with its walks sped up
       24 lookups ahead of each burst (16 left 108 of 128 entries in flight
       at the bursts, below the 112 it checks).
   * - X8
     - A lone core, 5 free in-flight entries, both ports open, last
       selected on port 0. Its candidate prefers port 1, port 0 has no
       candidate, and rule 6 still holds port 1 back. The core waits in
       every cycle until a sixth entry is freed, against the statement
       that a lone core with both ports open is selected in every cycle.
     - Minor
     - Rule 6 applies only when both ports select. A single selection takes
       the entry on either port. The RTL already applied the rule to two
       selections only, except when port 0's selection was cancelled by a
       hold, which the X7 fix removes.
     - unit/pfq/x8_one_entry (fails on the earlier RTL at the held port 0)
   * - X9
     - Two first successors of line L in one cycle, lane 0 of core A and
       lane 1 of core B. A's buffer holds L, its filter holds {A, L} or
       its allocation is refused, so lane 0 sends nothing. The section 8
       row still drops lane 1, and with the equality compare gated by the
       issue bit alone it is dropped although L is neither in flight nor
       filtered for B. B's trigger then has no request by cycle 6.
     - Major
     - Lane 1 is dropped as equal only when lane 0's first successor is
       requested (issue bit and none of its own drop checks). The RTL of
       ``dpf_pfq_issue`` already drops it only then, and the section 8
       row now says so.
     - unit/pfq/x9_lane_one_alone (lane 0 held in A's buffer, in A's
       filter only, or refused, and lane 0 requested as the control). Lane
       1 is requested in the cycle after the heads in each of the three
       cases. Not run at the top level.
   * - X10
     - Cores A and B prefer port 0, B because port 1 is closed to it (its
       bank 1 has one line that is not pending). Port 0 selects A. The new
       section 8 row selects B for port 1, but rule 5 takes only a
       candidate open to port 1, so B waits and a third core can take it.
     - Minor
     - The row says that the other is selected by rule 5 when it is open
       to the other port. The RTL already did so.
     - unit/pfq/x10_rule5_open and x10_rule5_open_small (pass on the
       earlier RTL as well)
   * - X11
     - An APB master released with the block puts a MAINT_CMD write's setup
       phase in cycle 1. The block's logic is in reset through cycle 1 and
       sees only the access phase from cycle 2, and the reset table covers
       only setups in cycle 2 or later, so whether ``pready`` rises in cycle
       3 or 4 and whether the write takes effect is open. Likewise a lookup
       handshaked in cycle t with reset asserted in t+1 gets no answer in
       t+2, although the contract names only the snoop, LLC and AXI peers
       as dropping outstanding transfers.
     - Major
     - Section 7 names the cores and the APB master as peers reset with the
       block. A transfer whose setup phase is in cycle 0 or 1 is performed
       as if set up in cycle 2 and completes in cycle 4 at its own address.
       A lookup handshaked in cycle t is answered only if ``rst_ni`` is still
       high at the edge that ends cycle t+2, and the core drops it
       otherwise. An APB transfer cut by a reset is not performed.
     - reset_apb_setup and reset_lookup_flight of top-level builds 0 and 1.
       A transfer cut by the fall of ``rst_ni`` is not tested.
   * - X12
     - Core c holds records P and Q in slots 4 and 5 of its open line S.
       The MAINT_CMD write completes in w, S is discarded in w+1, and
       record R takes slot 0 under the kept sequence number S in w+2.
       Section 5.1 forms the update of P with pointer {c, S, 4} and
       successors Q and R, and nothing drops it once the on-chip clear has
       passed its set. When the new line S is written with tag S, the
       pointer names another record, and a stream started from P after the
       command reads slots 7 on of the new line. The tag cannot tell, so
       the third invariant is broken.
     - Major
     - In cycle w+1 each core's last two records are cleared with its open
       line, so the first two records after it form no update. The index
       update row of section 8 of the interface specification now says
       so.
     - top/1/invall_first_updates, top/0/invall_first_updates
   * - X13
     - Open line S holds slots 0 to 10, and a retire handshaked in cycle w-2
       is placed in slot 11 in cycle w, which completes S. The line is
       written as usual, but the records row says such a retire is
       discarded exactly when it was placed by cycle w.
     - Minor
     - The row says discarded exactly when it was placed by cycle w into a
       line still open after cycle w, and that a line completed by cycle w
       is written.
     - top/1/invall_line_complete, top/0/invall_line_complete
   * - X14
     - Core A's trigger has a port 0 reservation for its first successor in
       cycle 5, and its allocation is refused in cycle 4. Core B's
       candidate is checked in port 0's slot in cycle 4. The text does not
       say whether a refused or withdrawn first successor counts as checked
       and holds the slot, so B's request is valid in cycle 5 or 6. A
       lookup of B's line handshaked in cycle 5 then finds it pending
       (LATE) or drops it by the demand rule.
     - Minor
     - A slot is held by every first successor whose reservation stands in
       its check cycle, issued or not, which keeps the late issue bit off
       the hold. ``dpf_pfq_issue`` holds on the head's registered valid bit,
       so a trigger that missed the index holds the slot as well, because
       its reservation was made before the index answered. Section 5.2.2
       and the section 8 row say so.
     - unit/pfq/x14_refused_head (refused head on A's port, on the other
       port of another core and of B's own core, and no head). B's
       candidate is requested in o+4 where the slot is held and in o+3
       otherwise. Run on a copy with the hold on the issue bit, the test
       fails in both held cases. unit/pfq/late_issue now has port 1 wait
       beside the heads of lane 1. top/1/r6_chain40 passes. With this change
       alone, top/0/r5_latency (seed 502) held at least 111 of 128 entries
       in flight at its burst lookups where the test asks for 112, against
       117 without it, with 204 late lookups and 7 refused triggers against
       70 and 1. Whether the holds of triggers that miss the index cause the
       loss was not measured. The test's walks now run 24 lookups ahead of
       each burst, where it holds 114. ``make synth``
       was not run on this revision.

11 History supply at saturation
===============================

The saturation trace was followed read by read on this revision
(top/0/saturation_short, ``make test``, seed 703, 1,000-cycle window). The
saturation tests report the figures below themselves, and ``+trace_supply``
prints every read. A stream is allocated in cycle 4 of its trigger, so its
first line reaches it four cycles later than the table counts from the
allocation. The table below gives the mean and longest time of each step of
a first line, in cycles, over the 222 streams allocated in the window.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Step of the first line
     - Mean
     - Longest
   * - Allocation to the request at the combiner (stream engine)
     - 5.9
     - 16
   * - Request to the combiner's lookup
     - 2.2
     - 5
   * - Lookup to the manager's read slot
     - 2.2
     - 5
   * - Read slot to the AR handshake
     - 2.4
     - 8
   * - AR handshake to the last R beat
     - 49.9
     - 165
   * - Last R beat to the answer leaving the combiner
     - 3.0
     - 3
   * - Answer to the stream
     - 1.0
     - 1

The first line reached its stream 66.6 cycles after the allocation on
average. Of the 222 first lines, 7 arrived within 30 cycles of the allocation and 40
after 90 cycles or more. The core had made 14.9 lookups since the allocation
on average when its stream's first line arrived. Of those lines, 101 held
one of the core's last eight lookups, 70 held none, 3 reached a stream that
had already stopped catching up, and 48 arrived for a stream that had been
killed or reallocated. A stream's later lines were requested 65.8 cycles
after its allocation on average, after its first line had returned. They
rank as read-ahead, and they also wait for a line slot still busy with a
read of the context's previous occupant. The wait was not split between
the two causes.

The memory time dominates. The testbench draws 4 to 40 cycles per read, but
the history reads keep the R channel full: 449 reads (0.90 beats per cycle)
were sent in the window, so the last beat came 46 cycles after the AR
handshake at the median, 87 at the 90th percentile and 187 at most, beyond
the 80 cycles that section 5.2.1 of the interface specification sizes the
queue for. Of those reads, 181 (40%) were answered to a stream that no
longer waited for them, 249 went to streams still catching up, and 19 (4%)
fed a stream that had caught up with its core.

The table below gives the cause of each of the window's 2,000 LLC port
slots. A slot's cause is taken in the arbiter's selection two cycles before
the request, or in its drop checks one cycle before it.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Port slot
     - Slots
   * - LLC request sent
     - 333
   * - No candidate of any core in the arbiter
     - 805
   * - Candidates of one core only, already on the other port
     - 380
   * - First successor dropped in its check
     - 243
   * - Ordinary candidate dropped by the demand rule
     - 213
   * - Withdrawn, waiting behind a first successor, other drops, bank room
     - 26

No core had a candidate in the arbiter in 468 cycles of the window. In
those cycles the 64 contexts were on average 41.5 idle, 16.4 empty while a
history read was in progress, 3.2 empty with no read, and 2.9 holding
addresses that their counts kept back. In the window 1,630 index hits were
refused because their core's waiting stream was confirmed, 226 started a
stream and 18 replaced a waiting one. Of the 222 streams killed in the
window, 135 reached the mismatch threshold, 54 were catching up when their
core passed them, 26 had no first line within 96 cycles, 6 were duplicates
and 1 had compared every line without a match.

Three changes to the history request and answer path were built and
measured on the same test, and each was withdrawn, because with it
top/0/r5_latency, which passes on this revision, fails. Its walk no longer
brings the in-flight table near full at the bursts (at least 112 of 128 are
needed, and this revision reaches 117), although every latency check of the
test still holds. The findings below record them.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - Y1
     - A new stream's second and third lines rank as read-ahead and are
       requested 66 cycles after the allocation on average, after the first
       line has returned, so the catch-up compare has only the first line,
       whose queued slots mostly end before the core's last eight lookups.
     - Major
     - Not fixed. A class of start lines (the lines a stream asks for while
       its first line is outstanding) ranked between first lines and
       read-ahead in both request stages. Together with Y2 it raised the
       saturation figure to 0.366 issues per cycle, the later lines were
       requested 40 cycles after the allocation, and 115 first lines found
       their core against 62. The R5 walk then reached only 109 of 128.
     - top/0/saturation_short, top/0/r5_latency
   * - Y2
     - A history read waits one cycle in a read slot of the metadata manager
       on an idle AR channel (2.4 cycles from slot to AR on average).
     - Minor
     - Not fixed. A read accepted while no slot waits and the AR register
       is free went straight to the AR register, which took the step to 1.3
       cycles.
     - top/0/saturation_short, top/0/r5_latency
   * - Y3
     - A memory answer waits one cycle in the combiner's response register
       after its last beat has been registered.
     - Minor
     - Not fixed. Memory answers left from the last beat's registers, which
       took the step from 3 to 2 cycles. With Y2 and without Y1 the
       saturation figure was 0.348 and the R5 walk reached only 106 of 128.
       With all three changes they were 0.360 and 105.
     - top/0/saturation_short, top/0/r5_latency
   * - Y4
     - The history reads fill the R channel, so a read takes 50 cycles on
       average from AR to its last beat and up to 187, and 40% of them
       return to streams already killed or reallocated.
     - Major
     - Not fixed. A read sent on AR cannot be withdrawn, and a read waits in
       the block for only about 6 cycles before AR. The churn of streams
       (kills and reallocations) must fall for the reads to fit.
     - top/0/saturation_short (known issues)
   * - Y5
     - Port slots go empty for causes outside the history supply: no
       candidate (40%), candidates of one core only (19%), first successors
       dropped because their core looks them up at once (12%) and the demand
       rule (11%).
     - Major
     - Not fixed.
     - top/0/saturation_short (known issues)

12 Review of the turn mode and the kept addresses
=================================================

The arbiter's turn mode (interface specification, sections 5.2 and 5.2.2)
and three proposed mends of the stream loss at the saturation lookup rate
were reviewed by a reviewer who had no part in them and read only the
requirements and the specification. The cases were worked by hand and in a
cycle model of the specification's text (one stream per core, unlimited
history, lookahead 8, every port open), not of the RTL. The mends were:
skipped and waiting addresses are never pushed out of the kept addresses
(K6 to K8), the catch-up compare reaches back over more lookups (K9), and a
trigger whose index hit is certain to be refused is refused at admission
(K10). The first was built, and K1, K3 and K10 were mended later in the forms
that section 13 reviews.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - K1
     - 16 cores at one lookup every 4 cycles, every core in turn mode. In
       the model the two ports sweep the cores one behind the other, so a
       core's turns come 3 and 13 cycles apart instead of every 8. A
       candidate chosen for the long gap is selected two cycles before its
       core's lookup and dropped by the demand rule, and the model issues
       about 1.4 prefetches per cycle.
     - Major
     - Fixed. Both ports share one round-robin order (section 5.2.2, rules
       4 to 6). With consecutive chain lines the RTL gave 2.000 per cycle at
       64 seeds before the change. With scattered lines (``+spread``) it gave
       1.905, 1.972 and 1.975 at three of seeds 1 to 8, and 1.982 to 1.998 at
       all eight after it. The deeper losses of the model (about 1.4) were
       not reproduced in the RTL.
     - top/0/pf_rate_chain_convoy, pf_rate_chain_convoy_b,
       pf_rate_chain_convoy_c, unit/pfq/shared_order
   * - K2
     - Noise on cores 4 to 15 admits a trigger on both lanes in every cycle.
       Each admitted trigger holds its port's slot in its check cycle
       whatever its outcome, so the candidates of cores 0 to 3 stay in their
       slots for as long as the noise lasts. No stated bound counts this,
       because no selection is made.
     - Major
     - Not fixed (known issues, trigger flood).
     - None
   * - K3
     - D = ceil((NumCores/2 + 1) / 3) assumes one lookup every 4 cycles.
       With the cluster's four misses per cycle spread over 8 cores (one
       lookup every 2 cycles) the condition needs D of 7 or more, and at 4
       cores no D keeps ahead of one lookup per cycle.
     - Major
     - Partly fixed. D is taken from the core's lookup gap and is at most 3
       (section 5.2). Where the bound asks for more (gaps of one or two
       cycles, three at 16 cores), chosen addresses are still dropped by the
       demand rule, about 190 per core on the four-core trace at a 2-cycle
       gap (known issues, skip distance).
     - unit/str/level_turn_slow, top/1/pf_rate_chain_four_g2
   * - K4
     - A core in turn mode is taken once in two cycles in the reviewer's
       reading of the register's ready rule, against the once in three that
       section 5.2.2 states.
     - Minor
     - Not fixed. The text was not changed.
     - None
   * - K5
     - Turn mode is left only by a selection, so a core with no candidate
       stays in it, and a slow walk far from saturation still skips D
       addresses after a late advance. top/0/invall_lookups at seed 1403
       met this on cores 12 and 15.
     - Minor
     - Not fixed. The skipped addresses are now kept until the core reaches
       them (K6), so they no longer start a second stream. Leaving turn mode
       after two idle cycles, tried with a ready that lets a core choose at
       its expected turn, raised the four-core trace at a 2-cycle gap from
       0.89 to 0.93 per cycle but lowered the 16-core chain trace at a
       4-cycle gap to 1.500, and was not built.
     - top/0/invall_lookups
   * - K6
     - Skips held apart in D entries that a new skip clears lose the older
       skips: a pending find skips again before the core has reached the
       last skipped address, and that lookup matches nothing.
     - Major
     - Not built in that form. A skipped address stays kept until a lookup
       removes it, a catch-up compare moves the stream, or the stream ends,
       and a new kept address pushes out only a requested one.
     - unit/str/late_clears_mismatch, kept_skipped_one, kept_skipped_two
   * - K7
     - The proposal left open where a skipped address stands in the
       stream's order, whether a catch-up compare clears it, and whether a
       match in cycle t sees that cycle's skip.
     - Minor
     - Section 5.2 keeps skipped addresses among the kept addresses, in
       order, and a catch-up compare drops the kept addresses as before.
       Places free from the cycle after a request, drop or lookup.
     - unit/str/kept_skipped_one, kept_skipped_two
   * - K8
     - With three skipped addresses and one waiting choice every kept
       address is unrequested, and if the walk has diverged the stream can
       never choose again. With ``kill_threshold`` at 0 it holds its
       context until the oldest-credit rule takes it.
     - Minor
     - Stated in section 5.2. The stream is freed by a kill or by
       replacement, as a diverged stream is today.
     - unit/str/kept_waiting_one, kept_waiting_two
   * - K9
     - A compare that reaches back 24 or 32 lookups finds a late first line's
       core, but the stream then empties its queue before its next line,
       requested only when the first is consumed, comes back, and
       mismatches kill it.
     - Major
     - Not built. The longer reach misses its aim alone (known issues,
       catch-up compare).
     - top/0/saturation_short (known issues)
   * - K10
     - Refusing such a trigger at admission leaves the replacement churn
       of unconfirmed streams, and an index miss refused there loses its
       bucket fill.
     - Minor
     - Built in a narrower form: a miss is no trigger while its core has a
       confirmed stream waiting for its first line (section 5.2). The bucket
       fill that such a miss would have read is lost (finding S1).
     - unit/str/one_first_line, top/0/saturation_short,
       top/0/saturation_chains (known issues)

13 Review of the shared port order, the lookup-gap skip and the held trigger
===========================================================================

Three mends of the prefetch issue rate near saturation were reviewed by
reviewers who had no part in them and read only the requirements and the
specification. One shared round-robin order serves both LLC ports (section
5.2.2). A skip set by a match of kept addresses alone starts in its own
cycle, and D follows the core's last lookup gap (section 5.2). A miss is no
trigger while its core has a confirmed stream waiting for its first line
(section 5.2). The cases were worked by hand and in small cycle models of the
specification's text, not of the RTL. Findings P1 to P3, S2, S6 and S7 were
fixed before the changes landed.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P1
     - Five free in-flight entries, the order at core 2, which prefers port
       1, and core 3 open to both ports. Section 5.2.2 keeps core 2's
       selection, and three rows of the collision table in section 8 still
       gave the old per-port outcome.
     - Major
     - The rows for two candidates preferring one port, a held slot and one
       spare in-flight entry were rewritten from the shared order.
     - unit/pfq/x8_one_entry
   * - P2
     - Four cores, core 3 open to port 1 only while its bank 0 waits for
       fills, and port 1 short of credits in every other cycle. The shared
       order passes core 3 in each cycle in which port 1 is closed and is back
       behind it in the next, so core 3 is never selected.
     - Major
     - A port closed to every core (credits or a held slot) leaves the other
       port to select alone from an order of its own, and the shared order
       does not move. The bound on a core's wait counts both kinds of cycle.
     - unit/pfq/p2_one_port_alone
   * - P3
     - Core 3's first selection is withdrawn in cycle s and core 4 enters the
       other slot. The order moved past core 4, so core 3's next candidate
       waited a whole round.
     - Minor
     - The order starts at the core of a withdrawn first selection.
     - unit/pfq/p3_first_withdrawn
   * - P4
     - At saturation the first selection of each pair takes its preferred
       port, so the second core's bank preference (rule 2) is never used and
       it can evict a valid line while its other bank holds an invalid one.
     - Minor
     - Not fixed. Swapping the ports needs the second selection's preference
       ahead of the port choice, one more stage on the block's worst path.
     - None
   * - S1
     - A miss of a core whose confirmed stream waits for its first line
       is no trigger, so a line held only in the in-memory bucket is not
       installed, a hit whose allocation would fall after the wait ends is
       not started, and a miss in the cycle the waiting stream is killed is
       lost too.
     - Major
     - Not fixed. Judging the miss at allocation would keep the bucket fill
       but needs a trigger without a port reservation and without the
       latency bound, which the specification does not have (known issues).
     - None
   * - S2
     - Such a miss changed none of TRIGGERS, INDEX_HITS and REFUSED, so the
       counter checks could not see it.
     - Minor
     - Such a miss counts in TRIGGERS and REFUSED of its core (sections 5.2
       and 9.2), and section 8 has a row for it.
     - unit/str/one_first_line
   * - S3
     - Four cores, lookup gaps of 13, 4 and 4 cycles repeating. The lookup
       after the long gap gives D = 0, and the next address is dropped by the
       demand rule in about half the choices although each gap's own entry
       meets the bound.
     - Minor
     - Not fixed. D follows the last gap only (known issues, skip distance).
     - None
   * - S4
     - Four cores at a 4-cycle gap, port 1 closed for four cycles. Port 0
       serves the cores alone, the request comes two cycles later than the
       derivation of D assumes, and the demand rule drops it.
     - Minor
     - Not fixed. The derivation assumes both ports open, and section 5.2.2
       bounds the lone-port wait.
     - None
   * - S5
     - A catch-up match decided by a lookup before the latest one, at a gap
       of 8 cycles at four cores (D = 0). The next address was already
       missed by the core, and its request ends evicted unused.
     - Minor
     - Not fixed (known issues, skip distance).
     - None
   * - S6
     - The first skipped address was stated to leave in the lookup's cycle,
       while a kept place freed by that lookup counts only from the next
       cycle.
     - Minor
     - Section 5.2 states that it leaves in the lookup's cycle only when a
       kept place is free at the start of the cycle. The RTL's skip already
       judged the place that way.
     - None
   * - S7
     - A lookup matched in a context's allocation cycle could be read as
       setting a skip for the new stream.
     - Minor
     - Section 5.2 states that it sets none and that the allocation clears
       the skip, as the RTL does.
     - None
   * - S8
     - 16 cores at a 2-cycle gap: D is held at 3 where the bound asks for
       more, and 72 of 75 choices in the model are dropped by the demand
       rule, each taking a turn of the core.
     - Minor
     - Not fixed (known issues, skip distance).
     - None
   * - S9
     - 16 cores in turn mode. The first successor is found pending in the
       cycle after its lookup, and the second stored successor, not yet
       chosen because the core's register holds another candidate, is
       skipped and never requested. This was so before these mends too.
     - Minor
     - Not fixed (known issues, second successor).
     - None
