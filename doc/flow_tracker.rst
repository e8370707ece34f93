Flow-tracking specification
===========================

The flow tracker ties every TCP and UDP packet to its flow. It keeps one
64-byte record per flow in DRAM, finds the record through an on-chip index of
fingerprints and record numbers, works on records in a 4,096-entry context
cache, checks TCP sequence numbers, holds the carry that lets matches cross
segments, and keeps per-flow order and drop-flow through links to the release
scheduler. Figures are those of the full-size build unless a table gives both.

.. list-table:: Capacities
   :header-rows: 1

   * - Item
     - Full size
     - ``make pnr``
   * - Flow records in DRAM
     - 1,048,576
     - 8,192
   * - Index rows per bank (two banks, eight entries a row)
     - 131,072
     - 1,024
   * - Index entries
     - 2,097,152
     - 16,384
   * - Stash entries
     - 64
     - 64
   * - Free list of swept records
     - 128
     - 128
   * - Last-seen array (24 bits a record)
     - 1,048,576
     - 8,192
   * - Context cache
     - 4,096 (1,024 sets of 4 ways)
     - 1,024 (256 sets of 4 ways)
   * - Outstanding misses, outstanding write-backs
     - 32, 64
     - 32, 64

The package gives these as ``FLOW_RECORD_W``, ``FLOW_ROW_W`` and
``FLOW_SET_W`` for both builds (``MGD_CFG_PNR`` selects the small one).

Ports
-----

The tracker sits between the parser and the dispatcher, and every descriptor
passes through it. TCP and UDP descriptors are looked up and leave with
``tracked`` set. Descriptors of every other class (MAC-error frames included)
pass through the same pipeline with ``tracked`` clear, so the dispatcher keeps
a single input. Packets of one flow leave in arrival order. Packets of
different flows may leave out of arrival order, because a packet that waits
for a DRAM read does not hold up other flows.
Every port below is idle and every ``ready`` is low while ``rst_n`` is
asserted.

.. list-table:: Flow tracker ports (``mgd_flow_tracker``)
   :header-rows: 1
   :widths: 22 6 18 54

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``flow_seed[3]``, ``flow_timeout``, ``flow_table_base``,
       ``flow_sweep_interval``
     - in
     - registers
     - ``FLOW_SEED0`` to ``FLOW_SEED2``, ``FLOW_TIMEOUT``,
       ``FLOW_TABLE_BASE``, ``FLOW_SWEEP_INTERVAL``
   * - ``time_ns``
     - in
     - 64 bits
     - the block's nanosecond time, for last-seen times
   * - ``index_ready``
     - out
     - 1 bit
     - set once the index clear and the clear of the cache's tag rows after
       reset have ended. Ingress admission must stay closed while it is low.
       It drives ``STATUS.ready`` together with the release scheduler's and
       the dispatcher's clears of their tables (8,192 cycles each)
   * - ``overload_active``, ``fail_closed``
     - in
     - 1 bit each
     - the packet buffer is past ``OVERLOAD_THRESHOLD``, and the fail-closed
       bit of the control register, both registered at the top (see
       `Overload`_)
   * - ``desc_valid``, ``desc_ready``, ``desc``
     - in
     - ``pkt_desc_t``
     - parser descriptors, valid and ready handshake
   * - ``desc_scan``
     - in
     - 1 bit
     - with ``desc``, the packet will be scanned (TCP or UDP class, scanning
       enabled, an image loaded, not overloaded). It is the policy decision
       for the packet and comes back in ``flow_desc.scan``, which the
       dispatcher must follow. Only a scanned packet changes its flow's TCP
       state
   * - ``flow_desc_valid``, ``flow_desc_ready``, ``flow_desc``
     - out
     - ``flow_desc_t``
     - the descriptor with its flow, in flow order (fields below)
   * - ``carry_read_valid``, ``carry_read_ready``, ``carry_read_flow``,
       ``carry_read_id``
     - in
     - ``flow_handle_t``, ``pkt_id_t``
     - reads the carry of a flow for the job of packet ``carry_read_id``
   * - ``carry_resp_valid``, ``carry_resp_id``, ``carry_resp``
     - out
     - ``pkt_id_t``, ``carry_t``
     - the carry, in request order, with no backpressure
   * - ``carry_write_valid[s]``, ``carry_write_id[s]``,
       ``carry_write_tag[s]``, ``carry_write[s]``
     - in
     - per slice
     - a slice's carry-out with the job's tag, a one-cycle pulse with no
       ready. Each slice has a one-entry holding register, and the tracker
       takes one carry write per cycle, so a slice must leave ``SLICES``
       cycles between two carry writes
   * - ``carry_ack_valid``, ``carry_ack_id``, ``carry_ack_tag``,
       ``carry_ack_flow``
     - out
     - ``pkt_id_t``, ``job_tag_t``, ``flow_handle_t``
     - the carry write of that packet is in the carry array. A carry read
       issued from the next cycle on returns it. ``carry_ack_tag`` is the
       write's tag, by which the dispatcher ends its hold on the flow
   * - ``completion_valid``, ``completion_ready``, ``completion``
     - in
     - ``flow_completion_t``
     - the verdict of one packet (slice or direct). Every packet, tracked or
       not, may be completed, and every tracked packet must be completed
       exactly once, in flow order
   * - ``result_valid``, ``result``
     - out
     - ``flow_result_t``
     - what the flow made of the completion, in completion order, with no
       backpressure. ``drop_flow`` or ``drop_range`` set means the packet is
       dropped whatever its verdict said
   * - ``notice_valid``, ``notice_id``
     - in
     - ``pkt_id_t``
     - the release scheduler has released or dropped the packet. Taken every
       cycle. Notices of untracked packets are ignored
   * - ``dram_aw*``, ``dram_w*``, ``dram_b*``, ``dram_ar*``, ``dram_r*``
     - out/in
     - AXI4, 256 bits
     - the DRAM master of the block, as at ``mgd_top``
   * - ``count_pulse``
     - out
     - ``COUNTERS`` bits
     - one bit per counter index, set for one cycle per event, one cycle
       after it. Only the bits of `Counters`_ are driven

.. list-table:: Flow descriptor (``flow_desc_t``)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``desc``
     - the parser descriptor, unchanged
   * - ``scan``
     - ``desc_scan`` as given with the descriptor, cleared for a packet that
       takes the overload fate
   * - ``tracked``
     - the packet was looked up and has a flow. The fields below are zero
       when it is clear
   * - ``flow``
     - the flow handle (record number). It names one flow for as long as the
       flow has a packet that has not had its release notice, so the
       dispatcher can keep its ready lists by it
   * - ``tcp_case``
     - the case of the TCP table (``TCP_CASE_NONE`` for UDP and unscanned
       packets)
   * - ``carry_in_use``
     - the scan starts from the flow's carry
   * - ``carry_out_en``
     - the scan ends with a carry write
   * - ``pred``, ``pred_valid``
     - the flow's previous packet that had no release notice when this one
       was looked up, for the release link
   * - ``overload``, ``overload_drop``
     - the packet missed the cache while the buffer was overloaded and takes
       the overload policy's fate: forwarded unscanned, or dropped when
       ``overload_drop`` is set

``flow_completion_t`` holds the packet ID, the verdict action, ``dropped``
(the packet is dropped for a reason other than its verdict, so it records no
dropped range) and an opaque ``tag`` that comes back in the result.
``flow_result_t`` holds the packet ID, the tag and the two drop flags.

Flow index
----------

Hashes
~~~~~~

The key words of a packet are the four words of the source address, the four
words of the destination address, ``{src_port, dst_port}`` and
``{protocol, ipv6}``, with ``ipv6`` in bit 0 of word 9. Word ``i`` of an
address is its bits ``[32i+31:32i]``, the address read as a 128-bit number
with its first byte on top. An IPv4 address is taken in its IPv4-mapped
form, so word 0 is the address, word 1 is ``0x0000FFFF`` and words 2 and 3
are zero. Every word ``i`` is hashed on its own with the package function
``tribica_hash`` and the seed ``base ^ (0x9E3779B9 * (i + 1))``, and the
ten results are folded by XOR.
The bases are ``FLOW_SEED0`` (left row), ``FLOW_SEED1`` (right row) and
``FLOW_SEED2`` (fingerprint). The row number is the top ``FLOW_ROW_W`` bits
of its hash and the fingerprint the top 13 bits of its own. Because the seed
enters every word, no fixed fold of the key can be used to build
collisions. The hashes take four pipeline stages of one add each.

Rows, stash and placement
~~~~~~~~~~~~~~~~~~~~~~~~~

An index entry is ``{valid, fingerprint[12:0], record}`` (34 bits), and a row
holds eight. Each bank is one 1R1W RAM of 131,072 rows of 272 bits, so the
index is 71.3 Mbit. A lookup reads its left row and its right row in the same
cycle and compares the fingerprint with all sixteen entries and with the
stash. The stash holds 64 entries of fingerprint, both row numbers and record
in flops, and an entry matches only when all three agree. Candidates are
taken in the order left row, right row, stash. All 80 candidates are
compared at once and the first one is picked by a binary tree, because a
priority chain over 80 entries does not fit in the cycle. The first candidate
that the packet has not already rejected is looked up in the context cache. If its
stored key differs (a fingerprint false positive, counted in
``FLOW_FALSE_MATCHES``), the packet goes back to the index with that record
added to its rejected list. A packet can reject up to three records. A
packet that meets a fourth false match passes untracked, like a packet that
finds no record and no victim, and is counted in ``FLOW_COLLISIONS`` (and its
false matches in ``FLOW_FALSE_MATCHES``). With three different seeds this
needs four other flows with the packet's fingerprint in its two rows, which
is rare. Equal seeds put both rows on one row number and leave only the low
fingerprint bits to tell the flows of a row apart, so there it is common and
software should write three different seeds.

A packet with no candidate is a new flow. It takes a free entry in the row
with more free entries (the left one on a tie), and a record from the free
pool. When both rows are full it goes to the stash (``FLOW_STASHED``). When
the stash is full as well, or the pool is empty, it displaces a flow of its
rows. Records are never moved between entries, so the index never needs a
record's key from DRAM.

Displacement takes over the victim's record in place, with no DRAM read. The
victim is the entry at a rotating position among the sixteen entries of the
two rows. An entry whose record has packets in flight, an open miss or an
unanswered write-back is passed over, and the next position is tried in the
next cycle. The new flow keeps the victim's record number and index slot,
with its own fingerprint, and starts from a fresh context with a new
generation. The displaced flow's next packet then misses in the index (or
false-matches the slot) and starts again as a new flow. Each displacement is
counted in ``FLOW_COLLISIONS``. In the rare case that the pool is empty and
both rows are empty, the packet passes untracked and is counted in
``FLOW_COLLISIONS`` too.

The free pool hands out records from a head register, so I1 never waits
for it. Records that the table sweep gives back wait in a free list of 128
entries and go out first. After reset, and whenever the free list is
empty, records never used come from a counter in order.

Order through false matches
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A packet that false-matches goes back to the index, and a later packet of its
flow could find the flow's record first and leave ahead of it. We keep
per-flow order with 64 return slots. Every lookup is given a slot when it is
admitted from the hash stages into the index, and it owns that slot until it
leaves C1 with a result (hit, install or untracked). When C1 sends a lookup
back, the whole lookup (descriptor, rows, fingerprint, rejected list and slot
number) is written into its slot, which is one word of a 64-entry RAM. A
lookup on its way back therefore never needs room in a queue, and the index
stages never wait for one.

Age is the order of admission, not the order in which lookups went back.
When a lookup is admitted, its rows and fingerprint are compared with those
of every lookup in the tracker, and the matches are kept as its row of a
64-by-64 age matrix: the older lookups of its rows and fingerprint that are
still in flight. A slot's column is cleared in the cycle after its lookup
leaves, before the slot can be given out again, so a reused slot never counts
as older. We keep the matrix instead of comparing sequence numbers, because
a lookup can wait on DRAM for any length of time and a sequence number of
fixed width could wrap meanwhile.

No lookup produces a result while an older lookup of its rows and
fingerprint is on its way back (holds its slot). Such a lookup is held: it
goes back to its own slot without adding to its rejected list, is not
counted in ``FLOW_FALSE_MATCHES``, and waits there, without going round the
index, until no older lookup of its rows and fingerprint is on its way back.
A lookup that false-matched re-enters the index at once. Lookups leaving
their slots enter the index ahead of new admissions, at most one every two
cycles. A held lookup that re-enters is held again only if an older lookup
of its rows went back while it was in the index. A false-matched one is held
like any other lookup if an older lookup of its rows is on its way back when
it reaches its result.

The slots take turns at the index. A lookup may re-enter once it is back in
its slot and, unless it false-matched, no older lookup of its rows and
fingerprint is on its way back or in C1. In every cycle in which the port to
the index is free, the unit picks, among the slots whose lookups may
re-enter, the first one after the slot it picked last, wrapping round from
slot 63 to slot 0. The pick addresses the slot RAM in the same cycle, the
lookup comes out of the RAM in the next one, and it is offered to the index
in the cycle after that. At most 63 other lookups go first, each taking the
port for two cycles, so a lookup that may re-enter is offered within
2 x ``RETURN_SLOTS`` (128) cycles, not counting the cycles in which the
index holds back an offered re-entry. This holds however often the lookups
of other slots go back. A fixed order from slot 0 would not bound the wait.
For example, with equal flow seeds and four flows on each row and
fingerprint, most lookups false-match two or three times, and the few
lookups in low slots that keep coming back could take every offer, while a
lookup in a higher slot, and every packet of its flow held behind it, waited
for as long as that traffic lasted.

