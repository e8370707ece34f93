Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. Each row below is a fault they showed with a
concrete case, what the plan does about it, and the test or run that covers
it. DR-01 to DR-11 came from the first review. DR-12 was found while the plan
was being fixed, and DR-13 to DR-15 are hazards the plan already handled that
still need a test. DR-16 to DR-21 came from a second review of the plan and
the requirements. The matching tables, outputs, carry and flow placement were
then revised, and a review of that revision gave DR-22 to DR-26. A review
of the flow tracker's cache tags in a RAM, the 32 packets a slice keeps in
flight and the deeper queue in front of the tracker gave DR-27 to DR-30.
The design as built already handled DR-29 and DR-30. The review of the
third revision, after the flow tracker's rework, gave DR-31 to DR-34 on
ordering through false matches, the cost of a miss, the overload policy at
the tracker's head and the cache's per-entry writes, and DR-35 on the
dispatcher's carry acknowledge. After the chain resolver missed the clock
in layout on the handover of a continued flow, that handover was given a
register and the timing sign-off of units laid out apart was written
down. The review of that revision gave DR-36 and DR-37 on the saved carry
behind the register and DR-38 on port budgets.

A test named here exists in the repository. A test marked "known failure"
is registered and listed in ``dv/known_failures.txt`` with the reason it
fails, and the README's known issues list it. Top-level tests run with the
flow tracker in the top level and the DRAM model at 150 ns with reordered
responses.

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
     - Ranges are (lo, hi, target), nested innermost first, up to 16 for a
       pair key in a separate range memory (see DR-17 for the revision).
     - ``test_compiler.py`` (``test_directed_sets`` with the DR-02 set, nested and periodic families), ``slice_directed``, ``slice_review_endings``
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
     - ``slice_carry`` and ``engine_smoke`` (sequence and image-generation tag mismatches), ``flow_tcp_cases`` and ``flow_mac_error`` (unit), ``top_flow_retransmit`` and ``top_flow_mac_error``
   * - DR-05
     - A lookup read the expected sequence before the previous packet's
       update, so a split signature was missed, and the in-flight count lost
       an update.
     - high
     - One read-modify-write stage per field with same-index forwarding.
     - ``make model`` (pipeline model), ``flow_basic`` and ``flow_joined_miss`` (same-flow packets back to back on a hit and on a joined miss), ``top_flow_back_to_back``, ``top_flow_joined_miss``
   * - DR-06
     - Single-port context arrays needed about 595 M accesses a second
       against 400 M, capping the tracker near 100 Mpps.
     - high
     - 1R1W arrays with at most two reads and two writes per packet,
       ownership fields in a register file.
     - ``flow_new_flows`` (4,096 new flows at 1.88 cycles a packet), ``top_flow_new_4096`` (4,096 new flows at 148.8 Mpps, ten slices), ``top_flow_eight_flows``
   * - DR-07
     - Early binding with flow affinity left two jumbo flows on one engine
       at 129% load while others idled, and a full engine queue blocked the
       dispatcher.
     - high
     - Late binding from per-flow ready lists, two-deep engine queues.
     - ``dispatch_random`` (oldest-first late binding, least-loaded choice, flow holds), ``top_flow_twelve_jumbos`` (twelve jumbo flows over ten slices, no loss)
   * - DR-08
     - A drop-flow verdict written after the next packet's lookup let that
       packet pass.
     - high
     - Every completion reads the flag, completions of a flow run in order,
       and the flag is handed down links at release.
     - ``make model`` (message model), ``flow_drop_flow`` (next packet looked up in the write window), ``top_flow_drop_flow``
   * - DR-09
     - A jumbo's cells could all land in one bank, and egress-first reads
       then starved an engine for 112 cycles.
     - high
     - Consecutive cells never share a bank, the write goes to the bank with
       the fewest urgent reads, an engine at its last cell of look-ahead
       beats egress, and the bounded wait is asserted. A frame starts only
       while the six emptiest banks hold room for a 9,216-byte frame, and the
       writer first avoids banks whose urgent reads have waited longest.
     - ``buffer_contend`` (11-cycle urgent bound), ``buffer_three_banks`` (bound with free cells in three banks), ``buffer_two_banks`` (frame starts held with free cells in two banks, then the bound with three), ``buffer_one_bank`` (frame starts held with free cells in one or two banks, bank rotation as the other banks refill), ``egress_jumbo``, ``engine_slow_buffer``, bound assertion in ``mgd_packet_buffer_chk``. ``buffer_thin_bank`` (a jumbo start held while a third bank is thin, then jumbos admitted at the limit under ten urgent engines), the ``urgent`` and ``urgent_spread`` proofs (bounded, 20 cycles)
   * - DR-10
     - Two live flows on one direct-mapped record displace each other, and a
       replacement with packets in flight handed drop-flow and carry to the
       new flow.
     - high
     - Flow generation bumped on replacement, stale completions only release
       ownership. The record addressing itself is replaced, see DR-19.
     - ``make model`` (message model), ``flow_displace_busy`` and ``flow_new_flows_full`` (displacement counted, flows with packets in flight never displaced), ``top_flow_new_4096_full``
   * - DR-11
     - One packet per flow in scan caps a flow at 12.8 Gb/s, so eight IMIX
       flows give an estimated 99.9th-percentile wait near 2,000 cycles.
     - high
     - None, the requirement fixes one packet per flow in scan. The target
       is checked over eight flows and over 1,024 flows. Over eight flows it
       is missed, and the miss is listed in the README's known issues.
     - ``top_imix_1024_latency`` and ``top_imix_8_latency``, both against
       1,200 cycles (the eight-flow case is a known failure)
   * - DR-12
     - Carry reads queued behind a lookup that was blocked on a set with
       every way in flight, so the cache deadlocked.
     - high
     - Completions, carry writes and carry reads never wait behind lookups.
     - ``make model`` (message model, deadlock check), ``flow_set_full`` (four ways in flight and a fifth flow), ``top_flow_set_in_flight`` (sets with every way in flight under new flows at line rate on the two-slice build, no frame lost)
   * - DR-13
     - A miss on a record whose write-back was not yet acknowledged could
       read stale DRAM data.
     - high
     - The miss waits for the write response.
     - ``make model`` (both models), ``flow_evict_remiss`` (delayed write responses), ``top_flow_evict_remiss`` and ``top_flow_evict_remiss_late`` (every new flow evicts a dirty record, with write responses up to 40 and up to 1,000 cycles late, no frame lost)
   * - DR-14
     - An epoch switch while a jumbo is mid-scan and its flow's next packet
       waits.
     - medium
     - The engine stamps the epoch at take, the carry's image generation
       starts the next packet at the root, and a load waits until its epoch
       is unused.
     - ``slice_epoch`` (switch while a jumbo is mid-scan), ``engine_smoke`` (two switches in flight), ``table_manager_pnr``, ``top_flow_epoch_switch``. Formal epoch proof not built yet
   * - DR-15
     - Alert records could become visible after the producer index.
     - medium
     - The producer index moves only after the write responses.
     - ``alert_random``, ``alert_random_slow_drain`` and ``alert_ring_switch`` (records checked when the producer index moves, delayed write responses), ``top_alert_late_responses``
   * - DR-16
     - Signature EVILCODE (drop) split across two segments. The second
       segment is dropped, but its lookup already moved the expected
       sequence. The sender resends it, it is classed as an old
       retransmission, scanned without carry-in, and passes.
     - high
     - The completion of a dropped TCP segment adds its sequence range to
       the flow's dropped range, the hull of every segment the flow dropped,
       and every later completion that overlaps it is dropped and counted.
       A second drop of the flow therefore does not let the first one's
       resend through.
     - ``make model`` (dropped range), ``flow_dropped_range`` and
       ``flow_dropped_resend`` (unit), ``side_range`` (proof),
       ``top_flow_dropped_range``, ``top_flow_drop_hull``
   * - DR-17
     - The tables hold about two chunks per signature. 8,192 signatures of
       20 bytes that share no chunks need 40,960 chunks, and 128-byte
       signatures need up to 262,144. The range slots alone exceed the
       4 Mbit lane budget.
     - high
     - States are 18 bits and every table is sized for 8,192 signatures of
       128 bytes. A state-indexed continuation table holds the transitions
       that unrelated prefixes need, and outputs sit in flattened lists
       behind an output detector. One lane and epoch needs 42.8 Mbit, about
       428 MB for the whole full-size block.
     - ``test_compiler.py`` (8,192 x 20 and 8,192 x 128 bytes with no shared chunks at full size, their 1,024-signature analogues, the generated 8,192 set), ``slice_review_distinct``, RAM bits per run in ``make synth``
   * - DR-18
     - Five signatures user.php?, auth.php?, shop.php?, view.php? and
       edit.php? share one suffix key and need five slots of four. Nine
       12-byte signatures sharing their last eight bytes need nine pair
       slots of eight.
     - high
     - Outputs are looked up by state, and by state and suffix, and a state's
       own child comes from its continuation row, so common endings after
       unrelated prefixes need no range and no extra key.
     - ``test_compiler.py`` (``.php?`` endings, nine and 1,000 shared endings), ``slice_review_endings``
   * - DR-19
     - One million live flows in 1,048,576 direct-mapped records: about 61%
       share a record, so split signatures are missed and drop-flow is lost
       when flows displace each other.
     - high
     - The on-chip index holds 2,097,152 entries of fingerprint and record
       number in two banks of 131,072 rows of eight, records come from a
       free pool, and a 64-entry stash takes the rare flow whose two rows
       are full (flow-tracking specification).
     - ``test_placement.py`` (1,000,000 flows over five seeds: no stash use, no displacement), ``flow_stash``, ``flow_new_flows_full`` (displacement counter), ``top_flow_new_4096_full``
   * - DR-20
     - A frame with a corrupted sequence number and a bad FCS moved the
       expected sequence by 2^30 before its MAC error was known, and every
       later good segment was taken as an old retransmission.
     - high
     - The descriptor is issued after the last beat with the MAC error.
       Only packets that are scanned update the sequence and carry.
     - ``parser_pcaps`` (MAC-error frames), ``flow_mac_error`` (unit), ``top_flow_mac_error``, ``top_flow_unscanned``
   * - DR-21
     - After a reset the image generation restarts, so a DRAM record written
       before the reset matched the new image's generation and fed a stale
       chain state into the scan.
     - high
     - The on-chip flow index is cleared after reset before ingress opens,
       and a record is only read through a valid index entry.
     - ``flow_reset_dram`` (unit), ``top_flow_reset_mid`` (reset with records in DRAM, then the flows resumed), ``top_flow_reset_resume``
   * - DR-22
     - A state's outputs came from the continuation row read in the next
       cycle, so a whole-chunk match ending on a packet's last byte was lost
       when the next packet started at once.
     - high
     - The output detector is keyed by the new state after each step, outside
       the loop, so the last step of a packet reports its outputs like any
       other.
     - ``test_matcher.py`` (``test_dr22_whole_chunk_on_last_byte_reported_once``), ``slice_review_carry`` (back-to-back packets of the same and of other flows)
   * - DR-23
     - Fixed widths still reject legal sets: 17 parents of ``.php`` each
       branching to ``?id=`` and ``?op=``, nested runs of 0x90 of 4 to 36
       bytes (9 in one list), and ``EVIL`` nested in 32,764 states against
       16,384 list entries.
     - high
     - Limit. 16 ranges per key with balanced continuation rows, so the first
       set compiles. 65,536 list entries and 32,768 suffix keys, so the third
       compiles. State lists stay at 8 and suffix lists at 4, and the second
       set is rejected naming the state (interface specification, section
       Limits).
     - ``test_compiler.py`` (``test_dr23_*``), ``slice_review_endings`` (17 parents and ``EVIL`` nested at the ``make pnr`` size)
   * - DR-24
     - A 2-byte short detector of 4,096 strings could not hold 8,192
       six-byte signatures of one chunk and two distinct bytes.
     - high
     - Short 2 and short 3 detectors hold 8,192 strings each (1,024 in the
       ``make pnr`` build).
     - ``test_compiler.py`` (``test_dr24_six_byte_signatures``)
   * - DR-25
     - Cuckoo relocation needs each moved flow's key from DRAM, and 4,096
       new flows at 95% load put about 2,700 flows into a 64-entry stash.
     - high
     - No relocation. The index has twice as many entries as records, and
       pending installs are forwarded to lookups of the same rows.
     - ``test_placement.py``, ``flow_new_pair`` (two back-to-back packets of one new flow), ``flow_new_flows_full``, ``top_flow_new_4096``, ``top_flow_new_4096_full`` (new flows past the ``make pnr`` pool, displacements counted) and ``top_flow_back_to_back``
   * - DR-26
     - A SYN or a short first segment left invented carry bytes, so a next
       segment starting ``01`` matched ``00 00 00 01``.
     - high
     - The carry holds a count of valid bytes (0 to 3), set to 0 by a SYN and
       a new flow, and windows that start before the first valid byte are
       masked.
     - ``test_matcher.py`` (``test_dr26_*``), ``slice_review_carry``, ``slice_continue_split``, ``top_flow_syn_carry``
   * - DR-27
     - A reset came while a cache way waited for a DRAM read. With the tags
       in a RAM, the way stayed valid and pending after reset, the index clear
       gave its record to a new flow, and that flow's lookup joined a miss
       whose read ID no longer existed and waited for ever. A way left valid
       but not pending gave a new flow the old flow's key and carry.
     - high
     - Every tag row is written invalid, with its ownership fields cleared,
       during the index clear after reset, before ingress opens.
     - ``top_flow_reset_pending`` (reset 1,500 cycles into a DRAM stall with
       record reads outstanding and dirty ways, then 1,200 new flows on the
       same records and the old flows again)
   * - DR-28
     - With DRAM at 400 ns, 32 misses carry about 80 Mpps against 148.8 Mpps.
       The buffer passed its threshold, but the packets the policy would take
       waited behind thousands of descriptors that each needed a record read,
       the buffer filled and the MAC lost frames the block never counted.
     - high
     - Past ``OVERLOAD_THRESHOLD`` a lookup that misses the cache takes the
       overload policy at the tracker's head, with no DRAM read and no way
       (counters 59 and 60). Order holds, because a flow with an unreleased
       packet keeps its cache entry.
     - ``top_dram_slow_open``, ``top_dram_slow_closed`` (DRAM at 400 ns,
       returning flows that miss at line rate, every frame and counter
       accounted for, no frame lost), ``top_dram_stall_imix`` (DRAM
       responses held for 2,000 cycles under IMIX at line rate), and the
       tracker's side alone in ``flow_overload`` and the dispatcher's in
       ``dispatch_random``. In the two top-level tests the buffer never
       passes the threshold, because the 8,192-entry queue in front of the
       tracker absorbs the backlog, so counters 59 and 60 stay 0 there.
       ``top_flow_head_shed_open`` and ``top_flow_head_shed_closed`` lower
       the threshold inside a DRAM stall, so the head sheds, and the
       lookups parked on open reads leave the tracker after it.
       ``flow_stall_shed`` checks at the tracker that they leave tracked
   * - DR-29
     - At 148.8 Mpps of new TCP flows that each evict a dirty record, the
       check, the dropped-range read at completion and the write-back would
       take three reads a packet from one array, above its port's rate.
     - medium
     - None needed. The dropped range has its own array.
     - ``top_flow_new_drop`` (4,096 new flows at line rate, each evicting a
       dirty record, three in four with a drop verdict, no frame lost)
   * - DR-30
     - Every 64-byte packet at 148.8 Mpps alerts, 9.5 GB/s of records against
       6.4 GB/s of the host master. If the alert DMA held verdicts back,
       release would stop and the buffer would fill.
     - high
     - None needed. Records wait in a 64-record queue, and a record that
       finds it full is dropped and counted (counter 54). No verdict waits.
     - ``top_alert_line_rate`` and ``top_alert_line_rate_ten`` (every packet
       alerts with host writes held until every frame has left: 65 records
       written and the rest counted in counter 54). The two-slice test is a
       known failure on its latency bound, because two slices fall behind
       the line rate of minimum-size frames
   * - DR-31
     - Flow F's first candidate is another flow's cached record with F's
       fingerprint. F's first packet false-matches it, goes back and parks on
       a miss for F's own record, and the next eight packets of F hit the
       other record and are held on every trip round the index. The
       four-entry rematch queue, I0, I1 and both places of I2 fill, C0 cannot
       send the hit at the head of I2 back, and the queue only drains into
       I0: the tracker hangs. With more than eight lookups on their way back
       at once, the ninth went back unordered.
     - high
     - Every admitted lookup owns one of 64 return slots until it leaves C1
       with a result, and admission waits for a free slot, so a lookup that
       goes back always has a place. The slot holds the whole lookup in a
       RAM, and an age matrix filled at admission gives, for each lookup, the
       older lookups of its rows and fingerprint. A held lookup waits in its
       slot until those have left, without circling the index, and slot
       lookups re-enter ahead of new admissions. The rematch queue is gone.
       The checker asserts admission into a free slot, a slot for every
       lookup that goes back and no result while an older lookup of its rows
       holds a slot.
     - ``flow_held_behind_miss`` (DRAM at 60 cycles), ``_slow`` (160 cycles,
       400 ns), ``_busy`` (output ready 30% of cycles), with 21 lookups back
       at once, and ``flow_return_burst`` (23 back at once, one install per
       new flow). On the RTL before the slots these four fail only on their
       check that more than eight lookups go back at once (7 at most there),
       because that tracker admitted nothing while a lookup sat in its
       rematch queue, and the hang was not reproduced
   * - DR-32
     - F is cached with a jumbo packet in scan, and an idle, uncached record
       with F's fingerprint is F's first candidate. Past the overload
       threshold, F's next packet misses on that record and is shed at the
       tracker's head, so it leaves unscanned ahead of the packet in scan and
       past F's drop-flow flag.
     - high
     - The index marks a result that has more candidates behind it, and the
       overload policy at the head takes only a new flow or a miss on the
       last candidate. A miss on an earlier candidate reads the record,
       fails the key compare and goes back.
     - ``flow_overload_candidate`` (fail-open and fail-closed; fails on the
       RTL before the change, where the packet is shed)
   * - DR-33
     - One million flows of minimum-size packets, so nearly every lookup
       misses. A miss took three C0 cycles (lookup, fill, replay), 1.12 C0
       cycles a cycle at 148.8 Mpps, so the tracker topped out near
       133 Mpps and the buffer reached its threshold.
     - high
     - A fill enters C0 together with the first packet parked on its miss,
       which C1 checks against the DRAM record itself, so a miss costs two C0
       cycles. Second copies of the carry and range arrays, read only for
       write-backs, keep a dirty eviction from waiting out the side path.
     - ``flow_miss_rate`` (8,192 packets over 7,000 flows whose records are
       all in DRAM, at the ``make pnr`` size: 2.40 cycles a packet and 32
       misses in flight at the peak; 3.64 cycles on the RTL before the
       change)
   * - DR-34
     - C0 allocates set 5 way 2 in the cycle in which a release notice takes
       set 900 way 2 to zero packets in flight. With idle, dirty and pending
       in the tag row RAM, both would need its single write port for way 2,
       and a release notice takes no backpressure.
     - high
     - The row RAM keeps valid and tag, written by C0 and the aging sweep
       only. Idle, dirty, pending and the generation are per-entry flops
       that C0 and C1 write a cycle late from registers, forwarded to every
       reader of the entry, and an entry with such a write pending is never
       a victim. The generation stays in the flops rather than in the row RAM
       because C1 changes it when it restarts a timed-out or untrusted flow.
       The checker asserts that no entry with packets in flight or an open
       miss is evicted, taken over or aged out.
     - ``flow_way_race`` (allocations and release notices on the same way of
       different sets in the same cycle, 30,040 times in one run, with
       ``a_no_evict_in_flight`` on). The race cannot arise on the RTL before
       the change, which kept these bits out of the row RAM
   * - DR-35
     - The carry acknowledge names its job by a tag (slice and place index)
       instead of the packet ID. If a place were freed at its verdict while
       its carry write was still unacknowledged, a new job could take the
       place, and the late acknowledge would clear the new job's pending
       flag. The new job's flow would then be released before its own carry
       was written, and the next packet on another slice would read a stale
       carry.
     - medium
     - A place is freed only when its verdict is taken, and a slice gives up
       the verdict of its head job only after that job's acknowledge, so a
       place is freed after both. The checker asserts it
       (``a_place_freed_after_ack``), and that every acknowledge names a
       place in use with its carry write outstanding
       (``a_ack_names_pending_place``).
     - ``dispatch_random``, ``dispatch_random_seed5`` and
       ``dispatch_random_pnr``, phase "acknowledges after the verdict":
       acknowledges held 100 to 300 cycles past the scan while verdicts are
       ready at once, in order within a slice and interleaved across slices.
       About half of the 4,000 jobs are acknowledged after their verdict was
       ready, the phase fails below a third, and the testbench fails a job
       whose tag names a place still held. Both assertions are on in every
       test that builds the dispatcher
   * - DR-36
     - Slice E ends F.P1, whose payload ends ``EVIL``, then scans G.Q1 and
       G.Q2, whose end states pass the handover register. F.P2 (``CODE...``)
       arrives within 40 cycles and goes to E. If the register were the only
       store, E would load G's states into F.P2, so ``EVILCODE`` would be
       missed, or G would plant a match in F when the sender aligns both
       flows' sequence numbers. The same holds with an old retransmission of
       F between P1 and P3.
     - high
     - The handover register is a pipeline stage behind the slice's saved
       carry and holds no carry of its own. Only a packet with a carry-out
       writes the saved carry, and only a job that the dispatcher marks, by
       flow, as continuing that packet's flow reads it. A flow whose saved
       carry was overwritten waits for its own acknowledge and reads the
       tracker's copy.
     - ``slice_handover_overwritten`` (F, G, G, F and F, an old
       retransmission of F, F on one slice, expected events from the
       reference model) and ``top_flow_chain_return`` (the same at the top
       level, with a jumbo of a third flow holding one slice, and at least 32
       of 48 blocks coming back to their slice behind the other flow)
   * - DR-37
     - Signatures ``ABCDEFGH`` and ``ZZZZABCDQQQQ``. P1 ends
       ``...ZZZZABCD``, and P2 continues on the same slice with ``EFGH`` at
       that alignment. Only the pair entry (``ABCD``, ``EFGH``) leads to
       ``ABCDEFGH``, and the pair key is formed several cycles before the
       step. If only the step moved by the added cycle, P2's pair key would
       use a stale chunk ID and the match would be lost.
     - high
     - The whole continued packet starts one cycle later, its feed-forward
       lookups included, so the pair key of its first chunk sees P1's last
       chunk ID. The checker asserts that a forwarded packet never
       starts in the cycle after the last window of a packet that saves its
       carry (``a_forward_handover`` in the scan feeder's checker).
     - ``slice_handover_pair`` (all four alignments, back to back and with a
       packet of another flow between) and ``top_flow_chain_split`` (the same
       at the top level). ``slice_handover_rate_minimum`` and
       ``slice_handover_rate_jumbo`` run one flow alone on one slice at the
       rate the model predicts
   * - DR-38
     - The dispatcher's grant to a slice, or the table manager's broadcast
       of image words to every lane's RAMs, leaves one unit and enters
       another. With a port budget of 500 ps at each end, two units that
       each meet their own layout may together need far more than a cycle,
       and the wire between them lies in no layout run.
     - medium
     - Every unit is laid out against 2,000 ps of output delay and 800 ps of
       input delay, so the two ends of a connection leave the wire 300 ps,
       which in practice needs registered unit outputs. The minimum delays
       meet (a source holds its outputs 50 ps, the sink relies on 50 ps),
       every unit takes 30 ps of hold uncertainty for the skew between
       units, and the reset from the synchronizer has a budget of its own,
       timed as recovery and removal in each unit's layout. The full top's
       synthesis estimate also times these paths whole. No top-level
       assembly of the laid-out units is made.
     - ``make pnr`` of the units under the new budgets and ``make synth
       SYNTH_ONLY=top`` (see the synthesis results, Port budgets). The units
       that still miss are listed in the README's known issues
