Flow-tracking specification
===========================

The flow tracker ties every TCP and UDP packet to its flow. It keeps one
64-byte record per flow in DRAM, finds the record through an on-chip index,
works on records in a 4,096-entry context cache, checks TCP sequence numbers,
holds the carry that lets matches cross segments, and keeps per-flow order and
drop-flow through links to the release scheduler. Widths are those of the
full-size build.

Ports
-----

The tracker sits between the parser and the dispatcher. Every descriptor
passes through it in order. TCP and UDP descriptors are looked up and leave
with ``tracked`` set. Descriptors of every other class (MAC-error frames
included) pass straight through behind the lookups ahead of them, with
``tracked`` clear, so the dispatcher keeps a single input in arrival order.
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
     - set once the index clear after reset has ended. Ingress admission
       must stay closed while it is low. It drives ``STATUS.ready`` together
       with the release scheduler's own sweep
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
     - the descriptor with its flow, in descriptor order (fields below)
   * - ``carry_read_valid``, ``carry_read_ready``, ``carry_read_flow``,
       ``carry_read_id``
     - in
     - ``flow_handle_t``, ``pkt_id_t``
     - reads the carry of a flow for the job of packet ``carry_read_id``
   * - ``carry_resp_valid``, ``carry_resp_id``, ``carry_resp``
     - out
     - ``pkt_id_t``, ``carry_t``
     - the carry, in request order, with no backpressure
   * - ``carry_write_valid[s]``, ``carry_write_id[s]``, ``carry_write[s]``
     - in
     - per slice
     - a slice's carry-out, a one-cycle pulse with no ready. Each slice has a
       one-entry holding register, and the tracker takes one carry write per
       cycle, so a slice must leave ``SLICES`` cycles between two carry writes
   * - ``carry_ack_valid``, ``carry_ack_id``, ``carry_ack_flow``
     - out
     - ``pkt_id_t``, ``flow_handle_t``
     - the carry write of that packet is in the carry array. A carry read
       issued from the next cycle on returns it. The dispatcher holds the flow
       from scan start until this pulse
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
     - one bit per counter index, set for one cycle per event. Only the bits
       of `Counters`_ are driven

.. list-table:: Flow descriptor (``flow_desc_t``)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``desc``
     - the parser descriptor, unchanged
   * - ``scan``
     - ``desc_scan`` as given with the descriptor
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

``flow_completion_t`` holds the packet ID, the verdict action, ``dropped``
(the packet is dropped for a reason other than its verdict, so it records no
dropped range) and an opaque ``tag`` that comes back in the result.
``flow_result_t`` holds the packet ID, the tag and the two drop flags.

Record addressing
-----------------

The DRAM table holds 1,048,576 records of 64 bytes in 262,144 buckets of four
records. The table is split in two halves of 131,072 buckets. A record number
is ``{half, bucket[16:0], slot[1:0]}`` (20 bits), and the record lives at
table base plus 64 times the record number.

Three keyed hashes of the 5-tuple are computed with the seeds in
``FLOW_SEED0``, ``FLOW_SEED1`` and ``FLOW_SEED2``. Each hash runs the package
function ``tribica_hash`` as a chain over the 32-bit words of the key
(``x = tribica_hash(x ^ word, seed)``, starting from ``x = 0``), so the seed
enters every round and no fixed fold can be used to build collisions. The key
words are the source address, the destination address (one word each for
IPv4, four for IPv6), ``{src_port, dst_port}`` and ``{protocol, ipv6}``.

.. list-table:: Hashes
   :header-rows: 1

   * - Hash
     - Seed
     - Use
   * - Left
     - ``FLOW_SEED0``
     - bits [31:15] name the bucket in the left half
   * - Right
     - ``FLOW_SEED1``
     - bits [31:15] name the bucket in the right half
   * - Fingerprint
     - ``FLOW_SEED2``
     - bits [31:20] are the 12-bit fingerprint

