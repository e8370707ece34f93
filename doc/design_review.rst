Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. Each row below is a fault they showed with a
concrete case, what the plan does about it, and the test or run that covers
it. DR-01 to DR-11 came from the first review. DR-12 was found while the plan
was being fixed, and DR-13 to DR-15 are hazards the plan already handled that
still need a test. DR-16 to DR-21 came from a second review of the plan and
the requirements.

A test named here exists in the repository. "Not built yet" means the unit
or the test does not exist on main, and the README's known issues list it.

.. list-table::
   :header-rows: 1
   :widths: 7 35 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - DR-01
     - Events went through a FIFO drained at one a cycle. Nested short
       signatures ("a", "ab", "abc", "abcd", "bcd") give five events in one
       cycle, and a 1-byte signature on a zero run gives four a cycle for a
       whole packet, so events were lost.
     - high
     - Each signature's rule travels with its output entry. All events of a
       cycle are qualified in parallel, folded by a priority tree, counted
       by population counts and recorded by per-cycle compaction. There is
       no FIFO.
     - ``slice_dr01`` (nested short signatures, zero run with a later drop signature, flood then one-event packet), ``verdict_random`` (floods of every slot)
   * - DR-02
     - Exceptions of the form (lo, hi, delta) give n states n targets. With
       ABC, XiAB (i = 1 to 4) and YjB (j = 1 to 5), the pair (B, C) needed
       five exceptions, so a 10-signature image was rejected.
     - high
     - Exceptions are (lo, hi, target, relative), nested innermost first,
       8 slots in a pair entry and 4 in a suffix entry.
     - ``test_compiler.py`` (the DR-02 set, nested and periodic families), ``slice_directed``
   * - DR-03
     - Head cells are reused as packet IDs. A stale link from flow F's next
       packet pointed at flow G's new packet, which then had two successors.
     - high
     - The packet ID is the head cell and an allocation generation. Links
       match both, and one successor per packet is asserted.
     - ``release_reuse``, ``release_reuse_seed2``, single-successor assertion in ``mgd_release_chk``
   * - DR-04
     - Carry followed engine-queue order, so an old retransmission or
       another flow's packet fed the wrong carry into the next segment, and
       a 1-bit epoch tag aliased after two switches.
     - high
     - Only packets with carry-out write the carry, tagged with the next
       sequence number and a 16-bit image generation, and every carry-in
       checks both.
     - ``slice_carry`` and ``engine_smoke`` (sequence and image-generation tag mismatches). The retransmission and MAC-error cases need the flow tracker: not built yet
   * - DR-05
     - A lookup read the expected sequence before the previous packet's
       update, so a split signature was missed, and the in-flight count lost
       an update.
     - high
     - One read-modify-write stage per field with same-index forwarding.
     - ``make model`` (pipeline model). RTL not built yet
   * - DR-06
     - Single-port context arrays needed about 595 M accesses a second
       against 400 M, capping the tracker near 100 Mpps.
     - high
     - 1R1W arrays with at most two reads and two writes per packet,
       ownership fields in a register file.
     - not built yet (flow tracker)
   * - DR-07
     - Early binding with flow affinity left two jumbo flows on one engine
       at 129% load while others idled, and a full engine queue blocked the
       dispatcher.
     - high
     - Late binding from per-flow ready lists, two-deep engine queues.
     - ``dispatch_random`` (oldest-first late binding, least-loaded choice). Twelve jumbo flows: not built yet (needs flows)
   * - DR-08
     - A drop-flow verdict written after the next packet's lookup let that
       packet pass.
     - high
     - Every completion reads the flag, completions of a flow run in order,
       and the flag is handed down links at release.
     - ``make model`` (message model, drop-flow). RTL not built yet
   * - DR-09
     - A jumbo's cells could all land in one bank, and egress-first reads
       then starved an engine for 112 cycles.
     - high
     - Consecutive cells never share a bank, an engine at its last cell of
       look-ahead beats egress, and the bounded wait is asserted.
     - ``buffer_contend`` (11-cycle urgent bound), ``egress_jumbo``, ``engine_slow_buffer``, bound assertion in ``mgd_packet_buffer_chk``
   * - DR-10
     - Two live flows on one direct-mapped record displace each other, and a
       replacement with packets in flight handed drop-flow and carry to the
       new flow.
     - high
     - Flow generation bumped on replacement, stale completions only release
       ownership. The record addressing itself is replaced, see DR-19.
     - ``make model`` (message model). RTL not built yet
   * - DR-11
     - One packet per flow in scan caps a flow at 12.8 Gb/s, so eight IMIX
       flows give an estimated 99.9th-percentile wait near 2,000 cycles.
     - high
     - None, the requirement fixes one packet per flow in scan. The target
       is measured over 1,024 flows and the eight-flow figure is reported
       beside it.
     - ``top_imix_1024_latency`` and ``top_imix_8_latency``, without flows yet (README, known issues)
   * - DR-12
     - Carry reads queued behind a lookup that was blocked on a set with
       every way in flight, so the cache deadlocked.
     - high
     - Completions, carry writes and carry reads never wait behind lookups.
     - ``make model`` (message model, deadlock check). RTL not built yet
   * - DR-13
     - A miss on a record whose write-back was not yet acknowledged could
       read stale DRAM data.
     - high
     - The miss waits for the write response.
     - ``make model`` (both models). RTL not built yet
   * - DR-14
     - An epoch switch while a jumbo is mid-scan and its flow's next packet
       waits.
     - medium
     - The engine stamps the epoch at take, the carry's image generation
       starts the next packet at the root, and a load waits until its epoch
       is unused.
     - ``slice_epoch`` (switch while a jumbo is mid-scan), ``engine_smoke`` (two switches in flight), ``table_manager_pnr``. Formal epoch proof not built yet
   * - DR-15
     - Alert records could become visible after the producer index.
     - medium
     - The producer index moves only after the write responses.
     - not built yet (alert DMA)
   * - DR-16
     - Signature EVILCODE (drop) split across two segments. The second
       segment is dropped, but its lookup already moved the expected
       sequence. The sender resends it, it is classed as an old
       retransmission, scanned without carry-in, and passes.
     - high
     - The completion of a dropped TCP segment records its sequence range
       in the flow context, and every later completion that overlaps it is
       dropped and counted.
     - ``make model`` (dropped range). RTL not built yet
   * - DR-17
     - The tables hold about two chunks per signature. 8,192 signatures of
       20 bytes that share no chunks need 40,960 chunks, and 128-byte
       signatures need up to 262,144. The range slots alone exceed the
       4 Mbit lane budget.
     - high
     - Not fixed. The capacities stay as the specification states and the
       compiler rejects an image that exceeds one, naming it. Sizing the
       tables for 32 chunks a signature changes the slice structure and its
       80 lane-epoch copies, and is listed as a known issue.
     - ``test_compiler.py`` (8,192-signature set, expected failure, and the chunk-capacity rejection)
   * - DR-18
     - Five signatures user.php?, auth.php?, shop.php?, view.php? and
       edit.php? share one suffix key and need five slots of four. Nine
       12-byte signatures sharing their last eight bytes need nine pair
       slots of eight.
     - high
     - Not fixed. The compiler rejects such an image by name. Moving
       outputs out of the slot lists is listed as a known issue.
     - ``test_compiler.py`` (the ``.php?`` set and nine 12-byte signatures rejected by name, sled lengths as an expected failure)
   * - DR-19
     - One million live flows in 1,048,576 direct-mapped records: about 61%
       share a record, so split signatures are missed and drop-flow is lost
       when flows displace each other.
     - high
     - Records are kept in buckets of four with two candidate buckets and an
       on-chip fingerprint index, so a miss still reads one record (flow
       tracking specification).
     - not built yet (flow tracker), displaced share computed in the flow-tracking specification
   * - DR-20
     - A frame with a corrupted sequence number and a bad FCS moved the
       expected sequence by 2^30 before its MAC error was known, and every
       later good segment was taken as an old retransmission.
     - high
     - The descriptor is issued after the last beat with the MAC error.
       Only packets that are scanned update the sequence and carry.
     - ``parser_pcaps`` (MAC-error frames), ``dispatch_random``. Flow update rule not built yet
   * - DR-21
     - After a reset the image generation restarts, so a DRAM record written
       before the reset matched the new image's generation and fed a stale
       chain state into the scan.
     - high
     - The on-chip flow index is cleared after reset before ingress opens,
       and a record is only read through a valid index entry.
     - not built yet (flow tracker)
