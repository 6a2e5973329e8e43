.. ============================================================================
.. interface.rst : Downpour-PF interface specification
.. ============================================================================

=====================================
Downpour-PF Interface Specification
=====================================

1 Design
========

Downpour-PF records the retired L1 data misses of every core into a history
ring in memory and indexes them in an on-chip index cache shared by all cores.
When a core misses on an address that the index knows, a stream context
follows the recorded history from that point and prefetches the successor
lines from the last-level cache (LLC) into the core's own prefetch buffer. The
core looks up every L1 miss in its buffer first. A hit returns the line and
credits the stream, which then runs further ahead.

The block has one clock (``clk_i``) and one active-low asynchronous reset
(``rst_ni``). Every port is synchronous to ``clk_i``. This document specifies
what is seen at the ports and registers. Where it and the RTL disagree, this
document decides.

2 Configuration
===============

The block is configured by one parameter of type ``dpf_cfg_t`` from
``dpf_pkg``. The fields that change behaviour at the ports are listed below.

.. list-table::
   :header-rows: 1

   * - Field
     - Default
     - Tested
     - Meaning
   * - NumCores
     - 16
     - 4, 8, 16
     - Cores served. Per-core ports are arrays of this size.
   * - NumStreams
     - 64
     - 16 to 64
     - Stream contexts, NumStreams/NumCores per core.
   * - PbufLines
     - 32
     - 16 to 64
     - Buffer lines per core, two banks of PbufLines/2.
   * - IndexEntries
     - 8192
     - 2048 to 8192
     - On-chip index entries, 8 ways per set.
   * - InflightMax
     - 128
     - 128
     - LLC prefetches in flight, whole block.
   * - LlcCredits
     - 64
     - 64
     - Credits of each LLC read port after reset.
   * - AxiReadIds, AxiWriteIds
     - 32, 16
     - 32, 16
     - AXI IDs, one transaction per ID at a time.

Physical addresses are 46 bits and lines are 64 bytes, so a line address is
40 bits. ASID and VMID are 16 bits each.

3 Ports
=======

Every port struct below is a type parameter of ``dpf_top`` whose default is
the struct of the same name in ``dpf_pkg``. A replacement type must keep the
field names and widths.

3.1 Clock and reset
-------------------

The clock and reset are listed below.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk_i
     - in
     - 1
     - Clock, 400 MHz nominal.
   * - rst_ni
     - in
     - 1
     - Asynchronous reset, active low. Deassertion is synchronized inside the
       block.

3.2 Core ports
--------------

Each core c has three request ports and one response port, listed below. The
``valid`` of a request is a transfer only in a cycle where the matching
``ready`` is high.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - lookup_req_i[c]
     - in
     - lookup_req_t
     - L1-miss lookup: valid, addr (40-bit line address), asid, vmid.
   * - lookup_ready_o[c]
     - out
     - 1
     - Lookup accepted when high.
   * - lookup_rsp_o[c]
     - out
     - lookup_rsp_t
     - Answer: valid, hit, data (512 bits, byte 0 in bits [7:0]).
   * - retire_req_i[c]
     - in
     - retire_req_t
     - Retired L1 data miss in commit order: valid, addr, asid, vmid.
   * - retire_ready_o[c]
     - out
     - 1
     - Retire accepted when high.
   * - hint_req_i[c]
     - in
     - hint_req_t
     - Hot-region hint: valid, is_end (0 begin, 1 end).
   * - hint_ready_o[c]
     - out
     - 1
     - Hint accepted when high.

The lookup, retire and hint ports never stall. Their ``ready`` outputs are low
in reset and until cycle 3 after its release (section 7), and high in every
other cycle. Every lookup handshaked in cycle t is answered in cycle t+2 with
``lookup_rsp_o.valid`` high, whether it hits or misses, unless a reset falls
before the answer (section 7). ``valid`` is high in no other cycle. On a miss
``data`` is don't-care.

3.3 Snoop port
--------------

The home node sends invalidating snoops on the port listed below.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - snoop_req_i
     - in
     - snoop_req_t
     - valid, addr (line address), core_mask (16 bits, bit c for core c).
   * - snoop_ready_o
     - out
     - 1
     - Accepted when high. Low in reset and until cycle 3 after its release
       (section 7), like the core ports, and high in every other cycle.
   * - snoop_ack_o
     - out
     - 1
     - One pulse per snoop, in order, in cycle t+2 for a snoop handshaked in
       cycle t.

Mask bits at or above NumCores are ignored. A snoop handshaked in cycle t is
ordered before every lookup handshaked in cycle t or later. Once its
acknowledge is seen, no buffer of a masked core holds the line, and no fill
that could carry a value older than the snoop will be installed.

3.4 LLC read ports
------------------

The block has two LLC read ports, p = 0 and 1, listed below. Each request is a
read-shared, no-allocate request for one line.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - llc_req_o[p]
     - out
     - llc_req_t
     - valid, addr (line address), core (requesting buffer), id (7 bits).
   * - llc_rsp_i[p]
     - in
     - llc_rsp_t
     - credit, valid, id, poison, data (512 bits).

Flow control is by credits. Each port holds LlcCredits credits after reset,
spends one per request and regains one for each cycle in which
``llc_rsp_i[p].credit`` is high. The LLC must be able to accept every request
the credits allow. There is no ready signal on either direction.

Every request gets exactly one response on the same port, carrying the
request's ``id``. Responses may return in any order. The block accepts one
response per port per cycle and never stalls a response. A response with
``poison`` set is discarded. Ids are unique among the requests outstanding on
both ports. An id is outstanding from the cycle after its request until its
response arrives on the request's port. Any other response is stray. A stray
response is counted and dropped.

3.5 AXI4 metadata manager
-------------------------

The block is an AXI4 manager with a 256-bit data bus and 46-bit addresses,
on the two ports listed below.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - axi_req_o
     - out
     - axi_req_t
     - aw_valid, aw, w_valid, w, b_ready, ar_valid, ar, r_ready.
   * - axi_rsp_i
     - in
     - axi_rsp_t
     - aw_ready, w_ready, b_valid, b, ar_ready, r_valid, r.

It drives ``size`` = 5 (32 bytes), ``burst`` = INCR, ``cache`` = 0011 and
``prot`` = 000, and all write strobes high. It never uses locked or exclusive
access. The channels and fields it uses are listed below.

.. list-table::
   :header-rows: 1

   * - Channel
     - Fields used
     - Notes
   * - AW, AR
     - id (5 bits), addr, len, size, burst, cache, prot
     - ``addr`` is 32-byte aligned. No burst crosses 4 KB.
   * - W
     - data, strb, last
     - Beats in AW order. The block does not interleave write data.
   * - B
     - id, resp
     - ``b_ready`` is high from cycle 3 after a reset (section 7).
   * - R
     - id, data, resp, last
     - ``r_ready`` is high from cycle 3 after a reset (section 7).

The block has at most 32 reads and 16 writes outstanding and at most one
transaction per ID. Read IDs 0 to 7 carry index-table traffic (bucket fills and
table-walk reads) and 8 to 31 history reads. Write IDs 0 to 13 carry history
bursts and 14 to 15 index-table writes (victim write-back and table-walk
writes). AW, W and AR hold ``valid`` and the payload stable until
``ready``, and accept any backpressure. Once an AW is sent, its W beats are
presented without a wait caused by the block. The subordinate may return
responses of different IDs in any order.

History bursts take the AW channel, and with it the W channel, ahead of
index-table writes. The history write queue offers a formed burst once its
first line is buffered, or while at least two W beats of earlier history
bursts are still owed, because its first line is then read before those
beats are sent. A history burst can thus wait at AW while the previous one
streams. An index-table write whose ordering lets it go counts the beats of
the history bursts sent ahead of it and takes the next AW turn once they
reach 32. While both wait, history therefore keeps at least 32 of every 40
W beats, more than the 0.67 beats per cycle of four records per cycle, and
every index-table write is sent. Index-table writes hold their miss entries
meanwhile, and a victim that finds no free entry is dropped and counted in
VICTIMS_DROPPED (section 11.2).

A read or a write to a 64-byte granule waits until the B response of every
write the block has outstanding to that granule. A write does not wait for
reads of its granule, so a history read that overlaps the write of a
wrapping ring line can return old and new beats, which the sequence tag and
the window check of section 4.2 then find stale. Reads to one granule are not
ordered against each other.

3.6 APB4 registers and interrupt
--------------------------------

The register port is an APB4 completer with a 16-bit byte address and 32-bit
data. Its signals are listed below.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - apb_req_i
     - in
     - apb_req_t
     - paddr, pprot, psel, penable, pwrite, pwdata, pstrb.
   * - apb_rsp_o
     - out
     - apb_rsp_t
     - pready, prdata, pslverr.
   * - irq_o
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set.

Every transfer takes two access cycles, except a held write of a ring register
(section 9.2). ``pready`` is low in the first and high in the second, and
``prdata`` and ``pslverr`` are valid with it. ``paddr[1:0]`` and ``pprot`` are
ignored. An access to an unmapped address completes with ``pslverr`` high, has
no effect and reads zero. Unmapped are the words below 0x1000 that section 9.1
does not list, the registers of cores at or above NumCores, per-core offsets
outside 0x00 to 0x10 and 0x40 to 0x8C, and every address from 0x2000 up. A
write to a read-only register or field is ignored without an error. ``pstrb``
applies byte by byte to read-write and write-one-to-clear registers and to
MAINT_CMD, where a byte that is not strobed is taken as zero. It is ignored on
reads. ``irq_o`` is registered and follows the status one cycle later. The
register map is in section 9.

4 Data formats
==============

4.1 History line
----------------

A history line is 64 bytes, written to memory as two AXI beats (bytes 0 to 31
in the first). Its layout is listed below.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [40k+39:40k], k = 0 to 11
     - Slot k, a line address, a region-end mark or empty.
   * - [511:480]
     - Tag, the low 32 bits of the line's sequence number.

Two slot values are reserved and are never recorded as line addresses. They
are listed below.

.. list-table::
   :header-rows: 1

   * - Value
     - Meaning
   * - 0xFF_FFFF_FFFF
     - Empty slot.
   * - 0xFF_FFFF_FFFE
     - Region-end mark (section 5.1). The records before it and the records
       after it belong to different hinted regions.

Each core c records into its own ring of ``ring_lines[c]`` = 2^RING_SIZE lines
at ``ring_base[c]``, which is 4 KB aligned. Line ``seq`` of core c is stored at
``ring_base[c] + (seq mod ring_lines[c]) * 64``. Records fill slots 0 to 11 in
commit order, with a region-end mark taking the next slot like a record. A
line is written when its slot 11 is filled, by a record or a mark, or with
empty slots when the core is drained.

4.2 Sequence numbers and pointers
---------------------------------

Each core has a 48-bit sequence counter, the number of the line being filled.
It is cleared by reset only and advances by one for every line written. A
history pointer is {core (4 bits), seq (48 bits), slot (4 bits)}, 56 bits, and
names exactly one recorded miss.

A pointer is followed only when two checks pass. The window check, on all 48
bits, is ``current_seq - ring_lines < seq`` and ``seq >= first_valid_seq``.
``first_valid_seq`` of a core is set to its current sequence number whenever
its ring registers are written or its recording is re-enabled after an error,
so a ring that is moved or resized never serves a line written under the old
settings. The tag check compares the line's tag with ``seq[31:0]``. A line
read from memory is checked against the window again when its last beat
returns, so a read torn by a ring wrap is stale. A line with ``seq >
current_seq`` is not yet written, which is not stale (section 5.4). After a
history write error on a ring, every read of that ring is stale (section 5.4)
until software re-enables recording of the core.

4.3 Index entry and in-memory table
-----------------------------------

An index entry in memory takes one 32-byte beat. Its fields are listed below,
from bit 0 up.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - valid
   * - [40:1]
     - addr, the line address the entry is for
   * - [56:41]
     - asid
   * - [72:57]
     - vmid
   * - [128:73]
     - pointer: slot [76:73], seq [124:77], core [128:125]
   * - [130:129]
     - successor count, 0 to 2
   * - [170:131]
     - successor 0, the first recorded miss after the pointer
   * - [210:171]
     - successor 1, the second
   * - [213:211]
     - age, 0 for the most recently written entry of the bucket
   * - [255:214]
     - zero