The index holds one 13-bit entry per record: ``valid`` in bit 12 and the
fingerprint in bits [11:0]. It is kept as two RAMs, one per half, each with
131,072 rows of four entries (52 bits), so one lookup reads the left bucket's
row and the right bucket's row in the same cycle. The index is 13.6 Mbit in
all.

A lookup compares the fingerprint with every valid entry of both rows. Each
match names a candidate record, left bucket first and then by slot. The
candidate is looked up in the context cache and, on a miss, read from DRAM
(one 64-byte read). Its stored key is then compared with the packet's. A
fingerprint false positive moves on to the next candidate. A new flow takes a
record as follows:

1. A free entry (valid clear) in the bucket with fewer valid entries, the left
   one on a tie. No DRAM read is needed, because the record is written from
   scratch.
2. When both buckets are full, a victim read fetches both buckets (one
   256-byte read in each half, which also waits for any unacknowledged
   write-back of those records). A record older than ``FLOW_TIMEOUT`` counts
   as free and is taken first. Otherwise the record with the oldest last-seen
   time is displaced and the collision is counted.
3. A record whose cache entry has packets in flight is never a victim (see
   `What the models found`_). If all eight are in flight, the lookup waits
   until one is released, as for a set with every way in flight.

At one million live flows, 5.5% of new flows find both buckets full and
displace another flow, against 63% for a direct-mapped table of the same
size. The figure comes from inserting 1,000,000 flows into 2 x 131,072
buckets of four with uniform random hashes, less loaded bucket first, left
on a tie. This line prints 0.054683:

.. code-block:: sh

   python3 -c "import random;exec('r=random.Random(1);h=131072;B=[[0]*h,[0]*h];d=0\nfor _ in range(10**6):\n i=[r.randrange(h),r.randrange(h)];s=int(B[1][i[1]]<B[0][i[0]])\n if B[s][i[s]]<4:B[s][i[s]]+=1\n else:d+=1\nprint(d/10**6)')"

With the same seed no flow is displaced at 500,000 flows, 0.5% at 800,000 and
2.1% at 900,000.

Records that time out stay valid in the index until something frees them.
The table sweep does this in the background. Every ``FLOW_SWEEP_INTERVAL``
cycles it reads one bucket (256 bytes) of a record range that is neither
cached, nor being missed, nor written back, and clears the index entry of
each record whose last-seen time is older than ``FLOW_TIMEOUT``. An install
of any record of the swept bucket while the sweep read is outstanding voids
that sweep result, because the read may have been served before a later
write-back of the bucket. With an interval of 64 cycles the sweep covers the
table in 42 ms and takes one eighth of the read bandwidth.

Reset
-----

After reset the index is cleared by a sweep that writes one row in each half
per cycle (eight entries), which takes 131,072 cycles (328 us). Ingress
``tready`` stays low until the sweep ends, and ``STATUS.ready`` is set then.
DRAM contents are never trusted after a reset. A record is only read through a
valid index entry, and every valid entry was set by an install after the
reset, so a flow that resumes after a reset starts from the root as a new
flow.

Flow record
-----------

A record is two 256-bit beats. Multi-byte fields are little-endian.

.. list-table:: Flow record (64 bytes)
   :header-rows: 1

   * - Byte
     - Bits
     - Field
   * - 0
     - 160
     - addresses: IPv4 source in bytes 0 to 3, destination in bytes 4 to 7,
       bytes 8 to 19 zero. IPv6: a 160-bit keyed digest of both addresses
   * - 20
     - 16
     - source port
   * - 22
     - 16
     - destination port
   * - 24
     - 8
     - [0] IPv6, [1] UDP (0 for TCP), [2] drop-flow, [3] dropped range
       valid, [5:4] TCP state, [6] carry valid, [7] zero
   * - 25
     - 8
     - flow generation
   * - 26
     - 24
     - last-seen time, ``time[43:20]`` (units of 2^20 ns)
   * - 29
     - 8
     - [1:0] carry byte count, [5:2] last chunk valid for alignments 0 to 3,
       [7:6] zero
   * - 30
     - 32
     - TCP expected sequence
   * - 34
     - 32
     - dropped range start sequence
   * - 38
     - 16
     - dropped range length in bytes, [15:14] zero
   * - 40
     - 24
     - carry, last three payload bytes (byte 40 is the oldest)
   * - 43
     - 32
     - carry next-sequence tag
   * - 47
     - 16
     - carry image-generation tag
   * - 49
     - 120
     - carry lanes: alignment ``k`` (0 to 3) at bits ``[29k+28:29k]`` of this
       field, chain state in the low 15 bits and last chunk ID in the high
       14. Bits [119:116] zero