The pick must know which slot the op in C1 holds, and C1's registers belong
to the cache stage, so they reach the unit late. The unit therefore keeps
its own copy of C1's slot, loaded from the same head and replay ops as C1,
and makes the pick twice, once as if C1 were empty and once with the op in
C1. C1's valid bit only chooses between the two results. The admission pick
stays lowest-first, because free slots are interchangeable and no lookup
waits for a particular one.

The hold is decided from registers, a stage ahead of the result:

* The index reads the age matrix row of the op in I1 and keeps it with the
  op through I2, clearing the bits of slots as they free.
* In C0 that row (or, for a replay, the row read by the replay's slot) is
  combined with the slots on their way back. The op in C1 may go back or
  leave in the same cycle, depending on its key compare, so C0 decides the
  hold for both outcomes, and C1 picks one with the registered outcome of the
  op ahead. The key compare therefore does not reach the hold.
* A hit is held in C1. An install, a takeover, a shed lookup and a tracked
  lookup that passes untracked take effect in C0, so C0 holds them itself:
  it sends them to C1 as held, with no way, no index write and no record.
  When such an op follows a hit in C1 that it must wait for and whose key
  compare is still open, C0 waits one cycle. A record that the index gave to
  a new flow that C0 then held or shed goes back to the pool.

A lookup is held only behind an older lookup of its own rows and
fingerprint. For example, a fill or replay that enters C0 just after a
lookup of another flow has entered C1 is not held when that lookup goes
back. So a lookup that meets no false match, and has no older lookup of its
rows and fingerprint on its way back, passes the index exactly once. A
needless hold would keep order but cost the lookup a trip round the index.
The shortest trip from C1 back into C1 took 9 cycles (``make test``,
``flow_replay_unrelated``).

Installs are held like hits, so two packets of one new flow never install
two records. For example, two back-to-back packets of a new flow both meet
the idle record of another flow with their fingerprint. The first goes back
with that record in its rejected list and the second is held behind it. If
the first one then takes the record over by displacement, the second finds
its flow there and hits, so the flow gets one entry and one record.

Because every admitted lookup owns a slot, the tracker admits a lookup only
while a slot is free, that is while the free slots outnumber the admitted
lookups that hold none. A lookup that must go back therefore always finds a
slot, and no lookup ever goes back unordered (both are asserted). The slot
for the next admission is picked a cycle ahead. So up to 64 lookups are
admitted and unfinished at once, for example 32 misses with one joined
packet each, and the next one waits in the hash stages until a lookup leaves
C1. The 64 slots cover the index and cache stages, 32 outstanding misses and
the packets joined to them, so in ordinary traffic admission never waits for
a slot and a burst beyond that waits in the descriptor queue. The new-flow
rates (see `Tests`_) are those of the design before the slots.

For example, flow F's first candidate is flow G's cached record, which has
F's fingerprint. F's first packet false-matches it, goes back and misses on
F's own record, keeping its slot while it waits for the fill. The next eight
packets of F hit G's record and are held, each in its own slot, while the
index stages and other flows go on. When the fill arrives the first packet
leaves, the second re-enters, false-matches G's record, finds F's record and
leaves, and so on in arrival order.

A packet that meets a fourth false match passes untracked and is not ordered
against its flow (see `Rows, stash and placement`_).

Pending installs
~~~~~~~~~~~~~~~~

An op reads both rows as it enters stage I1, and the index write of the
previous cycle, which the RAM read can not see, is patched into its copy of
the rows in every I1 cycle. Whether a write patches a bank is decided in the
cycle of the write, against the op that will be in I1 next (the op in I0 if
it moves on, else the op in I1), so the row compare is off I1's search. The
table sweep's writes take the same path. An op that shares a row with a new flow waiting
in I2 stays in I1 until that install has been written in the cache stage and
patched in. So two new flows never choose one slot, and the second of two
back-to-back packets of a new flow finds the first one's record. Stash slots
promised to new flows in I2 are not offered again. The cost is a wait of a
few cycles for a packet that shares a row with a new flow just ahead of it.

Table sweep
~~~~~~~~~~~

The table sweep frees the index entries of flows that have been idle for
longer than ``FLOW_TIMEOUT`` and gives their records back to the pool. We
keep the idle time on chip: a last-seen array of 24 bits per record
(``time[43:20]``, as in the record) is written for every tracked packet
that leaves the tracker. It is one 1R1W RAM of 1,048,576 words (24 Mbit),
8,192 in ``make pnr``. The lookup path never reads it.

The sweep walks the index one entry at a time, every row's left entries
and then its right entries, and takes one step every
``FLOW_SWEEP_INTERVAL`` cycles. It stops while the interval or
``FLOW_TIMEOUT`` is 0. A step works as follows:

1. Probe. The entry's row is read in a cycle in which I0 does not read the
   banks, so lookups always win the read port. An invalid entry ends the
   step.
2. Age. The last-seen time of the entry's record is read. The record counts
   as idle when ``now - last_seen`` is more than ``FLOW_TIMEOUT``, with the
   same wrap as the cache's check. A packet of the record that leaves after
   this read ends the step too.
3. Lock. A record that is already seen busy (see step 4), or a full free
   list, ends the step here. Otherwise the row is locked. A lookup of the
   row waits in I1 while the lock is up, as it waits for an install in I2. The sweep waits until no op of
   the row is in I2, at most 16 cycles, and gives up otherwise.
4. Check. The row is read again and the entry must not have changed since
   the probe. Then the record must not be cached (a valid way or an open
   miss with its tag), must have no write-back without its response, and
   must have seen no packet since step 2, else the sweep gives up.
5. Commit. In a cycle in which the op at the head of I2 can not write a
   row, the sweep writes the row back with the entry cleared, pushes the
   record into the free list and counts it in ``FLOW_SWEEP_FREED``. When a
   stash entry has this row as its left row (left bank) or its right row
   (right bank), it moves into the freed slot in the same write, and its
   stash slot is cleared in the same cycle.

A step that gives up leaves the entry alone, and the entry is tried again
on the next pass. A step takes the interval and about five cycles more, so
a pass over the 2,097,152 entries at the reset interval of 64 takes about
145 million cycles (0.36 s). A flow is freed within one pass after its
timeout, once the cache has let go of it. While the free list is full the
sweep gives up before the lock and frees nothing.

The lock keeps the sweep consistent with the lookups without a new path
into I1's search. An op that could name the record (an op of the row in
I1 or I2) either has left I2 before the row is read again, so any record
it took into the cache is seen in step 4, or waits in I1 and sees the
rewritten row through the patch of the previous index write. Installs and
displacements of the row can not be in I2 while the row is written, so
none of them writes back an old copy of the row over the freed entry, and
a displacement in C0 never meets an entry that the sweep freed.

The sweep asks the pending-write table for its record through a query port of
its own, beside the one that displacement uses, and looks the record up in
its own copy of the cache's tag rows (see `Context cache`_) and in the
open-miss bits. The row is read in the cycle after the sweep registers its
record and compared in the next, and both answers are registered, so the
check stays off C0 and the tag stage. A
write-back is reserved in the cycle in which the cache lets go of the
entry, so one of the two answers covers the record in every cycle.

For example, with ``FLOW_TIMEOUT`` 2 a flow whose last packet left at
``time[43:20]`` = 100 is idle from 103 on. If its cache entry is dirty the
aging sweep writes it back first. The table sweep then waits for the write
response and frees the entry on its next visit. A packet of the flow that
leaves the tracker before the commit keeps the entry, and one that is
looked up after it installs the flow again as a new flow.

Stash entries are not swept themselves. They leave the stash when a row
entry of theirs frees, and are swept from the row on a later pass.

Reset
~~~~~

After reset both banks are cleared one row per cycle, which takes 131,072
cycles (328 us), 1,024 in the ``make pnr`` build. The cache's tag rows have
no reset either, and they are written invalid one set per cycle at the same
time (1,024 cycles, 256 in the ``make pnr`` build and 64 in the tiny
testbench build, where the index has only four rows and the tag rows take
longer). ``index_ready`` stays low until both clears have ended, and it must
hold ingress closed. The stash, the cache's per-entry state (open-miss bits,
in-flight counts and the other ownership fields), the miss table, the pool,
its free list and the sweep are reset with the flops, and so is every
control flag, including the flags that are read only under a strobe (C1's
restart and fill flags, the stale and error bits of a fill, the C0 late
flags). So no lookup after a reset finds a way left valid, with an open
miss or owned from before the reset or from the RAM's power-up contents.
The last-seen array is not cleared. It is read only for records of valid
entries, and a record is cached from its install until its first packet
has written its time, so the sweep never frees on a stale word. DRAM contents are never
trusted after a reset, because a record is read only through a valid index
entry and every valid entry was set by an install after the reset. A flow
that resumes after a reset therefore starts from the root as a new flow.
The DRAM side must be reset with the block, or have answered every read
and write, before ingress opens (interface specification, section Reset).
A record read answered after a reset of the block alone is taken as the
fill of a miss that no longer exists, and a write burst cut by the reset
would be completed by the next write's beats.

Flow record
-----------

A record is two 256-bit beats, beat 0 holding bits [255:0]. The layout is
the packed ``flow_record_t`` of the flow package, lowest field first.

.. list-table:: Flow record (64 bytes)
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - UDP (0 for TCP)
   * - [1]
     - IPv6
   * - [17:2], [33:18]
     - destination port, source port, as numbers
   * - [161:34]
     - addresses. IPv4: source in [65:34], destination in [97:66], each a
       number with the address's first byte in its top bits, the rest
       zero. IPv6: a 128-bit keyed digest of both addresses
   * - [185:162]
     - last-seen time, ``time[43:20]`` (units of 2^20 ns)
   * - [217:186]
     - TCP expected sequence
   * - [219:218]
     - TCP state (0 none, 1 expected sequence valid)
   * - [221], [222], [223]
     - drop-flow, dropped range valid, carry written
   * - [231:224]
     - flow generation
   * - [263:232], [295:264]
     - dropped range end, dropped range start (``flow_range_t``)
   * - [510:296]
     - carry (``carry_t``, 215 bits at full size, 191 in ``make pnr``, which
       ends at bit 486)
   * - above
     - zero

The full IPv6 5-tuple (290 bits) does not fit beside the carry and the flow
state, so IPv6 addresses are compared through the digest. The digest is four
further hashes of the eight address words with the bases ``FLOW_SEED2 + 1``
to ``FLOW_SEED2 + 4``, 32 bits each. A false match then needs the same rows,
fingerprint, ports and 128-bit keyed digest.

Context cache
-------------

The cache holds 4,096 entries in 1,024 sets of four ways, indexed by record
bits [9:0] and tagged with the bits above. It is write-back. An entry is
split across these arrays:

.. list-table:: Context arrays
   :header-rows: 1

   * - Array
     - Kind
     - Fields
     - Read by
     - Written by
   * - Tag rows
     - 1R1W RAMs of one word per set, valid and tag (11 bits), one for each
       way and reader (16)
     - valid, tag
     - tag stage, carry read, aging sweep, table sweep (one copy each)
     - C0 allocation, aging sweep, clear after reset
   * - Entry state
     - flops
     - dirty, miss open, in-flight count (14 bits), last packet valid,
       drop-flow, dropped range valid, carry written, read error,
       generation, use mark
     - tag stage (by registered set), C1, side path
     - C0 and C1 a cycle late from registers, fills, side path
   * - Last packet
     - two 1R1W RAMs, 21 bits
     - packet ID of the flow's last packet
     - C1 (read in C0), release notice
     - C1
   * - Lookup array
     - 1R1W RAM, 252 bits
     - key, TCP state, expected sequence, last-seen time
     - C0 (for C1), eviction
     - C1
   * - Carry array
     - two 1R1W RAMs with the same writes
     - carry
     - carry read (first copy), write-back of an eviction or the aging
       sweep (second copy)
     - carry write, fill
   * - Range array
     - two 1R1W RAMs with the same writes
     - dropped range start and end
     - completion (first copy), write-back (second copy)
     - completion, fill

The carry and range arrays are kept twice. The side path reads one copy and
the write-backs read the other, so a dirty eviction never waits for a port.
With one copy an eviction needed both read ports in C0's cycle and lost it
to every carry request and completion. On the RTL with one copy
``flow_miss_rate`` measured 2.81 cycles a packet, and 2.40 with two. A fill
still writes both copies in its C0 cycle, so it waits out the side path's
carry and range writes.

The valid bits and tags of a set sit in one row of RAM, with no reset. Each
way of the row is a RAM of its own, and the four share the read address, so
a read returns the row of four ways and a write changes one way only. Each
of the four readers has its own copy of the row, and every copy takes the
same writes: C0 writes the valid bit and tag of its victim way, and the
aging sweep clears the way it frees. The two never write in the same cycle,
because the aging sweep only steps in a cycle with no op in I2. A read in
the cycle of a write returns the old row, so the write of the cycle before
is forwarded into every read.

A reader reads only when it has a request, and its set then comes from
reset registers or from an op that is valid. The tag stage reads for the
head op when its row is in no register, or for the tracked op behind it
(``next_valid`` of the index). The carry reader reads with a carry request
the tracker takes, the table sweep's reader from the cycle after its probe
until its step ends, and the aging sweep in every cycle at its own reset
pointer. Each reader's answer counts only in the cycle after such a read,
so no control flop takes a value from a row read at an unknown set or
before the clear wrote it. The same holds for C1's copy of the last-packet
array, which is read only for an op that has an entry (a hit, an install, a
fill or a replay). The link to the previous packet (``pred``) is zero
unless ``pred_valid`` is set, because an entry's last-packet word is not
written before its first packet.