A bucket is 8 entries, 256 bytes, at ``table_base + bucket * 256``. The table
has 2^TABLE_SIZE buckets and is aligned to 4 KB.

4.4 Hash
--------

One hash selects both the on-chip set and the in-memory bucket. For line
address ``a``::

    h      = a[23:0] ^ {a[39:24], a[39:32]}
    set    = h mod (IndexEntries / 8)
    bucket = h mod 2^TABLE_SIZE

TABLE_SIZE must be at least log2(IndexEntries/8), so every entry of one
on-chip set comes from buckets that share the set's bits.

5 Operation
===========

5.1 Recording
-------------

A retire of core c is recorded when prefetching is initialized (section 7),
``CTRL.enable`` and ``CORE_CTRL.rec_enable`` are set, the core is not drained,
and its mode is *always*, or *hinted* with a hint depth above zero. The hint
depth is a nesting counter, incremented by a begin hint (saturating at 255)
and decremented by an end hint (not below zero), whatever the mode. A hint
handshaked in cycle t affects retires from cycle t+1 on, so a hint and a
retire in one cycle see the old depth. A record whose line address equals one
of the last four recorded line addresses of the core is dropped as a
duplicate. A record that finds the core's 8-entry record FIFO full is
dropped. Each case is counted (section 9). A retire of one of the two
reserved line addresses of section 4.1 is not recorded and not counted, as
if recording were off.

In hinted mode an end hint that returns the hint depth of core c to zero
ends a region, and the block requests a region-end mark for it when at
least one record of core c was recorded in hinted mode since the depth last
returned to zero. A retire in the end hint's own cycle belongs to the
region, so its record comes before the mark. Only the outermost end of
nested hints ends a region, and an end with no record since the begin
requests no mark. The mode and ``rec_enable`` are taken in the end hint's
cycle, so a region ended in always mode, or while recording is disabled or
drained, requests no mark, and records of always mode do not count for it.
A mark requested earlier is written or dropped by the rules below whatever
the mode becomes.

The mark is carried with the last record of the region in the record FIFO,
or, when that record has already left the FIFO, it is handed to the
combiner at once. It therefore stays behind every record of the region and
ahead of every later record of the core. In the combiner the mark waits,
pending, for a turn of the record selector that no record takes: it is
placed in a cycle in which fewer than four records are offered for
placement, its core offers none, and fewer than half the write queue's
lines (56 of 112) wait for their B response. Pending marks of several cores
take the free turns in the selector's round-robin order. A pending mark is
dropped and counted in MARKS_DROPPED when its core's next record is placed
first, and when it is pending or requested while a drain of its core is in
progress or in cycle w+1 of an invalidate-all (section 11.1), the cycle in
which the open line is discarded. A mark requested later while the
invalidate-all runs is written or dropped as at any other time, because the
records placed then are recorded as usual (section 8). Such a mark can stand
first in the new line when the records of its region were discarded with
the open line. A dropped mark changes nothing else.

A mark is not a record. It has no pointer, forms no index update, does not
enter the duplicate filter and is not counted in RECORDS. It takes the next
slot of its core's open line, and a mark in slot 11 completes the line,
which is then written like any other. An index update carries only the
successors recorded before the next written mark, with the successor count
(0, 1 or 2) saying how many. The successor fields beyond the count are
zero. Reads answer lines holding marks like any other (section 5.4).

At four records per cycle each region of n records adds one mark, so the
slots and W beats per cycle rise by (n+1)/n, as listed below.

.. list-table::
   :header-rows: 1

   * - Records per region
     - Marks per cycle
     - Slots per cycle
     - W beats per cycle
   * - 2
     - 2.00
     - 6.00
     - 1.00
   * - 3
     - 1.33
     - 5.33
     - 0.89
   * - 4
     - 1.00
     - 5.00
     - 0.83
   * - 6
     - 0.67
     - 4.67
     - 0.78
   * - 12
     - 0.33
     - 4.33
     - 0.72
   * - No marks
     - 0
     - 4.00
     - 0.67

The selector's four turns per cycle are all wanted at a sustained four
records per cycle, so there marks are written only in cycles in which fewer
than four records happen to be offered, and the rest are dropped and
counted. Records are never delayed or dropped by a mark. At r records per
cycle, marks of n-record regions need r/n of the 4 - r free turns, which
holds while r is at most 4n/(n+1) (2.67 for n = 2, 3.2 for n = 4). The W
channel's one beat per cycle is reached only with two-record regions at
four records per cycle, where the turns already limit the marks. Whenever
W backpressure or B latency lets the write queue reach half its lines,
marks are dropped until it falls below, so the queue room that records need
is never taken by marks.

Records enter the history line of their core in FIFO order, up to four records
per cycle over all cores. For record n of a core, the block forms an index
update for record n-2 with its pointer and records n-1 and n as its successors.
Whether an update pairs records placed before a drain or a mode change with
later ones is free. Updates are sampled at 2^-s per core, where s is the
sampling exponent of the core (0 to 7), and a sampled update is written into
the index cache. The sampling decisions come from an LFSR and are not predicted
by the testbench.

Each of the eight index arrays serves one access per cycle, and trigger lookups
have priority. Set s lies in array s mod 8. Every other access (a sampled
update, a fill install, a maintenance walk step, or the write of a row read by
one of these) waits a bounded time. When triggers have taken an array in 8
consecutive cycles while another access waits for it, the array takes no
trigger in the next cycle, and a trigger that needs the array in that cycle is
refused and counted in REFUSED. The array therefore serves at least one waiting
access in every 9 cycles. An update or install needs a read and a write of its
row, so under a trigger in every cycle the k-th of the updates and installs
waiting for one array is applied within 18k cycles, and a walk with no update
waiting clears at least one row of the array in every 18 cycles. Admitted
triggers keep the bound of section 5.2.

Complete history lines are written in bursts of up to four lines of one
aligned group of four. While write IDs are short, a line whose
group is not yet complete may be held back so that complete groups get the
free IDs first. It is held for at most 192 cycles after it enters the write
queue. After that it is sent as soon as a write ID is free, behind only
lines queued before that moment, so the partial line of a drained core is
written however busy the other rings are.

5.2 Triggers and streams
------------------------

A lookup that misses the buffer is a trigger when it hits no line with a fill
in flight and matches no matchable address of the core's streams (below),
prefetching of the core is active, and the core has no confirmed stream
waiting for its first history line (rule 2 below). At most two triggers are
admitted per cycle over all cores, and at most one per core in a build with
one stream context per core. A trigger that cannot be admitted is
refused and counted. An admitted trigger hits the index when an entry's
address and VMID equal the lookup's. The hit makes the entry the most recent
of its set.

On an index hit a stream context of the core is allocated (unless the hit is
refused, below), and the first successor is requested from the LLC. The LLC request for it is valid no later
than cycle 6, counting the lookup handshake as cycle 0, unless the successor is
filtered: already in flight for any core, held by the core's buffer,
recently prefetched for the core, or looked up by the core just before
(section 5.2.2). The second
successor is queued, and the stream reads the history line holding the
pointer and continues with the records after the two successors.

A stream started by an index hit never requests its trigger line before its
two stored successors. An LLC request of core c for the trigger line, valid
after the lookup handshake, therefore comes from a stream that was running
before the trigger (one that held the line behind its first four queued
addresses, or received it from a history read). A successor of the trigger
line requested after that request is an ordinary issue of that stream, and
the bound does not apply to it.

A new stream takes a context of its core by the rules below, in order. They
apply alike to index hits and to starts after a bucket fill.

1. A core allocates at most one context per cycle. A second allocation of
   the core in the same cycle (the later trigger lane, or the start lane) is
   refused.
2. A core has at most one stream whose first history line is outstanding
   (from its allocation until the answer for that line is accepted). While
   it has one, a new stream replaces it if that stream is not confirmed, and
   is refused if it is.
3. Otherwise a free context is taken, and then the context with the oldest
   credit (hit or allocation) among those that are not both confirmed and
   catching up. When every context is confirmed and catching up, the new
   stream is refused.

A refused allocation issues no first successor and is counted in REFUSED of
its core. An index hit is refused as well, whatever these rules give, when
one of the following holds in its allocation cycle (cycle 4 after the
trigger, 5 after a retry), where the MAINT_CMD write completes in cycle w:

- it is cycle w+1 of an invalidate-all, or of a drain of the hit's core or of
  the core whose ring the entry points into;
- the entry's ASID or VMID matches a running flush (from cycle w+1 until the
  command completes);
- prefetching of the core is off.

Every index hit therefore adds one to exactly one of STARTED and REFUSED. A
hit that meets a drain in any other cycle is placed by the rules above, and
its stream then meets the drain like any other (section 11.1).

A miss of a core that has a confirmed stream waiting for its first line, as
its streams stand at the start of the cycle in which the lookup is matched,
is no trigger, because rule 2 would refuse its index hit while the admitted
trigger still held a port slot (section 5.2.2). It reads neither the index
nor the in-memory bucket, and it raises the mismatch count like any unmatched
miss. It is counted as a trigger refused at admission, adding one to TRIGGERS
and one to REFUSED of its core. A stream confirmed later, before the hit's
allocation cycle, refuses the hit by rule 2.

A stream is confirmed when a lookup of its core matches one of its addresses
(a late advance, or a lookup that hits or finds pending a line it issued). A
stream is catching up from its allocation until a lookup of its core matches
an address that came from a history line, one of its hit or pending events
arrives after it has chosen such an address, or a catch-up compare
(section 5.2.1) finds one of its lines on the core's walk.

A stream offers its queued addresses in order, one per cycle at most. An
address leaves the queue in the cycle it is chosen as the stream's
candidate, and is kept matchable from then on (below). Each core offers one
candidate at a time. When it is taken in cycle o, the core chooses its next
candidate in cycle o and offers it from cycle o+1, so a core can be taken in
every cycle and one stream can supply every take. In turn mode (section
5.2.2) the core instead chooses only in a cycle in which it offers nothing
and the arbiter is ready, and the candidate is taken in the next cycle. A
stream never offers an address of its current generation that has been
taken. The boundary thus never limits a core. The LLC ports do, with two requests per cycle and one
per core, so at saturation a core is taken once per NumCores / 2 cycles (8
at 16 cores, 2 at 4 cores). A stream
keeps a run-ahead count and a depth, which change only as the table below
lists, and a held count, which is the number of its issued lines that have
not yet ended in an event. The run-ahead count stands for the lines the
demand has not yet confirmed and the depth for how far the demand lets the
stream run ahead. Events of lines detached by a late advance (below) change
them too, so neither is a number of lines. A stream may offer an address
only while its run-ahead count is below both ``lookahead`` (1 to 16) and its
depth, and its held count is below twice ``lookahead``. The second stored
successor of the index entry that started the stream is exempt from these
limits and is offered whatever the counts, though it is counted in them when
taken. A new
stream therefore issues its two stored successors at once, at every
lookahead, and then waits until the demand confirms it. The run-ahead count
and the depth change as listed below.

.. list-table::
   :header-rows: 1

   * - Event of the stream's current generation
     - Run-ahead count
     - Depth
   * - Allocation
     - 1 when the first successor is requested, otherwise 0
     - 2
   * - Address taken by the arbiter
     - Plus one
     - Unchanged
   * - Line hit, or found pending by a demand lookup
     - Minus one
     - Plus one
   * - Line dropped before its LLC request
     - Minus one
     - Unchanged
   * - Line evicted unused, snooped or poisoned
     - Unchanged
     - Unchanged
   * - Late advance (below)
     - Set to zero
     - Plus one