TCP state 0 means no sequence is tracked yet (UDP flows stay there), and 1
means the expected sequence is valid. The full IPv6 5-tuple (290 bits) does
not fit beside the 195 bits of carry and the 113 bits of flow state, so IPv6
addresses are compared through the digest. A false match then needs the same
buckets, fingerprint, ports and 160-bit keyed digest. The digest is the
fingerprint hash chain run with five further seeds derived from
``FLOW_SEED2`` by adding 1 to 5, one 32-bit word each.

Context cache
-------------

The cache holds 4,096 entries in 1,024 sets of four ways, indexed by record
number bits [9:0] and tagged with bits [19:10]. It is write-back. An entry is
split across these arrays:

.. list-table:: Context arrays
   :header-rows: 1

   * - Array
     - Kind
     - Fields
   * - Tags and state
     - flops
     - tag, valid, dirty, miss pending
   * - Ownership
     - flops
     - in-flight count (14 bits), drop-flow, dropped range, generation, last
       packet ID and valid, scan hold
   * - Key
     - 1R1W RAM
     - addresses, ports, flags, generation
   * - TCP
     - 1R1W RAM
     - TCP state, expected sequence, last-seen time
   * - Carry
     - 1R1W RAM
     - carry fields of the record

The context pipeline has two ports. The lookup port takes fills, replays of
joined lookups, new lookups and aging probes, in that priority order. The side
port takes carry reads, carry writes, completions and release notices, and it
never waits for the lookup port. Each port has an R stage that reads the RAM
arrays and an M stage that decides, reads and writes the flops, and writes the
RAMs. Tag, miss-table and ownership decisions are made only in M, against the
flops as they stand, so an aging probe and a lookup of one entry can never
both decide from an old copy. When both M stages work on one entry in the same
cycle, the side port applies its update to the lookup port's result of that
cycle. When an op moves from R to M, it takes any RAM value that an M stage
writes to the same entry in that cycle in place of what it read
(same-index forwarding).

Up to 32 misses are outstanding, one miss-table entry and AXI read ID each,
and DRAM may return them in any order. Up to 32 write-backs are outstanding,
one AXI write ID each. A lookup on a record with an open miss joins that
miss, and joined lookups replay in order after the fill, ahead of new lookups.
The miss entry stays open until its last replay has left M, and a lookup that
reaches M while it is open joins it too. A miss on a record with an
unacknowledged write-back waits for the write response before it reads, and
the victim read and the table sweep do the same. A way with packets in flight
(in-flight count not zero) or with an open miss is never chosen for eviction.
When every way of a set is taken, the lookup goes back to the front of the
lookup input and retries, while the side port keeps draining packets.

Lookup
------

For each packet the parser's descriptor (issued after the last beat, with the
MAC-error bit) runs these steps. An early hint after the headers may only
prefetch a record into the cache and changes no flow state.

1. Hash, read both index rows, form the candidate list.
2. For each candidate: cache hit with a matching key gives the flow. An open
   miss is joined. A miss takes a way (evicting an idle one, with write-back
   if dirty) and reads the record. A key mismatch moves to the next
   candidate.