The rest of the entry state, about 30 bits for each of the 4,096 entries,
stays in flops, because C1 and the side path update it by entry number in
the same cycle as other writers. The miss decision reads the dirty, miss
and in-flight bits of a set only through the tag stage register, which
takes them by a registered set number (see `Lookup pipeline`_).

No entry flop is written by an entry number that is decoded in the cycle of
the decision that produces it. C0 keeps the entry it takes, with its
allocation (miss or install) and fresh flags, in a late register, and the
flops take the miss bit, the dirty bit, the cleared flags and the generation
from that register a cycle later. C1 does the same with its ownership
write: the in-flight count, the dirty, last-packet, read-error and use
bits, and on a restart the flags and the new generation, reach the flops a
cycle after C1 from a register of the entry, the restart and the
generation. Every reader forwards the late writes:

* The tag stage forwards C0's late allocation into the row it reads by set
  number, because its own registers took the allocation in C0's cycle.
  C1's late write is applied to all three registers in the cycle the flops
  take it, like any other update.
* C0 never picks the entry of the late C1 write as a victim, nor takes it
  over, and neither does the aging sweep, because the head register does
  not yet count its packet.
* C1 forwards the late write into its reads of the in-flight count, the
  last-packet bit and the read-error bit, and the generation of a restart
  from either of the two cycles before.
* A release notice that meets the late write of its entry decrements the
  count in the same update.

A fill writes its generation and flags in C0's cycle from the fill queue
register, and C1 takes them for the fill's first lookup from the record
itself.

The last packet is read at one entry a cycle by C1 and at one by
release notices, so it sits in two copies of a 1R1W RAM that take the same
writes. C1's copy is read in C0 with the entry that goes into C1, and a write
from the cycle before is forwarded. A release notice reads its copy when it
arrives and compares the packet ID a cycle later, with the same forwarding, so
the last packet bit is cleared one cycle after the notice. C1 therefore
refuses a link to a packet whose notice arrives in its cycle or in the cycle
before.

Lookup pipeline
~~~~~~~~~~~~~~~

A descriptor runs through the hash stages, a skid buffer, I0 (index read),
I1 (candidates and placement), I2 (two slots waiting for the cache stage), C0
and C1. I1 moves on when an I2 slot is free, so the cache stage's decision
never reaches back into the index pipeline. C0 takes one op per cycle from
three lanes, in this priority:

1. A fill, when its record has arrived from DRAM, with the first packet
   parked on its miss. It writes the carry and range arrays and the entry
   state, and in C1 the packet is checked against the record from DRAM and
   the lookup array is written once, with the packet's update.
2. A replay of a later packet that joined the miss, after the fill.
3. The op in I2.

Every tag, miss and ownership decision is made in C0. For the op from I2 it
is made against the tag stage's register of the four ways of its set
(valid, tag, dirty, open miss and idle, meaning no packet in flight), so no
decision reads a RAM or an array of flops by a set number computed in the
same cycle. The tag stage works as follows:

1. In every cycle the tag rows are read at the set of the op behind the
   head in I2 (the op in I2's second slot, or the op that I1 is about to
   move on), as soon as the index has chosen its record.
2. In the next cycle the row comes out of the RAM, the row written in the
   cycle before is forwarded into it, and the dirty, miss and in-flight
   bits of the set are read from the entry flops by the registered set
   number.
3. The head register is loaded at the end of that cycle, with the updates
   of the cycle applied, when the op becomes the head. A second register
   keeps the last row read, so an op that waits behind the head keeps its
   row when the read port moves on.

The head register takes the set of a new head only from I2's second slot,
which is a register. When the head leaves while that slot is empty, or I2
is empty, the head register keeps the set it holds. The op that I1 hands on
in that cycle has its record chosen late in the cycle, after the candidate
search, so its set drives the read address of the tag rows but never the
load of the head register. Such an op starts C0 at once when it shares the
set of the op before it, as the packets of one flow do, and otherwise one
cycle later, from the row it read while in I1. Before this rule the same op
also started at once when its set was in the register behind the head or in
the row read in the cycle before, and those are the only cases that now
take one cycle more. The rates that the unit tests measure did not change
(1.88, 2.13 and 2.40 cycles a packet in ``flow_new_flows``,
``flow_new_flows_full`` and ``flow_miss_rate``).

Every register takes the updates that the flops and rows take at the same
edge (C1's late write, fills, drained misses, the aging sweep, release
notices and side-path flag writes), so it is exact in every cycle. C0's
allocation is the one exception: the registers take it at C0's edge and the
flops a cycle later, and the read by set number forwards it (see `Context
cache`_). An op
whose set is in no register, such as the first op after I2 ran empty, waits
a cycle. When the head's set changes while it waits, as a displacement
moves on to the next entry, the head takes the read port for its own set.
For example, two new flows of one set back to back see each other's
install, because the first one's allocation is applied to the register
that the second one uses. For the op from I2 the outcomes are:

.. list-table:: Cache stage outcomes
   :header-rows: 1

   * - Case
     - Outcome
   * - Candidate cached, no open miss
     - hit (``FLOW_HITS``), the lookup array is read for C1
   * - Candidate cached with an open miss
     - the packet is parked behind that miss (``FLOW_JOINS``)
   * - Candidate not cached
     - a way is taken, a miss entry is opened with its AXI read ID, and the
       packet is parked as the first of the miss (``FLOW_MISSES``)
   * - New flow
     - a way is taken and the record is installed without a DRAM read
       (``FLOW_NEW``), and the index is written
   * - Last candidate not cached, or new flow, while the buffer is
       overloaded
     - no way is taken and the packet leaves untracked (see `Overload`_)
   * - No way free, no miss entry, no parking slot or no free entry in the
       pending-write table
     - the op waits in I2 (``FLOW_SET_FULL`` once per op when no way is free)

A way is free when it is invalid, or idle (no packets in flight, no open
miss, and not held by the op in C1 or by C1's late write). Invalid ways
are taken first, then clean idle ones, then dirty idle ones. A dirty victim is read out of the three
arrays in C0 and written back from C1 (``FLOW_WRITEBACKS``).

C1 compares the stored key with the packet's. A mismatch sends the packet back
to the index. Otherwise C1 applies the TCP case table, writes the lookup
array, raises the in-flight count, takes the last packet as the packet's
predecessor, stores the packet as the new last packet and writes the packet
table. A matching record whose last-seen time is older than ``FLOW_TIMEOUT``
and that has nothing in flight restarts in place as a new flow, counted in
``FLOW_TIMEOUTS`` (a timeout of 0 turns this off). A record read with an error
response restarts the same way (see `DRAM errors`_). Last-seen times are 24
bits, so an idle time of more than 2^23 units (about 2.4 hours) wraps and
reads as recent.

A lookup array read in C0 takes the write that C1 makes in the same cycle
(same-index forwarding), so the second of two back-to-back packets of a flow
sees the first one's TCP update.

Misses
~~~~~~

Up to 32 misses are outstanding, one miss entry and AXI read ID each, and
DRAM may return them in any order. Parked packets sit in a 64-slot parking
RAM, linked per miss in arrival order. When a record arrives, the parking
RAM is read at the head of its miss's list on the way to C0, and the fill
waits for C0 with that first packet in a queue of two. A fill is taken from
the DRAM side only while the queue will have room for it a cycle later, so
the queue never refuses the RAM's data. The fill and its first packet then
take one C0 cycle together, so a miss costs two C0 cycles in all (the
lookup that opens it and the fill), and the C0 load at 148.8 Mpps with
every packet missing is 74%.

Filled misses drain one at a time: their other packets replay into C0 in
order, and a packet that reaches C0 while the miss is still open joins the
end of the list. The miss closes, and the way's miss bit clears, only when
the list is empty and no replay is on its way. A packet of the flow that
comes later therefore hits after every replay. The parking RAM has one read
port, which a replay takes ahead of a fill.

C0 writes a parked packet into the RAM in its own cycle, but the list
pointers (the list's head or the old tail's link, and the new tail) are
written in the next cycle, from a register of the miss and the slot,
because C0's decision arrives too late in the cycle for them (see
`Synthesis`_). The old tail's link is written whenever the list is not
empty, also when a pop takes that tail in the same cycle, so the write does
not wait on the pop. The link of a slot that leaves is never read. The slot
counts as taken from C0's cycle on, and a miss with a link still to be
written is not closed. A packet that joins a
filled miss whose list has just run empty therefore replays one cycle
later than before, and nothing else changes. A fill never comes for a miss
in the cycle after the miss was opened, because the read leaves at least a
cycle after its check state, and the tracker's checker asserts that every
fill finds its list linked.

A pop takes either the list of the miss at the head of the drain queue (a
replay) or the list of the fill, and the replay goes first. The miss at the
drain queue's head, with its entry, is kept in registers, loaded from the
slot behind it when the head drains, or from the fill that enters a queue
about to run empty. The head, tail and next link of both lists are read
side by side, so the pop's choice only picks one of the two answers and no
longer sets the addresses of the reads. The pop takes the same cycle as
before.

Write-backs
~~~~~~~~~~~

A dirty victim is written back through a 64-entry pending-write table, which
holds the record number of every write-back from its reservation in C0 to
its write response. The table has two entries for each of the 32 AXI write
IDs. A write-back takes an ID with nothing outstanding if there is one, and
otherwise an ID with one write outstanding. The two writes of one ID are
answered in the order they were issued, because AXI keeps the responses of
one ID in order, so a response frees the older entry of its ID. A lookup
that needs a write-back waits in I2 only while all 64 entries are taken, so
new flows that evict dirty records go on while responses are slow, up to 64
writes in flight.

A miss on a record that has an entry in the table waits for that entry's
response before its read is issued, because AXI does not order a read
behind a write. Only a miss on that exact record waits, and other misses and
new flows go on. For example, with responses 1,000 cycles late, a flow that
is evicted and comes back at once waits up to 1,000 cycles for its record,
while the new flows around it are installed at the rate the DRAM takes
writes. A displacement passes by a record that has an entry in the table
(see `Rows, stash and placement`_), so a record has at most one write-back
in flight.

The compare against the table is not made in C0's cycle, where the record
arrives late through the decision. A new miss spends the next cycle in a
check state, in which its registered record is compared with every entry and
the miss is marked as waiting, with the entry it waits for, or as ready to be
read. A write-back answered in the allocation cycle has left the table by
then, and one answered in the check cycle is not counted. The read of a miss
therefore leaves one cycle later than the allocation alone would allow, which
adds 2.5 ns to every miss. Throughput is unchanged, because the check takes
one miss a cycle.

A lookup that waits in I2 holds the lookups behind it, but fills, replays and
the whole side path go on, so a set whose ways are all in flight drains and
the waiting lookup then proceeds.

Overload
~~~~~~~~

While ``overload_active`` is set, a lookup that misses the cache on its last
candidate, or would install a new flow, sheds its lookup instead of opening
a DRAM read or taking a way. The index marks a result whose candidate is
not the last one with a fingerprint match left after the packet's rejects
(``more``, from a second pick tree beside the first). It leaves C1
in its turn with ``tracked`` and ``scan`` clear, ``overload`` set and
``overload_drop`` equal to ``fail_closed``, takes no way, no miss entry and
no index entry, and is counted in ``FLOW_OVERLOAD_FORWARD`` or
``FLOW_OVERLOAD_DROP``. This covers a found record that is not cached and
is the last candidate, and a new flow of any placement (row, stash or
displacement). Hits, joins of an open miss and misses on an earlier
candidate go on as usual, so a flow that is cached keeps being tracked.

A miss on an earlier candidate is not shed because the flow's own record
can be a later candidate. For example, flow F is cached with a 9 KB packet
in scan, and an idle record of flow X with F's fingerprint comes first in
F's rows. F's next packet misses on X's record, reads it, fails the key
compare, goes back to the index and hits F's entry, so it leaves behind the
packet in scan and takes F's drop-flow flag. Had it been shed on X's
record, it would have left unscanned ahead of that packet.

Per-flow order holds, because a flow with a packet that has not had its
release notice always holds its cache entry, so a packet that misses on its
last candidate has no earlier packet of its flow in flight. A packet that
the scan policy already left unscanned (``desc_scan`` clear) and that misses
while overloaded also leaves untracked, but with its own fate: ``overload`` stays clear and it is
counted in neither counter. A shed lookup frees its return slot.
For example, with ``fail_closed`` set, the first packet of a new TCP flow
that arrives while the buffer is past its threshold leaves with
``overload_drop`` set, and the flow's next packet after the overload ends
installs the flow as new.

The rule is applied once, when a lookup reaches C0 from the index. A lookup
whose record read is already open when the overload begins is never shed. It
stays parked on its miss and leaves tracked once DRAM answers, with its own
``scan`` flag and ``overload`` clear, whether the overload has ended by then
or not, and ``fail_closed`` makes no difference to it. A packet that joins
the open miss while the overload lasts is a join, not a shed lookup, so it
leaves the same way behind the first one. The fill may take as long as DRAM
takes to answer, and the parked packets hold their buffer cells meanwhile.
For example, with 32 misses open when a DRAM stall begins and the buffer
then passing its threshold, the lookups queued behind the misses are shed,
and the 32 parked packets and their joined packets leave tracked after the
stall.

Aging
~~~~~

A background sweep frees entries that have gone idle, so dirty records reach
DRAM without waiting for a lookup to need their way. Every 64 cycles
(``AGE_STEP_CYCLES``) it looks at the next entry, in a cycle with no op in
I2, no fill or replay and no side-path read, so it only uses array ports that
lookups leave free. Each entry has a used bit, set when the entry is
allocated or taken over and by every C1 update. An idle entry (valid, no open
miss, nothing in flight and not in C1) that is marked used is only unmarked.
The sweep reads the row of its entry from its own copy of the tag rows in
every cycle, and waits at least three cycles after a step, so the row of a
new entry is out before it is used.
An idle entry that is not marked is freed, and a dirty one is first read out
of the three arrays and written back like an eviction (``FLOW_WRITEBACKS``),
waiting for a free entry in the pending-write table. The conditions come
from registers, so the sweep adds nothing to the lookup decision.