A late advance detaches every line the stream has issued, because all of
them lie behind the demand. An event does not show whether its line was
issued before or after the advance, so a later event of a detached line
changes the run-ahead count and the depth like any other. The run-ahead
count never falls below zero, and the depth never rises above 16. The held
count rises by one for each address taken and falls by one for each event
of a line, detached or not. Every line ends in exactly one event, so the
held count is exact, and a stream never holds more than 32 lines. Events of
one cycle are summed, except that a late advance leaves the run-ahead count
at zero whatever else happens in its cycle. A count changed in cycle t
governs the address chosen in cycle t+1, which is offered from cycle t+2.
The address taken in cycle t is counted before the choice of cycle t.

In the cycle a context is allocated, the allocation row alone sets the new
stream's counts, depth and queue. The first successor requested for an index
hit is counted there and not as an address taken by the arbiter. Events,
takes and drops of that cycle concern the context's previous occupant and
leave the new stream unchanged. A lookup matched in that cycle is matched
against the previous occupant's matchable addresses (below), so it can be a
late advance, which then counts as late and is no trigger. It sets no skip
for the new stream, whose skip the allocation clears.

Lines that go unused give nothing back, so a stream that has left the
demand's path issues at most its depth in further lines, with two
exceptions. A detached line that the demand finds afterwards takes one from
the run-ahead count and adds one to the depth, so it lets the stream issue
up to two more lines. A line taken before a late advance and dropped after
it takes one from the run-ahead count, so it lets the stream issue one more
line.

A stream's matchable addresses are its first four queued addresses and up to
four kept addresses. An address is kept from the cycle it leaves the queue,
chosen as the candidate or skipped (below), and the first successor of an
index hit is kept from the allocation on, because it is requested on the
head path. A new kept address takes a free place or, when all four places
are held, pushes out the oldest kept address that has been requested
(below). An address that has not been requested, chosen and still waiting or
skipped, is never pushed out. A stream whose four kept addresses all wait
for their requests or were skipped therefore chooses and skips nothing until
one of them is requested, dropped or removed by a lookup. Whether a place is
free is judged from the kept addresses as they stand at the start of the
cycle, with the address chosen in the cycle before, so a request, drop or
lookup handled in cycle t frees a place from cycle t+1. A kept address was
chosen or skipped before every queued one, so the stream's order is the
kept addresses, oldest first, then the queue.

A chosen address, and the first successor, stop being matchable when their
LLC request is valid or they are dropped. The stream sees a request in its
cycle r as the buffer's allocation of the pending line, which names the
stream and generation, and a drop as the drop event, which arrives in the
same cycle r (section 5.2.2). A core's candidates are requested or dropped in
the order they are taken, so each request or drop of a stream ends its oldest
chosen address still waiting, whether or not that address is still kept. A
lookup handshaked up to cycle r-1 can match the address. A dropped address
leaves the kept addresses. A requested address stays among them only as a
marker of the stream's place, which a lookup handshaked in cycle r or later
reaches only when it hits the line or finds it pending (below). A miss on it
after a snoop, an eviction or a poisoned fill does not match the stream. A
skipped address is never requested and stays kept until a lookup removes it,
a catch-up compare moves the stream, or the stream ends.

The first successor of an index hit is requested in the cycle after the
allocation unless it is dropped. A lookup handshaked in the allocation cycle
(cycle 4 after the trigger, 5 after a retry) therefore matches the kept first
successor of the new stream, one handshaked earlier is matched against the
context's previous occupant, and one handshaked later finds the line pending.

A lookup is matched against the matchable addresses of its core's streams in
the cycle after its handshake. A demand miss that matches removes the first
matching address in the stream's order and every address before it, kept or
queued, and counts as late. This late advance means that every line the
stream has issued lies behind the demand. A buffer hit that matches a kept
address removes it and the older kept addresses, and is not late. A hit that
matches a queued address changes nothing. The lookup adds one to LATE and to
the late count of the core's throttle window (section 10) however many
streams it advances, and one more when it also finds its line pending in
the buffer. A lookup that finds a requested kept address pending removes it
and the older kept addresses, and is late in the buffer alone, so the stream
adds nothing to LATE. A pending-drop line does not count as pending here,
because a snoop or an earlier lookup has already ended its prefetch, and a
snoop handshaked in the lookup's own cycle is applied first (section 8). A
demand miss that matches nothing raises the mismatch count of the core's
active streams. A hit on a line of a stream, a demand lookup that
finds one of its lines pending, a late advance of the stream and a catch-up
match (section 5.2.1) each clear that stream's count, and they outweigh an
unmatched miss in the same cycle.

After a late advance, or a lookup that finds a requested kept address
pending, in a cycle in which its core is in turn mode, the stream skips ahead
of its core. The next address it chooses lies more than D addresses past the
one matched, where D counts the addresses already chosen or skipped after the
matched one. Outside turn mode the core's candidates wait one cycle at most
for a port, the next address is requested before the core reaches it, and the
stream does not skip. Skipped addresses leave the queue one per cycle, when
nothing else leaves it and a kept place is free (above), and are kept like
chosen ones. A lookup that matches kept addresses only leaves the queue in
place, so the first address of the skip it sets leaves in the lookup's own
cycle when a kept place is free at the start of that cycle, and otherwise in
a later cycle by the rule above. A stream that is ahead of its core by more
than D addresses is not affected.

D is set so that an address chosen right after a late advance is valid at the
LLC before its core looks it up. Each core measures its lookup gap g, the
number of cycles between two consecutive lookups. A skip takes D from the gap that
ends at the lookup that sets it, and a catch-up skip (section 5.2.1) from the
gap that ends at the core's latest lookup. At saturation the arbiter
selects one candidate of each core per W = NumCores / 2 cycles, and the core
is in turn mode. An address chosen in cycle c is then taken in cycle c+1,
enters the input register in cycle c+2 and is selected at the core's next
turn, so its request is valid by cycle c+W+3. The match is seen in cycle t,
the D skips take cycles t+1 to t+D, and an address chosen in cycle t+D+1 is
requested by cycle t+D+W+4. The core looks up that address, D+1 lines after
the matched one, in cycle t-1+g(D+1). The request is valid first when
(g-1)D >= W+5-g, and D is the least such value, but at most 3. A lookup that
matches a kept address leaves at most three kept addresses after it, so a
larger D would be set again by every lookup and the stream would never choose.
Where the bound asks for more than 3 (a gap of one or two cycles, or of three
at 16 cores), an address chosen right after a skip can be looked up before
its request is valid, and the demand rule then drops it. The distances of the
tested builds are listed below. A core's first lookup after reset gives
D = 0.

.. list-table::
   :header-rows: 1

   * - Lookup gap g (cycles)
     - D at 4 cores
     - D at 8 cores
     - D at 16 cores
   * - 1 or 2
     - 3
     - 3
     - 3
   * - 3
     - 2
     - 3
     - 3
   * - 4
     - 1
     - 2
     - 3
   * - 5 or 6
     - 1
     - 1
     - 2
   * - 7 or 8
     - 0
     - 1
     - 1
   * - 9 to 12
     - 0
     - 0
     - 1
   * - 13 or more
     - 0
     - 0
     - 0

A choice made later, while the input register still holds the core's previous
candidate, lies more than D lines past the last lookup matched before it, and
has at least as much time.

When one lookup matches addresses of two or more streams of its core, every
stream except the one allocated first is killed, so two starts on one walk
leave one stream. The remaining stream advances as above.

A stream is killed when its mismatch count reaches ``kill_threshold`` (0
disables the rule) while it is not catching up, when a history line it waits
for is answered as stale or failed or carries the wrong tag (section 5.2.1),
when it reaches an empty slot in a complete line, by the duplicate rule
above, and by maintenance. A stream that reaches a region-end mark is not
killed but ends once its queue is empty (section 5.2.1). A catching-up stream
is killed instead when any of the following holds:

- every line it asked for has been compared without a match (section 5.2.1),
  none is outstanding, it can ask for no further line (its queue has no room,
  it reached the end of the history, or it waits after a partial or
  not-yet-written line), and its mismatch count is at ``kill_threshold``
  (not 0);
- its core has looked up more than 38 lines since its allocation, the two
  successors and the 36 queue entries it can hold;
- its first line has not been answered 96 cycles after its allocation, the
  read latency bound L of section 5.2.1 plus 16 cycles of request path.

A partial or not-yet-written answer does not kill the stream (section 5.4).
A killed stream's queue is emptied in its kill cycle, and from the next
cycle the stream takes part in no match, so a miss on one of its addresses
is matched against the other streams only and can be a trigger. A lookup
matched in the kill cycle itself still advances it late. Maintenance kills
streams in cycle w+1 when the MAINT_CMD write completes in cycle w, so a
lookup handshaked in cycle w or earlier can still match them.

A miss can match nothing although its line was issued by a stream on the
demand's path, in two cases, and each is then an unmatched miss that
raises the mismatch count and can be a trigger:

- The line was snooped, evicted or poisoned. These events name no address,
  so the stream cannot tell the miss from any other.
- Lookups arrived out of program order, which only the retire port
  guarantees. A lookup ahead of the walk is a late advance that detaches
  the lines of the lookups it overtook, and a lookup of an address it
  removed matches nothing. The detached lines those lookups find are
  counted by the exceptions above.

When a trigger misses on chip and the core is recording, the block reads the
in-memory bucket and, if it holds the address, installs the entry and starts a
stream from it. Such a start has no latency bound. In a build with one stream
context per core, a start that would reach the stream engine in the cycle of
an index hit of a trigger of the same core is dropped and counted in REFUSED,
because the hit takes the core's only context.

5.2.1 History supply
~~~~~~~~~~~~~~~~~~~~

A stream keeps up to three history lines in an address queue of 36 entries,
one share of twelve entries per line. A new stream's first share begins at
the slot after its stored successors, and later lines begin at slot 0. The
stream asks for its next line as soon as the queue has room for that line's
share beside the addresses it holds and the shares of the lines it has
already asked for, so it reads up to two lines ahead of the one it consumes.
Lines are read in sequence order and may be answered in any order.

The block is sized for an AXI read latency L of 80 cycles from the AR
handshake of a history read to its last R beat, the longest read latency
that the top-level testbench draws under backpressure. The request and
answer path inside the block adds about 16 cycles. A stream that trails its
core consumes one address every 4 cycles, 48 cycles per line, so it needs
ceil((L + 16) / 48) + 1 = 3 lines. At saturation the history reads reach one
line every 3 cycles (0.67 R beats per cycle), which the 24 history read IDs
carry up to a latency of about 68 cycles. Above that the read rate is at most
24 lines per L cycles, and bucket fills and victim reads take what remains
of the R channel.

Every read carries a token of stream, generation, line slot (0 to 2) and
expected sequence number, and its answer echoes all four. A stream accepts an
answer only when all four equal a line it is waiting for, and ignores every
other answer. A line slot is not used again while a read naming it can still
be answered, whatever the stream's generation, so a token is unique while it
is outstanding. A kill or a reallocation drops every line the stream waits
for and every request of it not yet presented to the combiner.

The outcomes of an accepted answer are listed below. A confirmation is a hit
on a line of the stream, a demand lookup that finds one of its lines pending,
or a late advance.