3. No match: install a new record as described under `Record addressing`_,
   set its index entry, initialize the context and bump the generation.
4. A matching record older than ``FLOW_TIMEOUT`` with nothing in flight
   restarts as a new flow in place (counted as a timeout, not a collision).
5. In M: update last-seen, apply the TCP case table, increment the in-flight
   count, take the last packet ID as the packet's predecessor and store the
   packet as the new last packet. The link request goes to the release
   scheduler with the packet.

Only a packet that will be scanned updates the TCP state and, later, the
carry. Packets dropped for a MAC error, dropped or forwarded unscanned by the
overload policy leave the expected sequence and the carry unchanged. They
still get a link and a completion, so they keep per-flow order and
drop-flow. Frames with a MAC error and frames of classes other than TCP and
UDP never reach the flow tracker, because their descriptor carries no
5-tuple.

.. list-table:: TCP case table (scanned packets)
   :header-rows: 1

   * - Case
     - Carry-in
     - Carry-out
     - Expected sequence
     - Counter
   * - SYN, or TCP state 0
     - no
     - yes
     - seq + length (+1 for SYN)
     - ``FLOW_TCP_INIT``
   * - In order (seq = expected)
     - yes
     - yes
     - seq + length
     - ``FLOW_TCP_IN_ORDER``
   * - Gap (seq after expected)
     - no
     - yes
     - seq + length
     - ``FLOW_TCP_GAP``
   * - Overlap past expected (seq before, seq + length after)
     - no
     - yes
     - seq + length
     - ``FLOW_TCP_OVERLAP``
   * - Wholly old (seq + length at or before expected)
     - no
     - no
     - unchanged
     - ``FLOW_TCP_RETRANSMIT``

Sequence compares are modulo 2^32 (serial-number arithmetic). UDP packets are
scanned alone with no carry. A carry-in is still checked against its tags by
the engine, and a tag mismatch starts the lanes at the root.

Completion and release
----------------------

The side port handles, for every packet in flight:

* Carry read, when the flow moves to another engine. It reads the carry array.
* Carry write, at the end of a scan with carry-out. It writes the carry with
  its next-sequence and image-generation tags and acknowledges after the write
  cycle. The flow is held from scan start until that acknowledgement.
* Completion, with the verdict. It runs in flow order, like scans.
* Release notice, from the release scheduler. It decrements the in-flight
  count and clears the last packet if it names this packet.

A completion whose generation differs from the entry's only releases
ownership. Because a record with packets in flight is never displaced or
restarted, this cannot happen in a correct design, and a checker asserts it.
Otherwise the completion does this, in order:

1. If drop-flow is set, the packet is dropped (``DROP_FLOW_FLAG``).
2. If the packet is TCP and its range ``[seq, seq + length)`` overlaps the
   recorded dropped range, the packet is dropped and counted in
   ``FLOW_DROP_RETRANSMIT``. A resend of a segment that completed a split
   signature is scanned without carry-in, so this is what drops it again.
3. A drop-flow verdict sets drop-flow.
4. A TCP packet whose final verdict is drop or drop-flow records its own
   range as the dropped range (one range, the latest). Drops for a MAC error,
   a class or the overload policy record nothing, so the sender's good resend
   of such a segment is not dropped.