A pass over the 4,096 entries takes 262,144 cycles (about 0.66 ms), so an
entry that sees no packet for two passes is freed, and one with a packet every
pass stays. The tiny testbench build (``MGD_FLOW_TINY``) steps every 4 cycles,
so its tests meet the sweep under traffic. Freed entries are counted in
``FLOW_AGED``. At 148.8 Mpps a packet takes at most two reads and two writes
of each array, which leaves about a quarter of the cycles for the sweep, far
more than its one step in 64.

DRAM errors
~~~~~~~~~~~

A read or write answered with anything but ``OKAY`` is never retried. The
tracker keeps running and counts it, because the record it concerns is one
flow's state and the flow can go on without it.

A record read with an error on either beat is not trusted. Its fill still
takes the way and closes the miss in the usual order, but it clears
drop-flow, the dropped range and the carry-written bit and marks the entry.
The first packet replayed on a marked entry claims it without a key compare
and restarts the flow in place as a new flow, as a timeout does: TCP state
none, no carry, a new generation and no link. The packets that joined the
miss follow it as hits. The read is counted in ``FLOW_READ_ERRORS``. For
example, a TCP flow that misses with three packets back to back, whose
record comes back with ``SLVERR``, sees the first packet as a first packet
(case init, no carry-in) and the next two in order behind it.

A write-back answered with an error is counted in ``FLOW_WRITE_ERRORS``. Its
entry has already been given to another record, so the tracker cannot keep
the data, and DRAM may still hold the flow's state from before the write. We
therefore keep a stale bit for every record in a RAM of 1,048,576 bits
(8,192 in ``make pnr``) beside the pending-write table. Every write response
writes the bit of its record: an error sets it and ``OKAY`` clears it. A miss
reads the bit when its read address is issued. A miss on a record with a
write-back in flight already waits for that response (see `Write-backs`_),
so the bit is settled by then, and a response in the cycle just before the
read is forwarded to it.

A miss on a record whose bit is set is filled as untrusted, exactly as after
a read error: the first packet restarts the flow in place as a new flow and
the packets that joined the miss follow it. The fill is counted in
``FLOW_STALE_RESTART`` and not in ``FLOW_READ_ERRORS``. A stale record that
is also read with an error counts as a read error only. For example, a TCP
flow whose dirty record is evicted, written back with ``SLVERR`` and then
missed with two segments sees the first as a first packet (case init, no
carry-in) and the second in order, with the carry of the first. The bit
stays set until a later write-back of the record is answered ``OKAY``.

The bits have no reset. A record reaches DRAM only through a write-back,
because a new flow is installed dirty, so every record that can miss after
the index clear has had its bit written since.

Lookup results
--------------

Only a packet that will be scanned (``desc_scan``) changes its flow's TCP
state and, later, its carry. Unscanned packets (dropped or forwarded by the
overload policy, or without an image) still get a flow, a link and a
completion, so they keep per-flow order and drop-flow. Frames with a MAC
error and frames of other classes are not tracked, because their descriptors
have class ``CLASS_MAC_ERROR`` or another class that is not TCP or UDP.

.. list-table:: TCP case table (scanned TCP packets)
   :header-rows: 1

   * - Case
     - ``tcp_case``
     - Carry-in
     - Carry-out
     - Expected sequence
     - Counter
   * - SYN, or TCP state 0 (new flow)
     - ``TCP_CASE_INIT``
     - no
     - yes
     - seq + length (+1 for SYN)
     - ``FLOW_TCP_INIT``
   * - In order (seq = expected)
     - ``TCP_CASE_IN_ORDER``
     - yes
     - yes
     - seq + length
     - ``FLOW_TCP_IN_ORDER``
   * - Gap (seq after expected)
     - ``TCP_CASE_GAP``
     - no
     - yes
     - seq + length
     - ``FLOW_TCP_GAP``
   * - Overlap past expected (seq before, seq + length after)
     - ``TCP_CASE_OVERLAP``
     - no
     - yes
     - seq + length
     - ``FLOW_TCP_OVERLAP``
   * - Wholly old (seq + length at or before expected)
     - ``TCP_CASE_RETRANSMIT``
     - no
     - no
     - unchanged
     - ``FLOW_TCP_RETRANSMIT``

Sequence compares are modulo 2^32. UDP packets and unscanned packets get
``TCP_CASE_NONE`` and neither carry-in nor carry-out. A SYN and a new flow
give no carry-in, so the engine starts with no valid carry bytes. A carry-in
is still checked against its tags by the engine.

Side path
---------

Carry reads, carry writes, completions and release notices each have their
own short pipeline, and none waits for a lookup or for another. Each finds
its entry through its own copy of the packet table (8,192 entries of entry,
generation, TCP flag, sequence and length, written by C1), except the carry
read, which compares the flow handle with the tags of its set. The carry
read's copy of the tag rows is read at the request's set in the cycle the
request is taken, so the compare sees the row as it stands a cycle later,
as a read of flops would. An entry with
packets in flight is never evicted, so the entry a packet was given stays its
entry until its release notice.

* Carry read: the carry array entry, with ``valid`` cleared when no carry
  has been written since the flow started. A carry write in the same cycle
  is forwarded.
* Carry write: the per-slice holding register is written into the carry
  array, and ``carry_ack`` follows two cycles later.
* Release notice: the in-flight count drops by one at once, and a cycle
  later the last packet is cleared if it names this packet. A lookup in C1
  in either cycle gets no link to it.
* Completion, for a packet whose generation matches the entry's. The
  packet table and the entry's range are read in the first two cycles, the
  decision below is made in the third, and the flags and the range are
  written in the fourth:

  1. If drop-flow is set, ``result.drop_flow`` is set.
  2. If the packet is TCP with a payload and ``[seq, seq + length)``
     overlaps the dropped range, ``result.drop_range`` is set.
  3. A drop-flow verdict sets drop-flow.
  4. A TCP packet with a payload and a drop or drop-flow verdict adds its
     own range to the dropped range (see `Dropped range`_). Packets with
     ``dropped`` set (MAC error, class, overload) record nothing, so the
     sender's good resend is not dropped.

  A completion with a stale generation changes nothing and is counted in
  ``FLOW_STALE_GEN``. It cannot happen, because a record with packets in
  flight is never displaced or restarted. The flags and the range written
  by the completion just ahead are forwarded into the decision, and so is
  the range written by the one before it, which the range array read missed.

Drop-flow is also handed down the link chain by the release scheduler, so a
packet that completed before the flag was set is still dropped if its
predecessor carried the flag. ``FLOW_DROP_FLOW`` counts the packets that the
flag turns into drops here, and ``FLOW_DROP_RETRANSMIT`` those that the
dropped range turns into drops. A packet whose own scan verdict is already a
drop (counted under its verdict) or that was dropped before the scan is
counted in neither, so every dropped packet is counted once. A packet that
both the drop-flow flag and the dropped range drop counts in
``FLOW_DROP_FLOW`` only. For example, a resend that overlaps the dropped
range and whose own scan also says drop counts in the drop verdicts and not
in ``FLOW_DROP_RETRANSMIT``. A packet that the scan policy forwards
unscanned at arrival is not dropped before the scan in this sense. Its
forward is counted (counter 25 or 27) only when release sends it to egress,
so when the flag or the range drops it, it counts in ``FLOW_DROP_FLOW`` or
``FLOW_DROP_RETRANSMIT`` alone.

Dropped range
~~~~~~~~~~~~~

A flow keeps one dropped range ``[start, end)``, two sequence numbers with
``end`` the first sequence number after the range. Every segment that the
flow dropped for its verdict lies inside it. A TCP receiver acknowledges
cumulatively, so once a segment is dropped the receiver's acknowledge point
stays at or before its start, and the sender may resend anything from there
on. The range therefore grows to the hull of every dropped segment rather
than keeping the latest one.

A dropped segment ``N = [S, S + L)`` with ``L > 0`` is added as follows. All
arithmetic is modulo 2^32, and ``x`` is earlier than ``y`` when bit 31 of
``x - y`` is set.

* With no valid range, the range becomes ``N``.
* Otherwise the range becomes the hull of ``[a, b)`` and ``N``: the start
  is ``S`` if ``S`` is earlier than ``a``, else ``a``, and the end is
  ``S + L`` if ``b`` is earlier than ``S + L``, else ``b``.
* If bit 31 of ``end - start`` of that hull is set (a hull of 2^31 bytes or
  more), the range becomes ``N`` alone. A sender that follows TCP keeps its
  window below 2^31 bytes, so this only happens to a flow that does not.

A packet ``[S, S + L)`` with ``L > 0`` overlaps the valid range ``[a, b)``
when ``S - a < b - a`` or ``a - S < L``.

For example, with one signature ``DROPPKT`` (action drop) and a TCP flow
whose sequence starts at ``s``:

.. list-table::
   :header-rows: 1

   * - Segment
     - Payload
     - Result
     - Dropped range after it
   * - P0 at ``s``
     - ``......DRO``
     - forwarded
     - none
   * - P1 at ``s + 9``
     - ``PPKT......``
     - in order, matches with the carry, dropped
     - ``[s + 9, s + 19)``
   * - P2 at ``s + 19``
     - ``..........DROPPKT.....``
     - dropped
     - ``[s + 9, s + 41)``
   * - P1 resent at ``s + 9``
     - ``PPKT......``
     - wholly old, scanned without carry and matches nothing, but overlaps
       the range, so dropped
     - ``[s + 9, s + 41)``

The range sits in the range array of the context cache and in bits
[295:232] of the record. Two 32-bit operations in a row after the array read
do not fit the cycle, so the completion compares the range read with the
packet in parallel, once for every choice it may make, and only selects
among the results afterwards. The packet's end ``S + L`` is summed a stage
earlier, and the new range is put together from registers in the cycle of
the write, so only the choice of each end is registered behind the
compares.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two packets of one flow back to back on a hit
     - the second reads the first's TCP update by forwarding and links
       behind it
   * - Packets of a flow while its miss is open
     - join the miss and replay after the fill, in arrival order
   * - Packet that reaches C0 while the miss drains
     - joins the end of the list and replays after the others
   * - Two back-to-back packets of one new flow
     - the second waits in I1 for the first's install, then hits its record
   * - Two new flows on one row
     - the second waits in I1 for the first's install and takes another slot
   * - Lookup and release notice on one entry in one cycle, or the notice a
       cycle ahead of the lookup
     - both apply to the in-flight count, and the lookup gets no link to the
       released packet
   * - Completion and eviction of one entry
     - cannot meet, because the entry has packets in flight until the
       release notice
   * - Miss on a record with an unanswered write-back
     - waits for the write response, then reads
   * - Displacement of a record with packets in flight, an open miss or an
       unanswered write-back
     - never happens, the next entry is tried
   * - New flow on a set with every way in flight
     - waits in I2. Carry reads, carry writes, completions and release
       notices keep flowing, so the set drains
   * - Fill and carry write or completion range write in one cycle
     - the side write goes first, the fill waits a cycle
   * - Eviction and carry read or completion range read in one cycle
     - the side read goes first, the eviction waits a cycle

Counters
--------

The number after each name is its index in the counter bank of the register
map. ``count_pulse`` sets one bit for one cycle per event, and no counter
gets two events in one cycle.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - ``FLOW_LOOKUPS`` (40)
     - TCP and UDP descriptors that left the tracker, whether they left
       tracked, passed untracked or were shed at the tracker's head
   * - ``FLOW_HITS`` (41)
     - packets that left tracked on a record found in the cache without a
       DRAM read. Each packet counts once, when it leaves C1, so a false
       match or a lookup held behind a returning one is not counted until it
       comes back and hits. A packet that joined or opened a miss is never
       counted, even when it goes back to the index after its replay
   * - ``FLOW_MISSES`` (42)
     - record reads for lookups
   * - ``FLOW_JOINS`` (43)
     - lookups that joined an open miss
   * - ``FLOW_FALSE_MATCHES`` (44)
     - candidates whose key differed from the packet's
   * - ``FLOW_NEW`` (45)
     - new flows installed, displacements included
   * - ``FLOW_COLLISIONS`` (33)
     - flows displaced, and packets passed untracked for want of a record
       or after a fourth false match
   * - ``FLOW_TIMEOUTS`` (46)
     - records restarted because they were older than ``FLOW_TIMEOUT``
   * - ``FLOW_STASHED`` (47)
     - new flows placed in the stash
   * - ``FLOW_SET_FULL`` (48)
     - lookups that waited because no way of their set was free
   * - ``FLOW_WRITEBACKS`` (49)
     - dirty records written back, by evictions and by the aging sweep
   * - ``FLOW_SWEEP_FREED`` (50)
     - index entries freed by the table sweep, each giving its record back
       to the pool
   * - ``FLOW_TCP_INIT`` (51), ``FLOW_TCP_IN_ORDER`` (52), ``FLOW_TCP_GAP``
       (34), ``FLOW_TCP_OVERLAP`` (36), ``FLOW_TCP_RETRANSMIT`` (35)
     - scanned TCP packets per case of the TCP table
   * - ``FLOW_DROP_FLOW`` (38)
     - completions turned into drops by the drop-flow flag
   * - ``FLOW_DROP_RETRANSMIT`` (37)
     - completions turned into drops by the dropped range
   * - ``FLOW_STALE_GEN`` (53)
     - completions with a stale generation (zero in a correct design)
   * - ``FLOW_READ_ERRORS`` (56)
     - records read with an error response, each restarted as a new flow
   * - ``FLOW_WRITE_ERRORS`` (57)
     - record write-backs answered with an error response
   * - ``FLOW_AGED`` (58)
     - idle entries freed by the aging sweep
   * - ``FLOW_OVERLOAD_FORWARD`` (59), ``FLOW_OVERLOAD_DROP`` (60)
     - lookups that missed the cache while the buffer was past its threshold
       and took the overload policy, forwarded unscanned or dropped
   * - ``FLOW_STALE_RESTART`` (61)
     - misses on a record whose last write-back was answered with an error,
       each restarted as a new flow