.. list-table::
   :header-rows: 1

   * - Answer
     - Outcome
   * - Complete line
     - Its addresses from the line's first slot are queued. An empty slot
       ends the history: later lines are dropped, no further line is read,
       and the stream is killed once its queue is empty.
   * - Line holding a region-end mark from the first slot on
     - The addresses before the first mark (or empty slot) are queued, and
       the mark is neither queued nor compared. In a complete line, or in a
       partial line that is the oldest line the stream waits for, the mark
       ends the history as an empty slot does, except that the stream is
       not killed. It keeps offering and matching its queued addresses, and
       ends once its queue is empty. An ended stream is not counted in
       KILLED, its context is free for allocation, and its kept addresses
       are no longer matched. A candidate it has offered stays in the
       arbiter until it is requested or dropped. A flush, drain or
       invalidate-all that would kill the stream if it were live, or the end
       of prefetching for its core, withdraws such a candidate as it does
       the candidates of a killed stream. The stream then counts in KILLED,
       and its lines count as those of a killed stream for replacement
       (section 5.3). A mark in a later partial line is handled as a
       partial line.
   * - Partial line (fewer than 12 slots filled)
     - Queued as a complete line when it is the oldest line the stream waits
       for, otherwise dropped. Later lines are dropped, and the stream reads
       again from the first address it lacks after its next confirmation.
   * - Not yet written (beyond the ring's current sequence number)
     - The line and later ones are dropped, and the stream reads again after
       its next confirmation. The stream is not killed.
   * - Stale, failed, or read from memory with a tag other than seq[31:0]
     - The stream is killed.

A complete or partial line accepted for a stream that is catching up is
compared with the last eight lookups of the stream's core handshaked before
the answer arrives (whether a lookup handshaked in the answer's cycle or the
cycle before is among them is free). Only the slots that are queued count,
from the line's first slot to its first empty slot. When the line holds one
of the lookups, the most recent lookup found decides. When the line joins the
queue, every queued address before the last slot holding that lookup is
dropped, of this line and of the earlier lines, and what follows it stays.
The stream then stops catching up, its mismatch count is cleared, its kept
addresses are dropped, and it skips D addresses (section 5.2). It compares
every later line it accepts in the same way until a lookup matches one of its
addresses, so that a later line holding more recent lookups moves it
further. A line that holds none of the lookups changes nothing and counts as
compared without a match.

Answered lines join the queue in sequence order, at most one line per cycle.
A line answered before an older one waits until the older one has joined.
The first line of a new stream is requested ahead of every read-ahead line:
each core offers one request per cycle, a first line before read-ahead, and
the cores are served round robin, first lines before read-ahead. A read-ahead
request that has been its core's offer for 32 cycles is served with the first
lines, and a first line of its core no longer replaces it. A read-ahead
request that a first line replaces keeps its age and is offered again before
the core's other read-ahead requests, once no first line is waiting or once
its 32 cycles have passed, so it is not sent to the back of the core's round.
Streams that keep starting therefore hold back a read-ahead for at most those
32 cycles and one round over the cores.

5.2.2 Candidates in the arbiter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An ordinary candidate taken in cycle o (its handshake) moves into its core's
input register. From cycle o+1 it can be selected for a port that is open to
it. A port is open when, beyond what reserved first successors, candidates in
the slots and requests of the same cycle already hold, it has two credits, the
owner's bank of that port has two lines that are not pending, and the
in-flight table has five free entries (six for the second candidate of a
cycle), so that one line, one credit and four entries stay for first
successors. Until then the candidate waits, and it is never dropped for want
of them. A selected candidate moves into the port's slot, where its drop
checks are made in cycle r-1, and its LLC request is valid in cycle r, so
r = o+3 when nothing waits. Before the index answers, an admitted trigger
reserves the port numbered as its trigger lane for its first successor, with
a credit of the port, a line of the port's bank in its core's buffer and an
in-flight entry. The reservation stands until the first successor's check
cycle, which is the allocation cycle. A first successor has no slot and is
checked in that cycle. A candidate waits in its slot, and is checked again
in the next cycle, while a reservation stands in its check cycle on the same
port, or a reservation of the same core on either port. This holds whether
the first successor is requested, dropped by its own checks, or not issued
at all because the trigger missed the index or its allocation was refused or
not made. A core's candidates wait
in its input register in the order taken and hold at most one port slot at a
time, so they are requested or dropped in that order. A core can be selected
for either port while its previous candidate waits in a slot. A core whose
candidate is held in its slot in cycle s, and the port of a held slot, take no
part in the selection of cycle s. No candidate is open to that port, and the
core is selected for neither port, so no selection is cancelled by a hold. A
slot counts as held here whenever such a first successor is checked, even
when the slot's candidate is withdrawn in cycle s, which keeps the late
withdrawal out of the port choice.

A core's input register holds up to two candidates. A core enters turn mode
in a cycle in which its oldest candidate there is not selected for the second
cycle in a row, and leaves it when a candidate is selected in its first cycle
there. The mode is registered and shown to the core's streams. In turn mode the register is
ready only while it will hold no candidate in the next cycle, and the core
chooses a candidate only while the register is ready and it offers none
(section 5.2). Once a core is in turn mode, each of its candidates waits in
the register for one turn of the core at most, and the core is taken at most
once in three cycles, which is no loss to a core whose turns come that far
apart. A core whose candidates wait one cycle at most stays out of turn mode
and can be taken in every cycle.

The port is chosen in each cycle s as follows, and port p fills bank p of the
owner's buffer.

1. A candidate open to one port only prefers that port.
2. A candidate open to both ports prefers the port whose bank holds an
   invalid line when exactly one of the two banks does.
3. Otherwise it prefers the port other than the one its core was last
   selected for, or port 0 if the core has not been selected since reset.
4. Both ports share one round-robin order over cores. The first selection
   is the first core in that order whose candidate is open to a port, and
   it is made for the port that candidate prefers.
5. The other port selects the first core in the same order, other than the
   first selection, whose candidate is open to it.
6. When both ports select and the in-flight table is open to one candidate
   only, the first selection stands and the other waits. A single selection
   takes the entry on either port.

The order then moves past the later of the selections whose candidates enter
their slots, and only such a selection changes its core's last port. When
cores between the two selections have candidates open to the first
selection's port only, the order starts at the first of them instead, because
such a core could otherwise be passed over in every cycle. When the first
selection's candidate is withdrawn, the order starts at its core, which keeps
the core's turn for its next candidate. At saturation, with every core
waiting and open to both ports, the two selections are neighbours in the
order, so each core is selected once per NumCores / 2 cycles. A candidate
withdrawn in cycle s can still be selected in that cycle. It does not enter
the slot, its port takes no candidate in cycle s, and the selection still
counts for rules 5 and 6.

A port is closed to every core in cycle s when it lacks two credits or its
slot is held. In such a cycle the other port selects alone, from a
round-robin order of its own, the first core whose candidate is open to it.
That order moves past the selection when its candidate enters the slot, and
the shared order does not move. Otherwise the shared order would pass, in
every cycle in which the port is closed, the cores whose candidates are open
to that port only.

The bank test reads the buffer as it stands at the start of cycle s. A line
freed by a lookup or snoop handshaked in cycle t, or by a fill discarded from
a response in cycle t, counts as invalid from cycle t+2. A line requested in
cycle t counts as taken from cycle t+1. Selected candidates and reserved
first successors do not change the test before their requests. A lone core
whose candidates find both ports open is therefore selected in every cycle, on
alternate ports while both banks or neither hold an invalid line. A core
whose candidate is open to port p in every cycle in which port p is not
closed to every core is selected after at most NumCores-1 cycles in which
both ports are open and the first selection, of another core, enters its
slot, and at most NumCores-1 cycles in which port p selects alone.

A candidate is dropped in its check cycle, and returned to its stream as
dropped in cycle r, when any of the following holds:

- its line is in the in-flight table or the owner's buffer, or the
  recent-prefetch filter holds its {core, line};
- it equals a first successor requested in cycle r, or, on port 1, the
  candidate requested on port 0 in cycle r;
- its core handshaked a lookup of the line in cycle r-2 or r-1, or a lookup
  that missed in cycle r-3 or, for an ordinary candidate, in any cycle from
  o to r-3 (the demand rule).

A lookup handshaked in cycle o-1 or earlier finds the address still queued,
so it advances the stream late and the request is still sent.

A candidate of a stream that is killed, or whose context is allocated to a
new stream, in cycle n leaves the arbiter from wherever it waits without an
event, and no LLC request for it is valid in cycle n+1 or later. A candidate
taken in cycle n is withdrawn as well. The first successor of the new stream
is requested.

5.3 Prefetch buffer
-------------------

Each core's buffer holds PbufLines lines, each invalid, pending (fill in
flight), pending-drop (fill to be discarded) or valid. A line becomes pending
in the cycle its LLC request is valid. A lookup hits only a valid line. The
hit frees the line, so a second lookup of the same line misses unless it was
prefetched again. A lookup that finds a pending line misses and makes it
pending-drop.

A fill is installed as valid only if its line is still pending, it carries no
poison, and no snoop of the line for that core was handshaked between the
cycle the request was sent and the cycle after the response arrived. In
every other case the fill is discarded and the line is freed. A line
address is never held twice in one buffer, and never has two prefetches of one
core in flight.

A new prefetch takes an invalid line of the bank of its port. When the bank
has none, it evicts a valid line of that bank, which counts as evicted unused.
A pending or pending-drop line is never evicted. The victim is chosen in the
cycle the request is valid (cycle a) by the rules below, in order.

1. A line matched by a lookup or a snoop handshaked in cycle a-1 is passed
   over while the bank has another valid line (section 8).
2. A line is stale when the stream that requested it was killed, or its
   stream context was allocated to a new stream, in a cycle from the line's
   own request cycle up to cycle a-1. A kill or an allocation in cycle a does
   not make lines stale for this choice. The stale line requested longest ago
   is evicted first.
3. Without a stale line, the valid line requested longest ago is evicted.

Kills and context allocations are not visible at the ports, so the top-level
testbench treats every valid line of a full bank as a possible victim.

A fill that arrives on ``llc_rsp_i`` in cycle f is seen as installed by a
lookup handshaked in cycle f+1 or later. A lookup handshaked in cycle f or
earlier sees the line pending, misses and makes it pending-drop, and the fill
is then discarded.

The testbench can therefore check every lookup answer as follows. A lookup of
core c handshaked in cycle t may hit line L only if a prefetch of L for core c
was requested, its response arrived without poison in a cycle f < t, no
lookup of L by core c was handshaked from the request's cycle up to cycle t-1
(a hit consumes the line, a lookup before f makes it pending-drop), and no
snoop of L masked for core c was handshaked from the request's cycle up to
cycle t. The data of a hit equals the memory value current at cycle t. A miss
is always allowed.

5.4 History read answers
------------------------

A stream reads the history line of a core by its sequence number, and the
answer returns the read's token unchanged (section 5.2.1). A read of line
``seq`` of core c is answered by the first row of the table below that
applies.

.. list-table::
   :header-rows: 1

   * - Condition
     - Answer
   * - Core c is not built, its ring failed a history write (section 11.2),
       or its ring is held by a ring-register write (section 9.2) or a drain
       (section 11.1)
     - Stale, without an AXI read
   * - ``seq > current_seq``
     - Not yet written, without an AXI read
   * - ``seq <= current_seq - ring_lines`` or ``seq < first_valid_seq``
     - Stale, without an AXI read
   * - ``seq = current_seq``
     - The open line, partial: its filled slots (0 to 11) followed by empty
       slots. A placed mark counts as a filled slot.
   * - The line is complete and its write has not received its B response
     - The complete line, without an AXI read
   * - Otherwise
     - The line read from memory. It is stale when the window check of
       section 4.2 fails as its last beat returns, and an error when any beat
       carries SLVERR or DECERR.

A read already passed to the AXI manager when its ring fails or is held
still presents its AR, and is answered from memory, stale for a failed ring.
The drain and the held ring-register write wait for its answer.

The stream applies the tag check of section 4.2 to every complete line, and
it handles each answer as section 5.2.1 states. A mark is carried in every
answer like a line address, from the open line, the closed line, the write
queue and memory alike, and a line that holds a mark follows the window and
tag checks of any line, so a wrap or a failed write makes it stale the same
way.

6 Home node contract
====================

The block relies on the home node and the integrator for the following rules.
The testbench models them.

1. An LLC read returns the value of the line current when the home node
   serves it, and it first downgrades any owner of the line to shared,
   including the requesting core's own L1. A later store by that core needs
   a new ownership request.
2. Any request that gives a core ownership of a line, the buffer's own core
   included, is preceded by an invalidating snoop whose mask has the bit of
   every core whose buffer may hold the line. The ownership is granted, and
   the line written, only after the snoop's acknowledge.
3. A snoop that is to invalidate both a buffer and the same core's L1 is sent
   to the buffer first. The L1 is snooped only after the buffer's acknowledge,
   which follows the answers of all older lookups, and the L1 applies that
   snoop to a hit line it is still installing.
4. An LLC read that is served after a write to the line returns the written
   value. The home node serves no read of a line between the snoop of an
   ownership request and the write that follows it, so a read requested after
   that snoop returns the written value.

7 Reset contract
================

