Formal verification
===================

``make formal`` proves a small set of properties with SymbiYosys that random
simulation is most likely to miss: the order of a flow's packets, that a
buffer cell or a cached flow record has exactly one owner, that nothing is
lost or handed out twice, and that a waiting reader or a carry write is
served within a bound. Each proof runs on one unit inside a small
environment module in ``dv/formal``. The environment drives the unit's inputs freely, constrains them only by what the
neighbouring units promise, and tracks what it has sent so that it can judge
what comes out. The same properties are written again as concurrent
assertions in the unit's bound checker in ``dv/checkers``, so every Verilator
test and the four-state runs below check them as well.

The proofs read the RTL unchanged. Where a proof runs at a reduced size, its
``.sby`` file edits the copy of ``mgd_pkg.sv`` in the proof's own work folder
and checks that the edit took. Yosys's SystemVerilog reader (``read_slang``)
takes only immediate assertions or a clocked ``assert property`` of one
expression, so the environments use immediate assertions, and the checkers
hold the concurrent form under the same assertion names.

Proofs
------

A full proof holds for every trace. A bounded proof holds for every trace up
to the stated number of cycles after reset, and says nothing beyond it. A
proof that ends undecided, times out or cannot run fails the target.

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
     - 143
   * - ``arbiter``
     - ``mgd_buffer_read_arbiter``
     - ``a_urgent_free_wait`` (an urgent reader waits for at most 9 cycles in
       which the writer leaves its bank free)
     - full size, 10 engines and egress over 8 banks
     - abc pdr
     - full
     - 49
   * - ``cache``
     - ``mgd_flow_cache``
     - ``a_owned_kept`` (an entry with packets in flight keeps its valid bit
       and tag into the next cycle, so it is neither evicted, aged out nor
       taken over)
     - 2 sets of 4 ways over 8 records, 2 misses, 4 head cells
     - abc pdr
     - full
     - 80
   * - ``side``
     - ``mgd_flow_side``
     - ``a_carry_ack_bound`` (a carry write is acknowledged within SLICES + 2
       cycles, 4 here)
     - 2 slices, 4 head cells, 2 sets of the cache
     - abc pdr
     - full
     - 2
   * - ``release``
     - ``mgd_release``
     - ``a_release_in_flow_order`` (a packet leaves after the predecessor it was
       linked behind), ``a_release_linked`` (only a linked packet leaves, and
       once), ``a_release_after_verdict``, ``a_release_progress`` (while a packet
       is ready, one leaves within 2 cycles unless the drop output is held)
     - 4 head cells, 2-bit generations and lengths, 1 slice
     - abc bmc3
     - bounded, 17 cycles
     - 134
   * - ``order``
     - ``mgd_dispatch_order``
     - ``a_append_in_flow_order`` (a packet becomes eligible for scan only after its
       predecessor finished), ``a_append_pending`` (once, and only a linked
       packet)
     - 4 head cells, 2-bit generations, 1 slice
     - abc bmc3
     - bounded, 16 cycles
     - 29

The seconds are the wall-clock time of one run of ``make formal`` on the
shared 8-core build machine at a load average of about 30. The whole target,
with the four-state runs, took 7 minutes 32 seconds there and 3 minutes 26
seconds of processor time. An earlier run at lighter load, with the release
and order proofs one cycle shorter and without the cache and side proofs,
took 114 seconds. Each proof stops after 600 seconds
(``FORMAL_TIMEOUT``), and a proof that stops counts as failed.

The release and order proofs are bounded because pdr did not close either
of them within a few minutes, and k-induction would need invariants that tie
the descriptor tables to the environment's records, which we have not
written. Both units first clear their
tables for one cycle per head cell, so the 16 or 17 cycles leave about ten
for traffic, enough for a few packets of one flow. A fault that needs a
longer run (for example several reuses of one head) is not covered.

The 2-cycle figure of ``a_release_progress`` is the checker's own. The
specification states no such bound for the release scheduler. The bounded
proof holds with 1, and we allow 2, which the release unit tests meet, so
that a lost hand-off (F6 below) shows up within the proof's depth.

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
- ``side``: a slice writes its carry no earlier than the second cycle after
  reset, leaves SLICES + 1 cycles between two writes (as the carry pacer
  does), and names a packet that has no other write waiting. All other
  inputs are free.
- ``release``: a link names a head cell with no packet in the scheduler, a
  packet gets at most one successor, and each packet gets one verdict after
  its link. Egress and drop ready are free.
- ``order``: a link names a head cell that is neither held nor still waiting
  to become eligible, a packet gets at most one successor, and a packet is
  finished once, after its predecessor finished and after it became
  eligible.

The urgent-read figure of the packet buffer (11 cycles, ``a_urgent_wait_bound``)
is not proved. The arbiter proof shows that an urgent read gets the bank
after at most one grant to each other engine, counted in cycles when the
writer leaves that bank free. The remaining cycles depend on how often the
writer holds the bank, and the known failure ``buffer_thin_bank`` shows a
case where the writer holds it too often.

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

Four-state runs
---------------

After the proofs, ``make formal`` runs one unit test of each proven unit in
four-state simulation, from random two-state values in the unit, with the
checkers bound. A failed assertion fails the run.

.. list-table::
   :header-rows: 1

   * - Test
     - Unit with random start state
     - Result
   * - ``buffer_small``
     - ``mgd_packet_buffer``
     - passes
   * - ``release_random``
     - ``mgd_release``
     - passes
   * - ``dispatch_random``
     - ``mgd_dispatcher``
     - known failure: the testbench drives unknown bits into ``flow_desc``
       while it is valid
   * - ``flow_basic``
     - ``mgd_flow_tracker``
     - passes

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
     - ``a_owned_kept``
   * - F13
     - ``cache``
     - the aging sweep frees an entry with packets in flight
     - not caught: pdr did not finish in 600 s, and a bounded run of 14
       cycles finds nothing. The sweep marks a used entry unused on one pass
       and frees it on a later one, which we expect to take longer than 14
       cycles.
   * - F14
     - ``side``
     - the carry writes are drained in fixed slice order instead of
       round-robin
     - not caught: the proof passes, so with two slices paced as assumed the
       bound holds without the round-robin
   * - F15
     - ``side``
     - a carry write waits while a completion is offered
     - ``a_carry_ack_bound``

The assertions named ``i_`` are the invariants that make the free-list
induction close, and each of them is a property of the unit in its own right
(``i_one_owner`` says that every cell sits in exactly one place: unused since
reset, queued, in the fetch pipeline, prefetched or held by a frame). F6 is a
lost packet that none of the safety properties see, which is why
``a_release_progress`` was added. In four-state simulation with the checkers
bound, F1 on ``buffer_small`` fails ``a_take_unused``, and F4 on
``release_random`` is stopped first by the testbench's own order check.