Not built and known limits
--------------------------

These parts of the plan are not in the RTL yet:

* A prefetch of the record after the headers. The parser's descriptor comes
  after the last beat, so the lookup starts there.

These limits of the built design are known:

* The table sweep frees at most one entry every ``FLOW_SWEEP_INTERVAL``
  cycles and nothing while its 128-entry free list is full. After many
  flows go idle at once, new flows can still find the pool empty and
  displace an idle flow before the sweep has reached it.
* An idle flow in the stash is freed only after it has moved to a row, so
  one whose rows never free an entry stays until it is displaced.
* A sweep lock holds a lookup of the locked row in I1, and every lookup
  behind it, while the sweep waits for the row's ops to leave I2 (at most
  16 cycles) and then for a cycle in which the op at the head of I2 is not
  an install, which has no bound of its own while that install waits for a
  way.
* The sweep frees only records that the cache has let go of, so an idle
  flow whose entry the aging sweep does not reach stays in the index.
* Only bits [23:0] of ``FLOW_TIMEOUT`` are used, as in the cache.
* The sweep's check that no packet has seen the record since its time was
  read has not been reached in a test, because a packet that passes I1
  before the lock also makes the record cached, which the check sees first.
* A lookup that waits in I2 holds every lookup behind it, of any flow, until
  its way, miss entry, parking slot or pending-write entry frees.
* A packet can reject at most three candidates. A fourth false match lets
  the packet pass untracked (without carry or flow state), unordered against
  its flow.
* The return slots keep their rows, fingerprints, flags and the age matrix
  in about 8,400 flops at full size, and the lookups in a 64-entry RAM. They
  have not been synthesized yet (see `Synthesis`_).
* The per-entry state other than valid and tag stays in flops (dirty, open
  miss, in-flight count, flags, generation and use mark), about 120,000 of
  them at full size, which C0 and C1 write a cycle late from registers. The
  generation is among them, not in the tag row RAM with valid and tag,
  because C1's restart of a timed-out or untrusted flow changes it and the
  row RAM takes writes from C0 and the aging sweep only.
* A fill writes the carry and range arrays in its C0 cycle, so it waits out
  every carry write and completion write of the side path.
* The dropped range is one interval. When the hull of a flow's dropped
  segments would reach 2^31 bytes, the range restarts at the last drop, so
  the resend of an earlier dropped segment is forwarded.
* New flows that evict dirty records are paced by the DRAM's write
  responses once 64 write-backs are in flight. With responses up to 1,000
  cycles late this is far slower than line rate for minimum-size packets
  (see `Tests`_).

Synthesis
---------

The tracker is synthesized alone at full size by ``make synth`` (run
``flow_tracker``), against the ASAP7 slow corner at 2,500 ps. A run misses the
clock when its estimated slack is negative. The last row is the tracker as
built, with the tag stage's head register loaded from registers only and
the parking links written a cycle after C0. The three rows before it are
the tracker with the 64 return slots, the admission credit and the cache's
two-cycle miss, and the rows before those are of the RTL before the return
slots were merged.

.. list-table:: Synthesis of ``mgd_flow_tracker``, full size (``make synth``)
   :header-rows: 1

   * - RTL
     - Cells
     - Registers
     - Slack, estimate (ps)
     - Slack, ideal clocks (ps)
     - Run time (s)
   * - before the last-packet RAMs, run again
     - 1,690,369
     - 313,637
     - -783
     - -930
     - 820
   * - last-packet RAMs, C0 against the flops
     - 1,244,497
     - 203,514
     - -907
     - -930
     - 432
   * - tag stage with in-flight counts, candidate tree
     - 1,250,606
     - 203,632
     - 7
     - -289
     - 443
   * - tag stage with idle bits
     - 1,241,657
     - 203,584
     - 7
     - -240
     - 376
   * - return slots, hold decided in C1
     - 1,274,269
     - 203,944
     - -165
     - -242
     - 459
   * - hold decided in C0
     - 1,256,887
     - 203,945
     - -114
     - -394
     - 453
   * - hold decided for both outcomes of C1
     - 1,268,964
     - 204,699
     - 10
     - -349
     - 1,347
   * - table sweep, patch select registered with the write (without the
       cache changes of the row above)
     - 1,323,770
     - 207,004
     - 2
     - -223
     - 1,167
   * - both rows above, late C0 writes, pending-write table (without the
       last sweep change)
     - 1,344,955
     - 207,772
     - 8
     - -270
     - 1,058
   * - table sweep, a sweep step ends before the lock on a busy record
       (without the cache changes)
     - 1,315,705
     - 207,004
     - 28
     - -400
     - 428
   * - both changes above, entry state in flops
     - 1,354,405
     - 207,772
     - -83
     - -98
     - 364
   * - tags and valid bits in the row RAM read a cycle ahead, C0 against
       registers only (before the split into modules)
     - 1,009,598
     - 162,904
     - +37
     - -482
     - 927 (stopped while writing the path reports)
   * - the same, split into modules, displacement row read ahead
     - 1,008,961
     - 162,904
     - +30
     - -276
     - 498
   * - one RAM per way of the tag rows
     - 1,025,878
     - 162,874
     - -0.3
     - -331
     - 393
   * - write address of the tag rows picked by the op in I2
     - 1,019,007
     - 162,874
     - +11
     - -177
     - 412
   * - DRAM addresses held per write-back and per miss
     - 1,029,323
     - 164,416
     - +53
     - -169
     - 422
   * - fill with its first lookup, C0 and C1 write the entry flops a cycle
       late, write-back copies of the carry and range arrays
     - 1,000,991
     - 167,530
     - +10
     - -75
     - 935
   * - sequence end summed before C1, range forward compared a stage early,
       table base registered
     - 991,544
     - 167,635
     - +31
     - -294
     - 611
   * - the same with the 64 return slots, their age matrix and the
       admission credit
     - 1,048,188
     - 172,857
     - +50
     - -91
     - 305
   * - the same with the miss check cycle (commit d1e4b50)
     - 1,026,873
     - 172,857
     - +8
     - -209
     - 373
   * - head register loaded from I2's second slot only, parking links
       written a cycle after C0 (commit 866c385)
     - 1,030,719
     - 172,869
     - +39
     - -141
     - 412
   * - as built: the old tail's link written whatever the pop (commit
       c07542e)
     - 1,028,439
     - 172,869
     - +11
     - -255
     - 355

All rows were measured on the same machine with the same tools. The last
three ran while the machine was loaded far past its cores, so their run
times are not comparable with the others. The runs of the second and the
last of them peaked at about 3.6 GB. The run of
the first RTL recorded earlier (estimate 76 ps, ideal -661 ps) was not
reproduced, and the estimate of one netlist moves by a few hundred ps between
runs of nearly the same RTL, so the ideal figure and the path list are the
better guide. Even the ideal figure moves: the RTL of the row "hold decided
in C0", run again with the same script on the loaded machine, gave an
estimate of +14 ps and -568 ps with ideal clocks, against -114 ps and -394
ps in the table.

The last packet of each entry (86,016 bits) sits in two 1R1W RAMs instead of
flops. C0 captures the generation and flags of all four ways of the set
before the victim is known, and C1 picks the victim's way. For an op of the
index lane the set comes from the tag stage's register, which holds the
op's own set whenever C0 takes it as a hit or an install (the cache's
checker asserts this), so the capture does not wait for the displaced
record. The stash write is
registered in the index, the carry-written bit is read beside the tag
compare, a completion's flags are read a stage early with forwarding, the
packet table takes the generation from the captured ways, and the hash seeds
are registered. No timing exception is used.

With the RAMs in place every failing path ran from the op in I2 (or from
I1's search) through the read of the entry flops by set number, the tag
compare and C0's outcome into the parking lists, the write-back slots and the
index's I2 registers. The tag stage (see `Lookup pipeline`_) moved that read
into the cycle before, and the candidate tree shortened I1's search, which
brought the estimate from -907 ps to a pass. The worst paths now start at
I1's search and end in the tag stage copy of the op behind the head: the
search picks the record, whose set then selects one of 1,024 sets of entry
flops. Copying an idle bit per way instead of the in-flight count took the
adder off that path and gave the row with idle bits.

The run before the return slots met the clock by the estimate, and 38 of
the 200 endpoints it listed missed with ideal clocks. With the return slots
(see `Order through false matches`_) the estimate misses by 165 ps, on the
same path from I1 to the tag stage copy (``u_cache.way_idle_q``), and all
200 listed endpoints miss with ideal clocks. Of these, 152 start at the I2
result registers and end in the entry flops (generation, tags and flags), 43
start at I1's patch of the previous index write
(``u_index.last_write_valid_q``), whose row compare selects which copy of
the rows the search sees, and 4 start at C1's op register and end in the
lookup array's write data (worst -53 ps). The last 4 pass through the new
hold decision, because the compare against the return slots now gates C1's
update. The other paths were not changed, and we have not checked how much
of their move is the run-to-run spread.

Deciding the hold in C0 took it off C1's update, but the slot that C1 takes
in the same cycle depends on C1's key compare, so the compare ran on into
the hold register. That run missed by 114 ps, and with ideal clocks by 394
ps (``u_index.i1_op_q`` to ``u_cache.way_idle_q``), with 179 of the 200
listed endpoints missing, 69 of them from C1's op register. It was run with
the hold written as a function, which a later commit turned into a
combinational block with the same logic.

C0 now decides the hold for both ways the op in C1 can end, and C1 picks
one with the registered outcome of the op ahead (see `Order through false
matches`_). That run met the clock by the estimate (+10 ps), and with ideal
clocks 60 of the 200 listed endpoints missed (worst -349 ps). 56 of them ran
from I1's patch of the previous index write (``u_index.last_write_row_q``)
through the candidate search into the tag stage copy, 2 from the side
path's completion stage (``u_side.packet_2_q``) into the result and counter
registers (-21 ps), and 2 from C1's op register into the lookup array's
write data (-4 ps). No path from C1's op register into the hold register and
none from the I2 results into the entry flops was among them.

The run with the table sweep and I1's patch select decided in the cycle of
the index write (see `Pending installs`_), without the cache changes, met
the clock by the estimate (+2 ps, ``u_index.i1_first_q`` to
``u_cache.way_idle_q``), and with ideal clocks 52 of the 200 listed
endpoints missed, worst -223 ps. All 52 started at the registered patch
select (``u_index.patch_q``), which steers the copy of the rows into I1's
search, and ended in the tag stage copy of the op behind the head. No
listed path passed through the sweep. The last-seen array adds a macro of
1,048,576 by 24 bits. That run took 3.8 GB at its peak on a loaded machine.

For the last row the generation, flags, last-packet bit and use mark of an
entry taken in C0 are written a cycle late from registers, and C0 only
writes the valid, miss, dirty and tag bits at once, which the tag stage
copy must see. The late write is forwarded into the C1 capture, and the
aging sweep passes the entry by in that cycle. The estimate meets the clock
(+8 ps). With ideal clocks 60 of the 200 listed endpoints miss, 55 of them
from the registered patch select through the candidate search and the read
of the entry flops by set number into the tag stage copy of the op behind
the head (worst -270 ps at ``u_cache.way_idle_q``), and 5 from the write
queue's head into the DRAM write address (``u_dram.aw_address_q``, worst -12
ps), which now selects the record among 64 pending-write entries. The RAM
bits total 101,053,696. To close the first group, the copy of the op behind
the head should be taken from I2's second slot only, so the search no
longer feeds it. The second group would go if the write queue kept the
record number beside the entry. Neither is built, and no timing exception
is used.

A later change of the sweep alone, measured without the cache changes,
ends a sweep step before the row lock when the record is busy. It meets
the clock by the estimate (+28 ps), but with ideal clocks all 200 listed
endpoints miss, worst -400 ps: 52 start at ``u_index.i1_op_q`` and end in
the tag stage copy, and 148 start at C1's entry register
(``u_cache.c1_entry_q``) and end in the entry flops (mostly the
generations). No listed path passes through the sweep. The change moves no
path we know of, so we take the gap to the sweep's first run as the
run-to-run spread noted above and have not checked it further. The merged
design of both changes (the last row of the table) misses by the estimate,
-83 ps, from I1's first flag (``u_index.i1_first_q``) through the candidate
search into the tag stage copy (``u_cache.way_idle_q``), and by 98 ps with
ideal clocks. It was run once, so how much of the gap to the two changes is
the run-to-run spread is not known.

With the valid bits and tags in the tag rows (see `Context cache`_) the
registers drop from 207,772 to 162,904 and the cells from 1,354,405 to
1,009,598. The RAM bits grow by the four copies of the tag rows, 4 x 45,056
bits. That run meets the clock by the estimate (+37 ps). Its latest path
runs from the side path's completion stage (``u_side.packet_2_q``) through
the sequence adders into a counter register, and the next ones from the
aging sweep's entry register into the carry array's read address (+44 ps)
and from the op in I2 through C0's decision into the tag stage's head
register (+51 ps). I1's search no longer reaches the tag stage through a
read of flops by set number. It only drives the read address of the tag
rows and three set compares. With ideal clocks the worst slack is -482 ps.
The machine ran out of memory while the run wrote its path reports, so the
path behind that figure was not reported, and a second run was stopped the
same way before it had results.