``rst_ni`` resets the block and the channel state of its peers together. The
peers are the cores on the lookup, retire and hint ports, the snoop source,
the LLC, the AXI subordinate and the APB master. Each of them must drop every
request, answer, acknowledge and response outstanding at reset, as ARESETn
does on AXI and PRESETn on APB, while memory contents are kept. No transfer is
outstanding across a reset.

Cycles after a reset are numbered from its release. Cycle 0 is the cycle
that ends with the first rising edge of ``clk_i`` at which ``rst_ni`` is
sampled high. A release that misses the recovery time of that edge can be
sampled one edge later, which moves every cycle below by one. The
synchronizer holds the block's logic in reset through cycle 1, and the ports
open one registered cycle later.

Every output takes its reset value as soon as ``rst_ni`` is low, without a
clock edge. Each valid, ready and acknowledge output, ``pslverr`` and
``irq_o`` is then low, and ``prdata`` is zero. The other fields of a channel
are undefined while its ``valid`` is low. The outputs stay so through cycle
2, and the first cycle in which each port takes a transfer or drives a valid
output is listed below.

.. list-table::
   :header-rows: 1

   * - Port
     - First cycle
     - Behaviour from that cycle
   * - lookup_ready_o, retire_ready_o, hint_ready_o, snoop_ready_o
     - 3
     - High in every cycle. A request valid in cycle 3 is a transfer and
       takes effect as in any later cycle. A lookup misses, because the
       buffer holds no line after reset. A hint changes the hint depth. A
       retire is not recorded and not counted, because recording is off
       until prefetching is initialized (below).
   * - axi_req_o.b_ready, axi_req_o.r_ready
     - 3
     - High in every cycle.
   * - lookup_rsp_o.valid, snoop_ack_o
     - 5
     - High two cycles after each handshake, the first for a handshake in
       cycle 3.
   * - apb_rsp_o.pready
     - 4
     - High in the second access cycle of a transfer whose setup phase is in
       cycle 2 or later. The first such transfer completes in cycle 4. A
       transfer whose setup phase is in cycle 0 or 1 is held with pready low
       and completes in cycle 4 as well, decoded at its own paddr. It is
       performed as if its setup phase were in cycle 2, so a write takes
       effect and a read returns the register.
   * - llc_req_o[p].valid
     - None fixed
     - Low until prefetching is initialized (below).
   * - axi_req_o.aw_valid, w_valid, ar_valid
     - None fixed
     - Low until a table walk starts (section 11.3), because nothing is
       recorded or fetched before prefetching is initialized.
   * - irq_o
     - None fixed
     - Low until an enabled interrupt status bit is set (section 9.1).
   * - llc_rsp_i[p], axi_rsp_i (B and R)
     - None fixed
     - Carry no response or credit before the block's first request on the
       port, because nothing is outstanding across a reset.

A transfer that has not completed when ``rst_ni`` falls is abandoned by both
sides. A lookup handshaked in cycle t is answered only if ``rst_ni`` is still
high at the rising edge that ends cycle t+2. Otherwise it gets no answer, and
the core drops it because it is reset too. No answer to a lookup from before
the reset is given after the release. A snoop is treated in the same way with
its acknowledge. An APB transfer that has not completed when ``rst_ni`` falls
is not performed, and ``psel`` is ignored while ``rst_ni`` is low. The master,
reset too, starts its next transfer with a setup phase in cycle 0 or later.

After reset, recording and prefetching stay off until software has
programmed the rings and the table and an invalidate-all has completed
(``MAINT_STATUS.init_done``), whatever the enables say, because the in-memory
table may hold pointers from before the reset. Sequence counters restart at
zero.

8 Ordering and collisions
=========================

The outcome, or that the order is free, is given below wherever two requests
meet on one address or resource.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Lookup and snoop of one line in one cycle
     - The snoop is first. The lookup misses.
   * - Lookup and fill of one line in one cycle
     - A lookup handshaked in the cycle the fill arrives, or earlier, misses
       and the fill is discarded. A lookup handshaked later can hit.
   * - Snoop and fill in the fill's cycle or the cycle after
     - The fill is discarded. A fill that arrived earlier is installed and
       then invalidated by the snoop. Either way the line is gone when the
       acknowledge is seen.
   * - Two fills to one core in one cycle
     - Both are taken. Port p fills bank p only.
   * - Lookup hit and allocation in one bank in one cycle
     - The hit line is freed in the match cycle and is taken by the
       allocation only if no other line of the bank is free or valid.
   * - Two index updates to one set in one cycle
     - Merged. With the same address, the higher-numbered core is applied
       last.
   * - Index update and trigger on one set
     - The trigger has priority. The order of their effects is free. The
       update is applied within the bound of section 5.1.
   * - Triggers on one index array in consecutive cycles while another
       access waits for it
     - The trigger of the ninth cycle is refused and counted, and the
       waiting access takes the array.
   * - Partial and complete history groups while write IDs are short
     - Complete groups take the free IDs first. A partial group waits at
       most 192 cycles after its line is queued, then goes in order.
   * - History read and completion or write-back of the same line
     - The read sees the open line, the queued line or memory, and always a
       complete and current copy. The answer is never lost.
   * - History read of a line beyond the open line
     - Answered as not yet written, never stale (section 5.4).
   * - First lines of new streams and a read-ahead waiting behind them
     - First lines are served first. A read-ahead that has waited 32 cycles
       as its core's offer is served with them, round robin (section 5.2.1).
   * - Two history reads of one stream context in flight, with the context
       killed or reallocated between them
     - Each answer carries its read's token. An answer whose token the
       context no longer waits for is ignored.
   * - Two first successors for one line in one cycle
     - Where lane 0's is requested, lane 1's is dropped and counted in
       FILT_INFLIGHT of its core. Where lane 0's is not issued or is
       dropped by its own checks, lane 1's meets only its own checks.
   * - Two ordinary candidates for one line checked in one cycle
     - Port 0's is requested. Port 1's is dropped and counted in
       FILT_INFLIGHT of its core. Which core holds port 0 follows the port
       choice of section 5.2.2.
   * - Two ordinary candidates that prefer one port in one cycle
     - Only the first selection is made for the port it prefers. When one
       of them is the first selection, the other is selected for the other
       port by rule 5 if it is the first core after the first selection that
       is open to that port. Otherwise it waits, and another core can take
       the other port (section 5.2.2).
   * - Ordinary candidate held in its slot and the port choice
     - The held candidate's core, and the port of the held slot, take no part
       in that cycle's selection. The other port selects alone from its own
       round-robin order, which moves past its selection, and the shared
       order stays as it was. Only the selected core's last port changes
       (section 5.2.2).
   * - Ordinary candidates and one spare in-flight entry
     - When both ports select, the first selection of the shared order
       stands on the port it prefers, and the other waits. A single
       selection takes the entry on either port (section 5.2.2).
   * - Ordinary candidates of one core and the last invalid line of a bank
     - Selected candidates do not change the bank test before their
       requests, so candidates selected in consecutive cycles can both choose
       a bank with one invalid line. The later request then evicts a valid
       line of that bank unless a line was freed in between.
   * - First successor and ordinary candidate in one cycle
     - The first successor is requested. An ordinary candidate for the same
       line is dropped and counted in FILT_INFLIGHT of its own core. An
       ordinary candidate on the first successor's port, or of the same core,
       waits in its slot and is checked again in the next cycle (section
       5.2.2). It waits as well when the first successor is dropped or not
       issued, because the trigger's reservation alone holds the slot. A
       first successor that finds its line already in flight is dropped and
       counted in FILT_INFLIGHT like any candidate.
   * - Ordinary candidate without a credit, a buffer line or an in-flight
       entry
     - It waits in the arbiter and is not dropped (section 5.2.2).
   * - Stream killed or context reallocated while its candidates wait
     - The candidates are withdrawn without an event, and none is requested
       after the kill or allocation cycle (section 5.2.2). The same holds
       for the waiting candidates of a stream that ended at a region-end
       mark, when a maintenance command or the end of prefetching meets
       them (section 5.2.1).
   * - Lookup and kill of a stream
     - A lookup matched in the kill cycle can still advance the stream late.
       A later one matches nothing of it (section 5.2).
   * - Lookup and allocation of a stream context
     - A lookup matched in the allocation cycle is matched against the
       previous occupant's queue. The new stream is unchanged (section 5.2).
   * - One lookup and the matchable addresses of several streams of its core
     - The stream allocated first advances late, every other matching stream
       is killed, and LATE rises by one (section 5.2).
   * - Lookup and an address taken by the arbiter
     - The address is kept until its request is valid or it is dropped
       (cycle r). A lookup handshaked up to cycle r-1 is a late advance and
       no trigger, and the candidate is dropped by the demand rule when the
       lookup falls in its window (section 5.2.2). A lookup handshaked from
       cycle r on finds the line pending and adds one to LATE (section 5.2).
   * - Lookup of a requested line after a snoop, an eviction or a poisoned
       fill
     - The lookup misses and does not match the requesting stream on that
       line. Unless another stream of the core holds the address, it is an
       unmatched miss (section 5.2).
   * - Lookup of a first successor and its stream's allocation
     - A lookup handshaked in the allocation cycle matches the kept first
       successor of the new stream. One handshaked earlier is matched against
       the context's previous occupant, and one handshaked later finds the
       line pending, unless the first successor was dropped.
   * - Index hit while the core has a stream waiting for its first line
     - The waiting stream is replaced when it is not confirmed. Otherwise the
       hit is refused and counted in REFUSED, and no first successor is
       requested (section 5.2).
   * - A miss meeting a confirmed stream waiting for its first line
     - No trigger. Neither the index nor the bucket is read, and the miss is
       counted in TRIGGERS and REFUSED of its core (section 5.2).
   * - Two allocations of one core in one cycle
     - Lane 0 before lane 1 before the start lane. The first is made, and the
       others are refused and counted in REFUSED.
   * - Take of a candidate and the choice of the core's next candidate
     - Both happen in the take's cycle, except in turn mode, where the next
       choice waits until the arbiter is ready and the core offers nothing.
       The next candidate is the following address of the same stream or an
       address of another stream, never the taken one (section 5.2).
   * - Catch-up match and a choice of the same stream in one cycle
     - The chosen address is offered and issued as usual. The queue is
       replaced by the line's addresses after the match, and the kept
       addresses are dropped.
   * - History answer and lookups of the stream's core in the same or the
       previous cycle
     - Whether those lookups are among the eight compared is free
       (section 5.2.1).
   * - Invalidate-all and a request at the LLC
     - The request stays in the in-flight table until its response arrives,
       and its fill is discarded. A candidate for the line meanwhile, of any
       core, is dropped and counted in FILT_INFLIGHT (section 11.1).
   * - Invalidate-all and a trigger
     - No trigger is admitted and no stream is started while the command
       runs (section 11.1).
   * - Invalidate-all and a lookup
     - A lookup handshaked in cycle w (section 11.1) or earlier meets the
       buffer as it was before the command and can hit. In cycle w+1 every
       valid line is freed and every pending line becomes pending-drop, as
       does the line of an LLC request valid in that cycle. From cycle w+2
       until the command completes no LLC request is valid and no line is
       allocated. Every lookup handshaked from cycle w+1 until the command
       completes therefore misses, the first answered in cycle w+3, and
       counts in neither USED nor LATE.
   * - Invalidate-all and the records of a core
     - The open line of every core is discarded in cycle w+1 with the
       records placed in it, which stay counted in RECORDS and are never
       written. Lines completed by cycle w are written as usual. A retire
       handshaked in cycle t is placed in cycle t+2 at the earliest, later
       when older records of its core wait, more than four cores offer
       records or its core waits at slot 11 for the write queue, and no
       record is placed in cycle w+1. A retire handshaked in cycle w-2 or
       earlier is therefore discarded exactly when it was placed by cycle
       w into a line still open after cycle w, and one handshaked in cycle
       w-1 or later, while the command runs included, is never discarded.
       A retire placed in slot 11 by cycle w completes its line, which is
       written. It is recorded and counted by the rules
       of section 5.1, and the kept duplicate filter also drops repeats of
       discarded records. The first record placed after cycle w+1 takes slot
       0 of a line under the kept sequence number.
   * - Invalidate-all and an index update
     - Every update that is queued in cycle w+1 or reaches the index from
       cycle w+1 until the on-chip clear has finished (section 11.3) is
       discarded. It stays counted in UPD_SAMPLED when it was sampled and is
       not counted in UPD_DROPPED. The updates formed by records placed by
       cycle w are therefore gone when the command completes, whichever row
       the clear visits first. The last two records of every core are
       cleared in cycle w+1 with its open line, so the first two records of
       a core placed after cycle w+1 form no update, and no update pairs a
       record placed by cycle w with a later one. The duplicate filter keeps
       its four addresses. An update that reaches the index after the
       clear is written as usual, so an entry formed from records placed
       during the command can be present when the command completes.
   * - End of a throttle window and events in one cycle
     - The events belong to the closing window (section 10).
   * - Demand miss and queued prefetch of one line
     - The request is not sent when the demand rule of section 5.2.2 drops
       it. A request sent earlier stays, and the lookup finds its line
       pending.
   * - Flush and stream start
     - A stream whose ASID or VMID matches a running flush is not started.
       Nothing installed or updated during the flush matches it.
   * - Drain and record of the same core
     - Records retired after the drain command are not recorded.
   * - Hint and retire in one cycle
     - The retire sees the depth before the hint. When the hint is the end
       of a region, the retire's record comes before the region-end mark.
   * - Region-end mark and the next record of the core
     - The mark is placed first if it gets a free turn in an earlier cycle.
       It is dropped and counted when the record is placed first, so the
       mark is never placed after a later record (section 5.1).
   * - Region-end mark and a drain or invalidate-all of its core
     - A mark pending or requested while the drain is in progress, or in
       cycle w+1 of the invalidate-all, is dropped and counted. A mark
       requested later while the invalidate-all runs is handled as usual
       (section 5.1). A drained line is padded with empty slots only.
   * - Region-end mark and a full or half-full write queue
     - The mark waits while half the queue's lines or more wait for their B
       response, and is dropped if its core's next record comes first.
   * - Region-end mark and a flush
     - A flush does not touch the history, so the mark is written or dropped
       as without it.
   * - Region-end mark in a history line a stream waits for
     - The stream issues nothing past the mark. Later lines are dropped or
       never asked for, and the stream ends without a kill once its queue is
       empty (section 5.2.1).
   * - Region-end mark at a new stream's first slot (successor count below 2)
     - The stream queues nothing from the history. It issues its stored
       successors and ends without a kill once its queue is empty
       (section 5.2.1). With a successor count of 0 it requests no first
       successor and ends when its first line is answered.
   * - AXI read and write to one 64-byte granule
     - The later one waits for the write's B response.
   * - History burst and index-table write both waiting for AW
     - The history burst is sent first, unless the index-table write has
       already counted its limit of history beats (section 3.5).
   * - Maintenance command while another runs
     - The new command is rejected and ``MAINT_STATUS.rejected`` is set.
   * - Ring-register write and history reads of that ring
     - The write is held while a read of the ring is in progress, and every
       later history read that arrives meanwhile is stale (sections 5.4 and
       9.2). After it completes, reads of lines written before it are stale.
       Software should drain the core first to avoid losing records.
   * - Drain and history reads of the drained ring
     - Every later history read of the ring is stale from the cycle after the
       command's write until the drain is released (section 5.4). drained is
       set only once no read of the ring is in progress (section 11.1).
   * - Stream context reused while its old lines are outstanding
     - The old lines no longer credit or release the new stream.
   * - Stream context reused while its history reads are outstanding
     - The old answers are ignored. The new stream asks only on line slots
       with no read outstanding.