Drop-flow is also handed down the link chain at release, so a packet whose
completion passed before the flag was set is still dropped if its
predecessor carried the flag.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two packets of one flow back to back on a hit
     - the second reads the first's TCP update by forwarding, links behind it
   * - Second packet while the first's miss is open
     - joins the miss and replays after the fill, in arrival order
   * - New lookup that enters R while the fill is in the pipeline
     - reaches M while the miss is open and joins behind the replays
   * - Lookup and completion or release notice on one entry in one cycle
     - both apply, and the side update is applied to the lookup's result
   * - Completion and eviction of one entry
     - cannot meet, because the entry has packets in flight until the
       release notice
   * - Aging probe and lookup on one entry
     - both decide in M in pipeline order. A probe ahead of the lookup evicts
       only with nothing in flight, and the lookup then misses. A probe
       behind the lookup sees the count the lookup raised
   * - Miss on a record with an unacknowledged write-back
     - waits for the write response, then reads
   * - Table sweep read and an install of the same bucket
     - the sweep result for that bucket is discarded
   * - Two new flows on one bucket row
     - the index row is read and written in the lookup M stage with
       forwarding, so the second sees the first's entry and takes another
       slot
   * - Two live flows whose buckets are both full
     - the older idle record is displaced and counted. A flow with packets
       in flight is never displaced
   * - New flow on a set with every way in flight
     - retries from the lookup input. Carry reads, carry writes, completions
       and release notices keep flowing, so the set drains
   * - Stale generation at completion
     - only releases ownership (asserted never to happen)
   * - Link to a packet already released
     - the release scheduler sees no link, because IDs carry their
       allocation generation

Counters
--------

The number after each name is its index in the counter bank of the register
map.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
   * - ``FLOW_LOOKUPS`` (40)
     - descriptors looked up
   * - ``FLOW_HITS`` (41)
     - lookups that found their record in the cache (joined lookups excluded)
   * - ``FLOW_MISSES`` (42)
     - record reads for lookups
   * - ``FLOW_JOINS`` (43)
     - lookups that joined an open miss
   * - ``FLOW_FALSE_MATCHES`` (44)
     - candidates whose key differed from the packet's
   * - ``FLOW_NEW`` (45)
     - new flows installed
   * - ``FLOW_COLLISIONS`` (33)
     - live flows displaced from a full pair of buckets
   * - ``FLOW_TIMEOUTS`` (46)
     - records reused because they were older than ``FLOW_TIMEOUT``
   * - ``FLOW_VICTIM_READS`` (47)
     - victim reads of two full buckets
   * - ``FLOW_SET_FULL`` (48)
     - lookups sent back because every way of the set, or every victim, was
       in flight
   * - ``FLOW_WRITEBACKS`` (49)
     - dirty records written back
   * - ``FLOW_SWEEP_FREED`` (50)
     - index entries cleared by the table sweep
   * - ``FLOW_TCP_INIT`` (51), ``FLOW_TCP_IN_ORDER`` (52), ``FLOW_TCP_GAP``
       (34), ``FLOW_TCP_OVERLAP`` (36), ``FLOW_TCP_RETRANSMIT`` (35)
     - scanned TCP packets per case of the TCP table
   * - ``FLOW_DROP_FLOW`` (38)
     - packets dropped by the drop-flow flag or by a link hand-down
   * - ``FLOW_DROP_RETRANSMIT`` (37)
     - packets dropped because they overlap the dropped range
   * - ``FLOW_STALE_GEN`` (53)
     - completions with a stale generation (zero in a correct design)

Protocol models
---------------

Two Murphi models are checked by ``make model`` (``dv/murphi/run.sh``), which
needs ``rumur`` on the path.

The message model works at the level of whole messages: lookup, join, miss,
fill, eviction and write-back, aging, the table sweep, scan with carry read
and write, completion, release and release notice. DRAM performs reads and
writes, and answers them, in any order. An unexpected message (a fill for a
way that is not filling, a completion or notice for an entry that is not
cached with packets in flight) is an error. It has two flows with one
fingerprint on one record, which stands for both of their buckets, one cache
way, two packets, two write-back slots and two generations.

The pipeline model runs the context pipeline cycle by cycle: both ports with
their R and M stages, the TCP and carry RAMs with read-old behaviour,
forwarding, the ownership flops, one miss-table entry with its joined list,
one write-back and DRAM as above. It has two flows on two records that share
one way, two packets and expected sequence and carry values modulo 2.

