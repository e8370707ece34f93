Formal verification
===================

``make formal`` proves a small set of properties with SymbiYosys that random
simulation is most likely to miss: the order of a flow's packets, that a
buffer cell or a cached flow record has exactly one owner, that nothing is
lost or handed out twice, that a table load never touches an epoch a packet
still uses, that a flow's lookups leave the flow tracker in order through
false matches, and that a waiting reader, a carry write or a lookup in its
return slot is served within a bound. Each proof runs on one unit, or on two units that work together,
inside a small environment module in ``dv/formal``. The environment drives
the inputs freely, constrains them only by what the neighbouring units
promise, and tracks what it has sent so that it can judge what comes out.
The same properties are written again as concurrent assertions in the bound
checkers in ``dv/checkers``, so every Verilator test and the four-state runs
below check them as well.

The proofs read the RTL unchanged. Where a proof runs at a reduced size, its
``.sby`` file edits the copy of ``mgd_pkg.sv`` (and for the cache proofs
``mgd_flow_pkg.sv``) in the proof's own work folder and checks that the edit
took. The ``returns`` proofs set ``RETURN_SLOTS`` there in the same way.
Yosys's SystemVerilog reader (``read_slang``)
takes only immediate assertions or a clocked ``assert property`` of one
expression, so the environments use immediate assertions, and the checkers
hold the concurrent form under the same assertion names.

The ``epoch``, ``slice_epoch``, ``urgent`` and ``urgent_spread`` proofs
leave parts of the design out. Their ``.sby`` files name those modules as
black boxes (``--blackboxed-module``), and ``cutpoint -blackbox`` turns every
output of theirs into a free input, so the proof holds for anything they
could send. The ``epoch`` proof also frees one register of the table manager
(``abstract -state`` on ``words_left_q``), which lets a load end after any
number of words. Freeing state only adds behaviour, so a proof that passes
holds for the real unit. A failure has to be checked by hand against the
real unit, and we read each trace below against the RTL.

Proofs
------