9 Registers
===========

Registers are 32 bits wide. Access types are RW (read-write), RO (read-only),
W1C (write one to clear) and WO (write-only, reads zero). Fields not listed
read zero. Counters are 32-bit, wrap, are RO and are cleared by reset only. An
event is visible in its counter two cycles after it occurs, and several events
of one counter in one cycle are all counted. A read returns the register as it
stands in its first access cycle. A hardware set of a status bit wins over a
write-one-to-clear in the same cycle.

Values outside a field's range are clamped on write, after the strobed bytes
are merged. TABLE_SIZE is held between log2(IndexEntries/8) and 24, RING_SIZE
between 6 and 24, and lookahead between 1 and 16. A mode of 3 is stored as 0. A
write to MAINT_CMD with op 0 is ignored. Op 6 or 7, a drain of a core at or
above NumCores, or any command while busy is rejected.

9.1 Global registers
--------------------

The global registers are listed below.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Field
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - [31:0]
     - RO
     - 0x44504631
     - Block identifier.
   * - 0x004
     - BUILD
     - [7:0] [15:8] [23:16] [28:24]
     - RO
     - build
     - NumCores, NumStreams, PbufLines, log2 IndexEntries.
   * - 0x008
     - CTRL
     - [0] enable
     - RW
     - 0
     - Global enable of recording and prefetching.
   * - 0x010
     - TABLE_BASE_LO
     - [31:12]
     - RW
     - 0
     - Table base address bits [31:12].
   * - 0x014
     - TABLE_BASE_HI
     - [13:0]
     - RW
     - 0
     - Table base address bits [45:32].
   * - 0x018
     - TABLE_SIZE
     - [4:0]
     - RW
     - log2(IndexEntries/8)
     - log2 of the bucket count, from log2(IndexEntries/8) to 24.
   * - 0x020
     - THROTTLE
     - [0] pin_lookahead, [8:4] lookahead, [12] pin_sample,
       [18:16] sample_exp, [27:24] kill_threshold
     - RW
     - 1, 8, 1, 2, 4
     - Pinned lookahead (1 to 16) and sampling exponent, and the mismatch
       count that kills a stream (0 never kills).
   * - 0x024
     - THR_LIMITS
     - [3:0] used_hi_shift, [11:8] used_lo_shift, [19:16] late_hi_shift
     - RW
     - 2, 1, 2
     - Throttle thresholds (section 10).
   * - 0x030
     - MAINT_CMD
     - [2:0] op, [11:8] core
     - WO
     - 0
     - Starts a command: 1 invalidate-all, 2 flush by ASID, 3 by VMID,
       4 by both, 5 drain of ``core``.
   * - 0x034
     - MAINT_ARG
     - [15:0] asid, [31:16] vmid
     - RW
     - 0
     - Flush match.
   * - 0x038
     - MAINT_STATUS
     - [0] busy, [1] done, [2] rejected, [3] init_done, [4] walk_failed,
       [31:16] drained
     - RO, W1C, W1C, RO, RO, RO
     - 0
     - Command state. init_done is set when an invalidate-all has completed
       since reset. walk_failed is set with done when a table-walk
       transaction of the command failed, and cleared when the next command
       starts. drained has one bit per core, as CORE_STATUS.drained.
   * - 0x040
     - ERR_STATUS
     - [0] valid, [1] overflow, [6:4] kind, [11:8] core, [13:12] source
     - W1C, W1C, RO, RO, RO
     - 0
     - First logged metadata error. A second error while valid sets
       overflow. kind, core and source keep the last log after valid and
       overflow are cleared.
   * - 0x044
     - ERR_ADDR_LO
     - [31:0]
     - RO
     - 0
     - Start address of the failed transaction, bits [31:0].
   * - 0x048
     - ERR_ADDR_HI
     - [13:0]
     - RO
     - 0
     - Start address of the failed transaction, bits [45:32].
   * - 0x050
     - IRQ_ENABLE
     - [0] error, [1] maint_done
     - RW
     - 0
     - Interrupt enables.
   * - 0x054
     - IRQ_STATUS
     - [0] error, [1] maint_done
     - W1C
     - 0
     - Interrupt status. ``irq_o`` is high while any enabled bit is set.

The error kind is {index traffic, write, DECERR}: 0 history read SLVERR,
1 history read DECERR, 2 history write SLVERR, 3 history write DECERR, 4 index
read SLVERR, 5 index read DECERR, 6 index write SLVERR, 7 index write DECERR.
The error source names the operation whose transaction failed: 0 history
read or write, 1 bucket fill, 2 victim write-back, 3 table walk. A table-walk
error is logged with core 0 and disables no core's recording.

The global counters are listed below.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x100
     - UPD_SAMPLED
     - Index updates kept by sampling
   * - 0x104
     - UPD_DROPPED
     - Sampled updates dropped by a full update queue
   * - 0x108
     - MERGES
     - Same-set update pairs merged
   * - 0x10C
     - FILLS
     - Bucket fills completed
   * - 0x110
     - FILLS_DROPPED
     - Bucket fills dropped for want of a miss entry, on a busy bucket or
       while a table walk runs
   * - 0x114
     - VICTIMS_WRITTEN
     - Victim write-backs completed
   * - 0x118
     - VICTIMS_DROPPED
     - Victims dropped for want of a miss entry or during an invalidate-all
   * - 0x11C
     - STRAY_OR_ERROR
     - Stray LLC or AXI responses and AXI error responses
   * - 0x120
     - MARKS_DROPPED
     - Region-end marks dropped (section 5.1)

9.2 Per-core registers
----------------------

The registers of core c are at 0x1000 + c * 0x100 and are listed below.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Field
     - Access
     - Reset
     - Description
   * - +0x00
     - CORE_CTRL
     - [1:0] mode, [4] pf_enable, [8] rec_enable
     - RW
     - 0
     - Mode 0 off, 1 always, 2 hinted. rec_enable is cleared by hardware on a
       metadata error of the core. Writing it from 0 to 1 re-enables
       recording.
   * - +0x04
     - RING_BASE_LO
     - [31:12]
     - RW
     - 0
     - Ring base bits [31:12].
   * - +0x08
     - RING_BASE_HI
     - [13:0]
     - RW
     - 0
     - Ring base bits [45:32].
   * - +0x0C
     - RING_SIZE
     - [4:0]
     - RW
     - 10
     - log2 of the ring's line count, 6 to 24.
   * - +0x10
     - CORE_STATUS
     - [0] rec_error, [8:4] lookahead, [14:12] sample_exp, [16] drained
     - RO
     - 0, 8, 2, 0
     - Recording disabled by an error, the throttle's current values, and
       drain complete.

The per-core counters are listed below.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - +0x40
     - RECORDS
     - Retires recorded
   * - +0x44
     - REC_DROPPED
     - Retires dropped by a full record FIFO
   * - +0x48
     - DUPLICATES
     - Retires dropped as duplicates
   * - +0x4C
     - GATED
     - Retires not recorded in hinted mode at depth zero while recording is
       otherwise on
   * - +0x50
     - TRIGGERS
     - Triggers presented to the index, plus misses held back by a confirmed
       stream waiting for its first line (section 5.2)
   * - +0x54
     - REFUSED
     - Triggers refused at admission, including misses held back by a
       confirmed stream waiting for its first line, index hits and
       bucket-fill starts refused by the stream engine, including hits that
       meet a drain, a flush, an invalidate-all or the end of prefetching,
       and bucket-fill starts dropped beside an index hit of the core
       (section 5.2)
   * - +0x58
     - INDEX_HITS
     - Triggers that hit the on-chip index
   * - +0x5C
     - ISSUED
     - Prefetches sent to the LLC
   * - +0x60
     - USED
     - Buffer hits
   * - +0x64
     - LATE
     - Lookups that found their line pending, plus lookups that advanced
       one or more streams late (section 5.2)
   * - +0x68
     - EVICTED
     - Lines evicted unused
   * - +0x6C
     - SNOOPED
     - Lines or fills removed by snoops
   * - +0x70
     - POISONED
     - Poisoned fills
   * - +0x74
     - STARTED
     - Streams started
   * - +0x78
     - KILLED
     - Streams killed
   * - +0x7C
     - FILT_INFLIGHT
     - Candidates dropped because the line is in the in-flight table, or equals
       the other candidate selected in the same cycle
   * - +0x80
     - FILT_HELD
     - Candidates dropped because the line is in the core's own buffer
   * - +0x84
     - FILT_RECENT
     - Candidates dropped because the recent-prefetch filter holds {core, line}
   * - +0x88
     - FILT_DEMAND
     - Candidates dropped by the demand rule of section 5.2.2
   * - +0x8C
     - HIST_STARVED
     - Cycles in which a stream of the core could offer an address but has
       none queued while one of its history reads is in progress