Both check that the in-flight count equals the number of packets looked up
and not yet noticed (so it never underflows) and that an entry with packets
in flight is never evicted, that every lookup, carry read and completion sees
the latest expected sequence, carry, drop-flow and dropped range of its flow,
that every later packet of a flow is dropped after drop-flow or an
overlapping dropped range, that packets of a flow are looked up and released
in arrival order, and, as liveness, that every packet can always leave.
Deadlock detection is on.

.. list-table:: Model results (``make model``)
   :header-rows: 1

   * - Model
     - Result
   * - Message model (``dv/murphi/flow_messages.m``)
     - no error, 1,337,245 states, about 40 s on two threads
   * - Pipeline model (``dv/murphi/flow_pipeline.m``)
     - no error, 533,180 states, about 35 s on two threads
   * - Deliberate faults (``dv/murphi/faults.py``)
     - 11 of 11 caught

What the models found
~~~~~~~~~~~~~~~~~~~~~

* Displacing a flow with packets in flight breaks per-flow order. The flow's
  next packet becomes a new flow with a fresh link chain and can leave ahead
  of the packet still in flight. So a record with packets in flight is never a
  victim and never restarts on timeout, and a lookup that finds all eight
  victims in flight waits. Since displacement now only hits idle records, the
  generation check at completion can no longer fire, and it is kept as an
  assertion.
* A new lookup of a flow that entered the pipeline behind a fill overtook the
  joined lookups that were replayed after it, so the flow saw its packets out
  of order. The miss entry now stays open until its last replay has left M.
* The table sweep could free the index entry of a live flow when its read was
  served before the write-back of a newer copy that was installed and evicted
  while the read was outstanding. A later install of the bucket now voids the
  sweep result.

What we had to decide
~~~~~~~~~~~~~~~~~~~~~

* The record cannot hold the full IPv6 5-tuple, so IPv6 addresses are kept as
  a 160-bit keyed digest (a deviation from a full key compare for IPv6 flows
  only).
* Timed-out records are freed by a background table sweep, since the index
  has no time field.
* A new record in a free entry is written without a DRAM read. A free entry
  never has a write-back in flight, because the sweep frees only records with
  none and a reset clears everything.
* Ownership, tag and miss decisions are made in one M stage per port against
  flops, and the side port's update is applied after the lookup port's.
* Only verdict drops record a dropped range.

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
     - the read is served before the write-back, returns an old or
       never-written record
   * - Sweep result not voided by an install
     - message
     - the index entry of a cached live flow is cleared
   * - Displacement of a flow with packets in flight (fresh link chain)
     - message
     - the flow's next packet is released ahead of the earlier one
   * - Completion ignores drop-flow
     - message
     - a packet after a drop-flow verdict passes
   * - Completion ignores the dropped range
     - message
     - an overlapping resend passes
   * - Completions and notices wait behind lookups
     - message
     - deadlock with the only way in flight and a new flow queued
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
     - a lookup reads the old expected sequence

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

Both models were cut down to finish within five minutes. The message model
leaves out a second record and a third flow (so no fingerprint-free flows,
no choice between two buckets and no set conflict), and the index read and
write races. It keeps only the fact of a dropped-range overlap, not sequence
numbers. It does not model reset, the victim read as such (a displaced
record is read as a miss), link requests in flight (the link is formed at
lookup) or packet ID reuse. Expected sequence and carry values are reduced
to one "older than the last write" bit per copy of a record. The pipeline
model leaves out the index, the key array, generations, the dropped range
(held in the same flops as drop-flow), aging of more than one way, more than
one outstanding miss or write-back, and the TCP case table. Neither model
covers the release scheduler beyond links and drop-flow hand-down.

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
     - DRAM byte address of record 0, 64 MB aligned
   * - ``FLOW_SWEEP_INTERVAL``
     - RW
     - cycles between table sweep reads, reset 64, 0 stops the sweep
   * - ``STATUS.ready``
     - RO
     - set when the index reset sweep has ended (already in the map)
   * - Counters
     - RO
     - every counter of `Counters`_, 64 bits, in the counter block