A full proof holds for every trace. A bounded proof holds for every trace up
to the stated number of cycles after reset, and says nothing beyond it. A
proof that ends undecided, times out or cannot run fails the target. A proof
listed as ``formal_NAME`` in ``dv/known_failures.txt`` is still run. A failed
assertion in it is reported but does not fail the target, while a time-out
or an error still does.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Properties
     - Size
     - Engine
     - Result
     - Seconds
   * - ``free_list``
     - ``mgd_buffer_free_list``
     - ``a_take_unused`` (a cell is handed out only while no frame holds it),
       ``a_cells_conserved`` (free cells plus held cells equal the bank's cells),
       ``a_take_when_valid``
     - 8 cells, 2-bit generations
     - smtbmc, yices
     - full, k-induction of depth 10
     - 223
   * - ``arbiter``
     - ``mgd_buffer_read_arbiter``
     - ``a_urgent_free_wait`` (an urgent reader waits for at most 9 cycles in
       which the writer leaves its bank free)
     - full size, 10 engines and egress over 8 banks
     - abc pdr
     - full
     - 62
   * - ``cache``
     - ``mgd_flow_cache``
     - ``a_owned_kept`` (an entry with packets in flight keeps its valid bit
       and tag into the next cycle, so it is neither evicted, aged out nor
       taken over)
     - 2 sets of 4 ways over 8 records, 2 misses, 4 head cells, an aging
       step every 2 cycles
     - abc pdr
     - full
     - 59 (alone)
   * - ``cache_age``
     - ``mgd_flow_cache``
     - ``a_owned_kept``, to a depth that holds two passes of the aging sweep
     - as ``cache``
     - abc bmc3
     - bounded, 28 cycles
     - 139 (alone)
   * - ``side``
     - ``mgd_flow_side``
     - ``a_carry_ack_bound`` (a carry write is acknowledged within SLICES + 2
       cycles, 4 here)
     - 2 slices, 4 head cells, 2 sets of the cache
     - abc pdr
     - full
     - 4
   * - ``side_range``
     - ``mgd_flow_side``
     - ``a_range_overlap`` (a completion's packet overlaps the dropped range
       exactly as the flow-tracking specification's rule says) and
       ``a_range_hull`` (a dropped packet widens the range to the hull, or
       replaces it when the hull reaches 2^31 bytes), for any range read
     - as ``side``
     - smtbmc bitwuzla, induction
     - full
     - 6
   * - ``release``
     - ``mgd_release``
     - ``a_release_in_flow_order`` (a packet leaves after the predecessor it was
       linked behind), ``a_release_linked`` (only a linked packet leaves, and
       once), ``a_release_after_verdict``, ``a_release_progress`` (while a packet
       is ready, one leaves within 2 cycles unless the drop output is held)
     - 4 head cells, 2-bit generations and lengths, 1 slice
     - abc bmc3
     - bounded, 17 cycles
     - 386
   * - ``release_chain``
     - ``mgd_release``
     - as ``release``, for one flow of four packets linked in turn on head
       cells 0 to 3
     - as ``release``
     - abc bmc3
     - bounded, 22 cycles
     - 168 (alone)
   * - ``order``
     - ``mgd_dispatch_order``
     - ``a_append_in_flow_order`` (a packet becomes eligible for scan only after its
       predecessor finished), ``a_append_pending`` (once, and only a linked
       packet)
     - 4 head cells, 2-bit generations, 1 slice
     - abc bmc3
     - bounded, 16 cycles
     - 57
   * - ``epoch``
     - ``mgd_table_manager`` with one ``mgd_engine_slice``, the slice's scan
       lanes, chain resolver and verdict unit cut
     - ``a_write_idle_epoch``, ``a_seed_idle_epoch`` and ``a_range_idle_epoch``
       (a load writes table words, seeds and port ranges only into an epoch
       that is not active and that no packet in the slice holds),
       ``a_switch_idle_epoch`` (a switch goes to an epoch no packet holds),
       and the properties of ``slice_epoch``
     - ``make pnr`` tables, 1 slice, 4 head cells, 2-bit generations, load
       length free
     - abc bmc3, 17 cycles
     - bounded, 17 cycles
     - 684
   * - ``slice_epoch``
     - ``mgd_engine_slice`` alone, cut as in ``epoch``, with the active epoch
       free in every cycle
     - ``a_window_epoch`` and ``a_context_epoch`` (every window of a packet,
       and so every lookup it starts, carries the epoch stamped at its
       take), ``a_busy_covers`` (an epoch stamped on a packet in the slice
       counts as busy), ``a_window_in_flight``, ``a_window_first``
     - as ``epoch``
     - abc bmc3
     - bounded, 12 cycles
     - 66
   * - ``urgent``
     - ``mgd_packet_buffer`` with the writer and the arbiter, the free lists,
       the free walker and the RAMs cut
     - ``a_urgent_wait_bound`` (an urgent engine read waits at most 11
       cycles)
     - 8 banks of 2 cells, 10 engines and egress
     - abc bmc3, 20 cycles
     - bounded, 20 cycles
     - 375
   * - ``urgent_spread``
     - as ``urgent``
     - ``a_urgent_wait_bound``, with three free lists offering a cell at
       every take
     - as ``urgent``
     - abc bmc3, 20 cycles
     - bounded, 20 cycles
     - 425
   * - ``returns``
     - ``mgd_flow_returns``
     - ``a_result_in_order`` (no lookup leaves C1 with a result while an
       older lookup of its rows and fingerprint holds its slot),
       ``a_age_row_older`` and ``a_taken_slot_clear`` (an age row lists only
       older lookups of the same rows and fingerprint that are still in the
       tracker, and a freed slot's column is clear before the slot is taken
       again), ``a_admit_free``, ``a_reentry_waited``
     - 4 slots, 1-bit row numbers and fingerprints
     - abc pdr
     - full
     - 90 (beside ``returns_pick``)
   * - ``returns_pick``
     - ``mgd_flow_returns``
     - ``a_pick_wait_bound`` (a lookup in its slot is offered to the index
       within 2 × RETURN_SLOTS cycles, 8 here, once no older lookup of its
       rows and fingerprint holds a slot or is in C1), the invariants
       ``i_pick_turn`` and ``i_pick_read``, and the properties of
       ``returns``
     - 4 slots, 1-bit row numbers and fingerprints
     - abc pdr
     - full
     - 165 (beside ``returns``)

The seconds are the wall-clock time of each proof in the formal target of
one CI run (``.ci/run`` from a clean clone, 8 cores), with four proofs side
by side (``FORMAL_JOBS``) beside the lint and the simulations, at a load
average between 15 and 25. The whole target, with the four-state runs, took
696 seconds there. Each proof stops after 600 seconds
(``FORMAL_TIMEOUT``), or after the limit that its ``.sby`` file names in a
line ``# time-out:``, and a proof that stops counts as failed. The
``epoch`` proof names 1,800 seconds, because in a CI run beside the
simulations it did not reach 17 cycles within 600 (it took 684 seconds in
the run above, and 315 seconds alone at a load average of about 12). The
``returns`` and ``returns_pick`` proofs name 1,200 seconds, because each
took 281 to 591 seconds in CI runs and once went past 600 when the epoch
proof held a core longer. The
rows marked alone are new or changed since that CI run, and their seconds
come from one run of all twelve proofs one after another on the current RTL
(``FORMAL_JOBS=1 dv/formal/run.sh``), which passed every proof in 971
seconds in all. The formal target has not been run in CI with them yet.
The two ``returns`` proofs are newer still. Their seconds come from one run
of ``FORMAL_JOBS=2 dv/formal/run.sh returns returns_pick`` on a shared
machine at a load average of about 9 on 8 cores. At a load average of about
25, ``returns`` took 275 seconds and ``returns_pick`` 139 seconds alone.
The seconds of ``side_range`` come from ``FORMAL_JOBS=1 dv/formal/run.sh
side_range`` on a shared machine. Its properties are arithmetic on the
completion's registers, which induction closes in three steps and pdr took
minutes over, so it runs apart from ``side`` with its own engine.

Aging sweep
-----------

The cache proof shows that an entry with packets in flight keeps its valid
bit and tag. A sweep that ignored packets in flight, as F13 does, would
break that only over two of its passes, because it first marks a used entry
unused and frees it on a later visit, and a packet in flight marks its entry
used. With 8 entries and one step
every 4 cycles, as the testbench build has it, the second visit comes about
40 cycles after reset. pdr did not find F13 within 600 seconds, and a
bounded run of 14 cycles was far too short.

Both cache proofs therefore set ``AGE_STEP_CYCLES`` to 2 in their copy of
``mgd_flow_pkg.sv``. The step only has to outlast the read of the next
entry's tag row, which takes one cycle, so 2 is the shortest step the RTL
supports, and the full-size step of 64 cycles differs only in how long the
sweep waits. At that step F13 fails ``a_owned_kept`` with bmc3, reported in
cycle 25. The tag rows are cleared in cycles 1 and 2, a packet enters in
cycle 3, installs entry 0 in cycle 6 and is counted on it from cycle 7, when
the sweep unmarks the entry although the packet is still in flight. The
sweep then visits the other seven entries every second cycle, frees entry 0
in cycle 23, and the tag write shows in cycle 24. pdr with F13 at the same step ran 22 minutes without a result, so
``cache`` stays the full proof, and ``cache_age`` runs the same environment
with bmc3 to 28 cycles, two cycles past the trace, to decide the fault. If
the sweep comes to need more than one cycle to see an entry's state, the
step in both ``.sby`` files must grow with it, and the depth of
``cache_age`` by about 8 cycles for every cycle added to the step.

Epoch switch and table loads
----------------------------

A slice stamps the active epoch on a job in the cycle of its handshake, and
the feeder carries the stamp on every window of the packet. The slice counts
the packets it holds in each epoch, from the take to the departure of the
verdict, and the table manager starts a load only while no slice counts a
packet in its target epoch. The ``epoch`` proof checks all three together,
and ``slice_epoch`` checks the slice alone with the active epoch free in
every cycle, so that it holds however the table manager behaves. Both keep
their own record of each packet by head cell (taken, the epoch at the take,
last window seen) and compare the windows, the busy flags and every write
of the table manager against it.

The proofs cut the scan lanes, the chain resolver and the verdict unit, so
the lookups after the window stage are not in them. Those take the epoch
from the window's metadata through fixed delays. The verdict queue is fed by
the cut verdict unit, so the environment assumes that a verdict leaves once
per packet, after its last window, and carries its packet's stamp. The slice
checker asserts that same verdict epoch (``a_verdict_epoch``) in every
simulation, together with ``a_window_epoch``, ``a_context_epoch`` and
``a_stamped_busy``, and the table manager checker has ``a_seed_idle_epoch``,
``a_range_idle_epoch`` and ``a_switch_idle_epoch``. The proof watches the
first seed slot and the first port range of each epoch. Every other slot is
written under the same epoch term and differs only in its word address,
which the free load makes reachable in any order. The width of the slice's
epoch counts is not checked, because four head cells never fill them. They
are 6 bits wide (``BUSY_W``, sized from the 42 packets a slice can hold),
and the slice checker's ``a_epoch_count_range`` watches them in simulation.

pdr ran 13 minutes on ``slice_epoch`` without deciding, so it is bounded
like ``epoch``. The depth of both is explained under `Depth of the bounded
proofs`_.

The table manager registers the busy flags of both epochs
(``epoch_busy_q``) and picks the target's flag after the flop. A registered
flag of the target alone is not enough, because the target flips in the idle
cycle that takes ``TABLE_CTRL.start``. The first cycle in
``LOAD_WAIT_EPOCH`` would then see the flag of the last load's target, which
after a good load is the active epoch. With that single flag the ``epoch``
proof fails in 16 cycles on ``a_switch_idle_epoch``. In the bmc3 trace, a
packet is taken in epoch 0 in the cycle of the switch to epoch 1, and the
next start comes in the first cycle with epoch 1 active. Epoch 1 holds no
packet yet, so the stream into epoch 0 starts one cycle later with that
packet still in the slice, and with its free length the load ends at once
and switches to epoch 0 under it. With a real image it would write the seeds
and then the table words of epoch 0 while the packet reads them.

A flag one cycle old is still safe. Only the active epoch takes new packets,
and a packet taken in the last cycle before a switch is counted in the next
cycle, which is also the earliest cycle that can take a start.

The slice reads a copy of the active epoch that the table manager registers
a cycle after its own, so a job taken in the cycle after a switch is still
stamped with the old epoch and counted a cycle later. The table manager
therefore counts the idle epoch as busy for the two cycles after every
switch. In the ``epoch`` proof the slice reads that copy, and an epoch is
open to writes only while neither the table manager nor the slice's copy
has it active and the slice holds no packet of it. With the copies, ``epoch``
finds no failure in its 17 cycles (760 s) and ``slice_epoch`` none in its
12 (51 s), each run by ``dv/formal/run.sh`` one at a time on a loaded
machine. The unit test
``table_epoch_handover`` runs the case of the trace with a full image. It
starts the next load in the first idle cycle after a good load, keeps
packets of the target epoch in flight for 300 cycles, and checks that the
load reads and writes nothing of that epoch until they leave, and that its
first read then follows within 8 cycles (5 in the run).

With the flags split by epoch, bmc3 finds no failure in 17 cycles, which
holds the trace above. Each cycle takes several times as long as the one
before it (30 seconds for cycle 16 and 244 for cycle 17 in one run), so a
run to 20 cycles does not end within the 600-second limit, and abc pdr on
the same proof was stopped after 34 minutes, undecided at frame 16 with one
assertion proved.

Urgent reads and the writer
---------------------------

An engine that is down to its last cell of look-ahead marks its read urgent.
The arbiter serves urgent reads ahead of the others and round-robin among
them, and a bank that the writer uses in a cycle grants nothing. The
``arbiter`` proof bounds the wait of an urgent read to one grant to each
other engine, counted in cycles when the writer leaves the bank free. The
writer steers each new cell to the banks with the fewest urgent reads, but
it never takes the same bank twice in a row while another list holds a cell,
so the other cycles depend on the free lists.

The ``urgent`` proof puts the writer, the arbiter and the packet buffer's own
glue together, with the 8 banks and 10 engines of the full size and 2 cells
a bank. The free lists are cut, and the environment assumes only what the
free list proof shows: a list loses its offered cell only to a take, and
then offers its spare. Cells come back at any time. Engines and egress start
reading a cycle after reset, hold a read until it is granted, and egress is
never urgent.

Before the admission and steering rules of the interface specification
(section Streams) were changed, the proof failed in 15 cycles on the
admission case of ``buffer_thin_bank``. A frame was admitted while banks 1,
2 and 4 held cells, its first four beats emptied banks 1 and 4, and every
later beat went to bank 2, since inside a frame the writer takes the same
bank again rather than stop. An urgent engine on bank 2 then waited 12
cycles, behind grants to four other urgent engines and eight write cycles.
The ``urgent_spread`` proof, which adds the assumption that three free lists
offer a cell at every take, failed in 15 cycles as well, because the writer
took the bank with the fewest urgent reads of the cycle before, which could
be the bank of the engine that had waited longest.

Admission now needs room for a jumbo frame outside the two fullest banks, and
the writer first avoids banks whose urgent reads have waited 8, 4 or 2
cycles. With both rules, bmc3 finds no wait past 11 cycles in either proof to
20 cycles. Deeper runs did not end within the per-proof time-out, so the
bound is proved to 20 cycles only (see `Depth of the bounded proofs`_).

Note that the environment lets an engine read in any cycle. A real engine
learns each next cell from the read before it, two cycles later, so it reads
in consecutive cycles only across a packet boundary. The environment is
therefore wider than the design needs, and a wait that the proof rules out
within its 20 cycles is ruled out for real engines too.

Release and dispatch order
--------------------------

Both units pass links, verdicts and finishes through a read-modify-write
pipeline over tables indexed by head cell, and both environments keep their
own records by head cell. A full proof needs an invariant that ties each
table entry to the environment's record of that head, including the
operation in flight and the forwarded last write.

We tried twice to close both proofs. abc pdr ran 25 minutes on each, at the
sizes above, and ended undecided (release at frame 14, order at frame 13). It
ran 25 minutes again with 1-bit generations and lengths, which shrinks the
tables, and again decided neither (frames 14 and 12). k-induction cannot
close without such an invariant, since a wrong table entry can sit unread
for any number of cycles. So both proofs stay bounded, and their depth is
chosen to hold the longest chain of dependent operations over the four head
cells, as the next section explains.

Return slots
------------

Every lookup that the flow tracker admits owns a return slot until it
leaves C1 with a result, and its row of the age matrix lists the older
lookups of its rows and fingerprint that were in the tracker when it was
admitted. C0 decides from that row whether the lookup must be held behind an
older one that is on its way back, and a lookup waiting in its slot is
offered to the index again once no such older lookup is left. The two
``returns`` proofs check this on ``mgd_flow_returns`` alone.

The environment plays the hash stage, the index, the cache stage and C1 at
the level of slots. For each slot it keeps where the lookup is (in the
index, parked on a miss, in C1 or back in its slot), its rows, fingerprint
and tracked bit, whether it has gone back, its count of false matches, and
for each pair of slots which lookup was admitted first. It assumes only what
the neighbouring units do:

- The hash stage admits a lookup only while the unit offers a credit, and
  never in the cycle of a re-entry. A re-entry is taken only while one is
  offered.
- The index offers at C0 only a lookup that entered it at least one cycle
  before, and which lookup it offers, and when, is free. A re-entry may be
  held back by the index for any number of cycles.
- C0 holds the offered lookup exactly when ``index_hold`` is high, never
  makes a pass or an install while ``index_hold_wait`` is high, passes an
  untracked lookup, and parks only a tracked one. The lane of parked lookups
  takes only parked lookups, in any order, ahead of the index.
- C1 works as ``mgd_flow_c1`` does, with the key compare free. It takes
  the parked lookup when the lane takes one and the index's head otherwise,
  as the unit's copy of C1's slot expects. A held lookup goes back, a hit
  whose key does not match goes back or, at its fourth false match, passes
  untracked, and every other op leaves with a result.

The index copies a lookup's age row in I1 and clears the bit of each slot
as it frees, just as the unit clears its own row, so the row that reaches C0
is the unit's row of that slot. The environment therefore reads that row
through the I1 port in the cycle in which it offers the lookup at C0. In
every other cycle the I1 port reads any slot, and the age-row properties are
checked against the environment's own record of every row read.

Both proofs run with ``RETURN_SLOTS`` at 4 and with 1-bit row numbers and
fingerprints (``FLOW_ROW_W`` and ``FLOW_FINGERPRINT_W`` in the proof's copy
of ``mgd_pkg.sv``). The unit only compares rows and fingerprints for
equality, and their 3 bits give 8 values, so four lookups can still share or
differ in rows in every combination. With
2-bit row numbers and fingerprints, pdr had not decided
``a_result_in_order`` after 10 minutes (frame 20) in a first run, and after
about 3 minutes (frame 12) in a run with the memory mapped as below, and we
stopped both.

Each slot holds a whole lookup (``flow_op_t``) in the RAM, and the flow of
``sby`` keeps all of its bits as latches although the proofs read only the
slot number. The ``.sby`` files therefore map the memory and optimise the
design before that flow. At 4 slots with 2-bit rows that leaves 239 latches
instead of 3,599, and ``returns`` as run has 184. The witness of a failing
run then no longer matches the design, so a failure ends as an error without
a trace. It still fails ``make formal``, and ``faults.py`` names the failed
assertion from pdr's output number.

Pick wait
^^^^^^^^^

``returns_pick`` bounds the wait of a lookup in its slot. The wait starts in
the first cycle in which the lookup is back in its slot and no older lookup
of its rows and fingerprint holds a slot or is in C1 (for a lookup that
false-matched, as soon as it is back), and it ends when the unit offers the
lookup to the index (``reentry_valid``). Cycles in which the index holds back
an offered re-entry are not counted, as in the checker. The bound is
2 × RETURN_SLOTS cycles, 8 at the 4 slots of the proof and 128 at the full
64 slots in the checker.

The proof needs no fairness assumption beyond the rules of the environment
above. The index may hold a re-entry back for any time, a lookup may be back
in its slot a few cycles after it re-entered, C0 may wait for any time and a
parked lookup may never be taken.

The unit picks round-robin, from the slot after the one it picked last, and
a pick holds the port for two counted cycles (the pick and the RAM read). So
a waiting lookup sees at most RETURN_SLOTS − 1 picks of other slots before
its own. pdr alone did not find this argument in time. With the bound as the
only new property (on a first version of the same pick), it proved
``returns``' properties and three of the four slots, and the last slot was
still open after 10 minutes. The environment therefore states the argument
as two invariants of its own. ``i_pick_turn`` covers a lookup that has not
been picked yet. For a lookup that waits in its slot and has not been picked, its counted
cycles, plus two for every slot between the unit's last pick and its own,
plus one in the cycle after a pick, are at most 2 × (RETURN_SLOTS − 1). For
example, at 4 slots with slot 1 picked last, a lookup in slot 0 has slots 2
and 3 ahead of it, so it can have waited no more than 2 cycles, and each
pick of slot 2 or 3 adds two cycles to its wait and takes two off its share
of the sum. ``i_pick_read`` covers the cycle after the pick, in which the
lookup is read from the slot RAM and its wait is still under the bound. Both
read the unit's last pick, waiting flags and read stage by name
(``u_returns``). With ``i_pick_turn`` alone, pdr proved it for every slot
within a minute, but the bound of three slots was still open after 10
minutes in one run, and proved in under 4 minutes in another run of a
slightly different netlist. With both invariants every property was proved
in each of two runs.

The checker asserts the same bound (128 cycles) in every simulation. With
the round-robin pick its assertions held in all 57 flow unit tests (``make
test`` with ``TEST_FILTER='^flow_'``) and in seven two-slice top-level tests
(``top_flow_row_crowd``, ``top_flow_shed_order_open``,
``top_flow_shed_order_closed``, ``top_flow_joined_miss``,
``top_flow_random_1``, ``top_flow_back_to_back`` and
``top_flow_evict_remiss``). ``flow_pick_fair`` drives equal flow seeds and
24 groups of four flows of one row and fingerprint, with back-to-back
packets, so most lookups false-match several times. Its longest wait was 62
cycles. On the earlier RTL, which offered the waiting lookup in the lowest
slot first, the same test failed ``a_pick_wait_bound`` for slot 16. F23
below puts that pick back into the proof, which then fails, and in a copy of
the environment without the two invariants ``a_pick_wait_bound`` itself
fails. We ran ``flow_return_order``,
``flow_return_burst``, ``flow_false_match`` and ``flow_rematch_fill`` on two
copies of the repository with F18 and F20 (see `Deliberate test bugs`_)
applied, on the RTL before the round-robin pick. With F18,
``flow_return_order`` fails ``a_result_in_order``, and with F20,
``flow_return_order`` and ``flow_return_burst`` fail ``a_age_row_older``.

Depth of the bounded proofs
---------------------------

A bounded proof finds a fault only if the fault shows within its depth. For
each bounded proof we name the longest chain of events it has to hold, count
the cycles of each step from the RTL, and check the count against a cover
point or a trace where we have one. Cycles are numbered as the solver reports
them, from 0 for the reset cycle. A proof of depth 17 checks cycles 0 to 16.
The environments check their assertions in clocked blocks, so an assertion
looks at the values of one cycle and is reported in the next, and the same
holds for a cover point. The last cycle in the table below is the cycle in
which the last assertion of the chain is reported.

.. list-table::
   :header-rows: 1

   * - Proof
     - Depth
     - Longest chain
     - Last cycle
     - Spare cycles
   * - ``release``
     - 17
     - one flow of four packets, each successor released by its own
       operation from the hand-off queue
     - 19
     - none, the chain does not fit (see below)
   * - ``release_chain``
     - 22
     - as ``release``
     - 19
     - 2
   * - ``order``
     - 16
     - one flow of four packets, each made eligible by its predecessor's
       finish
     - 13
     - 2
   * - ``epoch``
     - 17
     - two loads back to back, with a packet taken in the cycle of the first
       switch
     - 16
     - 0
   * - ``slice_epoch``
     - 12
     - a packet taken, scanned and given its verdict while a packet of the
       other epoch is in the slice
     - 8
     - 3
   * - ``urgent``, ``urgent_spread``
     - 20
     - an urgent read that waits 12 cycles, one more than the bound, from the
       first cycle in which a read can start
     - 15
     - 4
   * - ``cache_age``
     - 28
     - two visits of the aging sweep to an entry that a packet holds (see
       `Aging sweep`_)
     - 25
     - 2

Release scheduler
^^^^^^^^^^^^^^^^^

The scheduler clears its four descriptors in cycles 1 to 4 and takes one
operation a cycle from cycle 5. An operation taken in cycle t reads its
tables in t, writes them in t + 1 and, if it releases its packet, sends the
release notice in t + 2. A release whose successor already has its verdict
pushes the successor into the hand-off queue in t + 1, and the queue offers
it in t + 2, where it is taken ahead of any link or verdict. Each hop
through the queue therefore takes two cycles.

When each verdict comes after the predecessor has gone, the chain needs
eight operations: four links and four verdicts, each verdict finding the
hand-off record of the release before it. In the trace of
``c_chain_released`` in cover mode (smtbmc, yices) the links are taken in
cycles 5, 6, 8 and 11 and the verdicts in 7, 9, 10 and 12, the third chained
release notice is in cycle 14, its assertions are reported in cycle 15, and
the cover point in cycle 16.

When every successor has its verdict before its predecessor goes, the
chain needs eleven operations: four links, four verdicts and three releases
from the queue. Each verdict must be in before the release of the packet
ahead of it, so the fourth packet's link and verdict must come before the
second queue operation. That operation comes four cycles after the first
packet's verdict, and one of those cycles goes to the first queue
operation, so the eight links and verdicts fit only if the first packet's
verdict waits until cycle 10. Its release then pushes the second packet in
cycle 11, and the queue operations follow in cycles 12, 14 and 16. The last release is in
cycle 17, its notice in 18, and its assertions are reported in cycle 19. A
chain with two releases from the queue ends earlier, with its last notice in
cycle 15. We checked these counts with bmc3 on a copy of the environment in
which an assertion fails once ``c_chain_queued``'s count of queued releases
reaches one, and again for two. They failed first in cycles 14 and 17, which
matches release notices in cycles 12 and 15 as counted above.

So the proof at 17 cycles holds every chain through hand-off records and
chains with up to two releases from the queue, but not the third release
from the queue. A depth of 20 would hold it, but in the same runs bmc3 took
28 seconds for cycle 15 and 99 for cycle 16, about three and a half times
more for each cycle, so 20 cycles would take over an hour.

``release_chain`` closes that gap for the chain itself. It runs the same
environment with ``RELEASE_ONE_FLOW`` defined, which lets only four links
through, on head cells 0, 1, 2 and 3 in turn, each behind the packet linked
before it. Verdicts, their order and the egress and drop outputs stay free.
bmc3 then takes 131 to 168 seconds for 22 cycles. A copy of it with, in addition,
no direct verdicts, egress and drop always ready, and the queued count
turned into an assertion failed first in cycle 20, with the links in cycles
5, 6, 8 and 11, the verdicts in 7, 9, 10 and 13, the queue operations in
12, 14 and 16 and the last release notice in 18, as counted above. F4
applied to ``release_chain`` fails ``a_release_in_flow_order`` in cycle 10.
Any four distinct head cells are a renaming of cells 0 to 3, and the
scheduler only indexes its tables by head and compares heads for equality,
so we expect the fixed order to lose no chain of four fresh heads, but we
have not proved that symmetry. Other flows beside the chain, and a chain
whose heads are reused, are left to ``release`` and its 17 cycles.

Dispatch order
^^^^^^^^^^^^^^

The order tables clear their four entries in cycles 1 to 4 and take one link
or finish a cycle from cycle 5. An operation reads in the cycle it is taken
and writes, or appends, in the next. The environment lets a finish come only
in the cycle after the packet's append, so each hop of the chain takes two
cycles. The first packet is linked in cycle 5 and appended in 6, and the
finishes of the first three packets are taken in cycles 7, 9 and 11, with
the other three links in cycles 6, 8 and 10. The last append is in cycle 12,
and its assertions are reported in cycle 13. ``c_chain_appended`` counts it
a cycle later and is reported in cycle 14. bmc3 on a copy of the environment
with that cover point turned into an assertion fails first in cycle 14, with
the links, finishes and appends in exactly these cycles.

Both order proofs check every interleaving of links, verdicts and finishes
that fits in their depth, and F4 to F9 are all found within it. A fault that
needs more than that, such as a head cell reused after its chain or the
generation of a head wrapping after four reuses, is not covered.

Epoch switch
^^^^^^^^^^^^

The first load takes its start in cycle 1, waits in ``LOAD_WAIT_EPOCH`` in
2, streams in 3 (the free word count lets a stream end in its first cycle),
and settles in 4 to 7, where it switches to epoch 1. A packet taken in
epoch 0 in cycle 7 is counted in cycle 8, which is also the first idle
cycle. The second load takes its start in 8, waits in 9, streams in 10,
settles in 11 to 14 and switches to epoch 0 in 14. The new epoch is visible
in cycle 15, and ``a_switch_idle_epoch`` is reported in cycle 16, which is
where the proof failed with the single busy flag. A longer stream only
delays the switch, and the writes of a stream can start two cycles after it
does, well inside the bound. A third load repeats the same steps with the
epochs swapped, so we take two loads as the longest chain. bmc3 on a copy of
the environment with an assertion against the second switch fails first in
cycle 16, with the load in each state in exactly the cycles above. The depth
leaves no spare cycle.

Slice epoch
^^^^^^^^^^^

The slice takes jobs from cycle 2, and the active epoch may change in any
cycle. A packet's first window leaves the feeder four cycles after its take,
and its verdict may leave in the cycle after its last window. In the trace
that we checked with bmc3 (the cover point ``c_verdict_beside_other_epoch``
turned into an assertion in a copy of the environment), a one-window packet
is taken in epoch 1 in cycle 2, a packet of epoch 0 in cycle 4, the first
packet's window comes in cycle 6 and its verdict in 7, and the failure is
reported in cycle 8. The same chain holds for a packet of up to four windows
within the depth of 12, and the later windows of a longer packet are checked
up to cycle 10.

Urgent reads
^^^^^^^^^^^^

Engines and egress may read from cycle 2. A read that is not granted from
then on has waited 12 cycles in cycle 14, and ``a_urgent_wait_bound`` is
reported in cycle 15. Both earlier failures took exactly that long, so they
needed no setup before the wait. In 20 cycles a watched wait can start as
late as cycle 6, so it starts from any state that the cycles before it can
build. The proof does not hold a wait
that starts after another urgent read has already waited 5 cycles or more,
so the writer's rule for reads that waited 8 cycles takes effect only during
the watched wait, never before it.

Environment
-----------

Every environment holds reset for the first cycle only. It then assumes what
the neighbouring units guarantee:

- ``free_list``: the writer takes a cell only when the free list offered one
  in the cycle before (``list_writer_kept``, or ``list_writer_spare`` after a
  take), and the walker returns only cells that a frame holds.
- ``arbiter``: a reader that is not granted keeps its request and bank, and
  egress is never urgent. The writer may hold any bank in any cycle.
- ``cache``: no op, fill, notice, flag write or array read reaches the
  cache before its tag rows are cleared after reset, as the tracker keeps
  ingress closed until then. From then on every input is free in every
  cycle, so the property holds whatever the index, the miss table, the
  DRAM side and the side path send. The tag rows start from any contents.
  ``cache_age`` has the same environment.
- ``side``: a slice writes its carry no earlier than the second cycle after
  reset, leaves SLICES + 1 cycles between two writes (as the carry pacer
  does), and names a packet that has no other write waiting. All other
  inputs are free.
- ``release``: a link names a head cell with no packet in the scheduler, a
  packet gets at most one successor, and each packet gets one verdict after
  its link. Egress and drop ready are free. ``release_chain`` adds that
  only four links come, on head cells 0 to 3 in turn, each behind the
  packet linked before it.
- ``order``: a link names a head cell that is neither held nor still waiting
  to become eligible, a packet gets at most one successor, and a packet is
  finished once, after its predecessor finished and after it became
  eligible.
- ``epoch``: a job names a head cell with no packet in the slice, and a
  verdict leaves once per packet, after its last window, with its packet's
  stamp. The host, the packet buffer and the registers are free, and so is
  the image.
- ``slice_epoch``: as ``epoch``, with the active epoch, the image
  generations, the seeds and the table writes free.
- ``urgent`` and ``urgent_spread``: as described above.
- ``returns`` and ``returns_pick``: as described under `Return slots`_.

Not proved
----------

- The carry acknowledge bound at the full ten slices. The proof runs with
  two slices, and pdr had not finished with ten after 8 minutes.
- That the flow cache counts its in-flight packets right. The cache proof
  shows that a counted entry is kept, with any inputs, and the checker's
  ``a_notice_counted`` watches the count in simulation.
- That every job the dispatcher accepts is sent exactly once, at the
  dispatcher's ports. The order proof covers the flow order tables only.
- Full proofs of release and dispatch order, which are bounded as stated
  above.
- In the release scheduler, the third release of a chain of four packets
  whose successors all leave through the hand-off queue, except for one flow
  alone on head cells 0 to 3 in turn (``release_chain``). Its notice comes
  in cycle 18, and the release proof runs 17 cycles.
- The cache proofs at the full-size aging step of 64 cycles, or the 4
  cycles of the testbench build. Both run the sweep every 2 cycles.
- The epoch of the lookups after the window stage, and the width of the
  slice's epoch counts (6 bits) at 42 packets in a slice, which the proof's
  four head cells never fill. The slice's epoch stamping is proved to 12
  cycles only, and the table manager's side of the epoch switch to 17
  cycles, which holds two loads with no cycle to spare.
- The 11-cycle urgent-read bound past 20 cycles, and so for a wait that
  starts after cycle 6 or after another urgent read has waited 5 cycles.
- The return slots at 64 slots, or with row numbers and fingerprints wider
  than 1 bit. The proofs model the index, the cache stage and C1 by their
  rules above, not by their RTL.
- The pick wait bound at 64 slots. The round-robin argument of `Pick wait`_
  does not depend on the slot count, but the proof runs at 4 slots, and at
  64 slots the bound rests on the checker.

Four-state runs
---------------

After the proofs, ``make formal`` runs one unit test of each proven unit in
four-state simulation, from random two-state values in the unit, with the
checkers bound. It then runs one two-slice top-level case with the table
preloaded and every register and RAM word at x, which leaves reset, clears
the flow index and passes 384 frames. Any read of a RAM at an unknown
address, and any unknown control or FIFO payload after reset, fails its
checker there. A failed assertion fails the run, and a run listed in the
known failures as ``poppy_<test>`` is reported without failing the target.

.. list-table::
   :header-rows: 1

   * - Test
     - Start state
     - Result
   * - ``buffer_small``
     - random in ``mgd_packet_buffer``
     - passes
   * - ``release_random``
     - random in ``mgd_release``
     - passes
   * - ``dispatch_random``
     - random in ``mgd_dispatcher``
     - passes
   * - ``flow_basic``
     - random in ``mgd_flow_tracker``
     - passes
   * - ``top_flow_header_mix``
     - x everywhere
     - fails (known failure): tag-row, C1 last-array, release and dispatch
       order RAMs read at unknown addresses, see the README's known issues

Deliberate test bugs
--------------------

Each row below is a deliberate test bug, applied to a copy of the RTL in
``build/formal/faults`` and never to the product. Each makes its proof fail,
which shows that the proof can fail. ``python3 dv/formal/faults.py`` runs all
of them from ``dv/formal/faults.txt`` (or the ids given), outside CI.

.. list-table::
   :header-rows: 1

   * - Id
     - Proof
     - Change
     - Caught by
   * - F1
     - ``free_list``
     - the freed-cell queue's read pointer never advances, so one freed cell
       is handed out again
     - ``i_one_owner``, ``i_queue_pointers``
   * - F2
     - ``free_list``
     - a take is not counted in the free count
     - ``a_cells_conserved``, ``i_free_placed``
   * - F3
     - ``free_list``
     - unused cells are handed out two at a time
     - ``i_one_owner``, ``i_free_placed``
   * - F4
     - ``release``
     - a packet linked behind a live predecessor is not marked waiting
     - ``a_release_in_flow_order``
   * - F5
     - ``release``
     - a predecessor's release also releases a successor whose verdict is
       not in
     - ``a_release_after_verdict``
   * - F6
     - ``release``
     - no forwarding of the last successor write, so a release misses a link
       written in the cycle before
     - ``a_release_progress``
   * - F7
     - ``order``
     - the predecessor's generation compare is inverted
     - ``a_append_in_flow_order``
   * - F8
     - ``order``
     - a finish whose successor a slice has already taken appends it again
     - ``a_append_pending``
   * - F9
     - ``order``
     - no forwarding of the last entry write
     - ``a_append_in_flow_order``
   * - F10
     - ``arbiter``
     - the round-robin pointer never moves
     - ``a_urgent_free_wait`` (pdr, frame 13)
   * - F11
     - ``arbiter``
     - urgent readers lose their priority
     - ``a_urgent_free_wait`` (pdr, frame 15)
   * - F12
     - ``cache``
     - the victim choice treats every way as idle
     - ``a_owned_kept`` (pdr, frame 22, in 971 s with ``--timeout 1500``).
       With the default 600 s it times out. On the RTL before the cache's
       entry writes were registered the same run found it at frame 11 in
       347 s.
   * - F13
     - ``cache_age``
     - the aging sweep ignores packets in flight, so it unmarks an owned
       entry on one pass and frees it on the next
     - ``a_owned_kept`` (bmc3, cycle 25)
   * - F14
     - ``side``
     - the carry writes are drained in fixed slice order instead of
       round-robin
     - not caught, and no proof of the specified bound can catch it (see
       below)
   * - F15
     - ``side``
     - a carry write waits while a completion is offered
     - ``a_carry_ack_bound``
   * - F16
     - ``slice_epoch``
     - the feeder stamps a job with the idle epoch
     - ``a_window_epoch``, ``a_context_epoch``
   * - F17
     - ``slice_epoch``
     - the slice counts a taken job in the other epoch
     - ``a_busy_covers``
   * - F18
     - ``returns``
     - a hit decides its hold without the lookup ahead of it in C1, so it
       leaves although that lookup goes back
     - ``a_result_in_order`` (pdr, frame 6)
   * - F19
     - ``returns``
     - C0 never waits for the outcome of a hit in C1, so an install or a
       pass right behind a hit that goes back leaves
     - ``a_result_in_order`` (pdr, frame 6)
   * - F20
     - ``returns``
     - a freed slot's column is never cleared, so a reused slot counts as
       older
     - ``a_age_row_older`` (pdr, frame 7)
   * - F21
     - ``returns_pick``
     - a held lookup waits until its older lookups free their slots rather
       than until none is on its way back, so it waits behind a parked one
     - ``i_pick_turn`` (pdr, frame 21). Without the two invariants,
       ``a_pick_wait_bound`` (frame 24) in a copy of the environment
   * - F22
     - ``returns_pick``
     - a false-matched lookup waits behind older lookups of its rows like a
       held one instead of re-entering at once
     - ``a_pick_wait_bound`` (pdr, frame 18)
   * - F23
     - ``returns_pick``
     - the pick searches from slot 0 in every cycle, so lookups in low
       slots that keep going back take every offer
     - ``i_pick_turn`` (pdr, frame 16). Without the two invariants,
       ``a_pick_wait_bound`` (frame 32) in a copy of the environment
   * - F24
     - ``side_range``
     - a hull that ends at the packet is judged by the range's own length,
       so a hull of 2^31 bytes or more is kept
     - ``a_range_hull``
   * - F25
     - ``side_range``
     - the overlap test ignores that the range start can lie before the
       packet, so a packet that wraps past the range start is missed
     - ``a_range_overlap``
   * - F26
     - ``side_range``
     - a drop before the range leaves the range start where it was
     - ``a_range_hull``

The assertions named ``i_`` are the invariants that make the free-list
induction close, and each of them is a property of the unit in its own right
(``i_one_owner`` says that every cell sits in exactly one place: unused since
reset, queued, in the fetch pipeline, prefetched or held by a frame).
``i_pick_turn`` and ``i_pick_read`` do the same for the pick wait bound, so
F21 and F23 are caught by the invariant first. F6 is a lost packet that none
of the safety properties see, which is why ``a_release_progress`` was added. In four-state simulation with the checkers
bound, F1 on ``buffer_small`` fails ``a_take_unused``, and F4 on
``release_random`` is stopped first by the testbench's own order check.

F14 changes only which held write goes first. The side path drains one held
write every cycle, and nothing else competes for that read. The carry pacer
lets a slice write at most once in SLICES + 1 cycles (its checker's
``a_spaced``), so when a write arrives each other slice has at most one
write held, and none of them can write again before this write has gone.
The write therefore waits for at most SLICES - 1 other drains in any order,
and fixed order meets the SLICES + 2 bound just as round-robin does. The
side proof with F14 applied passes at 2, 3 and 4 slices. Round-robin only
matters to a slice that writes faster than the pacer allows, which the
interface rules out, so F14 is equivalent with respect to the specified
bound. It stays in the table as a fault that no proof catches.