The four FILT counters count the arbiter's candidates of the core, first
successors and ordinary candidates alike, that were dropped before their LLC
request. A candidate that meets several drop conditions is counted once, in
the first of FILT_INFLIGHT, FILT_HELD, FILT_RECENT and FILT_DEMAND whose
condition holds, in that order. A candidate removed because its stream was
killed or its context reallocated is not a drop and is not counted. Every
drop is counted in exactly one of the four, so their sum is the number of
dropped candidates of the core. The in-flight table is matched on a 16-bit
XOR fold of the line address and the filter keeps partial tags, so a line
that aliases another can be dropped and counted in FILT_INFLIGHT or
FILT_RECENT.

HIST_STARVED counts cycles, not streams. A cycle is counted once when any
stream of the core is active, holds no queued address, has a history read in
progress (from the cycle the read is queued until its answer returns to the
stream), and whose counts would let it offer an address (section 5.2). A
stream held by its counts is not starved. A new stream whose first
confirmation comes before its first history line is answered is counted
from that confirmation until the answer, and a stream that trails its core
is counted whenever its queue runs dry before its next line is answered.

A history read of a ring is in progress from the cycle the stream engine queues
it until its answer returns to the stream, whether it waits in the stream
engine, in the history combiner or for its AXI response. A write to
RING_BASE_LO, RING_BASE_HI or RING_SIZE of core c is held with ``pready`` low
while a history read of core c's ring is in progress. It completes in the first
access cycle, from the second on, that follows a cycle with no such read in
progress, and it takes effect then like any other write. From the cycle after
its first access cycle until the cycle after it completes, every later history
read of the ring is answered stale without an AXI read (section 5.4), so the
reads in progress drain within the AXI read latency. A held write therefore
never completes with an AXI read of the ring outstanding, and every read
answered after it uses the new ring. Reads, and writes of other registers, are
never held.

10 Throttling
=============

Each core counts, over windows of 64 issued prefetches, the used, late and
evicted lines, each saturating at 127. A window closes in the cycle its issue
count reaches 64, and the excess carries into the next window. An issue or
event belongs to the window that is open in the cycle its counter (ISSUED,
USED, LATE or EVICTED) counts it, so events counted in the cycle a window
closes belong to the closing window. Every hit, late find and eviction of
the core's buffer counts, whether or not the line is still linked to a
stream, and first successors count as issues like other prefetches. With
F(k) = 64 >> k for k up to 6 and 0 above, the thresholds are listed below.

.. list-table::
   :header-rows: 1

   * - Threshold
     - Value
     - At reset
   * - used_hi
     - 64 - F(used_hi_shift)
     - 48
   * - used_lo
     - F(used_lo_shift)
     - 32
   * - late_hi
     - F(late_hi_shift), at least 1
     - 16

A late_hi_shift above 6 therefore gives late_hi = 1, as 6 does. A late_hi of
0 would make rule 2 lower the lookahead in every window and keep rule 3 from
ever applying.

At the end of each window the first matching rule below is applied, three
cycles after the window closes. A line found late was wanted by the demand,
so the rules count it with the used lines.

1. used + late < used_lo: lookahead falls by one and the sampling exponent
   rises by one.
2. evicted >= late_hi: lookahead falls by one.
3. used + late >= used_hi and late >= late_hi: lookahead rises by one and the
   sampling exponent falls by one.
4. Otherwise the sampling exponent falls by one.

Lookahead stays between 1 and 16 and the exponent between 0 and 7. When
``pin_lookahead`` or ``pin_sample`` is set the register value is used at
once, and the adaptive value follows it, so unpinning resumes from the
pinned value.

11 Maintenance and errors
=========================

11.1 Commands
-------------

A command is started by a write to MAINT_CMD while MAINT_STATUS.busy is
clear. It sets busy until it completes, then sets done and IRQ_STATUS
maint_done. The commands are listed below.

.. list-table::
   :header-rows: 1

   * - Command
     - Effect
   * - Invalidate-all
     - Kills every stream, frees every buffer line (fills in flight are
       discarded), discards open history lines, clears the on-chip index and
       the recent-prefetch filter, and writes zero to every in-memory bucket.
       Sequence counters and each core's last four recorded addresses (the
       duplicate filter) are kept, so the next record of a core starts a new
       line. Prefetching is off from cycle w+1 until the command completes,
       where w is the cycle the MAINT_CMD write completes, so a lookup
       handshaked in cycle w or later is no trigger, no trigger is admitted
       and no stream started meanwhile. A request already at the LLC stays
       in the in-flight table until its response arrives, so its line is
       not requested again before then.
   * - Flush by ASID, VMID or both
     - Kills matching streams when it starts. When the MAINT_CMD write
       completes in cycle w (PREADY high), no LLC request of a killed stream
       is valid in cycle w+2 or later. Until it ends, no matching
       entry is installed, updated, hit or used to start a stream. Matching
       on-chip entries are cleared, and the table walk (section 11.3) clears
       matching entries of the in-memory table. The command completes when
       both are finished.
   * - Drain of core c
     - Stops recording of the core, writes its open line with empty slots,
       waits for its history writes to complete and kills its streams and the
       streams reading its ring. From the cycle after the MAINT_CMD write
       completes until the drain is released, every later history read of the
       ring is answered stale without an AXI read (section 5.4).
       CORE_STATUS.drained is set once the writes are complete and no history
       read of the ring is in progress (section 9.2), so no AXI read of the
       ring is outstanding while the core is drained. The core stays drained
       while its ring registers are rewritten, until a write of CORE_CTRL with
       rec_enable set releases it.

11.2 Error cases
----------------

Every error case and its effect are listed below.

.. list-table::
   :header-rows: 1

   * - Case
     - Effect
   * - SLVERR or DECERR on a history write
     - The ring answers every read as stale until recording is re-enabled.
       The core's rec_enable is cleared, the error is logged, the interrupt
       raised.
   * - SLVERR or DECERR on a history read
     - The reading stream is killed. Logged against the ring's core, whose
       recording is disabled.
   * - SLVERR or DECERR on a bucket read
     - Nothing is installed. Logged against the core that started the fill,
       whose recording is disabled.
   * - SLVERR or DECERR on a bucket write
     - The old bucket is left as the memory holds it. Logged against the
       core that owns the victim's history, whose recording is disabled.
   * - SLVERR or DECERR on a table-walk read or write
     - That bucket is left as the memory holds it and the walk goes on.
       Logged with source 3 against core 0, no recording is disabled, and
       MAINT_STATUS.walk_failed is set when the command completes.
   * - Poisoned LLC response
     - The fill is discarded and counted.
   * - Stray LLC or AXI response
     - Dropped and counted in STRAY_OR_ERROR.
   * - Full record FIFO
     - The retire is dropped and counted.
   * - Full update queue or no free miss entry
     - The update, fill or victim is dropped and counted.
   * - APB access to an unmapped address
     - PSLVERR, no effect, read data zero.

An error on any beat fails the whole transaction. Every failed transaction is
logged once. The log entry of a failed table-walk transaction can follow the
command's done by a few cycles.

11.3 Table walk
---------------

The table walk takes the 2^TABLE_SIZE buckets of the in-memory table in bucket
order, with up to six in progress at once. The order in which their reads and
writes reach AXI is free. Each bucket in progress holds one of the eight miss
entries that fills and victim write-backs use, so operations on one bucket are
serialized in the order they took their entries, whatever their kind. The walk
uses the index-table AXI IDs (section 3.5) and the bucket's 256-byte, 8-beat
bursts.

A flush walk reads every bucket. An entry is cleared when it is valid and
matches the flush as on chip (its ASID, its VMID or both equal MAINT_ARG).
A bucket with a cleared entry is written back whole, cleared entries as all
zero and every other entry unchanged, ages included. A bucket with no
matching entry is not written. An invalidate-all walk waits until every
fill and write-back in progress has ended and then writes zero to every
bucket without reading it.

The operations that meet the walk are listed below.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Fill requested while a walk runs
     - Dropped and counted in FILLS_DROPPED.
   * - Fill in progress when a flush starts
     - Completes. Its bucket is walked after it, and an entry that matches
       the flush is not installed.
   * - Victim presented during a flush
     - Discarded and not counted when it matches the flush. Otherwise it is
       written back, ordered against the walk of its bucket.
   * - Victim presented during an invalidate-all
     - Dropped and counted in VICTIMS_DROPPED.
   * - Error on a walk read or write
     - As in section 11.2. A failed read leaves its bucket unwritten.

A walk ends when its last write has its B response and its last read has
returned, and the command then completes as soon as the on-chip clear has
also finished.

12 Coherence model checking
===========================

The buffer's coherence is model-checked with two Murphi models, run by
``make model``. Neither found a counterexample against this specification.
A third model, run with them, checks a proposed shared fill.

The message model has one core with its L1, a two-entry buffer, two lines,
two values, one other agent that takes ownership and stores, and a home node
under the contract of section 6, serving one transaction per line at a time.
Fills with and without poison, snoops, lookups, core stores, L1 evictions and
stores by the other agent are free to occur in any order. A message that a
state does not expect is an error. It checks that a hit returns the current
value, that an L1 copy is current, that no line is twice in the buffer or
twice in flight, and that the model cannot deadlock.

The pipeline model follows the buffer cycle by cycle with one bank of two
lines, three addresses and two in-flight indices, and data reduced to a flag
that says whether a copy is still current. Within a cycle the updates apply
in the order snoop, lookup, fill, allocation. It checks the same properties,
that a fill reaches only a line holding its own in-flight index, that a
lookup handshaked in or after a snoop's cycle never hits a line the snoop
covers, that a fill arriving in a snoop's cycle or the next is never
installed, and that every issued line ends in exactly one event.

The shared-fill model checks a proposal that the block does not implement, in
which a second core joins one core's prefetch read and the fill is installed
in both buffers. It was reviewed for finding P6 of the design review (section
7) and not built, because the range-scan run showed no accuracy gain. The
model has three cores, each with an L1 that only loads and a one-line buffer,
one memory line, two values, the other agent, and a home node that keeps a
sharer bit per core, sets it when it serves a read and clears it only with a
snoop. One prefetch read is in flight at a time, and one other core may join
it until its fill is taken. The home node applies a join only to a read it has
not served, and the fill tells the buffers whether it did. The model checks
that a hit returns the current value, that an L1 copy is current, that every
pending line belongs to the read in flight, that every valid buffer line is
attributed to its core, and that the model cannot deadlock. It found no
counterexample. It has no core stores, no second line, no victim choice and no
cycle timing, and the pipeline model was not extended to the shared fill.

The models leave out the following. The other agent is an owner with atomic
stores, and the L1 has no silent upgrade. The message model lets any
non-pending entry be the victim and has no in-flight indices. The pipeline
model has one bank, at most one snoop per line in flight, and no
invalidate-all, stream reallocation, probe, free count or reset, which the
unit testbench covers instead.

The writer of the models had to decide the following, and this
specification follows them. The home node snoops the buffer before every
ownership request. It starts a new transaction on a line only after the L1
has taken its previous reply. It serves no read of a line between an
ownership snoop and the store (section 6, rule 4), because without that rule
a line allocated in the cycle after the snoop is filled with the old value
and hit after the store. A line allocated in the cycle after a snoop's
handshake is not covered by it. A lookup that meets a pending line in the
cycle its fill arrives wins, and the fill is discarded.

Each model was also run on copies with one rule broken, to show that its
checks can fail. An own-core upgrade without a buffer snoop, a prefetch read
that does not downgrade the L1, a snoop that leaves a pending line pending,
a lookup applied before its same-cycle snoop, a fill that wins over the
snoop of its cycle, and a home node that serves reads inside an ownership
transaction each gave a counterexample. Each of those that concerns the
buffer is a directed test of the buffer's unit testbench. In the shared-fill
model, a home node that applies a join after serving the read and a joining
buffer that installs a refused join each gave a valid buffer line that the
home node does not attribute to its core, and with that check removed a
stale hit. They have no unit test, because the shared fill is not built.