In the first two runs of the tag rows each copy was one RAM of 44 bits a
set, and a write replaced the whole row from the tag stage register or the
aging sweep's row. The RTL now keeps one RAM per way, so a write changes
one way (see `Context cache`_). With whole rows the cache proof of ``make
formal`` did not finish in 1,800 s, and with one RAM per way it passes in
80 s (``dv/formal/run.sh cache``).

The run of the RTL split into modules (the last row) meets the clock by the
estimate (+30 ps) on the path from the op in I2 through C0's decision into
the tag stage's head register (``u_cache.u_tags.head_q``). With ideal
clocks 142 of the 200 listed endpoints miss, worst -276 ps:

* 104 in the DRAM side: 82 from the write response port (``dram_bid``)
  into the miss wait registers (``u_dram.miss_wait_entry_q``, worst
  -276 ps), 13 from the write queue's head (``u_dram.head_q``) through the
  record's address adder into ``u_dram.aw_address_q`` (-253 ps) and 9 from
  ``u_dram.miss_state_q``.
* 25 from C1's entry register (``u_cache.u_c1.c1_entry_q``) through the
  lookup array's forwarding, the key compare and the TCP case into the
  lookup array's write data (worst -78 ps).
* 11 from the displacement's registered victim (``u_cache.displace_record_q``)
  through C0's decision into the head register and the register behind it
  (worst -141 ps).
* 2 from the side path's completion stage (``u_side.packet_2_q``).

No listed path starts in I1 or passes a read of flops by a set number.

The run with one RAM per way misses the estimate by 0.3 ps, on the side
path's completion stage into a counter register (``u_side.packet_2_q`` to
``count_pulse[37]``), which the cache does not touch. The next paths run
from the op in I2 through C0's decision into the head register (+79 ps).
With ideal clocks only 17 of the 200 listed endpoints miss, all from the
aging sweep's entry register (``u_cache.u_age.age_entry_q``) into the tag
rows' write address and the register that forwards the last write (worst
-331 ps): the sweep's decision to free reads the entry's bits from the
entry flops by its entry number and then chose the write address. The
DRAM side's paths of the run before are not among them, although its RTL
did not change between the two runs. We have not checked why. The write address is now picked by
whether an op is in I2, since C0 writes only then and the aging sweep only
otherwise.

The run before the last row met the clock by the estimate
(+11 ps), on the path from the displacement's registered victim through
C0's decision into the head register. With ideal clocks all 200 listed
endpoints miss, worst -177 ps, so more may miss beyond the list:

* 16 in the DRAM side, from the write queue's head and the miss states
  through the record's address adders into ``u_dram.aw_address_q`` and
  ``u_dram.ar_address_q`` (worst -177 ps).
* 78 from the DRAM side's fill register (``u_dram.fill_miss_q``) through
  the fill's entry decode into the entry flops (drop-flow, range and
  carry flags, generation, worst -52 ps).
* 103 from C1's entry register (``u_cache.u_c1.c1_entry_q``) into the
  entry flops (worst -39 ps), and 2 from the op in I2 through C0's
  decision into the head register (-51 ps).
* 1 from the side path's completion stage into a counter register
  (-33 ps).

The aging sweep's paths of the run before are gone. The remaining cache
paths end in the per-entry flops, whose write enables are decoded from
entry numbers that arrive late in the cycle (the fill's entry and C1's
entry). No timing exception is used.

The DRAM side's 16 paths went through ``record_address``, the adder that
turns a record number into its byte address (``table_base`` plus 64 bytes
a record), on the way from the write queue or the miss select into the
AXI address registers. We now keep the byte address of each write-back
and of each miss in its own register, and the address registers load
through muxes only:

.. list-table::
   :header-rows: 1

   * - Register
     - Written
     - Read by
   * - ``write_address_q`` (one per write queue slot)
     - the cycle after the reservation, from ``reserve_record_q``
     - ``aw_address_q``, at the queue slot of the next write
   * - ``miss_address_q`` (one per miss)
     - the cycle after the allocation, from ``alloc_record_q``
     - ``ar_address_q``, at the selected miss

The write address is in time because a write-back's data arrives at least
a cycle after its reservation (C1 sends it the cycle after C0 reserves),
and the write address register loads an entry only once its data is
queued. The DRAM checker asserts that ordering. A miss can be selected for
its read in the cycle after its allocation, before its register is
written, so the sum computed in that cycle is forwarded to
``ar_address_q``. That adder starts at flops, beside the miss select. The
DRAM checker also asserts that every issued address equals ``table_base``
plus 64 times the record, with the record taken in reservation order for
writes and by read ID for misses. Note that the address is now computed
from ``table_base`` when the record enters the queue or the miss table,
not when it is issued.

With these registers (the last row) the estimate meets the clock by
+53 ps, on the path from I2's result (``u_index.i2_result_q``) through
C0's decision into the tag stage's head register
(``u_cache.u_tags.head_q``). With ideal clocks all 200 listed endpoints
miss, worst -169 ps, and every one runs from C1's entry register
(``u_cache.u_c1.c1_entry_q``) into the entry flops (107 generation, 33
drop-flow, 32 range-valid and 28 carry bits, the last at -76 ps). No
DRAM side endpoint is listed, so its paths are better than -76 ps. The
fill register's paths (-52 ps in the run before) and I2's paths into the
head register with ideal clocks are not listed either. C1's paths got
worse by 130 ps although neither C1 nor the entry flops changed. We take
it as the run-to-run spread noted above and have not checked it further.

The last two rows are the cache changes of this release (see `Context
cache`_ and `Misses`_). With C0's and C1's entry writes registered, no path
from C1's entry register into the entry flops is listed any more. The first
of the two runs met by the estimate (+10 ps) and missed by 75 ps with ideal
clocks on 72 endpoints, 63 of them from C1's op register through the TCP
case table into the lookup array's write data. Summing the sequence end on
the way into C1 and picking a fill's write data from registers removed
those, and the side path's range forward, the age sweep's write-back record
and the table base were moved off their paths too. The last run meets by
the estimate (+31 ps), but with ideal clocks 197 endpoints miss, all from
I2's result register through C0's miss decision and the compare with the
pending write-backs into the DRAM side's miss table (worst -294 ps at
``u_dram.miss_wait_entry_q``). That RTL did not change between the two runs,
and the first did not list it. The run of the tracker as built, with the
return slots, meets by the estimate (+50 ps) and misses by 91 ps with ideal
clocks on 43 endpoints, all in the tag stage's head register
(``u_cache.u_tags.head_q``) and all from I1's op register
(``u_index.i1_op_q``), through the choice of the set that the tag stage
reads a cycle ahead. The miss table's path is not listed in that run, and
no endpoint of the return slots is.

The last three rows come from three runs made one after another on two
threads of a loaded machine, with the same scripts. On the RTL before the
change (commit d1e4b50, which adds the miss check cycle) all 200 listed
endpoints miss with ideal clocks. The two worst run from the side path's
forwarded range (``u_side.range_forward_q``) into a counter pulse and the
side path's result (-209 and -155 ps). Then come 56 endpoints of the tag
stage's head register from I1's op register and I1's patch select (worst
-129 ps), 64 from C1's entry register into the lookup array's write data
and ``l_last_tcp_q`` (-92 ps) and 77 parking-list heads
(``u_cache.u_park.list_head_q``), 72 of them from the drain queue's head
register (``drain_head_q``, -64 ps), and one of C1's capture of the set's
generations (-38 ps).

The head register now takes a new head's set only from I2's second slot,
and keeps its set when the op behind is still in I1 (see `Lookup
pipeline`_), so no path runs from I1's op register into it. I1's search
still sets the read address of the tag rows, because a row read by a set
from I2's registers would start every op whose set is in no register a
cycle later (reasoned, not built). At
full size the tag rows are RAM macros, and no path from I1 is listed in
either run after the change. The parking links are written a cycle after
C0 from registers (see `Misses`_). With both (commit 866c385) the estimate
meets by +39 ps and all 200 listed endpoints are parking links
(``park_next_q``) from the drain queue's head register, worst -141 ps. That
path ran through the pop of the same cycle, which decided whether the old
tail's link was written. The link is now written whatever the pop, since
the link of a slot that leaves is never read. The run of that RTL (commit
c07542e, the last row) meets by +11 ps, and with ideal clocks its 200
listed endpoints are 150 parking-list heads from the drain queue's head
register, through the pop, the list's head pointer and the next link
(worst -252 ps), and 50 from the displacement's registered victim
(``u_cache.displace_record_q``) through C0's decision into C1's capture of
the set's generations and flags (-255 ps), the DRAM side's miss states
(-149 ps), the head register (-106 ps) and the register behind it.

Neither the pop path nor the victim path changed between the last two
runs, and both were better than -141 ps in the first of them, so most of
the move is the run-to-run spread noted above.

Both paths are now cut. The drain queue's head miss sits in registers, the
lists of the drain head and of the fill are read side by side and the pop
only picks one (see `Misses`_), and C1 captures the set's generations by
the tag stage's set. At full size ``make synth SYNTH_ONLY=flow_tracker``
then meets with ideal clocks (+12 ps, +65 ps by the estimate), with neither
path among the 200 listed endpoints. At the ``make pnr`` sizes the run
misses by 184 ps with ideal clocks, in I1's search into the tag rows' read
address (flops at that size), and the results of the synthesis give the
rest. No timing exception is used.

Tests
-----