13 Acceptance traces
====================

13.1 L1 data cache model
------------------------

The acceptance traces present at the lookup and retire ports what a core
presents, its L1 data misses. Each core's loads pass through a model of its
own L1 data cache, and only the loads that miss it reach the ports, so the
root and inner nodes of a B+-tree, which every scan reads, are mostly absent
from the trace. The L1 model is listed below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Size
     - 48 KB, 768 lines
   * - Ways
     - 12
   * - Line size
     - 64 bytes
   * - Sets
     - 64, indexed by the low six bits of the line address
   * - Replacement
     - LRU
   * - Allocation
     - Every load miss and every store
   * - Load-to-use latency of a hit
     - 5 cycles
   * - Invalidation
     - A store by another core or agent, or an invalidating snoop of the
       core, removes the line

Every generator of the top-level testbench (tree scans, list and hash-chain
walks, strides, noise and their mix) presents its loads through the L1 of
the core that runs it. A load that hits the L1 is presented at no port, and
a dependent load after it waits for the hit's latency. The reference model
and its recurrence oracle observe the ports, so they see the same trace of
misses. Directed tests that drive single lookups and retires, and the
saturation run, bypass the L1.

13.2 Range-scan trace
---------------------

The range-scan run has each of the 16 cores make 12 scans of a B+-tree with one
root, 32-way inner nodes and 1,024 sibling-linked leaves of one line each. A
scan reads the root, one inner node and 10 to 100 consecutive leaves from a
random start, as dependent loads inside a hot-region hint. Each load leaves 8
cycles after the data of the one before it returns, which an L1 hit returns 5
cycles after its load. Every core records in hinted mode into a ring of 1,024
lines, the sampling exponent is pinned at 2 (1/4) and the kill threshold is 4.
The tree's leaves take 64 KB, so a core that scans leaves it read in an earlier
scan finds part of them in its L1.

Coverage is the share of demand lookups on lines recorded in some core's
ring window that hit the buffer. Accuracy is the share of issued prefetches
that are hit, and a line found late counts as unused.

Every issued line, that is every LLC prefetch request seen at the ports,
ends in exactly one of the classes below. The testbench checks that the
classes add up to the number of requests and fails the run otherwise.

.. list-table::
   :header-rows: 1

   * - Class
     - End of the line
   * - Used
     - Hit by a lookup of its core.
   * - Late
     - Looked up by its core while its fill was in flight, so the fill was
       discarded.
   * - Evicted unused
     - Evicted from a full bank of its buffer before any lookup of its core.
   * - Snooped
     - Removed, or its fill discarded, by an invalidating snoop.
   * - Poisoned
     - Its fill carried poison.
   * - Dropped after issue
     - Discarded by an invalidate-all or a reset.
   * - Held at the end
     - Still valid in its buffer when the trace had drained.

The count is taken after the trace has drained. The generators stop their
lookups and retires, and the testbench then waits until no prefetch is in
flight and the LLC ports, the AXI port and the snoop port have been quiet
for 500 cycles, within 2,000,000 cycles for the range scan and 200,000 for
the mixed trace. The ports never show which valid line of a full bank a
new prefetch evicts, so the testbench then turns prefetching off in every
core and looks up once each line that it has not seen end. A hit makes the
line held at the end, and a miss makes it evicted unused. These lookups
count neither for coverage nor for accuracy.

A line held at the end is reported apart and is not an unused line. Because
accuracy is defined over all issued prefetches, it stays in the denominator
of the accuracy figure and is not in its numerator. The report also gives
the accuracy over the lines that ended, for comparison.

Each line evicted unused is given one cause from the trace at its issue, as
listed below. Late lines are their own class.

.. list-table::
   :header-rows: 1

   * - Cause
     - Prefetch
   * - Overrun
     - A line of the walk the core is on, or was on before it, beyond the
       walk's last line.
   * - Duplicate
     - In flight or held for any core when issued.
   * - Behind core
     - Already looked up by its core when issued.
   * - Off path
     - None of the above and not among the core's next 32 misses.
   * - Evicted before use
     - Among the core's next 32 misses, but evicted before the lookup.

Streams are not visible at the ports, so the testbench credits each
prefetch to the newest of its core's last 16 demand misses that a recorded
history holds within 64 records before it. The miss is the first line of
the core's current walk, a later line of it, or another line (a tree node
above the leaves, or a line outside the walk), and the distance in records
is the prefetch's position in the stream. A miss that moved a running
stream on, rather than starting one, is credited in the same way.

13.3 Range-scan figures
-----------------------

The figures below come from ``make accept`` with the lookahead left to the
throttle: the range scan at seed 702 without and with the L1
(accept_scan_unfiltered and accept_scan), and the mixed trace of every
generator at seed 704 (accept_mixed). Each class is a share of the issued
lines, so the classes of one run add up to 100%. No line of these runs was
poisoned or dropped after issue. The first two tables give the figures with
region-end marks (section 5.1) and the stream start rules of section 5.2.

.. list-table::
   :header-rows: 1

   * - Run
     - Issued
     - Coverage
     - Accuracy
     - Late
     - Evicted unused
     - Snooped
     - Held at end
   * - Range scan, every load, no L1
     - 10,140
     - 80.2%
     - 79.2%
     - 4.7%
     - 12.4%
     - 0.0%
     - 3.6%
   * - Range scan, L1 misses
     - 6,768
     - 76.4%
     - 75.8%
     - 5.6%
     - 12.9%
     - 0.0%
     - 5.7%
   * - Mixed trace, L1 misses
     - 10,145
     - 71.9%
     - 74.6%
     - 7.3%
     - 14.2%
     - 0.8%
     - 3.2%

The lines evicted unused with marks and the new stream start are split by
cause below, as shares of the issued lines.

.. list-table::
   :header-rows: 1

   * - Run
     - Overrun
     - Duplicate
     - Behind core
     - Off path
     - Evicted before use
   * - Range scan, every load, no L1
     - 10.6%
     - 1.2%
     - 0.1%
     - 0.4%
     - 0.1%
   * - Range scan, L1 misses
     - 10.5%
     - 0.8%
     - 1.3%
     - 0.1%
     - 0.2%
   * - Mixed trace, L1 misses
     - 11.3%
     - 0.9%
     - 1.6%
     - 0.3%
     - 0.1%

The two changes were measured together, so the share of each in the gain is
not known. The tables that follow give the figures of the revision before
both, with the same accounting.

.. list-table::
   :header-rows: 1

   * - Run
     - Issued
     - Coverage
     - Accuracy
     - Late
     - Evicted unused
     - Snooped
     - Held at end
   * - Range scan, every load, no L1
     - 11,478
     - 77.5%
     - 67.3%
     - 8.8%
     - 20.2%
     - 0.0%
     - 3.7%
   * - Range scan, L1 misses
     - 7,633
     - 75.7%
     - 66.4%
     - 7.6%
     - 20.2%
     - 0.0%
     - 5.8%
   * - Mixed trace, L1 misses
     - 11,964
     - 70.0%
     - 62.5%
     - 10.0%
     - 22.0%
     - 1.6%
     - 3.9%

The lines evicted unused are split by cause in the next table, again as
shares of the issued lines.

.. list-table::
   :header-rows: 1

   * - Run
     - Overrun
     - Duplicate
     - Behind core
     - Off path
     - Evicted before use
   * - Range scan, every load, no L1
     - 13.1%
     - 5.1%
     - 0.7%
     - 1.1%
     - 0.1%
   * - Range scan, L1 misses
     - 13.6%
     - 3.8%
     - 1.1%
     - 1.4%
     - 0.3%
   * - Mixed trace, L1 misses
     - 9.4%
     - 7.3%
     - 1.7%
     - 3.6%
     - 0.0%

On the range scan with the L1, 441 lines (5.8%) were still held at the end,
of which 290 lie beyond the end of their scan. Over the lines that ended,
accuracy is 70.5%. The testbench's count of lines evicted unused equals the
sum of the EVICTED counters (1,541) in both range-scan runs. In the mixed
trace it is 148 below that sum, within the 182 snoops of lines that may have
been evicted before the snoop.

An earlier form of the report listed 21.6% of issued lines on the range scan
as held by the testbench at the end, besides the causes. Those were the
1,648 lines whose end the testbench had not seen. A prefetch into a full
bank evicts a valid line that the ports do not name, so an evicted line
that was never looked up or prefetched again stayed in the testbench's
buffer model until the end. The same lines were also counted under their
cause at issue, which is why the figure overlapped the causes. The lookups
after the drain (section 13.2) show that 441 of them were still held and
1,207 had been evicted.

``make curve`` runs the range scan with the L1 at seed 702 with the
lookahead pinned at each value below. Its figures with region-end marks and
the stream start rules are listed in the next table, with the overrun share
of the lines evicted unused, and those of the revision before both in the
table after it. No line of these runs was snooped, poisoned or dropped after
issue.

.. list-table::
   :header-rows: 1

   * - Lookahead
     - Issued
     - Coverage
     - Accuracy
     - Late
     - Evicted unused
     - Overrun
     - Held at end
   * - 1
     - 5,780
     - 43.7%
     - 50.9%
     - 44.9%
     - 0.3%
     - 0.2%
     - 3.9%
   * - 2
     - 6,325
     - 67.5%
     - 71.6%
     - 19.4%
     - 4.2%
     - 3.2%
     - 4.8%
   * - 4
     - 6,428
     - 75.4%
     - 78.8%
     - 7.9%
     - 8.0%
     - 6.5%
     - 5.3%
   * - 6
     - 6,646
     - 77.7%
     - 78.6%
     - 6.0%
     - 10.0%
     - 8.2%
     - 5.4%
   * - 8
     - 6,707
     - 76.9%
     - 77.1%
     - 5.3%
     - 12.2%
     - 10.0%
     - 5.4%
   * - 12
     - 6,934
     - 75.3%
     - 72.5%
     - 5.2%
     - 16.8%
     - 13.8%
     - 5.5%
   * - 16
     - 7,148
     - 75.0%
     - 70.5%
     - 5.2%
     - 18.8%
     - 13.8%
     - 5.5%

The figures of the revision before region-end marks are listed below.


.. list-table::
   :header-rows: 1

   * - Lookahead
     - Issued
     - Coverage
     - Accuracy
     - Late
     - Evicted unused
     - Overrun
     - Held at end
   * - 1
     - 6,078
     - 37.4%
     - 41.5%
     - 52.3%
     - 1.7%
     - 0.5%
     - 4.5%
   * - 2
     - 6,479
     - 56.8%
     - 59.0%
     - 30.2%
     - 5.6%
     - 3.1%
     - 5.2%
   * - 4
     - 6,935
     - 68.5%
     - 65.8%
     - 16.5%
     - 11.9%
     - 7.6%
     - 5.8%
   * - 6
     - 7,465
     - 74.9%
     - 67.6%
     - 8.6%
     - 18.1%
     - 11.6%
     - 5.7%
   * - 8
     - 7,895
     - 77.2%
     - 65.6%
     - 5.9%
     - 23.1%
     - 15.4%
     - 5.4%
   * - 12
     - 8,602
     - 75.0%
     - 58.7%
     - 5.8%
     - 30.1%
     - 19.3%
     - 5.4%
   * - 16
     - 9,201
     - 74.7%
     - 54.4%
     - 5.4%
     - 34.9%
     - 22.3%
     - 5.2%

Accuracy is highest with the lookahead pinned at 6, and no pinned
lookahead reaches the 75% target. In each of these runs the testbench's
count of lines evicted unused equals the sum of the EVICTED counters.

The L1 removes 3,333 of the 11,173 loads of the range scan (30%) and 2,026
of the 19,379 loads of the mixed trace. The throttle holds the lookahead
between 4 and 8 on the range scan (mean 6.9, sampled from CORE_STATUS).
Overrun beyond the end of a scan is the largest loss, and it is the loss
that region-end marks in the history are to remove.