The unit testbench (``dv/unit/flow``, listed in its ``tests.txt``) runs the
tracker at the ``make pnr`` flow size against the AXI4 DRAM model (60-cycle
latency, responses reordered, write responses delayed where the table says)
and a transaction-level model of flows in the testbench. The model predicts
the TCP case, carry flags, completion results and counters. Per-flow order,
links and one flow handle per live flow are checked on every packet, and
every carry read must return the flow's last carry write. The bound checkers
assert that an entry with packets in flight or an open miss is never evicted
or taken over, that every release notice finds its packet counted, that the
tag stage register equals the tag rows and entry flops of its set, that
every tag row is invalid and no miss open or packet counted when
``index_ready`` rises, that no miss is opened and no flow installed while
overloaded, that a packet with a full
rejected list passes untracked, that a lookup held behind another of its
rows goes back with its rejected list unchanged, that a lookup is admitted
only into a free return slot and goes back only into its own, that no
lookup leaves with a result while an older lookup of its rows and
fingerprint holds its slot (against the checker's own admission count),
that a parked lookup always has an open miss, that a fill finds the list
of its miss linked, that at most 32 reads are outstanding, that the AXI and output handshakes hold, and that nothing is
valid or ready in reset. For the table sweep they assert that it reads the
index only in cycles that I0 leaves free, that a lookup of the locked row
stays in I1, and that a commit frees the entry it probed, with no op of its
row in I2 and no install writing a row in the same cycle.

.. list-table:: Unit tests (``make test``)
   :header-rows: 1

   * - Test
     - Case
   * - ``flow_basic``
     - interleaved TCP, UDP and IPv6 flows, untracked classes, back-to-back
       packets of one flow on a hit (FT-01)
   * - ``flow_new_pair``
     - two back-to-back packets of one new flow, TCP and UDP (DR-25)
   * - ``flow_joined_miss``
     - three back-to-back packets of an evicted flow: one read, two joins
       (FT-02, DR-05)
   * - ``flow_set_full``
     - four flows of one set held in flight and a fifth flow of that set,
       with traffic and completions continuing (FT-06, DR-12)
   * - ``flow_evict_remiss``
     - evictions of dirty records missed again at once while their write
       responses are held back by up to 300 cycles (FT-05, DR-13)
   * - ``flow_drop_flow``
     - drop-flow verdict after the next packet and a zero-payload packet
       were looked up, TCP and UDP (FT-08, DR-08)
   * - ``flow_dropped_range``
     - a dropped segment resent before and after its verdict, a partial
       overlap and a later segment (FT-10, DR-16)
   * - ``flow_dropped_resend``
     - two drops of one flow with the first resent before and after the
       second's verdict, a drop before the range with a gap, a hull of 2^31
       bytes or more and one just below, and drops of one flow completed one
       and two cycles apart, so the range forwards are used (FT-32, DR-16)
   * - ``flow_mac_error``
     - a MAC-error frame, an overload forward and an overload drop in
       mid-flow, then the good resend (FT-11, FT-12, DR-20)
   * - ``flow_reset_dram``
     - reset with records in DRAM: ``index_ready`` low for every row, every
       flow new, no DRAM read without an install (FT-21, DR-21)
   * - ``flow_reset_pending``
     - reset with at least four misses open (reads 400 cycles late) and
       dirty entries in the cache, then 1,000 new flows with other keys that
       take the same records, two packets each: every flow new with no
       carry-in and no DRAM read, the second packets hit, no miss left open
       (DR-27)
   * - ``flow_overload``
     - overload on, then off: hits of cached flows go on, misses and new
       flows leave untracked with the overload fate (forwarded, then dropped
       with ``fail_closed``), unscanned packets keep their own fate, no DRAM
       read while overloaded, and the same flows are read back or installed
       after it (DR-28)
   * - ``flow_stall_shed``
     - ``fail_closed`` set, DRAM answers held for 12,000 cycles with all 32
       misses open and half of them joined, eight more evicted flows waiting
       for a miss entry, then the buffer past its threshold. The waiting
       lookups and new flows are shed and dropped, hits go on, and further
       packets join the open misses. Every parked and joined packet leaves
       tracked once DRAM answers, with the overload still on in the first
       round and over in the second, and every other packet leaves once
       with no return slot or miss left held (DR-28)
   * - ``flow_new_flows``
     - 4,096 new flows back to back on an empty index (FT-22, DR-25)
   * - ``flow_miss_rate``
     - 7,000 established flows, written back and freed by the aging sweep
       until no entry is cached, then 8,192 minimum-size packets of random
       flows back to back, so nearly every lookup misses: at most 2.69
       cycles a packet and at least 23 misses in flight at the peak (DR-33).
       At the ``make pnr`` size the pool holds 8,192 records, so this is a
       shorter run of the case of 65,536 flows at full size, which was not
       run. With 7,000 flows over the 1,024 entries of this size about one
       lookup in seven still hits
   * - ``flow_overload_candidate``
     - two pairs of flows of one left row and fingerprint. The second flow
       of each pair is cached with a packet in scan whose verdict is
       drop-flow, and the first flow's record, its first candidate, has been
       pushed out of the cache. Past the overload threshold, fail-open for
       the first pair and fail-closed for the second, two more packets of
       the second flow read the first flow's record, go back and hit their
       own. They are tracked, leave behind the packet in scan and are
       dropped by the flag, and no packet takes the overload policy (DR-32)
   * - ``flow_way_race``
     - random traffic over 3,000 flows with release notices as early as the
       side path allows. Fails unless a C0 allocation met a release notice
       of the same way number in another set at least 100 times. The victim
       assertion is on, as in every test (DR-34)
   * - ``flow_reject_limit``
     - equal hash seeds, six groups of five flows of one row and fingerprint:
       the fifth flow of each passes untracked after four false matches
       (FT-28)
   * - ``flow_rejected_takeover``
     - tiny build, rows and stash full: a new flow that shares its rows and
       fingerprint with the idle flow at the displacement position, three
       packets back to back. One install and one displacement, and the next
       packet hits (FT-26). Without return slots the second packet
       installs the flow again and the test fails
   * - ``flow_return_order``
     - equal hash seeds, twelve groups of three flows of one row and
       fingerprint, all evicted. A packet of the first flow opens a miss,
       the third flow's packet joins it, rejects it at replay and misses on
       the second record, and a second packet of the third flow follows 0 to
       220 cycles later. Packets leave in arrival order (FT-27). The RTL
       without return slots passes it too, because there the second packet
       joins the first one's miss on the second record, so the test guards
       the order but has not shown the fault
   * - ``flow_new_flows_full``
     - 4,096 new flows after 8,092 installed flows, so the pool runs dry and
       flows are displaced (DR-25)
   * - ``flow_timeout``
     - flows idle past ``FLOW_TIMEOUT`` restart in place (FT-17)
   * - ``flow_tcp_cases``
     - every case of the TCP table, a SYN that restarts the sequence, and a
       stream that wraps past 2^32 (FT-23)
   * - ``flow_stash``
     - a tiny testbench build (four rows a bank, ``MGD_FLOW_TINY``): flows
       spill into the stash and are found there, then a full stash makes new
       flows displace idle ones, and displaced TCP flows come back as new
       flows (FT-14)
   * - ``flow_displace_busy``
     - tiny build: more flows than row and stash entries, each with a packet
       held in flight, so new flows wait without displacing anyone until the
       packets are released (FT-13)
   * - ``flow_random``, ``flow_random_small``
     - random traffic over 2,000 and 40 flows (all TCP cases, SYN, zero
       payloads, untracked classes, MAC errors, drops and drop-flow,
       unscanned packets, backpressure), reset asserted for 3 to 10 cycles
       in mid-traffic, from random initial state
   * - ``flow_random_ten_slices``
     - the random test with ten slices sending carry writes
   * - ``flow_random_tiny``
     - the random test over 40 flows in the tiny build
   * - ``flow_fill_race``
     - 80 evicted flows, each with a miss, a joined packet and a third packet
       sent 40 to 119 cycles later, so that third packets reach C0 in and
       around the cycle their fill is taken. Fails unless one did (FT-03)
   * - ``flow_notice_race``
     - pairs of packets of four flows sent 0 to 47 cycles apart with no
       release delay, so release notices meet the next lookup of their entry
       in its cycle and in the cycle before. Fails unless both happened, and
       every in-flight count is 0 at the end (FT-04, FT-24)
   * - ``flow_side_wait``
     - as ``flow_set_full``, failing if a completion offered while the
       fifth lookup waits is refused (FT-07)
   * - ``flow_false_match``
     - eight pairs of flows with one left row and one fingerprint, found
       with the testbench's copy of the hashes: the second of each pair
       false-matches once, and both are found later (FT-18)
   * - ``flow_rematch_fill``
     - 16 groups of three such flows, the last two of each back to back with
       the output ready 40% of the time, so lookups reject one or two
       candidates and several are on their way back at once (FT-18)
   * - ``flow_held_behind_miss``, ``flow_held_behind_miss_slow``,
       ``flow_held_behind_miss_busy``
     - equal hash seeds, four pairs of flows of one row and fingerprint, the
       first cached and the second evicted. Nine back-to-back packets of the
       second flow and twelve of the first: the first packet false-matches
       the cached record and misses on its own, the others are held behind
       it, with the DRAM model at 60 and 160 cycles (150 and 400 ns) and,
       in the third, the output ready 30% of the time. No hang, arrival
       order, no install, and at least nine lookups back at once. The RTL
       with the four-entry queue and eight slots fails all three on the
       last check only: it takes no new descriptor while a lookup waits in
       the queue, so at most seven were back at once and neither its hang
       nor an unordered ninth lookup was reached
   * - ``flow_return_burst``
     - equal hash seeds, four groups of three flows of one row and
       fingerprint (cached, evicted, new). Ten packets of the evicted flow,
       then packets of the new, evicted and cached flows interleaved behind
       them. Arrival order, one install per new flow, at least nine lookups
       back at once (23 were). The RTL before the 64 slots fails it on the
       last check only, as above
   * - ``flow_replay_unrelated``
     - equal hash seeds, four pairs of flows of one row and fingerprint as
       in ``flow_held_behind_miss``, with fillers of other rows whose
       records are in DRAM sent among their packets, three or four packets
       a filler. In the first round of a pair the second flow is evicted,
       in the next two it is cached and descriptors come every other cycle,
       so fills and replays of the fillers reach C0 while held and
       false-matched lookups go back from C1 in front of them. Every filler
       packet passes the index exactly once, and the case fails unless at
       least eight fills or replays followed a lookup of other rows that
       went back (71 did)
   * - ``flow_pick_fair``
     - equal hash seeds, 24 groups of four IPv4 TCP flows of one row and
       fingerprint, six rounds of one 4-byte segment of every flow in a
       shuffled order, back to back, so lookups false-match up to three
       times and low slots keep going back. Arrival order, at least 96 false
       matches and nine lookups back at once, and no lookup that may
       re-enter waits 2 x ``RETURN_SLOTS`` cycles or more (the checker's
       count of every slot, read by the testbench). The RTL with the pick
       from slot 0 fails ``a_pick_wait_bound`` for slot 16
   * - ``flow_slots_full``
     - 32 flows of distinct sets evicted by 1,400 others, then two packets
       of each and eight more while DRAM reads take 3,000 cycles, so the
       misses and their joined packets hold all 64 return slots and the
       last eight wait for one. All 64 slots are taken at the peak, and
       every packet leaves in order
   * - ``flow_row_pair``
     - twelve pairs of new flows of one left row on consecutive lookups,
       then both again (FT-19)
   * - ``flow_drain_backlog``
     - 40 evicted flows with two packets each while the output is held, so
       all 32 misses are filled and wait for the cache stage, which takes a
       fill only with room for its first lookup's result. Checks the misses
       and joins, that no miss or pending entry is left, and the flows
       again
   * - ``flow_empty_rows``
     - 8,192 new flows that keep off both rows of one further flow empty
       the pool, then that flow finds no record and nothing to displace and
       passes untracked, counted once in ``FLOW_COLLISIONS``
   * - ``flow_displace_writeback``
     - as ``flow_new_flows_full`` with write responses delayed by 400
       cycles. Fails unless displacements passed by records whose
       write-back was unanswered (the counterpart of FT-20). The rate is
       printed but not checked, because the DRAM's write responses set it here
   * - ``flow_writeback_pace``
     - every way filled, then 2,000 new flows that each evict a dirty
       record, with every eighth evicted flow missed again at once, and
       write responses up to 1,000 cycles late. Fails unless more
       write-backs were outstanding at once than there are miss entries (32)
       and the evicted flows were read again. The rate is printed
   * - ``flow_hit_count``
     - three packets of an evicted flow (one miss, two joins) count no hit,
       and three more packets on the cached record count three
   * - ``flow_aging``
     - 600 flows, then three sweep passes without traffic: every entry is
       freed and every dirty one written back, then the flows miss and carry
       on from their records
   * - ``flow_random_aging``
     - tiny build: eight rounds of random traffic on a moving window of 20
       flows with idle gaps, so entries are freed beside live ones and their
       flows come back through DRAM. Fails unless entries were freed and
       read again
   * - ``flow_dram_errors``
     - read errors on the records of six evicted flows, each missed with two
       packets: the flow restarts as new and the joined packet follows in
       order. Then a write-back answered with an error, counted, and every
       flow again
   * - ``flow_sweep_free``
     - 100 flows, a full sweep pass before the timeout that frees nothing,
       then idle past ``FLOW_TIMEOUT``: all 100 entries freed once each and
       counted in ``FLOW_SWEEP_FREED``, and the flows come back as new flows
       with no DRAM read (FT-16)
   * - ``flow_sweep_race``
     - tiny build, write responses 400 cycles late: 60 flows idle past the
       timeout, 30 of them get a packet at once, and the cache writes the
       rest back. Exactly the 30 idle ones are freed, then all 60 come back
       (the 30 from their records). Fails unless the sweep met an expired
       record whose write-back was unanswered (FT-15)
   * - ``flow_sweep_wait``
     - an idle flow G holds the candidate of a packet of flow F (one left
       row and fingerprint) that waits in I2 with every way of G's set in
       flight. G is not freed while F waits, F goes back as a false match,
       and G is freed on a later pass. Fails unless the sweep's lock waited
       on F (FT-25)
   * - ``flow_sweep_lock_install``
     - every way of set 0 owned by a held packet, a new flow of set 0
       waiting at the head of I2, the sweep's lock on the row of an idle
       entry and a new flow of that row waiting in I1. The test fails
       unless the lookup was held in I1 for at least half of the 3,000
       cycles of the hold, and unless the install, the sweep's commit and
       the held lookup all go through within 1,000 cycles of the release of
       the held packets (FT-31)
   * - ``flow_pool_recycle``
     - tiny build: 14 rounds of 90 new flows, each round idle past the
       timeout before the next, so 1,260 flows run on 1,024 records with no
       displacement (FT-29)
   * - ``flow_stash_drain``
     - tiny build: 110 flows with more than 20 in the stash. The stash flows
       and every second flow stay live and the rest go idle. The stash
       empties through moves into freed row entries, no live flow is freed,
       and every live flow is found again (FT-30)
   * - ``flow_sweep_reset``
     - tiny build: reset while the sweep holds a row lock. Stash, free list
       and lock are clear after it, the flows start again as new flows with
       no DRAM read, and the sweep frees all 60 after their timeout

.. list-table:: Measured results
   :header-rows: 1

   * - Figure
     - Result
     - Target
     - Measured by
   * - 4,096 new flows back to back, empty index
     - 1.88 cycles per packet, no DRAM read
     - 2.69 (148.8 Mpps)
     - ``make test`` (``flow_new_flows``)
   * - 4,096 new flows, pool empty after 100
     - 2.13 cycles per packet, 3,996 displacements
     - 2.69 (148.8 Mpps)
     - ``make test`` (``flow_new_flows_full``)
   * - 8,192 packets of 7,000 established flows, every record in DRAM,
       random order
     - 2.40 cycles per packet, 7,033 misses, 32 misses in flight at the peak
     - 2.69 (148.8 Mpps) and 23 misses in flight
     - ``make test`` (``flow_miss_rate``)
   * - as above, write responses up to 400 cycles late
     - 3.54 cycles per packet (6.19 with the 32 write-back slots before)
     - none (148.8 Mpps is set for 150 ns of DRAM latency)
     - ``make test`` (``flow_displace_writeback``)
   * - 2,000 new flows that each evict a dirty record, write responses up
       to 1,000 cycles late
     - 9.94 cycles per packet, 64 write-backs outstanding at most (the DRAM
       model's limit)
     - none (148.8 Mpps is set for 150 ns of DRAM latency)
     - ``make test`` (``flow_writeback_pace``)
   * - lookups on their way back at once, 20 packets of two flows held
       behind a first packet parked on its own miss
     - 21, each held lookup makes one trip round the index, no hang at 60
       or 160 cycles of DRAM latency
     - more than eight, arrival order
     - ``make test`` (``flow_held_behind_miss``,
       ``flow_held_behind_miss_slow``)
   * - index passes of 192 packets of flows whose rows and fingerprint no
       other lookup shares, among held and false-matched lookups of two
       other flows
     - one pass each, 71 fills or replays behind a lookup of other rows
       going back, shortest trip round the index 9 cycles
     - exactly one pass each
     - ``make test`` (``flow_replay_unrelated``)
   * - lookups admitted and unfinished at once, 32 misses and their joined
       packets with DRAM reads at 3,000 cycles
     - 64
     - 64 (every return slot)
     - ``make test`` (``flow_slots_full``)
   * - longest wait of a lookup that may re-enter, equal flow seeds, 24
       groups of four flows of one row and fingerprint, six rounds of
       back-to-back packets
     - 62 cycles, 864 false matches, all 64 slots back at once, 5.14
       cycles a packet from the first packet in to the last out
     - 2 x ``RETURN_SLOTS`` (128)
     - ``make test`` (``flow_pick_fair``)

The FT cases of the flow-tracker test cases not run as directed tests yet are
FT-09 and FT-20. FT-09 is a release-scheduler case. FT-20 was written for a
victim read that the revised index does not have (a displacement needs no
DRAM read). Its counterpart, a displacement that passes by a record whose
write-back is unanswered, runs as ``flow_displace_writeback``.

The cases that depend on a race count the race in the testbench (through
the cache's own signals) and fail if it never happened, so a change of
pipeline timing cannot leave them passing without the case.

Every test also checks each record that the sweep frees against the model:
no packet of its flow may be between lookup and release notice, no cache
way may hold it, and no write to it may be on the DRAM bus without its
response. The testbench follows those writes on the AXI channels itself.

Protocol models
---------------

Two Murphi models are checked by ``make model`` (``dv/murphi/run.sh``), which
needs ``rumur`` on the path and compiles its C with ``-O2 -mcx16``. Each model
must finish within five minutes on two threads, and ``make model`` fails on a
time-out, an error or a deliberate fault that is not caught.

The message model follows the revised index: rows, stash, free pool, pending
installs, displacement and the table sweep, together with the context cache
and the message flow of a packet. The pipeline model runs the context
pipeline cycle by cycle and has not been changed for the index revision. It
has one record per flow and no index, so every index rule below is checked at
message level only.

Message model
~~~~~~~~~~~~~

The model is the smallest index on which requests collide. Three flows share
one left row and one right row, each row has one entry, and the stash has one
entry. There are two kinds of start state:

* The stash is free and all three flows carry one fingerprint, so every
  valid entry is a candidate for every lookup and only the key compare in
  the cache tells the flows apart. The third flow goes to the stash.
* The stash is held by flows of other rows for the whole run, and one flow
  has a fingerprint of its own. The third live flow must displace an idle
  one, and the flow with its own fingerprint does so without first walking
  the records of the others, so it can meet a victim with packets in flight.

Three records come from the free pool. The cache has one way, one write-back
slot and one miss, and there are two packets.

A lookup takes these steps, each one a rule:

1. The index stage (I1) takes the head of the lookup queue. It picks the first
   valid entry whose record the packet has not rejected, in the order left
   row, right row, stash. With no candidate it places a new flow in a free row
   entry (left first), else in the stash, and takes a record from the pool.
   With every entry taken it marks the op as a displacement. The op then waits
   in I2, which has two slots.
2. An op waits in I1 while an install or displacement of its rows is in I2.
   The RTL patches the index write into I1 a cycle later, and the model
   treats the write as seen once the install has left I2.
3. The cache stage (C0) takes the op at the head of I2 after every filled
   miss has replayed. A candidate hits, joins the open miss or starts one. An
   install writes the index entry and installs the record without a DRAM read.
   A displacement picks an idle row entry against the cache as it stands.
4. A key mismatch, at C0 or at replay, sends the packet back to the index
   with the record added to its rejected list.

DRAM performs reads and writes, and answers them, in any order. The cache's
aging sweep writes back and frees an idle entry. The table sweep reads a
record that is idle past the timeout and not cached, and on its return frees
the index entry and gives the record back to the pool. A stash entry moves to
a row entry that has freed. An unexpected message (a fill for a way that is
not filling, a completion or notice for an entry that is not cached with
packets in flight) is an error.

Pipeline model
~~~~~~~~~~~~~~

The pipeline model runs the context pipeline cycle by cycle: a lookup port and
a side port, each with an R and an M stage, the TCP and carry RAMs with
read-old behaviour, same-index forwarding, the ownership flops, one miss entry
with its joined list, one write-back and DRAM as above. It has two flows on
two records that share one way, two packets, and expected sequence and carry
values modulo 2. The RTL decides tags, misses and ownership in C0 and raises
the in-flight count in C1, and it keeps the way of the op in C1 out of the
eviction choice in between. That step is checked by the bound checker in
simulation, not by the model.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Message model
     - Pipeline model
   * - Ownership: the in-flight count equals the packets looked up and not
       yet noticed, and an entry with packets in flight is never evicted
     - yes
     - yes
   * - A packet in flight belongs to the flow that owns its record, so its
       record is never displaced or swept
     - yes
     - no
   * - Data: a lookup sees the flow's latest context, and a carry read
       returns the flow's last carry write
     - yes
     - yes
   * - Drop-flow: a completion reads the flow's latest drop-flow flag
     - no
     - yes
   * - Order: packets of a flow are looked up and released in arrival order
     - yes
     - yes
   * - One index entry per live flow, one flow per record
     - yes
     - no
   * - A record in the free pool is referenced by no index entry, and every
       record is in the pool, the index or an install in I2
     - yes
     - no
   * - A cached record has its index entry
     - yes
     - no
   * - No deadlock (a state from which no rule changes anything)
     - yes
     - yes
   * - Every packet can always leave (liveness)
     - no
     - yes

The figures were measured by ``make model`` on a machine shared with other
jobs, so the times vary from run to run.

.. list-table:: Model results (``make model``)
   :header-rows: 1

   * - Model
     - Result
   * - Message model (``dv/murphi/flow_messages.m``)
     - no error, 3,249,680 states, 139 s on two threads
   * - Pipeline model (``dv/murphi/flow_pipeline.m``)
     - no error, 533,180 states, 26 s on two threads
   * - Deliberate faults (``dv/murphi/faults.py``)
     - 15 of 15 caught

What the models found
~~~~~~~~~~~~~~~~~~~~~

The index revision gave the message model three counterexamples against the
specification as it stood. Each is a case of the flow-tracker test cases.

* The table sweep freed a record that a lookup waiting in I2 had picked as
  its candidate (FT-25). The lookup then missed on a record that was back in
  the pool, so the cache held a record without an index entry, and the next
  new flow could be given the same record. The sweep now drops its result
  when a lookup in I2 names the record, and tries it again on a later pass.
* A rejected list went stale (FT-26). Two packets of a new flow F both
  false-matched the idle record of another flow. That record was then freed
  and installed for F's first packet (or taken over by it in a displacement),
  and F's second packet, which still rejected it, installed F a second time.
  The order rule of the next case removes this as well, because a packet
  rejects a record only while no earlier lookup of its rows is on its way
  back, so the record can not be given to its own flow while it waits. We
  first cleared the rejected lists on every install, and once the order rule
  was in, the model no longer caught the removal of that clearing, so it was
  dropped.
* False matches reordered a flow (FT-27). The first packet of a flow
  false-matched twice and the second packet only once, so the second packet
  went back to the index ahead of the first and was looked up first. Sending
  back every op in I2 behind a false match does not help, because the op in
  I2 can be the earlier packet on its second pass. Now, while a lookup is on
  its way back to the index (in the queue, in I1 or I2, or parked on a miss),
  every other lookup of its rows that reaches C0 or replays goes back too,
  behind it. They pass C0 again in the order in which they went back.

The earlier models found these, and their fixes stand:

* Displacing a flow with packets in flight breaks per-flow order, because
  the flow's next packet becomes a new flow with a fresh link chain. A record
  with packets in flight is never a victim and never restarts on timeout, and
  a new flow that finds every victim of its rows busy waits.
* A new lookup of a flow that entered the pipeline behind a fill overtook the
  joined lookups that were replayed after it. The miss entry stays open until
  its last replay has left M.
* The table sweep could free the index entry of a live flow when its read
  was served before the write-back of a newer copy. A miss on the record
  voids the sweep result.

What we had to decide
~~~~~~~~~~~~~~~~~~~~~

* The victim of a displacement is picked in C0 against the flops, as the RTL
  does, because a lookup ahead of it in I2 can make an idle record busy.
* A displacement that finds a free entry of its rows in C0 (the sweep freed
  one while it waited) goes back to the index and takes that entry. The RTL
  avoids the case instead: the sweep never frees an entry of a row that an
  op in I2 holds.
* A stash entry moves into a freed row entry only when that entry is not
  promised to an install in I2. Without this the install overwrites the moved
  entry and its flow loses its index entry.
* The sweep frees only records that are not cached and have no write-back in
  flight, and only when the copy it read is past the timeout.
* A new record in a free entry is written without a DRAM read. A record from
  the pool never has a write-back in flight, because the sweep frees only
  records without one.
* The record cannot hold the full IPv6 5-tuple, so IPv6 addresses are kept as
  a 128-bit keyed digest (a deviation from a full key compare for IPv6 flows
  only).
* A lookup that can not go on waits in front of C0 and holds the lookups
  behind it. Fills, replays and the side path keep going, which is what the
  deadlock check of the models needs.
* The tracker hands packets on in flow order, not in arrival order, and the
  dispatcher must complete the packets of a flow in flow order.

Deliberate faults
~~~~~~~~~~~~~~~~~

These are deliberate test faults, each applied by ``dv/murphi/faults.py`` to
a copy of a model under the build folder, never to the committed models.
``make model`` fails if any of them is not caught.

.. list-table::
   :header-rows: 1

   * - Fault
     - Model
     - Counterexample
   * - Miss reads without waiting for the write response
     - message
     - the read is served before the write-back and returns an old or
       never-written record
   * - Sweep result not voided by a miss
     - message
     - the index entry of a live flow is cleared
   * - Displacement of a flow with packets in flight
     - message
     - the flow's next packet is released ahead of the earlier one
   * - Completions and notices wait behind lookups
     - message
     - deadlock with the only way in flight and a lookup of another record
       waiting in I2
   * - No forwarding of a pending install
     - message
     - the second of two back-to-back packets of a new flow installs the flow
       again
   * - Stash entry not searched
     - message
     - a flow in the stash is installed again
   * - Swept record still in the index
     - message
     - a record in the free pool is referenced by an index entry
   * - Sweep ignores a lookup in I2 (FT-25)
     - message
     - the cache holds a record without an index entry
   * - Stash entry moves into a promised row entry
     - message
     - an install writes an entry that is taken
   * - False match without order (FT-27, and FT-26 with it)
     - message
     - a packet is released ahead of an earlier packet of its flow
   * - No same-index forwarding of the TCP array
     - pipeline
     - the second of two back-to-back packets reads the old expected sequence
   * - Side port reads the flops from the start of the cycle
     - pipeline
     - a lookup and a release notice in one cycle lose an update of the
       in-flight count
   * - Miss entry closes when its joined list empties
     - pipeline
     - a new lookup overtakes the last replay of its flow
   * - Side port waits while a lookup is pending
     - pipeline
     - no packet can leave (liveness)
   * - Miss reads without waiting for the write response
     - pipeline
     - a lookup or completion reads an old expected sequence or drop-flow
       flag (which one a run reports first varies with the thread timing)

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

The message model was cut down to finish within five minutes. It leaves out:

* a second entry in each row, so the choice of the emptier row is reduced
  to a free entry, left first
* a change of the stash holder during a run, and the other mixes of stash
  and fingerprints than the two start states above
* the I0 read and the I1 patch as separate cycles, since an op decides
  against the index as written
* more than one cache way, write-back slot or outstanding miss, and C1 as a
  stage of its own
* flow generations (there is one, so a completion with a stale generation
  is not modelled)
* drop-flow, the dropped range and plain drop verdicts, so the completion
  only checks that it reads the latest context. They were checked on a
  single record before the index revision, and now the hand-down of
  drop-flow and the dropped range are left to the unit tests (FT-08,
  FT-10). The pipeline model still checks the drop-flow flag
* a timeout that falls while a sweep read is out, since the sweep reads
  only a record whose DRAM copy is already past the timeout
* liveness. Deadlock is checked, but a livelock of lookups that keep going
  back to the index would not be found

The pipeline model leaves out the index, the key array, generations, the
dropped range (held in the same flops as drop-flow), aging of more than one
way, more than one outstanding miss or write-back, and the TCP case table.
Neither model has the return slots, the age matrix or the admission credit.
The message model's lookups go back to the index at once, with no hold, so
order through false matches and freedom from deadlock with the slots rest
on the bound checker's assertions, the unit tests (``flow_held_behind_miss``,
``flow_return_burst``, ``flow_pick_fair``) and the return slots' proofs at 4
slots, not on a model.
Neither model covers the release scheduler beyond links, reset, link
requests in flight (the link is formed at lookup) or packet ID reuse.

The RTL sweep differs from the model's in one respect. It takes the idle
time from an on-chip last-seen array instead of reading the record from
DRAM, so there is no sweep read whose data can go stale. The model's rules
still hold in the RTL: the sweep frees only records that are not cached,
have no write-back in flight and have seen no packet since their time was
read (which stands in for the void on a miss), it leaves a record that an
op in I2 names (FT-25), and a stash entry moves only into an entry that no
install in I2 has been promised, because no op of the row is in I2 when
the sweep writes it.

Requests for the register map
-----------------------------

.. list-table::
   :header-rows: 1

   * - Name
     - Access
     - Meaning
   * - ``FLOW_SEED0``, ``FLOW_SEED1``, ``FLOW_SEED2``
     - RW
     - seeds of the left, right and fingerprint hashes (already in the map)
   * - ``FLOW_TIMEOUT``
     - RW
     - idle time in units of 2^20 ns after which a record counts as free
       (already in the map)
   * - ``FLOW_TABLE_BASE_LO``, ``FLOW_TABLE_BASE_HI``
     - RW
     - DRAM byte address of record 0, 64-byte aligned
   * - ``FLOW_SWEEP_INTERVAL``
     - RW
     - cycles between two steps of the table sweep (one index entry each),
       reset 64, 0 stops the sweep
   * - ``STATUS.ready``
     - RO
     - set when the clears after reset, the index's among them, have ended
       (already in the map)
   * - Counters
     - RO
     - every counter of `Counters`_, 64 bits, in the counter block
